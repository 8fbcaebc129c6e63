// Conversion of one FFT bin with its own exponent to the cube scale, rounded once.
module ctg_rfft_convert
  import ctg_pkg::*;
  import ctg_fft_pkg::WORD_W;
  import ctg_fft_pkg::SUB_EXP_W;
  import ctg_fft_pkg::ctg_fft_word_t;
(
    input logic core_clk,
    input logic core_rst_n,
    input logic in_valid,
    input ctg_fft_word_t in_word,
    input logic signed [SUB_EXP_W-1:0] in_exponent,
    input logic [3:0] in_range_shift,
    output logic [1:0][SAMPLE_W-1:0] out_sample  // [I = 1, Q = 0], three cycles on
);

  localparam int unsigned DIFF_W = SUB_EXP_W + 1;
  localparam int unsigned LEFT_MAX = SAMPLE_W;  // saturates any non-zero word
  localparam int unsigned RIGHT_MAX = WORD_W;  // rounds any word to zero
  localparam int unsigned AMOUNT_W = $clog2(RIGHT_MAX + 1);
  localparam int unsigned WIDE_W = WORD_W + LEFT_MAX + 1;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [WORD_W-1:0] word_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  // One copy of the shift per component, so each drives one shifter
  typedef struct packed {
    logic                left;
    logic [AMOUNT_W-1:0] amount;
  } shift_t;

  logic                      shift_valid_q;
  word_t [1:0]               shift_word_q;
  (* keep *) shift_t         shift_re_q;
  (* keep *) shift_t         shift_im_q;
  logic                      scaled_valid_q;
  wide_t [1:0]               scaled_q;
  logic  [1:0]               scaled_round_q;
  logic  [1:0][SAMPLE_W-1:0] out_q;
  diff_t                     difference;
  shift_t                    shift_in;

  // SHIFT AMOUNT
  // d = e - RANGE_SHIFT, clamped where a longer shift gives the same result
  assign difference = diff_t'(in_exponent) - diff_t'({1'b0, in_range_shift});

  always_comb begin
    shift_in = '0;
    if (difference >= 0) begin
      shift_in.left = 1'b1;
      shift_in.amount = (difference > diff_t'(LEFT_MAX)) ? AMOUNT_W'(LEFT_MAX)
          : AMOUNT_W'(difference);
    end else begin
      shift_in.amount = (-difference > diff_t'(RIGHT_MAX)) ? AMOUNT_W'(RIGHT_MAX)
          : AMOUNT_W'(-difference);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      shift_valid_q <= 1'b0;
      shift_word_q  <= '0;
      shift_re_q    <= '0;
      shift_im_q    <= '0;
    end else begin
      shift_valid_q <= in_valid;
      if (in_valid) begin
        shift_word_q <= {in_word.re, in_word.im};
        shift_re_q   <= shift_in;
        shift_im_q   <= shift_in;
      end
    end
  end

  // SHIFT
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      scaled_valid_q <= 1'b0;
      scaled_q       <= '0;
      scaled_round_q <= '0;
    end else begin
      scaled_valid_q <= shift_valid_q;
      if (shift_valid_q) begin
        for (int unsigned c = 0; c < 2; c++) begin
          scaled_q[c]       <= scale(shift_word_q[c], (c == 1) ? shift_re_q : shift_im_q);
          scaled_round_q[c] <= round_bit(shift_word_q[c], (c == 1) ? shift_re_q : shift_im_q);
        end
      end
    end
  end

  // ROUND AND SATURATE
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_q <= '0;
    end else if (scaled_valid_q) begin
      for (int unsigned c = 0; c < 2; c++) begin
        out_q[c] <= saturate(scaled_q[c] + wide_t'(scaled_round_q[c]));
      end
    end
  end

  assign out_sample = out_q;

  // FUNCTIONS

  function automatic wide_t scale(input word_t value, input shift_t shift);
    if (shift.left) begin
      return wide_t'(value) <<< shift.amount;
    end
    return wide_t'(value) >>> shift.amount;
  endfunction

  // Bit k - 1 of the word, the half LSB of a right shift by k
  function automatic logic round_bit(input word_t value, input shift_t shift);
    if (shift.left || (shift.amount == '0)) begin
      return 1'b0;
    end
    return value[shift.amount-1'b1];
  endfunction

  function automatic logic [SAMPLE_W-1:0] saturate(input wide_t value);
    if (value > wide_t'((1 << (SAMPLE_W - 1)) - 1)) begin
      return SAMPLE_W'((1 << (SAMPLE_W - 1)) - 1);
    end else if (value < -wide_t'(1 << (SAMPLE_W - 1))) begin
      return SAMPLE_W'(1 << (SAMPLE_W - 1));
    end
    return value[SAMPLE_W-1:0];
  endfunction

endmodule
