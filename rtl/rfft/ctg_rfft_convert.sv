// Conversion of one FFT bin with its own exponent to the cube scale, rounded once.
module ctg_rfft_convert
  import ctg_pkg::*;
  import ctg_fft_pkg::WORD_W;
  import ctg_fft_pkg::SUB_EXP_W;
  import ctg_fft_pkg::ctg_fft_word_t;
(
    input logic core_clk,
    input logic core_rst_n,
    input logic [1:0] in_valid,  // one copy per component, [I = 1, Q = 0]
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

  // Separate left and right amounts, so each drives one shifter
  typedef struct packed {
    logic                left;
    logic [AMOUNT_W-1:0] left_amount;
    logic [AMOUNT_W-1:0] right_amount;
  } shift_t;

  diff_t  difference;
  shift_t shift_in;

  // SHIFT AMOUNT
  // d = e - RANGE_SHIFT, clamped where a longer shift gives the same result
  assign difference = diff_t'(in_exponent) - diff_t'({1'b0, in_range_shift});

  always_comb begin
    shift_in = '0;
    if (difference >= 0) begin
      shift_in.left = 1'b1;
      shift_in.left_amount = (difference > diff_t'(LEFT_MAX)) ? AMOUNT_W'(LEFT_MAX)
          : AMOUNT_W'(difference);
    end else begin
      shift_in.right_amount = (-difference > diff_t'(RIGHT_MAX)) ? AMOUNT_W'(RIGHT_MAX)
          : AMOUNT_W'(-difference);
    end
  end

  // COMPONENTS
  // I and Q run on their own valid copies, which keeps each enable to one component.
  for (genvar c = 0; c < 2; c++) begin : g_component
    word_t                 value;
    logic                  shift_valid_q;
    word_t                 shift_word_q;
    shift_t                shift_q;
    wide_t                 right_shifted;
    logic                  scaled_valid_q;
    wide_t                 scaled_q;
    logic                  scaled_round_q;
    logic   [SAMPLE_W-1:0] out_q;

    assign value = (c == 1) ? in_word.re : in_word.im;

    (* keep *)
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        shift_valid_q <= 1'b0;
        shift_word_q  <= '0;
        shift_q       <= '0;
      end else begin
        shift_valid_q <= in_valid[c];
        if (in_valid[c]) begin
          shift_word_q <= value;
          shift_q      <= shift_in;
        end
      end
    end

    // SHIFT
    // The right shift keeps one fraction bit, which is the rounding bit.
    assign right_shifted = (wide_t'(shift_word_q) <<< 1) >>> shift_q.right_amount;

    (* keep *)
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        scaled_valid_q <= 1'b0;
        scaled_q       <= '0;
        scaled_round_q <= 1'b0;
      end else begin
        scaled_valid_q <= shift_valid_q;
        if (shift_valid_q) begin
          if (shift_q.left) begin
            scaled_q       <= wide_t'(shift_word_q) <<< shift_q.left_amount;
            scaled_round_q <= 1'b0;
          end else begin
            scaled_q       <= right_shifted >>> 1;
            scaled_round_q <= right_shifted[0];
          end
        end
      end
    end

    // ROUND AND SATURATE
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        out_q <= '0;
      end else if (scaled_valid_q) begin
        out_q <= saturate(scaled_q + wide_t'(scaled_round_q));
      end
    end

    assign out_sample[c] = out_q;
  end

  // FUNCTIONS

  function automatic logic [SAMPLE_W-1:0] saturate(input wide_t value);
    if (value > wide_t'((1 << (SAMPLE_W - 1)) - 1)) begin
      return SAMPLE_W'((1 << (SAMPLE_W - 1)) - 1);
    end else if (value < -wide_t'(1 << (SAMPLE_W - 1))) begin
      return SAMPLE_W'(1 << (SAMPLE_W - 1));
    end
    return value[SAMPLE_W-1:0];
  endfunction

endmodule
