// Radix-2 butterfly of one stage, with the -j rotation of BF2II and one-bit scaling.
module ctg_fft_butterfly
  import ctg_fft_pkg::*;
#(
    parameter int unsigned SPAN_LOG2  = 0,
    parameter int unsigned ACTIVE_MIN = 1,
    parameter bit          SECOND     = 1'b0,  // the stage is the second of a radix-2^2 pair
    parameter bit          SCALED     = 1'b0   // later blocks scale by one bit in this stage
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  ctg_fft_element_t               in_upper,
    input  ctg_fft_element_t               in_lower,
    input  logic             [SPAN_LOG2:0] in_index,
    output ctg_fft_element_t               out_upper,
    output ctg_fft_element_t               out_lower,
    output logic             [SPAN_LOG2:0] out_index,
    input  logic             [        1:0] in_load,    // kept copies of the input valid
    output logic             [        1:0] out_load    // kept copies of the output valid
);

  typedef logic signed [WORD_W:0] sum_t;

  logic                           active;
  logic                           first_active;
  logic                           rotate;
  logic                           scale;
  sum_t                           lower_re;
  sum_t                           lower_im;
  sum_t                           sum_upper_re_q;
  sum_t                           sum_upper_im_q;
  sum_t                           sum_lower_re_q;
  sum_t                           sum_lower_im_q;
  logic                           scale_q;
  ctg_fft_tag_t                   tag_q;
  logic             [SPAN_LOG2:0] index_q;
  ctg_fft_element_t               out_upper_q;
  ctg_fft_element_t               out_lower_q;
  logic             [SPAN_LOG2:0] out_index_q;
  logic             [        1:0] out_load_q;  // [lower, upper element]

  // The lower tag repeats the upper one
  ctg_fft_tag_t                   unused_lower_tag;

  assign unused_lower_tag = in_lower.tag;

  // MODE OF THE PAIR
  assign active = in_upper.tag.log2_size >= SIZE_W'(ACTIVE_MIN);
  assign first_active = in_upper.tag.log2_size == SIZE_W'(ACTIVE_MIN);

  // The first stage of an odd size is the lone radix-2 stage, which never rotates.
  assign rotate = SECOND && active && !(first_active && in_upper.tag.log2_size[0])
      && in_index[SPAN_LOG2];
  assign scale = SCALED && active && !first_active;

  // -j q is (Im q, -Re q), folded into the adds
  assign lower_re = rotate ? sum_t'(in_lower.word.im) : sum_t'(in_lower.word.re);
  assign lower_im = rotate ? -sum_t'(in_lower.word.re) : sum_t'(in_lower.word.im);

  // SUM AND DIFFERENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else begin
      tag_q <= in_upper.tag;
    end
  end

  // in_load repeats in_upper.tag.valid, one copy for each output element
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_upper_re_q <= '0;
      sum_upper_im_q <= '0;
      scale_q        <= 1'b0;
      index_q        <= '0;
    end else if (in_load[0]) begin
      scale_q <= scale;
      index_q <= in_index;
      if (active) begin
        sum_upper_re_q <= sum_t'(in_upper.word.re) + lower_re;
        sum_upper_im_q <= sum_t'(in_upper.word.im) + lower_im;
      end else begin
        sum_upper_re_q <= sum_t'(in_upper.word.re);
        sum_upper_im_q <= sum_t'(in_upper.word.im);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_lower_re_q <= '0;
      sum_lower_im_q <= '0;
    end else if (in_load[1]) begin
      if (active) begin
        sum_lower_re_q <= sum_t'(in_upper.word.re) - lower_re;
        sum_lower_im_q <= sum_t'(in_upper.word.im) - lower_im;
      end else begin
        sum_lower_re_q <= sum_t'(in_lower.word.re);
        sum_lower_im_q <= sum_t'(in_lower.word.im);
      end
    end
  end

  // SCALE OR SATURATE
  // Kept copies of the valid bit, one for each output element here and one for each in the
  // consumer's first register stage
  for (genvar c = 0; c < 2; c++) begin : g_out_load
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_load_q[c] <= 1'b0;
      end else begin
        out_load_q[c] <= in_upper.tag.valid;
      end
    end

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_load[c] <= 1'b0;
      end else begin
        out_load[c] <= tag_q.valid;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_upper_q <= '0;
      out_lower_q <= '0;
      out_index_q <= '0;
    end else begin
      out_upper_q.tag       <= tag_q;
      out_lower_q.tag       <= tag_q;
      out_lower_q.tag.first <= 1'b0;
      if (out_load_q[0]) begin
        out_index_q <= index_q;
        if (scale_q) begin
          out_upper_q.tag.exponent <= tag_q.exponent + 1'b1;
          out_upper_q.word.re      <= saturate_word(halve_round(sum_upper_re_q));
          out_upper_q.word.im      <= saturate_word(halve_round(sum_upper_im_q));
        end else begin
          out_upper_q.word.re <= saturate_word(sum_upper_re_q);
          out_upper_q.word.im <= saturate_word(sum_upper_im_q);
        end
      end
      if (out_load_q[1]) begin
        if (scale_q) begin
          out_lower_q.tag.exponent <= tag_q.exponent + 1'b1;
          out_lower_q.word.re      <= saturate_word(halve_round(sum_lower_re_q));
          out_lower_q.word.im      <= saturate_word(halve_round(sum_lower_im_q));
        end else begin
          out_lower_q.word.re <= saturate_word(sum_lower_re_q);
          out_lower_q.word.im <= saturate_word(sum_lower_im_q);
        end
      end
    end
  end

  assign out_upper = out_upper_q;
  assign out_lower = out_lower_q;
  assign out_index = out_index_q;

endmodule
