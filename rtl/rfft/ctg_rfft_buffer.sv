// Chirp ping-pong buffer, banked by lane and by the parity of the sample index.
module ctg_rfft_buffer
  import ctg_pkg::*;
  import ctg_rfft_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,
    input logic write_valid,
    input logic write_half,
    input logic [SAMPLE_INDEX_W-1:0] write_index,
    input ctg_beat_t write_beat,
    input logic read_valid,
    input logic read_half,
    input logic [$clog2(NUM_RX)-1:0] read_lane,
    input logic [SAMPLE_INDEX_W-1:0] read_index_low,  // n, below N/2
    input logic [SAMPLE_INDEX_W-1:0] read_index_high,  // n + N/2
    output logic [1:0][1:0][SAMPLE_W-1:0] read_data  // [sample][I = 1, Q = 0]
);

  // Sample n sits in bank parity(n) at row n / 2. Samples n and n + N/2 differ in one bit,
  // so they always sit in different banks and one cycle reads both.
  localparam int unsigned ROW_W = SAMPLE_INDEX_W;  // half bit and n / 2
  localparam int unsigned WORD_W = 2 * SAMPLE_W;
  localparam int unsigned LANE_W = $clog2(NUM_RX);

  logic                                        write_parity;
  logic [ ROW_W-1:0]                           write_row;
  logic                                        read_parity;
  logic [ ROW_W-1:0]                           low_row;
  logic [ ROW_W-1:0]                           high_row;
  logic [       1:0]                           parity_q;
  logic [       1:0][LANE_W-1:0]               lane_q;
  logic [NUM_RX-1:0][       1:0][  WORD_W-1:0] bank_data;
  logic [       1:0][       1:0][SAMPLE_W-1:0] read_data_q;

  // The chirp flags and bit 0 of n + N/2, which equals bit 0 of n, are not needed here
  logic                                        unused_bits;

  assign unused_bits  = ^{write_beat.first, write_beat.last, read_index_high[0]};

  assign write_parity = ^write_index;
  assign write_row    = {write_half, write_index[SAMPLE_INDEX_W-1:1]};
  assign read_parity  = ^read_index_low;
  assign low_row      = {read_half, read_index_low[SAMPLE_INDEX_W-1:1]};
  assign high_row     = {read_half, read_index_high[SAMPLE_INDEX_W-1:1]};

  // BANKS
  for (genvar lane = 0; lane < NUM_RX; lane++) begin : g_lane
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic bank_read;

      assign bank_read = read_valid && (read_lane == LANE_W'(lane));

      ctg_ram_1r1w #(
          .WIDTH       (WORD_W),
          .DEPTH       (2 * FFT_N_MAX / 2),
          .READ_LATENCY(2)
      ) u_ram (
          .clk    (core_clk),
          .wr_en  (write_valid && (write_parity == 1'(bank))),
          .wr_addr(write_row),
          .wr_data({write_beat.i[lane], write_beat.q[lane]}),
          .rd_en  (bank_read),
          .rd_addr((read_parity == 1'(bank)) ? low_row : high_row),
          .rd_data(bank_data[lane][bank])
      );
    end
  end

  // LANE SELECT
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      parity_q <= '0;
      lane_q   <= '0;
    end else begin
      parity_q <= {parity_q[0], read_parity};
      lane_q   <= {lane_q[0], read_lane};
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      read_data_q <= '0;
    end else begin
      read_data_q[0] <= bank_data[lane_q[1]][parity_q[1]];
      read_data_q[1] <= bank_data[lane_q[1]][!parity_q[1]];
    end
  end

  assign read_data = read_data_q;

endmodule
