// Twiddle multiplication after a BF2II stage or the lone radix-2 stage.
module ctg_fft_rotate
  import ctg_fft_pkg::*;
  import ctg_fft_twiddle_pkg::*;
#(
    parameter int unsigned SPAN_LOG2  = 1,
    parameter int unsigned ACTIVE_MIN = 2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  ctg_fft_element_t               in_upper,
    input  ctg_fft_element_t               in_lower,
    input  logic             [SPAN_LOG2:0] in_index,
    input  logic             [        1:0] in_load,    // kept copies of the input valid
    output ctg_fft_element_t               out_upper,
    output ctg_fft_element_t               out_lower
);

  localparam int unsigned ANGLE_W = 10;  // table angle in 1/1024 turns
  localparam int unsigned ANGLE_SHIFT = ANGLE_W - 2 - SPAN_LOG2;
  localparam int unsigned QUARTER = 256;

  typedef logic signed [TWIDDLE_W-1:0] twiddle_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [PRODUCT_W:0] sum_t;

  typedef struct packed {
    twiddle_t re;
    twiddle_t im;
  } twiddle_pair_t;

  typedef struct packed {
    product_t re_re;
    product_t im_im;
    product_t re_im;
    product_t im_re;
  } products_t;

  typedef struct packed {
    sum_t re;
    sum_t im;
  } sums_t;

  logic             [SPAN_LOG2-1:0] position;
  logic                             odd_parent;
  logic                             active;
  logic                             lone;
  logic             [SPAN_LOG2+1:0] step_upper;
  logic             [SPAN_LOG2+1:0] step_lower;

  ctg_fft_element_t                 staged_upper_q;
  ctg_fft_element_t                 staged_lower_q;
  logic             [  ANGLE_W-1:0] angle_upper_q;
  logic             [  ANGLE_W-1:0] angle_lower_q;
  logic             [          7:0] far_offset_upper_q;  // copies for the second lookup
  logic             [          7:0] far_offset_lower_q;
  logic             [          7:0] far_offset_upper;
  logic             [          7:0] far_offset_lower;
  ctg_fft_element_t                 twiddle_upper_q;
  ctg_fft_element_t                 twiddle_lower_q;
  twiddle_pair_t                    factor_upper_q;
  twiddle_pair_t                    factor_lower_q;
  ctg_fft_tag_t                     product_upper_tag_q;
  ctg_fft_tag_t                     product_lower_tag_q;
  products_t                        product_upper_q;
  products_t                        product_lower_q;
  ctg_fft_tag_t                     sum_upper_tag_q;
  ctg_fft_tag_t                     sum_lower_tag_q;
  sums_t                            sum_upper_q;
  sums_t                            sum_lower_q;
  ctg_fft_element_t                 out_upper_q;
  ctg_fft_element_t                 out_lower_q;
  logic             [          3:0] staged_load_q;  // twiddle words and factors
  logic             [          7:0] twiddle_load_q;  // one per product
  logic             [          3:0] product_load_q;  // one per sum
  logic             [          1:0] sum_load_q;  // one per output element
  products_t                        product_upper;
  products_t                        product_lower;

  // TWIDDLE EXPONENT
  // BF2II: the upper child takes W^(n k1), the lower W^(n (k1 + 2)) of a 4 SPAN period.
  // Lone stage: W^n of a 2 SPAN period on the lower child, written as W^(2n) of 4 SPAN.
  assign position   = in_index[SPAN_LOG2-1:0];
  assign odd_parent = in_index[SPAN_LOG2];
  assign active     = in_upper.tag.log2_size >= SIZE_W'(ACTIVE_MIN);
  assign lone       = (in_upper.tag.log2_size == SIZE_W'(ACTIVE_MIN)) && in_upper.tag.log2_size[0];

  always_comb begin
    step_upper = '0;
    step_lower = '0;
    if (active && lone) begin
      step_lower = {1'b0, position, 1'b0};
    end else if (active) begin
      step_upper = odd_parent ? {2'b00, position} : '0;
      step_lower = {1'b0, position, 1'b0} + (odd_parent ? {2'b00, position} : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_upper_q <= '0;
      staged_lower_q <= '0;
      angle_upper_q  <= '0;
      angle_lower_q  <= '0;
    end else begin
      staged_upper_q.tag <= in_upper.tag;
      staged_lower_q.tag <= in_lower.tag;
      if (in_load[0]) begin
        staged_upper_q.word <= in_upper.word;
        angle_upper_q       <= ANGLE_W'(step_upper) << ANGLE_SHIFT;
      end
      if (in_load[1]) begin
        staged_lower_q.word <= in_lower.word;
        angle_lower_q       <= ANGLE_W'(step_lower) << ANGLE_SHIFT;
      end
    end
  end

  // LOAD ENABLES
  // Each register group below loads on its own copy of the valid bit, so no valid flop
  // drives more than about 40 enables. The copies are kept apart in synthesis.
  for (genvar c = 0; c < 4; c++) begin : g_staged_load
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        staged_load_q[c] <= 1'b0;
      end else begin
        staged_load_q[c] <= in_upper.tag.valid;
      end
    end
  end

  for (genvar c = 0; c < 8; c++) begin : g_twiddle_load
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        twiddle_load_q[c] <= 1'b0;
      end else begin
        twiddle_load_q[c] <= staged_upper_q.tag.valid;
      end
    end
  end

  for (genvar c = 0; c < 4; c++) begin : g_product_load
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        product_load_q[c] <= 1'b0;
      end else begin
        product_load_q[c] <= twiddle_upper_q.tag.valid;
      end
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_sum_load
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sum_load_q[c] <= 1'b0;
      end else begin
        sum_load_q[c] <= product_upper_tag_q.valid;
      end
    end
  end

  // The second table lookup of each factor reads its own copy of the angle offset
  assign far_offset_upper = 8'(ANGLE_W'(step_upper) << ANGLE_SHIFT);
  assign far_offset_lower = 8'(ANGLE_W'(step_lower) << ANGLE_SHIFT);

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_offset_upper_q <= '0;
      far_offset_lower_q <= '0;
    end else begin
      if (in_load[0]) begin
        far_offset_upper_q <= far_offset_upper;
      end
      if (in_load[1]) begin
        far_offset_lower_q <= far_offset_lower;
      end
    end
  end

  // TABLE LOOKUP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twiddle_upper_q <= '0;
      twiddle_lower_q <= '0;
      factor_upper_q  <= '0;
      factor_lower_q  <= '0;
    end else begin
      twiddle_upper_q.tag <= staged_upper_q.tag;
      twiddle_lower_q.tag <= staged_lower_q.tag;
      if (staged_load_q[0]) begin
        twiddle_upper_q.word <= staged_upper_q.word;
      end
      if (staged_load_q[1]) begin
        twiddle_lower_q.word <= staged_lower_q.word;
      end
      if (staged_load_q[2]) begin
        factor_upper_q <= factor(angle_upper_q, far_offset_upper_q);
      end
      if (staged_load_q[3]) begin
        factor_lower_q <= factor(angle_lower_q, far_offset_lower_q);
      end
    end
  end

  // PRODUCTS
  assign product_upper = multiply(twiddle_upper_q.word, factor_upper_q);
  assign product_lower = multiply(twiddle_lower_q.word, factor_lower_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_upper_tag_q <= '0;
      product_lower_tag_q <= '0;
      product_upper_q     <= '0;
      product_lower_q     <= '0;
    end else begin
      product_upper_tag_q <= twiddle_upper_q.tag;
      product_lower_tag_q <= twiddle_lower_q.tag;
      if (twiddle_load_q[0]) begin
        product_upper_q.re_re <= product_upper.re_re;
      end
      if (twiddle_load_q[1]) begin
        product_upper_q.im_im <= product_upper.im_im;
      end
      if (twiddle_load_q[2]) begin
        product_upper_q.re_im <= product_upper.re_im;
      end
      if (twiddle_load_q[3]) begin
        product_upper_q.im_re <= product_upper.im_re;
      end
      if (twiddle_load_q[4]) begin
        product_lower_q.re_re <= product_lower.re_re;
      end
      if (twiddle_load_q[5]) begin
        product_lower_q.im_im <= product_lower.im_im;
      end
      if (twiddle_load_q[6]) begin
        product_lower_q.re_im <= product_lower.re_im;
      end
      if (twiddle_load_q[7]) begin
        product_lower_q.im_re <= product_lower.im_re;
      end
    end
  end

  // SUMS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_upper_tag_q <= '0;
      sum_lower_tag_q <= '0;
      sum_upper_q     <= '0;
      sum_lower_q     <= '0;
    end else begin
      sum_upper_tag_q <= product_upper_tag_q;
      sum_lower_tag_q <= product_lower_tag_q;
      if (product_load_q[0]) begin
        sum_upper_q.re <= sum_t'(product_upper_q.re_re) - sum_t'(product_upper_q.im_im);
      end
      if (product_load_q[1]) begin
        sum_upper_q.im <= sum_t'(product_upper_q.re_im) + sum_t'(product_upper_q.im_re);
      end
      if (product_load_q[2]) begin
        sum_lower_q.re <= sum_t'(product_lower_q.re_re) - sum_t'(product_lower_q.im_im);
      end
      if (product_load_q[3]) begin
        sum_lower_q.im <= sum_t'(product_lower_q.re_im) + sum_t'(product_lower_q.im_re);
      end
    end
  end

  // ROUND AND SATURATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_upper_q <= '0;
      out_lower_q <= '0;
    end else begin
      out_upper_q.tag <= sum_upper_tag_q;
      out_lower_q.tag <= sum_lower_tag_q;
      if (sum_load_q[0]) begin
        out_upper_q.word.re <= round_product(sum_upper_q.re);
        out_upper_q.word.im <= round_product(sum_upper_q.im);
      end
      if (sum_load_q[1]) begin
        out_lower_q.word.re <= round_product(sum_lower_q.re);
        out_lower_q.word.im <= round_product(sum_lower_q.im);
      end
    end
  end

  assign out_upper = out_upper_q;
  assign out_lower = out_lower_q;

  // FUNCTIONS

  // W = cos - j sin from the quarter-wave table, quadrants 0 to 2. far_offset repeats the
  // low bits of angle.
  function automatic twiddle_pair_t factor(input logic [ANGLE_W-1:0] angle,
                                           input logic [7:0] far_offset);
    twiddle_pair_t result;
    twiddle_t      near_value;
    twiddle_t      far_value;
    near_value = twiddle_t'(twiddle_cos({1'b0, angle[7:0]}));
    far_value  = twiddle_t'(twiddle_cos(TWIDDLE_INDEX_W'(QUARTER - int'(far_offset))));
    case (angle[ANGLE_W-1:8])
      2'd0: begin
        result.re = near_value;
        result.im = -far_value;
      end
      2'd1: begin
        result.re = -far_value;
        result.im = -near_value;
      end
      default: begin
        result.re = -near_value;
        result.im = far_value;
      end
    endcase
    return result;
  endfunction

  function automatic products_t multiply(input ctg_fft_word_t word, input twiddle_pair_t w);
    products_t result;
    result.re_re = product_t'(word.re) * product_t'(w.re);
    result.im_im = product_t'(word.im) * product_t'(w.im);
    result.re_im = product_t'(word.re) * product_t'(w.im);
    result.im_re = product_t'(word.im) * product_t'(w.re);
    return result;
  endfunction

  function automatic logic signed [WORD_W-1:0] round_product(input sum_t value);
    sum_t                     rounded;
    logic signed [WORD_W-1:0] result;
    rounded = (value + (sum_t'(1) <<< (TWIDDLE_FRAC_W - 1))) >>> TWIDDLE_FRAC_W;
    if (rounded[PRODUCT_W:WORD_W-1] == '0 || rounded[PRODUCT_W:WORD_W-1] == '1) begin
      result = rounded[WORD_W-1:0];
    end else begin
      result = rounded[PRODUCT_W] ? {1'b1, {(WORD_W - 1) {1'b0}}} : {1'b0, {(WORD_W - 1) {1'b1}}};
    end
    return result;
  endfunction

endmodule
