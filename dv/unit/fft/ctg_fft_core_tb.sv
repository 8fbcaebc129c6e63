// Testbench top for ctg_fft_core that flattens the sample pairs.
module ctg_fft_core_tb
  import ctg_fft_pkg::*;
#(
    parameter int unsigned LOG2_MIN = 4,
    parameter int unsigned LOG2_MAX = 10
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic                          in_first,
    input  logic        [     SIZE_W-1:0] in_log2_size,
    input  logic        [           14:0] in_magnitude,
    input  logic signed [   SAMPLE_W-1:0] in_data0_re,
    input  logic signed [   SAMPLE_W-1:0] in_data0_im,
    input  logic signed [   SAMPLE_W-1:0] in_data1_re,
    input  logic signed [   SAMPLE_W-1:0] in_data1_im,
    output logic                          out_valid,
    output logic                          out_first,
    output logic                          out_last,
    output logic        [     SIZE_W-1:0] out_log2_size,
    output logic signed [     WORD_W-1:0] out_data0_re,
    output logic signed [     WORD_W-1:0] out_data0_im,
    output logic signed [     WORD_W-1:0] out_data1_re,
    output logic signed [     WORD_W-1:0] out_data1_im,
    output logic signed [  SUB_EXP_W-1:0] out_exponent,
    output logic signed [BLOCK_EXP_W-1:0] out_block_exponent,
    output logic        [           31:0] latency
);

  ctg_fft_sample_t [1:0] core_in_data;
  ctg_fft_word_t   [1:0] core_out_data;

  assign core_in_data[0].re = in_data0_re;
  assign core_in_data[0].im = in_data0_im;
  assign core_in_data[1].re = in_data1_re;
  assign core_in_data[1].im = in_data1_im;

  ctg_fft_core #(
      .LOG2_MIN(LOG2_MIN),
      .LOG2_MAX(LOG2_MAX)
  ) u_core (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (in_valid),
      .in_first          (in_first),
      .in_log2_size      (in_log2_size),
      .in_magnitude      (in_magnitude),
      .in_data           (core_in_data),
      .out_valid         (out_valid),
      .out_first         (out_first),
      .out_last          (out_last),
      .out_log2_size     (out_log2_size),
      .out_data          (core_out_data),
      .out_exponent      (out_exponent),
      .out_block_exponent(out_block_exponent)
  );

  assign out_data0_re = core_out_data[0].re;
  assign out_data0_im = core_out_data[0].im;
  assign out_data1_re = core_out_data[1].re;
  assign out_data1_im = core_out_data[1].im;

  // Read from the core so the test checks the documented figure
  assign latency = 32'(u_core.LATENCY);

endmodule
