// Checker of the cube buffer hand-over in ctg_seq (full build).
module ctg_seq_cube_checker
  import ctg_pkg::*;
  import ctg_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FRAMES
    input logic               frame_start,
    input logic [FRAME_W-1:0] frame_number,
    input logic               frame_skipped,
    input logic               frames_cube_start,
    input logic               frames_cube_start_buffer,
    input logic               frames_cube_start_parity,
    input logic               frame_aborted,
    input logic               fe_empty,
    input logic               cube_done,
    input logic [FRAME_W-1:0] cube_done_frame,

    // CANCELS
    input logic abort_busy,
    input logic abort_start,
    input logic abort_end,
    input logic adc_reset_enter,
    input logic adc_in_reset,

    // OWNERS
    input logic [1:0] bank_backend_enable,
    input logic [1:0] cube_frames_held,
    input logic [1:0] writing,
    input logic [1:0] be_held,
    input logic       cube_hold,
    input logic       cube_release,
    input logic [1:0] cube_release_mask,
    input logic [1:0] be_phase,
    input logic       be_buffer,
    input logic       be_irq_detections,

    // SETTINGS LATCHED PER BUFFER
    input ctg_fe_cfg_t      [1:0] cfg_bank,
    input ctg_seq_be_bank_t [1:0] be_bank,
    input ctg_cube_cfg_t    [1:0] buffer_cfg,
    input ctg_be_cfg_t      [1:0] buffer_be_cfg
);

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  logic [1:0]              kept;
  logic                    cancel_now;
  logic                    flush_now;
  logic                    list_phase;
  logic [1:0][FRAME_W-1:0] owner_q;
  logic [1:0]              owner_enable_q;
  logic [1:0]              cancelled_q;

  // Values of the previous cycle, kept in flops rather than read through $past, so the
  // assertions compare values sampled the same way in every simulator.
  logic [1:0]              writing_q;
  logic [1:0]              be_held_q;
  logic [1:0]              kept_q;
  logic [1:0]              done_q;
  logic [1:0]              flush_q;
  logic [1:0]              release_q;
  logic [1:0]              backend_entry_q;
  logic                    hold_q;
  logic                    abort_q;
  logic                    list_phase_q;
  logic                    list_buffer_q;
  logic [1:0]              queued_q;

  assign kept       = cube_frames_held & ~writing & ~be_held;
  assign cancel_now = abort_start || adc_reset_enter || frame_aborted;
  assign flush_now  = abort_end || (fe_empty && !abort_busy);
  assign list_phase = ctg_phase_e'(be_phase) == PHASE_LIST;

  // A buffer held by the back end and not the one in its phase waits in the queue.
  logic [1:0] queued;

  for (genvar b = 0; b < 2; b++) begin : g_queued
    assign queued[b] = be_held[b] && !(ctg_phase_e'(be_phase) != PHASE_IDLE && be_buffer == b[0]);
  end

  // FRAME OF EACH BUFFER
  for (genvar b = 0; b < 2; b++) begin : g_buffer
    logic start_here;
    logic done_here;
    logic flush_here;
    logic release_here;

    assign start_here   = frames_cube_start && frames_cube_start_buffer == b[0];
    assign done_here    = cube_done && writing[b] && cube_done_frame == owner_q[b];
    assign flush_here   = writing[b] && (cancelled_q[b] || cancel_now) && flush_now && !done_here;
    assign release_here = (cube_release && cube_release_mask[b]) || !cube_hold;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_q[b]          <= 1'b0;
        flush_q[b]         <= 1'b0;
        release_q[b]       <= 1'b0;
        backend_entry_q[b] <= 1'b0;
      end else begin
        done_q[b]          <= done_here;
        flush_q[b]         <= flush_here;
        release_q[b]       <= release_here;
        backend_entry_q[b] <= done_here && owner_enable_q[b] && !abort_busy;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owner_q[b]        <= '0;
        owner_enable_q[b] <= 1'b0;
        cancelled_q[b]    <= 1'b0;
      end else if (start_here) begin
        owner_q[b]        <= frame_number;
        owner_enable_q[b] <= bank_backend_enable[frames_cube_start_parity];
        cancelled_q[b]    <= cancel_now || abort_busy || adc_in_reset;
      end else if (writing[b] && cancel_now) begin
        cancelled_q[b] <= 1'b1;
      end
    end

    // OWNERSHIP
    a_start_on_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      start_here |-> frame_start && !frame_skipped && frame_number[0] == b[0]
          && !cube_frames_held[b])
    else $error("a cube buffer was taken by a skipped frame, another parity or while held");

    a_free_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
      frame_start && !frame_skipped && frame_number[0] == b[0] && !cube_frames_held[b]
          |-> start_here)
    else $error("a frame was dropped with its cube buffer free");

    a_writer_not_backend :
    assert property (@(posedge clk) disable iff (!rst_n) !(writing[b] && be_held[b]))
    else $error("the front end writes a buffer that the back end holds");

    a_writing_ends_by_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
      writing_q[b] && !writing[b] |-> done_q[b] || flush_q[b])
    else $error("a buffer left the front end without its last write response or a drained cancel");

    a_backend_after_last_response :
    assert property (@(posedge clk) disable iff (!rst_n)
      !be_held_q[b] && be_held[b] |-> backend_entry_q[b])
    else $error("a buffer went to the back end before its frame's last write response");

    a_backend_ends_by_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
      be_held_q[b] && !be_held[b] |-> abort_q
          || (be_irq_detections && list_phase_q && list_buffer_q == b[0]))
    else $error("the back end let go of a buffer without DETECTIONS or an abort");

    a_kept_by_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      !kept_q[b] && kept[b] |-> hold_q && (done_q[b] || be_held_q[b]))
    else $error("a buffer kept for software with CUBE_HOLD clear or after an aborted frame");

    a_kept_ends_by_rule :
    assert property (@(posedge clk) disable iff (!rst_n) kept_q[b] && !kept[b] |-> release_q[b])
    else $error("a kept buffer freed without CUBE_RELEASE or CUBE_HOLD clear");

    a_aborted_frame_frees :
    assert property (@(posedge clk) disable iff (!rst_n)
      writing_q[b] && !writing[b] && flush_q[b] |-> !cube_frames_held[b])
    else $error("an aborted frame did not release its buffer");

    // SETTINGS OF THE OWNING FRAME
    // A buffer's cube addresses and back-end settings are those of the frame that took it,
    // from its generation's bank, and change at no other time.
    ctg_cube_cfg_t taken_cfg_q;
    ctg_be_cfg_t   taken_be_cfg_q;
    ctg_cube_cfg_t buffer_cfg_q;
    ctg_be_cfg_t   buffer_be_cfg_q;
    logic          start_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taken_cfg_q     <= '0;
        taken_be_cfg_q  <= '0;
        buffer_cfg_q    <= '0;
        buffer_be_cfg_q <= '0;
        start_q         <= 1'b0;
      end else begin
        taken_cfg_q              <= cfg_bank[frames_cube_start_parity].cube;
        taken_be_cfg_q           <= be_bank[frames_cube_start_parity].cfg;
        taken_be_cfg_q.list_base <= be_bank[frames_cube_start_parity].list_base[b];
        buffer_cfg_q             <= buffer_cfg[b];
        buffer_be_cfg_q          <= buffer_be_cfg[b];
        start_q                  <= start_here;
      end
    end

    a_settings_of_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      start_q |-> buffer_cfg[b] == taken_cfg_q && buffer_be_cfg[b] == taken_be_cfg_q)
    else $error("a cube buffer did not latch the settings of the frame that took it");

    a_settings_steady :
    assert property (@(posedge clk) disable iff (!rst_n)
      !start_q |-> buffer_cfg[b] == buffer_cfg_q && buffer_be_cfg[b] == buffer_be_cfg_q)
    else $error("a cube buffer's settings changed without a frame taking it");

    // EVENTS TO OWNER CHANGES
    // The rules above let an owner change only at its event. These make each event change
    // the owner as the interface says, so a buffer that stays held is caught too.
    a_done_to_backend :
    assert property (@(posedge clk) disable iff (!rst_n)
      done_q[b] && backend_entry_q[b] |-> be_held[b] && !writing[b])
    else $error("a done frame with BACKEND.ENABLE did not go to the back end");

    a_done_to_kept_or_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      done_q[b] && !backend_entry_q[b] |-> !writing[b] && !be_held[b]
          && cube_frames_held[b] == hold_q)
    else $error("a done frame without the back end was not kept under CUBE_HOLD or freed");

    a_backend_release_to_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      be_held_q[b] && !be_held[b] |-> !writing[b] && cube_frames_held[b] == hold_q)
    else $error("a buffer left by the back end was not kept under CUBE_HOLD or freed");

    a_detections_releases :
    assert property (@(posedge clk) disable iff (!rst_n)
      be_irq_detections && list_phase_q && list_buffer_q == b[0] |-> !be_held[b])
    else $error("DETECTIONS was raised and the back end kept the frame's buffer");

    a_abort_discards_queued :
    assert property (@(posedge clk) disable iff (!rst_n) abort_q && queued_q[b] |-> !be_held[b])
    else $error("a queued buffer outlived the first cycle of an abort");

    a_release_frees_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      kept_q[b] && release_q[b] |-> !cube_frames_held[b])
    else $error("a kept buffer stayed held after CUBE_RELEASE or CUBE_HOLD clear");
  end

  a_abort_end_backend_empty :
  assert property (@(posedge clk) disable iff (!rst_n) abort_end |-> be_held == '0)
  else $error("an abort ended with a buffer held by the back end");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writing_q     <= '0;
      be_held_q     <= '0;
      kept_q        <= '0;
      hold_q        <= 1'b0;
      abort_q       <= 1'b0;
      list_phase_q  <= 1'b0;
      list_buffer_q <= 1'b0;
      queued_q      <= '0;
    end else begin
      writing_q     <= writing;
      be_held_q     <= be_held;
      kept_q        <= kept;
      hold_q        <= cube_hold;
      abort_q       <= abort_busy;
      list_phase_q  <= list_phase;
      list_buffer_q <= be_buffer;
      queued_q      <= queued;
    end
  end

  // A core reset frees every buffer.
  logic reset_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end else begin
      reset_seen_q <= 1'b0;
    end
  end

  a_free_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) reset_seen_q |-> cube_frames_held == '0)
  else $error("a cube buffer held in the first cycle after reset");

  /* verilator lint_on SYNCASYNCNET */

endmodule
