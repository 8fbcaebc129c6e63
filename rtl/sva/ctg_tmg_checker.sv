// Checker bound to ctg_tmg.
module ctg_tmg_checker
  import ctg_pkg::*;
  import ctg_tmg_pkg::*;
#(
    localparam int unsigned DESC_W  = $bits(ctg_desc_t),
    localparam int unsigned STORE_W = DESC_W << DESC_LOG2_DEPTH,
    localparam int unsigned PTR_W   = DESC_LOG2_DEPTH + 1
) (
    input logic                                        adc_clk,
    input logic                                        adc_rst_n,
    input logic                                        core_clk,
    input logic                                        core_rst_n,
    input logic                                        sync_out,
    input logic                                        mmic_ramp_start,
    input logic            [  NUM_TX-1:0]              mmic_tx_enable,
    input logic            [  NUM_TX-1:0][PHASE_W-1:0] mmic_tx_phase,
    input logic                                        mmic_adc_window,
    input logic                                        tmg_adc_chirp_start,
    input logic                                        desc_write,
    input logic                                        desc_room,
    // lint_off reason: only the flags of a written descriptor are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input ctg_desc_t                                   desc_written,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                        chirp_write,
    input logic                                        close_owed,
    input logic                                        frame_skip,
    input logic                                        desc_read_open,
    input logic                                        tmg_ifm_desc_valid,
    input logic                                        tmg_ifm_desc_ready,
    input ctg_desc_t                                   tmg_ifm_desc,
    input ctg_tmg_state_e                              state,
    input logic            [ CYCLE_W-1:0]              ramp_cycle,
    input logic                                        chirp_first,
    input logic                                        launch,
    input logic                                        adopt,
    input logic                                        plan_adopt,
    input logic                                        core_up,
    input logic                                        abort,
    input logic                                        configured,
    input logic            [   GEN_W-1:0]              generation,
    input logic            [         3:0]              log2_fft,
    input ctg_decim_e                                  decim,
    input logic                                        pending_valid,
    input logic                                        pending_ready,
    input logic                                        take_copy,
    input ctg_adc_events_t                             event_pulse,
    input logic                                        adopt_pulse,
    input logic                                        abort_done_pulse,
    input logic                                        run,
    input logic                                        run_clear_sync,
    input logic                                        running,
    input logic                                        first_ramp,
    input logic            [ FRAME_W-1:0]              run_frames,
    input logic            [PERIOD_W-1:0]              frame_limit,
    // lint_off reason: only the generation of each waiting descriptor is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input ctg_desc_t                                   close_desc,
    input logic            [ STORE_W-1:0]              desc_storage,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [   PTR_W-1:0]              desc_wr_ptr,
    input logic            [   PTR_W-1:0]              desc_rd_ptr,
    input logic                                        core_adopt,
    input logic            [   GEN_W-1:0]              core_engine_gen
);

  // The resets only disable the properties and the window counter.
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned WINDOW_COUNT_W = 14;

  logic                      outputs_idle;
  logic                      in_frame;
  logic [WINDOW_COUNT_W-1:0] window_len;
  logic [WINDOW_COUNT_W-1:0] window_len_q;
  logic [WINDOW_COUNT_W-1:0] window_count_q;
  logic                      run_q;
  logic                      run_restart;

  assign outputs_idle = !sync_out && !mmic_ramp_start && (mmic_tx_enable == '0)
                        && (mmic_tx_phase == '0) && !mmic_adc_window && !tmg_adc_chirp_start;
  assign in_frame = (state == ST_CHIRP_IDLE) || (state == ST_CHIRP_RAMP);
  assign window_len = WINDOW_COUNT_W'(1) << (SHIFT_W'(log2_fft) + SHIFT_W'(decim));

  // WINDOW LENGTH
  // The length is held from the window's first cycle, because a new generation can be adopted
  // in the cycle right after a window that ends its frame.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      window_count_q <= '0;
      window_len_q   <= '0;
    end else if (mmic_adc_window) begin
      window_count_q <= window_count_q + 1'b1;
      if (window_count_q == '0) begin
        window_len_q <= window_len;
      end
    end else begin
      window_count_q <= '0;
    end
  end

  // RUN EDGES
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= run;
    end
  end

  assign run_restart = (run && !run_q) || (adopt && run);

  // RESETS AND STOPS
  a_reset_outputs_idle :
  assert property (@(posedge adc_clk) !adc_rst_n |-> outputs_idle)
  else $error("MMIC output active during ADC reset");

  a_core_reset_stops :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    !core_up |=> outputs_idle && !configured && !pending_valid && (state == ST_STOPPED))
  else $error("engine still active after the core reset was seen");

  a_abort_stops :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    abort |=> outputs_idle && !pending_valid && (state == ST_STOPPED))
  else $error("engine still active after an abort");

  a_state_legal :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    state inside {ST_STOPPED, ST_WAIT_SYNC, ST_WAIT_PERIOD, ST_CHIRP_IDLE, ST_CHIRP_RAMP})
  else $error("illegal sequencer state");

  // SCHEDULE SHAPE
  a_ramp_start_single :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) mmic_ramp_start |=> !mmic_ramp_start)
  else $error("ramp start longer than one cycle");

  a_ramp_start_place :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    mmic_ramp_start |-> (state == ST_CHIRP_RAMP) && (ramp_cycle == '0))
  else $error("ramp start outside the first ramp cycle");

  a_descriptor_at_ramp :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) chirp_write |-> mmic_ramp_start)
  else $error("chirp descriptor write not in the ramp start cycle");

  // DESCRIPTOR CROSSING
  a_write_with_room :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) desc_write |-> desc_room)
  else $error("descriptor written into a full FIFO");

  a_close_goes_first :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) close_owed |-> !chirp_write)
  else $error("chirp descriptor written while a close is owed");

  a_skipped_frame_silent :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    frame_skip && mmic_ramp_start && !chirp_first |-> !chirp_write)
  else $error("descriptor written for a chirp of a skipped frame");

  a_close_ends_frame :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    desc_write && !chirp_write |-> desc_written.close && desc_written.last_of_frame
    && !desc_written.first_of_frame)
  else $error("closing descriptor without its last-of-frame flag");

  a_window_in_ramp :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    mmic_adc_window |-> (state == ST_CHIRP_RAMP) && (window_count_q < window_len))
  else $error("ADC window outside the ramp or longer than N D");

  a_window_full :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    !mmic_adc_window && (window_count_q != '0) && $past(
      core_up && !abort
  ) |-> window_count_q == window_len_q)
  else $error("ADC window closed before N D cycles");

  a_chirp_start_first :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    tmg_adc_chirp_start == (mmic_adc_window && (window_count_q == '0)))
  else $error("chirp start pulse not on the first window cycle");

  a_tx_in_chirp :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    (mmic_tx_enable != '0) || (mmic_tx_phase != '0) |-> in_frame)
  else $error("transmitter lines active outside a chirp");

  a_sync_out_at_start :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    sync_out |-> (state == ST_CHIRP_IDLE) && chirp_first && $past(
      launch
  ))
  else $error("sync_out outside a frame start cycle");

  // GENERATIONS
  a_adopt_ready :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) adopt |-> pending_ready)
  else $error("adopted a copy that was not usable");

  // The first chirp of a frame is planned from the pending copy exactly when that copy is
  // adopted at the launch or a cycle before it, so a frame never mixes the plan of one
  // generation with the fields of another.
  logic adopt_q;

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      adopt_q <= 1'b0;
    end else begin
      adopt_q <= adopt;
    end
  end

  a_launch_adopts_its_plan :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    launch |-> plan_adopt == (adopt || adopt_q))
  else $error("frame started with a plan from one generation and the fields of another");

  a_adopt_idle_or_start :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    adopt |-> launch || (state == ST_STOPPED) || (state == ST_WAIT_SYNC))
  else $error("adopted a generation inside a frame");

  a_generation_stable_in_frame :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) in_frame && !launch |=> $stable(
      generation
  ))
  else $error("generation changed inside a frame");

  a_no_copy_while_pending :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) take_copy |-> !pending_valid)
  else $error("APPLY toggle arrived while a copy was pending");

  // ABORT
  // From the stop the engine writes no descriptor until the next ramp start, an owed close
  // included.
  logic abort_silent_q;

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      abort_silent_q <= 1'b0;
    end else if (abort) begin
      abort_silent_q <= 1'b1;
    end else if (mmic_ramp_start) begin
      abort_silent_q <= 1'b0;
    end
  end

  a_abort_forgets_close :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) abort |=> !close_owed)
  else $error("closing descriptor still owed after an abort");

  a_abort_writes_nothing :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    abort_silent_q && !mmic_ramp_start |-> !desc_write)
  else $error("descriptor written between an abort and the next ramp start");

  // ADOPTION REPORT
  // The core hears of an adoption only once no descriptor of another generation waits in the
  // FIFO, in its read register or as an owed close, so the commit counts every older chirp.
  logic                            older_waiting;
  logic      [          PTR_W-1:0] desc_level;
  logic      [DESC_LOG2_DEPTH-1:0] desc_slot;
  // lint_off reason: only the generation of a waiting descriptor is checked
  /* verilator lint_off UNUSEDSIGNAL */
  ctg_desc_t                       desc_waiting;
  /* verilator lint_on UNUSEDSIGNAL */

  assign desc_level = desc_wr_ptr - desc_rd_ptr;

  always_comb begin
    older_waiting = (close_owed && (close_desc.generation != core_engine_gen))
        || (tmg_ifm_desc_valid && (tmg_ifm_desc.generation != core_engine_gen));
    for (int unsigned k = 0; k < (1 << DESC_LOG2_DEPTH); k++) begin
      desc_slot = desc_rd_ptr[DESC_LOG2_DEPTH-1:0] + DESC_LOG2_DEPTH'(k);
      desc_waiting = ctg_desc_t'(desc_storage[desc_slot*DESC_W+:DESC_W]);
      if ((PTR_W'(k) < desc_level) && (desc_waiting.generation != core_engine_gen)) begin
        older_waiting = 1'b1;
      end
    end
  end

  a_adopt_after_older_descriptors :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) core_adopt |-> !older_waiting)
  else $error("adoption reported while a descriptor of an older generation waits");

  // FRAME LIMIT
  a_run_count_restart :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) run_restart |=> run_frames == '0)
  else $error("frame count of the run not restarted at a RUN edge or an adoption");

  a_run_count_step :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    !run_restart && !first_ramp |=> $stable(
      run_frames
  ) || (run_frames == '0))
  else $error("frame count of the run changed without a frame start");

  a_run_count_frame :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    first_ramp && !run_restart |=> run_frames == $past(
      run_frames
  ) + 1'b1)
  else $error("frame start not counted in the run");

  a_run_within_limit :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    first_ramp |-> (frame_limit == '0) || (run_frames < frame_limit))
  else $error("frame started past FRAME_LIMIT");

  // RUN CLEARS
  // The checker keeps its own copy of the synchronized toggle, so the receiver's edge detect
  // is checked too. The copy has no reset, because in the first cycle after an ADC reset it
  // must hold the level of the cycle before, as the receiver's does.
  logic run_clear_prev_q;

  always_ff @(posedge adc_clk) begin
    run_clear_prev_q <= run_clear_sync;
  end

  a_run_clear_shows_run_low :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    core_up && (run_clear_sync != run_clear_prev_q) |-> !run)
  else $error("RUN clear seen by its toggle did not show the sequencer RUN low");

  // RUNNING LEVEL
  // The level crosses to the core through a two-flop synchronizer, so it must be a flop that
  // equals the state decode in every cycle, reset included.
  a_running_exact :
  assert property (@(posedge adc_clk) running == (state != ST_STOPPED))
  else $error("running level to the core differs from the sequencer state");

  // EVENT PULSES
  // The toggle crossing needs each source two ADC cycles apart.
  a_event_spacing :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    (event_pulse != '0) |=> ((event_pulse & $past(
      event_pulse
  )) == '0))
  else $error("event pulses in consecutive cycles");

  a_adopt_spacing :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) adopt_pulse |=> !adopt_pulse)
  else $error("adopt pulses in consecutive cycles");

  a_abort_done_spacing :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    abort_done_pulse |=> !abort_done_pulse)
  else $error("abort done pulses in consecutive cycles");

  // DESCRIPTOR CHANNEL
  // An ADC-domain reset flushes the FIFO and may drop a waiting descriptor, so the rule is
  // checked only while the read side is open.
  ctg_handshake_checker #(
      .WIDTH($bits(ctg_desc_t))
  ) u_desc_handshake (
      .clk  (core_clk),
      .rst_n(core_rst_n && desc_read_open),
      .valid(tmg_ifm_desc_valid),
      .ready(tmg_ifm_desc_ready),
      .data (tmg_ifm_desc)
  );

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ctg_tmg ctg_tmg_checker u_tmg_checker (
    .adc_clk(adc_clk),
    .adc_rst_n(adc_rst_n),
    .core_clk(core_clk),
    .core_rst_n(core_rst_n),
    .sync_out(sync_out),
    .mmic_ramp_start(mmic_ramp_start),
    .mmic_tx_enable(mmic_tx_enable),
    .mmic_tx_phase(mmic_tx_phase),
    .mmic_adc_window(mmic_adc_window),
    .tmg_adc_chirp_start(tmg_adc_chirp_start),
    .desc_write(sequencer_fifo_desc_valid),
    .desc_room(fifo_sequencer_ready),
    .desc_written(sequencer_fifo_desc),
    .chirp_write(u_sequencer.chirp_write),
    .close_owed(u_sequencer.close_owed_q),
    .frame_skip(u_sequencer.frame_skip_q),
    .desc_read_open(u_desc_fifo.rd_open),
    .tmg_ifm_desc_valid(tmg_ifm_desc_valid),
    .tmg_ifm_desc_ready(tmg_ifm_desc_ready),
    .tmg_ifm_desc(tmg_ifm_desc),
    .state(u_sequencer.state_q),
    .ramp_cycle(u_sequencer.ramp_cycle_q),
    .chirp_first(u_sequencer.chirp_q.first),
    .launch(u_sequencer.launch),
    .adopt(u_sequencer.adopt),
    .plan_adopt(plan_sequencer_chirp.adopt),
    .core_up(receiver_sequencer_core_up),
    .abort(receiver_sequencer_abort),
    .configured(u_sequencer.configured_q),
    .generation(u_sequencer.working_q.generation),
    .log2_fft(u_sequencer.working_q.tmg.log2_fft),
    .decim(u_sequencer.working_q.tmg.decim),
    .pending_valid(u_receiver.pending_valid_q),
    .pending_ready(receiver_pending_ready),
    .take_copy(u_receiver.take_copy),
    .event_pulse(sequencer_report_event),
    .adopt_pulse(sequencer_report_adopt),
    .abort_done_pulse(sequencer_report_abort_done),
    .run(receiver_sequencer_run),
    .run_clear_sync(u_receiver.run_clear_sync),
    .running(sequencer_report_running),
    .first_ramp(u_sequencer.first_ramp),
    .run_frames(u_sequencer.run_frames_q),
    .frame_limit(u_sequencer.working_q.tmg.frame_limit),
    .close_desc(u_sequencer.close_desc_q),
    .desc_storage(u_desc_fifo.storage_q),
    .desc_wr_ptr(u_desc_fifo.wr_bin_q),
    .desc_rd_ptr(u_desc_fifo.rd_bin_q),
    .core_adopt(tmg_seq_adopt),
    .core_engine_gen(u_report.engine_gen_q)
);
