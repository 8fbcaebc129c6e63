// Checker bound to ctg_dfft.
module ctg_dfft_checker
  import ctg_pkg::*;
  import ctg_dfft_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic seq_dfft_start,
    input logic seq_be_abort,
    input logic dfft_seq_done,
    input logic dfft_seq_idle,
    input logic dfft_seq_busy,
    input logic dfft_cube_rd_req_valid,
    input logic dfft_cube_rd_req_ready,
    input ctg_cube_rd_req_t dfft_cube_rd_req,
    input logic cube_dfft_rd_beat_valid,
    input logic dfft_cube_wb_valid,
    input logic dfft_cube_wb_ready,
    input ctg_cube_wb_t dfft_cube_wb,
    input logic dfft_cfar_cell_valid,
    input logic dfft_cfar_cell_ready,
    input ctg_rd_cell_t dfft_cfar_cell,
    input logic table_collision,
    input logic fetch_idle,
    input logic [9:0] fetch_outstanding,
    input logic fetch_stop,
    input logic [RING_SLOT_W-1:0] fetch_credit,
    input logic [RING_SLOT_W-1:0] ring_slots,
    input logic writeback_queue_valid,
    input logic writeback_queue_ready,
    input logic [3:0] writeback_queue_level,
    input logic [15:0] writeback_queue_copies,  // out valid of every chunk
    input logic [NUM_RX-1:0] writeback_read_enables,
    input logic [NUM_RX-1:0][STAGE_ROW_W-1:0] writeback_read_rows,
    input logic writeback_record_push,
    input logic [1:0][1:0][RING_COLUMNS-1:0] ring_read_enables,
    input logic [1:0][1:0][RING_COLUMNS-1:0][RING_ROW_W-1:0] ring_read_rows,
    input logic [1:0][1:0][RING_COLUMNS-1:0] ring_write_enables,
    input logic [1:0][1:0][RING_COLUMNS-1:0][RING_ROW_W-1:0] ring_write_rows,
    input logic nci_queue_valid,
    input logic nci_queue_ready,
    input logic nci_accumulate_valid,
    input logic [NCI_BUFFER_W-1:0] nci_accumulate_buffer,
    input logic nci_drain_issue,
    input logic [NCI_BUFFER_W-1:0] nci_drain_buffer,
    input logic ring_wr_en,
    input logic ring_rd_en,
    input logic scale_valid,
    input logic feed_core_valid,
    input logic core_block_out,
    input logic [CORE_BLOCKS_W-1:0] core_blocks
);

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  // CHANNEL RULES
  ctg_handshake_checker #(
      .WIDTH($bits(ctg_cube_rd_req_t))
  ) u_request_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dfft_cube_rd_req_valid),
      .ready(dfft_cube_rd_req_ready),
      .data (dfft_cube_rd_req)
  );

  ctg_handshake_checker #(
      .WIDTH($bits(ctg_cube_wb_t))
  ) u_writeback_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dfft_cube_wb_valid),
      .ready(dfft_cube_wb_ready),
      .data (dfft_cube_wb)
  );

  ctg_handshake_checker #(
      .WIDTH($bits(ctg_rd_cell_t))
  ) u_cell_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dfft_cfar_cell_valid),
      .ready(dfft_cfar_cell_ready),
      .data (dfft_cfar_cell)
  );

  // REQUESTS
  a_request_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      dfft_cube_rd_req_valid |-> (dfft_cube_rd_req.beats != '0) &&
                                 (dfft_cube_rd_req.beats <= SEGMENT_BEATS_W'(64)))
  else $error("read request of no beats or more than a chunk");

  a_exponent_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      dfft_cube_rd_req_valid && dfft_cube_rd_req.exponent_plane |->
      (dfft_cube_rd_req.loop[4:0] == '0) && (dfft_cube_rd_req.beats == SEGMENT_BEATS_W'(1)))
  else $error("exponent read not on a beat boundary");

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    cube_dfft_rd_beat_valid && !fetch_stop |-> fetch_outstanding != '0)
  else $error("read beat with no request outstanding");

  // The fetch takes its credit in the cycle after the start.
  a_ring_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dfft_seq_busy && !$past(
      seq_dfft_start
  ) |-> fetch_credit <= ring_slots)
  else $error("ring slot credit above the slot count");

  // QUEUES NEVER REFUSE
  // Reads toward the write-back and map queues are issued only with room for them.
  a_writeback_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) writeback_queue_valid |-> writeback_queue_ready)
  else $error("write-back group lost at a full queue");

  a_writeback_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n) writeback_queue_level <= 4'd8)
  else $error("write-back queue level above its depth");

  a_writeback_queue_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    writeback_queue_copies == '0 || writeback_queue_copies == '1)
  else $error("write-back queue chunks disagree on their output valid");

  // READ COPIES
  // The registered read enables and rows of the staging lanes and ring columns are copies of
  // one value.
  a_writeback_read_enables :
  assert property (@(posedge clk) disable iff (!rst_n)
      (writeback_read_enables == '0) || (writeback_read_enables == '1))
  else $error("staging read enable copies disagree");

  a_writeback_read_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      writeback_read_enables[0] |-> writeback_read_rows == {NUM_RX{writeback_read_rows[0]}})
  else $error("staging read row copies disagree");

  for (genvar bank = 0; bank < 2; bank++) begin : g_ring_bank
    for (genvar half = 0; half < 2; half++) begin : g_ring_half
      a_ring_read_enables :
      assert property (@(posedge clk) disable iff (!rst_n)
          (ring_read_enables[bank][half] == '0) || (ring_read_enables[bank][half] == '1))
      else $error("ring read enable copies disagree");

      a_ring_read_rows :
      assert property (@(posedge clk) disable iff (!rst_n)
          ring_read_enables[bank][half][0] |->
          ring_read_rows[bank][half] == {RING_COLUMNS{ring_read_rows[bank][half][0]}})
      else $error("ring read row copies disagree");

      a_ring_write_enables :
      assert property (@(posedge clk) disable iff (!rst_n)
          (ring_write_enables[bank][half] == '0) || (ring_write_enables[bank][half] == '1))
      else $error("ring write enable copies disagree");

      a_ring_write_rows :
      assert property (@(posedge clk) disable iff (!rst_n)
          ring_write_enables[bank][half][0] |->
          ring_write_rows[bank][half] == {RING_COLUMNS{ring_write_rows[bank][half][0]}})
      else $error("ring write row copies disagree");
    end
  end

  a_cell_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) nci_queue_valid |-> nci_queue_ready)
  else $error("map cell lost at a full queue");

  // INTEGRATION BUFFERS
  a_nci_buffer_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      nci_accumulate_valid && nci_drain_issue |-> nci_accumulate_buffer != nci_drain_buffer)
  else $error("integration buffer drained while it accumulates");

  // CORE
  a_core_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) core_block_out |-> core_blocks != '0)
  else $error("block left the core with none inside");

  a_core_blocks_bound :
  assert property (@(posedge clk) disable iff (!rst_n) core_blocks <= CORE_BLOCKS_W'(33))
  else $error("more blocks in the core than its latency holds");

  // TABLE
  a_table_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !table_collision)
  else $error("table 2 read met a window read");

  // PHASE
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_dfft_start |-> dfft_seq_idle && !seq_be_abort)
  else $error("DOPPLER started while the unit was not idle");

  // The unit registers the abort at its port, so a start must not follow the abort's last
  // cycle directly.
  logic abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= seq_be_abort;
    end
  end

  a_start_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) seq_dfft_start |-> !abort_q)
  else $error("DOPPLER started in the cycle after an abort");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dfft_seq_done |=> !dfft_seq_done)
  else $error("done longer than one cycle");

  a_done_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dfft_seq_done |-> !dfft_seq_idle)
  else $error("done while idle");

  // WRITE-BACK RECORDS
  // The output buffer pops a record a cycle after the port takes it, which keeps the rate
  // only while records are written into it at most every other cycle.
  a_record_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      writeback_record_push |=> !writeback_record_push)
  else $error("write-back records formed in consecutive cycles");

  c_record_offered_after_gap :
  cover property (@(posedge clk) disable iff (!rst_n)
      dfft_cube_wb_valid && dfft_cube_wb_ready ##2 dfft_cube_wb_valid && dfft_cube_wb_ready);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      dfft_seq_idle |-> fetch_idle && !ring_wr_en && !ring_rd_en && !scale_valid && !feed_core_valid &&
                        !dfft_cube_wb_valid && !dfft_cfar_cell_valid)
  else $error("idle with work in flight");

  a_busy_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dfft_seq_busy |-> !dfft_seq_idle)
  else $error("busy and idle together");

  /* verilator lint_on SYNCASYNCNET */

endmodule
