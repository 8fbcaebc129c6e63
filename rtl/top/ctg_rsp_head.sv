// Head build of Cotinga-RSP: compressed range cube streamed to an Ethernet MAC.
module ctg_rsp_head
  import ctg_pkg::*;
(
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

    // AXI4-STREAM MASTER
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [AXIS_DATA_W-1:0] m_axis_tdata,
    output logic [AXIS_KEEP_W-1:0] m_axis_tkeep,
    output logic                   m_axis_tlast
);

  // END-UNIT CONNECTIONS
  logic        core_rst_sync_n;
  ctg_fe_cfg_t cfg_bank0;
  ctg_fe_cfg_t cfg_bank1;
  logic        seq_fe_flush;
  logic        seq_fe_abort;
  logic        bfp_out_chirp_valid;
  logic        bfp_out_chirp_ready;
  ctg_chirp_t  bfp_out_chirp;
  logic        bfp_out_record_valid;
  logic        bfp_out_record_ready;
  ctg_record_t bfp_out_record;
  logic        out_seq_chirp_done;
  logic        out_seq_chirp_drop;
  ctg_chirp_t  out_seq_chirp;
  logic        out_seq_idle;

  // FRONT END
  ctg_rsp_front #(
      .FULL(1'b0)
  ) u_front (
      .adc_clk(adc_clk),
      .adc_rst_n(adc_rst_n),
      .core_clk(core_clk),
      .core_rst_n(core_rst_n),
      .adc_lane_i(adc_lane_i),
      .adc_lane_q(adc_lane_q),
      .time_ns(time_ns),
      .sync_in(sync_in),
      .sync_out(sync_out),
      .mmic_ramp_start(mmic_ramp_start),
      .mmic_tx_enable(mmic_tx_enable),
      .mmic_tx_phase(mmic_tx_phase),
      .mmic_adc_window(mmic_adc_window),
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
      .core_rst_sync_n(core_rst_sync_n),
      .cfg_bank0(cfg_bank0),
      .cfg_bank1(cfg_bank1),
      .seq_fe_flush(seq_fe_flush),
      .seq_fe_abort(seq_fe_abort),
      .bfp_out_chirp_valid(bfp_out_chirp_valid),
      .bfp_out_chirp_ready(bfp_out_chirp_ready),
      .bfp_out_chirp(bfp_out_chirp),
      .bfp_out_record_valid(bfp_out_record_valid),
      .bfp_out_record_ready(bfp_out_record_ready),
      .bfp_out_record(bfp_out_record),
      .out_seq_chirp_done(out_seq_chirp_done),
      .out_seq_chirp_drop(out_seq_chirp_drop),
      .out_seq_chirp(out_seq_chirp),
      .out_seq_idle(out_seq_idle),
      .cube_seq_chirp_done(1'b0),
      .cube_seq_chirp_drop(1'b0),
      .cube_seq_chirp('0),
      .cube_seq_frame_done(1'b0),
      .cube_seq_frame('0),
      .cube_seq_idle(1'b1),
      .cube_seq_write_idle('1),
      .cube_seq_axi_error(1'b0),
      .cube_seq_axi_error_client(CLIENT_FRONT_END),
      .cube_seq_axi_error_resp(AXI_RESP_OKAY),
      .cube_seq_axi_error_buffer(1'b0),
      .seq_cube_buffer(),
      .seq_cube_owner(),
      .seq_cube_drop(),
      .seq_cube_drop_frame(),
      .seq_cube_drop_gen(),
      .seq_cube_committed(),
      .seq_be(),
      .be_seq('0)
  );

  // STREAM PACKETIZER
  ctg_out u_out (
      .clk(core_clk),
      .rst_n(core_rst_sync_n),
      .cfg_bank0(cfg_bank0),
      .cfg_bank1(cfg_bank1),
      .seq_fe_flush(seq_fe_flush),
      .seq_fe_abort(seq_fe_abort),
      .bfp_out_chirp_valid(bfp_out_chirp_valid),
      .bfp_out_chirp_ready(bfp_out_chirp_ready),
      .bfp_out_chirp(bfp_out_chirp),
      .bfp_out_record_valid(bfp_out_record_valid),
      .bfp_out_record_ready(bfp_out_record_ready),
      .bfp_out_record(bfp_out_record),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .out_seq_chirp_done(out_seq_chirp_done),
      .out_seq_chirp_drop(out_seq_chirp_drop),
      .out_seq_chirp(out_seq_chirp),
      .out_seq_idle(out_seq_idle)
  );

endmodule
