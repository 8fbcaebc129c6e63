// Full build of Cotinga-RSP: compressed range cube written to memory.
module ctg_rsp_full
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

    // AXI4 MASTER
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready
);

  // END-UNIT CONNECTIONS
  logic                        core_rst_sync_n;
  logic                        seq_fe_flush;
  logic                        seq_fe_abort;
  logic                        bfp_out_chirp_valid;
  logic                        bfp_out_chirp_ready;
  ctg_chirp_t                  bfp_out_chirp;
  logic                        bfp_out_record_valid;
  logic                        bfp_out_record_ready;
  ctg_record_t                 bfp_out_record;
  logic                        cube_seq_chirp_done;
  logic                        cube_seq_chirp_drop;
  ctg_chirp_t                  cube_seq_chirp;
  logic                        cube_seq_frame_done;
  logic          [FRAME_W-1:0] cube_seq_frame;
  logic                        cube_seq_idle;
  logic          [        3:0] cube_seq_write_idle;
  logic                        cube_seq_axi_error;
  ctg_client_e                 cube_seq_axi_error_client;
  ctg_axi_resp_e               cube_seq_axi_error_resp;
  logic                        cube_seq_axi_error_buffer;
  ctg_cube_cfg_t [        1:0] seq_cube_buffer;
  logic                        seq_cube_drop;
  logic          [FRAME_W-1:0] seq_cube_drop_frame;

  // FRONT END
  ctg_rsp_front #(
      .FULL(1'b1)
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
      .cfg_bank0(),
      .cfg_bank1(),
      .seq_fe_flush(seq_fe_flush),
      .seq_fe_abort(seq_fe_abort),
      .bfp_out_chirp_valid(bfp_out_chirp_valid),
      .bfp_out_chirp_ready(bfp_out_chirp_ready),
      .bfp_out_chirp(bfp_out_chirp),
      .bfp_out_record_valid(bfp_out_record_valid),
      .bfp_out_record_ready(bfp_out_record_ready),
      .bfp_out_record(bfp_out_record),
      .out_seq_chirp_done(1'b0),
      .out_seq_chirp_drop(1'b0),
      .out_seq_chirp('0),
      .out_seq_idle(1'b1),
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
      .seq_cube_drop(seq_cube_drop),
      .seq_cube_drop_frame(seq_cube_drop_frame)
  );

  // MEMORY PORT
  ctg_cube u_cube (
      .clk(core_clk),
      .rst_n(core_rst_sync_n),
      .seq_fe_flush(seq_fe_flush),
      .seq_fe_abort(seq_fe_abort),
      .seq_cube_buffer(seq_cube_buffer),
      .seq_cube_drop(seq_cube_drop),
      .seq_cube_drop_frame(seq_cube_drop_frame),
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
      .bfp_cube_chirp_valid(bfp_out_chirp_valid),
      .bfp_cube_chirp_ready(bfp_out_chirp_ready),
      .bfp_cube_chirp(bfp_out_chirp),
      .bfp_cube_record_valid(bfp_out_record_valid),
      .bfp_cube_record_ready(bfp_out_record_ready),
      .bfp_cube_record(bfp_out_record),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

endmodule
