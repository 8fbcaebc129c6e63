// Checker bound to ctg_ram_1r1w.
module ctg_ram_1r1w_checker #(
    parameter  int unsigned DEPTH         = 256,
    parameter  int unsigned ADDR_COPIES   = 1,
    parameter  int unsigned ENABLE_COPIES = 1,
    localparam int unsigned ADDR_W        = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                                 clk,
    input logic [ENABLE_COPIES-1:0]             wr_en,
    input logic [  ADDR_COPIES-1:0][ADDR_W-1:0] wr_addr,
    input logic [ENABLE_COPIES-1:0]             rd_en,
    input logic [  ADDR_COPIES-1:0][ADDR_W-1:0] rd_addr
);

  for (genvar c = 0; c < ADDR_COPIES; c++) begin : g_copy
    localparam int unsigned ENABLE = (ENABLE_COPIES == 1) ? 0 : c;

    a_wr_addr_in_range :
    assert property (@(posedge clk) wr_en[ENABLE] |-> 32'(wr_addr[c]) < DEPTH)
    else $error("write address beyond the RAM depth");

    a_rd_addr_in_range :
    assert property (@(posedge clk) rd_en[ENABLE] |-> 32'(rd_addr[c]) < DEPTH)
    else $error("read address beyond the RAM depth");
  end

endmodule
