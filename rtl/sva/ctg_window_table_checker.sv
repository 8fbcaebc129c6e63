// Checks of the window table's table port.
module ctg_window_table_checker (
    input logic clk,
    input logic rst_n,
    input logic table_req,
    input logic table_write
);

  // A write lands a cycle after its request, so a read in the next cycle would see the
  // old word.
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) table_req && !table_write |-> !$past(
      table_req && table_write
  ))
  else $error("window table: read in the cycle after a write");

endmodule
