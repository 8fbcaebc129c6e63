// Read path of ctg_cube, from cube-indexed requests of two clients to AXI read bursts and back.
module ctg_cube_read
  import ctg_pkg::*;
  import ctg_cube_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 active,
    input  logic                                 seq_be_abort,
    // Only the sizes and plane bases are needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctg_cube_cfg_t     [             1:0] seq_cube_buffer,
    /* verilator lint_on UNUSEDSIGNAL */
    // REQUESTS AND DATA
    input  logic                                 dfft_cube_rd_req_valid,
    output logic                                 dfft_cube_rd_req_ready,
    input  ctg_cube_rd_req_t                     dfft_cube_rd_req,
    output logic                                 cube_dfft_rd_beat_valid,
    output ctg_cube_rd_beat_t                    cube_dfft_rd_beat,
    input  logic                                 aoa_cube_rd_req_valid,
    output logic                                 aoa_cube_rd_req_ready,
    input  ctg_cube_rd_req_t                     aoa_cube_rd_req,
    output logic                                 cube_aoa_rd_beat_valid,
    output ctg_cube_rd_beat_t                    cube_aoa_rd_beat,
    // AXI4 READ CHANNELS
    output logic              [  AXI_ADDR_W-1:0] m_axi_araddr,
    output logic              [             7:0] m_axi_arlen,
    output logic                                 m_axi_arvalid,
    input  logic                                 m_axi_arready,
    // One read ID is used, so the returned ID carries nothing.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              [    AXI_ID_W-1:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [  AXI_DATA_W-1:0] m_axi_rdata,
    input  logic              [             1:0] m_axi_rresp,
    input  logic                                 m_axi_rlast,
    input  logic                                 m_axi_rvalid,
    output logic                                 m_axi_rready,
    // STATUS
    output logic                                 read_error,
    output ctg_client_e                          read_error_client,
    output ctg_axi_resp_e                        read_error_resp,
    output logic                                 read_idle,
    output logic              [READ_COUNT_W-1:0] read_outstanding,
    // Bursts counted but not yet at the slave, for the checker
    output logic              [             1:0] read_held
);

  localparam int unsigned INDEX_PRODUCT_W = PAIR_W + SLOT_W;
  localparam int unsigned BEATS_W = SEGMENT_BEATS_W + 1;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS + 1);
  localparam int unsigned BURST_W = $clog2(BURST_BEATS_MAX + 1);
  localparam int unsigned BEAT_SHIFT = 5;

  // STAGE 1: REQUEST AND PAIR PRODUCT
  logic                                                    s1_valid_q;
  logic                                                    s1_angle_q;
  ctg_cube_rd_req_t                                        s1_req_q;
  logic             [                 INDEX_PRODUCT_W-1:0] s1_product_q;
  logic                                                    s1_advance;
  logic                                                    req_take;
  logic                                                    req_valid;
  logic                                                    req_angle;
  ctg_cube_rd_req_t                                        req;
  logic                                                    req_ready;

  // STAGE 2: RECORD INDEX
  logic                                                    s2_valid_q;
  logic                                                    s2_angle_q;
  // lint_off reason: the cube indices are spent in the record index of this stage
  /* verilator lint_off UNUSEDSIGNAL */
  ctg_cube_rd_req_t                                        s2_req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [                         INDEX_W-1:0] s2_index_q;
  logic                                                    s2_advance;

  // STAGE 3: BYTE ADDRESS
  logic                                                    s3_valid_q;
  logic                                                    s3_angle_q;
  logic             [                      AXI_ADDR_W-1:0] s3_addr_q;
  logic             [                         BEATS_W-1:0] s3_beats_q;
  logic                                                    s3_advance;

  // SPLITTER
  logic                                                    split_valid_q;
  logic                                                    split_angle_q;
  logic             [                      AXI_ADDR_W-1:0] split_addr_q;
  logic             [                         BEATS_W-1:0] split_left_q;
  logic             [                          PAGE_W-1:0] page_left;
  logic             [                         BURST_W-1:0] burst_beats;
  logic                                                    split_last;
  logic                                                    burst_issue;
  logic                                                    ar_free;

  // ADDRESS CHANNEL AND COUNTS
  logic                                                    ar_in_ready;
  ctg_cube_ar_t                                            ar_in;
  ctg_cube_ar_t                                            ar_out;
  logic             [                                 1:0] ar_held;
  logic             [                    READ_COUNT_W-1:0] outstanding_q;
  logic                                                    r_take;
  logic                                                    r_burst_end;
  logic                                                    order_in_ready;
  logic                                                    order_out_valid;
  logic             [                                 1:0] order_out;
  logic             [$clog2(READ_OUTSTANDING_MAX + 2)-1:0] order_level;

  // REQUEST PIPELINE
  // A request taken during an abort is dropped, and the pipeline empties under the abort.
  assign s3_advance = s3_valid_q && (!split_valid_q || (burst_issue && split_last));
  assign s2_advance = s2_valid_q && (!s3_valid_q || s3_advance);
  assign s1_advance = s1_valid_q && (!s2_valid_q || s2_advance);
  // The Doppler and angle fetches never run in the same phase, so the Doppler fetch simply
  // goes first.
  assign req_ready = active && (!s1_valid_q || s1_advance || seq_be_abort);
  assign req_angle = !dfft_cube_rd_req_valid;
  assign req_valid = dfft_cube_rd_req_valid || aoa_cube_rd_req_valid;
  assign req = req_angle ? aoa_cube_rd_req : dfft_cube_rd_req;
  assign dfft_cube_rd_req_ready = req_ready;
  assign aoa_cube_rd_req_ready = req_ready && req_angle;
  assign req_take = req_valid && req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else if (seq_be_abort) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      if (req_take || s1_advance) s1_valid_q <= req_take;
      if (s1_advance || s2_advance) s2_valid_q <= s1_advance;
      if (s2_advance || s3_advance) s3_valid_q <= s2_advance;
    end
  end

  // The first stage loads whenever it can take a request, so a request valid reaches the
  // stage's valid flop only.
  always_ff @(posedge clk) begin
    if (req_ready) begin
      s1_req_q <= req;
      s1_angle_q <= req_angle;
      s1_product_q <= INDEX_PRODUCT_W'(req.pair)
          * INDEX_PRODUCT_W'(seq_cube_buffer[req.buffer].num_slots);
    end
  end

  // Index (p S + t) Nc + k, with Nc a power of two
  always_ff @(posedge clk) begin
    if (s1_advance) begin
      s2_req_q <= s1_req_q;
      s2_angle_q <= s1_angle_q;
      s2_index_q <= ((INDEX_W'(s1_product_q) + INDEX_W'(s1_req_q.slot))
          << seq_cube_buffer[s1_req_q.buffer].log2_chirps) + INDEX_W'(s1_req_q.loop);
    end
  end

  // A mantissa read starts at 64 bytes per record index, 32 more for the second half. An
  // exponent read starts at the beat that holds the byte, so the low five bits are cleared.
  logic                  s2_buffer;
  logic [AXI_ADDR_W-1:0] s2_base;
  logic [AXI_ADDR_W-1:0] s2_offset;

  assign s2_buffer = s2_req_q.buffer;
  assign s2_base = s2_req_q.exponent_plane ? seq_cube_buffer[s2_buffer].exp_base[s2_buffer]
      : seq_cube_buffer[s2_buffer].mant_base[s2_buffer];
  assign s2_offset = s2_req_q.exponent_plane
      ? (AXI_ADDR_W'(s2_index_q) & ~AXI_ADDR_W'((1 << BEAT_SHIFT) - 1))
      : ((AXI_ADDR_W'(s2_index_q) << RECORD_SHIFT) | (AXI_ADDR_W'(s2_req_q.half) << BEAT_SHIFT));

  always_ff @(posedge clk) begin
    if (s2_advance) begin
      s3_angle_q <= s2_angle_q;
      s3_addr_q  <= s2_base + s2_offset;
      s3_beats_q <= BEATS_W'(s2_req_q.beats);
    end
  end

  // BURST SPLITTER
  // A burst takes at most eight beats and stops at the next 4 KB boundary.
  assign page_left = PAGE_W'(PAGE_BEATS) - PAGE_W'(split_addr_q[11:BEAT_SHIFT]);

  always_comb begin
    burst_beats = BURST_W'(BURST_BEATS_MAX);
    if (split_left_q < BEATS_W'(burst_beats)) burst_beats = BURST_W'(split_left_q);
    if (page_left < PAGE_W'(burst_beats)) burst_beats = BURST_W'(page_left);
  end

  assign split_last = split_left_q == BEATS_W'(burst_beats);

  // A burst may issue at the limit in the cycle that another burst's last beat leaves the port
  // register, so the place is handed on without a lost cycle.
  logic read_room;

  assign ar_free = ar_in_ready;
  assign read_room = (outstanding_q != READ_COUNT_W'(READ_OUTSTANDING_MAX)) || r_burst_end;
  assign burst_issue = split_valid_q && !seq_be_abort && ar_free && order_in_ready && read_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_valid_q <= 1'b0;
    end else if (seq_be_abort) begin
      split_valid_q <= 1'b0;
    end else if (s3_advance || (burst_issue && split_last)) begin
      split_valid_q <= s3_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_advance) begin
      split_angle_q <= s3_angle_q;
      split_addr_q  <= s3_addr_q;
      split_left_q  <= s3_beats_q;
    end else if (burst_issue) begin
      split_addr_q <= split_addr_q + (AXI_ADDR_W'(burst_beats) << BEAT_SHIFT);
      split_left_q <= split_left_q - BEATS_W'(burst_beats);
    end
  end

  // READ ADDRESS CHANNEL
  // A two-entry buffer holds the bursts for the slave, so ARREADY reaches only its entry
  // flags and pointers and the splitter sees a ready taken from flops.
  assign ar_in = '{addr: split_addr_q, len: 3'(burst_beats - 1'b1)};

  ctg_skid_buffer #(
      .WIDTH($bits(ctg_cube_ar_t))
  ) u_ar_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(burst_issue),
      .in_ready(ar_in_ready),
      .in_data(ar_in),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data(ar_out),
      .held(ar_held)
  );

  assign m_axi_araddr = ar_out.addr;
  assign m_axi_arlen  = 8'(ar_out.len);

  // READ DATA PORT REGISTER
  // The beat is registered at the port before any use. The data flops load in every cycle, so
  // RVALID reaches its own flop only, and RREADY stays high outside reset because every stage
  // behind the register takes a beat in every cycle.
  logic                  r_valid_q;
  logic                  r_last_q;
  logic [           1:0] r_resp_q;
  logic [AXI_DATA_W-1:0] r_data_q;

  assign m_axi_rready = active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid && m_axi_rready;
    end
  end

  always_ff @(posedge clk) begin
    r_last_q <= m_axi_rlast;
    r_resp_q <= m_axi_rresp;
    r_data_q <= m_axi_rdata;
  end

  // Bursts are counted from their issue into the address buffer until their last beat leaves
  // the port register.
  assign r_take      = r_valid_q;
  assign r_burst_end = r_take && r_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (burst_issue != r_burst_end) begin
      outstanding_q <= burst_issue ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // CLIENT AND LAST BURST OF EACH REQUEST
  // The queue has one entry more than the limit, because a burst handed on at the limit
  // pushes in the cycle that the ended burst pops.
  ctg_fifo_sync #(
      .WIDTH(2),
      .DEPTH(READ_OUTSTANDING_MAX + 1)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(burst_issue),
      .in_ready(order_in_ready),
      .in_data({split_angle_q, split_last}),
      .out_valid(order_out_valid),
      .out_ready(r_burst_end),
      .out_data(order_out),
      .level(order_level)
  );

  // READ DATA
  // Beats go out two cycles after they arrive, with the data of an error beat cleared.
  logic              beat_valid_q;
  logic              beat_angle_q;
  ctg_cube_rd_beat_t beat_q;
  logic              error_q;
  ctg_client_e       error_client_q;
  ctg_axi_resp_e     error_resp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      error_q      <= 1'b0;
    end else begin
      beat_valid_q <= r_take;
      error_q      <= r_take && r_resp_q[1];
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      beat_angle_q <= order_out[1];
      beat_q <= '{
          last: r_last_q && order_out_valid && order_out[0],
          error: r_resp_q[1],
          data: r_resp_q[1] ? '0 : r_data_q
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_resp_q   <= AXI_RESP_OKAY;
      error_client_q <= CLIENT_DOPPLER;
    end else if (r_take && r_resp_q[1]) begin
      error_resp_q   <= ctg_axi_resp_e'(r_resp_q);
      error_client_q <= order_out[1] ? CLIENT_ANGLE : CLIENT_DOPPLER;
    end
  end

  assign cube_dfft_rd_beat_valid = beat_valid_q && !beat_angle_q;
  assign cube_dfft_rd_beat = beat_q;
  assign cube_aoa_rd_beat_valid = beat_valid_q && beat_angle_q;
  assign cube_aoa_rd_beat = beat_q;
  assign read_error = error_q;
  assign read_error_client = error_client_q;
  assign read_error_resp = error_resp_q;

  // IDLE
  assign read_idle = !s1_valid_q && !s2_valid_q && !s3_valid_q && !split_valid_q
      && (outstanding_q == '0) && !beat_valid_q;
  assign read_outstanding = outstanding_q;
  assign read_held = 2'(ar_held[0]) + 2'(ar_held[1]) + 2'(r_burst_end);

  // lint_off reason: the order queue level is implied by the outstanding count
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_order;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_order = ^order_level;

endmodule
