// Checker bound to ctg_cfar.
module ctg_cfar_checker
  import ctg_pkg::*;
  import ctg_cfar_pkg::*;
(
    input logic                                                             clk,
    input logic                                                             rst_n,
    input logic                                                             seq_cfar_start,
    input logic                                                             seq_be_abort,
    input logic                                                             cfar_seq_done,
    input logic                                                             cfar_seq_busy,
    input logic                                                             cfar_seq_idle,
    input logic                                                             seq_cfar_table_req,
    input logic                                                             dfft_cfar_cell_valid,
    input logic                                                             dfft_cfar_cell_ready,
    input ctg_rd_cell_t                                                     dfft_cfar_cell,
    input logic                                                             out_cfar_rd_valid,
    input logic            [LIST_COUNT_W-1:0]                               cfar_out_count,
    input logic                                                             cell_take,
    input ctg_rd_cell_t                                                     cell_q,
    input logic                                                             step_valid,
    input logic            [      DBIN_W-1:0]                               bin_q,
    input logic signed     [  TEST_ROW_W-1:0]                               test_row_q,
    input ctg_cfar_frame_t                                                  frame_q,
    input logic            [LIST_COUNT_W-1:0]                               list_depth_q,
    input logic                                                             reads_open_q,
    input logic            [ LINE_SLOT_W-1:0]                               cut_slot_q,
    input logic            [ LINE_SLOT_W-1:0]                               write_slot_q,
    input logic                                                             weight_table_access,
    input logic                                                             weight_ring_read,
    input logic            [             1:0]                               weight_requests,
    input logic            [             1:0]                               weight_writes,
    input logic            [             1:0][WEIGHT_INDEX_W-1:0]           weight_indices,
    input logic            [             3:0][               1:0]           row_write_enables,
    input logic            [             3:0][               1:0][DBIN_W:0] row_write_addresses
);

  logic                         running_q;
  logic                         abort_q;
  logic signed [TEST_ROW_W-1:0] arrival_row;
  logic                         unused_frame;

  assign unused_frame = ^{frame_q, cell_q};

  // CHANNEL RULES
  ctg_handshake_checker #(
      .WIDTH($bits(ctg_rd_cell_t))
  ) u_cell_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dfft_cfar_cell_valid),
      .ready(dfft_cfar_cell_ready),
      .data (dfft_cfar_cell)
  );

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  // FRAME
  // The unit registers the abort at its port and acts on it a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= seq_be_abort;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (abort_q || cfar_seq_done) begin
      running_q <= 1'b0;
    end else if (seq_cfar_start) begin
      running_q <= 1'b1;
    end
  end

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) cfar_seq_done |-> running_q)
  else $error("done without a frame in progress");

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cfar_start |-> !running_q)
  else $error("start while a frame is in progress");

  a_busy_follows_frame :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cfar_start && !abort_q |=> cfar_seq_busy)
  else $error("busy not raised after the start");

  a_start_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cfar_start |-> !abort_q)
  else $error("start in the cycle after an abort, which the registered abort would cancel");

  // The frame settings and scan counters load while the unit is idle, so a start must find
  // it idle.
  a_start_finds_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cfar_start |-> cfar_seq_idle)
  else $error("start while the unit is not idle");

  a_idle_without_frame :
  assert property (@(posedge clk) disable iff (!rst_n) cfar_seq_idle |-> !cfar_seq_busy && !step_valid)
  else $error("idle with work in progress");

  // TABLE PORT
  // ctg_seq checks busy before it sends, one cycle ahead of the request.
  a_table_refused_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cfar_seq_busy |=> !seq_cfar_table_req)
  else $error("table request while the unit is busy");

  // The access reaches the weight RAM a cycle after the port, at the latest in the cycle of
  // a start, and the ring reads of that start begin four cycles later.
  a_weight_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) weight_table_access |-> !weight_ring_read)
  else $error("table access at the weight RAM during a ring read");

  // COPIES
  // The weight RAM and the Doppler row buffers take equal copies of each request, enable
  // and address.
  a_weight_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      weight_requests[1] == weight_requests[0]
      && (!weight_requests[0] || weight_writes[1] == weight_writes[0]
      && weight_indices[1] == weight_indices[0]))
  else $error("weight table request copies disagree");

  for (genvar n = 0; n < 4; n++) begin : g_row_copy
    a_row_write_copies :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_write_enables[n][1] == row_write_enables[n][0]
        && (!row_write_enables[n][0] || row_write_addresses[n][1] == row_write_addresses[n][0]))
    else $error("Doppler row buffer write copies disagree");
  end

  // SCAN ORDER
  // Input row R - 1 - p arrives in row period p, while row R + lag - p is tested.
  assign arrival_row = test_row_q - $signed(
      TEST_ROW_W'(frame_q.lag_rows)
  ) - $signed(
      TEST_ROW_W'(1)
  );

  a_cell_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    cell_take |-> TEST_ROW_W'(cell_q.row) == arrival_row && cell_q.dbin == bin_q)
  else $error("RD cell out of scan order");

  a_cell_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    cell_take |-> cell_q.row_first == (bin_q == '0)
        && cell_q.row_last == (bin_q == frame_q.last_bin)
        && cell_q.map_last == (bin_q == frame_q.last_bin && arrival_row == '0))
  else $error("RD cell flags disagree with its position");

  // One cell per cycle from the first cell of the map to its last
  a_full_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
    cell_take && !(bin_q == frame_q.last_bin && arrival_row == '0) |=> dfft_cfar_cell_ready)
  else $error("input held back while the map is arriving");

  // LINE BUFFER SLOTS
  a_slots_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(cut_slot_q) < LINE_SLOTS && 32'(write_slot_q) < LINE_SLOTS)
  else $error("line-buffer slot beyond the slot count");

  // LIST
  // The list clears two cycles after the start.
  a_count_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) running_q && !$past(
      seq_cfar_start
  ) && !$past(
      seq_cfar_start, 2
  ) |-> cfar_out_count <= list_depth_q)
  else $error("list count above M");

  a_reads_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) out_cfar_rd_valid |-> reads_open_q)
  else $error("list read outside the window between done and the next start");

  /* verilator lint_on SYNCASYNCNET */

endmodule
