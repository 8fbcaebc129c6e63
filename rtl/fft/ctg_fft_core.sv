// Streaming radix-2^2 FFT at two samples per cycle with sub-block normalization.
module ctg_fft_core
  import ctg_fft_pkg::*;
#(
    parameter int unsigned LOG2_MIN = 4,
    parameter int unsigned LOG2_MAX = 10
) (
    input  logic                              clk,
    // verilator lint_off SYNCASYNCNET
    // The bound checkers read the reset in disable iff, which lint counts as a data use.
    input  logic                              rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                              in_valid,
    input  logic                              in_first,
    input  logic            [     SIZE_W-1:0] in_log2_size,
    input  logic            [   SAMPLE_W-2:0] in_magnitude,
    input  ctg_fft_sample_t [            1:0] in_data,
    output logic                              out_valid,
    output logic                              out_first,
    output logic                              out_last,
    output logic            [     SIZE_W-1:0] out_log2_size,
    output ctg_fft_word_t   [            1:0] out_data,
    output logic signed     [  SUB_EXP_W-1:0] out_exponent,
    output logic signed     [BLOCK_EXP_W-1:0] out_block_exponent
);

  // Pipeline depth of each stage, as built by ctg_fft_stage
  function automatic int unsigned stage_latency(input int unsigned stage);
    int unsigned span_log2;
    int unsigned span;
    int unsigned cycles;
    span_log2 = LOG2_MAX - 1 - stage;
    span      = 1 << span_log2;
    cycles    = 4;
    if (stage > 0) begin
      cycles += span + 1;
    end
    if ((stage > 0) && (span <= NORM_SPAN_MAX)) begin
      cycles += span + 1;
    end
    if (((span_log2 % 2) == 0) && (span_log2 >= 1)) begin
      cycles += 5;
    end
    return cycles;
  endfunction

  function automatic int unsigned core_latency();
    int unsigned cycles;
    cycles = 2 + 3;
    for (int unsigned stage = 0; stage < LOG2_MAX; stage++) begin
      cycles += stage_latency(stage);
    end
    return cycles;
  endfunction

  // Cycles from a block's first input pair to its first output pair, at every size. Only
  // the bound checker and the testbenches read it.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned LATENCY = core_latency();
  /* verilator lint_on UNUSEDPARAM */

  if (LOG2_MIN < 4 || LOG2_MAX > 10 || LOG2_MIN > LOG2_MAX) begin : g_bad_size
    $error("ctg_fft_core: sizes must lie within 2^4 to 2^10");
  end

  ctg_fft_element_t chain_upper[LOG2_MAX+1];
  ctg_fft_element_t chain_lower[LOG2_MAX+1];

  // INPUT NORMALIZATION
  ctg_fft_input u_input (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_first    (in_first),
      .in_log2_size(in_log2_size),
      .in_magnitude(in_magnitude),
      .in_data     (in_data),
      .out_upper   (chain_upper[0]),
      .out_lower   (chain_lower[0])
  );

  // STAGES
  for (genvar stage = 0; stage < LOG2_MAX; stage++) begin : g_stage
    ctg_fft_stage #(
        .LOG2_MAX(LOG2_MAX),
        .STAGE   (stage)
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_upper (chain_upper[stage]),
        .in_lower (chain_lower[stage]),
        .out_upper(chain_upper[stage+1]),
        .out_lower(chain_lower[stage+1])
    );
  end

  // OUTPUT
  ctg_fft_output #(
      .LOG2_MAX(LOG2_MAX)
  ) u_output (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_upper          (chain_upper[LOG2_MAX]),
      .in_lower          (chain_lower[LOG2_MAX]),
      .out_valid         (out_valid),
      .out_first         (out_first),
      .out_last          (out_last),
      .out_log2_size     (out_log2_size),
      .out_data          (out_data),
      .out_exponent      (out_exponent),
      .out_block_exponent(out_block_exponent)
  );

endmodule
