// Testbench top for ctg_cube that packs and unpacks the structured ports.
module ctg_cube_tb
  import ctg_pkg::*;
  import ctg_cube_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   seq_fe_flush,
    input  logic                                   seq_fe_abort,
    input  logic [            1:0][    SLOT_W-1:0] cfg_num_slots,
    input  logic [            1:0][           3:0] cfg_log2_chirps,
    input  logic [            1:0][AXI_ADDR_W-1:0] cfg_mant_base,
    input  logic [            1:0][AXI_ADDR_W-1:0] cfg_exp_base,
    input  logic [            1:0]                 owner_writing,
    input  logic [            1:0][   FRAME_W-1:0] owner_frame,
    input  logic [            1:0][     GEN_W-1:0] owner_gen,
    input  logic                                   seq_cube_drop,
    input  logic [    FRAME_W-1:0]                 seq_cube_drop_frame,
    input  logic                                   chirp_valid,
    output logic                                   chirp_ready,
    input  logic [    FRAME_W-1:0]                 chirp_frame,
    input  logic [     LOOP_W-1:0]                 chirp_loop,
    input  logic [     SLOT_W-1:0]                 chirp_slot,
    input  logic                                   chirp_first_of_frame,
    input  logic                                   chirp_last_of_frame,
    input  logic                                   record_valid,
    output logic                                   record_ready,
    input  logic                                   record_first,
    input  logic                                   record_last,
    input  logic [     PAIR_W-1:0]                 record_pair,
    input  logic [            7:0]                 record_exponents,
    input  logic [   RECORD_W-1:0]                 record_data,
    output logic                                   done_valid,
    output logic                                   drop_valid,
    output logic [    FRAME_W-1:0]                 done_frame,
    output logic [     LOOP_W-1:0]                 done_loop,
    output logic [     SLOT_W-1:0]                 done_slot,
    output logic                                   frame_done,
    output logic [    FRAME_W-1:0]                 frame_number,
    output logic                                   idle,
    output logic [NUM_CLIENTS-1:0]                 write_idle,
    output logic                                   axi_error,
    output logic [            1:0]                 axi_error_client,
    output logic [            1:0]                 axi_error_resp,
    output logic                                   axi_error_buffer,
    output logic [   AXI_ID_W-1:0]                 m_axi_awid,
    output logic [ AXI_ADDR_W-1:0]                 m_axi_awaddr,
    output logic [            7:0]                 m_axi_awlen,
    output logic [            2:0]                 m_axi_awsize,
    output logic [            1:0]                 m_axi_awburst,
    output logic                                   m_axi_awlock,
    output logic [            3:0]                 m_axi_awcache,
    output logic [            2:0]                 m_axi_awprot,
    output logic [            3:0]                 m_axi_awqos,
    output logic                                   m_axi_awvalid,
    input  logic                                   m_axi_awready,
    output logic [ AXI_DATA_W-1:0]                 m_axi_wdata,
    output logic [ AXI_STRB_W-1:0]                 m_axi_wstrb,
    output logic                                   m_axi_wlast,
    output logic                                   m_axi_wvalid,
    input  logic                                   m_axi_wready,
    input  logic [   AXI_ID_W-1:0]                 m_axi_bid,
    input  logic [            1:0]                 m_axi_bresp,
    input  logic                                   m_axi_bvalid,
    output logic                                   m_axi_bready,
    output logic                                   m_axi_arvalid,
    input  logic                                   m_axi_arready,
    output logic [ AXI_ADDR_W-1:0]                 m_axi_araddr,
    output logic [            7:0]                 m_axi_arlen,
    output logic [            2:0]                 m_axi_arsize,
    output logic [   AXI_ID_W-1:0]                 m_axi_arid,
    input  logic                                   m_axi_rvalid,
    input  logic [ AXI_DATA_W-1:0]                 m_axi_rdata,
    input  logic [            1:0]                 m_axi_rresp,
    input  logic                                   m_axi_rlast,
    output logic                                   m_axi_rready,
    // BACK END
    input  logic                                   seq_be_abort,
    input  logic [      GEN_W-1:0]                 seq_cube_drop_gen,
    input  logic [      GEN_W-1:0]                 seq_cube_committed,
    input  logic [      GEN_W-1:0]                 chirp_generation,
    input  logic                                   rd_req_valid,
    input  logic                                   rd_req_angle,
    output logic                                   rd_req_ready,
    input  logic                                   rd_req_buffer,
    input  logic                                   rd_req_exponent_plane,
    input  logic [     PAIR_W-1:0]                 rd_req_pair,
    input  logic [     SLOT_W-1:0]                 rd_req_slot,
    input  logic [     LOOP_W-1:0]                 rd_req_loop,
    input  logic                                   rd_req_half,
    input  logic [SEGMENT_BEATS_W-1:0]             rd_req_beats,
    output logic                                   rd_beat_valid,
    output logic                                   rd_beat_angle,
    output logic                                   rd_beat_last,
    output logic                                   rd_beat_error,
    output logic [ AXI_DATA_W-1:0]                 rd_beat_data,
    output logic                                   read_idle,
    output logic                                   read_error,
    output logic                                   read_error_angle,
    input  logic                                   wb_valid,
    output logic                                   wb_ready,
    input  logic                                   wb_buffer,
    input  logic [     PAIR_W-1:0]                 wb_pair,
    input  logic [     SLOT_W-1:0]                 wb_slot,
    input  logic [     LOOP_W-1:0]                 wb_loop,
    input  logic [            7:0]                 wb_exponents,
    input  logic [   RECORD_W-1:0]                 wb_data,
    input  logic                                   list_aw_valid,
    output logic                                   list_aw_ready,
    input  logic [ AXI_ADDR_W-1:0]                 list_aw_addr,
    input  logic [            2:0]                 list_aw_len,
    input  logic                                   list_w_valid,
    output logic                                   list_w_ready,
    input  logic [ AXI_DATA_W-1:0]                 list_w_data,
    input  logic                                   list_w_last
);

  ctg_cube_rd_req_t  rd_req;
  ctg_cube_rd_beat_t rd_beat;
  ctg_cube_rd_beat_t dfft_beat;
  ctg_cube_rd_beat_t aoa_beat;
  logic              dfft_beat_valid;
  logic              aoa_beat_valid;
  logic              dfft_req_ready;
  logic              aoa_req_ready;
  ctg_cube_wb_t      wb;
  ctg_client_e       read_error_client;
  ctg_axi_resp_e     read_error_resp;

  assign rd_req = '{
          buffer: rd_req_buffer,
          exponent_plane: rd_req_exponent_plane,
          pair: rd_req_pair,
          slot: rd_req_slot,
          loop: rd_req_loop,
          half: rd_req_half,
          beats: rd_req_beats
      };
  assign wb = '{
          buffer: wb_buffer,
          pair: wb_pair,
          slot: wb_slot,
          loop: wb_loop,
          exponents: wb_exponents,
          data: wb_data
      };
  // One request port of the bench drives either client, and the beats are merged back.
  assign rd_req_ready  = rd_req_angle ? aoa_req_ready : dfft_req_ready;
  assign rd_beat_valid = dfft_beat_valid || aoa_beat_valid;
  assign rd_beat_angle = aoa_beat_valid;
  assign rd_beat       = aoa_beat_valid ? aoa_beat : dfft_beat;
  assign rd_beat_last  = rd_beat.last;
  assign rd_beat_error = rd_beat.error;
  assign rd_beat_data  = rd_beat.data;

  ctg_cube_cfg_t   [1:0] seq_cube_buffer;
  ctg_cube_owner_t [1:0] seq_cube_owner;
  ctg_chirp_t          bfp_cube_chirp;
  ctg_record_t         bfp_cube_record;
  ctg_chirp_t          cube_seq_chirp;
  ctg_client_e         error_client;
  ctg_axi_resp_e       error_resp;

  for (genvar b = 0; b < 2; b++) begin : g_cfg
    always_comb begin
      seq_cube_buffer[b]              = '0;
      seq_cube_buffer[b].num_slots    = cfg_num_slots[b];
      seq_cube_buffer[b].log2_chirps  = cfg_log2_chirps[b];
      seq_cube_buffer[b].mant_base[b] = cfg_mant_base[b];
      seq_cube_buffer[b].exp_base[b]  = cfg_exp_base[b];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_owner
    assign seq_cube_owner[b] = '{
            writing: owner_writing[b],
            frame: owner_frame[b],
            generation: owner_gen[b]
        };
  end

  always_comb begin
    bfp_cube_chirp                     = '0;
    bfp_cube_chirp.desc.frame          = chirp_frame;
    bfp_cube_chirp.desc.loop           = chirp_loop;
    bfp_cube_chirp.desc.slot           = chirp_slot;
    bfp_cube_chirp.desc.first_of_frame = chirp_first_of_frame;
    bfp_cube_chirp.desc.last_of_frame  = chirp_last_of_frame;
    bfp_cube_chirp.desc.generation     = chirp_generation;
  end

  assign bfp_cube_record = '{
          first: record_first,
          last: record_last,
          pair: record_pair,
          exponents: record_exponents,
          data: record_data
      };

  ctg_cube u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_fe_flush(seq_fe_flush),
      .seq_fe_abort(seq_fe_abort),
      .seq_cube_buffer(seq_cube_buffer),
      .seq_cube_owner(seq_cube_owner),
      .seq_cube_drop(seq_cube_drop),
      .seq_cube_drop_frame(seq_cube_drop_frame),
      .seq_cube_drop_gen(seq_cube_drop_gen),
      .seq_cube_committed(seq_cube_committed),
      .seq_be_abort(seq_be_abort),
      .cube_seq_chirp_done(done_valid),
      .cube_seq_chirp_drop(drop_valid),
      .cube_seq_chirp(cube_seq_chirp),
      .cube_seq_frame_done(frame_done),
      .cube_seq_frame(frame_number),
      .cube_seq_idle(idle),
      .cube_seq_write_idle(write_idle),
      .cube_seq_axi_error(axi_error),
      .cube_seq_axi_error_client(error_client),
      .cube_seq_axi_error_resp(error_resp),
      .cube_seq_axi_error_buffer(axi_error_buffer),
      .cube_seq_read_idle(read_idle),
      .cube_seq_axi_read_error(read_error),
      .cube_seq_axi_read_error_client(read_error_client),
      .cube_seq_axi_read_error_resp(read_error_resp),
      .bfp_cube_chirp_valid(chirp_valid),
      .bfp_cube_chirp_ready(chirp_ready),
      .bfp_cube_chirp(bfp_cube_chirp),
      .bfp_cube_record_valid(record_valid),
      .bfp_cube_record_ready(record_ready),
      .bfp_cube_record(bfp_cube_record),
      .dfft_cube_rd_req_valid(rd_req_valid && !rd_req_angle),
      .dfft_cube_rd_req_ready(dfft_req_ready),
      .dfft_cube_rd_req(rd_req),
      .cube_dfft_rd_beat_valid(dfft_beat_valid),
      .cube_dfft_rd_beat(dfft_beat),
      .aoa_cube_rd_req_valid(rd_req_valid && rd_req_angle),
      .aoa_cube_rd_req_ready(aoa_req_ready),
      .aoa_cube_rd_req(rd_req),
      .cube_aoa_rd_beat_valid(aoa_beat_valid),
      .cube_aoa_rd_beat(aoa_beat),
      .dfft_cube_wb_valid(wb_valid),
      .dfft_cube_wb_ready(wb_ready),
      .dfft_cube_wb(wb),
      .out_cube_list_aw_valid(list_aw_valid),
      .out_cube_list_aw_ready(list_aw_ready),
      .out_cube_list_aw('{addr: list_aw_addr, len: list_aw_len}),
      .out_cube_list_w_valid(list_w_valid),
      .out_cube_list_w_ready(list_w_ready),
      .out_cube_list_w('{data: list_w_data, last: list_w_last}),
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
      .m_axi_arburst(),
      .m_axi_arlock(),
      .m_axi_arcache(),
      .m_axi_arprot(),
      .m_axi_arqos(),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid('0),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

  assign done_frame       = cube_seq_chirp.desc.frame;
  assign done_loop        = cube_seq_chirp.desc.loop;
  assign done_slot        = cube_seq_chirp.desc.slot;
  assign axi_error_client = error_client;
  assign axi_error_resp   = error_resp;

  assign read_error_angle = read_error_client == CLIENT_ANGLE;

  // lint_off reason: the bench checks the error response through the beat flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_read_error;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_read_error = ^read_error_resp;

endmodule
