// Block-floating-point decoder for one group of sixteen lanes.
module ctg_bfp_decoder
  import ctg_pkg::*;
#(
    parameter  int unsigned TAG_W       = 1,
    localparam int unsigned GROUP_BYTES = 2 * NUM_RX
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    output logic in_ready,
    input logic [GROUP_BYTES-1:0][MANT_W-1:0] in_mantissa,  // byte 2r is I, 2r + 1 is Q of lane r
    input logic [GEXP_W-1:0] in_exponent,
    input logic [TAG_W-1:0] in_tag,
    output logic out_valid,
    input logic out_ready,
    output logic [NUM_RX-1:0][SAMPLE_W-1:0] out_i,
    output logic [NUM_RX-1:0][SAMPLE_W-1:0] out_q,
    output logic [TAG_W-1:0] out_tag
);

  localparam logic [GEXP_W-1:0] MAX_EXPONENT = GEXP_W'(8);

  logic                            valid_s1;
  logic [NUM_RX-1:0][SAMPLE_W-1:0] in_phase_s1;
  logic [NUM_RX-1:0][SAMPLE_W-1:0] quadrature_s1;
  logic [ TAG_W-1:0]               tag_s1;

  logic                            load_s1;
  logic [GEXP_W-1:0]               shift;
  logic [NUM_RX-1:0][SAMPLE_W-1:0] group_i;
  logic [NUM_RX-1:0][SAMPLE_W-1:0] group_q;

  // SCALE
  // The encoder never writes an exponent above 8. A larger one, read from a corrupted
  // record, is taken as 8 so the result still fits in 16 bits.
  assign shift = (in_exponent > MAX_EXPONENT) ? MAX_EXPONENT : in_exponent;

  function automatic logic [SAMPLE_W-1:0] scale(input logic signed [MANT_W-1:0] mantissa,
                                                input logic [GEXP_W-1:0] exponent);
    logic signed [SAMPLE_W-1:0] extended;
    extended = SAMPLE_W'(mantissa);
    return extended <<< exponent;
  endfunction

  always_comb begin
    for (int r = 0; r < NUM_RX; r++) begin
      group_i[r] = scale(in_mantissa[2*r], shift);
      group_q[r] = scale(in_mantissa[2*r+1], shift);
    end
  end

  // OUTPUT STAGE
  assign load_s1  = !valid_s1 || out_ready;
  assign in_ready = load_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (load_s1) begin
      valid_s1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s1 && in_valid) begin
      in_phase_s1   <= group_i;
      quadrature_s1 <= group_q;
      tag_s1        <= in_tag;
    end
  end

  assign out_valid = valid_s1;
  assign out_i     = in_phase_s1;
  assign out_q     = quadrature_s1;
  assign out_tag   = tag_s1;

endmodule
