// Chirp and frame timing engine with its configuration receiver and core crossings.
module ctg_tmg
  import ctg_pkg::*;
  import ctg_tmg_pkg::*;
(
    // ADC DOMAIN
    input  logic                                   adc_clk,
    // verilator lint_off SYNCASYNCNET
    // The toggle synchronizers read their source reset as data to ignore pulses during it.
    input  logic                                   adc_rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic         [TIME_W-1:0]              time_ns,
    input  logic                                   sync_in,
    output logic                                   sync_out,
    output logic                                   mmic_ramp_start,
    output logic         [NUM_TX-1:0]              mmic_tx_enable,
    output logic         [NUM_TX-1:0][PHASE_W-1:0] mmic_tx_phase,
    output logic                                   mmic_adc_window,
    output logic                                   tmg_adc_window,
    output logic                                   tmg_adc_chirp_start,
    output logic                                   tmg_adc_skip,
    output logic                                   tmg_adc_abort,
    output ctg_adc_cfg_t                           tmg_adc_cfg,
    output ctg_decim_e                             tmg_adc_decim,

    // CORE DOMAIN
    input  logic                          core_clk,
    // verilator lint_off SYNCASYNCNET
    // The receiver samples the core reset as data, so the engine sees it at an ADC edge.
    input  logic                          core_rst_n,
    // verilator lint_on SYNCASYNCNET
    input  ctg_bank_t                     seq_tmg_bank,
    input  logic                          seq_tmg_apply_toggle,
    input  logic                          seq_tmg_run,
    input  logic                          seq_tmg_abort_toggle,
    output logic                          tmg_seq_adopt,
    output logic                          tmg_seq_abort_done,
    output ctg_adc_events_t               tmg_seq_event,
    output logic            [FRAME_W-1:0] tmg_seq_frame,
    output logic            [  GEN_W-1:0] tmg_seq_frame_gen,
    output logic            [ TIME_W-1:0] tmg_seq_frame_time,
    output logic                          tmg_seq_frame_skipped,
    output logic                          tmg_seq_running,
    output logic                          tmg_seq_configured,
    output logic            [  GEN_W-1:0] tmg_seq_engine_gen,
    output logic                          tmg_ifm_desc_valid,
    input  logic                          tmg_ifm_desc_ready,
    output ctg_desc_t                     tmg_ifm_desc
);

  // RECEIVER TO SEQUENCER AND PLAN
  ctg_tmg_copy_t                           receiver_pending;
  logic                                    receiver_pending_ready;
  logic                                    receiver_sequencer_core_up;
  logic                                    receiver_sequencer_abort;
  logic                                    receiver_sequencer_run;
  logic                                    sequencer_receiver_adopt;
  logic                                    run_prev_q;
  logic                                    run_clear_toggle_q;

  // SEQUENCER AND PLAN
  ctg_tmg_chirp_t                          plan_sequencer_chirp;
  ctg_tmg_cfg_t                            sequencer_plan_working;
  logic                                    sequencer_plan_in_frame;
  logic            [           SLOT_W-1:0] sequencer_plan_slot;
  logic            [           LOOP_W-1:0] sequencer_plan_loop;
  logic                                    sequencer_plan_last;
  logic            [           LFSR_W-1:0] sequencer_plan_next_frame;
  logic            [         DITHER_W-1:0] sequencer_plan_dither;

  // DESCRIPTOR FIFO
  logic                                    sequencer_fifo_desc_valid;
  ctg_desc_t                               sequencer_fifo_desc;
  logic                                    fifo_sequencer_ready;
  // verilator lint_off UNUSEDSIGNAL
  // The sequencer writes only when the FIFO has room, so the FIFO never overflows.
  logic                                    fifo_sequencer_overflow;
  // verilator lint_on UNUSEDSIGNAL
  logic            [$bits(ctg_desc_t)-1:0] fifo_desc_data;
  ctg_desc_count_t                         read_count_q;
  ctg_desc_count_t                         read_count_next;
  ctg_desc_count_t                         read_gray_q;
  ctg_desc_count_t                         read_gray_sync;
  ctg_desc_count_t                         fifo_sequencer_read_count;

  // SEQUENCER TO REPORT
  ctg_adc_events_t                         sequencer_report_event;
  logic                                    sequencer_report_adopt;
  logic                                    sequencer_report_abort_done;
  logic            [          FRAME_W-1:0] sequencer_report_frame;
  logic            [            GEN_W-1:0] sequencer_report_frame_gen;
  logic            [           TIME_W-1:0] sequencer_report_frame_time;
  logic                                    sequencer_report_frame_skipped;
  logic            [            GEN_W-1:0] sequencer_report_engine_gen;
  logic                                    sequencer_report_running;
  logic                                    sequencer_report_configured;

  // RUN CLEARED EVENTS
  // A low of RUN shorter than an ADC period can pass between two samples of the level, so
  // each fall is also sent as a toggle and the engine sees every clear.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      run_prev_q         <= 1'b0;
      run_clear_toggle_q <= 1'b0;
    end else begin
      run_prev_q <= seq_tmg_run;
      if (run_prev_q && !seq_tmg_run) begin
        run_clear_toggle_q <= !run_clear_toggle_q;
      end
    end
  end

  // CONFIGURATION RECEIVER
  ctg_tmg_receiver u_receiver (
      .adc_clk(adc_clk),
      .adc_rst_n(adc_rst_n),
      .core_rst_n(core_rst_n),
      .seq_tmg_bank(seq_tmg_bank),
      .seq_tmg_apply_toggle(seq_tmg_apply_toggle),
      .seq_tmg_abort_toggle(seq_tmg_abort_toggle),
      .seq_tmg_run(seq_tmg_run),
      .tmg_run_clear_toggle(run_clear_toggle_q),
      .sequencer_receiver_adopt(sequencer_receiver_adopt),
      .receiver_pending(receiver_pending),
      .receiver_pending_ready(receiver_pending_ready),
      .receiver_sequencer_core_up(receiver_sequencer_core_up),
      .receiver_sequencer_abort(receiver_sequencer_abort),
      .receiver_sequencer_run(receiver_sequencer_run)
  );

  // NEXT CHIRP
  ctg_tmg_plan u_plan (
      .adc_clk(adc_clk),
      .adc_rst_n(adc_rst_n),
      .receiver_plan_pending(receiver_pending.tmg),
      .receiver_pending_ready(receiver_pending_ready),
      .sequencer_plan_working(sequencer_plan_working),
      .sequencer_plan_in_frame(sequencer_plan_in_frame),
      .sequencer_plan_slot(sequencer_plan_slot),
      .sequencer_plan_loop(sequencer_plan_loop),
      .sequencer_plan_last(sequencer_plan_last),
      .sequencer_plan_next_frame(sequencer_plan_next_frame),
      .sequencer_plan_dither(sequencer_plan_dither),
      .plan_sequencer_chirp(plan_sequencer_chirp)
  );

  // SEQUENCER
  ctg_tmg_sequencer u_sequencer (
      .adc_clk(adc_clk),
      .adc_rst_n(adc_rst_n),
      .time_ns(time_ns),
      .sync_in(sync_in),
      .sync_out(sync_out),
      .mmic_ramp_start(mmic_ramp_start),
      .mmic_tx_enable(mmic_tx_enable),
      .mmic_tx_phase(mmic_tx_phase),
      .mmic_adc_window(mmic_adc_window),
      .tmg_adc_window(tmg_adc_window),
      .tmg_adc_chirp_start(tmg_adc_chirp_start),
      .tmg_adc_skip(tmg_adc_skip),
      .tmg_adc_cfg(tmg_adc_cfg),
      .tmg_adc_decim(tmg_adc_decim),
      .receiver_pending(receiver_pending),
      .receiver_pending_ready(receiver_pending_ready),
      .receiver_sequencer_core_up(receiver_sequencer_core_up),
      .receiver_sequencer_abort(receiver_sequencer_abort),
      .receiver_sequencer_run(receiver_sequencer_run),
      .sequencer_receiver_adopt(sequencer_receiver_adopt),
      .plan_sequencer_chirp(plan_sequencer_chirp),
      .sequencer_plan_working(sequencer_plan_working),
      .sequencer_plan_in_frame(sequencer_plan_in_frame),
      .sequencer_plan_slot(sequencer_plan_slot),
      .sequencer_plan_loop(sequencer_plan_loop),
      .sequencer_plan_last(sequencer_plan_last),
      .sequencer_plan_next_frame(sequencer_plan_next_frame),
      .sequencer_plan_dither(sequencer_plan_dither),
      .sequencer_fifo_desc_valid(sequencer_fifo_desc_valid),
      .sequencer_fifo_desc(sequencer_fifo_desc),
      .fifo_sequencer_ready(fifo_sequencer_ready),
      .fifo_sequencer_read_count(fifo_sequencer_read_count),
      .sequencer_report_event(sequencer_report_event),
      .sequencer_report_adopt(sequencer_report_adopt),
      .sequencer_report_abort_done(sequencer_report_abort_done),
      .sequencer_report_frame(sequencer_report_frame),
      .sequencer_report_frame_gen(sequencer_report_frame_gen),
      .sequencer_report_frame_time(sequencer_report_frame_time),
      .sequencer_report_frame_skipped(sequencer_report_frame_skipped),
      .sequencer_report_engine_gen(sequencer_report_engine_gen),
      .sequencer_report_running(sequencer_report_running),
      .sequencer_report_configured(sequencer_report_configured)
  );

  // DESCRIPTOR FIFO
  ctg_fifo_async #(
      .WIDTH($bits(ctg_desc_t)),
      .LOG2_DEPTH(DESC_LOG2_DEPTH)
  ) u_desc_fifo (
      .wr_clk(adc_clk),
      .wr_rst_n(adc_rst_n),
      .wr_valid(sequencer_fifo_desc_valid),
      .wr_ready(fifo_sequencer_ready),
      .wr_data(sequencer_fifo_desc),
      .wr_overflow(fifo_sequencer_overflow),
      .rd_clk(core_clk),
      .rd_rst_n(core_rst_n),
      .rd_valid(tmg_ifm_desc_valid),
      .rd_ready(tmg_ifm_desc_ready),
      .rd_data(fifo_desc_data)
  );

  assign tmg_ifm_desc = ctg_desc_t'(fifo_desc_data);

  // DESCRIPTORS READ BY THE CORE
  // The count crosses in gray code. The sequencer holds an adoption report until every
  // descriptor written before the adoption has been read here.
  assign read_count_next = read_count_q + 1'b1;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      read_count_q <= '0;
      read_gray_q  <= '0;
    end else if (tmg_ifm_desc_valid && tmg_ifm_desc_ready) begin
      read_count_q <= read_count_next;
      read_gray_q  <= read_count_next ^ (read_count_next >> 1);
    end
  end

  ctg_sync_2ff #(
      .WIDTH(DESC_COUNT_W),
      .RESET_VALUE('0)
  ) u_read_count_sync (
      .clk(adc_clk),
      .rst_n(adc_rst_n),
      .in_async(read_gray_q),
      .out_sync(read_gray_sync)
  );

  always_comb begin
    fifo_sequencer_read_count[DESC_COUNT_W-1] = read_gray_sync[DESC_COUNT_W-1];
    for (int i = DESC_COUNT_W - 2; i >= 0; i--) begin
      fifo_sequencer_read_count[i] = fifo_sequencer_read_count[i+1] ^ read_gray_sync[i];
    end
  end

  // The ADC side forgets owed beats and cuts the open chirp when the engine stops for an abort.
  assign tmg_adc_abort = receiver_sequencer_abort;

  // CORE REPORTS
  ctg_tmg_report u_report (
      .adc_clk(adc_clk),
      .adc_rst_n(adc_rst_n),
      .core_clk(core_clk),
      .core_rst_n(core_rst_n),
      .sequencer_report_event(sequencer_report_event),
      .sequencer_report_adopt(sequencer_report_adopt),
      .sequencer_report_abort_done(sequencer_report_abort_done),
      .sequencer_report_frame(sequencer_report_frame),
      .sequencer_report_frame_gen(sequencer_report_frame_gen),
      .sequencer_report_frame_time(sequencer_report_frame_time),
      .sequencer_report_frame_skipped(sequencer_report_frame_skipped),
      .sequencer_report_engine_gen(sequencer_report_engine_gen),
      .sequencer_report_running(sequencer_report_running),
      .sequencer_report_configured(sequencer_report_configured),
      .tmg_seq_event(tmg_seq_event),
      .tmg_seq_adopt(tmg_seq_adopt),
      .tmg_seq_abort_done(tmg_seq_abort_done),
      .tmg_seq_frame(tmg_seq_frame),
      .tmg_seq_frame_gen(tmg_seq_frame_gen),
      .tmg_seq_frame_time(tmg_seq_frame_time),
      .tmg_seq_frame_skipped(tmg_seq_frame_skipped),
      .tmg_seq_running(tmg_seq_running),
      .tmg_seq_configured(tmg_seq_configured),
      .tmg_seq_engine_gen(tmg_seq_engine_gen)
  );

endmodule
