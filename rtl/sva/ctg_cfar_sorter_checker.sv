// Checker bound to ctg_cfar_sorter.
module ctg_cfar_sorter_checker
  import ctg_pkg::*;
  import ctg_cfar_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic [OS_CELLS-1:0][OS_VALUE_W-1:0] window_q,
    input logic [OS_CELLS-1:0][OS_VALUE_W-1:0] next_q
);

  logic window_sorted;
  logic next_sorted;

  always_comb begin
    window_sorted = 1'b1;
    next_sorted   = 1'b1;
    for (int j = 0; j + 1 < OS_CELLS; j++) begin
      window_sorted &= window_q[j] <= window_q[j+1];
      next_sorted &= next_q[j] <= next_q[j+1];
    end
  end

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  // ORDER
  a_window_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) window_sorted)
  else $error("OS window out of order");

  a_next_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) next_sorted)
  else $error("next-row OS window out of order");

  /* verilator lint_on SYNCASYNCNET */

endmodule
