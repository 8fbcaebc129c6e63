// Checker of the list writer's order against the memory responses (full build).
module ctg_list_order_checker
  import ctg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LIST WRITER
    input logic                    seq_out_start,
    input logic                    seq_be_abort,
    input logic [  AXI_ADDR_W-1:0] list_base,
    input logic [LIST_COUNT_W-1:0] cfar_out_count,
    input logic                    out_seq_done,
    input logic                    out_seq_idle,
    input logic                    aw_valid,
    input logic                    aw_ready,
    input logic [  AXI_ADDR_W-1:0] aw_addr,
    input logic                    w_valid,
    input logic                    w_ready,
    input logic                    w_last,

    // MEMORY RESPONSES AND INTERRUPT
    input logic                m_axi_bvalid,
    input logic                m_axi_bready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic                be_irq_detections
);

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned OPEN_W = 8;
  localparam int unsigned DONE_TO_DETECTIONS = 3;  // cycles through ctg_seq

  logic                          aw_take;
  logic                          w_take;
  logic                          b_take;
  logic                          header_aw;
  logic                          start_take;
  logic [            OPEN_W-1:0] open_q;  // list bursts taken, responses not returned
  logic [            OPEN_W-1:0] unsent_q;  // list bursts taken, last beat not sent
  logic [      LIST_COUNT_W-1:0] count_q;
  logic [        AXI_ADDR_W-1:0] base_q;
  logic [      LIST_COUNT_W-1:0] record_beats_q;
  logic                          header_aw_q;
  logic                          header_answered_q;
  logic                          done_seen_q;
  logic                          aborted_q;
  logic [DONE_TO_DETECTIONS-1:0] done_pipe_q;  // the writer's done in the last cycles

  assign aw_take    = aw_valid && aw_ready;
  assign w_take     = w_valid && w_ready;
  assign b_take     = m_axi_bvalid && m_axi_bready && m_axi_bid == AXI_ID_W'(CLIENT_LIST);
  assign header_aw  = aw_valid && aw_addr == base_q;
  assign start_take = seq_out_start && !seq_be_abort && out_seq_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= '0;
      unsent_q    <= '0;
      done_pipe_q <= '0;
    end else begin
      open_q      <= open_q + OPEN_W'(aw_take) - OPEN_W'(b_take);
      unsent_q    <= unsent_q + OPEN_W'(aw_take) - OPEN_W'(w_take && w_last);
      done_pipe_q <= {done_pipe_q[DONE_TO_DETECTIONS-2:0], out_seq_done};
    end
  end

  // LIST IN PROGRESS
  // The header is the burst at the list base. Records lie above it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q           <= '0;
      base_q            <= '0;
      record_beats_q    <= '0;
      header_aw_q       <= 1'b0;
      header_answered_q <= 1'b0;
      done_seen_q       <= 1'b0;
      aborted_q         <= 1'b0;
    end else if (start_take) begin
      count_q           <= cfar_out_count;
      base_q            <= list_base;
      record_beats_q    <= '0;
      header_aw_q       <= 1'b0;
      header_answered_q <= 1'b0;
      done_seen_q       <= 1'b0;
      aborted_q         <= 1'b0;
    end else begin
      if (w_take && !header_aw_q) record_beats_q <= record_beats_q + 1'b1;
      if (aw_take && header_aw) header_aw_q <= 1'b1;
      if (b_take && header_aw_q && open_q == OPEN_W'(1)) header_answered_q <= 1'b1;
      if (out_seq_done) done_seen_q <= 1'b1;
      if (seq_be_abort && !out_seq_idle) aborted_q <= 1'b1;
    end
  end

  a_header_after_records :
  assert property (@(posedge clk) disable iff (!rst_n)
    header_aw && !out_seq_idle |-> !header_aw_q && record_beats_q == count_q && open_q == '0)
  else $error("list header addressed before every record was written and answered");

  a_no_record_after_header :
  assert property (@(posedge clk) disable iff (!rst_n) header_aw_q |-> !aw_valid)
  else $error("list burst addressed after the header");

  a_beat_addressed :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> unsent_q != '0)
  else $error("list beat offered without a burst address taken for it");

  a_done_after_header_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_seq_done |-> header_answered_q && !done_seen_q)
  else $error("list done without the header's response, or twice");

  a_no_done_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) out_seq_done |-> !aborted_q)
  else $error("list done after an abort");

  a_idle_bursts_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_seq_idle |-> unsent_q == '0 && !aw_valid && !w_valid)
  else $error("list writer idle with a burst addressed and not sent");

  a_detections_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_irq_detections |-> done_pipe_q[DONE_TO_DETECTIONS-1])
  else $error("DETECTIONS without the list writer's done");

  /* verilator lint_on SYNCASYNCNET */

endmodule
