// Frame and chirp sequencer driving the MMIC lines, descriptors and engine events.
module ctg_tmg_sequencer
  import ctg_pkg::*;
  import ctg_tmg_pkg::*;
(
    input  logic                                        adc_clk,
    input  logic                                        adc_rst_n,
    input  logic            [  TIME_W-1:0]              time_ns,
    input  logic                                        sync_in,
    output logic                                        sync_out,
    output logic                                        mmic_ramp_start,
    output logic            [  NUM_TX-1:0]              mmic_tx_enable,
    output logic            [  NUM_TX-1:0][PHASE_W-1:0] mmic_tx_phase,
    output logic                                        mmic_adc_window,
    output logic                                        tmg_adc_window,
    output logic                                        tmg_adc_chirp_start,
    output logic                                        tmg_adc_skip,
    output ctg_adc_cfg_t                                tmg_adc_cfg,
    output ctg_decim_e                                  tmg_adc_decim,
    input  ctg_tmg_copy_t                               receiver_pending,
    input  logic                                        receiver_pending_ready,
    input  logic                                        receiver_sequencer_core_up,
    input  logic                                        receiver_sequencer_abort,
    input  logic                                        receiver_sequencer_run,
    output logic                                        sequencer_receiver_adopt,
    input  ctg_tmg_chirp_t                              plan_sequencer_chirp,
    output ctg_tmg_cfg_t                                sequencer_plan_working,
    output logic                                        sequencer_plan_in_frame,
    output logic            [  SLOT_W-1:0]              sequencer_plan_slot,
    output logic            [  LOOP_W-1:0]              sequencer_plan_loop,
    output logic                                        sequencer_plan_last,
    output logic            [  LFSR_W-1:0]              sequencer_plan_next_frame,
    output logic            [DITHER_W-1:0]              sequencer_plan_dither,
    output logic                                        sequencer_fifo_desc_valid,
    output ctg_desc_t                                   sequencer_fifo_desc,
    input  logic                                        fifo_sequencer_ready,
    input  ctg_desc_count_t                             fifo_sequencer_read_count,
    output ctg_adc_events_t                             sequencer_report_event,
    output logic                                        sequencer_report_adopt,
    output logic                                        sequencer_report_abort_done,
    output logic            [ FRAME_W-1:0]              sequencer_report_frame,
    output logic            [   GEN_W-1:0]              sequencer_report_frame_gen,
    output logic            [  TIME_W-1:0]              sequencer_report_frame_time,
    output logic                                        sequencer_report_frame_skipped,
    output logic            [   GEN_W-1:0]              sequencer_report_engine_gen,
    output logic                                        sequencer_report_running,
    output logic                                        sequencer_report_configured
);

  // ENGINE STATE
  ctg_tmg_state_e                                 state_q;
  logic                                           running_q;
  ctg_tmg_state_e                                 state_next;
  ctg_tmg_copy_t                                  working_q;
  logic                                           configured_q;
  // verilator lint_off UNUSEDSIGNAL
  // The profile and slot tables of the working configuration are read by the plan.
  ctg_tmg_cfg_t                                   cfg;
  // verilator lint_on UNUSEDSIGNAL
  logic           [    PERIOD_W-1:0]              launch_period;
  logic                                           launch_sync_out_en;

  // CHIRP COUNTERS
  // verilator lint_off UNUSEDSIGNAL
  // The adopt flag, dither and idle length are used when the chirp is loaded.
  ctg_tmg_chirp_t                                 chirp_q;
  // verilator lint_on UNUSEDSIGNAL
  logic           [     CYCLE_W-1:0]              next_tx_lead;
  logic           [     CYCLE_W-1:0]              next_adc_start;
  logic           [WINDOW_END_W-1:0]              next_window_end;
  logic           [      NUM_TX-1:0]              next_tx_en;
  logic           [      NUM_TX-1:0][PHASE_W-1:0] next_phase;
  logic           [  IDLE_LEN_W-1:0]              idle_left_q;
  logic           [  IDLE_LEN_W-1:0]              idle_left_next;
  logic           [     CYCLE_W-1:0]              ramp_cycle_q;
  logic           [     CYCLE_W-1:0]              ramp_cycle_next;

  // FRAME COUNTERS
  logic           [    PERIOD_W-1:0]              period_left_q;
  logic           [     FRAME_W-1:0]              frame_q;
  logic           [     FRAME_W-1:0]              next_frame_q;
  logic           [     FRAME_W-1:0]              run_frames_q;
  logic                                           run_seen_q;
  logic           [    DITHER_W-1:0]              frame_dither_q;
  logic                                           frame_overrun_q;
  logic                                           frame_started_q;
  logic                                           limit_hold_q;
  logic           [      HOLD_W-1:0]              abort_settle_q;

  // CASCADE
  logic                                           sync_in_q;
  logic                                           sync_in_prev_q;
  logic           [    PERIOD_W-1:0]              sync_count_q;
  logic           [    PERIOD_W-1:0]              sync_timeout;

  // CONTROL
  logic                                           stop_now;
  logic                                           start_allowed;
  logic                                           sync_rise;
  logic                                           ramp_last;
  logic                                           limit_reached;
  logic                                           launch;
  logic                                           launch_overrun;
  logic                                           chirp_load;
  logic                                           run_start;
  logic                                           run_restart;
  logic                                           limit_stop;
  logic                                           frame_end;
  logic                                           first_ramp;
  logic                                           adopt_idle;
  logic                                           adopt_launch;
  logic                                           adopt;
  logic                                           wait_restart;
  logic                                           sync_timeout_hit;
  logic                                           frame_in_progress;

  // OUTPUT STAGE
  logic                                           tx_on_next;
  logic                                           ramp_start_next;
  logic                                           window_next;
  logic                                           chirp_start_next;
  logic                                           sync_out_next;
  logic                                           ramp_start_q;
  logic           [      NUM_TX-1:0]              tx_enable_q;
  logic           [      NUM_TX-1:0][PHASE_W-1:0] tx_phase_q;
  logic                                           window_q;
  logic                                           chirp_start_q;
  logic                                           sync_out_q;

  // DESCRIPTOR CROSSING
  ctg_desc_t                                      chirp_desc;
  logic                                           chirp_skip;
  logic                                           chirp_write;
  logic                                           refuse;
  logic                                           close_write;
  logic                                           frame_skip_q;  // rest of the frame is skipped
  logic                                           chirp_skip_q;
  logic                                           close_owed_q;
  ctg_desc_t                                      close_desc_q;

  // REPORTS
  logic           [     FRAME_W-1:0]              report_frame_q;
  logic           [       GEN_W-1:0]              report_gen_q;
  logic           [      TIME_W-1:0]              report_time_q;
  logic                                           report_skipped_q;
  logic                                           report_start_q;
  logic                                           report_overrun_q;
  logic                                           report_timeout_q;
  logic                                           report_overflow_q;
  logic                                           report_skip_q;
  logic                                           abort_frame_q;
  logic                                           report_aborted_q;
  logic           [             2:0]              abort_stage_q;
  logic                                           report_adopt_q;
  logic                                           abort_done_wait_q;

  assign cfg = working_q.tmg;

  // ADOPTION REPORT
  ctg_desc_count_t desc_written_q;
  ctg_desc_count_t desc_written_next;
  ctg_desc_count_t adopt_mark_q;
  ctg_desc_count_t adopt_mark;
  ctg_desc_count_t adopt_read_ahead;
  logic            adopt_close_q;  // close owed at the adoption
  logic            adopt_close;
  logic            adopt_wait_q;
  logic            adopt_release;

  // CONTROL DECODE
  assign stop_now = !receiver_sequencer_core_up || receiver_sequencer_abort;
  assign start_allowed = configured_q && receiver_sequencer_run && !limit_hold_q
                         && (abort_settle_q == '0);
  assign sync_rise = sync_in_q && !sync_in_prev_q;
  assign ramp_last = (ramp_cycle_q == (chirp_q.ramp_len - 1'b1));
  assign limit_reached = (cfg.frame_limit != '0) && (run_frames_q >= cfg.frame_limit);
  assign frame_end = (state_q == ST_CHIRP_RAMP) && ramp_last && chirp_q.last;
  assign first_ramp = ramp_start_q && chirp_q.first;

  // FRAME AND CHIRP STATE MACHINE
  always_comb begin
    state_next     = state_q;
    launch         = 1'b0;
    launch_overrun = 1'b0;
    chirp_load     = 1'b0;
    run_start      = 1'b0;
    limit_stop     = 1'b0;

    unique case (state_q)
      ST_STOPPED: begin
        if (start_allowed) begin
          run_start = 1'b1;
          if (cfg.slave) begin
            state_next = ST_WAIT_SYNC;
          end else begin
            launch = 1'b1;
          end
        end
      end

      // A slave that adopts a master configuration while waiting starts at once.
      ST_WAIT_SYNC: begin
        if (!receiver_sequencer_run) begin
          state_next = ST_STOPPED;
        end else if (!cfg.slave || sync_rise) begin
          launch = 1'b1;
        end
      end

      ST_WAIT_PERIOD: begin
        if (!receiver_sequencer_run) begin
          state_next = ST_STOPPED;
        end else if (period_left_q == PERIOD_W'(1)) begin
          launch = 1'b1;
        end
      end

      ST_CHIRP_IDLE: begin
        if (idle_left_q == IDLE_LEN_W'(1)) begin
          state_next = ST_CHIRP_RAMP;
        end
      end

      // At the last chirp's end a master's programmed start is this cycle or next (start at
      // once), already past (start at once, overrun) or still ahead (wait for it). A slave
      // also takes a sync edge seen in this cycle, because the frame it starts begins right
      // after this chirp. A master that starts on its own last chirp's end sends sync_out two
      // cycles before the slave's last chirp ends.
      ST_CHIRP_RAMP: begin
        if (ramp_last) begin
          if (!chirp_q.last) begin
            state_next = ST_CHIRP_IDLE;
            chirp_load = 1'b1;
          end else if (!receiver_sequencer_run || limit_reached) begin
            state_next = ST_STOPPED;
            limit_stop = limit_reached;
          end else if (cfg.slave) begin
            if (sync_rise) begin
              launch = 1'b1;
            end else begin
              state_next = ST_WAIT_SYNC;
            end
          end else if (period_left_q <= PERIOD_W'(1)) begin
            launch         = 1'b1;
            launch_overrun = (period_left_q == '0);
          end else begin
            state_next = ST_WAIT_PERIOD;
          end
        end
      end

      default: begin
        state_next = ST_STOPPED;
      end
    endcase

    if (launch) begin
      state_next = ST_CHIRP_IDLE;
      chirp_load = 1'b1;
    end

    if (stop_now) begin
      state_next     = ST_STOPPED;
      launch         = 1'b0;
      launch_overrun = 1'b0;
      chirp_load     = 1'b0;
      run_start      = 1'b0;
      limit_stop     = 1'b0;
    end
  end

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      state_q <= ST_STOPPED;
    end else begin
      state_q <= state_next;
    end
  end

  // The running level crosses to the core domain, so it comes straight from a flop.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= (state_next != ST_STOPPED);
    end
  end

  // ADOPTION
  // An idle engine adopts a usable copy at once. A frame start adopts the copy only when the
  // plan of its first chirp was built from it, which needs the copy usable two cycles before.
  assign adopt_idle   = receiver_pending_ready && !launch && !stop_now
                        && ((state_q == ST_STOPPED) || (state_q == ST_WAIT_SYNC));
  assign adopt_launch = launch && plan_sequencer_chirp.adopt && receiver_pending_ready;
  assign adopt = adopt_idle || adopt_launch;

  always_comb begin
    if (adopt_launch) begin
      launch_period      = receiver_pending.tmg.frame_period;
      launch_sync_out_en = receiver_pending.tmg.sync_out_en;
    end else begin
      launch_period      = cfg.frame_period;
      launch_sync_out_en = cfg.sync_out_en;
    end
  end

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      working_q <= '0;
    end else if (adopt) begin
      working_q <= receiver_pending;
    end
  end

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      configured_q <= 1'b0;
    end else if (!receiver_sequencer_core_up) begin
      configured_q <= 1'b0;
    end else if (adopt) begin
      configured_q <= 1'b1;
    end
  end

  // RUN CONTROL
  // A FRAME_LIMIT stop holds until RUN is seen low or a generation is adopted.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      limit_hold_q <= 1'b0;
    end else if (limit_stop) begin
      limit_hold_q <= 1'b1;
    end else if (adopt || !receiver_sequencer_run) begin
      limit_hold_q <= 1'b0;
    end
  end

  // ctg_seq clears RUN with the abort toggle, but the two cross separately and can be seen a
  // cycle apart. The run level is ignored for a few cycles so a stale RUN never restarts.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      abort_settle_q <= '0;
    end else if (receiver_sequencer_abort) begin
      abort_settle_q <= HOLD_W'(ABORT_SETTLE);
    end else if (abort_settle_q != '0) begin
      abort_settle_q <= abort_settle_q - 1'b1;
    end
  end

  // CHIRP COUNTERS
  always_comb begin
    idle_left_next  = chirp_load ? plan_sequencer_chirp.idle_len : idle_left_q - 1'b1;
    ramp_cycle_next = (state_q == ST_CHIRP_RAMP) ? ramp_cycle_q + 1'b1 : '0;
  end

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      chirp_q <= '0;
    end else if (chirp_load) begin
      chirp_q <= plan_sequencer_chirp;
    end
  end

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      idle_left_q <= '0;
    end else if (state_next == ST_CHIRP_IDLE) begin
      idle_left_q <= idle_left_next;
    end
  end

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      ramp_cycle_q <= '0;
    end else if (state_next == ST_CHIRP_RAMP) begin
      ramp_cycle_q <= ramp_cycle_next;
    end
  end

  // FRAME COUNTERS
  // period_left_q is the distance to the programmed start of the next frame, and sticks at
  // zero once that start has passed.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      period_left_q <= '0;
    end else if (launch) begin
      period_left_q <= launch_period;
    end else if (period_left_q != '0) begin
      period_left_q <= period_left_q - 1'b1;
    end
  end

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      frame_q         <= '0;
      frame_dither_q  <= '0;
      frame_overrun_q <= 1'b0;
    end else if (launch) begin
      frame_q         <= next_frame_q;
      frame_dither_q  <= plan_sequencer_chirp.dither;
      frame_overrun_q <= launch_overrun;
    end
  end

  // A frame takes its number for good at its first ramp start. One stopped before that
  // leaves the number and the dither to the next frame. A core reset keeps the count.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      next_frame_q <= '0;
    end else if (first_ramp) begin
      next_frame_q <= next_frame_q + 1'b1;
    end
  end

  // FRAME_LIMIT counts the frames of the run. A RUN rising edge and an adoption while RUN is
  // set each begin a new run, including an adoption at a frame start, so the frame starting
  // there is the first of the new run.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      run_seen_q <= 1'b0;
    end else begin
      run_seen_q <= receiver_sequencer_run;
    end
  end

  assign run_restart = run_start || (receiver_sequencer_run && !run_seen_q)
                       || (adopt && receiver_sequencer_run);

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      run_frames_q <= '0;
    end else if (run_restart) begin
      run_frames_q <= '0;
    end else if (first_ramp) begin
      run_frames_q <= run_frames_q + 1'b1;
    end
  end

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      frame_started_q <= 1'b0;
    end else if (stop_now || frame_end) begin
      frame_started_q <= 1'b0;
    end else if (first_ramp) begin
      frame_started_q <= 1'b1;
    end
  end

  // CASCADE SYNC
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      sync_in_q      <= 1'b0;
      sync_in_prev_q <= 1'b0;
    end else begin
      sync_in_q      <= sync_in;
      sync_in_prev_q <= sync_in_q;
    end
  end

  // SYNC_TIMEOUT of one is taken as two, so timeout events stay two cycles apart for the
  // toggle crossing.
  assign sync_timeout = (cfg.sync_timeout == PERIOD_W'(1)) ? PERIOD_W'(2) : cfg.sync_timeout;
  assign sync_timeout_hit = (state_q == ST_WAIT_SYNC) && (cfg.sync_timeout != '0)
                            && (sync_count_q == sync_timeout) && !stop_now;
  assign wait_restart = (state_next == ST_WAIT_SYNC) && ((state_q != ST_WAIT_SYNC) || adopt);

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      sync_count_q <= '0;
    end else if (wait_restart) begin
      sync_count_q <= '0;
    end else if ((state_q == ST_WAIT_SYNC) && (cfg.sync_timeout != '0)) begin
      sync_count_q <= sync_timeout_hit ? PERIOD_W'(1) : sync_count_q + 1'b1;
    end
  end

  // OUTPUT DECODE
  // The MMIC lines are registered decodes of the next state, so each lands in the cycle
  // its state holds.
  always_comb begin
    if (chirp_load) begin
      next_tx_lead    = plan_sequencer_chirp.tx_lead;
      next_adc_start  = plan_sequencer_chirp.adc_start;
      next_window_end = plan_sequencer_chirp.window_end;
      next_tx_en      = plan_sequencer_chirp.tx_en;
      next_phase      = plan_sequencer_chirp.phase;
    end else begin
      next_tx_lead    = chirp_q.tx_lead;
      next_adc_start  = chirp_q.adc_start;
      next_window_end = chirp_q.window_end;
      next_tx_en      = chirp_q.tx_en;
      next_phase      = chirp_q.phase;
    end
  end

  always_comb begin
    tx_on_next = (state_next == ST_CHIRP_RAMP)
                 || ((state_next == ST_CHIRP_IDLE)
                     && (idle_left_next <= IDLE_LEN_W'(next_tx_lead)));
    ramp_start_next = (state_next == ST_CHIRP_RAMP) && (ramp_cycle_next == '0);
    window_next = (state_next == ST_CHIRP_RAMP) && (ramp_cycle_next >= next_adc_start)
                  && (WINDOW_END_W'(ramp_cycle_next) < next_window_end);
    chirp_start_next = (state_next == ST_CHIRP_RAMP) && (ramp_cycle_next == next_adc_start);
    sync_out_next = launch && launch_sync_out_en;
  end

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      ramp_start_q  <= 1'b0;
      tx_enable_q   <= '0;
      tx_phase_q    <= '0;
      window_q      <= 1'b0;
      chirp_start_q <= 1'b0;
      sync_out_q    <= 1'b0;
    end else begin
      ramp_start_q  <= ramp_start_next;
      tx_enable_q   <= tx_on_next ? next_tx_en : '0;
      tx_phase_q    <= tx_on_next ? next_phase : '0;
      window_q      <= window_next;
      chirp_start_q <= chirp_start_next;
      sync_out_q    <= sync_out_next;
    end
  end

  assign sync_out            = sync_out_q;
  assign mmic_ramp_start     = ramp_start_q;
  assign mmic_tx_enable      = tx_enable_q;
  assign mmic_tx_phase       = tx_phase_q;
  assign mmic_adc_window     = window_q;
  assign tmg_adc_window      = window_q;
  assign tmg_adc_chirp_start = chirp_start_q;
  assign tmg_adc_cfg         = working_q.adc;
  assign tmg_adc_decim       = working_q.tmg.decim;

  // CHIRP DESCRIPTOR
  // Written in the ramp start cycle, so the FIFO captures time_ns of exactly that cycle.
  always_comb begin
    chirp_desc.frame          = frame_q;
    chirp_desc.loop           = chirp_q.loop;
    chirp_desc.slot           = chirp_q.slot;
    chirp_desc.profile        = chirp_q.profile;
    chirp_desc.timestamp      = time_ns;
    chirp_desc.generation     = working_q.generation;
    chirp_desc.first_of_frame = chirp_q.first;
    chirp_desc.last_of_frame  = chirp_q.last;
    chirp_desc.frame_overrun  = frame_overrun_q;
    chirp_desc.close          = 1'b0;
  end

  // DESCRIPTOR CROSSING
  // A frame is skipped whole when its first descriptor finds the FIFO full or a close still
  // owed. A later descriptor that finds the FIFO full is refused, the rest of its frame is
  // skipped and the frame is owed a close. A frame crosses only while no close is owed, so
  // at most one close is ever owed and a chirp descriptor is never written while it is.
  assign chirp_skip  = chirp_q.first ? (close_owed_q || !fifo_sequencer_ready)
                                     : (frame_skip_q || !fifo_sequencer_ready);
  assign chirp_write = ramp_start_q && !chirp_skip;
  assign refuse = ramp_start_q && !chirp_q.first && !frame_skip_q && !fifo_sequencer_ready;
  assign close_write = close_owed_q && fifo_sequencer_ready;

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      frame_skip_q <= 1'b0;
      chirp_skip_q <= 1'b0;
    end else if (ramp_start_q) begin
      frame_skip_q <= chirp_skip;
      chirp_skip_q <= chirp_skip;
    end
  end

  // A core reset or an abort ends every frame the core follows, so an owed close is dropped.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      close_owed_q <= 1'b0;
    end else if (stop_now || close_write) begin
      close_owed_q <= 1'b0;
    end else if (refuse) begin
      close_owed_q <= 1'b1;
    end
  end

  always_ff @(posedge adc_clk) begin
    if (refuse) begin
      close_desc_q               <= chirp_desc;
      close_desc_q.last_of_frame <= 1'b1;
      close_desc_q.close         <= 1'b1;
    end
  end

  assign sequencer_fifo_desc       = close_owed_q ? close_desc_q : chirp_desc;
  assign sequencer_fifo_desc_valid = chirp_write || close_write;
  assign tmg_adc_skip              = chirp_skip_q;

  // FRAME REPORT
  // Frame number, generation and timestamp load one cycle before the frame_start pulse and
  // hold until the next first ramp, so the core samples them stable.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      report_frame_q   <= '0;
      report_gen_q     <= '0;
      report_time_q    <= '0;
      report_skipped_q <= 1'b0;
    end else if (first_ramp) begin
      report_frame_q   <= frame_q;
      report_gen_q     <= working_q.generation;
      report_time_q    <= time_ns;
      report_skipped_q <= chirp_skip;
    end
  end

  // EVENT PULSES
  // frame_aborted is raised a cycle after a same-cycle frame_start and abort_done a cycle
  // after frame_aborted, so the core receives them in that order.
  assign frame_in_progress = frame_started_q || first_ramp;

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      report_start_q    <= 1'b0;
      report_overrun_q  <= 1'b0;
      report_timeout_q  <= 1'b0;
      report_overflow_q <= 1'b0;
      report_skip_q     <= 1'b0;
      abort_frame_q     <= 1'b0;
      report_aborted_q  <= 1'b0;
      abort_stage_q     <= '0;
      report_adopt_q    <= 1'b0;
    end else begin
      report_start_q    <= first_ramp;
      report_overrun_q  <= first_ramp && frame_overrun_q;
      report_timeout_q  <= sync_timeout_hit;
      report_overflow_q <= ramp_start_q && chirp_skip && (chirp_q.first || !frame_skip_q);
      report_skip_q     <= ramp_start_q && chirp_skip;
      abort_frame_q     <= receiver_sequencer_abort && frame_in_progress;
      report_aborted_q  <= abort_frame_q;
      abort_stage_q     <= {abort_stage_q[1:0], receiver_sequencer_abort};
      report_adopt_q    <= adopt_release;
    end
  end

  // DESCRIPTORS WRITTEN
  // An unconfigured engine writes nothing, and both resets that unconfigure it empty the FIFO,
  // so the count takes the core's read count there.
  assign desc_written_next = desc_written_q + DESC_COUNT_W'(sequencer_fifo_desc_valid);

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      desc_written_q <= '0;
    end else if (!configured_q) begin
      desc_written_q <= fifo_sequencer_read_count;
    end else if (sequencer_fifo_desc_valid) begin
      desc_written_q <= desc_written_next;
    end
  end

  // ADOPTION REPORT
  // The core counts a chirp in its generation's bank from the read of its descriptor. An
  // adoption is therefore reported only once every descriptor written before it, and a close
  // owed at that point, has been read, so a commit never completes while a chirp of the old
  // generation still waits in the FIFO.
  assign adopt_mark = adopt ? desc_written_next : adopt_mark_q;
  assign adopt_close = adopt ? (close_owed_q && !close_write) : adopt_close_q;
  assign adopt_read_ahead = fifo_sequencer_read_count - adopt_mark;
  assign adopt_release = (adopt || adopt_wait_q) && !adopt_close
                         && !adopt_read_ahead[DESC_COUNT_W-1] && !report_adopt_q;

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      adopt_wait_q  <= 1'b0;
      adopt_mark_q  <= '0;
      adopt_close_q <= 1'b0;
    end else if (!receiver_sequencer_core_up) begin
      adopt_wait_q  <= 1'b0;
      adopt_close_q <= 1'b0;
    end else begin
      adopt_wait_q <= (adopt || adopt_wait_q) && !adopt_release;
      if (adopt) begin
        adopt_mark_q  <= desc_written_next;
        adopt_close_q <= close_owed_q && !close_write;
      end else if (adopt_close_q && (close_write || stop_now)) begin
        adopt_mark_q  <= adopt_mark_q + DESC_COUNT_W'(close_write);
        adopt_close_q <= 1'b0;
      end
    end
  end

  // ABORT DONE
  // The core renumbers its generations from the engine's at the end of an abort, so the
  // abort is reported done only after a held adoption report has gone out.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      abort_done_wait_q <= 1'b0;
    end else if (!adopt_wait_q) begin
      abort_done_wait_q <= 1'b0;
    end else if (abort_stage_q[2]) begin
      abort_done_wait_q <= 1'b1;
    end
  end

  always_comb begin
    sequencer_report_event.chirp_skipped = report_skip_q;
    sequencer_report_event.fifo_overflow = report_overflow_q;
    sequencer_report_event.frame_overrun = report_overrun_q;
    sequencer_report_event.frame_aborted = report_aborted_q;
    sequencer_report_event.sync_timeout  = report_timeout_q;
    sequencer_report_event.frame_start   = report_start_q;
  end

  assign sequencer_report_adopt         = report_adopt_q;
  assign sequencer_report_abort_done    = (abort_stage_q[2] || abort_done_wait_q) && !adopt_wait_q;
  assign sequencer_report_frame         = report_frame_q;
  assign sequencer_report_frame_gen     = report_gen_q;
  assign sequencer_report_frame_time    = report_time_q;
  assign sequencer_report_frame_skipped = report_skipped_q;
  assign sequencer_report_engine_gen    = working_q.generation;
  assign sequencer_report_running       = running_q;
  assign sequencer_report_configured    = configured_q;

  // PLAN INPUTS
  assign sequencer_receiver_adopt       = adopt;
  assign sequencer_plan_working         = working_q.tmg;
  assign sequencer_plan_in_frame        = (state_q == ST_CHIRP_IDLE) || (state_q == ST_CHIRP_RAMP);
  assign sequencer_plan_slot            = chirp_q.slot;
  assign sequencer_plan_loop            = chirp_q.loop;
  assign sequencer_plan_last            = chirp_q.last;
  assign sequencer_plan_next_frame      = next_frame_q[LFSR_W-1:0];
  assign sequencer_plan_dither          = frame_dither_q;

endmodule
