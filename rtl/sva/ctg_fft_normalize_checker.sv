// Shift lookahead invariants of one stage normalizer.
module ctg_fft_normalize_checker (
    input logic clk,
    input logic rst_n,
    input logic measured_pair,
    input logic block_start,
    input logic fifo_push,
    input logic fifo_in_ready,
    input logic fifo_pop,
    input logic fifo_out_valid
);

  // Every sub-block finds its shift already measured
  a_shift_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    measured_pair && block_start |-> fifo_out_valid)
  else $error("normalizer: shift of a sub-block not measured in time");

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_out_valid)
  else $error("normalizer: shift FIFO popped while empty");

  // Two parents in flight at most, so the FIFO never refuses a shift
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_in_ready)
  else $error("normalizer: shift FIFO full");

endmodule

bind ctg_fft_normalize ctg_fft_normalize_checker u_normalize_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .measured_pair (measured_pair),
    .block_start   (block_start),
    .fifo_push     (fifo_push),
    .fifo_in_ready (fifo_in_ready),
    .fifo_pop      (fifo_pop),
    .fifo_out_valid(fifo_out_valid)
);
