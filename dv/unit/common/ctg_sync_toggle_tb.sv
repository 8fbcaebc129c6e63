// Testbench top for ctg_sync_toggle with a reset synchronizer on each side.
module ctg_sync_toggle_tb (
    input  logic src_clk,
    input  logic src_rst_raw_n,
    input  logic src_pulse,
    output logic src_rst_n,
    input  logic dst_clk,
    input  logic dst_rst_raw_n,
    output logic dst_pulse,
    output logic dst_rst_n
);

  ctg_rst_sync u_src_rst_sync (
      .clk(src_clk),
      .rst_n_in(src_rst_raw_n),
      .rst_n_out(src_rst_n)
  );

  ctg_rst_sync u_dst_rst_sync (
      .clk(dst_clk),
      .rst_n_in(dst_rst_raw_n),
      .rst_n_out(dst_rst_n)
  );

  ctg_sync_toggle u_dut (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_pulse(src_pulse),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_pulse(dst_pulse)
  );

endmodule
