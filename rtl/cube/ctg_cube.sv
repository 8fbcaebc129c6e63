// Range-cube memory port of the full build, a 256-bit AXI4 master with a write buffer.
module ctg_cube
  import ctg_pkg::*;
  import ctg_cube_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // SEQUENCER
    input  logic                            seq_fe_flush,
    input  logic                            seq_fe_abort,
    input  ctg_cube_cfg_t [            1:0] seq_cube_buffer,
    input  logic                            seq_cube_drop,
    input  logic          [    FRAME_W-1:0] seq_cube_drop_frame,
    output logic                            cube_seq_chirp_done,
    output logic                            cube_seq_chirp_drop,
    output ctg_chirp_t                      cube_seq_chirp,
    output logic                            cube_seq_frame_done,
    output logic          [    FRAME_W-1:0] cube_seq_frame,
    output logic                            cube_seq_idle,
    output logic          [NUM_CLIENTS-1:0] cube_seq_write_idle,
    output logic                            cube_seq_axi_error,
    output ctg_client_e                     cube_seq_axi_error_client,
    output ctg_axi_resp_e                   cube_seq_axi_error_resp,
    output logic                            cube_seq_axi_error_buffer,
    // FRONT-END RECORDS
    input  logic                            bfp_cube_chirp_valid,
    output logic                            bfp_cube_chirp_ready,
    input  ctg_chirp_t                      bfp_cube_chirp,
    input  logic                            bfp_cube_record_valid,
    output logic                            bfp_cube_record_ready,
    input  ctg_record_t                     bfp_cube_record,
    // AXI4 MASTER
    output logic          [   AXI_ID_W-1:0] m_axi_awid,
    output logic          [ AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic          [            7:0] m_axi_awlen,
    output logic          [            2:0] m_axi_awsize,
    output logic          [            1:0] m_axi_awburst,
    output logic                            m_axi_awlock,
    output logic          [            3:0] m_axi_awcache,
    output logic          [            2:0] m_axi_awprot,
    output logic          [            3:0] m_axi_awqos,
    output logic                            m_axi_awvalid,
    input  logic                            m_axi_awready,
    output logic          [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic          [ AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                            m_axi_wlast,
    output logic                            m_axi_wvalid,
    input  logic                            m_axi_wready,
    input  logic          [   AXI_ID_W-1:0] m_axi_bid,
    input  logic          [            1:0] m_axi_bresp,
    input  logic                            m_axi_bvalid,
    output logic                            m_axi_bready,
    output logic          [   AXI_ID_W-1:0] m_axi_arid,
    output logic          [ AXI_ADDR_W-1:0] m_axi_araddr,
    output logic          [            7:0] m_axi_arlen,
    output logic          [            2:0] m_axi_arsize,
    output logic          [            1:0] m_axi_arburst,
    output logic                            m_axi_arlock,
    output logic          [            3:0] m_axi_arcache,
    output logic          [            2:0] m_axi_arprot,
    output logic          [            3:0] m_axi_arqos,
    output logic                            m_axi_arvalid,
    // The read channels carry no traffic in this release.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                            m_axi_arready,
    input  logic          [   AXI_ID_W-1:0] m_axi_rid,
    input  logic          [ AXI_DATA_W-1:0] m_axi_rdata,
    input  logic          [            1:0] m_axi_rresp,
    input  logic                            m_axi_rlast,
    input  logic                            m_axi_rvalid,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            m_axi_rready
);

  localparam int unsigned ENTRY_W = $bits(ctg_cube_entry_t);
  localparam int unsigned AW_W = $bits(ctg_cube_aw_t);
  localparam int unsigned W_W = $bits(ctg_cube_w_t);
  localparam int unsigned TAG_W = $bits(ctg_cube_tag_t);
  localparam int unsigned BUFFER_LEVEL_W = $clog2(BUFFER_RECORDS + 1);
  localparam int unsigned CHANNEL_DEPTH = 2;
  localparam int unsigned CHANNEL_LEVEL_W = $clog2(CHANNEL_DEPTH + 1);
  localparam int unsigned TAG_LEVEL_W = $clog2(OUTSTANDING_MAX + 1);

  logic                                                     active_q;
  logic                                                     discard;

  logic                                                     in_buffer_valid;
  logic                                                     in_buffer_ready;
  ctg_cube_entry_t                                          in_buffer_entry;
  logic            [                1:0][      FRAME_W-1:0] in_frame_number;
  logic                                                     in_idle;
  logic                                                     buffer_issue_valid;
  logic                                                     buffer_issue_ready;
  ctg_cube_entry_t                                          buffer_issue_entry;
  logic            [ BUFFER_LEVEL_W-1:0]                    buffer_level;
  logic                                                     issue_aw_valid;
  logic                                                     issue_aw_ready;
  ctg_cube_aw_t                                             issue_aw_entry;
  logic                                                     issue_w_valid;
  logic                                                     issue_w_ready;
  ctg_cube_w_t                                              issue_w_entry;
  logic                                                     issue_idle;

  logic                                                     aw_out_valid;
  ctg_cube_aw_t                                             aw_out_entry;
  logic            [CHANNEL_LEVEL_W-1:0]                    aw_level;
  logic                                                     w_out_valid;
  ctg_cube_w_t                                              w_out_entry;
  logic            [CHANNEL_LEVEL_W-1:0]                    w_level;
  logic                                                     tag_push_ready;
  logic                                                     tag_out_valid;
  ctg_cube_tag_t                                            tag_out;
  logic            [    TAG_LEVEL_W-1:0]                    tag_level;

  logic                                                     aw_take;
  logic                                                     b_take;
  logic                                                     b_front_end;
  logic                                                     b_error;
  logic            [    NUM_CLIENTS-1:0][OUTSTANDING_W-1:0] outstanding_q;
  logic                                                     fe_path_empty;
  logic                                                     frame_done_q;
  logic            [        FRAME_W-1:0]                    frame_q;
  logic                                                     axi_error_q;
  ctg_client_e                                              axi_error_client_q;
  ctg_axi_resp_e                                            axi_error_resp_q;
  logic                                                     axi_error_buffer_q;
  logic                                                     idle_q;
  logic            [    NUM_CLIENTS-1:0]                    write_idle_q;

  // PORT ENABLE
  // Ready outputs stay low until the first cycle after reset, so nothing is accepted while
  // the unit is in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // An ADC-domain reset raises the flush too, but complete chirps are still written then,
  // so only an abort discards.
  assign discard = seq_fe_flush && seq_fe_abort;

  // RECORD INTAKE
  ctg_cube_fe_in u_fe_in (
      .clk(clk),
      .rst_n(rst_n),
      .active(active_q),
      .discard(discard),
      .seq_cube_buffer(seq_cube_buffer),
      .seq_cube_drop(seq_cube_drop),
      .seq_cube_drop_frame(seq_cube_drop_frame),
      .bfp_cube_chirp_valid(bfp_cube_chirp_valid),
      .bfp_cube_chirp_ready(bfp_cube_chirp_ready),
      .bfp_cube_chirp(bfp_cube_chirp),
      .bfp_cube_record_valid(bfp_cube_record_valid),
      .bfp_cube_record_ready(bfp_cube_record_ready),
      .bfp_cube_record(bfp_cube_record),
      .in_buffer_valid(in_buffer_valid),
      .in_buffer_ready(in_buffer_ready),
      .in_buffer_entry(in_buffer_entry),
      .cube_seq_chirp_done(cube_seq_chirp_done),
      .cube_seq_chirp_drop(cube_seq_chirp_drop),
      .cube_seq_chirp(cube_seq_chirp),
      .in_frame_number(in_frame_number),
      .in_idle(in_idle)
  );

  // WRITE BUFFER
  ctg_fifo_sync #(
      .WIDTH(ENTRY_W),
      .DEPTH(BUFFER_RECORDS)
  ) u_write_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .clear(discard),
      .in_valid(in_buffer_valid),
      .in_ready(in_buffer_ready),
      .in_data(in_buffer_entry),
      .out_valid(buffer_issue_valid),
      .out_ready(buffer_issue_ready),
      .out_data(buffer_issue_entry),
      .level(buffer_level)
  );

  // BURST ISSUE
  ctg_cube_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .discard(discard),
      .seq_cube_buffer(seq_cube_buffer),
      .buffer_issue_valid(buffer_issue_valid),
      .buffer_issue_ready(buffer_issue_ready),
      .buffer_issue_entry(buffer_issue_entry),
      .issue_aw_valid(issue_aw_valid),
      .issue_aw_ready(issue_aw_ready),
      .issue_aw_entry(issue_aw_entry),
      .issue_w_valid(issue_w_valid),
      .issue_w_ready(issue_w_ready),
      .issue_w_entry(issue_w_entry),
      .issue_idle(issue_idle)
  );

  // WRITE ADDRESS CHANNEL
  // A burst is offered only while its response tag has room, and the room cannot shrink
  // until the burst is taken, so AWVALID never falls without AWREADY.
  ctg_fifo_sync #(
      .WIDTH(AW_W),
      .DEPTH(CHANNEL_DEPTH)
  ) u_aw_channel (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(issue_aw_valid),
      .in_ready(issue_aw_ready),
      .in_data(issue_aw_entry),
      .out_valid(aw_out_valid),
      .out_ready(m_axi_awready && tag_push_ready),
      .out_data(aw_out_entry),
      .level(aw_level)
  );

  assign m_axi_awvalid = aw_out_valid && tag_push_ready;
  assign m_axi_awid    = AXI_ID_W'(CLIENT_FRONT_END);
  assign m_axi_awaddr  = aw_out_entry.addr;
  assign m_axi_awlen   = aw_out_entry.len;
  assign m_axi_awsize  = aw_out_entry.size;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'b0000;
  assign aw_take       = m_axi_awvalid && m_axi_awready;

  // WRITE DATA CHANNEL
  ctg_fifo_sync #(
      .WIDTH(W_W),
      .DEPTH(CHANNEL_DEPTH)
  ) u_w_channel (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(issue_w_valid),
      .in_ready(issue_w_ready),
      .in_data(issue_w_entry),
      .out_valid(w_out_valid),
      .out_ready(m_axi_wready),
      .out_data(w_out_entry),
      .level(w_level)
  );

  assign m_axi_wvalid = w_out_valid;
  assign m_axi_wdata  = w_out_entry.data;
  assign m_axi_wstrb  = w_out_entry.strb;
  assign m_axi_wlast  = w_out_entry.last;

  // RESPONSE TAGS
  // The front end writes with one ID, so its responses return in issue order.
  ctg_fifo_sync #(
      .WIDTH(TAG_W),
      .DEPTH(OUTSTANDING_MAX)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(aw_take),
      .in_ready(tag_push_ready),
      .in_data(aw_out_entry.tag),
      .out_valid(tag_out_valid),
      .out_ready(b_take && b_front_end),
      .out_data(tag_out),
      .level(tag_level)
  );

  // WRITE RESPONSES
  assign m_axi_bready = active_q;
  assign b_take       = m_axi_bvalid && m_axi_bready;
  assign b_front_end  = m_axi_bid == AXI_ID_W'(CLIENT_FRONT_END);
  assign b_error      = m_axi_bresp[1];

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_outstanding
    logic issued;
    logic returned;

    assign issued   = aw_take && (m_axi_awid == AXI_ID_W'(c));
    assign returned = b_take && (m_axi_bid == AXI_ID_W'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outstanding_q[c] <= '0;
      end else if (issued != returned) begin
        outstanding_q[c] <= issued ? outstanding_q[c] + 1'b1 : outstanding_q[c] - 1'b1;
      end
    end
  end

  // EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_done_q <= 1'b0;
      axi_error_q  <= 1'b0;
    end else begin
      frame_done_q <= b_take && b_front_end && tag_out_valid && tag_out.frame_last;
      axi_error_q  <= b_take && b_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
    end else if (b_take && b_front_end && tag_out_valid && tag_out.frame_last) begin
      frame_q <= in_frame_number[tag_out.buffer];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_error_client_q <= CLIENT_FRONT_END;
      axi_error_resp_q   <= AXI_RESP_OKAY;
      axi_error_buffer_q <= 1'b0;
    end else if (b_take && b_error) begin
      axi_error_client_q <= ctg_client_e'(m_axi_bid[1:0]);
      axi_error_resp_q   <= ctg_axi_resp_e'(m_axi_bresp);
      axi_error_buffer_q <= b_front_end && tag_out.buffer;
    end
  end

  assign cube_seq_frame_done = frame_done_q;
  assign cube_seq_frame = frame_q;
  assign cube_seq_axi_error = axi_error_q;
  assign cube_seq_axi_error_client = axi_error_client_q;
  assign cube_seq_axi_error_resp = axi_error_resp_q;
  assign cube_seq_axi_error_buffer = axi_error_buffer_q;

  // IDLE LEVELS
  assign fe_path_empty = in_idle && (buffer_level == '0) && issue_idle && (aw_level == '0)
      && (w_level == '0) && (tag_level == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q       <= 1'b0;
      write_idle_q <= '0;
    end else begin
      idle_q <= fe_path_empty && (outstanding_q[CLIENT_FRONT_END] == '0);
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        write_idle_q[c] <= (outstanding_q[c] == '0) && (c != int'(CLIENT_FRONT_END) || fe_path_empty);
      end
    end
  end

  assign cube_seq_idle       = idle_q;
  assign cube_seq_write_idle = write_idle_q;

  // READ CHANNELS
  // Reads are not issued yet, and read data is always taken.
  assign m_axi_arid          = '0;
  assign m_axi_araddr        = '0;
  assign m_axi_arlen         = '0;
  assign m_axi_arsize        = AXI_SIZE_BEAT;
  assign m_axi_arburst       = AXI_BURST_INCR;
  assign m_axi_arlock        = 1'b0;
  assign m_axi_arcache       = AXI_CACHE_MODIFIABLE;
  assign m_axi_arprot        = 3'b000;
  assign m_axi_arqos         = 4'b0000;
  assign m_axi_arvalid       = 1'b0;
  assign m_axi_rready        = active_q;

endmodule
