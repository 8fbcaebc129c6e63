// Register port, configuration commit and sequencing state of Cotinga-RSP.
module ctg_seq
  import ctg_pkg::*;
  import ctg_seq_pkg::*;
#(
    parameter bit          FULL           = 1'b0,
    // Register blocks kept, below the shipped counts only for a reduced layout build
    parameter int unsigned PROFILE_BLOCKS = NUM_PROFILES,
    parameter int unsigned SLOT_BLOCKS    = NUM_SLOTS,
    parameter int unsigned OFFSET_WORDS   = NUM_RX
) (
    input logic core_clk,
    input logic core_rst_n,
    input logic adc_rst_n,

    // AXI4-LITE SLAVE
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [     STRB_W-1:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   irq,

    // CONFIGURATION BANKS
    output ctg_fe_cfg_t cfg_bank0,
    output ctg_fe_cfg_t cfg_bank1,

    // TIMING ENGINE
    output ctg_bank_t                     seq_tmg_bank,
    output logic                          seq_tmg_apply_toggle,
    output logic                          seq_tmg_run,
    output logic                          seq_tmg_abort_toggle,
    input  logic                          tmg_seq_adopt,
    input  logic                          tmg_seq_abort_done,
    input  ctg_adc_events_t               tmg_seq_event,
    input  logic            [FRAME_W-1:0] tmg_seq_frame,
    input  logic            [  GEN_W-1:0] tmg_seq_frame_gen,
    input  logic            [ TIME_W-1:0] tmg_seq_frame_time,
    input  logic                          tmg_seq_frame_skipped,
    input  logic                          tmg_seq_running,
    input  logic                          tmg_seq_configured,
    input  logic            [  GEN_W-1:0] tmg_seq_engine_gen,

    // FRONT END
    output logic                                seq_fe_flush,
    output logic                                seq_fe_abort,
    input  logic                                adc_seq_overflow,
    input  logic                                ifm_seq_chirp_start,
    input  logic       [ GEN_W-1:0]             ifm_seq_start_gen,
    input  logic                                ifm_seq_chirp_drop,
    input  ctg_chirp_t                          ifm_seq_chirp,
    input  logic                                ifm_seq_idle,
    input  logic       [NUM_RX-1:0][HITS_W-1:0] ifm_seq_hits,
    input  logic                                rfft_seq_chirp_drop,
    input  ctg_chirp_t                          rfft_seq_chirp,
    input  logic                                rfft_seq_overrun,
    input  logic                                rfft_seq_idle,
    input  logic                                bfp_seq_idle,
    input  logic                                out_seq_chirp_done,
    input  logic                                out_seq_chirp_drop,
    input  ctg_chirp_t                          out_seq_chirp,
    input  logic                                out_seq_idle,

    // TABLE PORT
    output logic                      seq_rfft_table_req,
    output logic                      seq_rfft_table_write,
    output logic [WINDOW_INDEX_W-1:0] seq_rfft_table_index,
    output logic [  TABLE_WORD_W-1:0] seq_rfft_table_wdata,
    input  logic                      rfft_seq_busy,
    input  logic                      rfft_seq_table_rvalid,
    input  logic [  TABLE_WORD_W-1:0] rfft_seq_table_rdata,
    output logic                      seq_ifm_table_req,
    output logic                      seq_ifm_table_write,
    output logic [ TAPER_INDEX_W-1:0] seq_ifm_table_index,
    output logic [  TABLE_WORD_W-1:0] seq_ifm_table_wdata,
    input  logic                      ifm_seq_busy,
    input  logic                      ifm_seq_table_rvalid,
    input  logic [  TABLE_WORD_W-1:0] ifm_seq_table_rdata,

    // CUBE MEMORY PORT
    input  logic                              cube_seq_chirp_done,
    input  logic                              cube_seq_chirp_drop,
    input  ctg_chirp_t                        cube_seq_chirp,
    input  logic                              cube_seq_frame_done,
    input  logic            [    FRAME_W-1:0] cube_seq_frame,
    input  logic                              cube_seq_idle,
    input  logic            [NUM_CLIENTS-1:0] cube_seq_write_idle,
    input  logic                              cube_seq_axi_error,
    input  ctg_client_e                       cube_seq_axi_error_client,
    input  ctg_axi_resp_e                     cube_seq_axi_error_resp,
    input  logic                              cube_seq_axi_error_buffer,
    output ctg_cube_cfg_t   [            1:0] seq_cube_buffer,
    output ctg_cube_owner_t [            1:0] seq_cube_owner,
    output logic                              seq_cube_drop,
    output logic            [    FRAME_W-1:0] seq_cube_drop_frame,
    output logic            [      GEN_W-1:0] seq_cube_drop_gen,
    output logic            [      GEN_W-1:0] seq_cube_committed,

    // LAST SAMPLE BEAT OF A FRAME
    input logic      ifm_seq_take,
    input ctg_desc_t ifm_seq_take_desc,
    input logic      ifm_seq_take_last,

    // BACK END
    output ctg_seq_be_out_t seq_be,
    input  ctg_seq_be_in_t  be_seq
);

  // ADC-DOMAIN RESET AS THE CORE SEES IT
  logic adc_rst_n_sync;
  logic adc_up_q;
  logic adc_in_reset;
  logic adc_reset_enter;

  ctg_sync_2ff #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_adc_rst_sync (
      .clk(core_clk),
      .rst_n(core_rst_n),
      .in_async(adc_rst_n),
      .out_sync(adc_rst_n_sync)
  );

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      adc_up_q <= 1'b0;
    end else begin
      adc_up_q <= adc_rst_n_sync;
    end
  end

  assign adc_in_reset    = !adc_rst_n_sync;
  assign adc_reset_enter = adc_up_q && !adc_rst_n_sync;

  // INPUT REGISTERS
  // Every pulse and level from the other units is registered once, and the payload that
  // comes with a pulse is taken only with it.
  logic                          tmg_adopt_q;
  logic                          tmg_abort_done_q;
  ctg_adc_events_t               tmg_event_q;
  logic                          tmg_frame_start_q;
  logic                          tmg_frame_aborted_q;
  logic            [FRAME_W-1:0] tmg_frame_q;
  logic            [  GEN_W-1:0] tmg_frame_gen_q;
  logic            [ TIME_W-1:0] tmg_frame_time_q;
  logic                          tmg_frame_skipped_q;
  logic                          tmg_running_q;
  logic                          tmg_configured_q;
  logic            [  GEN_W-1:0] tmg_engine_gen_q;
  logic                          adc_overflow_q;
  logic                          ifm_start_q;
  logic                          ifm_start_parity_q;
  logic                          ifm_drop_q;
  logic                          ifm_drop_parity_q;
  logic                          rfft_drop_q;
  logic                          rfft_drop_parity_q;
  logic                          rfft_overrun_q;
  logic                          delivered_q;
  logic                          end_drop_q;
  ctg_chirp_t                    end_chirp_q;
  logic                          fe_idle_q;
  logic                          cube_frame_done_q;
  logic            [FRAME_W-1:0] cube_frame_q;
  logic                          cube_axi_error_q;
  ctg_client_e                   cube_axi_client_q;
  ctg_axi_resp_e                 cube_axi_resp_q;
  logic                          cube_axi_buffer_q;
  logic            [        2:1] cube_be_write_idle_q;

  logic                          delivered;

  logic                          end_drop;
  ctg_chirp_t                    end_chirp;
  logic                          fe_idle;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tmg_adopt_q          <= 1'b0;
      tmg_abort_done_q     <= 1'b0;
      tmg_event_q          <= '0;
      tmg_running_q        <= 1'b0;
      tmg_configured_q     <= 1'b0;
      tmg_engine_gen_q     <= '0;
      adc_overflow_q       <= 1'b0;
      ifm_start_q          <= 1'b0;
      ifm_drop_q           <= 1'b0;
      rfft_drop_q          <= 1'b0;
      rfft_overrun_q       <= 1'b0;
      delivered_q          <= 1'b0;
      end_drop_q           <= 1'b0;
      fe_idle_q            <= 1'b0;
      cube_frame_done_q    <= 1'b0;
      cube_axi_error_q     <= 1'b0;
      cube_be_write_idle_q <= '0;
    end else begin
      tmg_adopt_q          <= tmg_seq_adopt;
      tmg_abort_done_q     <= tmg_seq_abort_done;
      tmg_event_q          <= tmg_seq_event;
      tmg_running_q        <= tmg_seq_running;
      tmg_configured_q     <= tmg_seq_configured;
      tmg_engine_gen_q     <= tmg_seq_engine_gen;
      adc_overflow_q       <= adc_seq_overflow;
      ifm_start_q          <= ifm_seq_chirp_start;
      ifm_drop_q           <= ifm_seq_chirp_drop;
      rfft_drop_q          <= rfft_seq_chirp_drop;
      rfft_overrun_q       <= rfft_seq_overrun;
      delivered_q          <= delivered;
      end_drop_q           <= end_drop;
      fe_idle_q            <= fe_idle;
      cube_frame_done_q    <= FULL && cube_seq_frame_done;
      cube_axi_error_q     <= FULL && cube_seq_axi_error;
      cube_be_write_idle_q <= cube_seq_write_idle[2:1];
    end
  end

  // The frame number, generation and time hold in ctg_tmg until the next frame start, so they
  // load here a cycle after the event, from its registered copy, and the port's start bit
  // drives one flop. The frame records see the start and the abort of a frame a cycle later
  // again, in the same order as the events.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tmg_frame_start_q   <= 1'b0;
      tmg_frame_aborted_q <= 1'b0;
    end else begin
      tmg_frame_start_q   <= tmg_event_q.frame_start;
      tmg_frame_aborted_q <= tmg_event_q.frame_aborted;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tmg_frame_q         <= '0;
      tmg_frame_gen_q     <= '0;
      tmg_frame_time_q    <= '0;
      tmg_frame_skipped_q <= 1'b0;
    end else if (tmg_event_q.frame_start) begin
      tmg_frame_q         <= tmg_seq_frame;
      tmg_frame_gen_q     <= tmg_seq_frame_gen;
      tmg_frame_time_q    <= tmg_seq_frame_time;
      tmg_frame_skipped_q <= tmg_seq_frame_skipped;
    end
  end

  // Chirps that start or are dropped matter only to the count of their bank parity.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ifm_start_parity_q <= 1'b0;
    end else if (ifm_seq_chirp_start) begin
      ifm_start_parity_q <= ifm_seq_start_gen[0];
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ifm_drop_parity_q <= 1'b0;
    end else if (ifm_seq_chirp_drop) begin
      ifm_drop_parity_q <= ifm_seq_chirp.desc.generation[0];
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rfft_drop_parity_q <= 1'b0;
    end else if (rfft_seq_chirp_drop) begin
      rfft_drop_parity_q <= rfft_seq_chirp.desc.generation[0];
    end
  end

  // lint_off reason: the rest of a started or dropped chirp's status is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_chirp_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_chirp_fields = ^{ifm_seq_start_gen, ifm_seq_chirp, rfft_seq_chirp};

  // The chirp status is read only with its registered pulse, so it loads in every cycle and
  // the pulses from the end of the front end load two flops.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      end_chirp_q <= '0;
    end else begin
      end_chirp_q <= end_chirp;
    end
  end

  // The frame number of ctg_cube is read only with the registered done, so it loads in every
  // cycle and the done port drives one flop.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cube_frame_q <= '0;
    end else if (FULL) begin
      cube_frame_q <= cube_seq_frame;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cube_axi_client_q <= CLIENT_FRONT_END;
      cube_axi_resp_q   <= AXI_RESP_OKAY;
      cube_axi_buffer_q <= 1'b0;
    end else if (FULL && cube_seq_axi_error) begin
      cube_axi_client_q <= cube_seq_axi_error_client;
      cube_axi_resp_q   <= cube_seq_axi_error_resp;
      cube_axi_buffer_q <= cube_seq_axi_error_buffer;
    end
  end

  // BUILD-SPECIFIC END OF THE FRONT END
  if (FULL) begin : g_full_end
    assign delivered = cube_seq_chirp_done;
    assign end_drop = cube_seq_chirp_drop;
    assign end_chirp = cube_seq_chirp;
    assign fe_idle = ifm_seq_idle && rfft_seq_idle && bfp_seq_idle && cube_seq_idle
        && cube_seq_write_idle[CLIENT_FRONT_END];

    // lint_off reason: the stream packetizer is absent from the full build
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_out;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_out = ^{out_seq_chirp_done, out_seq_chirp_drop, out_seq_chirp, out_seq_idle};
  end else begin : g_head_end
    assign delivered = out_seq_chirp_done;
    assign end_drop  = out_seq_chirp_drop;
    assign end_chirp = out_seq_chirp;
    assign fe_idle   = ifm_seq_idle && rfft_seq_idle && bfp_seq_idle && out_seq_idle;

    // lint_off reason: the cube memory port is absent from the head build
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_cube;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_cube = ^{
      cube_seq_chirp_done,
      cube_seq_chirp_drop,
      cube_seq_chirp,
      cube_seq_frame,
      cube_seq_idle,
      cube_seq_write_idle,
      cube_seq_axi_error_client,
      cube_seq_axi_error_resp,
      cube_seq_axi_error_buffer
    };
  end

  // lint_off reason: no angle unit writes in this release
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_angle;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_angle = cube_seq_write_idle[CLIENT_ANGLE];

  // lint_off reason: AXI4-Lite protection bits are ignored by the register map
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_prot;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  // AXI4-LITE SLAVE
  logic                              axil_write_pending;
  logic                              axil_regs_valid;
  ctg_seq_access_t                   axil_regs_access;
  logic                              regs_axil_done;
  logic            [AXIL_DATA_W-1:0] regs_axil_rdata;
  logic            [            1:0] regs_axil_resp;

  ctg_seq_axil u_axil (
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
      .axil_write_pending(axil_write_pending),
      .axil_regs_valid(axil_regs_valid),
      .axil_regs_access(axil_regs_access),
      .regs_axil_done(regs_axil_done),
      .regs_axil_rdata(regs_axil_rdata),
      .regs_axil_resp(regs_axil_resp)
  );

  // REGISTER MAP
  logic                                        regs_shadow_write;
  logic [ SHADOW_INDEX_W-1:0]                  regs_shadow_index;
  logic [    AXIL_DATA_W-1:0]                  regs_shadow_data;
  logic [         STRB_W-1:0]                  regs_shadow_strb;
  logic [    AXIL_DATA_W-1:0]                  shadow_regs_rdata;
  logic                                        shadow_regs_exists;
  logic                                        regs_apply;
  logic                                        regs_abort;
  logic                                        regs_run;
  logic                                        regs_irq_status_clear;
  logic [        NUM_IRQ-1:0]                  regs_irq_status_mask;
  logic                                        regs_irq_enable_write;
  logic [        NUM_IRQ-1:0]                  regs_irq_enable_data;
  logic                                        regs_err_status_clear;
  logic [        NUM_ERR-1:0]                  regs_err_status_mask;
  logic [        NUM_ERR-1:0]                  regs_err_count_clear;
  logic                                        regs_skipped_clear;
  logic                                        regs_table_addr_write;
  logic [               23:0]                  regs_table_addr_data;
  logic [                2:0]                  regs_table_addr_strb;
  logic [    AXIL_DATA_W-1:0]                  table_regs_addr;
  logic                                        regs_table_access;
  logic                                        regs_table_write;
  logic [    AXIL_DATA_W-1:0]                  regs_table_wdata;
  logic                                        table_regs_done;
  logic [    AXIL_DATA_W-1:0]                  table_regs_rdata;
  logic [                1:0]                  table_regs_resp;
  logic                                        table_refused;
  logic                                        regs_cube_hold;
  logic                                        regs_cube_release;
  logic [                1:0]                  regs_cube_release_mask;
  logic [                3:0]                  cube_regs_status;
  logic                                        commit_apply_request;
  logic                                        commit_pending;
  logic [          GEN_W-1:0]                  commit_last_taken;
  logic [          GEN_W-1:0]                  commit_committed;
  logic                                        abort_busy;

  logic [        NUM_IRQ-1:0]                  events_irq_status;
  logic [        NUM_IRQ-1:0]                  events_irq_enable;
  logic [        NUM_ERR-1:0]                  events_err_status;
  logic [        NUM_ERR-1:0][ERR_COUNT_W-1:0] events_err_count;
  logic [                3:0]                  events_axi_err_info;
  logic [SKIPPED_COUNT_W-1:0]                  events_skipped;

  logic [               15:0]                  frames_status;
  logic [        FRAME_W-1:0]                  frames_number;
  logic [         TIME_W-1:0]                  frames_time;
  logic [  CYCLE_COUNT_W-1:0]                  frames_acq_cycles;
  logic [    AXIL_DATA_W-1:0]                  frames_chirps;
  logic [        FRAME_W-1:0]                  frames_start_number;
  logic [          GEN_W-1:0]                  frames_start_gen;
  logic                                        frames_active;

  logic [               10:0]                  be_status;
  logic [  CYCLE_COUNT_W-1:0]                  be_doppler_cycles;
  logic [  CYCLE_COUNT_W-1:0]                  be_aoa_cycles;
  logic [  CYCLE_COUNT_W-1:0]                  be_list_cycles;
  logic                                        regs_backend_pause;
  logic [  CYCLE_COUNT_W-1:0]                  be_latency_cycles;
  logic [        FRAME_W-1:0]                  be_list_frame;
  logic [   LIST_COUNT_W-1:0]                  be_list_count;
  logic [    OVERWRITE_W-1:0]                  be_list_overwrites;

  ctg_seq_regmap #(
      .FULL(FULL)
  ) u_regmap (
      .clk(core_clk),
      .rst_n(core_rst_n),
      .axil_regs_valid(axil_regs_valid),
      .axil_regs_access(axil_regs_access),
      .regs_axil_done(regs_axil_done),
      .regs_axil_rdata(regs_axil_rdata),
      .regs_axil_resp(regs_axil_resp),
      .regs_shadow_write(regs_shadow_write),
      .regs_shadow_index(regs_shadow_index),
      .regs_shadow_data(regs_shadow_data),
      .regs_shadow_strb(regs_shadow_strb),
      .shadow_regs_rdata(shadow_regs_rdata),
      .shadow_regs_exists(shadow_regs_exists),
      .regs_apply(regs_apply),
      .regs_abort(regs_abort),
      .regs_run(regs_run),
      .commit_apply_request(commit_apply_request),
      .commit_pending(commit_pending),
      .commit_last_taken(commit_last_taken),
      .commit_committed(commit_committed),
      .abort_busy(abort_busy),
      .tmg_regs_running(tmg_running_q),
      .tmg_regs_configured(tmg_configured_q),
      .tmg_regs_engine_gen(tmg_engine_gen_q),
      .adc_in_reset(adc_in_reset),
      .regs_irq_status_clear(regs_irq_status_clear),
      .regs_irq_status_mask(regs_irq_status_mask),
      .regs_irq_enable_write(regs_irq_enable_write),
      .regs_irq_enable_data(regs_irq_enable_data),
      .regs_err_status_clear(regs_err_status_clear),
      .regs_err_status_mask(regs_err_status_mask),
      .regs_err_count_clear(regs_err_count_clear),
      .regs_skipped_clear(regs_skipped_clear),
      .events_irq_status(events_irq_status),
      .events_irq_enable(events_irq_enable),
      .events_err_status(events_err_status),
      .events_err_count(events_err_count),
      .events_axi_err_info(events_axi_err_info),
      .events_skipped(events_skipped),
      .frames_status(frames_status),
      .frames_number(frames_number),
      .frames_time(frames_time),
      .frames_acq_cycles(frames_acq_cycles),
      .frames_chirps(frames_chirps),
      .frames_start_number(frames_start_number),
      .frames_start_gen(frames_start_gen),
      .frames_active(frames_active),
      .regs_table_addr_write(regs_table_addr_write),
      .regs_table_addr_data(regs_table_addr_data),
      .regs_table_addr_strb(regs_table_addr_strb),
      .table_regs_addr(table_regs_addr),
      .regs_table_access(regs_table_access),
      .regs_table_write(regs_table_write),
      .regs_table_wdata(regs_table_wdata),
      .table_regs_done(table_regs_done),
      .table_regs_rdata(table_regs_rdata),
      .table_regs_resp(table_regs_resp),
      .ifm_regs_hits(ifm_seq_hits),
      .regs_cube_hold(regs_cube_hold),
      .regs_backend_pause(regs_backend_pause),
      .regs_cube_release(regs_cube_release),
      .regs_cube_release_mask(regs_cube_release_mask),
      .cube_regs_status(cube_regs_status),
      .be_regs_status(be_status),
      .be_regs_doppler_cycles(be_doppler_cycles),
      .be_regs_aoa_cycles(be_aoa_cycles),
      .be_regs_list_cycles(be_list_cycles),
      .be_regs_latency_cycles(be_latency_cycles),
      .be_regs_list_frame(be_list_frame),
      .be_regs_list_count(be_list_count),
      .be_regs_list_overwrites(be_list_overwrites)
  );

  // SHADOW SET AND BANKS
  logic                         shadow_commit_valid;
  logic                         shadow_commit_settled;
  logic                         commit_shadow_take;
  logic             [GEN_W-1:0] commit_shadow_generation;
  ctg_bank_t        [      1:0] shadow_bank;
  ctg_seq_be_bank_t [      1:0] shadow_be_bank;

  ctg_seq_shadow #(
      .FULL          (FULL),
      .PROFILE_BLOCKS(PROFILE_BLOCKS),
      .SLOT_BLOCKS   (SLOT_BLOCKS),
      .OFFSET_WORDS  (OFFSET_WORDS)
  ) u_shadow (
      .clk(core_clk),
      .rst_n(core_rst_n),
      .regs_shadow_write(regs_shadow_write),
      .regs_shadow_index(regs_shadow_index),
      .regs_shadow_data(regs_shadow_data),
      .regs_shadow_strb(regs_shadow_strb),
      .shadow_regs_rdata(shadow_regs_rdata),
      .shadow_regs_exists(shadow_regs_exists),
      .commit_shadow_take(commit_shadow_take),
      .commit_shadow_generation(commit_shadow_generation),
      .shadow_commit_valid(shadow_commit_valid),
      .shadow_commit_settled(shadow_commit_settled),
      .shadow_bank(shadow_bank),
      .shadow_be_bank(shadow_be_bank)
  );

  // COMMIT
  logic                       abort_start;
  logic                       abort_end;
  logic                       commit_tmg_bank;
  logic [2:0]                 fe_commit_leave;
  logic [2:0]                 fe_commit_leave_parity;
  logic [1:0][INFLIGHT_W-1:0] commit_inflight;
  logic                       commit_refused;
  logic                       commit_applied;

  assign fe_commit_leave = {rfft_drop_q, ifm_drop_q, delivered_q || end_drop_q};
  assign fe_commit_leave_parity = {
    rfft_drop_parity_q, ifm_drop_parity_q, end_chirp_q.desc.generation[0]
  };

  ctg_seq_commit u_commit (
      .clk(core_clk),
      .rst_n(core_rst_n),
      .regs_commit_apply(regs_apply),
      .regs_commit_abort(regs_abort),
      .axil_commit_write_pending(axil_write_pending),
      .adc_in_reset(adc_in_reset),
      .adc_reset_enter(adc_reset_enter),
      .abort_busy(abort_busy),
      .abort_end(abort_end),
      .shadow_commit_valid(shadow_commit_valid),
      .shadow_commit_settled(shadow_commit_settled),
      .commit_shadow_take(commit_shadow_take),
      .commit_shadow_generation(commit_shadow_generation),
      .tmg_commit_adopt(tmg_adopt_q),
      .tmg_commit_configured(tmg_configured_q),
      .tmg_commit_engine_gen(tmg_engine_gen_q),
      .commit_tmg_apply_toggle(seq_tmg_apply_toggle),
      .commit_tmg_bank(commit_tmg_bank),
      .fe_commit_enter(ifm_start_q),
      .fe_commit_enter_parity(ifm_start_parity_q),
      .fe_commit_leave(fe_commit_leave),
      .fe_commit_leave_parity(fe_commit_leave_parity),
      .commit_inflight(commit_inflight),
      .commit_refused(commit_refused),
      .commit_applied(commit_applied),
      .commit_pending(commit_pending),
      .commit_apply_request(commit_apply_request),
      .commit_last_taken(commit_last_taken),
      .commit_committed(commit_committed)
  );

  // The select and both banks change only at the edge of a take, so the bank seen by the
  // ADC domain is steady from the toggle until the next take.
  assign seq_tmg_bank = shadow_bank[commit_tmg_bank];
  assign cfg_bank0    = shadow_bank[0].fe;
  assign cfg_bank1    = shadow_bank[1].fe;

  // BACK-END STATE
  logic           be_idle;
  logic           be_table_busy;
  logic           be_aoa_table_busy;
  logic           be_irq_detections;
  logic           be_err_list_overflow;
  // lint_off reason: the table fields of the registered copy go unused, because the table
  // port takes its answers directly
  /* verilator lint_off UNUSEDSIGNAL */
  ctg_seq_be_in_t be_in_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // ABORT
  ctg_seq_abort u_abort (
      .clk(core_clk),
      .rst_n(core_rst_n),
      .regs_abort_request(regs_abort),
      .regs_abort_run(regs_run),
      .adc_in_reset(adc_in_reset),
      .fe_abort_idle(fe_idle_q && be_idle),
      .tmg_abort_done(tmg_abort_done_q),
      .abort_tmg_toggle(seq_tmg_abort_toggle),
      .abort_tmg_run(seq_tmg_run),
      .abort_busy(abort_busy),
      .abort_start(abort_start),
      .abort_end(abort_end),
      .abort_fe_flush(seq_fe_flush),
      .abort_fe_abort(seq_fe_abort)
  );

  // FRAMES
  logic                 fe_empty;
  logic           [1:0] cube_frames_held;
  logic                 frames_cube_start;
  logic                 frames_cube_start_buffer;
  logic                 frames_cube_start_parity;
  logic                 frames_cube_end;
  logic                 frames_cube_end_buffer;
  logic                 frames_cube_end_done;
  logic                 frames_irq_start;
  logic                 frames_irq_done;
  logic                 frames_err_aborted;
  logic                 frames_err_dropped;
  ctg_seq_frame_t       frames_end_record;

  assign fe_empty = fe_idle_q && commit_inflight[0] == '0 && commit_inflight[1] == '0;

  ctg_seq_frames #(
      .FULL(FULL)
  ) u_frames (
      .clk(core_clk),
      .rst_n(core_rst_n),
      .tmg_frames_start(tmg_frame_start_q),
      .tmg_frames_number(tmg_frame_q),
      .tmg_frames_gen(tmg_frame_gen_q),
      .tmg_frames_time(tmg_frame_time_q),
      .tmg_frames_skipped(tmg_frame_skipped_q),
      .tmg_frames_aborted(tmg_frame_aborted_q),
      .fe_frames_chirp_done(delivered_q),
      .fe_frames_chirp(end_chirp_q),
      .fe_frames_empty(fe_empty),
      .cube_frames_done(cube_frame_done_q),
      .cube_frames_number(cube_frame_q),
      .cube_frames_bad(cube_axi_error_q && cube_axi_client_q == CLIENT_FRONT_END),
      .cube_frames_bad_buffer(cube_axi_buffer_q),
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
      .frames_cube_drop(seq_cube_drop),
      .frames_cube_drop_frame(seq_cube_drop_frame),
      .frames_cube_drop_gen(seq_cube_drop_gen),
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

  // CUBE BUFFERS AND BACK END

  if (FULL) begin : g_cube
    ctg_be_cfg_t [1:0] buffer_be_cfg;
    logic        [1:0] be_held;
    logic        [1:0] be_release;
    logic              cube_be_write_error;
    logic              cube_be_read_error;

    ctg_seq_cube u_cube (
        .clk(core_clk),
        .rst_n(core_rst_n),
        .frames_cube_start(frames_cube_start),
        .frames_cube_start_buffer(frames_cube_start_buffer),
        .frames_cube_start_parity(frames_cube_start_parity),
        .frames_cube_end(frames_cube_end),
        .frames_cube_end_buffer(frames_cube_end_buffer),
        .frames_cube_end_done(frames_cube_end_done),
        .tmg_cube_frame(tmg_frame_q),
        .tmg_cube_gen(tmg_frame_gen_q),
        .cube_frames_held(cube_frames_held),
        .regs_cube_hold(regs_cube_hold),
        .regs_cube_release(regs_cube_release),
        .regs_cube_release_mask(regs_cube_release_mask),
        .cube_regs_status(cube_regs_status),
        .be_held(be_held),
        .be_release(be_release),
        .cfg_bank({shadow_bank[1].fe, shadow_bank[0].fe}),
        .be_bank(shadow_be_bank),
        .seq_cube_buffer(seq_cube_buffer),
        .seq_cube_owner(seq_cube_owner),
        .buffer_be_cfg(buffer_be_cfg)
    );

    // The frame's BAD flag follows the error reports of ctg_cube directly, so it rises in the
    // cycle after the report, as the list writer expects.
    assign cube_be_write_error = cube_seq_axi_error && cube_seq_axi_error_client != CLIENT_FRONT_END;
    assign cube_be_read_error = be_seq.cube_read_error;

    ctg_seq_backend u_backend (
        .clk(core_clk),
        .rst_n(core_rst_n),
        .frames_cube_end(frames_cube_end),
        .frames_cube_end_buffer(frames_cube_end_buffer),
        .frames_cube_end_done(frames_cube_end_done),
        .frames_end_record(frames_end_record),
        .buffer_be_cfg(buffer_be_cfg),
        .ifm_seq_take(ifm_seq_take),
        .ifm_seq_take_desc(ifm_seq_take_desc),
        .ifm_seq_take_last(ifm_seq_take_last),
        .abort_busy(abort_busy),
        .regs_backend_pause(regs_backend_pause),
        .be_idle(be_idle),
        .be_in(be_in_q),
        .cube_write_idle(cube_be_write_idle_q[CLIENT_DOPPLER]),
        .cube_list_write_idle(cube_be_write_idle_q[CLIENT_LIST]),
        .cube_be_write_error(cube_be_write_error),
        .cube_be_read_error(cube_be_read_error),
        .be_cfg(seq_be.cfg),
        .be_frame(seq_be.frame),
        .be_dfft_start(seq_be.dfft_start),
        .be_cfar_start(seq_be.cfar_start),
        .be_aoa_start(seq_be.aoa_start),
        .be_out_start(seq_be.out_start),
        .be_abort(seq_be.be_abort),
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

    // Unit reports are registered once like every other input. Table read data keeps its
    // own timing through the table port.
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        be_in_q <= '0;
      end else begin
        be_in_q <= be_seq;
      end
    end
  end else begin : g_no_cube
    // lint_off reason: the head build gives no frame a cube buffer and has no back end
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_buffers;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_buffers = ^{
      frames_cube_start,
      frames_cube_start_buffer,
      frames_cube_start_parity,
      frames_cube_end,
      frames_cube_end_buffer,
      frames_cube_end_done,
      frames_end_record,
      regs_cube_hold,
      regs_cube_release,
      regs_cube_release_mask,
      regs_backend_pause,
      shadow_be_bank,
      ifm_seq_take,
      ifm_seq_take_desc,
      ifm_seq_take_last,
      be_seq,
      cube_be_write_idle_q
    };
    assign cube_frames_held = '0;
    assign cube_regs_status = '0;
    assign seq_cube_buffer = '0;
    assign seq_cube_owner = '0;
    assign be_in_q = '0;
    assign be_idle = 1'b1;
    assign be_table_busy = 1'b0;
    assign be_aoa_table_busy = 1'b0;
    assign be_aoa_cycles = '0;
    assign be_irq_detections = 1'b0;
    assign be_err_list_overflow = 1'b0;
    assign be_status = '0;
    assign be_doppler_cycles = '0;
    assign be_list_cycles = '0;
    assign be_latency_cycles = '0;
    assign be_list_frame = '0;
    assign be_list_count = '0;
    assign be_list_overwrites = '0;
    assign seq_be.cfg = '0;
    assign seq_be.frame = '0;
    assign seq_be.dfft_start = 1'b0;
    assign seq_be.cfar_start = 1'b0;
    assign seq_be.aoa_start = 1'b0;
    assign seq_be.out_start = 1'b0;
    assign seq_be.be_abort = 1'b0;
  end

  assign seq_cube_committed = commit_committed;

  // TABLE PORT
  ctg_seq_table u_table (
      .clk(core_clk),
      .rst_n(core_rst_n),
      .regs_table_addr_write(regs_table_addr_write),
      .regs_table_addr_data(regs_table_addr_data),
      .regs_table_addr_strb(regs_table_addr_strb),
      .table_regs_addr(table_regs_addr),
      .regs_table_access(regs_table_access),
      .regs_table_write(regs_table_write),
      .regs_table_wdata(regs_table_wdata),
      .table_regs_done(table_regs_done),
      .table_regs_rdata(table_regs_rdata),
      .table_regs_resp(table_regs_resp),
      .table_refused(table_refused),
      .seq_rfft_table_req(seq_rfft_table_req),
      .seq_rfft_table_write(seq_rfft_table_write),
      .seq_rfft_table_index(seq_rfft_table_index),
      .seq_rfft_table_wdata(seq_rfft_table_wdata),
      .rfft_seq_busy(rfft_seq_busy),
      .rfft_seq_table_rvalid(rfft_seq_table_rvalid),
      .rfft_seq_table_rdata(rfft_seq_table_rdata),
      .seq_ifm_table_req(seq_ifm_table_req),
      .seq_ifm_table_write(seq_ifm_table_write),
      .seq_ifm_table_index(seq_ifm_table_index),
      .seq_ifm_table_wdata(seq_ifm_table_wdata),
      .ifm_seq_busy(ifm_seq_busy),
      .ifm_seq_table_rvalid(ifm_seq_table_rvalid),
      .ifm_seq_table_rdata(ifm_seq_table_rdata),
      .be_tables(FULL),
      .be_table_busy(be_table_busy),
      .seq_dfft_table_req(seq_be.dfft_table_req),
      .seq_dfft_table_write(seq_be.dfft_table_write),
      .seq_dfft_table_index(seq_be.dfft_table_index),
      .seq_dfft_table_wdata(seq_be.dfft_table_wdata),
      .dfft_seq_busy(be_seq.dfft_busy),
      .dfft_seq_table_rvalid(be_seq.dfft_table_rvalid),
      .dfft_seq_table_rdata(be_seq.dfft_table_rdata),
      .seq_cfar_table_req(seq_be.cfar_table_req),
      .seq_cfar_table_write(seq_be.cfar_table_write),
      .seq_cfar_table_index(seq_be.cfar_table_index),
      .seq_cfar_table_wdata(seq_be.cfar_table_wdata),
      .cfar_seq_busy(be_seq.cfar_busy),
      .cfar_seq_table_rvalid(be_seq.cfar_table_rvalid),
      .cfar_seq_table_rdata(be_seq.cfar_table_rdata),
      .aoa_table_busy(be_aoa_table_busy),
      .seq_aoa_table_req(seq_be.aoa_table_req),
      .seq_aoa_table_write(seq_be.aoa_table_write),
      .seq_aoa_table_select(seq_be.aoa_table_select),
      .seq_aoa_table_index(seq_be.aoa_table_index),
      .seq_aoa_table_wdata(seq_be.aoa_table_wdata),
      .aoa_seq_busy(be_seq.aoa_busy),
      .aoa_seq_table_rvalid(be_seq.aoa_table_rvalid),
      .aoa_seq_table_rdata(be_seq.aoa_table_rdata)
  );

  // INTERRUPTS AND ERRORS
  logic              [NUM_IRQ-1:0] event_irq;
  ctg_seq_err_incr_t               event_err;
  ctg_client_e                     axi_info_client;
  ctg_axi_resp_e                   axi_info_resp;

  // A write error and a read error of one cycle are both counted, and the write error is
  // the one AXI_ERR_INFO records.
  assign axi_info_client = cube_axi_error_q ? cube_axi_client_q : be_in_q.cube_read_error_client;
  assign axi_info_resp   = cube_axi_error_q ? cube_axi_resp_q : be_in_q.cube_read_error_resp;

  always_comb begin
    event_irq                     = '0;
    event_irq[IRQ_FRAME_START]    = frames_irq_start;
    event_irq[IRQ_FRAME_DONE]     = frames_irq_done;
    event_irq[IRQ_CONFIG_APPLIED] = commit_applied;
    event_irq[IRQ_DETECTIONS]     = be_irq_detections;

    event_err                     = '0;
    event_err[ERR_CHIRP_OVERRUN]  = 2'(rfft_overrun_q);
    event_err[ERR_FIFO_OVERFLOW]  = 2'(adc_overflow_q) + 2'(tmg_event_q.fifo_overflow);
    event_err[ERR_FRAME_OVERRUN]  = 2'(tmg_event_q.frame_overrun);
    event_err[ERR_FRAME_DROPPED]  = 2'(frames_err_dropped);
    event_err[ERR_FRAME_ABORTED]  = 2'(frames_err_aborted);
    event_err[ERR_AXI_ERROR]      = 2'(cube_axi_error_q) + 2'(be_in_q.cube_read_error);
    event_err[ERR_LIST_OVERFLOW]  = 2'(be_err_list_overflow);
    event_err[ERR_CONFIG_REFUSED] = 2'(commit_refused) + 2'(table_refused);
    event_err[ERR_SYNC_TIMEOUT]   = 2'(tmg_event_q.sync_timeout);
  end

  ctg_seq_events #(
      .FULL(FULL)
  ) u_events (
      .clk(core_clk),
      .rst_n(core_rst_n),
      .regs_irq_status_clear(regs_irq_status_clear),
      .regs_irq_status_mask(regs_irq_status_mask),
      .regs_irq_enable_write(regs_irq_enable_write),
      .regs_irq_enable_data(regs_irq_enable_data),
      .regs_err_status_clear(regs_err_status_clear),
      .regs_err_status_mask(regs_err_status_mask),
      .regs_err_count_clear(regs_err_count_clear),
      .regs_skipped_clear(regs_skipped_clear),
      .event_irq(event_irq),
      .event_err(event_err),
      .event_axi_client(axi_info_client),
      .event_axi_resp(axi_info_resp),
      .event_chirp_skipped(tmg_event_q.chirp_skipped),
      .events_irq_status(events_irq_status),
      .events_irq_enable(events_irq_enable),
      .events_err_status(events_err_status),
      .events_err_count(events_err_count),
      .events_axi_err_info(events_axi_err_info),
      .events_skipped(events_skipped),
      .irq(irq)
  );

endmodule
