// Checker bound to ctg_fifo_async.
module ctg_fifo_async_checker #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned LOG2_DEPTH = 3,
    parameter int unsigned COPIES = 1,
    localparam int unsigned DEPTH = 1 << LOG2_DEPTH,
    localparam int unsigned PTR_W = LOG2_DEPTH + 1
) (
    input logic                         wr_clk,
    input logic                         wr_rst_n,
    input logic                         wr_valid,
    input logic                         wr_ready,
    input logic [ WIDTH-1:0]            wr_data,
    input logic                         wr_overflow,
    input logic                         rd_clk,
    input logic                         rd_rst_n,
    input logic                         rd_valid,
    input logic                         rd_ready,
    input logic [ WIDTH-1:0]            rd_data,
    input logic                         rst_both_n,
    input logic [       1:0]            wr_state,
    input logic                         wr_open,
    input logic                         wr_clear,
    input logic [ PTR_W-1:0]            wr_bin_q,
    input logic [ PTR_W-1:0]            wr_gray_q,
    input logic [ PTR_W-1:0]            wr_rd_bin_q,
    input logic [       1:0]            rd_state,
    input logic                         rd_open,
    input logic                         rd_clear,
    input logic                         rd_load,
    input logic [ PTR_W-1:0]            rd_bin_q,
    input logic [ PTR_W-1:0]            rd_gray_q,
    input logic [ PTR_W-1:0]            rd_wr_bin_next,
    input logic                         rd_avail_q,
    input logic                         rd_out_valid_q,
    input logic [COPIES-1:0]            rd_avail_copy_q,
    input logic [COPIES-1:0]            rd_out_valid_copy_q,
    input logic [COPIES-1:0][DEPTH-1:0] rd_slot_copy_q
);

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  localparam logic [1:0] STATE_OPEN = 2'b00;

  logic [PTR_W-1:0] wr_level;
  logic [PTR_W-1:0] rd_level;
  logic [PTR_W-1:0] rd_wr_bin_q;

  // The write pointer as the read side last loaded it
  always_ff @(posedge rd_clk or negedge rst_both_n) begin
    if (!rst_both_n) begin
      rd_wr_bin_q <= '0;
    end else begin
      rd_wr_bin_q <= rd_wr_bin_next;
    end
  end

  assign wr_level = wr_bin_q - wr_rd_bin_q;
  assign rd_level = rd_wr_bin_q - rd_bin_q;

  // WRITE SIDE
  a_no_push_when_full :
  assert property (@(posedge wr_clk) disable iff (!rst_both_n)
    wr_valid && wr_ready |-> wr_level < PTR_W'(DEPTH))
  else $error("push while full");

  a_wr_level_bound :
  assert property (@(posedge wr_clk) disable iff (!rst_both_n)
    wr_open |-> wr_level <= PTR_W'(DEPTH))
  else $error("write-side level above depth");

  a_overflow_pulse :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_overflow == (wr_valid && !wr_ready))
  else $error("wr_overflow does not match the refused write");

  a_wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (!rst_both_n) !wr_clear |=> $countones(
      wr_gray_q ^ $past(wr_gray_q)
  ) <= 1)
  else $error("write pointer moved by more than one gray step");

  a_wr_clear_unseen :
  assert property (@(posedge wr_clk) disable iff (!rst_both_n) wr_clear |-> rd_state != STATE_OPEN)
  else $error("write pointer cleared while the read side samples it");

  a_wr_state_step :
  assert property (@(posedge wr_clk) disable iff (!rst_both_n) 1'b1 |=> $countones(
      wr_state ^ $past(wr_state)
  ) <= 1)
  else $error("write gate state moved by two bits");

  // READ SIDE
  a_no_pop_when_empty :
  assert property (@(posedge rd_clk) disable iff (!rst_both_n) rd_load |-> rd_level != '0)
  else $error("pop while empty");

  a_rd_level_bound :
  assert property (@(posedge rd_clk) disable iff (!rst_both_n)
    rd_open |-> rd_level <= PTR_W'(DEPTH))
  else $error("read-side level above depth");

  a_rd_held :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
    rd_valid && !rd_ready |=> (rd_valid && $stable(
      rd_data
  )) || !rd_open)
  else $error("read word changed while not taken");

  // The output register loads only while empty, so a word taken is never followed by another
  // in the next cycle and rd_ready reaches no load, pointer or copy of the read side.
  a_rd_load_empty :
  assert property (@(posedge rd_clk) disable iff (!rst_both_n) rd_load |-> !rd_out_valid_q)
  else $error("output register loaded while holding a word");

  a_rd_pop_gap :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_valid && rd_ready |=> !rd_valid)
  else $error("two words taken in consecutive cycles");

  a_rd_valid_kept :
  assert property (@(posedge rd_clk) disable iff (!rst_both_n)
    rd_out_valid_q && !(rd_valid && rd_ready) && rd_open |=> rd_out_valid_q || !rd_open)
  else $error("output word dropped without a take");

  a_rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (!rst_both_n) !rd_clear |=> $countones(
      rd_gray_q ^ $past(rd_gray_q)
  ) <= 1)
  else $error("read pointer moved by more than one gray step");

  a_rd_clear_unseen :
  assert property (@(posedge rd_clk) disable iff (!rst_both_n) rd_clear |-> wr_state != STATE_OPEN)
  else $error("read pointer cleared while the write side samples it");

  a_rd_state_step :
  assert property (@(posedge rd_clk) disable iff (!rst_both_n) 1'b1 |=> $countones(
      rd_state ^ $past(rd_state)
  ) <= 1)
  else $error("read gate state moved by two bits");

  // READ COPIES
  a_rd_avail :
  assert property (@(posedge rd_clk) disable iff (!rst_both_n)
    rd_avail_q == (rd_open && (rd_bin_q != rd_wr_bin_q)))
  else $error("read availability differs from the pointers");

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    a_rd_copy_equal :
    assert property (@(posedge rd_clk) disable iff (!rst_both_n)
      rd_avail_copy_q[c] == rd_avail_q && rd_out_valid_copy_q[c] == rd_out_valid_q
      && rd_slot_copy_q[c] == (DEPTH'(1) << rd_bin_q[LOG2_DEPTH-1:0]))
    else $error("read copy differs from the read-side state");
  end

  // ORDER
  // Each side counts its own transfers and restarts with its pointer clear, so a copy of every
  // word written must come out at the same count on the read side.
  localparam int unsigned COPY_W = PTR_W + 1;

  logic [ WIDTH-1:0] copy_q    [1 << COPY_W];
  logic [COPY_W-1:0] copy_wr_q;
  logic [COPY_W-1:0] copy_rd_q;

  always_ff @(posedge wr_clk or negedge rst_both_n) begin
    if (!rst_both_n) begin
      copy_wr_q <= '0;
    end else if (wr_clear) begin
      copy_wr_q <= '0;
    end else if (wr_valid && wr_ready) begin
      copy_wr_q <= copy_wr_q + 1'b1;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_valid && wr_ready) copy_q[copy_wr_q] <= wr_data;
  end

  always_ff @(posedge rd_clk or negedge rst_both_n) begin
    if (!rst_both_n) begin
      copy_rd_q <= '0;
    end else if (rd_clear) begin
      copy_rd_q <= '0;
    end else if (rd_valid && rd_ready) begin
      copy_rd_q <= copy_rd_q + 1'b1;
    end
  end

  a_order_kept :
  assert property (@(posedge rd_clk) disable iff (!rst_both_n)
    rd_valid && rd_ready |-> rd_data == copy_q[copy_rd_q])
  else $error("word out of order, lost or duplicated");

  /* verilator lint_on SYNCASYNCNET */

endmodule
