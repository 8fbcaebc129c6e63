// Bit-reverse reorder of each lane, range selection and conversion to cube samples.
module ctg_rfft_reorder
  import ctg_pkg::*;
  import ctg_fft_pkg::WORD_W;
  import ctg_fft_pkg::SUB_EXP_W;
  import ctg_fft_pkg::ctg_fft_word_t;
  import ctg_rfft_pkg::*;
#(
    parameter int unsigned LANES      = NUM_RX,
    parameter int unsigned LOG2_N_MAX = LOG2_FFT_N_MAX
) (
    input logic core_clk,
    input logic core_rst_n,
    input logic core_reorder_valid,
    input logic core_reorder_first,
    input logic core_reorder_last,
    input logic [LOG2_SIZE_W-1:0] core_reorder_log2_size,
    input ctg_fft_word_t [1:0] core_reorder_data,
    input logic signed [SUB_EXP_W-1:0] core_reorder_exponent,
    input logic engine_job_valid,
    input ctg_rfft_job_t engine_job,
    output logic job_engine_room,
    output logic reorder_engine_drained,
    output logic reorder_transpose_valid,
    output logic reorder_transpose_half,
    output logic [$clog2(NUM_RX)-1:0] reorder_transpose_lane,
    output logic [BIN_W-2:0] reorder_transpose_pair,
    output logic [1:0][2*SAMPLE_W-1:0] reorder_transpose_data,  // bins 2p, 2p + 1
    output logic reorder_done_valid,
    output ctg_rfft_job_t reorder_done_job,
    output logic reorder_idle,
    output logic lane_overwrite  // for the bound checker
);

  localparam int unsigned LANE_W = $clog2(NUM_RX);
  localparam int unsigned ROW_W = LOG2_N_MAX - 2;  // bits k[L-2:1]
  localparam int unsigned ADDR_W = ROW_W + 1;  // lane half and row
  localparam int unsigned ENTRY_W = 2 * WORD_W + SUB_EXP_W;
  localparam int unsigned JOB_W = $bits(ctg_rfft_job_t);
  localparam int unsigned CONVERT_LATENCY = 3;
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned PIPE_LATENCY = READ_LATENCY + CONVERT_LATENCY;

  typedef struct packed {
    logic              valid;
    logic              half;
    logic [LANE_W-1:0] lane;
    logic [BIN_W-2:0]  pair;
    logic              done;
    logic [3:0]        range_shift;
  } write_tag_t;

  // WRITE SIDE
  logic [LOG2_N_MAX-2:0] pair_count_q;
  logic [LOG2_N_MAX-2:0] pair_count;
  logic [LOG2_N_MAX-1:0] full_reversed;
  logic [LOG2_N_MAX-1:0] reversed;
  logic [     ROW_W-1:0] write_row;
  logic                  write_parity;
  logic                  write_lane_q;
  logic [           1:0] lane_full_q;

  assign pair_count = core_reorder_first ? '0 : pair_count_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pair_count_q <= '0;
    end else if (core_reorder_valid) begin
      pair_count_q <= pair_count + 1'b1;
    end
  end

  // Pair i holds bins rev(2i) and rev(2i) + N/2, same parity and row, opposite halves
  assign full_reversed = bit_reverse({pair_count, 1'b0});
  assign reversed      = full_reversed >> (LOG2_SIZE_W'(LOG2_N_MAX) - core_reorder_log2_size);
  assign write_parity  = reversed[0];
  assign write_row     = ROW_W'(reversed >> 1);

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      write_lane_q <= 1'b0;
    end else if (core_reorder_valid && core_reorder_last) begin
      write_lane_q <= !write_lane_q;
    end
  end

  // READ SIDE
  logic job_valid;
  ctg_rfft_job_t job;
  logic job_pop;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_level;
  logic read_lane_q;
  logic [LANE_W-1:0] lane_q;
  logic [BIN_W-2:0] read_pair_q;
  logic reading;
  logic read_last;
  logic lane_done;
  logic chirp_done;
  logic zero_pass;
  logic [COUNT_W-1:0] bin_even;
  logic [COUNT_W-1:0] bin_odd;
  logic [ROW_W-1:0] row_even;
  logic [ROW_W-1:0] row_odd;
  logic [3:0] read_bank_even;
  logic [3:0] read_bank_odd;
  logic [1:0][3:0] bank_pick_q;  // [slot] one-hot
  write_tag_t tag_in;
  write_tag_t tag_q[PIPE_LATENCY];
  logic [PIPE_LATENCY-1:0] done_pending;
  logic [3:0][ENTRY_W-1:0] bank_data;
  logic [1:0][ENTRY_W-1:0] slot_data;
  logic [1:0][1:0][SAMPLE_W-1:0] converted;
  ctg_rfft_job_t done_job_q;

  ctg_rfft_queue #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk      (core_clk),
      .rst_n    (core_rst_n),
      .in_valid (engine_job_valid),
      .in_ready (job_engine_room),
      .in_data  (engine_job),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job),
      .level    (job_level)
  );

  // A zero chirp passes once every earlier chirp has left the conversion pipeline
  assign zero_pass  = job_valid && job.zero && (done_pending == '0);
  assign reading    = job_valid && !job.zero && lane_full_q[read_lane_q];
  assign read_last  = read_pair_q == (BIN_W - 1)'((job.bin_count >> 1) - 1'b1);
  assign lane_done  = reading && read_last;
  assign chirp_done = lane_done && (lane_q == LANE_W'(LANES - 1));
  assign job_pop    = chirp_done || zero_pass;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      read_lane_q <= 1'b0;
      lane_q      <= '0;
      read_pair_q <= '0;
    end else if (reading) begin
      read_pair_q <= read_last ? '0 : read_pair_q + 1'b1;
      if (read_last) begin
        read_lane_q <= !read_lane_q;
        lane_q      <= lane_q + 1'b1;
      end
    end
  end

  // A lane half is full from its last write until its last read
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      lane_full_q <= '0;
    end else begin
      if (lane_done) begin
        lane_full_q[read_lane_q] <= 1'b0;
      end
      if (core_reorder_valid && core_reorder_last) begin
        lane_full_q[write_lane_q] <= 1'b1;
      end
    end
  end

  assign lane_overwrite = core_reorder_valid && core_reorder_first && lane_full_q[write_lane_q];

  // Bins k and k + 1 differ in parity, so they always sit in different banks
  assign bin_even       = COUNT_W'(job.first_bin) + COUNT_W'({read_pair_q, 1'b0});
  assign bin_odd        = bin_even + 1'b1;
  assign read_bank_even = bank_select(bin_even, job.log2_size);
  assign read_bank_odd  = bank_select(bin_odd, job.log2_size);
  assign row_even       = row_select(bin_even, job.log2_size);
  assign row_odd        = row_select(bin_odd, job.log2_size);

  // BANKS
  for (genvar bank = 0; bank < 4; bank++) begin : g_bank
    logic              bank_write;
    logic              bank_read;
    logic [ADDR_W-1:0] read_address;
    logic              write_upper;

    assign write_upper  = (bank >> 1) != 0;
    assign bank_write   = core_reorder_valid && (write_parity == 1'(bank & 1));
    assign bank_read    = reading && (read_bank_even[bank] || read_bank_odd[bank]);
    assign read_address = {read_lane_q, read_bank_even[bank] ? row_even : row_odd};

    ctg_ram_1r1w #(
        .WIDTH       (ENTRY_W),
        .DEPTH       (1 << ADDR_W),
        .READ_LATENCY(READ_LATENCY)
    ) u_ram (
        .clk(core_clk),
        .wr_en(bank_write),
        .wr_addr({write_lane_q, write_row}),
        .wr_data({
          core_reorder_exponent, write_upper ? core_reorder_data[1] : core_reorder_data[0]
        }),
        .rd_en(bank_read),
        .rd_addr(read_address),
        .rd_data(bank_data[bank])
    );
  end

  // CONVERSION
  always_comb begin
    tag_in             = '0;
    tag_in.valid       = reading;
    tag_in.half        = job.half;
    tag_in.lane        = lane_q;
    tag_in.pair        = read_pair_q;
    tag_in.done        = chirp_done;
    tag_in.range_shift = job.range_shift;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      for (int unsigned i = 0; i < PIPE_LATENCY; i++) begin
        tag_q[i] <= '0;
      end
      bank_pick_q <= '0;
    end else begin
      tag_q[0] <= tag_in;
      for (int unsigned i = 1; i < PIPE_LATENCY; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
      bank_pick_q[0] <= read_bank_even;
      bank_pick_q[1] <= read_bank_odd;
    end
  end

  for (genvar i = 0; i < PIPE_LATENCY; i++) begin : g_pending
    assign done_pending[i] = tag_q[i].done;
  end

  // BANK SELECT
  // The picks and the conversion's valid are kept as copies per slot and part of the entry
  // (exponent and I, then Q), so none drives more than one part.
  for (genvar slot = 0; slot < 2; slot++) begin : g_convert
    localparam int unsigned UPPER_W = ENTRY_W - WORD_W;  // exponent and I

    ctg_fft_word_t                      word;
    logic signed   [SUB_EXP_W-1:0]      exponent;
    logic          [          1:0]      convert_valid_q;
    logic          [          1:0][3:0] part_pick_q;  // [upper, lower part]

    for (genvar part = 0; part < 2; part++) begin : g_part
      (* keep *)
      always_ff @(posedge core_clk or negedge core_rst_n) begin
        if (!core_rst_n) begin
          part_pick_q[part]     <= '0;
          convert_valid_q[part] <= 1'b0;
        end else begin
          part_pick_q[part]     <= bank_pick_q[slot];
          convert_valid_q[part] <= tag_q[READ_LATENCY-2].valid;
        end
      end
    end

    always_comb begin
      slot_data[slot] = '0;
      for (int unsigned bank = 0; bank < 4; bank++) begin
        slot_data[slot][ENTRY_W-1-:UPPER_W] = slot_data[slot][ENTRY_W-1-:UPPER_W]
            | (bank_data[bank][ENTRY_W-1-:UPPER_W] & {UPPER_W{part_pick_q[1][bank]}});
        slot_data[slot][WORD_W-1:0] = slot_data[slot][WORD_W-1:0]
            | (bank_data[bank][WORD_W-1:0] & {WORD_W{part_pick_q[0][bank]}});
      end
    end

    assign {exponent, word} = slot_data[slot];

    ctg_rfft_convert u_convert (
        .core_clk      (core_clk),
        .core_rst_n    (core_rst_n),
        .in_valid      (convert_valid_q),
        .in_word       (word),
        .in_exponent   (exponent),
        .in_range_shift(tag_q[READ_LATENCY-1].range_shift),
        .out_sample    (converted[slot])
    );
  end

  assign reorder_transpose_valid   = tag_q[PIPE_LATENCY-1].valid;
  assign reorder_transpose_half    = tag_q[PIPE_LATENCY-1].half;
  assign reorder_transpose_lane    = tag_q[PIPE_LATENCY-1].lane;
  assign reorder_transpose_pair    = tag_q[PIPE_LATENCY-1].pair;
  assign reorder_transpose_data[0] = converted[0];
  assign reorder_transpose_data[1] = converted[1];

  // CHIRP HAND-OFF
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      done_job_q <= '0;
    end else if (job_pop) begin
      done_job_q <= job;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      reorder_done_valid <= 1'b0;
      reorder_done_job   <= '0;
    end else begin
      reorder_done_valid <= zero_pass || tag_q[PIPE_LATENCY-1].done;
      if (zero_pass) begin
        reorder_done_job <= job;
      end else if (tag_q[PIPE_LATENCY-1].done) begin
        reorder_done_job <= done_job_q;
      end
    end
  end

  assign reorder_engine_drained = !job_valid && (done_pending == '0);

  assign reorder_idle = !job_valid && (done_pending == '0) && !reorder_done_valid
      && (lane_full_q == '0);

  logic unused_job_level;

  assign unused_job_level = ^job_level;

  // FUNCTIONS

  function automatic logic [LOG2_N_MAX-1:0] bit_reverse(input logic [LOG2_N_MAX-1:0] value);
    logic [LOG2_N_MAX-1:0] result;
    for (int unsigned i = 0; i < LOG2_N_MAX; i++) begin
      result[i] = value[LOG2_N_MAX-1-i];
    end
    return result;
  endfunction

  // One-hot bank {k[L-1], k[0]} of bin k
  function automatic logic [3:0] bank_select(input logic [COUNT_W-1:0] bin,
                                             input logic [LOG2_SIZE_W-1:0] log2_size);
    logic upper;
    upper = bin[log2_size-1'b1];
    return 4'b0001 << {upper, bin[0]};
  endfunction

  function automatic logic [ROW_W-1:0] row_select(input logic [COUNT_W-1:0] bin,
                                                  input logic [LOG2_SIZE_W-1:0] log2_size);
    logic [COUNT_W-1:0] mask;
    mask = (COUNT_W'(1) << (log2_size - LOG2_SIZE_W'(2))) - 1'b1;
    return ROW_W'((bin >> 1) & mask);
  endfunction

endmodule
