// One radix-2 stage of the core: commutator, normalization, butterfly and twiddle.
module ctg_fft_stage
  import ctg_fft_pkg::*;
#(
    parameter int unsigned LOG2_MAX = 10,
    parameter int unsigned STAGE    = 0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  ctg_fft_element_t in_upper,
    input  ctg_fft_element_t in_lower,
    output ctg_fft_element_t out_upper,
    output ctg_fft_element_t out_lower
);

  localparam int unsigned SPAN_LOG2 = LOG2_MAX - 1 - STAGE;
  localparam int unsigned SPAN = 1 << SPAN_LOG2;
  localparam int unsigned ACTIVE_MIN = LOG2_MAX - STAGE;
  localparam bit SECOND = (SPAN_LOG2 % 2) == 0;
  localparam bit HAS_ROTATE = SECOND && (SPAN_LOG2 >= 1);
  localparam bit MEASURED = (STAGE > 0) && (SPAN <= NORM_SPAN_MAX);
  localparam bit SCALED = SPAN > NORM_SPAN_MAX;
  localparam int unsigned GUARD = HAS_ROTATE ? 2 : 1;

  ctg_fft_element_t               paired_upper;
  ctg_fft_element_t               paired_lower;
  ctg_fft_element_t               normal_upper;
  ctg_fft_element_t               normal_lower;
  logic             [SPAN_LOG2:0] normal_index;
  logic             [        1:0] normal_load;
  ctg_fft_element_t               butterfly_upper;
  ctg_fft_element_t               butterfly_lower;
  logic             [SPAN_LOG2:0] butterfly_index;
  logic             [        1:0] butterfly_load;

  // PAIRING
  if (STAGE > 0) begin : g_commutator
    ctg_fft_commutator #(
        .SPAN_LOG2 (SPAN_LOG2),
        .ACTIVE_MIN(ACTIVE_MIN)
    ) u_commutator (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_upper (in_upper),
        .in_lower (in_lower),
        .out_upper(paired_upper),
        .out_lower(paired_lower)
    );
  end else begin : g_input_pairs
    assign paired_upper = in_upper;
    assign paired_lower = in_lower;
  end

  // NORMALIZATION
  ctg_fft_normalize #(
      .SPAN_LOG2 (SPAN_LOG2),
      .ACTIVE_MIN(ACTIVE_MIN),
      .MEASURED  (MEASURED),
      .GUARD     (GUARD)
  ) u_normalize (
      .clk          (clk),
      .rst_n        (rst_n),
      .measure_upper(in_upper),
      .measure_lower(in_lower),
      .in_upper     (paired_upper),
      .in_lower     (paired_lower),
      .out_upper    (normal_upper),
      .out_lower    (normal_lower),
      .out_index    (normal_index),
      .out_load     (normal_load)
  );

  // BUTTERFLY
  ctg_fft_butterfly #(
      .SPAN_LOG2 (SPAN_LOG2),
      .ACTIVE_MIN(ACTIVE_MIN),
      .SECOND    (SECOND),
      .SCALED    (SCALED)
  ) u_butterfly (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_upper (normal_upper),
      .in_lower (normal_lower),
      .in_index (normal_index),
      .out_upper(butterfly_upper),
      .out_lower(butterfly_lower),
      .out_index(butterfly_index),
      .in_load  (normal_load),
      .out_load (butterfly_load)
  );

  // TWIDDLE
  if (HAS_ROTATE) begin : g_rotate
    ctg_fft_rotate #(
        .SPAN_LOG2 (SPAN_LOG2),
        .ACTIVE_MIN(ACTIVE_MIN)
    ) u_rotate (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_upper (butterfly_upper),
        .in_lower (butterfly_lower),
        .in_index (butterfly_index),
        .in_load  (butterfly_load),
        .out_upper(out_upper),
        .out_lower(out_lower)
    );
  end else begin : g_no_rotate
    logic [SPAN_LOG2:0] unused_index;
    logic [        1:0] unused_load;

    assign unused_index = butterfly_index;
    assign unused_load  = butterfly_load;
    assign out_upper    = butterfly_upper;
    assign out_lower    = butterfly_lower;
  end

endmodule
