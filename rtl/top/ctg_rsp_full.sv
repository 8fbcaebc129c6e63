// Full build of Cotinga-RSP: range cube in memory and the back end that turns it into a detection list.
module ctg_rsp_full
  import ctg_pkg::*;
  import ctg_seq_pkg::*;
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
  logic                                 core_rst_sync_n;
  logic                                 seq_fe_flush;
  logic                                 seq_fe_abort;
  logic                                 bfp_out_chirp_valid;
  logic                                 bfp_out_chirp_ready;
  ctg_chirp_t                           bfp_out_chirp;
  logic                                 bfp_out_record_valid;
  logic                                 bfp_out_record_ready;
  ctg_record_t                          bfp_out_record;
  logic                                 cube_seq_chirp_done;
  logic                                 cube_seq_chirp_drop;
  ctg_chirp_t                           cube_seq_chirp;
  logic                                 cube_seq_frame_done;
  logic              [     FRAME_W-1:0] cube_seq_frame;
  logic                                 cube_seq_idle;
  logic              [             3:0] cube_seq_write_idle;
  logic                                 cube_seq_axi_error;
  ctg_client_e                          cube_seq_axi_error_client;
  ctg_axi_resp_e                        cube_seq_axi_error_resp;
  logic                                 cube_seq_axi_error_buffer;
  ctg_cube_cfg_t     [             1:0] seq_cube_buffer;
  ctg_cube_owner_t   [             1:0] seq_cube_owner;
  logic                                 seq_cube_drop;
  logic              [     FRAME_W-1:0] seq_cube_drop_frame;
  logic              [       GEN_W-1:0] seq_cube_drop_gen;
  logic              [       GEN_W-1:0] seq_cube_committed;

  // BACK-END CONNECTIONS
  ctg_seq_be_out_t                      seq_be;
  ctg_seq_be_in_t                       be_seq;
  ctg_be_cfg_t                          seq_be_cfg;
  ctg_be_frame_t                        seq_be_frame;
  logic                                 seq_be_abort;
  logic                                 seq_dfft_start;
  logic                                 seq_cfar_start;
  logic                                 seq_aoa_start;
  logic                                 seq_out_start;
  logic                                 dfft_seq_done;
  logic                                 dfft_seq_idle;
  logic                                 dfft_seq_busy;
  logic                                 dfft_seq_table_rvalid;
  logic              [            15:0] dfft_seq_table_rdata;
  logic                                 cfar_seq_done;
  logic                                 cfar_seq_idle;
  logic                                 cfar_seq_busy;
  logic                                 cfar_seq_table_rvalid;
  logic              [            15:0] cfar_seq_table_rdata;
  logic              [LIST_COUNT_W-1:0] cfar_out_count;
  logic              [ OVERWRITE_W-1:0] cfar_out_overwrites;
  logic                                 cfar_out_rd_valid;
  ctg_detection_t                       cfar_out_rd_entry;
  logic                                 aoa_seq_done;
  logic                                 aoa_seq_idle;
  logic                                 aoa_seq_busy;
  logic                                 aoa_seq_table_rvalid;
  logic              [  AOA_WORD_W-1:0] aoa_seq_table_rdata;
  logic                                 aoa_cfar_rd_valid;
  logic              [LIST_INDEX_W-1:0] aoa_cfar_rd_index;
  logic                                 out_aoa_rd_valid;
  logic              [LIST_INDEX_W-1:0] out_aoa_rd_index;
  logic                                 aoa_out_rd_valid;
  ctg_angle_t                           aoa_out_rd_angle;
  logic                                 out_seq_done;
  logic                                 out_seq_idle;
  logic                                 out_cfar_rd_valid;
  logic              [LIST_INDEX_W-1:0] out_cfar_rd_index;
  logic                                 list_rd_valid;
  logic              [LIST_INDEX_W-1:0] list_rd_index;
  logic                                 dfft_cube_rd_req_valid;
  logic                                 dfft_cube_rd_req_ready;
  ctg_cube_rd_req_t                     dfft_cube_rd_req;
  logic                                 cube_dfft_rd_beat_valid;
  ctg_cube_rd_beat_t                    cube_dfft_rd_beat;
  logic                                 aoa_cube_rd_req_valid;
  logic                                 aoa_cube_rd_req_ready;
  ctg_cube_rd_req_t                     aoa_cube_rd_req;
  logic                                 cube_aoa_rd_beat_valid;
  ctg_cube_rd_beat_t                    cube_aoa_rd_beat;
  logic                                 dfft_cube_wb_valid;
  logic                                 dfft_cube_wb_ready;
  ctg_cube_wb_t                         dfft_cube_wb;
  logic                                 dfft_cfar_cell_valid;
  logic                                 dfft_cfar_cell_ready;
  ctg_rd_cell_t                         dfft_cfar_cell;
  logic                                 out_cube_list_aw_valid;
  logic                                 out_cube_list_aw_ready;
  ctg_cube_list_aw_t                    out_cube_list_aw;
  logic                                 out_cube_list_w_valid;
  logic                                 out_cube_list_w_ready;
  ctg_cube_list_w_t                     out_cube_list_w;
  logic                                 cube_seq_read_idle;
  logic                                 cube_seq_axi_read_error;
  ctg_client_e                          cube_seq_axi_read_error_client;
  ctg_axi_resp_e                        cube_seq_axi_read_error_resp;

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
      .seq_cube_owner(seq_cube_owner),
      .seq_cube_drop(seq_cube_drop),
      .seq_cube_drop_frame(seq_cube_drop_frame),
      .seq_cube_drop_gen(seq_cube_drop_gen),
      .seq_cube_committed(seq_cube_committed),
      .seq_be(seq_be),
      .be_seq(be_seq)
  );

  // SEQUENCER TO BACK END
  assign seq_be_cfg     = seq_be.cfg;
  assign seq_be_frame   = seq_be.frame;
  assign seq_be_abort   = seq_be.be_abort;
  assign seq_dfft_start = seq_be.dfft_start;
  assign seq_cfar_start = seq_be.cfar_start;
  assign seq_aoa_start  = seq_be.aoa_start;
  assign seq_out_start  = seq_be.out_start;

  always_comb begin
    be_seq                        = '0;
    be_seq.dfft_done              = dfft_seq_done;
    be_seq.dfft_idle              = dfft_seq_idle;
    be_seq.dfft_busy              = dfft_seq_busy;
    be_seq.dfft_table_rvalid      = dfft_seq_table_rvalid;
    be_seq.dfft_table_rdata       = dfft_seq_table_rdata;
    be_seq.cfar_done              = cfar_seq_done;
    be_seq.cfar_idle              = cfar_seq_idle;
    be_seq.cfar_busy              = cfar_seq_busy;
    be_seq.cfar_table_rvalid      = cfar_seq_table_rvalid;
    be_seq.cfar_table_rdata       = cfar_seq_table_rdata;
    be_seq.cfar_count             = cfar_out_count;
    be_seq.cfar_overwrites        = cfar_out_overwrites;
    be_seq.aoa_done               = aoa_seq_done;
    be_seq.aoa_idle               = aoa_seq_idle;
    be_seq.aoa_busy               = aoa_seq_busy;
    be_seq.aoa_table_rvalid       = aoa_seq_table_rvalid;
    be_seq.aoa_table_rdata        = aoa_seq_table_rdata;
    be_seq.out_done               = out_seq_done;
    be_seq.out_idle               = out_seq_idle;
    be_seq.cube_read_idle         = cube_seq_read_idle;
    be_seq.cube_read_error        = cube_seq_axi_read_error;
    be_seq.cube_read_error_client = cube_seq_axi_read_error_client;
    be_seq.cube_read_error_resp   = cube_seq_axi_read_error_resp;
  end

  // DOPPLER
  ctg_dfft u_dfft (
      .clk(core_clk),
      .rst_n(core_rst_sync_n),
      .seq_be_cfg(seq_be_cfg),
      .seq_be_frame(seq_be_frame),
      .seq_dfft_start(seq_dfft_start),
      .seq_be_abort(seq_be_abort),
      .dfft_seq_done(dfft_seq_done),
      .dfft_seq_idle(dfft_seq_idle),
      .dfft_seq_busy(dfft_seq_busy),
      .seq_dfft_table_req(seq_be.dfft_table_req),
      .seq_dfft_table_write(seq_be.dfft_table_write),
      .seq_dfft_table_index(seq_be.dfft_table_index),
      .seq_dfft_table_wdata(seq_be.dfft_table_wdata),
      .dfft_seq_table_rvalid(dfft_seq_table_rvalid),
      .dfft_seq_table_rdata(dfft_seq_table_rdata),
      .dfft_cube_rd_req_valid(dfft_cube_rd_req_valid),
      .dfft_cube_rd_req_ready(dfft_cube_rd_req_ready),
      .dfft_cube_rd_req(dfft_cube_rd_req),
      .cube_dfft_rd_beat_valid(cube_dfft_rd_beat_valid),
      .cube_dfft_rd_beat(cube_dfft_rd_beat),
      .dfft_cube_wb_valid(dfft_cube_wb_valid),
      .dfft_cube_wb_ready(dfft_cube_wb_ready),
      .dfft_cube_wb(dfft_cube_wb),
      .dfft_cfar_cell_valid(dfft_cfar_cell_valid),
      .dfft_cfar_cell_ready(dfft_cfar_cell_ready),
      .dfft_cfar_cell(dfft_cfar_cell)
  );

  // CFAR
  // The list read port is shared: ctg_aoa reads it in AOA and ctg_out in LIST, which never
  // overlap, so the strobes are ORed and the index of the strobing unit is taken.
  assign list_rd_valid = aoa_cfar_rd_valid || out_cfar_rd_valid;
  assign list_rd_index = aoa_cfar_rd_valid ? aoa_cfar_rd_index : out_cfar_rd_index;

  ctg_cfar u_cfar (
      .clk(core_clk),
      .rst_n(core_rst_sync_n),
      .seq_be_cfg(seq_be_cfg),
      .seq_cfar_start(seq_cfar_start),
      .seq_be_abort(seq_be_abort),
      .cfar_seq_done(cfar_seq_done),
      .cfar_seq_busy(cfar_seq_busy),
      .cfar_seq_idle(cfar_seq_idle),
      .seq_cfar_table_req(seq_be.cfar_table_req),
      .seq_cfar_table_write(seq_be.cfar_table_write),
      .seq_cfar_table_index(seq_be.cfar_table_index),
      .seq_cfar_table_wdata(seq_be.cfar_table_wdata),
      .cfar_seq_table_rvalid(cfar_seq_table_rvalid),
      .cfar_seq_table_rdata(cfar_seq_table_rdata),
      .dfft_cfar_cell_valid(dfft_cfar_cell_valid),
      .dfft_cfar_cell_ready(dfft_cfar_cell_ready),
      .dfft_cfar_cell(dfft_cfar_cell),
      .cfar_out_count(cfar_out_count),
      .cfar_out_overwrites(cfar_out_overwrites),
      .out_cfar_rd_valid(list_rd_valid),
      .out_cfar_rd_index(list_rd_index),
      .cfar_out_rd_valid(cfar_out_rd_valid),
      .cfar_out_rd_entry(cfar_out_rd_entry)
  );

  // ANGLES
  ctg_aoa u_aoa (
      .clk(core_clk),
      .rst_n(core_rst_sync_n),
      .seq_be_cfg(seq_be_cfg),
      .seq_be_frame(seq_be_frame),
      .seq_aoa_start(seq_aoa_start),
      .seq_be_abort(seq_be_abort),
      .aoa_seq_done(aoa_seq_done),
      .aoa_seq_idle(aoa_seq_idle),
      .aoa_seq_busy(aoa_seq_busy),
      .seq_aoa_table_req(seq_be.aoa_table_req),
      .seq_aoa_table_write(seq_be.aoa_table_write),
      .seq_aoa_table_select(seq_be.aoa_table_select),
      .seq_aoa_table_index(seq_be.aoa_table_index),
      .seq_aoa_table_wdata(seq_be.aoa_table_wdata),
      .aoa_seq_table_rvalid(aoa_seq_table_rvalid),
      .aoa_seq_table_rdata(aoa_seq_table_rdata),
      .cfar_out_count(cfar_out_count),
      .aoa_cfar_rd_valid(aoa_cfar_rd_valid),
      .aoa_cfar_rd_index(aoa_cfar_rd_index),
      .cfar_out_rd_valid(cfar_out_rd_valid),
      .cfar_out_rd_entry(cfar_out_rd_entry),
      .aoa_cube_rd_req_valid(aoa_cube_rd_req_valid),
      .aoa_cube_rd_req_ready(aoa_cube_rd_req_ready),
      .aoa_cube_rd_req(aoa_cube_rd_req),
      .cube_aoa_rd_beat_valid(cube_aoa_rd_beat_valid),
      .cube_aoa_rd_beat(cube_aoa_rd_beat),
      .out_aoa_rd_valid(out_aoa_rd_valid),
      .out_aoa_rd_index(out_aoa_rd_index),
      .aoa_out_rd_valid(aoa_out_rd_valid),
      .aoa_out_rd_angle(aoa_out_rd_angle)
  );

  // DETECTION LIST
  ctg_out_list u_out_list (
      .clk(core_clk),
      .rst_n(core_rst_sync_n),
      .seq_be_cfg(seq_be_cfg),
      .seq_be_frame(seq_be_frame),
      .seq_out_start(seq_out_start),
      .seq_be_abort(seq_be_abort),
      .out_seq_done(out_seq_done),
      .out_seq_idle(out_seq_idle),
      .cfar_out_count(cfar_out_count),
      .cfar_out_overwrites(cfar_out_overwrites),
      .out_cfar_rd_valid(out_cfar_rd_valid),
      .out_cfar_rd_index(out_cfar_rd_index),
      .cfar_out_rd_valid(cfar_out_rd_valid),
      .cfar_out_rd_entry(cfar_out_rd_entry),
      .out_aoa_rd_valid(out_aoa_rd_valid),
      .out_aoa_rd_index(out_aoa_rd_index),
      .aoa_out_rd_valid(aoa_out_rd_valid),
      .aoa_out_rd_angle(aoa_out_rd_angle),
      .out_cube_list_aw_valid(out_cube_list_aw_valid),
      .out_cube_list_aw_ready(out_cube_list_aw_ready),
      .out_cube_list_aw(out_cube_list_aw),
      .out_cube_list_w_valid(out_cube_list_w_valid),
      .out_cube_list_w_ready(out_cube_list_w_ready),
      .out_cube_list_w(out_cube_list_w),
      .cube_seq_write_idle(cube_seq_write_idle)
  );

  // MEMORY PORT
  ctg_cube u_cube (
      .clk(core_clk),
      .rst_n(core_rst_sync_n),
      .seq_fe_flush(seq_fe_flush),
      .seq_fe_abort(seq_fe_abort),
      .seq_cube_buffer(seq_cube_buffer),
      .seq_cube_owner(seq_cube_owner),
      .seq_cube_drop(seq_cube_drop),
      .seq_cube_drop_frame(seq_cube_drop_frame),
      .seq_cube_drop_gen(seq_cube_drop_gen),
      .seq_cube_committed(seq_cube_committed),
      .seq_be_abort(seq_be_abort),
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
      .cube_seq_read_idle(cube_seq_read_idle),
      .cube_seq_axi_read_error(cube_seq_axi_read_error),
      .cube_seq_axi_read_error_client(cube_seq_axi_read_error_client),
      .cube_seq_axi_read_error_resp(cube_seq_axi_read_error_resp),
      .bfp_cube_chirp_valid(bfp_out_chirp_valid),
      .bfp_cube_chirp_ready(bfp_out_chirp_ready),
      .bfp_cube_chirp(bfp_out_chirp),
      .bfp_cube_record_valid(bfp_out_record_valid),
      .bfp_cube_record_ready(bfp_out_record_ready),
      .bfp_cube_record(bfp_out_record),
      .dfft_cube_rd_req_valid(dfft_cube_rd_req_valid),
      .dfft_cube_rd_req_ready(dfft_cube_rd_req_ready),
      .dfft_cube_rd_req(dfft_cube_rd_req),
      .cube_dfft_rd_beat_valid(cube_dfft_rd_beat_valid),
      .cube_dfft_rd_beat(cube_dfft_rd_beat),
      .aoa_cube_rd_req_valid(aoa_cube_rd_req_valid),
      .aoa_cube_rd_req_ready(aoa_cube_rd_req_ready),
      .aoa_cube_rd_req(aoa_cube_rd_req),
      .cube_aoa_rd_beat_valid(cube_aoa_rd_beat_valid),
      .cube_aoa_rd_beat(cube_aoa_rd_beat),
      .dfft_cube_wb_valid(dfft_cube_wb_valid),
      .dfft_cube_wb_ready(dfft_cube_wb_ready),
      .dfft_cube_wb(dfft_cube_wb),
      .out_cube_list_aw_valid(out_cube_list_aw_valid),
      .out_cube_list_aw_ready(out_cube_list_aw_ready),
      .out_cube_list_aw(out_cube_list_aw),
      .out_cube_list_w_valid(out_cube_list_w_valid),
      .out_cube_list_w_ready(out_cube_list_w_ready),
      .out_cube_list_w(out_cube_list_w),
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
