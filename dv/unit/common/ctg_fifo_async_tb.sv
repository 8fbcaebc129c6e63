// Testbench top for ctg_fifo_async with a reset synchronizer on each side.
module ctg_fifo_async_tb #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned LOG2_DEPTH = 3
) (
    input  logic             wr_clk,
    input  logic             wr_rst_raw_n,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,
    output logic             wr_overflow,
    output logic             wr_rst_n,
    input  logic             rd_clk,
    input  logic             rd_rst_raw_n,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data,
    output logic             rd_rst_n
);

  ctg_rst_sync u_wr_rst_sync (
      .clk(wr_clk),
      .rst_n_in(wr_rst_raw_n),
      .rst_n_out(wr_rst_n)
  );

  ctg_rst_sync u_rd_rst_sync (
      .clk(rd_clk),
      .rst_n_in(rd_rst_raw_n),
      .rst_n_out(rd_rst_n)
  );

  ctg_fifo_async #(
      .WIDTH(WIDTH),
      .LOG2_DEPTH(LOG2_DEPTH)
  ) u_dut (
      .wr_clk(wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data(wr_data),
      .wr_overflow(wr_overflow),
      .rd_clk(rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data(rd_data)
  );

endmodule
