// Toggle synchronizer that carries single-cycle events between clock domains.
module ctg_sync_toggle (
    input  logic src_clk,
    input  logic src_rst_n,
    input  logic src_pulse,
    input  logic dst_clk,
    input  logic dst_rst_n,
    output logic dst_pulse
);

  // Both clocks must keep running while either reset is asserted. Events must be at least
  // three destination cycles plus one source cycle apart.
  //
  // A source reset alone leaves the toggle where it is and ignores src_pulse, so the
  // destination sees no event. A destination reset alone holds dst_pulse low while the
  // synchronizer keeps following the toggle, so an event that arrives during the reset is
  // dropped and none is invented when it ends. The toggle and synchronizer are cleared
  // only while both resets are asserted.

  logic rst_both_n;
  logic src_toggle_q;
  logic dst_toggle_sync;
  logic dst_toggle_prev_q;
  logic dst_pulse_q;

  assign rst_both_n = src_rst_n | dst_rst_n;

  // SOURCE TOGGLE
  always_ff @(posedge src_clk or negedge rst_both_n) begin
    if (!rst_both_n) begin
      src_toggle_q <= 1'b0;
    end else if (src_pulse && src_rst_n) begin
      src_toggle_q <= !src_toggle_q;
    end
  end

  // DESTINATION EDGE
  ctg_sync_2ff #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_toggle_sync (
      .clk(dst_clk),
      .rst_n(rst_both_n),
      .in_async(src_toggle_q),
      .out_sync(dst_toggle_sync)
  );

  always_ff @(posedge dst_clk or negedge rst_both_n) begin
    if (!rst_both_n) begin
      dst_toggle_prev_q <= 1'b0;
    end else begin
      dst_toggle_prev_q <= dst_toggle_sync;
    end
  end

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_pulse_q <= 1'b0;
    end else begin
      dst_pulse_q <= dst_toggle_sync ^ dst_toggle_prev_q;
    end
  end

  assign dst_pulse = dst_pulse_q;

endmodule
