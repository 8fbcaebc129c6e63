// Checker bound to ctg_fifo_sync.
module ctg_fifo_sync_checker #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned COPIES  = 1,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1),
    localparam int unsigned ADDR_W  = $clog2(DEPTH)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           clear,
    input logic                           in_valid,
    input logic                           in_ready,
    input logic [  WIDTH-1:0]             in_data,
    input logic                           out_valid,
    input logic                           out_ready,
    input logic [  WIDTH-1:0]             out_data,
    input logic [LEVEL_W-1:0]             level,
    // The FIFO's counters and their copies. A bind that leaves them open checks nothing here.
    input logic [ ADDR_W-1:0]             wr_addr_q = '0,
    input logic [ ADDR_W-1:0]             rd_addr_q = '0,
    input logic                           read_valid_q = 1'b0,
    input logic [ COPIES-1:0][ADDR_W-1:0] wr_addr_copy_q = '0,
    input logic [ COPIES-1:0][ADDR_W-1:0] rd_addr_copy_q = '0,
    input logic [ COPIES-1:0]             read_valid_copy_q = '0
);

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  logic               push;
  logic               pop;
  logic [LEVEL_W-1:0] level_expected;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign level_expected = level + LEVEL_W'(push) - LEVEL_W'(pop);

  // FULL AND EMPTY
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> level < LEVEL_W'(DEPTH))
  else $error("push while full");

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    !clear && (level < LEVEL_W'(DEPTH)) |-> in_ready)
  else $error("in_ready low with room left");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> level != '0)
  else $error("out_valid while empty");

  // LEVEL
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= LEVEL_W'(DEPTH))
  else $error("level above depth");

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> level == $past(level_expected))
  else $error("level does not follow push and pop");

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> level == '0 && !out_valid)
  else $error("clear left words behind");

  // OUTPUT HELD
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready && !clear |=> out_valid && $stable(
      out_data
  ))
  else $error("output changed while not taken");

  // ORDER
  // A copy of every word taken is kept in push order, and each word leaving must match the
  // oldest copy. A pop in a clear cycle still delivers its word.
  localparam int unsigned INDEX_W = $clog2(DEPTH);

  logic [WIDTH-1:0] copy_q[DEPTH];
  logic [INDEX_W-1:0] copy_wr_q;
  logic [INDEX_W-1:0] copy_rd_q;
  logic [1:0] empty_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_wr_q <= '0;
      copy_rd_q <= '0;
    end else if (clear) begin
      copy_wr_q <= '0;
      copy_rd_q <= '0;
    end else begin
      if (push) copy_wr_q <= (copy_wr_q == INDEX_W'(DEPTH - 1)) ? '0 : copy_wr_q + 1'b1;
      if (pop) copy_rd_q <= (copy_rd_q == INDEX_W'(DEPTH - 1)) ? '0 : copy_rd_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) copy_q[copy_wr_q] <= in_data;
  end

  a_order_kept :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> out_data == copy_q[copy_rd_q])
  else $error("word out of order, lost or duplicated");

  // OUTPUT LATENCY
  // Cycles with words held and none offered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_wait_q <= '0;
    end else if (clear || out_valid || level == '0) begin
      empty_wait_q <= '0;
    end else if (empty_wait_q != 2'd3) begin
      empty_wait_q <= empty_wait_q + 1'b1;
    end
  end

  a_output_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n) empty_wait_q <= 2'd1)
  else $error("words held but none offered for two cycles");

  /* verilator lint_on SYNCASYNCNET */

  // COPIES
  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    a_copy_equal :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_addr_copy_q[c] == wr_addr_q && rd_addr_copy_q[c] == rd_addr_q
      && read_valid_copy_q[c] == read_valid_q)
    else $error("address or read valid copy differs from its counter");
  end

endmodule
