// Stream packetizer of the head build.
module ctg_out
  import ctg_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  ctg_fe_cfg_t                   cfg_bank0,
    input  ctg_fe_cfg_t                   cfg_bank1,
    input  logic                          seq_fe_flush,
    input  logic                          seq_fe_abort,
    input  logic                          bfp_out_chirp_valid,
    output logic                          bfp_out_chirp_ready,
    input  ctg_chirp_t                    bfp_out_chirp,
    input  logic                          bfp_out_record_valid,
    output logic                          bfp_out_record_ready,
    input  ctg_record_t                   bfp_out_record,
    output logic                          m_axis_tvalid,
    input  logic                          m_axis_tready,
    output logic        [AXIS_DATA_W-1:0] m_axis_tdata,
    output logic        [AXIS_KEEP_W-1:0] m_axis_tkeep,
    output logic                          m_axis_tlast,
    output logic                          out_seq_chirp_done,
    output logic                          out_seq_chirp_drop,
    output ctg_chirp_t                    out_seq_chirp,
    output logic                          out_seq_idle
);

  localparam int unsigned BUFFER_BEATS = 2048;  // 32 KB
  localparam int unsigned ADDR_W = $clog2(BUFFER_BEATS);
  localparam int unsigned PTR_W = ADDR_W + 1;

  logic                   discard_q;
  logic                   packer_buffer_wr_en;
  logic [     ADDR_W-1:0] packer_buffer_wr_addr;
  logic [AXIS_DATA_W-1:0] packer_buffer_wr_data;
  logic                   buffer_wr_en_fall_q;
  logic [     ADDR_W-1:0] buffer_wr_addr_fall_q;
  logic [AXIS_DATA_W-1:0] buffer_wr_data_fall_q;
  logic [      PTR_W-1:0] packer_sender_commit;
  logic [      PTR_W-1:0] sender_packer_read;
  logic                   packer_idle;
  logic                   sender_buffer_rd_en;
  logic [     ADDR_W-1:0] sender_buffer_rd_addr;
  logic [AXIS_DATA_W-1:0] buffer_sender_rd_data;
  logic                   sender_idle;

  // DISCARD
  // An ADC-domain reset also raises the flush, but complete chirps must still go out then,
  // so only an abort discards. The sender acts on the registered level, so the two ports
  // load one flop instead of the sender's send and sink controls.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
    end else begin
      discard_q <= seq_fe_flush && seq_fe_abort;
    end
  end

  // PACKET ASSEMBLY
  ctg_out_packer #(
      .BUFFER_BEATS(BUFFER_BEATS)
  ) u_packer (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_bank0(cfg_bank0),
      .cfg_bank1(cfg_bank1),
      .bfp_out_chirp_valid(bfp_out_chirp_valid),
      .bfp_out_chirp_ready(bfp_out_chirp_ready),
      .bfp_out_chirp(bfp_out_chirp),
      .bfp_out_record_valid(bfp_out_record_valid),
      .bfp_out_record_ready(bfp_out_record_ready),
      .bfp_out_record(bfp_out_record),
      .packer_buffer_wr_en(packer_buffer_wr_en),
      .packer_buffer_wr_addr(packer_buffer_wr_addr),
      .packer_buffer_wr_data(packer_buffer_wr_data),
      .packer_sender_commit(packer_sender_commit),
      .sender_packer_read(sender_packer_read),
      .packer_idle(packer_idle)
  );

  // PACKET BUFFER
  // The write port is registered again on the falling edge and still writes at the same
  // rising edge. Each write-data flop feeds 16 macros whose clock pins arrive late in the
  // clock tree, and a rising-edge launch missed their hold time. The falling edge gives
  // those pins half a period of hold margin, and the packer's registers half a period to
  // reach these flops.
  always_ff @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_wr_en_fall_q <= 1'b0;
    end else begin
      buffer_wr_en_fall_q <= packer_buffer_wr_en;
    end
  end

  always_ff @(negedge clk) begin
    buffer_wr_addr_fall_q <= packer_buffer_wr_addr;
    buffer_wr_data_fall_q <= packer_buffer_wr_data;
  end

  ctg_ram_1r1w #(
      .WIDTH(AXIS_DATA_W),
      .DEPTH(BUFFER_BEATS),
      .READ_LATENCY(2)
  ) u_buffer (
      .clk(clk),
      .wr_en(buffer_wr_en_fall_q),
      .wr_addr(buffer_wr_addr_fall_q),
      .wr_data(buffer_wr_data_fall_q),
      .rd_en(sender_buffer_rd_en),
      .rd_addr(sender_buffer_rd_addr),
      .rd_data(buffer_sender_rd_data)
  );

  // STREAM
  ctg_out_sender #(
      .BUFFER_BEATS(BUFFER_BEATS)
  ) u_sender (
      .clk(clk),
      .rst_n(rst_n),
      .discard(discard_q),
      .packer_sender_commit(packer_sender_commit),
      .sender_packer_read(sender_packer_read),
      .sender_buffer_rd_en(sender_buffer_rd_en),
      .sender_buffer_rd_addr(sender_buffer_rd_addr),
      .buffer_sender_rd_data(buffer_sender_rd_data),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .out_seq_chirp_done(out_seq_chirp_done),
      .out_seq_chirp_drop(out_seq_chirp_drop),
      .out_seq_chirp(out_seq_chirp),
      .sender_idle(sender_idle)
  );

  assign out_seq_idle = packer_idle && sender_idle;

endmodule
