// Proof harness of the ctg_cube write counts, write limits and write-idle levels.
module ctg_cube_counts_formal
  import ctg_pkg::*;
  import ctg_cube_pkg::*;
#(
    parameter int unsigned CHANNEL_DEPTH = 1,
    parameter int unsigned TAG_DEPTH     = 2,
    parameter bit          HELPERS       = 1,
    parameter int unsigned FILL          = 0   // cover tasks: 1 fills the write-back, 2 the list
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                seq_fe_flush,
    input logic                                seq_fe_abort,
    input ctg_cube_cfg_t     [            1:0] seq_cube_buffer,
    input ctg_cube_owner_t   [            1:0] seq_cube_owner,
    input logic                                seq_cube_drop,
    input logic              [    FRAME_W-1:0] seq_cube_drop_frame,
    input logic              [      GEN_W-1:0] seq_cube_drop_gen,
    input logic              [      GEN_W-1:0] seq_cube_committed,
    input logic                                seq_be_abort,
    input logic                                bfp_cube_chirp_valid,
    input ctg_chirp_t                          bfp_cube_chirp,
    input logic                                bfp_cube_record_valid,
    input ctg_record_t                         bfp_cube_record,
    input logic                                dfft_cube_wb_valid,
    input ctg_cube_wb_t                        dfft_cube_wb,
    input logic                                out_cube_list_aw_valid,
    input ctg_cube_list_aw_t                   out_cube_list_aw,
    input logic                                out_cube_list_w_valid,
    input ctg_cube_list_w_t                    out_cube_list_w,
    input logic                                m_axi_awready,
    input logic                                m_axi_wready,
    input logic              [   AXI_ID_W-1:0] m_axi_bid,
    input logic              [            1:0] m_axi_bresp,
    input logic                                m_axi_bvalid
);

  localparam int unsigned OPEN_MAX = 64;
  localparam int unsigned WRITE_CLIENTS = 3;

  logic                                 dfft_cube_wb_ready;
  logic                                 out_cube_list_aw_ready;
  logic                                 out_cube_list_w_ready;
  logic              [NUM_CLIENTS-1:0]  cube_seq_write_idle;
  logic              [ AXI_ID_W-1:0]    m_axi_awid;
  logic                                 m_axi_awvalid;
  logic                                 m_axi_bready;

  // Outputs the properties do not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 bfp_cube_chirp_ready;
  logic                                 bfp_cube_record_ready;
  logic                                 cube_seq_chirp_done;
  logic                                 cube_seq_chirp_drop;
  ctg_chirp_t                           cube_seq_chirp;
  logic                                 cube_seq_frame_done;
  logic              [  FRAME_W-1:0]    cube_seq_frame;
  logic                                 cube_seq_idle;
  logic                                 cube_seq_axi_error;
  ctg_client_e                          cube_seq_axi_error_client;
  ctg_axi_resp_e                        cube_seq_axi_error_resp;
  logic                                 cube_seq_axi_error_buffer;
  logic                                 cube_seq_read_idle;
  logic                                 cube_seq_axi_read_error;
  ctg_client_e                          cube_seq_axi_read_error_client;
  ctg_axi_resp_e                        cube_seq_axi_read_error_resp;
  logic                                 dfft_cube_rd_req_ready;
  logic                                 cube_dfft_rd_beat_valid;
  ctg_cube_rd_beat_t                    cube_dfft_rd_beat;
  logic                                 aoa_cube_rd_req_ready;
  logic                                 cube_aoa_rd_beat_valid;
  ctg_cube_rd_beat_t                    cube_aoa_rd_beat;
  logic              [AXI_ADDR_W-1:0]   m_axi_awaddr;
  logic              [           7:0]   m_axi_awlen;
  logic              [           2:0]   m_axi_awsize;
  logic              [           1:0]   m_axi_awburst;
  logic                                 m_axi_awlock;
  logic              [           3:0]   m_axi_awcache;
  logic              [           2:0]   m_axi_awprot;
  logic              [           3:0]   m_axi_awqos;
  logic              [AXI_DATA_W-1:0]   m_axi_wdata;
  logic              [AXI_STRB_W-1:0]   m_axi_wstrb;
  logic                                 m_axi_wlast;
  logic                                 m_axi_wvalid;
  logic              [  AXI_ID_W-1:0]   m_axi_arid;
  logic              [AXI_ADDR_W-1:0]   m_axi_araddr;
  logic              [           7:0]   m_axi_arlen;
  logic              [           2:0]   m_axi_arsize;
  logic              [           1:0]   m_axi_arburst;
  logic                                 m_axi_arlock;
  logic              [           3:0]   m_axi_arcache;
  logic              [           2:0]   m_axi_arprot;
  logic              [           3:0]   m_axi_arqos;
  logic                                 m_axi_arvalid;
  logic                                 m_axi_rready;
  /* verilator lint_on UNUSEDSIGNAL */

  // The read path shares no state with the write counts, so its requests and beats stay off.
  ctg_cube #(
      .BUFFER_DEPTH (2),
      .CHANNEL_DEPTH(CHANNEL_DEPTH),
      .TAG_DEPTH    (TAG_DEPTH)
  ) u_dut (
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
      .bfp_cube_chirp_valid(bfp_cube_chirp_valid),
      .bfp_cube_chirp_ready(bfp_cube_chirp_ready),
      .bfp_cube_chirp(bfp_cube_chirp),
      .bfp_cube_record_valid(bfp_cube_record_valid),
      .bfp_cube_record_ready(bfp_cube_record_ready),
      .bfp_cube_record(bfp_cube_record),
      .dfft_cube_rd_req_valid(1'b0),
      .dfft_cube_rd_req_ready(dfft_cube_rd_req_ready),
      .dfft_cube_rd_req('0),
      .cube_dfft_rd_beat_valid(cube_dfft_rd_beat_valid),
      .cube_dfft_rd_beat(cube_dfft_rd_beat),
      .aoa_cube_rd_req_valid(1'b0),
      .aoa_cube_rd_req_ready(aoa_cube_rd_req_ready),
      .aoa_cube_rd_req('0),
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
      .m_axi_arready(1'b0),
      .m_axi_rid('0),
      .m_axi_rdata('0),
      .m_axi_rresp('0),
      .m_axi_rlast(1'b0),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready)
  );

  // RESET IN THE FIRST CYCLE
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // SLAVE
  // The slave answers a write ID only while it holds one of its addresses unanswered.
  logic                                   aw_take;
  logic                                   b_take;
  logic [WRITE_CLIENTS-1:0][7:0]          slave_open_q;

  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign b_take  = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slave_open_q <= '0;
    end else begin
      for (int c = 0; c < WRITE_CLIENTS; c++) begin
        slave_open_q[c] <= slave_open_q[c] + 8'(aw_take && m_axi_awid == AXI_ID_W'(c))
            - 8'(b_take && m_axi_bid == AXI_ID_W'(c));
      end
    end
  end

  always_comb begin
    if (m_axi_bvalid) begin
      assume (m_axi_bid < AXI_ID_W'(WRITE_CLIENTS));
      assume (slave_open_q[m_axi_bid[1:0]] != '0);
    end
  end

  // STEADY FILL
  // The cover tasks reach the limits within a bounded depth by filling one client at full
  // rate, with the front end and the abort off, both write channels always ready and every
  // response held back, so the counts only rise. The other inputs are held at zero, which
  // leaves the solver a single run to find.
  if (FILL != 0) begin : g_fill
    always_comb begin
      assume (!bfp_cube_chirp_valid && !bfp_cube_record_valid && !seq_be_abort);
      assume (!seq_fe_flush && !seq_fe_abort && !seq_cube_drop && seq_cube_buffer == '0);
      assume (seq_cube_drop_frame == '0 && seq_cube_drop_gen == '0 && seq_cube_committed == '0);
      assume (seq_cube_owner == '0);
      assume (bfp_cube_chirp == '0 && bfp_cube_record == '0 && dfft_cube_wb == '0);
      assume (m_axi_bid == '0 && m_axi_bresp == '0);
      assume (out_cube_list_aw.addr == '0 && out_cube_list_w.data == '0);
      assume (m_axi_awready && m_axi_wready && !m_axi_bvalid);
      if (FILL == 1) begin
        assume (dfft_cube_wb_valid && !out_cube_list_aw_valid && !out_cube_list_w_valid);
      end else begin
        assume (!dfft_cube_wb_valid && out_cube_list_aw_valid && out_cube_list_w_valid);
        assume (out_cube_list_aw.len == '0 && out_cube_list_w.last);
      end
    end
  end

  // BACK-END CLIENTS
  // As in the cube checker, a write-back record is two bursts and a list address one, each
  // open from its handshake at the port to its response. Records taken around an abort can
  // be dropped inside the unit, so the write-back count is exact only from the first
  // write-idle cycle after the abort and its registered copy have fallen. A record taken in
  // the cycle after the abort falls is still dropped, so the write-idle level need not fall
  // behind it.
  logic       wb_take;
  logic       list_take;
  logic       list_beat_take;
  logic       wb_answer;
  logic       list_answer;
  logic [7:0] wb_open_q;
  logic [7:0] list_open_q;
  logic       wb_exact_q;
  logic       abort_q;
  logic       wb_take_q;
  logic       list_take_q;

  assign wb_take        = dfft_cube_wb_valid && dfft_cube_wb_ready;
  assign list_take      = out_cube_list_aw_valid && out_cube_list_aw_ready;
  assign list_beat_take = out_cube_list_w_valid && out_cube_list_w_ready;
  assign wb_answer      = b_take && m_axi_bid == AXI_ID_W'(CLIENT_DOPPLER);
  assign list_answer    = b_take && m_axi_bid == AXI_ID_W'(CLIENT_LIST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_open_q   <= '0;
      list_open_q <= '0;
      wb_exact_q  <= 1'b1;
      abort_q     <= 1'b0;
      wb_take_q   <= 1'b0;
      list_take_q <= 1'b0;
    end else begin
      list_open_q <= list_open_q + 8'(list_take) - 8'(list_answer);
      if (cube_seq_write_idle[CLIENT_DOPPLER]) begin
        wb_open_q <= 8'(wb_take) << 1;
      end else begin
        wb_open_q <= wb_open_q + (8'(wb_take) << 1) - 8'(wb_answer);
      end
      if (seq_be_abort || abort_q) begin
        wb_exact_q <= 1'b0;
      end else if (cube_seq_write_idle[CLIENT_DOPPLER]) begin
        wb_exact_q <= 1'b1;
      end
      abort_q     <= seq_be_abort;
      wb_take_q   <= wb_take && !abort_q;
      list_take_q <= list_take || list_beat_take;
    end
  end

  // PROPERTIES
  // The counts are those of ctg_cube, indexed by client. The names are those of the
  // concurrent assertions in ctg_cube_checker.
  logic [NUM_CLIENTS-1:0][OUTSTANDING_W-1:0] outstanding;
  logic [NUM_CLIENTS-1:0]                    granted_limit;
  logic [WRITE_CLIENTS-1:0]                  idle_nothing_at_slave;

  assign outstanding = u_dut.outstanding_q;

  always_comb begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      granted_limit[c] = outstanding[c] <= OUTSTANDING_W'(OPEN_MAX);
    end
    for (int c = 0; c < WRITE_CLIENTS; c++) begin
      idle_nothing_at_slave[c] = !cube_seq_write_idle[c] || slave_open_q[c] == '0;
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      a_granted_limit : assert (granted_limit == '1);
      a_response_expected : assert (!b_take || outstanding[m_axi_bid[1:0]] != '0);
      a_list_open_limit : assert (list_open_q <= 8'(OPEN_MAX));
      a_list_stop_at_limit : assert (list_open_q < 8'(OPEN_MAX) || !list_take);
      a_wb_open_limit : assert (!wb_exact_q || wb_open_q <= 8'(OPEN_MAX));
      a_wb_stop_at_limit : assert (!wb_exact_q || wb_open_q <= 8'(OPEN_MAX - 2) || !wb_take);
      a_idle_nothing_at_slave : assert (idle_nothing_at_slave == '1);
      a_wb_idle_nothing_open : assert (!wb_exact_q || !cube_seq_write_idle[CLIENT_DOPPLER]
          || wb_open_q == '0);
      a_list_idle_nothing_open : assert (!cube_seq_write_idle[CLIENT_LIST] || list_open_q == '0);
      a_angle_write_idle : assert (cube_seq_write_idle[CLIENT_ANGLE]);
      a_wb_idle_falls : assert (!wb_take_q || !cube_seq_write_idle[CLIENT_DOPPLER]);
      a_list_idle_falls : assert (!list_take_q || !cube_seq_write_idle[CLIENT_LIST]);
    end
  end

  // HELPERS
  // Induction starts from any state, so these tie the harness counts to the unit's own
  // queues, stages and counts. Each holds from reset.
  localparam int unsigned AW_W = $bits(ctg_cube_aw_t);
  localparam int unsigned AW_GROUPS = (AW_W + 47) / 48;
  localparam int unsigned PTR_W = (CHANNEL_DEPTH > 1) ? $clog2(CHANNEL_DEPTH) : 1;

  typedef logic [9:0] count_t;  // wide enough that no sum below wraps

  function automatic count_t queued(input logic [PTR_W-1:0] write_pointer,
                                    input logic [PTR_W-1:0] read_pointer);
    return count_t'((CHANNEL_DEPTH + int'(write_pointer) - int'(read_pointer)) % CHANNEL_DEPTH);
  endfunction

  function automatic logic entry_live(input int entry, input logic [PTR_W-1:0] read_pointer,
                                      input count_t level);
    return count_t'((CHANNEL_DEPTH + entry - int'(read_pointer)) % CHANNEL_DEPTH) < level;
  endfunction

  logic   [1:0]                  aw_held;
  logic   [1:0][AW_W-1:0]        aw_buffered;
  count_t [NUM_CLIENTS-1:0]      aw_buffer_count;
  count_t [NUM_CLIENTS-1:0]      response_count;
  count_t                        wb_held;
  count_t                        wb_in_stages;
  count_t                        wb_issue_left;
  count_t                        wb_path;
  count_t                        fe_level;
  count_t                        wb_level;
  count_t                        list_level;
  logic                          fe_entries_own;
  logic                          wb_entries_own;
  logic                          list_entries_own;
  logic                          aw_groups_equal;

  assign aw_held     = u_dut.u_write_arb.aw_held;
  assign aw_buffered = u_dut.u_write_arb.u_aw_buffer.entry_q;
  assign fe_level    = count_t'(u_dut.aw_level);
  assign wb_level    = count_t'(u_dut.wb_aw_level);
  assign list_level  = count_t'(u_dut.list_aw_level);

  always_comb begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      aw_buffer_count[c] = count_t'(aw_held[0] && aw_buffered[0][AW_W-1-:2] == 2'(c))
          + count_t'(aw_held[1] && aw_buffered[1][AW_W-1-:2] == 2'(c));
      response_count[c] = count_t'(u_dut.b_valid_q && u_dut.b_id_q == AXI_ID_W'(c));
    end
    wb_held = count_t'(u_dut.wb_in_held[0]) + count_t'(u_dut.wb_in_held[1]);
    wb_in_stages = count_t'(u_dut.u_wb_in.s1_valid_q) + count_t'(u_dut.u_wb_in.s2_valid_q);
    wb_issue_left = u_dut.u_wb_issue.record_valid_q ? 10'd2 - count_t'(u_dut.u_wb_issue.aw_step_q)
        : '0;
    wb_path = 10'd2 * wb_held + 10'd2 * wb_in_stages + wb_issue_left + wb_level;

    fe_entries_own = 1'b1;
    wb_entries_own = 1'b1;
    list_entries_own = 1'b1;
    for (int entry = 0; entry < CHANNEL_DEPTH; entry++) begin
      if (entry_live(entry, u_dut.u_aw_channel.rd_ptr_q, fe_level)
          && u_dut.u_aw_channel.entry_q[entry][AW_W-1-:2] != 2'(CLIENT_FRONT_END)) begin
        fe_entries_own = 1'b0;
      end
      if (entry_live(entry, u_dut.u_wb_aw_channel.rd_ptr_q, wb_level)
          && u_dut.u_wb_aw_channel.entry_q[entry][AW_W-1-:2] != 2'(CLIENT_DOPPLER)) begin
        wb_entries_own = 1'b0;
      end
      if (entry_live(entry, u_dut.u_list_aw_channel.rd_ptr_q, list_level)
          && u_dut.u_list_aw_channel.entry_q[entry][AW_W-1-:2] != 2'(CLIENT_LIST)) begin
        list_entries_own = 1'b0;
      end
    end

    aw_groups_equal = 1'b1;
    for (int g = 1; g < AW_GROUPS; g++) begin
      if (u_dut.u_write_arb.u_aw_buffer.full_q[g] != u_dut.u_write_arb.u_aw_buffer.full_q[0]
          || u_dut.u_write_arb.u_aw_buffer.write_q[g] != u_dut.u_write_arb.u_aw_buffer.write_q[0]
          || u_dut.u_write_arb.u_aw_buffer.read_q[g] != u_dut.u_write_arb.u_aw_buffer.read_q[0]) begin
        aw_groups_equal = 1'b0;
      end
    end
  end

  if (HELPERS) begin : g_helpers
    always_comb begin
      if (started_q && rst_n) begin
        h_counts_at_slave : assert (
            count_t'(outstanding[CLIENT_FRONT_END]) == count_t'(slave_open_q[CLIENT_FRONT_END])
                + aw_buffer_count[CLIENT_FRONT_END] + response_count[CLIENT_FRONT_END]
            && count_t'(outstanding[CLIENT_DOPPLER]) == count_t'(slave_open_q[CLIENT_DOPPLER])
                + aw_buffer_count[CLIENT_DOPPLER] + response_count[CLIENT_DOPPLER]
            && count_t'(outstanding[CLIENT_LIST]) == count_t'(slave_open_q[CLIENT_LIST])
                + aw_buffer_count[CLIENT_LIST] + response_count[CLIENT_LIST]
            && aw_buffer_count[CLIENT_ANGLE] == '0 && response_count[CLIENT_ANGLE] == '0
            && (!u_dut.b_valid_q || u_dut.b_id_q < AXI_ID_W'(WRITE_CLIENTS)));
        h_aw_buffer : assert (aw_groups_equal && (!u_dut.u_write_arb.u_aw_buffer.full_q[0]
            || u_dut.u_write_arb.u_aw_buffer.write_q[0] == u_dut.u_write_arb.u_aw_buffer.read_q[0]));
        h_queues : assert (fe_level <= count_t'(CHANNEL_DEPTH) && wb_level <= count_t'(CHANNEL_DEPTH)
            && list_level <= count_t'(CHANNEL_DEPTH)
            && (CHANNEL_DEPTH == 1 || (
                queued(u_dut.u_aw_channel.wr_ptr_q, u_dut.u_aw_channel.rd_ptr_q)
                    == fe_level % count_t'(CHANNEL_DEPTH)
                && queued(u_dut.u_wb_aw_channel.wr_ptr_q, u_dut.u_wb_aw_channel.rd_ptr_q)
                    == wb_level % count_t'(CHANNEL_DEPTH)
                && queued(u_dut.u_list_aw_channel.wr_ptr_q, u_dut.u_list_aw_channel.rd_ptr_q)
                    == list_level % count_t'(CHANNEL_DEPTH)))
            && (CHANNEL_DEPTH > 1 || (u_dut.u_aw_channel.wr_ptr_q == '0
                && u_dut.u_aw_channel.rd_ptr_q == '0 && u_dut.u_wb_aw_channel.wr_ptr_q == '0
                && u_dut.u_wb_aw_channel.rd_ptr_q == '0 && u_dut.u_list_aw_channel.wr_ptr_q == '0
                && u_dut.u_list_aw_channel.rd_ptr_q == '0)));
        h_data_queues : assert (u_dut.w_level <= CHANNEL_DEPTH && u_dut.wb_w_level <= CHANNEL_DEPTH
            && u_dut.list_w_level <= CHANNEL_DEPTH
            && (CHANNEL_DEPTH == 1 || (
                queued(u_dut.u_w_channel.wr_ptr_q, u_dut.u_w_channel.rd_ptr_q)
                    == count_t'(u_dut.w_level) % count_t'(CHANNEL_DEPTH)
                && queued(u_dut.u_wb_w_channel.wr_ptr_q, u_dut.u_wb_w_channel.rd_ptr_q)
                    == count_t'(u_dut.wb_w_level) % count_t'(CHANNEL_DEPTH)
                && queued(u_dut.u_list_w_channel.wr_ptr_q, u_dut.u_list_w_channel.rd_ptr_q)
                    == count_t'(u_dut.list_w_level) % count_t'(CHANNEL_DEPTH))));
        h_queue_clients : assert (fe_entries_own && wb_entries_own && list_entries_own);
        h_wb_stages : assert (u_dut.u_wb_issue.aw_step_q <= 2'd2
            && (!u_dut.u_wb_buffer.full_q[0] || u_dut.u_wb_buffer.write_q[0] == u_dut.u_wb_buffer.read_q[0]));
        h_abort_copies : assert (u_dut.be_abort_q == {5{abort_q}});
        h_grant_limits : assert (
            outstanding[CLIENT_DOPPLER] <= OUTSTANDING_W'(u_dut.WB_COUNT_LIMIT)
            && outstanding[CLIENT_LIST] <= OUTSTANDING_W'(u_dut.LIST_COUNT_LIMIT)
            && outstanding[CLIENT_FRONT_END] <= OUTSTANDING_W'(u_dut.tag_level)
            && u_dut.tag_level <= TAG_DEPTH);
        h_wb_open : assert (!wb_exact_q
            || count_t'(wb_open_q) + response_count[CLIENT_DOPPLER]
                == wb_path + count_t'(outstanding[CLIENT_DOPPLER]));
        h_list_open : assert (count_t'(list_open_q) + response_count[CLIENT_LIST]
            == list_level + count_t'(outstanding[CLIENT_LIST]));
      end
    end
  end

  // REACHABILITY
  // In the steady fill at the built queue depth the write-back stops two bursts short of 64,
  // because its data queue cannot hold the beats of every record whose bursts wait
  // ungranted. Its cover is a record refused there.
  if (FILL != 2) begin : g_cover_write_back
    always_comb begin
      if (started_q && rst_n) begin
        c_wb_refused_near_limit : cover (wb_exact_q && wb_open_q == 8'(OPEN_MAX - 2)
            && dfft_cube_wb_valid && !dfft_cube_wb_ready);
      end
    end
  end

  if (FILL != 1) begin : g_cover_list
    always_comb begin
      if (started_q && rst_n) begin
        c_list_open_at_limit : cover (list_open_q == 8'(OPEN_MAX));
      end
    end
  end

endmodule
