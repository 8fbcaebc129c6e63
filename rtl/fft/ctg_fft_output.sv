// Output stage of the core: block end and the aligned block exponent.
module ctg_fft_output
  import ctg_fft_pkg::*;
#(
    parameter int unsigned LOG2_MAX = 10
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  ctg_fft_element_t                   in_upper,
    input  ctg_fft_element_t                   in_lower,
    output logic                               out_valid,
    output logic                               out_first,
    output logic                               out_last,
    output logic             [     SIZE_W-1:0] out_log2_size,
    output ctg_fft_word_t    [            1:0] out_data,
    output logic signed      [  SUB_EXP_W-1:0] out_exponent,
    output logic signed      [BLOCK_EXP_W-1:0] out_block_exponent
);

  localparam int unsigned COUNT_W = LOG2_MAX - 1;
  localparam int unsigned NEED_W = SUB_EXP_W + 1;

  typedef logic signed [NEED_W-1:0] need_t;

  typedef struct packed {
    logic                        valid;
    logic                        first;
    logic                        last;
    logic [SIZE_W-1:0]           log2_size;
    logic signed [SUB_EXP_W-1:0] exponent;
    ctg_fft_word_t [1:0]         data;
  } pair_t;

  logic         [    COUNT_W-1:0] count_q;
  logic         [    COUNT_W-1:0] count;
  logic         [    COUNT_W-1:0] count_end;
  pair_t                          magnitude_pair_q;
  logic         [      MAG_W-1:0] magnitude_q;
  pair_t                          need_pair_q;
  logic         [            1:0] need_load_q;  // [element 1, element 0 and fields]
  logic         [            1:0] out_load_q;  // [element 1, element 0 and fields]
  need_t                          need_q;
  need_t                          running_q;
  need_t                          running;
  need_t                          block;
  pair_t                          out_pair_q;
  logic signed  [BLOCK_EXP_W-1:0] block_exponent_q;

  // The lower tag repeats the upper one
  ctg_fft_tag_t                   unused_lower_tag;

  assign unused_lower_tag = in_lower.tag;

  // PAIR COUNT
  assign count            = in_upper.tag.first ? '0 : count_q;
  assign count_end        = COUNT_W'((1 << (in_upper.tag.log2_size - 1'b1)) - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (in_upper.tag.valid) begin
      count_q <= count + 1'b1;
    end
  end

  // MAGNITUDE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      magnitude_pair_q <= '0;
      magnitude_q      <= '0;
    end else begin
      magnitude_pair_q.valid <= in_upper.tag.valid;
      if (in_upper.tag.valid) begin
        magnitude_pair_q.first <= in_upper.tag.first;
        magnitude_pair_q.last <= count == count_end;
        magnitude_pair_q.log2_size <= in_upper.tag.log2_size;
        magnitude_pair_q.exponent <= in_upper.tag.exponent;
        magnitude_pair_q.data <= {in_lower.word, in_upper.word};
        magnitude_q <= element_magnitude(in_upper.word) | element_magnitude(in_lower.word);
      end
    end
  end

  // EXPONENT NEEDED BY THE PAIR
  logic [LEN_W-1:0] magnitude_length;

  assign magnitude_length = bit_length(magnitude_q);

  // The two later stages load on kept copies of the valid bit, one per element
  for (genvar c = 0; c < 2; c++) begin : g_load
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        need_load_q[c] <= 1'b0;
        out_load_q[c]  <= 1'b0;
      end else begin
        need_load_q[c] <= in_upper.tag.valid;
        out_load_q[c]  <= magnitude_pair_q.valid;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_pair_q <= '0;
      need_q      <= '0;
    end else begin
      need_pair_q.valid <= magnitude_pair_q.valid;
      if (need_load_q[0]) begin
        need_pair_q.first <= magnitude_pair_q.first;
        need_pair_q.last <= magnitude_pair_q.last;
        need_pair_q.log2_size <= magnitude_pair_q.log2_size;
        need_pair_q.exponent <= magnitude_pair_q.exponent;
        need_pair_q.data[0] <= magnitude_pair_q.data[0];
        need_q <= need_t'(magnitude_pair_q.exponent) + need_t'(magnitude_length) - need_t'(MAG_W);
      end
      if (need_load_q[1]) begin
        need_pair_q.data[1] <= magnitude_pair_q.data[1];
      end
    end
  end

  // BLOCK MAXIMUM
  assign running = (need_pair_q.first || (need_q > running_q)) ? need_q : running_q;
  assign block   = (running < need_t'(EXP_MIN)) ? need_t'(EXP_MIN) : running;

  // The block exponent never exceeds 9, so its top bits only repeat the sign
  logic [NEED_W-BLOCK_EXP_W-1:0] unused_block_sign;

  assign unused_block_sign = block[NEED_W-1:BLOCK_EXP_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= '0;
    end else if (need_pair_q.valid) begin
      running_q <= running;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pair_q       <= '0;
      block_exponent_q <= '0;
    end else begin
      out_pair_q.valid <= need_pair_q.valid;
      if (out_load_q[0]) begin
        out_pair_q.first     <= need_pair_q.first;
        out_pair_q.last      <= need_pair_q.last;
        out_pair_q.log2_size <= need_pair_q.log2_size;
        out_pair_q.exponent  <= need_pair_q.exponent;
        out_pair_q.data[0]   <= need_pair_q.data[0];
      end
      if (out_load_q[1]) begin
        out_pair_q.data[1] <= need_pair_q.data[1];
      end
      if (need_pair_q.valid && need_pair_q.last) begin
        block_exponent_q <= block[BLOCK_EXP_W-1:0];
      end
    end
  end

  assign out_valid          = out_pair_q.valid;
  assign out_first          = out_pair_q.first;
  assign out_last           = out_pair_q.last;
  assign out_log2_size      = out_pair_q.log2_size;
  assign out_data           = out_pair_q.data;
  assign out_exponent       = out_pair_q.exponent;
  assign out_block_exponent = block_exponent_q;

endmodule
