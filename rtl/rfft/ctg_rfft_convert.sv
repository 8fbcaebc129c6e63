// Alignment of one FFT bin to the block exponent and conversion to the cube scale.
module ctg_rfft_convert
  import ctg_pkg::*;
  import ctg_fft_pkg::WORD_W;
  import ctg_fft_pkg::SUB_EXP_W;
  import ctg_fft_pkg::BLOCK_EXP_W;
  import ctg_fft_pkg::ctg_fft_word_t;
(
    input logic core_clk,
    input logic core_rst_n,
    input logic in_valid,
    input ctg_fft_word_t in_word,
    input logic signed [SUB_EXP_W-1:0] in_exponent,
    input logic signed [BLOCK_EXP_W-1:0] in_block_exponent,
    input logic [3:0] in_range_shift,
    output logic [1:0][SAMPLE_W-1:0] out_sample  // [I = 1, Q = 0], five cycles on
);

  localparam int unsigned DIFF_W = SUB_EXP_W + 1;
  localparam int unsigned RIGHT_MAX = WORD_W + 2;  // longer shifts give the same result
  localparam int unsigned WIDE_W = WORD_W + 10;  // room for a left shift by 9

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [WORD_W-1:0] word_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  logic                      align_valid_q;
  word_t [1:0]               align_word_q;
  diff_t                     align_shift_q;
  diff_t                     cube_shift_q;
  logic                      shifted_valid_q;
  word_t [1:0]               shifted_q;
  logic  [1:0]               shifted_round_q;
  diff_t                     shifted_cube_q;
  logic                      aligned_valid_q;
  word_t [1:0]               aligned_q;
  diff_t                     aligned_cube_q;
  logic                      scaled_valid_q;
  wide_t [1:0]               scaled_q;
  logic  [1:0]               scaled_round_q;
  logic  [1:0][SAMPLE_W-1:0] out_q;

  // SHIFT AMOUNTS
  // e - E aligns the bin, E - RANGE_SHIFT takes it to the cube scale
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      align_valid_q <= 1'b0;
      align_word_q  <= '0;
      align_shift_q <= '0;
      cube_shift_q  <= '0;
    end else begin
      align_valid_q <= in_valid;
      if (in_valid) begin
        align_word_q  <= {in_word.re, in_word.im};
        align_shift_q <= diff_t'(in_exponent) - diff_t'(in_block_exponent);
        cube_shift_q  <= diff_t'(in_block_exponent) - diff_t'({1'b0, in_range_shift});
      end
    end
  end

  // ALIGN
  // A left shift never overflows, because E covers every bin of the block.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      shifted_valid_q <= 1'b0;
      shifted_q       <= '0;
      shifted_round_q <= '0;
      shifted_cube_q  <= '0;
    end else begin
      shifted_valid_q <= align_valid_q;
      if (align_valid_q) begin
        shifted_cube_q <= cube_shift_q;
        for (int unsigned c = 0; c < 2; c++) begin
          if (align_shift_q >= 0) begin
            shifted_q[c]       <= align_word_q[c] <<< align_shift_q;
            shifted_round_q[c] <= 1'b0;
          end else begin
            shifted_q[c]       <= word_t'(wide_t'(align_word_q[c]) >>> right_amount(align_shift_q));
            shifted_round_q[c] <= round_bit(wide_t'(align_word_q[c]), right_amount(align_shift_q));
          end
        end
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      aligned_valid_q <= 1'b0;
      aligned_q       <= '0;
      aligned_cube_q  <= '0;
    end else begin
      aligned_valid_q <= shifted_valid_q;
      if (shifted_valid_q) begin
        aligned_cube_q <= shifted_cube_q;
        for (int unsigned c = 0; c < 2; c++) begin
          aligned_q[c] <=
              WORD_W'(saturate(wide_t'(shifted_q[c]) + wide_t'(shifted_round_q[c]), WORD_W));
        end
      end
    end
  end

  // CUBE SCALE
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      scaled_valid_q <= 1'b0;
      scaled_q       <= '0;
      scaled_round_q <= '0;
    end else begin
      scaled_valid_q <= aligned_valid_q;
      if (aligned_valid_q) begin
        for (int unsigned c = 0; c < 2; c++) begin
          if (aligned_cube_q >= 0) begin
            scaled_q[c]       <= wide_t'(aligned_q[c]) <<< aligned_cube_q;
            scaled_round_q[c] <= 1'b0;
          end else begin
            scaled_q[c]       <= wide_t'(aligned_q[c]) >>> right_amount(aligned_cube_q);
            scaled_round_q[c] <= round_bit(wide_t'(aligned_q[c]), right_amount(aligned_cube_q));
          end
        end
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_q <= '0;
    end else if (scaled_valid_q) begin
      for (int unsigned c = 0; c < 2; c++) begin
        out_q[c] <= SAMPLE_W'(saturate(scaled_q[c] + wide_t'(scaled_round_q[c]), SAMPLE_W));
      end
    end
  end

  assign out_sample = out_q;

  // FUNCTIONS

  function automatic logic [4:0] right_amount(input diff_t shift);
    diff_t amount;
    amount = -shift;
    return (amount > diff_t'(RIGHT_MAX)) ? 5'(RIGHT_MAX) : amount[4:0];
  endfunction

  // Bit k - 1 of the value, the half LSB of a right shift by k
  function automatic logic round_bit(input wide_t value, input logic [4:0] amount);
    return value[amount-1'b1];
  endfunction

  function automatic wide_t saturate(input wide_t value, input int unsigned width);
    wide_t top;
    wide_t bottom;
    top    = (wide_t'(1) <<< (width - 1)) - 1'b1;
    bottom = -(wide_t'(1) <<< (width - 1));
    if (value > top) begin
      return top;
    end else if (value < bottom) begin
      return bottom;
    end
    return value;
  endfunction

endmodule
