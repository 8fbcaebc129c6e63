// Input normalization of the core from the block's magnitude hint.
module ctg_fft_input
  import ctg_fft_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  logic                            in_first,
    input  logic             [  SIZE_W-1:0] in_log2_size,
    input  logic             [SAMPLE_W-2:0] in_magnitude,
    input  ctg_fft_sample_t  [         1:0] in_data,
    output ctg_fft_element_t                out_upper,
    output ctg_fft_element_t                out_lower
);

  logic                           valid_q;
  logic                           first_q;
  logic             [        1:0] out_load_q;  // [lower, upper element]
  ctg_fft_sample_t  [        1:0] data_q;
  logic             [ SIZE_W-1:0] size_q;
  logic             [SHIFT_W-1:0] shift_q;
  logic             [SHIFT_W-1:0] block_shift;
  logic             [  LEN_W-1:0] hint_length;
  ctg_fft_element_t               out_upper_q;
  ctg_fft_element_t               out_lower_q;

  // BLOCK SHIFT
  // (17 - g0) - len(H), with the second guard bit when the first stage is the lone one
  assign hint_length = bit_length(MAG_W'(in_magnitude));
  assign block_shift = SHIFT_W'(MAG_W - 1) - SHIFT_W'(in_log2_size[0]) - SHIFT_W'(hint_length);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_q  <= '0;
      shift_q <= '0;
    end else if (in_valid && in_first) begin
      size_q  <= in_log2_size;
      shift_q <= block_shift;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      first_q <= 1'b0;
    end else begin
      valid_q <= in_valid;
      first_q <= in_valid && in_first;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_q <= '0;
    end else if (in_valid) begin
      data_q <= in_data;
    end
  end

  // SHIFT
  // Kept copies of the valid bit, one for each output element
  for (genvar c = 0; c < 2; c++) begin : g_out_load
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_load_q[c] <= 1'b0;
      end else begin
        out_load_q[c] <= in_valid;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_upper_q <= '0;
      out_lower_q <= '0;
    end else begin
      out_upper_q.tag.valid <= valid_q;
      out_lower_q.tag.valid <= valid_q;
      out_upper_q.tag.first <= first_q;
      out_lower_q.tag.first <= 1'b0;
      if (out_load_q[0]) begin
        out_upper_q.tag.log2_size <= size_q;
        out_upper_q.tag.exponent  <= -SUB_EXP_W'(shift_q);
        out_upper_q.word.re       <= WORD_W'(data_q[0].re) <<< shift_q;
        out_upper_q.word.im       <= WORD_W'(data_q[0].im) <<< shift_q;
      end
      if (out_load_q[1]) begin
        out_lower_q.tag.log2_size <= size_q;
        out_lower_q.tag.exponent  <= -SUB_EXP_W'(shift_q);
        out_lower_q.word.re       <= WORD_W'(data_q[1].re) <<< shift_q;
        out_lower_q.word.im       <= WORD_W'(data_q[1].im) <<< shift_q;
      end
    end
  end

  assign out_upper = out_upper_q;
  assign out_lower = out_lower_q;

endmodule
