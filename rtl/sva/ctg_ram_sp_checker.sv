// Checker bound to ctg_ram_sp.
module ctg_ram_sp_checker #(
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              en,
    input logic [ADDR_W-1:0] addr
);

  a_addr_in_range :
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH)
  else $error("address beyond the RAM depth");

endmodule
