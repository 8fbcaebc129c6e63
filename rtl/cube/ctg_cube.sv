// Cube memory port of the full build, a 256-bit AXI4 master for the range cube and the back end.
module ctg_cube
  import ctg_pkg::*;
  import ctg_cube_pkg::*;
#(
    // A layout run may shrink the queues and buffers, and the shipped builds keep the defaults.
    parameter int unsigned BUFFER_DEPTH  = BUFFER_RECORDS,  // write buffer, in records
    parameter int unsigned CHANNEL_DEPTH = 4,               // each flop queue toward the arbiter
    parameter int unsigned TAG_DEPTH     = OUTSTANDING_MAX  // front-end bursts in flight
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // SEQUENCER
    input  logic                                seq_fe_flush,
    input  logic                                seq_fe_abort,
    // The bin count and the plane bases of the other parity are not used by the cube.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctg_cube_cfg_t     [            1:0] seq_cube_buffer,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctg_cube_owner_t   [            1:0] seq_cube_owner,
    // The drop notice and the committed generation are read by ctg_cube_checker only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                seq_cube_drop,
    input  logic              [    FRAME_W-1:0] seq_cube_drop_frame,
    input  logic              [      GEN_W-1:0] seq_cube_drop_gen,
    input  logic              [      GEN_W-1:0] seq_cube_committed,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                seq_be_abort,
    output logic                                cube_seq_chirp_done,
    output logic                                cube_seq_chirp_drop,
    output ctg_chirp_t                          cube_seq_chirp,
    output logic                                cube_seq_frame_done,
    output logic              [    FRAME_W-1:0] cube_seq_frame,
    output logic                                cube_seq_idle,
    output logic              [NUM_CLIENTS-1:0] cube_seq_write_idle,
    output logic                                cube_seq_axi_error,
    output ctg_client_e                         cube_seq_axi_error_client,
    output ctg_axi_resp_e                       cube_seq_axi_error_resp,
    output logic                                cube_seq_axi_error_buffer,
    output logic                                cube_seq_read_idle,
    output logic                                cube_seq_axi_read_error,
    output ctg_client_e                         cube_seq_axi_read_error_client,
    output ctg_axi_resp_e                       cube_seq_axi_read_error_resp,
    // FRONT-END RECORDS
    input  logic                                bfp_cube_chirp_valid,
    output logic                                bfp_cube_chirp_ready,
    input  ctg_chirp_t                          bfp_cube_chirp,
    input  logic                                bfp_cube_record_valid,
    output logic                                bfp_cube_record_ready,
    input  ctg_record_t                         bfp_cube_record,
    // BACK-END CLIENTS
    input  logic                                dfft_cube_rd_req_valid,
    output logic                                dfft_cube_rd_req_ready,
    input  ctg_cube_rd_req_t                    dfft_cube_rd_req,
    output logic                                cube_dfft_rd_beat_valid,
    output ctg_cube_rd_beat_t                   cube_dfft_rd_beat,
    input  logic                                aoa_cube_rd_req_valid,
    output logic                                aoa_cube_rd_req_ready,
    input  ctg_cube_rd_req_t                    aoa_cube_rd_req,
    output logic                                cube_aoa_rd_beat_valid,
    output ctg_cube_rd_beat_t                   cube_aoa_rd_beat,
    input  logic                                dfft_cube_wb_valid,
    output logic                                dfft_cube_wb_ready,
    input  ctg_cube_wb_t                        dfft_cube_wb,
    input  logic                                out_cube_list_aw_valid,
    output logic                                out_cube_list_aw_ready,
    input  ctg_cube_list_aw_t                   out_cube_list_aw,
    input  logic                                out_cube_list_w_valid,
    output logic                                out_cube_list_w_ready,
    input  ctg_cube_list_w_t                    out_cube_list_w,
    // AXI4 MASTER
    output logic              [   AXI_ID_W-1:0] m_axi_awid,
    output logic              [ AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic              [            7:0] m_axi_awlen,
    output logic              [            2:0] m_axi_awsize,
    output logic              [            1:0] m_axi_awburst,
    output logic                                m_axi_awlock,
    output logic              [            3:0] m_axi_awcache,
    output logic              [            2:0] m_axi_awprot,
    output logic              [            3:0] m_axi_awqos,
    output logic                                m_axi_awvalid,
    input  logic                                m_axi_awready,
    output logic              [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic              [ AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                                m_axi_wlast,
    output logic                                m_axi_wvalid,
    input  logic                                m_axi_wready,
    input  logic              [   AXI_ID_W-1:0] m_axi_bid,
    input  logic              [            1:0] m_axi_bresp,
    input  logic                                m_axi_bvalid,
    output logic                                m_axi_bready,
    output logic              [   AXI_ID_W-1:0] m_axi_arid,
    output logic              [ AXI_ADDR_W-1:0] m_axi_araddr,
    output logic              [            7:0] m_axi_arlen,
    output logic              [            2:0] m_axi_arsize,
    output logic              [            1:0] m_axi_arburst,
    output logic                                m_axi_arlock,
    output logic              [            3:0] m_axi_arcache,
    output logic              [            2:0] m_axi_arprot,
    output logic              [            3:0] m_axi_arqos,
    output logic                                m_axi_arvalid,
    input  logic                                m_axi_arready,
    input  logic              [   AXI_ID_W-1:0] m_axi_rid,
    input  logic              [ AXI_DATA_W-1:0] m_axi_rdata,
    input  logic              [            1:0] m_axi_rresp,
    input  logic                                m_axi_rlast,
    input  logic                                m_axi_rvalid,
    output logic                                m_axi_rready
);

  localparam int unsigned ENTRY_W = $bits(ctg_cube_entry_t);
  localparam int unsigned AW_W = $bits(ctg_cube_aw_t);
  localparam int unsigned W_W = $bits(ctg_cube_w_t);
  localparam int unsigned TAG_W = $bits(ctg_cube_tag_t);
  localparam int unsigned BUFFER_LEVEL_W = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned CHANNEL_LEVEL_W = $clog2(CHANNEL_DEPTH + 1);
  localparam int unsigned TAG_LEVEL_W = $clog2(TAG_DEPTH + 1);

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
  logic                                                     list_aw_ready;
  logic                                                     list_w_ready;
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
  logic                                                     fe_write_idle_q;
  logic                                                     fe_backlog_q;
  logic                                                     read_dfft_ready;
  logic                                                     read_aoa_ready;

  localparam int unsigned ARB_CLIENTS = 3;
  // Grants stop early enough that the bursts granted and those still queued inside ctg_cube
  // never exceed BE_OUTSTANDING_MAX per client. A write-back record can sit in the two entries
  // of the input buffer, the two intake stages and the issue stage, two bursts each, besides
  // the address queue.
  localparam int unsigned WB_COUNT_LIMIT = BE_OUTSTANDING_MAX - CHANNEL_DEPTH - 10;
  localparam int unsigned LIST_COUNT_LIMIT = BE_OUTSTANDING_MAX - CHANNEL_DEPTH;

  logic            [    ARB_CLIENTS-1:0] arb_aw_valid;
  logic            [    ARB_CLIENTS-1:0] arb_aw_allowed;
  logic            [    ARB_CLIENTS-1:0] arb_aw_ready;
  ctg_cube_aw_t    [    ARB_CLIENTS-1:0] arb_aw;
  logic            [    ARB_CLIENTS-1:0] arb_w_valid;
  logic            [    ARB_CLIENTS-1:0] arb_w_ready;
  ctg_cube_w_t     [    ARB_CLIENTS-1:0] arb_w;
  logic                                  grant;
  // lint_off reason: the granted burst is read here for its client and tag only, and the
  // address register for everything but the tag
  /* verilator lint_off UNUSEDSIGNAL */
  ctg_cube_aw_t                          grant_aw;
  ctg_cube_aw_t                          aw_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  arb_idle;
  logic                                  aw_valid;
  logic                                  w_valid;
  ctg_cube_w_t                           w_entry;

  logic                                  wb_issue_valid;
  logic                                  wb_issue_ready;
  ctg_cube_entry_t                       wb_issue_entry;
  logic                                  wb_in_idle;
  logic                                  wb_aw_valid;
  logic                                  wb_aw_ready;
  ctg_cube_aw_t                          wb_aw_entry;
  logic                                  wb_w_valid;
  logic                                  wb_w_ready;
  ctg_cube_w_t                           wb_w_entry;
  logic                                  wb_issue_idle;
  logic            [CHANNEL_LEVEL_W-1:0] wb_aw_level;
  logic            [CHANNEL_LEVEL_W-1:0] wb_w_level;
  logic            [CHANNEL_LEVEL_W-1:0] list_aw_level;
  logic            [CHANNEL_LEVEL_W-1:0] list_w_level;

  logic                                  read_idle;
  logic            [   READ_COUNT_W-1:0] read_outstanding;
  logic            [                1:0] read_held;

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

  // ABORT COPIES
  // The abort levels are registered at the port, one copy per block they clear, so no
  // sequencer flop drives the write buffer, the intakes and the read path together. The
  // blocks act a cycle after the sequencer, in the same cycle as the back-end units.
  logic [2:0] discard_q;  // record intake, write buffer, burst issue
  logic [4:0] be_abort_q;  // write-back intake, write-back issue, read path, their input buffers

  // An ADC-domain reset raises the flush too, but complete chirps are still written then,
  // so only an abort discards.
  assign discard = seq_fe_flush && seq_fe_abort;

  for (genvar copy = 0; copy < 3; copy++) begin : g_abort_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        discard_q[copy] <= 1'b0;
      end else begin
        discard_q[copy] <= discard;
      end
    end
  end

  for (genvar copy = 0; copy < 5; copy++) begin : g_be_abort_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        be_abort_q[copy] <= 1'b0;
      end else begin
        be_abort_q[copy] <= seq_be_abort;
      end
    end
  end

  // INPUT BUFFERS
  // The record, write-back and Doppler request intakes form their ready from the stages
  // behind them, so each port first meets a two-entry buffer. Its ready and valid come from
  // flops, and the port's valid reaches only the entry flags and pointer. The write-back and
  // request buffers empty under the registered abort, which drops what the intakes behind
  // them would have dropped.
  logic                   record_in_valid;
  logic                   record_in_ready;
  ctg_record_t            record_in;
  logic             [1:0] record_in_held;
  logic                   wb_in_valid;
  logic                   wb_in_ready;
  ctg_cube_wb_t           wb_in;
  logic             [1:0] wb_in_held;
  logic                   rd_req_in_valid;
  ctg_cube_rd_req_t       rd_req_in;
  logic             [1:0] rd_req_in_held;
  logic                   record_port_ready;
  logic                   wb_port_ready;
  logic                   rd_req_port_ready;

  // The record and write-back buffers keep their state once per 64 and 80 data bits, so the
  // port's valid reaches 9 and 7 groups, three and four flop pins each.
  ctg_skid_buffer #(
      .WIDTH($bits(ctg_record_t)),
      .GROUP_BITS(64)
  ) u_record_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(bfp_cube_record_valid && active_q),
      .in_ready(record_port_ready),
      .in_data(bfp_cube_record),
      .out_valid(record_in_valid),
      .out_ready(record_in_ready),
      .out_data(record_in),
      .held(record_in_held)
  );

  assign bfp_cube_record_ready = record_port_ready && active_q;

  ctg_skid_buffer #(
      .WIDTH($bits(ctg_cube_wb_t)),
      .GROUP_BITS(80)
  ) u_wb_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .clear(be_abort_q[3]),
      .in_valid(dfft_cube_wb_valid && active_q),
      .in_ready(wb_port_ready),
      .in_data(dfft_cube_wb),
      .out_valid(wb_in_valid),
      .out_ready(wb_in_ready),
      .out_data(wb_in),
      .held(wb_in_held)
  );

  assign dfft_cube_wb_ready = wb_port_ready && active_q;

  // A request is not taken at the port over a front-end backlog, and one already taken waits
  // in the buffer until the backlog clears.
  ctg_skid_buffer #(
      .WIDTH($bits(ctg_cube_rd_req_t))
  ) u_rd_req_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .clear(be_abort_q[4]),
      .in_valid(dfft_cube_rd_req_valid && active_q && !fe_backlog_q),
      .in_ready(rd_req_port_ready),
      .in_data(dfft_cube_rd_req),
      .out_valid(rd_req_in_valid),
      .out_ready(read_dfft_ready && !fe_backlog_q),
      .out_data(rd_req_in),
      .held(rd_req_in_held)
  );

  assign dfft_cube_rd_req_ready = rd_req_port_ready && active_q && !fe_backlog_q;

  // SETTING COPIES
  // A buffer's settings hold while a frame uses the buffer, so they are registered here: the
  // sizes once per block that forms record indices, the plane bases once.
  logic          [2:0][           1:0][SLOT_W-1:0] size_slots_q;  // intake, write-back, read
  logic          [2:0][           1:0][       3:0] size_log2_chirps_q;
  logic          [1:0][AXI_ADDR_W-1:0]             mant_base_q;
  logic          [1:0][AXI_ADDR_W-1:0]             exp_base_q;
  ctg_cube_cfg_t [2:0][           1:0]             size_cfg;
  ctg_cube_cfg_t [1:0]                             base_cfg;
  ctg_cube_cfg_t [1:0]                             read_cfg;

  for (genvar copy = 0; copy < 3; copy++) begin : g_size_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        size_slots_q[copy]       <= '0;
        size_log2_chirps_q[copy] <= '0;
      end else begin
        for (int b = 0; b < 2; b++) begin
          size_slots_q[copy][b]       <= seq_cube_buffer[b].num_slots;
          size_log2_chirps_q[copy][b] <= seq_cube_buffer[b].log2_chirps;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mant_base_q <= '0;
      exp_base_q  <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        mant_base_q[b] <= seq_cube_buffer[b].mant_base[b];
        exp_base_q[b]  <= seq_cube_buffer[b].exp_base[b];
      end
    end
  end

  // Each block gets the fields it reads, and the others are zero.
  always_comb begin
    size_cfg = '0;
    base_cfg = '0;
    for (int b = 0; b < 2; b++) begin
      for (int copy = 0; copy < 3; copy++) begin
        size_cfg[copy][b].num_slots   = size_slots_q[copy][b];
        size_cfg[copy][b].log2_chirps = size_log2_chirps_q[copy][b];
      end
      base_cfg[b].mant_base[b] = mant_base_q[b];
      base_cfg[b].exp_base[b]  = exp_base_q[b];
    end
    read_cfg = size_cfg[2];
    for (int b = 0; b < 2; b++) begin
      read_cfg[b].mant_base = base_cfg[b].mant_base;
      read_cfg[b].exp_base  = base_cfg[b].exp_base;
    end
  end

  // BUFFER OWNERS
  // A frame takes its buffer at its first ramp start, long before its first chirp reaches
  // the intake, so the owners are registered once here.
  ctg_cube_owner_t [1:0] owner_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= '0;
    end else begin
      owner_q <= seq_cube_owner;
    end
  end

  // RECORD INTAKE
  ctg_cube_fe_in u_fe_in (
      .clk(clk),
      .rst_n(rst_n),
      .active(active_q),
      .discard(discard_q[0]),
      .seq_cube_buffer(size_cfg[0]),
      .seq_cube_owner(owner_q),
      .bfp_cube_chirp_valid(bfp_cube_chirp_valid),
      .bfp_cube_chirp_ready(bfp_cube_chirp_ready),
      .bfp_cube_chirp(bfp_cube_chirp),
      .bfp_cube_record_valid(record_in_valid),
      .bfp_cube_record_ready(record_in_ready),
      .bfp_cube_record(record_in),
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
      .DEPTH(BUFFER_DEPTH)
  ) u_write_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .clear(discard_q[1]),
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
      .discard(discard_q[2]),
      .seq_cube_buffer(base_cfg),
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

  // FRONT-END CHANNEL QUEUES
  // Address and data of the front end leave the issue stage through separate queues, and
  // the arbiter takes a front-end burst only while its response tag has room.
  ctg_cube_queue #(
      .WIDTH(AW_W),
      .DEPTH(CHANNEL_DEPTH)
  ) u_aw_channel (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_aw_valid),
      .in_ready(issue_aw_ready),
      .in_data(issue_aw_entry),
      .out_valid(aw_out_valid),
      .out_ready(arb_aw_ready[CLIENT_FRONT_END]),
      .out_data(aw_out_entry),
      .level(aw_level)
  );

  ctg_cube_queue #(
      .WIDTH(W_W),
      .DEPTH(CHANNEL_DEPTH)
  ) u_w_channel (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_w_valid),
      .in_ready(issue_w_ready),
      .in_data(issue_w_entry),
      .out_valid(w_out_valid),
      .out_ready(arb_w_ready[CLIENT_FRONT_END]),
      .out_data(w_out_entry),
      .level(w_level)
  );

  // DOPPLER WRITE-BACK
  // Write-back records take the front-end burst shapes through an issue stage of their own.
  ctg_cube_wb_in u_wb_in (
      .clk(clk),
      .rst_n(rst_n),
      .active(active_q),
      .seq_be_abort(be_abort_q[0]),
      .seq_cube_buffer(size_cfg[1]),
      .dfft_cube_wb_valid(wb_in_valid),
      .dfft_cube_wb_ready(wb_in_ready),
      .dfft_cube_wb(wb_in),
      .wb_issue_valid(wb_issue_valid),
      .wb_issue_ready(wb_issue_ready),
      .wb_issue_entry(wb_issue_entry),
      .wb_in_idle(wb_in_idle)
  );

  ctg_cube_issue #(
      .CLIENT(CLIENT_DOPPLER)
  ) u_wb_issue (
      .clk(clk),
      .rst_n(rst_n),
      .discard(be_abort_q[1]),
      .seq_cube_buffer(base_cfg),
      .buffer_issue_valid(wb_issue_valid),
      .buffer_issue_ready(wb_issue_ready),
      .buffer_issue_entry(wb_issue_entry),
      .issue_aw_valid(wb_aw_valid),
      .issue_aw_ready(wb_aw_ready),
      .issue_aw_entry(wb_aw_entry),
      .issue_w_valid(wb_w_valid),
      .issue_w_ready(wb_w_ready),
      .issue_w_entry(wb_w_entry),
      .issue_idle(wb_issue_idle)
  );

  ctg_cube_queue #(
      .WIDTH(AW_W),
      .DEPTH(CHANNEL_DEPTH)
  ) u_wb_aw_channel (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(wb_aw_valid),
      .in_ready(wb_aw_ready),
      .in_data(wb_aw_entry),
      .out_valid(arb_aw_valid[CLIENT_DOPPLER]),
      .out_ready(arb_aw_ready[CLIENT_DOPPLER]),
      .out_data(arb_aw[CLIENT_DOPPLER]),
      .level(wb_aw_level)
  );

  ctg_cube_queue #(
      .WIDTH(W_W),
      .DEPTH(CHANNEL_DEPTH)
  ) u_wb_w_channel (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(wb_w_valid),
      .in_ready(wb_w_ready),
      .in_data(wb_w_entry),
      .out_valid(arb_w_valid[CLIENT_DOPPLER]),
      .out_ready(arb_w_ready[CLIENT_DOPPLER]),
      .out_data(arb_w[CLIENT_DOPPLER]),
      .level(wb_w_level)
  );

  // DETECTION LIST
  ctg_cube_aw_t list_aw_entry;
  ctg_cube_w_t  list_w_entry;

  assign list_aw_entry = '{
          client: CLIENT_LIST,
          addr: out_cube_list_aw.addr,
          len: 8'(out_cube_list_aw.len),
          size: AXI_SIZE_BEAT,
          tag: '0
      };
  assign list_w_entry = '{data: out_cube_list_w.data, strb: '1, last: out_cube_list_w.last};

  ctg_cube_queue #(
      .WIDTH(AW_W),
      .DEPTH(CHANNEL_DEPTH)
  ) u_list_aw_channel (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_cube_list_aw_valid && active_q),
      .in_ready(list_aw_ready),
      .in_data(list_aw_entry),
      .out_valid(arb_aw_valid[CLIENT_LIST]),
      .out_ready(arb_aw_ready[CLIENT_LIST]),
      .out_data(arb_aw[CLIENT_LIST]),
      .level(list_aw_level)
  );

  ctg_cube_queue #(
      .WIDTH(W_W),
      .DEPTH(CHANNEL_DEPTH)
  ) u_list_w_channel (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_cube_list_w_valid && active_q),
      .in_ready(list_w_ready),
      .in_data(list_w_entry),
      .out_valid(arb_w_valid[CLIENT_LIST]),
      .out_ready(arb_w_ready[CLIENT_LIST]),
      .out_data(arb_w[CLIENT_LIST]),
      .level(list_w_level)
  );

  assign out_cube_list_aw_ready = list_aw_ready && active_q;
  assign out_cube_list_w_ready = list_w_ready && active_q;

  // WRITE ARBITER
  // Front end first, then the write-back, then the list.
  assign arb_aw_valid[CLIENT_FRONT_END] = aw_out_valid;
  assign arb_aw[CLIENT_FRONT_END] = aw_out_entry;
  assign arb_w_valid[CLIENT_FRONT_END] = w_out_valid;
  assign arb_w[CLIENT_FRONT_END] = w_out_entry;
  assign arb_aw_allowed[CLIENT_FRONT_END] = tag_push_ready;
  assign arb_aw_allowed[CLIENT_DOPPLER]   = outstanding_q[CLIENT_DOPPLER]
      < OUTSTANDING_W'(WB_COUNT_LIMIT);
  assign arb_aw_allowed[CLIENT_LIST]      = outstanding_q[CLIENT_LIST]
      < OUTSTANDING_W'(LIST_COUNT_LIMIT);

  ctg_cube_write_arb #(
      .CLIENTS(ARB_CLIENTS)
  ) u_write_arb (
      .clk(clk),
      .rst_n(rst_n),
      .client_aw_valid(arb_aw_valid),
      .client_aw_allowed(arb_aw_allowed),
      .client_aw_ready(arb_aw_ready),
      .client_aw(arb_aw),
      .client_w_valid(arb_w_valid),
      .client_w_ready(arb_w_ready),
      .client_w(arb_w),
      .grant(grant),
      .grant_aw(grant_aw),
      .arb_idle(arb_idle),
      .aw_valid(aw_valid),
      .aw_ready(m_axi_awready),
      .aw_entry(aw_entry),
      .w_valid(w_valid),
      .w_ready(m_axi_wready),
      .w_entry(w_entry)
  );

  assign m_axi_awvalid = aw_valid;
  assign m_axi_awid    = AXI_ID_W'(aw_entry.client);
  assign m_axi_awaddr  = aw_entry.addr;
  assign m_axi_awlen   = aw_entry.len;
  assign m_axi_awsize  = aw_entry.size;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'b0000;
  assign aw_take       = grant;

  assign m_axi_wvalid  = w_valid;
  assign m_axi_wdata   = w_entry.data;
  assign m_axi_wstrb   = w_entry.strb;
  assign m_axi_wlast   = w_entry.last;

  // RESPONSE TAGS
  // The front end writes with one ID, so its responses return in issue order.
  ctg_fifo_sync #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(grant && grant_aw.client == CLIENT_FRONT_END),
      .in_ready(tag_push_ready),
      .in_data(grant_aw.tag),
      .out_valid(tag_out_valid),
      .out_ready(b_take && b_front_end),
      .out_data(tag_out),
      .level(tag_level)
  );

  // WRITE RESPONSES
  // The response is registered at the port before any use, and its payload flops load in
  // every cycle so BVALID reaches one flop. BREADY stays high outside reset because the
  // counts and the tag queue take a response in every cycle. A burst counts as open from its
  // grant until its response leaves the register.
  logic                b_valid_q;
  logic [AXI_ID_W-1:0] b_id_q;
  logic [         1:0] b_resp_q;

  assign m_axi_bready = active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid && m_axi_bready;
    end
  end

  always_ff @(posedge clk) begin
    b_id_q   <= m_axi_bid;
    b_resp_q <= m_axi_bresp;
  end

  assign b_take      = b_valid_q;
  assign b_front_end = b_id_q == AXI_ID_W'(CLIENT_FRONT_END);
  assign b_error     = b_resp_q[1];

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_outstanding
    logic issued;
    logic returned;

    assign issued   = aw_take && (grant_aw.client == ctg_client_e'(c));
    assign returned = b_take && (b_id_q == AXI_ID_W'(c));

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
      axi_error_client_q <= ctg_client_e'(b_id_q[1:0]);
      axi_error_resp_q   <= ctg_axi_resp_e'(b_resp_q);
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
  // The front-end levels are registered. The back-end write levels and the read level are
  // formed from flops without a further register, so each falls in the cycle after its
  // client's first transfer is taken.
  logic wb_path_empty;
  logic list_path_empty;

  assign fe_path_empty = in_idle && (record_in_held == '0) && (buffer_level == '0) && issue_idle && (aw_level == '0)
      && (w_level == '0) && (tag_level == '0);
  assign wb_path_empty = (wb_in_held == '0) && wb_in_idle && wb_issue_idle && (wb_aw_level == '0) && (wb_w_level == '0);
  assign list_path_empty = (list_aw_level == '0) && (list_w_level == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q          <= 1'b0;
      fe_write_idle_q <= 1'b0;
    end else begin
      idle_q          <= fe_path_empty && (outstanding_q[CLIENT_FRONT_END] == '0);
      fe_write_idle_q <= fe_path_empty && (outstanding_q[CLIENT_FRONT_END] == '0);
    end
  end

  assign cube_seq_idle = idle_q;
  assign cube_seq_write_idle = {
    outstanding_q[CLIENT_ANGLE] == '0,
    list_path_empty && (outstanding_q[CLIENT_LIST] == '0),
    wb_path_empty && (outstanding_q[CLIENT_DOPPLER] == '0),
    fe_write_idle_q
  };

  // FRONT-END BACKLOG
  // No new read request is taken while the write buffer holds a backlog, because a memory
  // that serves reads first would otherwise leave the front end too little bandwidth.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_backlog_q <= 1'b0;
    end else begin
      fe_backlog_q <= buffer_level > BUFFER_LEVEL_W'(FE_BACKLOG_RECORDS);
    end
  end

  // READ PATH
  // The Doppler fetch (client 1) and the angle fetch (client 3) share it.
  ctg_cube_read u_read (
      .clk(clk),
      .rst_n(rst_n),
      .active(active_q),
      .seq_be_abort(be_abort_q[2]),
      .seq_cube_buffer(read_cfg),
      .dfft_cube_rd_req_valid(rd_req_in_valid && !fe_backlog_q),
      .dfft_cube_rd_req_ready(read_dfft_ready),
      .dfft_cube_rd_req(rd_req_in),
      .cube_dfft_rd_beat_valid(cube_dfft_rd_beat_valid),
      .cube_dfft_rd_beat(cube_dfft_rd_beat),
      .aoa_cube_rd_req_valid(aoa_cube_rd_req_valid && !fe_backlog_q),
      .aoa_cube_rd_req_ready(read_aoa_ready),
      .aoa_cube_rd_req(aoa_cube_rd_req),
      .cube_aoa_rd_beat_valid(cube_aoa_rd_beat_valid),
      .cube_aoa_rd_beat(cube_aoa_rd_beat),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .read_error(cube_seq_axi_read_error),
      .read_error_client(cube_seq_axi_read_error_client),
      .read_error_resp(cube_seq_axi_read_error_resp),
      .read_idle(read_idle),
      .read_outstanding(read_outstanding),
      .read_held(read_held)
  );

  assign aoa_cube_rd_req_ready = read_aoa_ready && !fe_backlog_q;
  assign cube_seq_read_idle    = read_idle && (rd_req_in_held == '0);
  assign m_axi_arid            = '0;
  assign m_axi_arsize          = AXI_SIZE_BEAT;
  assign m_axi_arburst         = AXI_BURST_INCR;
  assign m_axi_arlock          = 1'b0;
  assign m_axi_arcache         = AXI_CACHE_MODIFIABLE;
  assign m_axi_arprot          = 3'b000;
  assign m_axi_arqos           = 4'b0000;

  // lint_off reason: the arbiter idle and the read counts are seen by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_levels;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_levels = ^{arb_idle, read_outstanding, read_held};

endmodule
