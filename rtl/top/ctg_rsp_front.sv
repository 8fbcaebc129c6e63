// Front end shared by both builds: timing, sample path, compression and registers.
module ctg_rsp_front
  import ctg_pkg::*;
  import ctg_seq_pkg::*;
#(
    parameter bit FULL = 1'b0
) (
    // CLOCKS AND RESETS
    input logic adc_clk,
    input logic adc_rst_n,
    input logic core_clk,
    input logic core_rst_n,

    // ADC LANES AND TIME BUS
    input logic [NUM_RX-1:0][ADC_W-1:0] adc_lane_i,
    input logic [NUM_RX-1:0][ADC_W-1:0] adc_lane_q,
    input logic [TIME_W-1:0]            time_ns,

    // MMIC CONTROL AND CASCADE
    input  logic                           sync_in,
    output logic                           sync_out,
    output logic                           mmic_ramp_start,
    output logic [NUM_TX-1:0]              mmic_tx_enable,
    output logic [NUM_TX-1:0][PHASE_W-1:0] mmic_tx_phase,
    output logic                           mmic_adc_window,

    // AXI4-LITE SLAVE
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     irq,

    // CONFIGURATION AND SEQUENCING OF THE END UNIT
    output logic        core_rst_sync_n,
    output ctg_fe_cfg_t cfg_bank0,
    output ctg_fe_cfg_t cfg_bank1,
    output logic        seq_fe_flush,
    output logic        seq_fe_abort,

    // RECORDS TO THE END UNIT
    output logic        bfp_out_chirp_valid,
    input  logic        bfp_out_chirp_ready,
    output ctg_chirp_t  bfp_out_chirp,
    output logic        bfp_out_record_valid,
    input  logic        bfp_out_record_ready,
    output ctg_record_t bfp_out_record,

    // STREAM PACKETIZER REPORTS
    input logic       out_seq_chirp_done,
    input logic       out_seq_chirp_drop,
    input ctg_chirp_t out_seq_chirp,
    input logic       out_seq_idle,

    // MEMORY PORT REPORTS AND BUFFERS
    input  logic                          cube_seq_chirp_done,
    input  logic                          cube_seq_chirp_drop,
    input  ctg_chirp_t                    cube_seq_chirp,
    input  logic                          cube_seq_frame_done,
    input  logic            [FRAME_W-1:0] cube_seq_frame,
    input  logic                          cube_seq_idle,
    input  logic            [        3:0] cube_seq_write_idle,
    input  logic                          cube_seq_axi_error,
    input  ctg_client_e                   cube_seq_axi_error_client,
    input  ctg_axi_resp_e                 cube_seq_axi_error_resp,
    input  logic                          cube_seq_axi_error_buffer,
    output ctg_cube_cfg_t   [        1:0] seq_cube_buffer,
    output ctg_cube_owner_t [        1:0] seq_cube_owner,
    output logic                          seq_cube_drop,
    output logic            [FRAME_W-1:0] seq_cube_drop_frame,
    output logic            [  GEN_W-1:0] seq_cube_drop_gen,
    output logic            [  GEN_W-1:0] seq_cube_committed,

    // BACK END (full build)
    output ctg_seq_be_out_t seq_be,
    input  ctg_seq_be_in_t  be_seq
);


  // RESETS
  logic                                adc_rst_sync_n;

  // CONFIGURATION AND SEQUENCING
  ctg_bank_t                           seq_tmg_bank;
  logic                                seq_tmg_apply_toggle;
  logic                                seq_tmg_run;
  logic                                seq_tmg_abort_toggle;
  logic                                tmg_seq_adopt;
  logic                                tmg_seq_abort_done;
  ctg_adc_events_t                     tmg_seq_event;
  logic            [FRAME_W-1:0]       tmg_seq_frame;
  logic            [  GEN_W-1:0]       tmg_seq_frame_gen;
  logic            [ TIME_W-1:0]       tmg_seq_frame_time;
  logic                                tmg_seq_frame_skipped;
  logic                                tmg_seq_running;
  logic                                tmg_seq_configured;
  logic            [  GEN_W-1:0]       tmg_seq_engine_gen;

  // ADC DOMAIN
  logic                                tmg_adc_window;
  logic                                tmg_adc_skip;
  logic                                tmg_adc_abort;
  ctg_adc_cfg_t                        tmg_adc_cfg;
  ctg_decim_e                          tmg_adc_decim;

  // FRONT-END CHANNELS
  logic                                tmg_ifm_desc_valid;
  logic                                tmg_ifm_desc_ready;
  ctg_desc_t                           tmg_ifm_desc;
  logic                                adc_ifm_valid;
  logic                                adc_ifm_ready;
  ctg_beat_t                           adc_ifm_beat;
  logic                                adc_seq_overflow;
  logic                                ifm_rfft_valid;
  logic                                ifm_rfft_ready;
  ctg_beat_t                           ifm_rfft_beat;
  logic                                ifm_rfft_chirp_valid;
  logic                                ifm_rfft_chirp_ready;
  ctg_chirp_t                          ifm_rfft_chirp;
  logic                                rfft_bfp_valid;
  logic                                rfft_bfp_ready;
  ctg_bin_t                            rfft_bfp_bin;
  logic                                rfft_bfp_chirp_valid;
  logic                                rfft_bfp_chirp_ready;
  ctg_chirp_t                          rfft_bfp_chirp;

  // FRONT-END REPORTS
  logic                                ifm_seq_chirp_start;
  logic            [  GEN_W-1:0]       ifm_seq_start_gen;
  logic                                ifm_seq_chirp_drop;
  ctg_chirp_t                          ifm_seq_chirp;
  logic            [ NUM_RX-1:0][15:0] ifm_seq_hits;
  logic                                ifm_seq_idle;
  logic                                ifm_seq_busy;
  logic                                ifm_seq_take;
  ctg_desc_t                           ifm_seq_take_desc;
  logic                                ifm_seq_take_last;
  logic                                rfft_seq_overrun;
  logic                                rfft_seq_chirp_drop;
  ctg_chirp_t                          rfft_seq_chirp;
  logic                                rfft_seq_idle;
  logic                                rfft_seq_busy;
  logic                                bfp_seq_idle;

  // TABLE PORT
  logic                                seq_rfft_table_req;
  logic                                seq_rfft_table_write;
  logic            [        9:0]       seq_rfft_table_index;
  logic            [       15:0]       seq_rfft_table_wdata;
  logic                                rfft_seq_table_rvalid;
  logic            [       15:0]       rfft_seq_table_rdata;
  logic                                seq_ifm_table_req;
  logic                                seq_ifm_table_write;
  logic            [        3:0]       seq_ifm_table_index;
  logic            [       15:0]       seq_ifm_table_wdata;
  logic                                ifm_seq_table_rvalid;
  logic            [       15:0]       ifm_seq_table_rdata;

  // RESET SYNCHRONIZERS
  ctg_rst_sync u_adc_rst_sync (
      .clk(adc_clk),
      .rst_n_in(adc_rst_n),
      .rst_n_out(adc_rst_sync_n)
  );

  ctg_rst_sync u_core_rst_sync (
      .clk(core_clk),
      .rst_n_in(core_rst_n),
      .rst_n_out(core_rst_sync_n)
  );

  // TIMING ENGINE
  ctg_tmg u_tmg (
      .adc_clk(adc_clk),
      .adc_rst_n(adc_rst_sync_n),
      .time_ns(time_ns),
      .sync_in(sync_in),
      .sync_out(sync_out),
      .mmic_ramp_start(mmic_ramp_start),
      .mmic_tx_enable(mmic_tx_enable),
      .mmic_tx_phase(mmic_tx_phase),
      .mmic_adc_window(mmic_adc_window),
      .tmg_adc_window(tmg_adc_window),
      .tmg_adc_chirp_start(),
      .tmg_adc_skip(tmg_adc_skip),
      .tmg_adc_abort(tmg_adc_abort),
      .tmg_adc_cfg(tmg_adc_cfg),
      .tmg_adc_decim(tmg_adc_decim),
      .core_clk(core_clk),
      .core_rst_n(core_rst_sync_n),
      .seq_tmg_bank(seq_tmg_bank),
      .seq_tmg_apply_toggle(seq_tmg_apply_toggle),
      .seq_tmg_run(seq_tmg_run),
      .seq_tmg_abort_toggle(seq_tmg_abort_toggle),
      .tmg_seq_adopt(tmg_seq_adopt),
      .tmg_seq_abort_done(tmg_seq_abort_done),
      .tmg_seq_event(tmg_seq_event),
      .tmg_seq_frame(tmg_seq_frame),
      .tmg_seq_frame_gen(tmg_seq_frame_gen),
      .tmg_seq_frame_time(tmg_seq_frame_time),
      .tmg_seq_frame_skipped(tmg_seq_frame_skipped),
      .tmg_seq_running(tmg_seq_running),
      .tmg_seq_configured(tmg_seq_configured),
      .tmg_seq_engine_gen(tmg_seq_engine_gen),
      .tmg_ifm_desc_valid(tmg_ifm_desc_valid),
      .tmg_ifm_desc_ready(tmg_ifm_desc_ready),
      .tmg_ifm_desc(tmg_ifm_desc)
  );

  // ADC FRONT END
  ctg_adc u_adc (
      .adc_clk(adc_clk),
      .adc_rst_n(adc_rst_sync_n),
      .adc_lane_i(adc_lane_i),
      .adc_lane_q(adc_lane_q),
      .tmg_adc_window(tmg_adc_window),
      .tmg_adc_skip(tmg_adc_skip),
      .tmg_adc_abort(tmg_adc_abort),
      .tmg_adc_cfg(tmg_adc_cfg),
      .tmg_adc_decim(tmg_adc_decim),
      .core_clk(core_clk),
      .core_rst_n(core_rst_sync_n),
      .adc_ifm_valid(adc_ifm_valid),
      .adc_ifm_ready(adc_ifm_ready),
      .adc_ifm_beat(adc_ifm_beat),
      .adc_seq_overflow(adc_seq_overflow)
  );

  // INTERFERENCE MITIGATION
  ctg_ifm u_ifm (
      .core_clk(core_clk),
      .core_rst_n(core_rst_sync_n),
      .cfg_bank0(cfg_bank0),
      .cfg_bank1(cfg_bank1),
      .seq_fe_flush(seq_fe_flush),
      .adc_ifm_valid(adc_ifm_valid),
      .adc_ifm_ready(adc_ifm_ready),
      .adc_ifm_beat(adc_ifm_beat),
      .tmg_ifm_desc_valid(tmg_ifm_desc_valid),
      .tmg_ifm_desc_ready(tmg_ifm_desc_ready),
      .tmg_ifm_desc(tmg_ifm_desc),
      .ifm_rfft_valid(ifm_rfft_valid),
      .ifm_rfft_ready(ifm_rfft_ready),
      .ifm_rfft_beat(ifm_rfft_beat),
      .ifm_rfft_chirp_valid(ifm_rfft_chirp_valid),
      .ifm_rfft_chirp_ready(ifm_rfft_chirp_ready),
      .ifm_rfft_chirp(ifm_rfft_chirp),
      .ifm_seq_chirp_start(ifm_seq_chirp_start),
      .ifm_seq_start_gen(ifm_seq_start_gen),
      .ifm_seq_chirp_drop(ifm_seq_chirp_drop),
      .ifm_seq_chirp(ifm_seq_chirp),
      .ifm_seq_hits_valid(),
      .ifm_seq_hits(ifm_seq_hits),
      .ifm_seq_idle(ifm_seq_idle),
      .ifm_seq_busy(ifm_seq_busy),
      .ifm_seq_take(ifm_seq_take),
      .ifm_seq_take_desc(ifm_seq_take_desc),
      .ifm_seq_take_last(ifm_seq_take_last),
      .seq_ifm_table_req(seq_ifm_table_req),
      .seq_ifm_table_write(seq_ifm_table_write),
      .seq_ifm_table_index(seq_ifm_table_index),
      .seq_ifm_table_wdata(seq_ifm_table_wdata),
      .ifm_seq_table_rvalid(ifm_seq_table_rvalid),
      .ifm_seq_table_rdata(ifm_seq_table_rdata)
  );

  // RANGE FFT
  ctg_rfft u_rfft (
      .core_clk(core_clk),
      .core_rst_n(core_rst_sync_n),
      .cfg_bank0(cfg_bank0),
      .cfg_bank1(cfg_bank1),
      .seq_fe_flush(seq_fe_flush),
      .ifm_rfft_valid(ifm_rfft_valid),
      .ifm_rfft_ready(ifm_rfft_ready),
      .ifm_rfft_beat(ifm_rfft_beat),
      .ifm_rfft_chirp_valid(ifm_rfft_chirp_valid),
      .ifm_rfft_chirp_ready(ifm_rfft_chirp_ready),
      .ifm_rfft_chirp(ifm_rfft_chirp),
      .rfft_bfp_valid(rfft_bfp_valid),
      .rfft_bfp_ready(rfft_bfp_ready),
      .rfft_bfp_bin(rfft_bfp_bin),
      .rfft_bfp_chirp_valid(rfft_bfp_chirp_valid),
      .rfft_bfp_chirp_ready(rfft_bfp_chirp_ready),
      .rfft_bfp_chirp(rfft_bfp_chirp),
      .rfft_seq_overrun(rfft_seq_overrun),
      .rfft_seq_chirp_drop(rfft_seq_chirp_drop),
      .rfft_seq_chirp(rfft_seq_chirp),
      .rfft_seq_idle(rfft_seq_idle),
      .rfft_seq_busy(rfft_seq_busy),
      .seq_rfft_table_req(seq_rfft_table_req),
      .seq_rfft_table_write(seq_rfft_table_write),
      .seq_rfft_table_index(seq_rfft_table_index),
      .seq_rfft_table_wdata(seq_rfft_table_wdata),
      .rfft_seq_table_rvalid(rfft_seq_table_rvalid),
      .rfft_seq_table_rdata(rfft_seq_table_rdata)
  );

  // COMPRESSION
  ctg_bfp u_bfp (
      .clk(core_clk),
      .rst_n(core_rst_sync_n),
      .seq_fe_flush(seq_fe_flush),
      .rfft_bfp_chirp_valid(rfft_bfp_chirp_valid),
      .rfft_bfp_chirp_ready(rfft_bfp_chirp_ready),
      .rfft_bfp_chirp(rfft_bfp_chirp),
      .rfft_bfp_bin_valid(rfft_bfp_valid),
      .rfft_bfp_bin_ready(rfft_bfp_ready),
      .rfft_bfp_bin(rfft_bfp_bin),
      .bfp_out_chirp_valid(bfp_out_chirp_valid),
      .bfp_out_chirp_ready(bfp_out_chirp_ready),
      .bfp_out_chirp(bfp_out_chirp),
      .bfp_out_record_valid(bfp_out_record_valid),
      .bfp_out_record_ready(bfp_out_record_ready),
      .bfp_out_record(bfp_out_record),
      .bfp_seq_idle(bfp_seq_idle)
  );

  // REGISTERS AND SEQUENCING
  ctg_seq #(
      .FULL(FULL)
  ) u_seq (
      .core_clk(core_clk),
      .core_rst_n(core_rst_sync_n),
      .adc_rst_n(adc_rst_sync_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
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
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .cfg_bank0(cfg_bank0),
      .cfg_bank1(cfg_bank1),
      .seq_tmg_bank(seq_tmg_bank),
      .seq_tmg_apply_toggle(seq_tmg_apply_toggle),
      .seq_tmg_run(seq_tmg_run),
      .seq_tmg_abort_toggle(seq_tmg_abort_toggle),
      .tmg_seq_adopt(tmg_seq_adopt),
      .tmg_seq_abort_done(tmg_seq_abort_done),
      .tmg_seq_event(tmg_seq_event),
      .tmg_seq_frame(tmg_seq_frame),
      .tmg_seq_frame_gen(tmg_seq_frame_gen),
      .tmg_seq_frame_time(tmg_seq_frame_time),
      .tmg_seq_frame_skipped(tmg_seq_frame_skipped),
      .tmg_seq_running(tmg_seq_running),
      .tmg_seq_configured(tmg_seq_configured),
      .tmg_seq_engine_gen(tmg_seq_engine_gen),
      .seq_fe_flush(seq_fe_flush),
      .seq_fe_abort(seq_fe_abort),
      .adc_seq_overflow(adc_seq_overflow),
      .ifm_seq_chirp_start(ifm_seq_chirp_start),
      .ifm_seq_start_gen(ifm_seq_start_gen),
      .ifm_seq_chirp_drop(ifm_seq_chirp_drop),
      .ifm_seq_chirp(ifm_seq_chirp),
      .ifm_seq_idle(ifm_seq_idle),
      .ifm_seq_hits(ifm_seq_hits),
      .rfft_seq_chirp_drop(rfft_seq_chirp_drop),
      .rfft_seq_chirp(rfft_seq_chirp),
      .rfft_seq_overrun(rfft_seq_overrun),
      .rfft_seq_idle(rfft_seq_idle),
      .bfp_seq_idle(bfp_seq_idle),
      .out_seq_chirp_done(out_seq_chirp_done),
      .out_seq_chirp_drop(out_seq_chirp_drop),
      .out_seq_chirp(out_seq_chirp),
      .out_seq_idle(out_seq_idle),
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
      .cube_seq_chirp_done(cube_seq_chirp_done),
      .cube_seq_chirp_drop(cube_seq_chirp_drop),
      .cube_seq_chirp(cube_seq_chirp),
      .cube_seq_frame_done(cube_seq_frame_done),
      .cube_seq_frame(cube_seq_frame),
      .cube_seq_idle(cube_seq_idle),
      .cube_seq_write_idle(cube_seq_write_idle),
      .cube_seq_axi_error(cube_seq_axi_error),
      .cube_seq_axi_error_client(cube_seq_axi_error_client),
      .cube_seq_axi_error_resp(cube_seq_axi_error_resp),
      .cube_seq_axi_error_buffer(cube_seq_axi_error_buffer),
      .seq_cube_buffer(seq_cube_buffer),
      .seq_cube_owner(seq_cube_owner),
      .seq_cube_drop(seq_cube_drop),
      .seq_cube_drop_frame(seq_cube_drop_frame),
      .seq_cube_drop_gen(seq_cube_drop_gen),
      .seq_cube_committed(seq_cube_committed),
      .ifm_seq_take(ifm_seq_take),
      .ifm_seq_take_desc(ifm_seq_take_desc),
      .ifm_seq_take_last(ifm_seq_take_last),
      .seq_be(seq_be),
      .be_seq(be_seq)
  );

endmodule
