// Checker bound to ctg_seq.
module ctg_seq_checker
  import ctg_pkg::*;
  import ctg_seq_pkg::*;
#(
    parameter bit FULL = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // AXI4-LITE SLAVE
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [     STRB_W-1:0] s_axil_wstrb,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,

    // COMMIT
    input logic                              commit_shadow_take,
    input logic                              commit_pending,
    input logic        [1:0][INFLIGHT_W-1:0] commit_inflight,
    input logic                              fe_commit_enter,
    input logic                              fe_commit_enter_parity,
    input logic        [2:0]                 fe_commit_leave,
    input logic        [2:0]                 fe_commit_leave_parity,
    input logic                              adc_in_reset,
    input ctg_bank_t                         seq_tmg_bank,
    input logic                              seq_tmg_apply_toggle,
    input ctg_fe_cfg_t                       cfg_bank0,
    input ctg_fe_cfg_t                       cfg_bank1,

    // ABORT
    input logic abort_busy,
    input logic abort_end,
    input logic seq_fe_flush,
    input logic seq_fe_abort,
    input logic seq_tmg_run,

    // INTERRUPT
    input logic [NUM_IRQ-1:0] events_irq_status,
    input logic [NUM_IRQ-1:0] events_irq_enable,
    input logic               irq,

    // TABLE PORT
    input logic seq_rfft_table_req,
    input logic seq_rfft_table_write,
    input logic rfft_seq_busy,
    input logic rfft_seq_table_rvalid,
    input logic seq_ifm_table_req,
    input logic seq_ifm_table_write,
    input logic ifm_seq_busy,
    input logic ifm_seq_table_rvalid,

    // FRAMES AND CUBE BUFFERS
    input logic                          tmg_frame_event,
    input logic [FRAME_W+GEN_W+TIME_W:0] tmg_frame_fields,
    input logic                          frame_start,
    input logic                          frame_skipped,
    input logic                          frame_cube_start,
    input logic                          seq_cube_drop,

    // BACK END
    // lint_off reason: each build checks a different part of these
    /* verilator lint_off UNUSEDSIGNAL */
    input logic            [10:0] be_status,
    input ctg_seq_be_out_t        seq_be,
    input logic                   regs_backend_pause,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   be_irq_detections
);

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  // CHANNEL RULES
  ctg_handshake_checker #(
      .WIDTH(AXIL_ADDR_W)
  ) u_aw_checker (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axil_awvalid),
      .ready(s_axil_awready),
      .data (s_axil_awaddr)
  );

  ctg_handshake_checker #(
      .WIDTH(AXIL_DATA_W + STRB_W)
  ) u_w_checker (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axil_wvalid),
      .ready(s_axil_wready),
      .data ({s_axil_wdata, s_axil_wstrb})
  );

  ctg_handshake_checker #(
      .WIDTH(2)
  ) u_b_checker (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axil_bvalid),
      .ready(s_axil_bready),
      .data (s_axil_bresp)
  );

  ctg_handshake_checker #(
      .WIDTH(AXIL_ADDR_W)
  ) u_ar_checker (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axil_arvalid),
      .ready(s_axil_arready),
      .data (s_axil_araddr)
  );

  ctg_handshake_checker #(
      .WIDTH(AXIL_DATA_W + 2)
  ) u_r_checker (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axil_rvalid),
      .ready(s_axil_rready),
      .data ({s_axil_rdata, s_axil_rresp})
  );

  // PORT CLOSED AROUND RESET
  a_closed_after_reset :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid)
  else $error("register port open in the first cycle after reset");

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_axil_bvalid && s_axil_rvalid))
  else $error("write and read responses at once");

  // COMMIT
  a_take_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_shadow_take |-> !commit_pending && !abort_busy && !adc_in_reset)
  else $error("APPLY taken while a commit, abort or ADC reset is in progress");

  a_bank_steady :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_shadow_take |=> $stable(
      seq_tmg_bank
  ) && $stable(
      cfg_bank0
  ) && $stable(
      cfg_bank1
  ))
  else $error("a bank changed without a take");

  a_toggle_with_take :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      seq_tmg_apply_toggle
  ) |-> $past(
      commit_shadow_take
  ))
  else $error("apply toggle without a take");

  // CHIRPS IN FLIGHT
  for (genvar p = 0; p < 2; p++) begin : g_inflight
    logic [1:0] leaves;
    logic [1:0] enters;

    assign leaves = 2'(fe_commit_leave[0] && fe_commit_leave_parity[0] == p[0])
        + 2'(fe_commit_leave[1] && fe_commit_leave_parity[1] == p[0])
        + 2'(fe_commit_leave[2] && fe_commit_leave_parity[2] == p[0]);
    assign enters = 2'(fe_commit_enter && fe_commit_enter_parity == p[0]);

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      (INFLIGHT_W + 1)'(commit_inflight[p]) + (INFLIGHT_W + 1)'(enters)
        >= (INFLIGHT_W + 1)'(leaves))
    else $error("more chirps left the front end than entered it");

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) commit_inflight[p] != '1)
    else $error("chirp count at its limit");
  end

  // A unit reports its last drop no later than the cycle its idle level rises, so the count
  // after this cycle's leaves must be zero.
  logic [1:0] remaining_zero;

  for (genvar p = 0; p < 2; p++) begin : g_remaining
    assign remaining_zero[p] = (INFLIGHT_W + 1)'(commit_inflight[p])
        + (INFLIGHT_W + 1)'(g_inflight[p].enters) == (INFLIGHT_W + 1)'(g_inflight[p].leaves);
  end

  a_empty_at_abort_end :
  assert property (@(posedge clk) disable iff (!rst_n) abort_end |-> &remaining_zero)
  else $error("abort ended with chirps unaccounted for");

  // ABORT
  a_flush_during_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort_busy |=> seq_fe_flush)
  else $error("abort in progress without flush");

  a_fe_abort_inside_abort :
  assert property (@(posedge clk) disable iff (!rst_n) seq_fe_abort |-> abort_busy)
  else $error("seq_fe_abort outside an abort");

  a_no_run_during_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort_busy |=> !seq_tmg_run)
  else $error("run level high during an abort");

  // INTERRUPT LINE
  a_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq == $past(
      |(events_irq_status & events_irq_enable)
  ))
  else $error("irq does not follow status and enable");

  // TABLE PORT
  a_window_request_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) seq_rfft_table_req |-> $past(!rfft_seq_busy))
  else $error("window request while ctg_rfft was busy");

  a_taper_request_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) seq_ifm_table_req |-> $past(!ifm_seq_busy))
  else $error("taper request while ctg_ifm was busy");

  a_window_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_rfft_table_req && !seq_rfft_table_write |-> ##[1:8] rfft_seq_table_rvalid)
  else $error("ctg_rfft did not return table data");

  a_taper_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_ifm_table_req && !seq_ifm_table_write |-> ##[1:8] ifm_seq_table_rvalid)
  else $error("ctg_ifm did not return table data");

  // FRAMES AND CUBE BUFFERS
  // The frame fields are taken a cycle after the start event, so ctg_tmg must hold them.
  a_frame_fields_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tmg_frame_event |=> $stable(
      tmg_frame_fields
  ))
  else $error("frame fields changed in the cycle after the frame start event");

  // A frame skipped at the descriptor crossing has no chirp in the core, so it takes no
  // buffer and ctg_cube is not told to discard anything for it.
  a_skipped_frame_no_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_start && frame_skipped |-> !frame_cube_start ##1 !seq_cube_drop)
  else $error("skipped frame took a buffer or sent a drop");

  if (!FULL) begin : g_head
    a_no_drop_in_head :
    assert property (@(posedge clk) disable iff (!rst_n) !seq_cube_drop)
    else $error("frame dropped in the head build");
  end else begin : g_full
    a_drop_is_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) seq_cube_drop |=> !seq_cube_drop)
    else $error("drop pulse longer than a cycle");
  end

  // BACK END
  if (FULL) begin : g_backend
    ctg_phase_e phase;
    ctg_phase_e phase_before_q;
    logic       abort_before_q;

    assign phase = ctg_phase_e'(be_status[1:0]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        phase_before_q <= PHASE_IDLE;
        abort_before_q <= 1'b0;
      end else begin
        phase_before_q <= phase;
        abort_before_q <= abort_busy;
      end
    end

    a_phase_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      phase != phase_before_q |-> (phase_before_q == PHASE_IDLE && phase == PHASE_DOPPLER)
          || (phase_before_q == PHASE_DOPPLER && phase == PHASE_AOA)
          || (phase_before_q == PHASE_AOA && phase == PHASE_LIST)
          || (phase == PHASE_IDLE && (phase_before_q == PHASE_LIST || abort_before_q)))
    else $error("back-end phases out of order");

    a_no_start_in_abort_or_pause :
    assert property (@(posedge clk) disable iff (!rst_n)
      phase_before_q == PHASE_IDLE && phase == PHASE_DOPPLER
          |-> !abort_before_q && !$past(
        regs_backend_pause
    ))
    else $error("DOPPLER started during an abort or a pause");

    a_starts_together :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_be.dfft_start == seq_be.cfar_start
          && (seq_be.dfft_start == (phase == PHASE_DOPPLER && phase_before_q == PHASE_IDLE)))
    else $error("Doppler and CFAR starts not at the entry to DOPPLER");

    a_aoa_start_at_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_be.aoa_start == (phase == PHASE_AOA && phase_before_q == PHASE_DOPPLER))
    else $error("angle start not at the entry to AOA");

    a_config_steady :
    assert property (@(posedge clk) disable iff (!rst_n)
      phase != PHASE_IDLE && phase_before_q != PHASE_IDLE |-> $stable(
        seq_be.cfg
    ))
    else $error("back-end configuration changed inside a frame");

    a_frame_steady :
    assert property (@(posedge clk) disable iff (!rst_n)
      phase != PHASE_IDLE && phase_before_q != PHASE_IDLE |-> $stable(
        seq_be.frame.frame
    ) && $stable(
        seq_be.frame.timestamp
    ) && $stable(
        seq_be.frame.buffer
    ) && (!$past(
        seq_be.frame.bad
    ) || seq_be.frame.bad))
    else $error("frame facts changed inside a frame, or BAD fell");

    a_doppler_tables_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_be.dfft_table_req || seq_be.cfar_table_req |-> phase != PHASE_DOPPLER)
    else $error("Doppler or CFAR table request in DOPPLER");

    a_angle_tables_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
      seq_be.aoa_table_req |-> phase != PHASE_AOA)
    else $error("angle table request in AOA");

    a_detections_after_list :
    assert property (@(posedge clk) disable iff (!rst_n)
      be_irq_detections |-> phase_before_q == PHASE_LIST || $past(
        phase_before_q
    ) == PHASE_LIST)
    else $error("DETECTIONS outside the end of LIST");

    // TEST PLAN COVER POINTS
    c_pause_in_doppler :
    cover property (@(posedge clk) disable iff (!rst_n) regs_backend_pause && phase == PHASE_DOPPLER);

    c_abort_in_backend :
    cover property (@(posedge clk) disable iff (!rst_n) abort_busy && phase != PHASE_IDLE);

    c_cube_drop :
    cover property (@(posedge clk) disable iff (!rst_n) seq_cube_drop);

    c_detections :
    cover property (@(posedge clk) disable iff (!rst_n) be_irq_detections);
  end else begin : g_no_backend
    a_back_end_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
      be_status == '0 && !seq_be.dfft_start && !seq_be.aoa_start && !seq_be.out_start
          && !be_irq_detections)
    else $error("back-end activity in the head build");
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ctg_seq ctg_seq_checker #(
    .FULL(FULL)
) u_seq_checker (
    .clk(core_clk),
    .rst_n(core_rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .commit_shadow_take(commit_shadow_take),
    .commit_pending(commit_pending),
    .commit_inflight(commit_inflight),
    .fe_commit_enter(ifm_start_q),
    .fe_commit_enter_parity(ifm_start_parity_q),
    .fe_commit_leave(fe_commit_leave),
    .fe_commit_leave_parity(fe_commit_leave_parity),
    .adc_in_reset(adc_in_reset),
    .seq_tmg_bank(seq_tmg_bank),
    .seq_tmg_apply_toggle(seq_tmg_apply_toggle),
    .cfg_bank0(cfg_bank0),
    .cfg_bank1(cfg_bank1),
    .abort_busy(abort_busy),
    .abort_end(abort_end),
    .seq_fe_flush(seq_fe_flush),
    .seq_fe_abort(seq_fe_abort),
    .seq_tmg_run(seq_tmg_run),
    .events_irq_status(events_irq_status),
    .events_irq_enable(events_irq_enable),
    .irq(irq),
    .seq_rfft_table_req(seq_rfft_table_req),
    .seq_rfft_table_write(seq_rfft_table_write),
    .rfft_seq_busy(rfft_seq_busy),
    .rfft_seq_table_rvalid(rfft_seq_table_rvalid),
    .seq_ifm_table_req(seq_ifm_table_req),
    .seq_ifm_table_write(seq_ifm_table_write),
    .ifm_seq_busy(ifm_seq_busy),
    .ifm_seq_table_rvalid(ifm_seq_table_rvalid),
    .tmg_frame_event(tmg_seq_event.frame_start),
    .tmg_frame_fields({
      tmg_seq_frame, tmg_seq_frame_gen, tmg_seq_frame_time, tmg_seq_frame_skipped
    }),
    .frame_start(tmg_frame_start_q),
    .frame_skipped(tmg_frame_skipped_q),
    .frame_cube_start(frames_cube_start),
    .seq_cube_drop(seq_cube_drop),
    .be_status(be_status),
    .seq_be(seq_be),
    .regs_backend_pause(regs_backend_pause),
    .be_irq_detections(be_irq_detections)
);
