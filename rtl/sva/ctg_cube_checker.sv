// Checker bound to ctg_cube.
module ctg_cube_checker
  import ctg_pkg::*;
  import ctg_cube_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input ctg_cube_owner_t [1:0] seq_cube_owner,
    input logic seq_cube_drop,
    input logic [FRAME_W-1:0] seq_cube_drop_frame,
    input logic [GEN_W-1:0] seq_cube_drop_gen,
    input logic [GEN_W-1:0] seq_cube_committed,
    input logic [FRAME_W-1:0] chirp_frame,  // chirp whose records are taken
    input logic [GEN_W-1:0] chirp_gen,
    input logic in_buffer_valid,
    input logic in_buffer_ready,
    input logic in_buffer_buffer,
    input logic bfp_cube_chirp_valid,
    input logic bfp_cube_chirp_ready,
    input ctg_chirp_t bfp_cube_chirp,
    input logic bfp_cube_record_valid,
    input logic bfp_cube_record_ready,
    input ctg_record_t bfp_cube_record,
    input logic [AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic tag_out_valid,
    input logic [NUM_CLIENTS-1:0][OUTSTANDING_W-1:0] outstanding_q,
    input logic [READ_COUNT_W-1:0] read_outstanding,
    input logic [1:0] read_held,
    input logic grant,
    input ctg_client_e grant_client,
    input logic [2:0] arb_aw_valid,
    input logic [2:0] arb_aw_allowed,
    input logic dfft_cube_rd_req_valid,
    input logic dfft_cube_rd_req_ready,
    input ctg_cube_rd_req_t dfft_cube_rd_req,
    input logic dfft_cube_wb_valid,
    input logic dfft_cube_wb_ready,
    input ctg_cube_wb_t dfft_cube_wb,
    input logic out_cube_list_aw_valid,
    input logic out_cube_list_aw_ready,
    input ctg_cube_list_aw_t out_cube_list_aw,
    input logic out_cube_list_w_valid,
    input logic out_cube_list_w_ready,
    input ctg_cube_list_w_t out_cube_list_w,
    input logic aoa_cube_rd_req_valid,
    input logic aoa_cube_rd_req_ready,
    input logic seq_be_abort,
    input logic [$clog2(BUFFER_RECORDS + 1)-1:0] buffer_level,
    input logic [NUM_CLIENTS-1:0] cube_seq_write_idle
);

  localparam int unsigned AW_PAYLOAD_W = AXI_ID_W + AXI_ADDR_W + 8 + 3;
  localparam int unsigned W_PAYLOAD_W = AXI_DATA_W + AXI_STRB_W + 1;

  logic              b_take;
  logic              record_take;
  logic [PAIR_W-1:0] pair_expected_q;
  logic              release_q;

  // CHANNEL RULES
  ctg_handshake_checker #(
      .WIDTH($bits(ctg_chirp_t))
  ) u_chirp_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(bfp_cube_chirp_valid),
      .ready(bfp_cube_chirp_ready),
      .data (bfp_cube_chirp)
  );

  ctg_handshake_checker #(
      .WIDTH($bits(ctg_record_t))
  ) u_record_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(bfp_cube_record_valid),
      .ready(bfp_cube_record_ready),
      .data (bfp_cube_record)
  );

  ctg_handshake_checker #(
      .WIDTH(AW_PAYLOAD_W)
  ) u_aw_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_awvalid),
      .ready(m_axi_awready),
      .data ({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize})
  );

  ctg_handshake_checker #(
      .WIDTH(W_PAYLOAD_W)
  ) u_w_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_wvalid),
      .ready(m_axi_wready),
      .data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  ctg_handshake_checker #(
      .WIDTH(AXI_ADDR_W + 8)
  ) u_ar_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .data ({m_axi_araddr, m_axi_arlen})
  );

  ctg_handshake_checker #(
      .WIDTH($bits(ctg_cube_rd_req_t))
  ) u_read_request_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dfft_cube_rd_req_valid),
      .ready(dfft_cube_rd_req_ready),
      .data (dfft_cube_rd_req)
  );

  ctg_handshake_checker #(
      .WIDTH($bits(ctg_cube_wb_t))
  ) u_write_back_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dfft_cube_wb_valid),
      .ready(dfft_cube_wb_ready),
      .data (dfft_cube_wb)
  );

  ctg_handshake_checker #(
      .WIDTH($bits(ctg_cube_list_aw_t))
  ) u_list_aw_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_cube_list_aw_valid),
      .ready(out_cube_list_aw_ready),
      .data (out_cube_list_aw)
  );

  ctg_handshake_checker #(
      .WIDTH($bits(ctg_cube_list_w_t))
  ) u_list_w_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_cube_list_w_valid),
      .ready(out_cube_list_w_ready),
      .data (out_cube_list_w)
  );

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  // RESET RULES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b1;
    end else begin
      release_q <= 1'b0;
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n || release_q
      |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !bfp_cube_chirp_ready
          && !bfp_cube_record_ready && !m_axi_bready)
  else $error("port active in reset or in the cycle after release");

  // ABORT
  // The unit registers the abort, so a request or record first offered in the cycle after
  // the abort falls would still be dropped. The back-end units are halted then.
  logic       abort_q;
  logic [2:0] offers;
  logic [2:0] offers_q;

  assign offers = {dfft_cube_rd_req_valid, aoa_cube_rd_req_valid, dfft_cube_wb_valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q  <= 1'b0;
      offers_q <= '0;
    end else begin
      abort_q  <= seq_be_abort;
      offers_q <= offers;
    end
  end

  a_no_offer_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_q && !seq_be_abort |-> (offers & ~offers_q) == '0)
  else $error("request or record offered in the cycle after the abort fell");

  // BURST SHAPE
  logic        cube_client;
  logic [12:0] list_end;

  assign cube_client = m_axi_awid != AXI_ID_W'(CLIENT_LIST);
  assign list_end = 13'(m_axi_awaddr[11:0]) + ((13'(m_axi_awlen) + 13'd1) << 5);

  a_record_burst_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && cube_client && m_axi_awlen != 8'd0 |-> m_axi_awlen == AXI_LEN_RECORD
        && m_axi_awsize == AXI_SIZE_BEAT && m_axi_awaddr[RECORD_SHIFT-1:0] == '0)
  else $error("record burst not a 64-byte aligned pair of beats");

  a_single_byte :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && cube_client && m_axi_awlen == 8'd0 |-> m_axi_awsize == AXI_SIZE_BYTE)
  else $error("single write is not a byte write");

  a_list_burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !cube_client |-> m_axi_awsize == AXI_SIZE_BEAT
        && m_axi_awlen < 8'(BURST_BEATS_MAX) && m_axi_awaddr[4:0] == '0 && list_end <= 13'd4096)
  else $error("list burst longer than eight beats, unaligned or across 4 KB");

  a_write_client_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awid <= AXI_ID_W'(CLIENT_LIST))
  else $error("write from an unknown client");

  a_strobe_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> m_axi_wstrb == '1 || $onehot(
      m_axi_wstrb
  ))
  else $error("write strobe neither full nor one byte");

  // READS
  logic [12:0] read_end;

  assign read_end = 13'(m_axi_araddr[11:0]) + ((13'(m_axi_arlen) + 13'd1) << 5);

  a_read_burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arlen < 8'(BURST_BEATS_MAX) && m_axi_araddr[4:0] == '0
        && read_end <= 13'd4096)
  else $error("read burst longer than eight beats, unaligned or across 4 KB");

  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_outstanding <= READ_COUNT_W'(READ_OUTSTANDING_MAX))
  else $error("more than the allowed reads outstanding");

  a_read_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && m_axi_rready |-> read_outstanding != '0)
  else $error("read data without an outstanding read");

  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) !release_q |-> m_axi_rready)
  else $error("read data not taken");

  // READS AT THE SLAVE
  // Bursts are counted from their address handshake to their last beat by their lengths
  // alone, so the count does not rest on RLAST or on the read path's own counter.
  localparam int unsigned LENGTH_DEPTH = 32;
  localparam int unsigned LENGTH_PTR_W = $clog2(LENGTH_DEPTH);
  localparam int unsigned SLAVE_COUNT_W = LENGTH_PTR_W + 1;

  logic                          ar_take;
  logic                          r_take;
  logic                          r_burst_end;
  logic [ LENGTH_DEPTH-1:0][7:0] length_q;  // beats minus one, by handshake order
  logic [ LENGTH_PTR_W-1:0]      length_write_q;
  logic [ LENGTH_PTR_W-1:0]      length_read_q;
  logic [              7:0]      beat_count_q;
  logic [SLAVE_COUNT_W-1:0]      slave_reads_q;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign r_burst_end = r_take && slave_reads_q != '0 && beat_count_q == length_q[length_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_write_q <= '0;
      length_read_q  <= '0;
      beat_count_q   <= '0;
      slave_reads_q  <= '0;
    end else begin
      if (ar_take) begin
        length_write_q <= length_write_q + 1'b1;
      end
      if (r_burst_end) begin
        length_read_q <= length_read_q + 1'b1;
        beat_count_q  <= '0;
      end else if (r_take) begin
        beat_count_q <= beat_count_q + 1'b1;
      end
      if (ar_take != r_burst_end) begin
        slave_reads_q <= ar_take ? slave_reads_q + 1'b1 : slave_reads_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      length_q[length_write_q] <= m_axi_arlen;
    end
  end

  a_slave_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    slave_reads_q <= SLAVE_COUNT_W'(READ_OUTSTANDING_MAX))
  else $error("more than the allowed reads at the slave");

  // The read path also counts the bursts in its address buffer and a last beat still in its
  // port register.
  a_slave_reads_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    SLAVE_COUNT_W'(read_outstanding) == slave_reads_q + SLAVE_COUNT_W'(read_held))
  else $error("read count differs from the bursts at the slave and in the read path");

  // The ended burst leaves the count a cycle after its last beat, and the burst that takes
  // its place is in the address buffer a cycle later.
  c_read_slot_handed_on :
  cover property (@(posedge clk) disable iff (!rst_n)
    r_burst_end && read_outstanding == READ_COUNT_W'(READ_OUTSTANDING_MAX)
        ##2 read_outstanding == READ_COUNT_W'(READ_OUTSTANDING_MAX) && m_axi_arvalid);

  // WRITE PRIORITY
  // Front end, then write-back, then list, decided burst by burst.
  logic [2:0] eligible;

  assign eligible = arb_aw_valid & arb_aw_allowed;

  a_priority :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant |-> (grant_client == CLIENT_FRONT_END && eligible[0])
        || (grant_client == CLIENT_DOPPLER && eligible[1] && !eligible[0])
        || (grant_client == CLIENT_LIST && eligible[2] && eligible[1:0] == '0))
  else $error("write burst granted out of priority");

  // RESPONSES
  assign b_take = m_axi_bvalid && m_axi_bready;

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_take |-> outstanding_q[m_axi_bid[1:0]] != '0 && m_axi_bid < AXI_ID_W'(NUM_CLIENTS))
  else $error("write response without an outstanding burst");

  // WRITE BURST LIMIT
  // A back-end write client has at most 64 bursts accepted at its port and not yet answered
  // at B, a write-back record being two bursts and a list address one, and nothing more is
  // accepted at that count. Records taken around an abort can be dropped inside the unit,
  // so the write-back count is checked only from the client's first write-idle cycle after
  // both the abort and its registered copy have fallen, which sets it to its exact value
  // again. A record taken in the cycle after the abort falls is still dropped.
  localparam int unsigned OPEN_MAX = 64;
  localparam int unsigned WRITE_CLIENTS = 3;

  logic                          wb_take;
  logic                          list_take;
  logic                          list_beat_take;
  logic                          wb_answer;
  logic                          list_answer;
  logic [              7:0]      wb_open_q;
  logic [              7:0]      list_open_q;
  logic                          wb_exact_q;
  logic [WRITE_CLIENTS-1:0][7:0] slave_open_q;  // by write ID, from AW to B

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
    end
  end

  // A response without an open burst is flagged by a_response_expected, and the count
  // stays at zero then rather than wrapping.
  for (genvar c = 0; c < WRITE_CLIENTS; c++) begin : g_slave_open
    logic issued;
    logic answered;

    assign issued   = m_axi_awvalid && m_axi_awready && m_axi_awid == AXI_ID_W'(c);
    assign answered = b_take && m_axi_bid == AXI_ID_W'(c) && slave_open_q[c] != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slave_open_q[c] <= '0;
      end else if (issued != answered) begin
        slave_open_q[c] <= issued ? slave_open_q[c] + 1'b1 : slave_open_q[c] - 1'b1;
      end
    end

    a_idle_nothing_at_slave :
    assert property (@(posedge clk) disable iff (!rst_n)
        cube_seq_write_idle[c] |-> slave_open_q[c] == '0)
    else $error("write-idle level high with a burst of its client unanswered at the slave");
  end

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_granted_limit
    a_granted_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        outstanding_q[c] <= OUTSTANDING_W'(OPEN_MAX))
    else $error("more than 64 write bursts of one client granted and not answered");
  end

  a_list_open_limit :
  assert property (@(posedge clk) disable iff (!rst_n) list_open_q <= 8'(OPEN_MAX))
  else $error("more than 64 list bursts accepted and not answered");

  a_list_stop_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n) list_open_q >= 8'(OPEN_MAX) |-> !list_take)
  else $error("list burst accepted with 64 open");

  a_wb_open_limit :
  assert property (@(posedge clk) disable iff (!rst_n) wb_exact_q |-> wb_open_q <= 8'(OPEN_MAX))
  else $error("more than 64 write-back bursts accepted and not answered");

  a_wb_stop_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_exact_q && wb_open_q > 8'(OPEN_MAX - 2) |-> !wb_take)
  else $error("write-back record accepted with more than 62 bursts open");

  // WRITE-IDLE LEVELS
  a_wb_idle_nothing_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_exact_q && cube_seq_write_idle[CLIENT_DOPPLER] |-> wb_open_q == '0)
  else $error("write-back idle with a burst taken and not answered");

  a_list_idle_nothing_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      cube_seq_write_idle[CLIENT_LIST] |-> list_open_q == '0)
  else $error("list idle with a burst taken and not answered");

  a_wb_idle_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_take && !abort_q |=> !cube_seq_write_idle[CLIENT_DOPPLER])
  else $error("write-back idle in the cycle after a record was taken");

  a_list_idle_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_take || list_beat_take |=> !cube_seq_write_idle[CLIENT_LIST])
  else $error("list idle in the cycle after an address or beat was taken");

  // No client writes with the angle ID in this release.
  a_angle_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cube_seq_write_idle[CLIENT_ANGLE])
  else $error("angle write-idle level low");

  c_wb_open_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) wb_exact_q && wb_open_q == 8'(OPEN_MAX));

  c_list_open_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) list_open_q == 8'(OPEN_MAX));

  a_response_tagged :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_take && m_axi_bid == AXI_ID_W'(CLIENT_FRONT_END) |-> tag_out_valid)
  else $error("front-end response without a tag");

  // RECORD ORDER
  assign record_take = bfp_cube_record_valid && bfp_cube_record_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_expected_q <= '0;
    end else if (record_take) begin
      pair_expected_q <= bfp_cube_record.last ? '0 : bfp_cube_record.pair + 1'b1;
    end
  end

  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_take |-> bfp_cube_record.pair == pair_expected_q
        && bfp_cube_record.first == (pair_expected_q == '0))
  else $error("records of a chirp out of pair order");

  // FRAMES WRITTEN
  // A record enters the write buffer only while the frame of its chirp writes the buffer,
  // and never for a frame that ctg_seq dropped. The drops are remembered here apart from the
  // owners the unit reads, the last four of each buffer, each until a newer generation is
  // committed, because every chirp of an older generation has left the front end by then.
  localparam int unsigned DROP_MEMORY = 4;

  logic                                                            record_push;
  ctg_cube_owner_t                                                 push_owner;
  logic            [            1:0][DROP_MEMORY-1:0]              drop_valid_q;
  logic            [            1:0][DROP_MEMORY-1:0][FRAME_W-1:0] drop_frame_q;
  logic            [            1:0][DROP_MEMORY-1:0][  GEN_W-1:0] drop_gen_q;
  logic            [            1:0][DROP_MEMORY-1:0]              drop_retired;
  logic            [DROP_MEMORY-1:0]                               drop_hit;

  assign record_push = in_buffer_valid && in_buffer_ready;
  assign push_owner  = seq_cube_owner[in_buffer_buffer];

  for (genvar b = 0; b < 2; b++) begin : g_drop_memory
    for (genvar k = 0; k < DROP_MEMORY; k++) begin : g_entry
      logic [GEN_W-1:0] committed_ahead;

      assign committed_ahead = seq_cube_committed - drop_gen_q[b][k];
      assign drop_retired[b][k] = (committed_ahead != '0) && !committed_ahead[GEN_W-1];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drop_valid_q[b] <= '0;
        drop_frame_q[b] <= '0;
        drop_gen_q[b]   <= '0;
      end else if (seq_cube_drop && seq_cube_drop_frame[0] == b[0]) begin
        drop_valid_q[b] <= {
          drop_valid_q[b][DROP_MEMORY-2:0] & ~drop_retired[b][DROP_MEMORY-2:0], 1'b1
        };
        drop_frame_q[b] <= {drop_frame_q[b][DROP_MEMORY-2:0], seq_cube_drop_frame};
        drop_gen_q[b] <= {drop_gen_q[b][DROP_MEMORY-2:0], seq_cube_drop_gen};
      end else begin
        drop_valid_q[b] <= drop_valid_q[b] & ~drop_retired[b];
      end
    end
  end

  for (genvar k = 0; k < DROP_MEMORY; k++) begin : g_drop_hit
    assign drop_hit[k] = drop_valid_q[in_buffer_buffer][k]
        && drop_frame_q[in_buffer_buffer][k] == chirp_frame
        && drop_gen_q[in_buffer_buffer][k] == chirp_gen;
  end

  a_record_of_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_push |-> push_owner.writing && push_owner.frame == chirp_frame
        && push_owner.generation == chirp_gen)
  else $error("record of a frame that does not write its buffer entered the write buffer");

  a_no_record_of_dropped_frame :
  assert property (@(posedge clk) disable iff (!rst_n) record_push |-> drop_hit == '0)
  else $error("record of a dropped frame entered the write buffer");

  // TEST PLAN COVER POINTS
  c_fetch_during_acquisition :
  cover property (@(posedge clk) disable iff (!rst_n)
    read_outstanding != '0 && outstanding_q[CLIENT_FRONT_END] != '0);

  c_reads_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
    read_outstanding == READ_COUNT_W'(READ_OUTSTANDING_MAX));

  localparam int unsigned LEVEL_W = $clog2(BUFFER_RECORDS + 1);

  a_no_read_over_backlog :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_level > LEVEL_W'(FE_BACKLOG_RECORDS) |=> !dfft_cube_rd_req_ready && !aoa_cube_rd_req_ready)
  else $error("read request taken over a front-end write backlog");

  c_reads_held_by_backlog :
  cover property (@(posedge clk) disable iff (!rst_n) dfft_cube_rd_req_valid && $past(
      buffer_level > LEVEL_W'(FE_BACKLOG_RECORDS)
  ));

  // The list never meets a write-back burst, because it starts after the last write-back
  // response. Its wait is seen behind its own address held by the slave.
  c_list_held_by_slave :
  cover property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready && !cube_client && arb_aw_valid[CLIENT_LIST]);

  /* verilator lint_on SYNCASYNCNET */

endmodule
