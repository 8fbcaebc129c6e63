// Frame bookkeeping from start to done, dropped or aborted, and the frame reports.
module ctg_seq_frames
  import ctg_pkg::*;
  import ctg_regs_pkg::*;
  import ctg_seq_pkg::*;
#(
    parameter bit FULL = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // TIMING ENGINE
    input logic               tmg_frames_start,
    input logic [FRAME_W-1:0] tmg_frames_number,
    input logic [  GEN_W-1:0] tmg_frames_gen,
    input logic [ TIME_W-1:0] tmg_frames_time,
    input logic               tmg_frames_skipped,
    input logic               tmg_frames_aborted,

    // FRONT END
    input logic                     fe_frames_chirp_done,
    input ctg_chirp_t               fe_frames_chirp,
    input logic                     fe_frames_empty,
    input logic                     cube_frames_done,
    input logic       [FRAME_W-1:0] cube_frames_number,
    input logic                     cube_frames_bad,
    input logic                     cube_frames_bad_buffer,

    // CANCELS
    input logic abort_frames_start,
    input logic abort_busy,
    input logic abort_end,
    input logic adc_reset_enter,
    input logic adc_in_reset,

    // CUBE BUFFERS
    input  logic           [        1:0] cube_frames_held,
    output logic                         frames_cube_start,
    output logic                         frames_cube_start_buffer,
    output logic                         frames_cube_start_parity,
    output logic                         frames_cube_end,
    output logic                         frames_cube_end_buffer,
    output logic                         frames_cube_end_done,
    output logic                         frames_cube_drop,
    output logic           [FRAME_W-1:0] frames_cube_drop_frame,
    output logic           [  GEN_W-1:0] frames_cube_drop_gen,
    output ctg_seq_frame_t               frames_end_record,

    // REPORTS
    output logic [             15:0] frames_status,
    output logic [      FRAME_W-1:0] frames_number,
    output logic [       TIME_W-1:0] frames_time,
    output logic [CYCLE_COUNT_W-1:0] frames_acq_cycles,
    output logic [             31:0] frames_chirps,
    output logic [      FRAME_W-1:0] frames_start_number,
    output logic [        GEN_W-1:0] frames_start_gen,
    output logic                     frames_active,

    // EVENTS
    output logic frames_irq_start,
    output logic frames_irq_done,
    output logic frames_err_aborted,
    output logic frames_err_dropped
);

  logic               [CYCLE_COUNT_W-1:0] cycle_q;
  ctg_seq_frame_t     [              1:0] slot_q;
  logic               [              1:0] active_q;
  logic               [              1:0] cancelled_q;
  ctg_seq_frame_t                         holder_q;
  logic                                   holder_valid_q;
  ctg_seq_frame_end_e                     holder_kind_q;

  // CORE CYCLE COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + CYCLE_COUNT_W'(1);
    end
  end

  // CHIRP STATUS
  logic                 chirp_slot;
  logic                 chirp_hit;
  logic           [1:0] bad_now;
  ctg_seq_frame_t [1:0] slot_now;

  assign chirp_slot = fe_frames_chirp.desc.frame[0];
  assign chirp_hit = fe_frames_chirp_done && active_q[chirp_slot]
      && slot_q[chirp_slot].number == fe_frames_chirp.desc.frame;

  // Flags as they stand with this cycle's chirp and AXI error included
  for (genvar s = 0; s < 2; s++) begin : g_slot_now
    logic chirp_here;

    assign chirp_here = chirp_hit && chirp_slot == s[0];
    assign bad_now[s] = FULL && cube_frames_bad && cube_frames_bad_buffer == s[0];

    always_comb begin
      slot_now[s] = slot_q[s];
      slot_now[s].chirp_overrun = slot_q[s].chirp_overrun
          || (chirp_here && fe_frames_chirp.chirp_overrun);
      slot_now[s].ifm_hit = slot_q[s].ifm_hit || (chirp_here && fe_frames_chirp.ifm_hit);
      slot_now[s].frame_overrun = slot_q[s].frame_overrun
          || (chirp_here && fe_frames_chirp.desc.frame_overrun);
      slot_now[s].bad = slot_q[s].bad || bad_now[s];

      // A chirp is delivered once, so the counts stay below the chirps of a frame.
      slot_now[s].no_buffer_chirps = slot_q[s].no_buffer_chirps
          + CHIRP_COUNT_W'(chirp_here && fe_frames_chirp.no_buffer);
      slot_now[s].samples_lost_chirps = slot_q[s].samples_lost_chirps
          + CHIRP_COUNT_W'(chirp_here && fe_frames_chirp.samples_lost);
    end
  end

  // FRAME DONE
  logic               done_valid;
  logic [FRAME_W-1:0] done_number;
  logic               done_slot;
  logic               done_hit;

  if (FULL) begin : g_done_full
    assign done_valid  = cube_frames_done;
    assign done_number = cube_frames_number;
  end else begin : g_done_head
    assign done_valid  = fe_frames_chirp_done && fe_frames_chirp.desc.last_of_frame;
    assign done_number = fe_frames_chirp.desc.frame;

    // lint_off reason: the head build ends a frame at its last chirp, not at a cube report
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_cube_done;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_cube_done = ^{cube_frames_done, cube_frames_number};
  end

  assign done_slot = done_number[0];
  assign done_hit  = done_valid && active_q[done_slot] && slot_q[done_slot].number == done_number;

  // FRAME START
  // A frame skipped whole at the descriptor crossing is dropped, and so is, in the full build,
  // a frame whose buffer is held. Only the second kind has chirps for ctg_cube to discard.
  // Head build: a slot still active two frames later lost its last chirp, so it ends as
  // aborted.
  logic           start_slot;
  logic           held_drop;
  logic           drop;
  logic           load;
  logic           stale;
  logic           cancel_now;
  ctg_seq_frame_t start_record;

  assign start_slot = tmg_frames_number[0];
  assign held_drop = FULL && tmg_frames_start && !tmg_frames_skipped
      && cube_frames_held[start_slot];
  assign drop = (tmg_frames_start && tmg_frames_skipped) || held_drop;
  assign load = tmg_frames_start && !drop;
  assign stale = !FULL && load && active_q[start_slot] && !(done_hit && done_slot == start_slot);
  assign cancel_now = abort_frames_start || adc_reset_enter || tmg_frames_aborted;

  always_comb begin
    start_record             = '0;
    start_record.number      = tmg_frames_number;
    start_record.generation  = tmg_frames_gen;
    start_record.timestamp   = tmg_frames_time;
    // The start arrives a cycle behind the other events of ctg_seq, because the frame fields
    // are registered first, so its cycle is counted from the one before.
    start_record.start_cycle = cycle_q - CYCLE_COUNT_W'(1);
  end

  // FRAME END SELECTION
  // One frame ends per cycle: done first, then a frame put aside at a start, then cancelled
  // frames once the front end has drained. The losers wait a cycle.
  logic                     flush_end;
  logic               [1:0] abort_ready;
  logic                     end_valid;
  ctg_seq_frame_t           end_record;
  ctg_seq_frame_end_e       end_kind;
  logic                     end_from_slot;
  logic                     end_slot;
  logic                     holder_taken;

  assign flush_end = abort_end || (fe_frames_empty && !abort_busy);

  for (genvar s = 0; s < 2; s++) begin : g_abort_ready
    assign abort_ready[s] = flush_end && active_q[s] && cancelled_q[s]
        && !(done_hit && done_slot == s[0]) && !(load && start_slot == s[0]);
  end

  always_comb begin
    end_valid     = 1'b1;
    end_record    = holder_q;
    end_kind      = holder_kind_q;
    end_from_slot = 1'b0;
    end_slot      = 1'b0;
    holder_taken  = 1'b0;
    if (done_hit) begin
      end_record    = slot_now[done_slot];
      end_kind      = FRAME_END_DONE;
      end_from_slot = 1'b1;
      end_slot      = done_slot;
    end else if (holder_valid_q) begin
      holder_taken = 1'b1;
    end else if (abort_ready[0]) begin
      end_record    = slot_now[0];
      end_kind      = FRAME_END_ABORTED;
      end_from_slot = 1'b1;
      end_slot      = 1'b0;
    end else if (abort_ready[1]) begin
      end_record    = slot_now[1];
      end_kind      = FRAME_END_ABORTED;
      end_from_slot = 1'b1;
      end_slot      = 1'b1;
    end else begin
      end_valid = 1'b0;
    end
  end

  // SLOTS
  for (genvar s = 0; s < 2; s++) begin : g_slot
    logic load_here;
    logic end_here;

    assign load_here = load && start_slot == s[0];
    assign end_here  = end_from_slot && end_slot == s[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_q[s] <= '0;
      end else if (load_here) begin
        slot_q[s] <= start_record;
      end else if (active_q[s]) begin
        slot_q[s] <= slot_now[s];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_q[s] <= 1'b0;
      end else if (load_here || end_here) begin
        active_q[s] <= load_here;
      end
    end

    // A frame that starts while an abort or an ADC-domain reset is under way is cancelled
    // from the outset.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cancelled_q[s] <= 1'b0;
      end else if (load_here) begin
        cancelled_q[s] <= cancel_now || abort_busy || adc_in_reset;
      end else if (cancel_now && active_q[s]) begin
        cancelled_q[s] <= 1'b1;
      end
    end
  end

  // FRAMES PUT ASIDE AT A START
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holder_valid_q <= 1'b0;
      holder_q       <= '0;
      holder_kind_q  <= FRAME_END_DROPPED;
    end else if (drop) begin
      holder_valid_q <= 1'b1;
      holder_q       <= start_record;
      holder_kind_q  <= FRAME_END_DROPPED;
    end else if (stale) begin
      holder_valid_q <= 1'b1;
      holder_q       <= slot_now[start_slot];
      holder_kind_q  <= FRAME_END_ABORTED;
    end else if (holder_taken) begin
      holder_valid_q <= 1'b0;
    end
  end

  // FRAME REPORT
  logic [             15:0] status_q;
  logic [      FRAME_W-1:0] number_q;
  logic [       TIME_W-1:0] time_q;
  logic [CYCLE_COUNT_W-1:0] acq_q;
  logic [             31:0] chirps_q;
  logic [             15:0] end_status;

  always_comb begin
    end_status                             = '0;
    end_status[GEN_W-1:0]                  = end_record.generation;
    end_status[FRAME_STATUS_BUFFER]        = FULL && end_record.number[0];
    end_status[FRAME_STATUS_CHIRP_OVERRUN] = end_record.chirp_overrun;
    end_status[FRAME_STATUS_FRAME_OVERRUN] = end_record.frame_overrun;
    end_status[FRAME_STATUS_BAD]           = end_record.bad;
    end_status[FRAME_STATUS_DROPPED]       = end_kind == FRAME_END_DROPPED;
    end_status[FRAME_STATUS_ABORTED]       = end_kind == FRAME_END_ABORTED;
    end_status[FRAME_STATUS_IFM_HIT]       = end_record.ifm_hit;
    end_status[FRAME_STATUS_VALID]         = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      number_q <= '0;
      time_q   <= '0;
      acq_q    <= '0;
      chirps_q <= '0;
    end else if (end_valid) begin
      status_q <= end_status;
      number_q <= end_record.number;
      time_q   <= end_record.timestamp;
      acq_q    <= end_kind == FRAME_END_DROPPED ? '0 : cycle_q - end_record.start_cycle;
      chirps_q <= {16'(end_record.samples_lost_chirps), 16'(end_record.no_buffer_chirps)};
    end
  end

  // START REPORT
  logic [FRAME_W-1:0] start_number_q;
  logic [  GEN_W-1:0] start_gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_number_q <= '0;
      start_gen_q    <= '0;
    end else if (tmg_frames_start) begin
      start_number_q <= tmg_frames_number;
      start_gen_q    <= tmg_frames_gen;
    end
  end

  // EVENTS
  // Each event fires one cycle after the registers it reports, so software that sees the
  // interrupt reads the new values.
  logic irq_start_q;
  logic irq_done_q;
  logic err_aborted_q;
  logic err_dropped_q;
  logic drop_q;
  logic [FRAME_W-1:0] drop_frame_q;
  logic [GEN_W-1:0] drop_gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_start_q   <= 1'b0;
      irq_done_q    <= 1'b0;
      err_aborted_q <= 1'b0;
      err_dropped_q <= 1'b0;
      drop_q        <= 1'b0;
    end else begin
      irq_start_q   <= tmg_frames_start;
      irq_done_q    <= end_valid && end_kind == FRAME_END_DONE;
      err_aborted_q <= end_valid && end_kind == FRAME_END_ABORTED;
      err_dropped_q <= end_valid && end_kind == FRAME_END_DROPPED;
      drop_q        <= held_drop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_frame_q <= '0;
      drop_gen_q   <= '0;
    end else if (held_drop) begin
      drop_frame_q <= tmg_frames_number;
      drop_gen_q   <= tmg_frames_gen;
    end
  end

  // OUTPUTS
  assign frames_cube_start        = FULL && load;
  assign frames_cube_start_buffer = start_slot;
  assign frames_cube_start_parity = tmg_frames_gen[0];
  assign frames_cube_end          = FULL && end_from_slot;
  assign frames_cube_end_buffer   = end_slot;
  assign frames_cube_end_done     = end_kind == FRAME_END_DONE;
  assign frames_cube_drop         = drop_q;
  assign frames_cube_drop_frame   = drop_frame_q;
  assign frames_cube_drop_gen     = drop_gen_q;
  assign frames_end_record        = end_record;

  assign frames_status            = status_q;
  assign frames_number            = number_q;
  assign frames_time              = time_q;
  assign frames_acq_cycles        = acq_q;
  assign frames_chirps            = chirps_q;
  assign frames_start_number      = start_number_q;
  assign frames_start_gen         = start_gen_q;
  assign frames_active            = |active_q;

  assign frames_irq_start         = irq_start_q;
  assign frames_irq_done          = irq_done_q;
  assign frames_err_aborted       = err_aborted_q;
  assign frames_err_dropped       = err_dropped_q;

endmodule
