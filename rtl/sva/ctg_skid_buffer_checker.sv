// Checker bound to ctg_skid_buffer.
module ctg_skid_buffer_checker #(
    parameter  int unsigned WIDTH      = 8,
    parameter  int unsigned GROUP_BITS = 48,
    localparam int unsigned GROUPS     = (WIDTH + GROUP_BITS - 1) / GROUP_BITS
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              in_valid,
    input logic              in_ready,
    input logic [ WIDTH-1:0] in_data,
    input logic              out_valid,
    input logic              out_ready,
    input logic [ WIDTH-1:0] out_data,
    input logic [       1:0] held,
    input logic [GROUPS-1:0] group_full,
    input logic [GROUPS-1:0] group_write,
    input logic [GROUPS-1:0] group_read
);

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  // REFERENCE QUEUE
  logic [1:0][WIDTH-1:0] model_q;
  logic [1:0]            count_q;
  logic                  push;
  logic                  pop;

  assign push = in_valid && in_ready && !clear;
  assign pop  = out_valid && out_ready && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) model_q[0] <= model_q[1];
    if (push) model_q[1'(count_q-2'(pop))] <= in_data;
  end

  // ORDER AND CONTENTS
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= 2'd2)
  else $error("buffer holds more than two entries");

  a_flags_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'($countones(
      held
  )) == 32'(count_q) && out_valid == (count_q != '0))
  else $error("entry flags disagree with the entries written and read");

  a_head_data :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == model_q[0])
  else $error("entry presented out of order or changed");

  // THROUGHPUT
  // The producer is held back only by two entries, never by one.
  a_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) count_q < 2'd2 |-> in_ready)
  else $error("producer stalled with an entry free");

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready && !clear |=> out_valid && $stable(
      out_data
  ))
  else $error("presented entry withdrawn before it was taken");

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count_q == 2'd2);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop && count_q == 2'd1);

  // GROUPS
  // Every group holds the state of the whole buffer, so each one must count the entries of
  // the reference queue and point where group 0 points.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    a_group_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      (group_full[g] ? 2'd2 : 2'(group_write[g] != group_read[g])) == count_q)
    else $error("group state disagrees with the entries written and read");

    a_group_equal :
    assert property (@(posedge clk) disable iff (!rst_n)
      group_full[g] == group_full[0] && group_write[g] == group_write[0] &&
      group_read[g] == group_read[0])
    else $error("group state differs from group 0");
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
