// Checker bound to ctg_out_list.
module ctg_out_list_checker
  import ctg_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              seq_out_start,
    input logic              seq_be_abort,
    input logic              out_seq_done,
    input logic              out_seq_idle,
    input logic              out_cfar_rd_valid,
    input logic              out_cube_list_aw_valid,
    input logic              out_cube_list_aw_ready,
    input ctg_cube_list_aw_t out_cube_list_aw,
    input logic              out_cube_list_w_valid,
    input logic              out_cube_list_w_ready,
    input ctg_cube_list_w_t  out_cube_list_w
);

  localparam int unsigned BEAT_BYTES = 32;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned OPEN_W = 4;

  logic              running_q;
  logic [OPEN_W-1:0] bursts_open_q;  // addressed, last beat not yet sent
  logic              aw_take;
  logic              last_take;

  // CHANNEL RULES
  ctg_handshake_checker #(
      .WIDTH($bits(ctg_cube_list_aw_t))
  ) u_aw_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_cube_list_aw_valid),
      .ready(out_cube_list_aw_ready),
      .data (out_cube_list_aw)
  );

  ctg_handshake_checker #(
      .WIDTH($bits(ctg_cube_list_w_t))
  ) u_w_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_cube_list_w_valid),
      .ready(out_cube_list_w_ready),
      .data (out_cube_list_w)
  );

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  // FRAME
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (out_seq_done || (seq_be_abort && out_seq_idle)) begin
      running_q <= 1'b0;
    end else if (seq_out_start) begin
      running_q <= 1'b1;
    end
  end

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) out_seq_done |-> running_q)
  else $error("DETECTIONS without a list in progress");

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_out_start |-> out_seq_idle)
  else $error("list start while the writer is busy");

  a_reads_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) out_cfar_rd_valid |-> !out_seq_idle)
  else $error("list read with no list in progress");

  // BURST SHAPE
  a_burst_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_cube_list_aw_valid |-> out_cube_list_aw.addr[4:0] == '0)
  else $error("list burst not on a 32-byte beat");

  a_burst_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_cube_list_aw_valid |-> 32'(out_cube_list_aw.addr[11:0])
        + (32'(out_cube_list_aw.len) + 1) * BEAT_BYTES <= PAGE_BYTES)
  else $error("list burst crosses a 4 KB boundary");

  // BEATS AFTER THEIR ADDRESS
  assign aw_take   = out_cube_list_aw_valid && out_cube_list_aw_ready;
  assign last_take = out_cube_list_w_valid && out_cube_list_w_ready && out_cube_list_w.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_open_q <= '0;
    end else begin
      bursts_open_q <= bursts_open_q + OPEN_W'(aw_take) - OPEN_W'(last_take);
    end
  end

  a_beat_addressed :
  assert property (@(posedge clk) disable iff (!rst_n) out_cube_list_w_valid |-> bursts_open_q != '0)
  else $error("list write beat before its burst address was taken");

  a_idle_with_bursts_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_seq_idle |-> bursts_open_q == '0 && !out_cube_list_aw_valid)
  else $error("writer idle with a burst open");

  /* verilator lint_on SYNCASYNCNET */

endmodule
