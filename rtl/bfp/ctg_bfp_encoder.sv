// Block-floating-point encoder for one group of sixteen lanes.
module ctg_bfp_encoder
  import ctg_pkg::*;
#(
    parameter  int unsigned TAG_W       = 1,
    localparam int unsigned GROUP_BYTES = 2 * NUM_RX
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    output logic in_ready,
    input logic [NUM_RX-1:0][SAMPLE_W-1:0] in_i,
    input logic [NUM_RX-1:0][SAMPLE_W-1:0] in_q,
    input logic [TAG_W-1:0] in_tag,
    output logic out_valid,
    input logic out_ready,
    output logic [GROUP_BYTES-1:0][MANT_W-1:0] out_mantissa,  // byte 2r is I, 2r + 1 is Q of lane r
    output logic [GEXP_W-1:0] out_exponent,
    output logic [TAG_W-1:0] out_tag
);

  localparam int unsigned MAX_EXPONENT = 8;

  // Bit e is set when a value does not fit in a mantissa at exponent e. The masks are
  // thermometer codes, so the group maximum is their bitwise OR.
  typedef logic [MAX_EXPONENT-1:0] need_mask_t;

  logic                                       valid_s1;
  logic       [     NUM_RX-1:0][SAMPLE_W-1:0] in_phase_s1;
  logic       [     NUM_RX-1:0][SAMPLE_W-1:0] quadrature_s1;
  logic       [     GEXP_W-1:0]               exponent_s1;
  logic       [      TAG_W-1:0]               tag_s1;

  logic                                       valid_s2;
  logic       [GROUP_BYTES-1:0][  MANT_W-1:0] mantissa_s2;
  logic       [     GEXP_W-1:0]               exponent_s2;
  logic       [      TAG_W-1:0]               tag_s2;

  logic                                       load_s1;
  logic                                       load_s2;
  need_mask_t                                 group_mask;
  logic       [     GEXP_W-1:0]               group_exponent;
  logic       [GROUP_BYTES-1:0][  MANT_W-1:0] group_mantissa;

  // FUNCTIONS

  // round(v, e) is inside -128 to 127 exactly when v >>> (e - 1) is inside -257 to 254.
  function automatic need_mask_t need_mask(input logic signed [SAMPLE_W-1:0] value);
    logic signed [SAMPLE_W-1:0] scaled;
    need_mask_t                 mask;
    mask[0] = (value < -16'sd128) || (value > 16'sd127);
    for (int e = 1; e < MAX_EXPONENT; e++) begin
      scaled  = value >>> (e - 1);
      mask[e] = (scaled < -16'sd257) || (scaled > 16'sd254);
    end
    return mask;
  endfunction

  // (2v >>> e) + 1, halved, equals (v + 2^(e-1)) >> e for e >= 1 and v for e = 0.
  function automatic logic [MANT_W-1:0] round_saturate(input logic signed [SAMPLE_W-1:0] value,
                                                       input logic [GEXP_W-1:0] exponent);
    logic signed [SAMPLE_W:0] doubled;
    logic signed [SAMPLE_W:0] rounded;
    doubled = $signed({value, 1'b0}) >>> exponent;
    rounded = (doubled + 17'sd1) >>> 1;
    if (rounded > 17'sd127) begin
      return 8'h7F;
    end else if (rounded < -17'sd128) begin
      return 8'h80;
    end
    return rounded[MANT_W-1:0];
  endfunction

  // STAGE CONTROL
  assign load_s2  = !valid_s2 || out_ready;
  assign load_s1  = !valid_s1 || load_s2;
  assign in_ready = load_s1;

  // EXPONENT STAGE
  always_comb begin
    group_mask = '0;
    for (int r = 0; r < NUM_RX; r++) begin
      group_mask = group_mask | need_mask(in_i[r]) | need_mask(in_q[r]);
    end
    group_exponent = '0;
    for (int e = 0; e < MAX_EXPONENT; e++) begin
      if (group_mask[e]) begin
        group_exponent = GEXP_W'(e + 1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (load_s1) begin
      valid_s1 <= in_valid;
    end
  end

  // The input stage loads whenever it can take a group, so the input valid reaches only the
  // valid flop and never the data enables.
  always_ff @(posedge clk) begin
    if (load_s1) begin
      in_phase_s1   <= in_i;
      quadrature_s1 <= in_q;
      exponent_s1   <= group_exponent;
      tag_s1        <= in_tag;
    end
  end

  // MANTISSA STAGE
  always_comb begin
    for (int r = 0; r < NUM_RX; r++) begin
      group_mantissa[2*r]   = round_saturate(in_phase_s1[r], exponent_s1);
      group_mantissa[2*r+1] = round_saturate(quadrature_s1[r], exponent_s1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (load_s2) begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s2 && valid_s1) begin
      mantissa_s2 <= group_mantissa;
      exponent_s2 <= exponent_s1;
      tag_s2      <= tag_s1;
    end
  end

  assign out_valid    = valid_s2;
  assign out_mantissa = mantissa_s2;
  assign out_exponent = exponent_s2;
  assign out_tag      = tag_s2;

endmodule
