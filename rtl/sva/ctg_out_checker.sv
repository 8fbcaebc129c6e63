// Checker bound to ctg_out.
module ctg_out_checker
  import ctg_pkg::*;
#(
    parameter  int unsigned BUFFER_BEATS = 2048,
    localparam int unsigned PTR_W        = $clog2(BUFFER_BEATS) + 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input ctg_fe_cfg_t                   cfg_bank0,
    input ctg_fe_cfg_t                   cfg_bank1,
    input logic                          bfp_out_chirp_valid,
    input logic                          bfp_out_chirp_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input ctg_chirp_t                    bfp_out_chirp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          bfp_out_record_valid,
    input logic                          bfp_out_record_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input ctg_record_t                   bfp_out_record,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          m_axis_tvalid,
    input logic                          m_axis_tready,
    input logic        [AXIS_DATA_W-1:0] m_axis_tdata,
    input logic        [AXIS_KEEP_W-1:0] m_axis_tkeep,
    input logic                          m_axis_tlast,
    input logic                          out_seq_chirp_done,
    input logic                          out_seq_chirp_drop,
    input ctg_chirp_t                    out_seq_chirp,
    input logic                          out_seq_idle,
    input logic        [      PTR_W-1:0] packer_sender_commit,
    input logic        [      PTR_W-1:0] sender_packer_read,
    input logic                          prefetch_push,
    input logic                          prefetch_ready
);

  // The reset only disables the properties here and is never sampled by a flop. The
  // checker reads a few fields of the wide ports and signals only.
  /* verilator lint_off SYNCASYNCNET */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned BEAT_COUNT_W = 9;
  localparam int unsigned TALLY_W = 16;

  typedef logic [AXIS_DATA_W/8-1:0][7:0] beat_t;

  ctg_fe_cfg_t                    bank;
  logic                           chirp_in;
  logic                           record_in;
  logic                           beat_out;
  beat_t                          beat;
  logic                           in_open_q;
  logic        [      PAIR_W-1:0] pair_index_q;
  logic        [     COUNT_W-1:0] pairs_q;
  logic                           in_packet_q;
  logic        [BEAT_COUNT_W-1:0] beat_index_q;
  logic        [BEAT_COUNT_W-1:0] packet_beats_q;
  logic        [     TALLY_W-1:0] chirps_taken_q;
  logic        [     TALLY_W-1:0] chirps_reported_q;
  logic        [             6:0] header_pairs;

  assign bank      = bfp_out_chirp.desc.generation[0] ? cfg_bank1 : cfg_bank0;
  assign chirp_in  = bfp_out_chirp_valid && bfp_out_chirp_ready;
  assign record_in = bfp_out_record_valid && bfp_out_record_ready;
  assign beat_out  = m_axis_tvalid && m_axis_tready;
  assign beat      = m_axis_tdata;

  // STREAM HANDSHAKE
  ctg_handshake_checker #(
      .WIDTH(AXIS_DATA_W + AXIS_KEEP_W + 1)
  ) u_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axis_tvalid),
      .ready(m_axis_tready),
      .data ({m_axis_tdata, m_axis_tkeep, m_axis_tlast})
  );

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid)
  else $error("tvalid high in reset");

  a_valid_low_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !m_axis_tvalid)
  else $error("tvalid high in the first cycle after reset");

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tkeep == '1)
  else $error("tkeep not all ones");

  // PACKET SHAPE
  // The packet length is taken from the header's range-bin count in beat 2.
  assign header_pairs = beat[3][7:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q    <= 1'b0;
      beat_index_q   <= '0;
      packet_beats_q <= '0;
    end else if (beat_out) begin
      in_packet_q  <= !m_axis_tlast;
      beat_index_q <= m_axis_tlast ? '0 : beat_index_q + 1'b1;
      if (beat_index_q == BEAT_COUNT_W'(2)) begin
        packet_beats_q <= BEAT_COUNT_W'(3) + BEAT_COUNT_W'(3'((header_pairs + 7'd15) >> 4))
                          + {header_pairs, 2'b00};
      end
    end
  end

  a_valid_inside_packet :
  assert property (@(posedge clk) disable iff (!rst_n) in_packet_q |-> m_axis_tvalid)
  else $error("tvalid fell inside a packet");

  a_header_version :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_out && (beat_index_q == '0) |-> (beat[14] == 8'd1) && !m_axis_tlast)
  else $error("header version is not 1");

  a_packet_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_out && (beat_index_q == BEAT_COUNT_W'(2)) |-> (beat[2] == 8'd0) && (header_pairs != '0)
                                                       && (header_pairs <= 7'd64) && !beat[3][0])
  else $error("header range-bin count is not 2 P with P in 1 to 64");

  a_packet_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_out && (beat_index_q > BEAT_COUNT_W'(2)) |->
      (m_axis_tlast == (beat_index_q == packet_beats_q - 1'b1)))
  else $error("tlast not on the last beat of the packet");

  // RECORD INTAKE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open_q    <= 1'b0;
      pair_index_q <= '0;
      pairs_q      <= '0;
    end else begin
      if (chirp_in) begin
        in_open_q    <= 1'b1;
        pair_index_q <= '0;
        pairs_q      <= bank.rfft.bin_count >> 1;
      end else if (record_in) begin
        in_open_q    <= !bfp_out_record.last;
        pair_index_q <= pair_index_q + 1'b1;
      end
    end
  end

  a_bank_settings :
  assert property (@(posedge clk) disable iff (!rst_n)
    chirp_in |-> (bank.out.packet_pairs != '0) && (bank.out.packet_pairs <= 7'd64)
                 && (bank.rfft.bin_count >= COUNT_W'(2)) && !bank.rfft.bin_count[0])
  else $error("chirp taken with PACKET_PAIRS or BIN_COUNT outside the valid settings");

  a_record_in_chirp :
  assert property (@(posedge clk) disable iff (!rst_n) record_in |-> in_open_q)
  else $error("record taken outside a chirp");

  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_in |-> (bfp_out_record.pair == pair_index_q)
                  && (bfp_out_record.last == (COUNT_W'(pair_index_q) == pairs_q - 1'b1)))
  else $error("record pair or last flag does not match BIN_COUNT");

  // The packer writes a record's exponent byte in the cycle of its take from copies of the
  // port loaded a cycle before, and reads the bank a cycle after the chirp status.
  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n) bfp_out_record_ready |-> bfp_out_record_valid)
  else $error("record ready raised without a record held");

  logic        chirp_in_q;
  logic        taken_generation_q;
  ctg_fe_cfg_t taken_bank_q;
  ctg_fe_cfg_t taken_bank_now;

  always_ff @(posedge clk) begin
    chirp_in_q <= chirp_in;
    if (chirp_in) begin
      taken_generation_q <= bfp_out_chirp.desc.generation[0];
      taken_bank_q       <= bank;
    end
  end

  assign taken_bank_now = taken_generation_q ? cfg_bank1 : cfg_bank0;

  a_bank_held :
  assert property (@(posedge clk) disable iff (!rst_n) chirp_in_q |-> taken_bank_now == taken_bank_q)
  else $error("bank of a taken chirp changed in the next cycle");

  // BUFFER
  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (packer_sender_commit - sender_packer_read) <= PTR_W'(BUFFER_BEATS))
  else $error("packet buffer overfilled");

  a_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_push |-> prefetch_ready)
  else $error("prefetch FIFO refused a beat");

  // REPORTS
  // Every chirp taken is reported once, as done or as dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chirps_taken_q    <= '0;
      chirps_reported_q <= '0;
    end else begin
      if (chirp_in) begin
        chirps_taken_q <= chirps_taken_q + 1'b1;
      end
      if (out_seq_chirp_done || out_seq_chirp_drop) begin
        chirps_reported_q <= chirps_reported_q + 1'b1;
      end
    end
  end

  a_report_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_seq_chirp_done && out_seq_chirp_drop))
  else $error("chirp reported done and dropped together");

  a_reports_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (chirps_taken_q - chirps_reported_q) <= TALLY_W'(BUFFER_BEATS))
  else $error("more chirps reported than taken");

  a_idle_all_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_seq_idle |-> (chirps_taken_q == chirps_reported_q) && !m_axis_tvalid && !in_open_q)
  else $error("idle with a chirp not yet reported");

  // Reports come in the order the statuses were taken and carry every field but the
  // descriptor's close flag. A chirp takes at least eight buffer beats, so no more than
  // STATUS_QUEUE chirps are ever in the unit.
  localparam int unsigned STATUS_QUEUE = 512;
  localparam int unsigned QUEUE_INDEX_W = $clog2(STATUS_QUEUE);

  ctg_chirp_t status_queue_q  [STATUS_QUEUE];
  ctg_chirp_t report_expected;
  ctg_chirp_t report_seen;

  always_ff @(posedge clk) begin
    if (chirp_in) begin
      status_queue_q[chirps_taken_q[QUEUE_INDEX_W-1:0]] <= bfp_out_chirp;
    end
  end

  always_comb begin
    report_expected            = status_queue_q[chirps_reported_q[QUEUE_INDEX_W-1:0]];
    report_expected.desc.close = 1'b0;
    report_seen                = out_seq_chirp;
    report_seen.desc.close     = 1'b0;
  end

  a_status_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (chirps_taken_q - chirps_reported_q) <= TALLY_W'(STATUS_QUEUE))
  else $error("more chirps in ctg_out than the checker's status queue holds");

  a_report_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_seq_chirp_done || out_seq_chirp_drop |-> report_seen == report_expected)
  else $error("reported chirp status is not the next one taken");

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) out_seq_chirp_drop);

  c_stall_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    bfp_out_record_valid && !bfp_out_record_ready && !m_axis_tready);

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ctg_out ctg_out_checker #(
    .BUFFER_BEATS(BUFFER_BEATS)
) u_out_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_bank0(cfg_bank0),
    .cfg_bank1(cfg_bank1),
    .bfp_out_chirp_valid(bfp_out_chirp_valid),
    .bfp_out_chirp_ready(bfp_out_chirp_ready),
    .bfp_out_chirp(bfp_out_chirp),
    .bfp_out_record_valid(bfp_out_record_valid),
    .bfp_out_record_ready(bfp_out_record_ready),
    .bfp_out_record(bfp_out_record),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tkeep(m_axis_tkeep),
    .m_axis_tlast(m_axis_tlast),
    .out_seq_chirp_done(out_seq_chirp_done),
    .out_seq_chirp_drop(out_seq_chirp_drop),
    .out_seq_chirp(out_seq_chirp),
    .out_seq_idle(out_seq_idle),
    .packer_sender_commit(packer_sender_commit),
    .sender_packer_read(sender_packer_read),
    .prefetch_push(u_sender.read_stage_q[1]),
    .prefetch_ready(u_sender.prefetch_ready)
);
