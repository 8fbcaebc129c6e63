// Chirp ping-pong buffer, banked by lane pair and by the parity of the sample index.
module ctg_rfft_buffer
  import ctg_pkg::*;
  import ctg_rfft_pkg::*;
#(
    parameter  int unsigned LANES      = NUM_RX,
    parameter  int unsigned LOG2_N_MAX = LOG2_FFT_N_MAX,
    localparam int unsigned GROUPS     = LANES / 2
) (
    input logic core_clk,
    input logic core_rst_n,
    input ctg_rfft_buffer_write_t [GROUPS-1:0] write_request,
    input ctg_beat_t write_beat,
    input logic read_valid,
    input logic read_half,
    input logic [$clog2(NUM_RX)-1:0] read_lane,
    input logic [SAMPLE_INDEX_W-1:0] read_index_low,  // n, below N/2
    input logic [SAMPLE_INDEX_W-1:0] read_next_index_low,  // n of the next cycle
    input logic [SAMPLE_INDEX_W-1:0] read_next_index_high,  // n + N/2 of the next cycle
    output logic [1:0][1:0][SAMPLE_W-1:0] read_data  // [sample][I = 1, Q = 0]
);

  // Sample n sits in bank parity(n) at row n / 2. Samples n and n + N/2 differ in one bit,
  // so they always sit in different banks and one cycle reads both. A RAM word holds one
  // sample of two lanes, so a beat writes whole words and needs no write mask.
  localparam int unsigned ROW_W = LOG2_N_MAX;  // half bit and n / 2
  localparam int unsigned LANE_BITS = 2 * SAMPLE_W;
  localparam int unsigned WORD_W = 2 * LANE_BITS;
  localparam int unsigned LANE_W = $clog2(NUM_RX);

  logic read_parity;
  logic read_next_parity;
  logic [1:0][ROW_W-2:0] bank_next_row;
  logic parity_q;
  logic [LANE_W-1:0] lane_q;
  logic [GROUPS-1:0][1:0][1:0][LANE_BITS-1:0] bank_data;  // [group][bank][lane]
  logic [GROUPS-1:0][1:0][1:0][1:0] pick_q;  // [group][bank][lane][sample]
  logic [1:0][LANE_BITS-1:0] picked;
  logic [1:0][LANE_BITS-1:0] read_data_q;

  // The chirp flags and bit 0 of n + N/2, which equals bit 0 of n, are not needed here
  logic unused_bits;

  assign unused_bits = ^{write_beat.first, write_beat.last, read_next_index_high[0]};

  // READ ROWS
  // Bank parity(n) reads sample n and the other bank reads sample n + N/2. Each group
  // registers its own copy of the rows from the next cycle's indices, so the macro
  // addresses come from flops that drive one group each.
  assign read_parity = ^read_index_low;
  assign read_next_parity = ^read_next_index_low;
  assign bank_next_row[0] = read_next_parity ? read_next_index_high[ROW_W-1:1]
      : read_next_index_low[ROW_W-1:1];
  assign bank_next_row[1] = read_next_parity ? read_next_index_low[ROW_W-1:1]
      : read_next_index_high[ROW_W-1:1];

  // BANKS
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic                        write_parity;
    logic [ROW_W-1:0]            write_row;
    logic                        group_read;
    logic                        read_half_q;
    logic [      1:0][ROW_W-2:0] bank_row_q;

    assign write_parity = ^write_request[group].index;
    assign write_row = {write_request[group].half, write_request[group].index[ROW_W-1:1]};
    assign group_read = read_valid && (read_lane[LANE_W-1:1] == (LANE_W - 1)'(group));

    // The engine sets the half at the take, a cycle or more before its first read, so a
    // registered copy per group is in time. The copies are kept apart in synthesis.
    (* keep *)
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        read_half_q <= 1'b0;
        bank_row_q  <= '0;
      end else begin
        read_half_q <= read_half;
        bank_row_q  <= bank_next_row;
      end
    end

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      ctg_ram_1r1w #(
          .WIDTH       (WORD_W),
          .DEPTH       (1 << LOG2_N_MAX),
          .READ_LATENCY(2)
      ) u_ram (
          .clk(core_clk),
          .wr_en(write_request[group].valid && (write_parity == 1'(bank))),
          .wr_addr(write_row),
          .wr_data({
            write_beat.i[2*group+1],
            write_beat.q[2*group+1],
            write_beat.i[2*group],
            write_beat.q[2*group]
          }),
          .rd_en(group_read),
          .rd_addr({read_half_q, bank_row_q[bank]}),
          .rd_data(bank_data[group][bank])
      );
    end
  end

  // LANE SELECT
  // A one-hot pick per lane, bank and sample, each gating one lane word, keeps the select of
  // 32 lane words to a fanout of 32. Bank 0 for one sample and bank 1 for the other pick the
  // same, so the picks are kept apart in synthesis.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      parity_q <= '0;
      lane_q   <= '0;
    end else begin
      parity_q <= read_parity;
      lane_q   <= read_lane;
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_pick_group
    for (genvar bank = 0; bank < 2; bank++) begin : g_pick_bank
      for (genvar lane = 0; lane < 2; lane++) begin : g_pick_lane
        for (genvar sample = 0; sample < 2; sample ++) begin : g_pick_sample
          (* keep *)
          always_ff @(posedge core_clk or negedge core_rst_n) begin
            if (!core_rst_n) begin
              pick_q[group][bank][lane][sample] <= 1'b0;
            end else begin
              pick_q[group][bank][lane][sample] <= (lane_q == LANE_W'(2 * group + lane))
                  && ((1'(bank) ^ parity_q) == 1'(sample));
            end
          end
        end
      end
    end
  end

  always_comb begin
    picked = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          for (int unsigned sample = 0; sample < 2; sample ++) begin
            picked[sample] = picked[sample]
                | (bank_data[group][bank][lane] & {LANE_BITS{pick_q[group][bank][lane][sample]}});
          end
        end
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      read_data_q <= '0;
    end else begin
      read_data_q <= picked;
    end
  end

  assign read_data = read_data_q;

endmodule
