// Sub-block normalization of one stage, from the maximum measured on the stage input.
module ctg_fft_normalize
  import ctg_fft_pkg::*;
#(
    parameter int unsigned SPAN_LOG2 = 0,
    parameter int unsigned ACTIVE_MIN = 1,
    parameter bit MEASURED = 1'b0,  // the stage normalizes sub-blocks after the first stage
    parameter int unsigned GUARD = 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  ctg_fft_element_t               measure_upper,  // stage input, before the commutator
    input  ctg_fft_element_t               measure_lower,
    input  ctg_fft_element_t               in_upper,       // commutator output
    input  ctg_fft_element_t               in_lower,
    output ctg_fft_element_t               out_upper,
    output ctg_fft_element_t               out_lower,
    output logic             [SPAN_LOG2:0] out_index,      // pair index in the parent sub-block
    output logic             [        1:0] out_load        // kept copies of the output valid
);

  localparam int unsigned SPAN = 1 << SPAN_LOG2;
  localparam int unsigned SHIFT_PAIR_W = 2 * SHIFT_W;

  typedef logic signed [SHIFT_W:0] shift_wide_t;

  ctg_fft_element_t                    delayed_upper;
  ctg_fft_element_t                    delayed_lower;
  logic             [     SPAN_LOG2:0] index_q;
  logic             [     SPAN_LOG2:0] index;
  logic                                measured_pair;
  logic                                block_start;
  logic signed      [     SHIFT_W-1:0] shift_hold_q;
  logic signed      [     SHIFT_W-1:0] shift;
  logic             [SHIFT_PAIR_W-1:0] fifo_out_data;
  logic                                fifo_push;
  logic                                fifo_in_ready;
  logic                                fifo_pop;
  logic                                fifo_out_valid;

  // SHIFT LOOKAHEAD
  if (MEASURED) begin : g_measure
    logic         [  SPAN_LOG2:0] measure_phase_q;
    logic         [  SPAN_LOG2:0] measure_phase;
    logic                         measure_pair;
    logic                         parent_end;
    logic         [    MAG_W-1:0] upper_or_q;
    logic         [    MAG_W-1:0] lower_or_q;
    logic         [    MAG_W-1:0] upper_magnitude;
    logic         [    MAG_W-1:0] lower_magnitude;
    logic         [    MAG_W-1:0] upper_or;
    logic         [    MAG_W-1:0] lower_or;
    logic                         result_valid_q;
    logic         [    MAG_W-1:0] upper_result_q;
    logic         [    MAG_W-1:0] lower_result_q;
    logic signed  [SUB_EXP_W-1:0] exponent_q;
    logic signed  [  SHIFT_W-1:0] upper_shift;
    logic signed  [  SHIFT_W-1:0] lower_shift;

    // The lower tag repeats the upper one
    ctg_fft_tag_t                 unused_lower_tag;

    assign unused_lower_tag = measure_lower.tag;

    assign measure_phase = measure_upper.tag.first ? '0 : measure_phase_q;
    assign measure_pair = measure_upper.tag.valid
        && (measure_upper.tag.log2_size > SIZE_W'(ACTIVE_MIN));
    assign parent_end = measure_pair && (measure_phase == {(SPAN_LOG2 + 1) {1'b1}});

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        measure_phase_q <= '0;
      end else if (measure_upper.tag.valid) begin
        measure_phase_q <= measure_phase + 1'b1;
      end
    end

    // Maximum of each child over the parent
    assign upper_magnitude = element_magnitude(measure_upper.word);
    assign lower_magnitude = element_magnitude(measure_lower.word);
    assign upper_or        = upper_magnitude | ((measure_phase == '0) ? '0 : upper_or_q);
    assign lower_or        = lower_magnitude | ((measure_phase == '0) ? '0 : lower_or_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        upper_or_q <= '0;
        lower_or_q <= '0;
      end else if (measure_pair) begin
        upper_or_q <= upper_or;
        lower_or_q <= lower_or;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        result_valid_q <= 1'b0;
      end else begin
        result_valid_q <= parent_end;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        upper_result_q <= '0;
        lower_result_q <= '0;
        exponent_q     <= '0;
      end else if (parent_end) begin
        upper_result_q <= upper_or;
        lower_result_q <= lower_or;
        exponent_q     <= measure_upper.tag.exponent;
      end
    end

    // Shift per child
    assign upper_shift = child_shift(upper_result_q, exponent_q);
    assign lower_shift = child_shift(lower_result_q, exponent_q);

    assign fifo_push   = result_valid_q;

    // Two-entry queue of shift pairs, where a push and a pop may meet in one cycle
    logic [SHIFT_PAIR_W-1:0] queue_q      [2];
    logic                    write_slot_q;
    logic                    read_slot_q;
    logic [             1:0] count_q;

    assign fifo_in_ready  = (count_q != 2'd2) || fifo_pop;
    assign fifo_out_valid = count_q != 2'd0;
    assign fifo_out_data  = queue_q[read_slot_q];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_q[0] <= '0;
        queue_q[1] <= '0;
      end else if (fifo_push) begin
        queue_q[write_slot_q] <= {lower_shift, upper_shift};
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_slot_q <= 1'b0;
        read_slot_q  <= 1'b0;
        count_q      <= '0;
      end else begin
        if (fifo_push) begin
          write_slot_q <= !write_slot_q;
        end
        if (fifo_pop) begin
          read_slot_q <= !read_slot_q;
        end
        if (fifo_push && !fifo_pop) begin
          count_q <= count_q + 1'b1;
        end else if (fifo_pop && !fifo_push) begin
          count_q <= count_q - 1'b1;
        end
      end
    end

    // The delay covers the parent, so both shifts are known before the first child arrives.
    ctg_fft_delay #(
        .WIDTH(ELEMENT_W),
        .DELAY(SPAN + 1)
    ) u_upper_delay (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_data (in_upper),
        .out_data(delayed_upper)
    );

    ctg_fft_delay #(
        .WIDTH(ELEMENT_W),
        .DELAY(SPAN + 1)
    ) u_lower_delay (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_data (in_lower),
        .out_data(delayed_lower)
    );

  end else begin : g_no_measure
    logic unused_measure;

    assign unused_measure = ^{measure_upper, measure_lower};
    assign fifo_push      = 1'b0;
    assign fifo_in_ready  = 1'b1;
    assign fifo_out_valid = 1'b0;
    assign fifo_out_data  = '0;
    assign delayed_upper  = in_upper;
    assign delayed_lower  = in_lower;
  end

  // PAIR INDEX
  assign index = delayed_upper.tag.first ? '0 : index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (delayed_upper.tag.valid) begin
      index_q <= index + 1'b1;
    end
  end

  // SHIFT OF THE CURRENT SUB-BLOCK
  assign measured_pair = MEASURED && delayed_upper.tag.valid
      && (delayed_upper.tag.log2_size > SIZE_W'(ACTIVE_MIN));
  if (SPAN_LOG2 == 0) begin : g_single
    assign block_start = 1'b1;
  end else begin : g_span
    assign block_start = (index[SPAN_LOG2-1:0] == '0);
  end

  always_comb begin
    shift = shift_hold_q;
    if (!measured_pair) begin
      shift = '0;
    end else if (block_start) begin
      shift = index[SPAN_LOG2] ? fifo_out_data[SHIFT_PAIR_W-1:SHIFT_W] : fifo_out_data[SHIFT_W-1:0];
    end
  end

  assign fifo_pop = measured_pair && block_start && index[SPAN_LOG2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_hold_q <= '0;
    end else if (measured_pair && block_start) begin
      shift_hold_q <= shift;
    end
  end

  // Queue status is read by the bound checker only
  logic unused_status;

  assign unused_status = ^{fifo_push, fifo_in_ready, fifo_pop, fifo_out_valid};

  // APPLY
  ctg_fft_element_t               shifted_upper_q;
  ctg_fft_element_t               shifted_lower_q;
  logic             [        1:0] round_upper_q;
  logic             [        1:0] round_lower_q;
  logic             [SPAN_LOG2:0] shifted_index_q;
  ctg_fft_element_t               out_upper_q;
  ctg_fft_element_t               out_lower_q;
  logic             [SPAN_LOG2:0] out_index_q;
  logic             [        1:0] out_load_q;  // [lower, upper element]

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shifted_upper_q <= '0;
      shifted_lower_q <= '0;
      round_upper_q   <= '0;
      round_lower_q   <= '0;
      shifted_index_q <= '0;
    end else begin
      shifted_upper_q.tag <= delayed_upper.tag;
      shifted_lower_q.tag <= delayed_lower.tag;
      if (delayed_upper.tag.valid) begin
        shifted_upper_q.tag.exponent <= delayed_upper.tag.exponent - SUB_EXP_W'(shift);
        shifted_lower_q.tag.exponent <= delayed_lower.tag.exponent - SUB_EXP_W'(shift);
        shifted_upper_q.word.re <= shift_value(delayed_upper.word.re, shift);
        shifted_upper_q.word.im <= shift_value(delayed_upper.word.im, shift);
        shifted_lower_q.word.re <= shift_value(delayed_lower.word.re, shift);
        shifted_lower_q.word.im <= shift_value(delayed_lower.word.im, shift);
        round_upper_q <= {
          round_bit(delayed_upper.word.im[1:0], shift), round_bit(delayed_upper.word.re[1:0], shift)
        };
        round_lower_q <= {
          round_bit(delayed_lower.word.im[1:0], shift), round_bit(delayed_lower.word.re[1:0], shift)
        };
        shifted_index_q <= index;
      end
    end
  end

  // Kept copies of the valid bit, one for each output element here and one for each in the
  // consumer's first register stage
  for (genvar c = 0; c < 2; c++) begin : g_out_load
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_load_q[c] <= 1'b0;
      end else begin
        out_load_q[c] <= delayed_upper.tag.valid;
      end
    end

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_load[c] <= 1'b0;
      end else begin
        out_load[c] <= shifted_upper_q.tag.valid;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_upper_q <= '0;
      out_lower_q <= '0;
      out_index_q <= '0;
    end else begin
      out_upper_q.tag <= shifted_upper_q.tag;
      out_lower_q.tag <= shifted_lower_q.tag;
      if (out_load_q[0]) begin
        out_upper_q.word.re <= shifted_upper_q.word.re + WORD_W'(round_upper_q[0]);
        out_upper_q.word.im <= shifted_upper_q.word.im + WORD_W'(round_upper_q[1]);
        out_index_q         <= shifted_index_q;
      end
      if (out_load_q[1]) begin
        out_lower_q.word.re <= shifted_lower_q.word.re + WORD_W'(round_lower_q[0]);
        out_lower_q.word.im <= shifted_lower_q.word.im + WORD_W'(round_lower_q[1]);
      end
    end
  end

  assign out_upper = out_upper_q;
  assign out_lower = out_lower_q;
  assign out_index = out_index_q;

  // FUNCTIONS

  // (17 - GUARD) - len(m), limited so the exponent stays at or above EXP_MIN
  function automatic logic signed [SHIFT_W-1:0] child_shift(
      input logic [MAG_W-1:0] magnitude, input logic signed [SUB_EXP_W-1:0] exponent);
    shift_wide_t wanted;
    shift_wide_t limit;
    wanted = shift_wide_t'(MAG_W - GUARD) - shift_wide_t'(bit_length(magnitude));
    limit  = shift_wide_t'(exponent) - shift_wide_t'(EXP_MIN);
    return SHIFT_W'((wanted < limit) ? wanted : limit);
  endfunction

  // Left shift, or the truncated part of a right shift by one or two
  function automatic logic signed [WORD_W-1:0] shift_value(input logic signed [WORD_W-1:0] value,
                                                           input logic signed [SHIFT_W-1:0] amount);
    logic signed [WORD_W-1:0] result;
    if (amount >= 0) begin
      result = value <<< amount;
    end else if (amount == -1) begin
      result = value >>> 1;
    end else begin
      result = value >>> 2;
    end
    return result;
  endfunction

  function automatic logic round_bit(input logic [1:0] low_bits,
                                     input logic signed [SHIFT_W-1:0] amount);
    logic bit_value;
    if (amount >= 0) begin
      bit_value = 1'b0;
    end else if (amount == -1) begin
      bit_value = low_bits[0];
    end else begin
      bit_value = low_bits[1];
    end
    return bit_value;
  endfunction

endmodule
