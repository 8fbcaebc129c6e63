// Proof harness of the cube buffer hand-over between the front end, the back end and software.
module ctg_seq_cube_formal
  import ctg_pkg::*;
  import ctg_seq_pkg::*;
#(
    parameter int unsigned NUMBER_W = FRAME_W  // frame numbers seen by the harness
) (
    input logic clk,
    input logic rst_n,

    // TIMING ENGINE AND FRONT END
    input logic                frame_start,
    input logic [NUMBER_W-1:0] frame_number,
    input logic                frame_gen_parity,
    input logic                frame_skipped,
    input logic                frame_aborted,
    input logic                chirp_done,
    input logic [NUMBER_W-1:0] chirp_frame,
    input logic                fe_idle,
    input logic                fe_counts_zero,
    input logic                cube_done,
    input logic [NUMBER_W-1:0] cube_done_frame,

    // RESETS, ABORT AND REGISTERS
    input logic       adc_rst_n_sync,
    input logic       abort_request,
    input logic       engine_abort_done,
    input logic       cube_hold,
    input logic       cube_release,
    input logic [1:0] cube_release_mask,
    input logic       backend_pause,
    input logic [1:0] bank_backend_enable,

    // BACK-END UNITS
    input logic dfft_done,
    input logic cfar_done,
    input logic aoa_done,
    input logic out_done,
    input logic units_idle,
    input logic write_back_idle,
    input logic list_write_idle
);

  // Frame numbers, generations, chirps and unit reports are free. The numbers keep their
  // full width, because the proof takes no longer with it than with three bits.

  logic                  started_q = 1'b0;

  // Reset synchronizer output and its entry pulse, as ctg_seq forms them
  logic                  adc_up_q;
  logic                  adc_in_reset;
  logic                  adc_reset_enter;

  // Abort
  logic                  abort_tmg_toggle;
  logic                  abort_tmg_run;
  logic                  abort_busy;
  logic                  abort_start;
  logic                  abort_end;
  logic                  abort_fe_flush;
  logic                  abort_fe_abort;
  logic                  be_idle;

  // Frames
  ctg_chirp_t            chirp;
  logic                  fe_empty;
  logic [           1:0] cube_frames_held;
  logic                  frames_cube_start;
  logic                  frames_cube_start_buffer;
  logic                  frames_cube_start_parity;
  logic                  frames_cube_end;
  logic                  frames_cube_end_buffer;
  logic                  frames_cube_end_done;
  logic                  frames_cube_drop;
  logic [   FRAME_W-1:0] frames_cube_drop_frame;
  logic [     GEN_W-1:0] frames_cube_drop_gen;
  ctg_seq_frame_t        frames_end_record;
  logic [          15:0] frames_status;
  logic [   FRAME_W-1:0] frames_number;
  logic [    TIME_W-1:0] frames_time;
  logic [CYCLE_COUNT_W-1:0] frames_acq_cycles;
  logic [            31:0] frames_chirps;
  logic [   FRAME_W-1:0] frames_start_number;
  logic [     GEN_W-1:0] frames_start_gen;
  logic                  frames_active;
  logic                  frames_irq_start;
  logic                  frames_irq_done;
  logic                  frames_err_aborted;
  logic                  frames_err_dropped;

  // Buffers
  ctg_fe_cfg_t      [1:0] cfg_bank;
  ctg_seq_be_bank_t [1:0] be_bank;
  ctg_cube_cfg_t    [1:0] seq_cube_buffer;
  ctg_cube_owner_t  [1:0] seq_cube_owner;
  ctg_be_cfg_t      [1:0] buffer_be_cfg;
  logic             [3:0] cube_regs_status;
  logic             [1:0] be_held;
  logic             [1:0] be_release;

  // Back end
  ctg_seq_be_in_t            be_in;
  ctg_desc_t                 desc;
  ctg_be_cfg_t               be_cfg;
  ctg_be_frame_t             be_frame;
  logic                      be_dfft_start;
  logic                      be_cfar_start;
  logic                      be_aoa_start;
  logic                      be_out_start;
  logic                      be_abort;
  logic                      be_table_busy;
  logic                      be_aoa_table_busy;
  logic [              10:0] be_status;
  logic [CYCLE_COUNT_W-1:0]  be_doppler_cycles;
  logic [CYCLE_COUNT_W-1:0]  be_aoa_cycles;
  logic [CYCLE_COUNT_W-1:0]  be_list_cycles;
  logic [CYCLE_COUNT_W-1:0]  be_latency_cycles;
  logic [      FRAME_W-1:0]  be_list_frame;
  logic [ LIST_COUNT_W-1:0]  be_list_count;
  logic [  OVERWRITE_W-1:0]  be_list_overwrites;
  logic                      be_irq_detections;
  logic                      be_err_list_overflow;

  // ADC RESET SEEN BY THE CORE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_up_q <= 1'b0;
    end else begin
      adc_up_q <= adc_rst_n_sync;
    end
  end

  assign adc_in_reset    = !adc_rst_n_sync;
  assign adc_reset_enter = adc_up_q && !adc_rst_n_sync;

  // UNITS
  ctg_seq_abort u_abort (
      .clk(clk),
      .rst_n(rst_n),
      .regs_abort_request(abort_request),
      .regs_abort_run(1'b1),
      .adc_in_reset(adc_in_reset),
      .fe_abort_idle(fe_idle && be_idle),
      .tmg_abort_done(engine_abort_done),
      .abort_tmg_toggle(abort_tmg_toggle),
      .abort_tmg_run(abort_tmg_run),
      .abort_busy(abort_busy),
      .abort_start(abort_start),
      .abort_end(abort_end),
      .abort_fe_flush(abort_fe_flush),
      .abort_fe_abort(abort_fe_abort)
  );

  always_comb begin
    chirp            = '0;
    chirp.desc.frame = FRAME_W'(chirp_frame);
  end

  assign fe_empty = fe_idle && fe_counts_zero;

  ctg_seq_frames #(
      .FULL(1'b1)
  ) u_frames (
      .clk(clk),
      .rst_n(rst_n),
      .tmg_frames_start(frame_start),
      .tmg_frames_number(FRAME_W'(frame_number)),
      .tmg_frames_gen(GEN_W'(frame_gen_parity)),
      .tmg_frames_time('0),
      .tmg_frames_skipped(frame_skipped),
      .tmg_frames_aborted(frame_aborted),
      .fe_frames_chirp_done(chirp_done),
      .fe_frames_chirp(chirp),
      .fe_frames_empty(fe_empty),
      .cube_frames_done(cube_done),
      .cube_frames_number(FRAME_W'(cube_done_frame)),
      .cube_frames_bad(1'b0),
      .cube_frames_bad_buffer(1'b0),
      .abort_frames_start(abort_start),
      .abort_busy(abort_busy),
      .abort_end(abort_end),
      .adc_reset_enter(adc_reset_enter),
      .adc_in_reset(adc_in_reset),
      .cube_frames_held(cube_frames_held),
      .frames_cube_start(frames_cube_start),
      .frames_cube_start_buffer(frames_cube_start_buffer),
      .frames_cube_start_parity(frames_cube_start_parity),
      .frames_cube_end(frames_cube_end),
      .frames_cube_end_buffer(frames_cube_end_buffer),
      .frames_cube_end_done(frames_cube_end_done),
      .frames_cube_drop(frames_cube_drop),
      .frames_cube_drop_frame(frames_cube_drop_frame),
      .frames_cube_drop_gen(frames_cube_drop_gen),
      .frames_end_record(frames_end_record),
      .frames_status(frames_status),
      .frames_number(frames_number),
      .frames_time(frames_time),
      .frames_acq_cycles(frames_acq_cycles),
      .frames_chirps(frames_chirps),
      .frames_start_number(frames_start_number),
      .frames_start_gen(frames_start_gen),
      .frames_active(frames_active),
      .frames_irq_start(frames_irq_start),
      .frames_irq_done(frames_irq_done),
      .frames_err_aborted(frames_err_aborted),
      .frames_err_dropped(frames_err_dropped)
  );

  always_comb begin
    cfg_bank = '0;
    be_bank  = '0;
    for (int p = 0; p < 2; p++) begin
      be_bank[p].cfg.enable = bank_backend_enable[p];
    end
  end

  ctg_seq_cube u_cube (
      .clk(clk),
      .rst_n(rst_n),
      .frames_cube_start(frames_cube_start),
      .frames_cube_start_buffer(frames_cube_start_buffer),
      .frames_cube_start_parity(frames_cube_start_parity),
      .frames_cube_end(frames_cube_end),
      .frames_cube_end_buffer(frames_cube_end_buffer),
      .frames_cube_end_done(frames_cube_end_done),
      .tmg_cube_frame(FRAME_W'(frame_number)),
      .tmg_cube_gen(GEN_W'(frame_gen_parity)),
      .cube_frames_held(cube_frames_held),
      .regs_cube_hold(cube_hold),
      .regs_cube_release(cube_release),
      .regs_cube_release_mask(cube_release_mask),
      .cube_regs_status(cube_regs_status),
      .be_held(be_held),
      .be_release(be_release),
      .cfg_bank(cfg_bank),
      .be_bank(be_bank),
      .seq_cube_buffer(seq_cube_buffer),
      .seq_cube_owner(seq_cube_owner),
      .buffer_be_cfg(buffer_be_cfg)
  );

  always_comb begin
    be_in            = '0;
    be_in.dfft_done  = dfft_done;
    be_in.cfar_done  = cfar_done;
    be_in.aoa_done   = aoa_done;
    be_in.out_done   = out_done;
    be_in.dfft_idle  = units_idle;
    be_in.cfar_idle  = units_idle;
    be_in.aoa_idle   = units_idle;
    be_in.out_idle   = units_idle;
    be_in.cube_read_idle = units_idle;
    desc             = '0;
  end

  ctg_seq_backend u_backend (
      .clk(clk),
      .rst_n(rst_n),
      .frames_cube_end(frames_cube_end),
      .frames_cube_end_buffer(frames_cube_end_buffer),
      .frames_cube_end_done(frames_cube_end_done),
      .frames_end_record(frames_end_record),
      .buffer_be_cfg(buffer_be_cfg),
      .ifm_seq_take(1'b0),
      .ifm_seq_take_desc(desc),
      .ifm_seq_take_last(1'b0),
      .abort_busy(abort_busy),
      .regs_backend_pause(backend_pause),
      .be_idle(be_idle),
      .be_in(be_in),
      .cube_write_idle(write_back_idle),
      .cube_list_write_idle(list_write_idle),
      .cube_be_write_error(1'b0),
      .cube_be_read_error(1'b0),
      .be_cfg(be_cfg),
      .be_frame(be_frame),
      .be_dfft_start(be_dfft_start),
      .be_cfar_start(be_cfar_start),
      .be_aoa_start(be_aoa_start),
      .be_out_start(be_out_start),
      .be_abort(be_abort),
      .be_table_busy(be_table_busy),
      .be_aoa_table_busy(be_aoa_table_busy),
      .be_held(be_held),
      .be_release(be_release),
      .be_status(be_status),
      .be_doppler_cycles(be_doppler_cycles),
      .be_aoa_cycles(be_aoa_cycles),
      .be_list_cycles(be_list_cycles),
      .be_latency_cycles(be_latency_cycles),
      .be_list_frame(be_list_frame),
      .be_list_count(be_list_count),
      .be_list_overwrites(be_list_overwrites),
      .be_irq_detections(be_irq_detections),
      .be_err_list_overflow(be_err_list_overflow)
  );

  // RESET IN THE FIRST CYCLE
  // The core reset may come again at any later cycle.
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // REFERENCE
  // Each buffer's owner as the ports show it, the number, generation parity and back-end
  // enable of the frame that took it, and whether an abort or an ADC-domain reset has
  // cancelled that frame.
  logic [1:0]                        writing;
  logic [1:0]                        kept;
  logic [1:0]                        start_here;
  logic [1:0]                        done_here;
  logic [1:0]                        cancel_here;
  logic [1:0]                        flush_here;
  logic                              cancel_now;
  logic                              flush_now;
  ctg_phase_e                        phase;
  logic                              list_buffer;
  logic [1:0]                        queued;

  logic [1:0]                        writing_q;
  logic [1:0]                        held_q;
  logic [1:0]                        be_held_q;
  logic [1:0]                        kept_q;
  logic [1:0]                        done_q;
  logic [1:0]                        flush_q;
  logic [1:0]                        release_q;
  logic [1:0]                        keep_allowed_q;
  logic                              hold_q;
  logic                              abort_q;
  logic                              list_phase_q;
  logic [1:0]                        out_done_q;
  logic                              list_buffer_q;
  logic [1:0]                        queued_q;
  logic [1:0][NUMBER_W-1:0]          owner_q;
  logic [1:0]                        owner_parity_q;
  logic [1:0]                        owner_enable_q;
  logic [1:0]                        cancelled_q;
  logic [1:0]                        reset_seen_q;

  assign writing     = cube_regs_status[3:2];
  assign kept        = cube_frames_held & ~writing & ~be_held;
  assign cancel_now  = abort_start || adc_reset_enter || frame_aborted;
  assign flush_now   = abort_end || (fe_empty && !abort_busy);
  assign phase       = ctg_phase_e'(be_status[1:0]);
  assign list_buffer = be_status[4];

  for (genvar b = 0; b < 2; b++) begin : g_queued
    assign queued[b] = be_held[b] && !(phase != PHASE_IDLE && list_buffer == b[0]);
  end

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    assign start_here[b]  = frames_cube_start && frames_cube_start_buffer == b[0];
    assign done_here[b]   = cube_done && writing[b] && cube_done_frame == owner_q[b];
    assign cancel_here[b] = writing[b] && (cancelled_q[b] || cancel_now);
    assign flush_here[b]  = cancel_here[b] && flush_now && !done_here[b];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owner_q[b]        <= '0;
        owner_parity_q[b] <= 1'b0;
        owner_enable_q[b] <= 1'b0;
        cancelled_q[b]    <= 1'b0;
      end else if (start_here[b]) begin
        owner_q[b]        <= frame_number;
        owner_parity_q[b] <= frame_gen_parity;
        owner_enable_q[b] <= bank_backend_enable[frame_gen_parity];
        cancelled_q[b]    <= cancel_now || abort_busy || adc_in_reset;
      end else if (writing[b] && cancel_now) begin
        cancelled_q[b] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writing_q      <= '0;
      held_q         <= '0;
      be_held_q      <= '0;
      kept_q         <= '0;
      done_q         <= '0;
      flush_q        <= '0;
      release_q      <= '0;
      keep_allowed_q <= '0;
      hold_q         <= 1'b0;
      abort_q        <= 1'b0;
      list_phase_q   <= 1'b0;
      out_done_q     <= '0;
      list_buffer_q  <= 1'b0;
      queued_q       <= '0;
      reset_seen_q   <= '1;
    end else begin
      writing_q      <= writing;
      held_q         <= cube_frames_held;
      be_held_q      <= be_held;
      kept_q         <= kept;
      done_q         <= done_here;
      flush_q        <= flush_here;
      release_q      <= (cube_release ? cube_release_mask : 2'b00) | {2{!cube_hold}};
      keep_allowed_q <= {2{cube_hold}};
      hold_q         <= cube_hold;
      abort_q        <= abort_busy;
      list_phase_q   <= phase == PHASE_LIST;
      out_done_q     <= {out_done_q[0], out_done};
      list_buffer_q  <= list_buffer;
      queued_q       <= queued;
      reset_seen_q   <= '0;
    end
  end

  // PROPERTIES
  // A falling owner bit names the cycle before it, so each rule reads the registered copies.
  for (genvar b = 0; b < 2; b++) begin : g_properties
    logic writing_fell;
    logic be_held_rose;
    logic be_held_fell;
    logic kept_rose;
    logic kept_fell;

    assign writing_fell = writing_q[b] && !writing[b];
    assign be_held_rose = !be_held_q[b] && be_held[b];
    assign be_held_fell = be_held_q[b] && !be_held[b];
    assign kept_rose    = !kept_q[b] && kept[b];
    assign kept_fell    = kept_q[b] && !kept[b];

    always_comb begin
      if (started_q && rst_n) begin
        a_free_after_reset : assert (!reset_seen_q[b] || !cube_frames_held[b]);
        a_start_on_free : assert (!start_here[b] || (frame_start && !frame_skipped
            && frame_number[0] == b[0] && !cube_frames_held[b]));
        a_free_taken : assert (!(frame_start && !frame_skipped && frame_number[0] == b[0]
            && !cube_frames_held[b]) || start_here[b]);
        a_writer_not_backend : assert (!(writing[b] && be_held[b]));
        a_writing_ends_by_rule : assert (!writing_fell || done_q[b] || flush_q[b]);
        a_backend_after_last_response : assert (!be_held_rose
            || (done_q[b] && owner_enable_q[b] && !abort_q));
        a_backend_ends_by_rule : assert (!be_held_fell || abort_q
            || (be_irq_detections && list_phase_q && list_buffer_q == b[0]));
        a_kept_by_hold : assert (!kept_rose || (keep_allowed_q[b] && (done_q[b] || be_held_q[b])));
        a_kept_ends_by_rule : assert (!kept_fell || release_q[b]);
        a_aborted_frame_frees : assert (!(writing_fell && flush_q[b] && !done_q[b])
            || !cube_frames_held[b]);

        // Each event changes the owner as the interface says.
        a_done_to_backend : assert (!(done_q[b] && owner_enable_q[b] && !abort_q)
            || (be_held[b] && !writing[b]));
        a_done_to_kept_or_free : assert (!(done_q[b] && !(owner_enable_q[b] && !abort_q))
            || (!writing[b] && !be_held[b] && cube_frames_held[b] == hold_q));
        a_backend_release_to_owner : assert (!be_held_fell
            || (!writing[b] && cube_frames_held[b] == hold_q));
        a_detections_releases : assert (!(be_irq_detections && list_phase_q
            && list_buffer_q == b[0]) || !be_held[b]);
        a_abort_discards_queued : assert (!(abort_q && queued_q[b]) || !be_held[b]);
        a_release_frees_kept : assert (!(kept_q[b] && release_q[b]) || !cube_frames_held[b]);

        // ctg_cube writes only for the frame named here, so it must be the frame that took
        // the buffer, and only while that frame writes it.
        a_owner_writing : assert (seq_cube_owner[b].writing == writing[b]);
        a_owner_named : assert (!writing[b] || (FRAME_W'(owner_q[b]) == seq_cube_owner[b].frame
            && GEN_W'(owner_parity_q[b]) == seq_cube_owner[b].generation));
      end
    end
  end

  // DETECTIONS follows the list writer's done by the two registers of ctg_seq_backend.
  always_comb begin
    if (started_q && rst_n) begin
      a_detections_after_done : assert (!be_irq_detections || (out_done_q[1] && list_phase_q));
      a_abort_end_backend_empty : assert (!abort_end || be_held == '0);
    end
  end

  // REACHABILITY
  always_comb begin
    if (started_q && rst_n) begin
      c_backend_held : cover (be_held[0] && writing[1]);
      c_kept_after_backend : cover (kept[0] && be_held_q[0]);
      c_aborted_release : cover (writing_q[1] && flush_q[1] && !cube_frames_held[1]);
      c_detections_release : cover (be_held_q[1] && !cube_frames_held[1]);
      c_done_kept : cover (done_q[0] && !owner_enable_q[0] && hold_q && kept[0]);
      c_queued_discarded : cover (abort_q && queued_q[1] && !be_held[1]);
      c_kept_released : cover (kept_q[0] && release_q[0] && !cube_frames_held[0]);

      // Situations around a hand-over
      c_abort_in_doppler : cover (abort_start && phase == PHASE_DOPPLER && writing[1]);
      c_abort_in_aoa : cover (abort_start && phase == PHASE_AOA);
      c_abort_in_list : cover (abort_start && phase == PHASE_LIST && queued[0]);
      c_adc_reset_while_writing : cover (adc_reset_enter && writing[0] && be_held[1]);
      c_drop_as_hold_clears : cover (frame_start && !frame_skipped && !frame_number[0]
          && kept[0] && !cube_hold);
      c_claim_as_backend_lets_go : cover (be_held_q[1] && !be_held[1] && start_here[1]);
      c_claim_as_release_frees : cover (kept_q[0] && !kept[0] && start_here[0]);
    end
  end

endmodule
