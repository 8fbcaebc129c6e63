// Core output side, which places each result and scales it to 16-bit I and Q.
module ctg_dfft_scale
  import ctg_pkg::*;
  import ctg_fft_pkg::ctg_fft_word_t;
  import ctg_dfft_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [SLOT_W-1:0] num_slots,
    input logic [LOG2_SIZE_W-1:0] log2_chirps,
    input logic [3:0] doppler_shift,
    input logic core_scale_valid,
    input ctg_fft_word_t [1:0] core_scale_data,
    input logic signed [ctg_fft_pkg::SUB_EXP_W-1:0] core_scale_exponent,
    output logic scale_valid,
    output logic [1:0][Z_W-1:0] scale_z,  // bins d and d + Nc/2
    output logic [LANE_W-1:0] scale_lane,
    output logic scale_bin,  // bin 2p + 1 of the pair
    output logic [LOG2_LOOPS_MAX-2:0] scale_index,  // d mod Nc/2
    output logic [STAGE_ROW_W-1:0] scale_stage_row,
    output logic [NCI_BUFFER_W-1:0] scale_nci_buffer,
    output logic scale_nci_first,  // first sum of the row
    output logic scale_pair_end,  // last result of the pair
    output logic scale_writeback_segment_done,
    output logic scale_idle
);

  localparam int unsigned PAIR_INDEX_W = LOG2_LOOPS_MAX - 1;
  localparam int unsigned WIDE_W = ctg_fft_pkg::WORD_W + 17;
  localparam int signed SHIFT_MAX = 16;  // any larger left shift of a non-zero word saturates
  localparam int signed ROUND_MAX = 18;  // any larger right shift rounds to zero

  typedef struct packed {
    logic [LANE_W-1:0]       lane;
    logic                    bin;
    logic [PAIR_INDEX_W-1:0] index;
    logic [STAGE_ROW_W-1:0]  stage_row;
    logic [NCI_BUFFER_W-1:0] nci_buffer;
    logic                    nci_first;
    logic                    segment_end;
    logic                    pair_end;
  } ctg_dfft_tag_t;

  // Position
  logic          [          PAIR_INDEX_W-1:0]                      index_q;
  logic          [             CHANNEL_W-1:0]                      channel_q;
  logic          [                SLOT_W-1:0]                      slot_q;
  logic          [           STAGE_ROW_W-1:0]                      stage_base_q;
  logic          [          NCI_BUFFER_W-1:0]                      nci_buffer_q;
  logic          [          PAIR_INDEX_W-1:0]                      last_index;
  logic                                                            channel_end;
  logic                                                            segment_end;
  ctg_dfft_tag_t                                                   tag;

  // Pipeline
  logic                                                            valid_o1;
  ctg_fft_word_t [                       1:0]                      word_o1;
  logic signed   [ctg_fft_pkg::SUB_EXP_W-1:0]                      exponent_o1;
  ctg_dfft_tag_t                                                   tag_o1;
  logic          [                       1:0]                      shift_valid_o1;  // copies by bin
  logic                                                            valid_o2;
  logic          [                       1:0]                      round_valid_o2;  // copies by bin
  logic          [                       1:0][    1:0]             right_o2;  // [bin][I, Q]
  logic          [                       1:0][    1:0][WIDE_W-1:0] wide_o2;  // [bin][I, Q]
  ctg_dfft_tag_t                                                   tag_o2;
  logic                                                            valid_o3;
  logic          [                       1:0][Z_W-1:0]             z_o3;
  ctg_dfft_tag_t                                                   tag_o3;
  logic                                                            segment_done_q;

  // POSITION
  // Results leave the core in input order, so the output side counts them on its own.
  assign last_index  = PAIR_INDEX_W'((1 << (log2_chirps - 1)) - 1);
  assign channel_end = (index_q == last_index);
  assign segment_end = channel_end && (channel_q == CHANNEL_W'(CHANNELS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q      <= '0;
      channel_q    <= '0;
      slot_q       <= '0;
      stage_base_q <= '0;
      nci_buffer_q <= '0;
    end else if (start) begin
      index_q      <= '0;
      channel_q    <= '0;
      slot_q       <= '0;
      stage_base_q <= '0;
      nci_buffer_q <= '0;
    end else if (core_scale_valid) begin
      index_q <= channel_end ? '0 : index_q + 1'b1;
      if (channel_end) begin
        channel_q <= channel_q + 1'b1;
      end
      if (segment_end) begin
        stage_base_q <= stage_base_q + STAGE_ROW_W'(1 << log2_chirps);
        if (slot_q == num_slots - 1'b1) begin
          slot_q <= '0;
          nci_buffer_q <= (nci_buffer_q == NCI_BUFFER_W'(NCI_BUFFERS - 1)) ? '0 : nci_buffer_q + 1'b1;
        end else begin
          slot_q <= slot_q + 1'b1;
        end
      end
    end
  end

  // Pair i of a block holds bins rev(2i) and rev(2i) + Nc/2.
  always_comb begin
    logic [PAIR_INDEX_W-1:0] bin;
    bin = PAIR_INDEX_W'(reverse_bins({index_q, 1'b0}, log2_chirps));
    tag.lane = channel_q[LANE_W-1:0];
    tag.bin = channel_q[CHANNEL_W-1];
    tag.index = bin;
    tag.stage_row  = stage_base_q + (STAGE_ROW_W'(channel_q[CHANNEL_W-1]) << (log2_chirps - 1)) +
                     STAGE_ROW_W'(bin);
    tag.nci_buffer = nci_buffer_q;
    tag.nci_first = (slot_q == '0) && (channel_q[LANE_W-1:0] == '0);
    tag.segment_end = segment_end;
    tag.pair_end = segment_end && (slot_q == num_slots - 1'b1);
  end

  // INPUT STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_o1 <= 1'b0;
    end else begin
      valid_o1 <= core_scale_valid;
    end
  end

  // The valids of the shift and rounding stages are kept once per bin of the pair, kept
  // apart in synthesis, so each drives the enables of one bin.
  for (genvar k = 0; k < 2; k++) begin : g_valid_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shift_valid_o1[k] <= 1'b0;
        round_valid_o2[k] <= 1'b0;
      end else begin
        shift_valid_o1[k] <= core_scale_valid;
        round_valid_o2[k] <= shift_valid_o1[k];
      end
    end
  end

  // The input registers load in every cycle and are used only under valid_o1, so the
  // core's output valid drives no enable here.
  always_ff @(posedge clk) begin
    word_o1     <= core_scale_data;
    exponent_o1 <= core_scale_exponent;
    tag_o1      <= tag;
  end

  // SHIFT
  // s = e - DOPPLER_SHIFT. A left shift is clamped at 16 and a right shift at 18, which
  // changes no result. A right shift by k keeps one extra bit for the rounding stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_o2 <= 1'b0;
    end else begin
      valid_o2 <= valid_o1;
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_shift
    for (genvar part = 0; part < 2; part++) begin : g_right
      (* keep *)
      always_ff @(posedge clk) begin
        if (shift_valid_o1[k]) begin
          right_o2[k][part] <= $signed(8'(exponent_o1)) < $signed({4'd0, doppler_shift});
        end
      end
    end

    always_ff @(posedge clk) begin
      if (shift_valid_o1[k]) begin
        logic signed [       7:0] amount;
        logic signed [       7:0] negated;
        logic        [       4:0] left_shift;
        logic        [       4:0] right_shift;
        logic signed [WIDE_W-1:0] re_wide;
        logic signed [WIDE_W-1:0] im_wide;
        amount      = 8'(exponent_o1) - $signed({4'd0, doppler_shift});
        negated     = -amount;
        left_shift  = (amount > 8'(SHIFT_MAX)) ? 5'(SHIFT_MAX) : amount[4:0];
        right_shift = (negated > 8'(ROUND_MAX)) ? 5'(ROUND_MAX - 1) : 5'(negated - 8'sd1);
        re_wide     = WIDE_W'(word_o1[k].re);
        im_wide     = WIDE_W'(word_o1[k].im);
        if (amount >= 0) begin
          wide_o2[k][0] <= re_wide <<< left_shift;
          wide_o2[k][1] <= im_wide <<< left_shift;
        end else begin
          wide_o2[k][0] <= re_wide >>> right_shift;
          wide_o2[k][1] <= im_wide >>> right_shift;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_o1) begin
      tag_o2 <= tag_o1;
    end
  end

  // ROUND AND SATURATE
  function automatic logic [SAMPLE_W-1:0] finish(input logic signed [WIDE_W-1:0] value,
                                                 input logic right);
    logic signed [WIDE_W-1:0] result;
    result = right ? ((value + WIDE_W'(1)) >>> 1) : value;
    if (result > WIDE_W'(32767)) begin
      return 16'h7FFF;
    end else if (result < -WIDE_W'(32768)) begin
      return 16'h8000;
    end
    return result[SAMPLE_W-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_o3 <= 1'b0;
    end else begin
      valid_o3 <= valid_o2;
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_round
    always_ff @(posedge clk) begin
      if (round_valid_o2[k]) begin
        z_o3[k] <= {finish(wide_o2[k][0], right_o2[k][0]), finish(wide_o2[k][1], right_o2[k][1])};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_o2) begin
      tag_o3 <= tag_o2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_done_q <= 1'b0;
    end else begin
      segment_done_q <= valid_o3 && tag_o3.segment_end;
    end
  end

  assign scale_valid                  = valid_o3;
  assign scale_z                      = z_o3;
  assign scale_lane                   = tag_o3.lane;
  assign scale_bin                    = tag_o3.bin;
  assign scale_index                  = tag_o3.index;
  assign scale_stage_row              = tag_o3.stage_row;
  assign scale_nci_buffer             = tag_o3.nci_buffer;
  assign scale_nci_first              = tag_o3.nci_first;
  assign scale_pair_end               = valid_o3 && tag_o3.pair_end;
  assign scale_writeback_segment_done = segment_done_q;
  assign scale_idle                   = !valid_o1 && !valid_o2 && !valid_o3 && !segment_done_q;

endmodule
