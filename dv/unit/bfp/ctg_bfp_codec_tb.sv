// Testbench top holding the encoder and the decoder side by side.
module ctg_bfp_codec_tb
  import ctg_pkg::*;
#(
    parameter  int unsigned TAG_W       = 32,
    localparam int unsigned GROUP_BYTES = 2 * NUM_RX
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 encoder_in_valid,
    output logic                                 encoder_in_ready,
    input  logic [     NUM_RX-1:0][SAMPLE_W-1:0] encoder_in_i,
    input  logic [     NUM_RX-1:0][SAMPLE_W-1:0] encoder_in_q,
    input  logic [      TAG_W-1:0]               encoder_in_tag,
    output logic                                 encoder_out_valid,
    input  logic                                 encoder_out_ready,
    output logic [GROUP_BYTES-1:0][  MANT_W-1:0] encoder_out_mantissa,
    output logic [     GEXP_W-1:0]               encoder_out_exponent,
    output logic [      TAG_W-1:0]               encoder_out_tag,
    input  logic                                 decoder_in_valid,
    output logic                                 decoder_in_ready,
    input  logic [GROUP_BYTES-1:0][  MANT_W-1:0] decoder_in_mantissa,
    input  logic [     GEXP_W-1:0]               decoder_in_exponent,
    input  logic [      TAG_W-1:0]               decoder_in_tag,
    output logic                                 decoder_out_valid,
    input  logic                                 decoder_out_ready,
    output logic [     NUM_RX-1:0][SAMPLE_W-1:0] decoder_out_i,
    output logic [     NUM_RX-1:0][SAMPLE_W-1:0] decoder_out_q,
    output logic [      TAG_W-1:0]               decoder_out_tag
);

  // UNITS UNDER TEST
  ctg_bfp_encoder #(
      .TAG_W(TAG_W)
  ) u_encoder (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(encoder_in_valid),
      .in_ready(encoder_in_ready),
      .in_i(encoder_in_i),
      .in_q(encoder_in_q),
      .in_tag(encoder_in_tag),
      .out_valid(encoder_out_valid),
      .out_ready(encoder_out_ready),
      .out_mantissa(encoder_out_mantissa),
      .out_exponent(encoder_out_exponent),
      .out_tag(encoder_out_tag)
  );

  ctg_bfp_decoder #(
      .TAG_W(TAG_W)
  ) u_decoder (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(decoder_in_valid),
      .in_ready(decoder_in_ready),
      .in_mantissa(decoder_in_mantissa),
      .in_exponent(decoder_in_exponent),
      .in_tag(decoder_in_tag),
      .out_valid(decoder_out_valid),
      .out_ready(decoder_out_ready),
      .out_i(decoder_out_i),
      .out_q(decoder_out_q),
      .out_tag(decoder_out_tag)
  );

  // HANDSHAKE CHECKERS
  ctg_handshake_checker #(
      .WIDTH(GROUP_BYTES * MANT_W + GEXP_W + TAG_W)
  ) u_encoder_out_checker (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(encoder_out_valid),
      .ready(encoder_out_ready),
      .data ({encoder_out_mantissa, encoder_out_exponent, encoder_out_tag})
  );

  ctg_handshake_checker #(
      .WIDTH(2 * NUM_RX * SAMPLE_W + TAG_W)
  ) u_decoder_out_checker (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(decoder_out_valid),
      .ready(decoder_out_ready),
      .data ({decoder_out_i, decoder_out_q, decoder_out_tag})
  );

endmodule
