// Word formats and arithmetic helpers of the streaming FFT core.
package ctg_fft_pkg;

  // WIDTHS
  localparam int unsigned SAMPLE_W = ctg_pkg::SAMPLE_W;
  localparam int unsigned WORD_W = ctg_pkg::FFT_W;
  localparam int unsigned MAG_W = WORD_W - 1;
  localparam int unsigned LEN_W = 5;  // len() of a magnitude, 0 to 17
  localparam int unsigned SIZE_W = 4;
  localparam int unsigned SUB_EXP_W = 6;  // exponent of one sub-block
  localparam int unsigned BLOCK_EXP_W = ctg_pkg::FFT_EXP_W;  // aligned exponent of the block
  localparam int unsigned SHIFT_W = 6;  // normalization shift, -2 to 16
  localparam int unsigned TWIDDLE_W = 18;
  localparam int unsigned TWIDDLE_FRAC_W = 16;
  localparam int unsigned PRODUCT_W = WORD_W + TWIDDLE_W;

  // NUMBERS
  localparam int signed EXP_MIN = -16;
  localparam int unsigned NORM_SPAN_MAX = 32;  // stages with sub-blocks of 64 or fewer normalize

  // TYPES
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } ctg_fft_sample_t;

  typedef struct packed {
    logic signed [WORD_W-1:0] re;
    logic signed [WORD_W-1:0] im;
  } ctg_fft_word_t;

  // Sideband that travels with every element through the delay lines
  typedef struct packed {
    logic                        valid;
    logic                        first;
    logic [SIZE_W-1:0]           log2_size;
    logic signed [SUB_EXP_W-1:0] exponent;
  } ctg_fft_tag_t;

  typedef struct packed {
    ctg_fft_tag_t  tag;
    ctg_fft_word_t word;
  } ctg_fft_element_t;

  localparam int unsigned ELEMENT_W = $bits(ctg_fft_element_t);

  // HELPERS

  function automatic logic [MAG_W-1:0] word_magnitude(input logic signed [WORD_W-1:0] value);
    return value[WORD_W-1] ? ~value[MAG_W-1:0] : value[MAG_W-1:0];
  endfunction

  function automatic logic [MAG_W-1:0] element_magnitude(input ctg_fft_word_t word);
    return word_magnitude(word.re) | word_magnitude(word.im);
  endfunction

  function automatic logic [LEN_W-1:0] bit_length(input logic [MAG_W-1:0] value);
    logic [LEN_W-1:0] length;
    length = '0;
    for (int unsigned i = 0; i < MAG_W; i++) begin
      if (value[i]) begin
        length = LEN_W'(i + 1);
      end
    end
    return length;
  endfunction

  // floor((value + 1) / 2) of a 19-bit sum. The result needs 19 bits only for
  // 2^18 - 1, which a rotated butterfly can reach.
  function automatic logic signed [WORD_W:0] halve_round(input logic signed [WORD_W:0] value);
    logic signed [WORD_W:0] half;
    half = value >>> 1;
    return half + $signed({{WORD_W{1'b0}}, value[0]});
  endfunction

  function automatic logic signed [WORD_W-1:0] saturate_word(input logic signed [WORD_W:0] value);
    logic signed [WORD_W-1:0] result;
    if (value[WORD_W] != value[WORD_W-1]) begin
      result = value[WORD_W] ? {1'b1, {(WORD_W - 1) {1'b0}}} : {1'b0, {(WORD_W - 1) {1'b1}}};
    end else begin
      result = value[WORD_W-1:0];
    end
    return result;
  endfunction

endpackage
