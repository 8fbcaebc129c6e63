// Checker bound to ctg_sync_toggle.
module ctg_sync_toggle_checker (
    input logic src_clk,
    input logic src_rst_n,
    input logic src_pulse,
    input logic dst_clk,
    input logic dst_pulse,
    input logic rst_both_n,
    input logic src_toggle_q,
    input logic dst_toggle_sync,
    input logic dst_toggle_prev_q
);

  // An event is in flight while the source toggle differs from the destination's copy behind
  // the edge detector. Either reset alone keeps that copy following the toggle, so the checks
  // hold through single-side resets.
  /* verilator lint_off SYNCASYNCNET */

  logic       in_flight;
  logic [1:0] dst_wait_q;

  assign in_flight = src_toggle_q != dst_toggle_prev_q;

  // Destination edges with an event in flight, restarted at the edge that takes it past the
  // detector, because the next event may already be on its way then.
  always_ff @(posedge dst_clk or negedge rst_both_n) begin
    if (!rst_both_n) begin
      dst_wait_q <= '0;
    end else if (!in_flight || (dst_toggle_sync != dst_toggle_prev_q)) begin
      dst_wait_q <= '0;
    end else if (dst_wait_q != 2'd3) begin
      dst_wait_q <= dst_wait_q + 1'b1;
    end
  end

  a_event_spacing :
  assert property (@(posedge src_clk) disable iff (!rst_both_n)
    src_pulse && src_rst_n |-> !in_flight)
  else $error("event offered before the previous one came out");

  a_event_within_bound :
  assert property (@(posedge dst_clk) disable iff (!rst_both_n) in_flight |-> dst_wait_q <= 2'd2)
  else $error("event not through the synchronizer within three destination cycles");

  a_no_invented_event :
  assert property (@(posedge dst_clk) disable iff (!rst_both_n) dst_pulse |-> $past(
      dst_toggle_sync != dst_toggle_prev_q
  ))
  else $error("destination pulse without a source event");

  /* verilator lint_on SYNCASYNCNET */

endmodule
