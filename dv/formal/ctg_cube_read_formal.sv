// Proof harness of the ctg_cube read path against a slave that answers only bursts it was given.
module ctg_cube_read_formal
  import ctg_pkg::*;
  import ctg_cube_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    active,
    input logic                                    seq_be_abort,
    input ctg_cube_cfg_t     [               1:0]  seq_cube_buffer,
    input logic                                    dfft_cube_rd_req_valid,
    input ctg_cube_rd_req_t                        dfft_cube_rd_req,
    input logic                                    aoa_cube_rd_req_valid,
    input ctg_cube_rd_req_t                        aoa_cube_rd_req,
    input logic                                    m_axi_arready,
    input logic              [      AXI_ID_W-1:0]  m_axi_rid,
    input logic              [    AXI_DATA_W-1:0]  m_axi_rdata,
    input logic              [               1:0]  m_axi_rresp,
    input logic                                    m_axi_rlast,
    input logic                                    m_axi_rvalid
);

  localparam int unsigned BEATS_MAX = 512;

  logic                    started_q = 1'b0;
  logic                    dfft_cube_rd_req_ready;
  logic                    aoa_cube_rd_req_ready;
  logic                    cube_dfft_rd_beat_valid;
  ctg_cube_rd_beat_t       cube_dfft_rd_beat;
  logic                    cube_aoa_rd_beat_valid;
  ctg_cube_rd_beat_t       cube_aoa_rd_beat;
  logic [AXI_ADDR_W-1:0]   m_axi_araddr;
  logic [           7:0]   m_axi_arlen;
  logic                    m_axi_arvalid;
  logic                    m_axi_rready;
  logic                    read_error;
  ctg_client_e             read_error_client;
  ctg_axi_resp_e           read_error_resp;
  logic                    read_idle;
  logic [READ_COUNT_W-1:0] read_outstanding;
  logic [           1:0]   read_held;

  logic [READ_COUNT_W-1:0] slave_owed_q;
  logic                    ar_take;
  logic                    burst_end;
  logic [           8:0]   burst_end_beat;

  ctg_cube_read u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .active(active),
      .seq_be_abort(seq_be_abort),
      .seq_cube_buffer(seq_cube_buffer),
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
      .read_error(read_error),
      .read_error_client(read_error_client),
      .read_error_resp(read_error_resp),
      .read_idle(read_idle),
      .read_outstanding(read_outstanding),
      .read_held(read_held)
  );

  // RESET IN THE FIRST CYCLE
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // REQUESTS OF 1 TO 512 BEATS
  always_comb begin
    if (dfft_cube_rd_req_valid) begin
      assume ((dfft_cube_rd_req.beats != '0) && (dfft_cube_rd_req.beats <= SEGMENT_BEATS_W'(BEATS_MAX)));
    end
    if (aoa_cube_rd_req_valid) begin
      assume ((aoa_cube_rd_req.beats != '0) && (aoa_cube_rd_req.beats <= SEGMENT_BEATS_W'(BEATS_MAX)));
    end
  end

  // SLAVE
  // Data comes back only for bursts whose address was taken.
  assign ar_take   = m_axi_arvalid && m_axi_arready;
  assign burst_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always_comb begin
    if (slave_owed_q == '0) assume (!m_axi_rvalid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slave_owed_q <= '0;
    end else begin
      slave_owed_q <= slave_owed_q + READ_COUNT_W'(ar_take) - READ_COUNT_W'(burst_end);
    end
  end

  // PROPERTIES
  assign burst_end_beat = 9'(m_axi_araddr[11:5]) + 9'(m_axi_arlen) + 9'd1;

  always_comb begin
    if (started_q && rst_n) begin
      a_read_within_page : assert (!m_axi_arvalid || (burst_end_beat <= 9'(PAGE_BEATS)));
      a_read_eight_beats : assert (!m_axi_arvalid || (m_axi_arlen < 8'(BURST_BEATS_MAX)));
      a_reads_bounded : assert (read_outstanding <= READ_COUNT_W'(READ_OUTSTANDING_MAX));
      a_slave_bounded : assert (slave_owed_q <= READ_COUNT_W'(READ_OUTSTANDING_MAX));
      a_reads_counted : assert (read_outstanding == slave_owed_q + READ_COUNT_W'(read_held));
    end
  end

  // REACHABILITY
  always_comb begin
    if (started_q && rst_n) begin
      c_page_end : cover (m_axi_arvalid && (burst_end_beat == 9'(PAGE_BEATS)) && (m_axi_arlen < 8'd7));
      c_sixteen : cover (read_outstanding == READ_COUNT_W'(READ_OUTSTANDING_MAX));
    end
  end

endmodule
