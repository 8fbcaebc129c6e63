// Lane-to-bin transpose ping-pong and the bin stream toward the BFP encoder.
module ctg_rfft_transpose
  import ctg_pkg::*;
  import ctg_rfft_pkg::*;
#(
    parameter int unsigned LANES      = NUM_RX,
    parameter int unsigned LOG2_N_MAX = LOG2_FFT_N_MAX
) (
    input logic core_clk,
    input logic core_rst_n,
    input logic engine_transpose_claim,
    input logic engine_transpose_half,
    output logic [1:0] transpose_engine_free,
    input logic reorder_transpose_valid,
    input logic reorder_transpose_half,
    input logic [$clog2(NUM_RX)-1:0] reorder_transpose_lane,
    input logic [BIN_W-2:0] reorder_transpose_pair,
    input logic [1:0][2*SAMPLE_W-1:0] reorder_transpose_data,
    input logic reorder_done_valid,
    input ctg_rfft_job_t reorder_done_job,
    output logic rfft_bfp_valid,
    input logic rfft_bfp_ready,
    output ctg_bin_t rfft_bfp_bin,
    output logic rfft_bfp_chirp_valid,
    input logic rfft_bfp_chirp_ready,
    output ctg_chirp_t rfft_bfp_chirp,
    output logic transpose_idle,
    output logic done_in_ready,  // for the bound checker
    output logic bin_overflow  // for the bound checker
);

  localparam int unsigned LANE_W = $clog2(NUM_RX);
  localparam int unsigned LANE_BITS = 2 * SAMPLE_W;
  localparam int unsigned WORD_W = 2 * LANE_BITS;  // bins 2p and 2p + 1 of one lane
  localparam int unsigned GROUPS = (LANES > 4) ? LANES / 4 : 1;  // copies of the controls
  localparam int unsigned GROUP_LANES = LANES / GROUPS;
  localparam int unsigned GROUP_SHIFT = $clog2(GROUP_LANES);
  localparam int unsigned ADDR_W = LOG2_N_MAX;  // half and pair
  localparam int unsigned JOB_W = $bits(ctg_rfft_job_t);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned READ_LATENCY = 2;

  typedef enum logic [1:0] {
    READ_IDLE   = 2'd0,
    READ_STATUS = 2'd1,
    READ_BINS   = 2'd2
  } read_state_e;

  // One write into a group of lanes
  typedef struct packed {
    logic [GROUP_LANES-1:0] enable;
    logic                   half;
    logic [PAIR_W-1:0]      pair;
    logic [WORD_W-1:0]      data;
  } group_write_t;

  // The read address of a group of lanes
  typedef struct packed {
    logic             half;
    logic [BIN_W-1:0] bin;
  } group_read_t;

  typedef struct packed {
    logic valid;
    logic zero;
    logic first;
    logic last;
    logic odd;
  } read_tag_t;

  logic          [             1:0]                               owned_q;
  read_state_e                                                    state_q;
  logic                                                           job_valid;
  ctg_rfft_job_t                                                  job;
  logic                                                           job_pop;
  logic          [             1:0]                               job_level;
  logic          [     COUNT_W-1:0]                               bin_q;
  logic                                                           issue;
  logic                                                           issue_last;
  read_tag_t                                                      tag_in;
  read_tag_t     [READ_LATENCY-1:0]                               tag_q;
  logic          [             1:0]                               inflight_q;
  logic          [ OUT_LEVEL_W-1:0]                               out_level;
  logic                                                           out_push;
  logic                                                           out_pop;
  logic          [   OUT_DEPTH-1:0]                               flag_write_slot_q;
  logic          [   OUT_DEPTH-1:0]                               flag_read_slot_q;
  logic          [   OUT_DEPTH-1:0][          1:0]                flags_q;  // first, last
  logic          [       LANES-1:0][LANE_BITS-1:0]                lane_out;
  logic          [       LANES-1:0][          1:0][LANE_BITS-1:0] bank_data;  // [lane][odd bin]
  logic          [       LANES-1:0][          1:0]                pick_q;  // [lane][odd bin]
  group_write_t  [      GROUPS-1:0]                               write_q;
  group_read_t   [      GROUPS-1:0]                               read_q;
  logic          [       LANES-1:0]                               read_enable_q;
  ctg_bin_t                                                       bin_in;
  ctg_bin_t                                                       out_bin;
  logic                                                           stage_ready;
  logic          [             1:0]                               stage_held;
  logic                                                           unused_job_level;

  // HALF OWNERSHIP
  // Claimed by the engine when it begins a chirp, free again once every bin is read.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      owned_q <= '0;
    end else begin
      if (issue && issue_last) begin
        owned_q[job.half] <= 1'b0;
      end
      if (engine_transpose_claim) begin
        owned_q[engine_transpose_half] <= 1'b1;
      end
    end
  end

  assign transpose_engine_free = ~owned_q;

  // WRITE COPIES
  // Each group of lanes has its own registered copy of the write, so no flop drives the
  // macros of more than one group. The keep stops synthesis from merging the copies.
  for (genvar group = 0; group < GROUPS; group++) begin : g_write
    (* keep *)
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        write_q[group] <= '0;
      end else begin
        for (int unsigned lane = 0; lane < GROUP_LANES; lane++) begin
          write_q[group].enable[lane] <= reorder_transpose_valid
              && (reorder_transpose_lane == LANE_W'(group * GROUP_LANES + lane));
        end
        if (reorder_transpose_valid
            && ((reorder_transpose_lane >> GROUP_SHIFT) == LANE_W'(group))) begin
          write_q[group].half <= reorder_transpose_half;
          write_q[group].pair <= reorder_transpose_pair;
          write_q[group].data <= reorder_transpose_data;
        end
      end
    end
  end

  // READ COPIES
  // The bin counter is kept once per group and the read enable once per lane, for the same
  // reason.
  for (genvar group = 0; group < GROUPS; group++) begin : g_read
    (* keep *)
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        read_q[group] <= '0;
      end else if (state_q == READ_STATUS) begin
        read_q[group].half <= job.half;
        read_q[group].bin  <= '0;
      end else if (issue) begin
        read_q[group].bin <= read_q[group].bin + 1'b1;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_read_enable
    (* keep *)
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        read_enable_q[lane] <= 1'b0;
      end else if (state_q == READ_STATUS) begin
        read_enable_q[lane] <= rfft_bfp_chirp_ready && !job.zero;
      end else if (issue) begin
        read_enable_q[lane] <= !issue_last;
      end
    end
  end

  // BANKS
  // A word holds bins 2p and 2p + 1 of one lane, so every write fills a whole word.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned GROUP = lane / GROUP_LANES;

    ctg_ram_1r1w #(
        .WIDTH       (WORD_W),
        .DEPTH       (1 << ADDR_W),
        .READ_LATENCY(READ_LATENCY)
    ) u_ram (
        .clk    (core_clk),
        .wr_en  (write_q[GROUP].enable[lane%GROUP_LANES]),
        .wr_addr({write_q[GROUP].half, write_q[GROUP].pair[ADDR_W-2:0]}),
        .wr_data(write_q[GROUP].data),
        .rd_en  (read_enable_q[lane]),
        .rd_addr({read_q[GROUP].half, read_q[GROUP].bin[ADDR_W-1:1]}),
        .rd_data(bank_data[lane])
    );
  end

  // CHIRPS READY FOR OUTPUT
  ctg_rfft_queue #(
      .WIDTH(JOB_W),
      .DEPTH(2)
  ) u_job_fifo (
      .clk      (core_clk),
      .rst_n    (core_rst_n),
      .in_valid (reorder_done_valid),
      .in_ready (done_in_ready),
      .in_data  (reorder_done_job),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job),
      .level    (job_level)
  );

  assign unused_job_level = ^{job_level, job.log2_size, job.first_bin, job.range_shift};

  // STATUS, THEN BINS
  // A status is offered only after every bin of the previous chirp has left.
  assign rfft_bfp_chirp_valid = state_q == READ_STATUS;
  assign rfft_bfp_chirp = job.chirp;

  // Reads are issued only while the output FIFO has room for them and those in flight
  assign issue = (state_q == READ_BINS)
      && ((OUT_LEVEL_W + 1)'(out_level) + (OUT_LEVEL_W + 1)'(inflight_q) < (OUT_LEVEL_W + 1)'(OUT_DEPTH));
  assign issue_last = bin_q == (job.bin_count - 1'b1);
  assign job_pop = issue && issue_last;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q <= READ_IDLE;
    end else begin
      case (state_q)
        READ_IDLE: begin
          if (job_valid && (inflight_q == '0) && (out_level == '0) && (stage_held == '0)) begin
            state_q <= READ_STATUS;
          end
        end
        READ_STATUS: begin
          if (rfft_bfp_chirp_ready) begin
            state_q <= READ_BINS;
          end
        end
        default: begin
          if (job_pop) begin
            state_q <= READ_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      bin_q <= '0;
    end else if (state_q == READ_STATUS) begin
      bin_q <= '0;
    end else if (issue) begin
      bin_q <= bin_q + 1'b1;
    end
  end

  always_comb begin
    tag_in       = '0;
    tag_in.valid = issue;
    tag_in.zero  = job.zero;
    tag_in.first = bin_q == '0;
    tag_in.last  = issue_last;
    tag_in.odd   = bin_q[0];
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tag_q <= '0;
    end else begin
      tag_q[0] <= tag_in;
      for (int unsigned i = 1; i < READ_LATENCY; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      inflight_q <= '0;
    end else if (issue != tag_q[READ_LATENCY-1].valid) begin
      inflight_q <= issue ? inflight_q + 1'b1 : inflight_q - 1'b1;
    end
  end

  // OUTPUT
  // One pick per lane and half word, each gating one lane word. The copies are kept apart.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_pick
    (* keep *)
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        pick_q[lane] <= '0;
      end else begin
        pick_q[lane][1] <= !tag_q[READ_LATENCY-2].zero && tag_q[READ_LATENCY-2].odd;
        pick_q[lane][0] <= !tag_q[READ_LATENCY-2].zero && !tag_q[READ_LATENCY-2].odd;
      end
    end
  end

  always_comb begin
    bin_in       = '0;
    bin_in.first = tag_q[READ_LATENCY-1].first;
    bin_in.last  = tag_q[READ_LATENCY-1].last;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      {bin_in.i[lane], bin_in.q[lane]} = (bank_data[lane][1] & {LANE_BITS{pick_q[lane][1]}})
          | (bank_data[lane][0] & {LANE_BITS{pick_q[lane][0]}});
    end
  end

  // OUTPUT BUFFER
  // Room for OUT_DEPTH bins. Every lane keeps its own copy of the push and the one-hot write
  // and read slots, kept apart in synthesis, so no control flop drives more than one lane
  // word. The flags keep one copy.
  assign out_push     = tag_q[READ_LATENCY-1].valid;
  assign out_pop      = (out_level != '0) && stage_ready;
  assign bin_overflow = out_push && (out_level == OUT_LEVEL_W'(OUT_DEPTH));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_level         <= '0;
      flag_write_slot_q <= OUT_DEPTH'(1);
      flag_read_slot_q  <= OUT_DEPTH'(1);
    end else begin
      if (out_push != out_pop) begin
        out_level <= out_push ? out_level + 1'b1 : out_level - 1'b1;
      end
      if (out_push) begin
        flag_write_slot_q <= rotate_slot(flag_write_slot_q);
      end
      if (out_pop) begin
        flag_read_slot_q <= rotate_slot(flag_read_slot_q);
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      flags_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < OUT_DEPTH; slot++) begin
        if (out_push && flag_write_slot_q[slot]) begin
          flags_q[slot] <= {bin_in.first, bin_in.last};
        end
      end
    end
  end

  always_comb begin
    out_bin = '0;
    for (int unsigned slot = 0; slot < OUT_DEPTH; slot++) begin
      {out_bin.first, out_bin.last} = {out_bin.first, out_bin.last}
          | (flags_q[slot] & {2{flag_read_slot_q[slot]}});
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      {out_bin.i[lane], out_bin.q[lane]} = lane_out[lane];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_out
    logic                                push_q;
    logic [OUT_DEPTH-1:0]                write_slot_q;
    logic [OUT_DEPTH-1:0]                read_slot_q;
    logic [OUT_DEPTH-1:0][LANE_BITS-1:0] word_q;

    (* keep *)
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        push_q       <= 1'b0;
        write_slot_q <= OUT_DEPTH'(1);
        read_slot_q  <= OUT_DEPTH'(1);
      end else begin
        push_q <= tag_q[READ_LATENCY-2].valid;
        if (push_q) begin
          write_slot_q <= rotate_slot(write_slot_q);
        end
        if (out_pop) begin
          read_slot_q <= rotate_slot(read_slot_q);
        end
      end
    end

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        word_q <= '0;
      end else begin
        for (int unsigned slot = 0; slot < OUT_DEPTH; slot++) begin
          if (push_q && write_slot_q[slot]) begin
            word_q[slot] <= {bin_in.i[lane], bin_in.q[lane]};
          end
        end
      end
    end

    always_comb begin
      lane_out[lane] = '0;
      for (int unsigned slot = 0; slot < OUT_DEPTH; slot++) begin
        lane_out[lane] = lane_out[lane] | (word_q[slot] & {LANE_BITS{read_slot_q[slot]}});
      end
    end
  end

  // OUTPUT STAGE
  // Two entries behind the buffer, read from flops, so rfft_bfp_ready reaches only the
  // stage's state instead of every lane's read slot, and bins still leave in consecutive
  // cycles. Groups of 72 bits keep the state eight times for a bin.
  ctg_skid_buffer #(
      .WIDTH($bits(ctg_bin_t)),
      .GROUP_BITS(72)
  ) u_out_stage (
      .clk(core_clk),
      .rst_n(core_rst_n),
      .clear(1'b0),
      .in_valid(out_level != '0),
      .in_ready(stage_ready),
      .in_data(out_bin),
      .out_valid(rfft_bfp_valid),
      .out_ready(rfft_bfp_ready),
      .out_data(rfft_bfp_bin),
      .held(stage_held)
  );

  assign transpose_idle = (state_q == READ_IDLE) && !job_valid && (owned_q == '0)
      && (inflight_q == '0) && (out_level == '0) && (stage_held == '0);

  // The bin parity of the read copies picks the half word later, from the tag
  logic [GROUPS-1:0] unused_parity;
  logic              unused_read_parity;

  for (genvar group = 0; group < GROUPS; group++) begin : g_unused
    assign unused_parity[group] = read_q[group].bin[0];
  end

  assign unused_read_parity = ^unused_parity;

  // FUNCTIONS

  function automatic logic [OUT_DEPTH-1:0] rotate_slot(input logic [OUT_DEPTH-1:0] slot);
    return {slot[OUT_DEPTH-2:0], slot[OUT_DEPTH-1]};
  endfunction

endmodule
