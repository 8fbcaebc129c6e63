// Fixed-coefficient halfband filter for every lane, shared in time by both decimation stages.
module ctg_adc_halfband_filter
  import ctg_pkg::*;
  import ctg_halfband_pkg::*;
#(
    parameter int unsigned LANES = NUM_RX,  // fewer only for a reduced placement run
    localparam int unsigned CHANNELS = 2 * LANES,
    localparam int unsigned ODD_TAPS = 16
) (
    input  logic                                            adc_clk,
    input  logic                                            adc_rst_n,
    input  logic                                            stage1_valid,
    output logic                                            stage1_grant,
    input  logic                                            stage1_first,
    input  logic                                            stage1_last,
    input  logic                                            stage1_tag,
    input  logic [CHANNELS-1:0][ODD_TAPS-1:0][SAMPLE_W-1:0] stage1_odd,
    input  logic [CHANNELS-1:0][SAMPLE_W-1:0]               stage1_center,
    input  logic                                            stage2_valid,
    output logic                                            stage2_grant,
    input  logic                                            stage2_first,
    input  logic                                            stage2_last,
    input  logic [CHANNELS-1:0][ODD_TAPS-1:0][SAMPLE_W-1:0] stage2_odd,
    input  logic [CHANNELS-1:0][SAMPLE_W-1:0]               stage2_center,
    output logic                                            out_valid,
    output logic                                            out_stage2,     // result of stage 2
    output logic                                            out_first,
    output logic                                            out_last,
    output logic                                            out_tag,
    output logic [   LANES-1:0][SAMPLE_W-1:0]               out_i,
    output logic [   LANES-1:0][SAMPLE_W-1:0]               out_q
);

  localparam int unsigned PAIRS = ODD_TAPS / 2;  // symmetric pairs of non-zero outer taps
  localparam int unsigned PAIR_INDEX_W = $clog2(PAIRS);
  localparam int unsigned PARTIALS = 2;
  localparam int unsigned PAIRS_PER_PARTIAL = PAIRS / PARTIALS;
  localparam int unsigned PREADD_W = SAMPLE_W + 1;
  localparam int unsigned CENTER_W = SAMPLE_W + 1;
  // The full sum stays below 1.56 x 2^15 x 2^17, so 34 bits hold it. Partial sums wrap
  // modulo 2^34 where they must and still add up to the exact total.
  localparam int unsigned ACC_W = 34;
  localparam int unsigned OUT_SHIFT = HB_FRAC;
  localparam int unsigned CENTER_TAP = (HB_TAPS - 1) / 2;
  localparam int unsigned CENTER_SHIFT = HB_FRAC - 1;  // the centre tap is one half
  localparam int unsigned SCALED_W = ACC_W - OUT_SHIFT;

  // TABLE CHECKS
  // The datapath relies on the halfband shape of the generated table and on its digits.
  function automatic longint digit_value(logic [PAIR_INDEX_W-1:0] pair);
    longint value = 0;
    for (int d = 0; d < HB_DIGITS; d++) begin
      value += longint'(HB_DIGIT_SIGN[pair][d]) * (longint'(1) << HB_DIGIT_SHIFT[pair][d]);
    end
    return value;
  endfunction

  if ((HB_TAPS != 2 * ODD_TAPS - 1) || (HB_PAIRS != PAIRS)) begin : g_bad_taps
    $error("ctg_adc_halfband_filter: the table must have 31 taps and 8 pairs");
  end
  for (genvar k = 0; k < HB_TAPS; k++) begin : g_coef_check
    if ((k == CENTER_TAP) && (HB_COEF[k] != HB_COEF_W'(2 ** CENTER_SHIFT))) begin : g_center
      $error("ctg_adc_halfband_filter: the centre tap must be one half");
    end
    if ((k % 2 == 1) && (k != CENTER_TAP) && (HB_COEF[k] != '0)) begin : g_odd
      $error("ctg_adc_halfband_filter: odd taps other than the centre must be zero");
    end
    if (HB_COEF[k] != HB_COEF[HB_TAPS-1-k]) begin : g_symmetric
      $error("ctg_adc_halfband_filter: the table must be symmetric");
    end
  end
  for (genvar p = 0; p < PAIRS; p++) begin : g_digit_check
    if (digit_value(PAIR_INDEX_W'(p)) != longint'(HB_COEF[2*p])) begin : g_digits
      $error("ctg_adc_halfband_filter: the digits of a pair do not give its coefficient");
    end
  end

  // Product of a pre-added pair and h[2p] as the signed sum of its shifted digits
  function automatic logic signed [ACC_W-1:0] pair_product(logic signed [PREADD_W-1:0] pair,
                                                           logic [PAIR_INDEX_W-1:0] pair_index);
    logic signed [ACC_W-1:0] extended;
    logic signed [ACC_W-1:0] sum;
    extended = ACC_W'(pair);
    sum = '0;
    for (int d = 0; d < HB_DIGITS; d++) begin
      if (HB_DIGIT_SIGN[pair_index][d] > 0) begin
        sum = sum + (extended <<< HB_DIGIT_SHIFT[pair_index][d]);
      end else if (HB_DIGIT_SIGN[pair_index][d] < 0) begin
        sum = sum - (extended <<< HB_DIGIT_SHIFT[pair_index][d]);
      end
    end
    return sum;
  endfunction

  function automatic logic [SAMPLE_W-1:0] saturate(logic signed [SCALED_W-1:0] value);
    localparam logic signed [SCALED_W-1:0] MAX = SCALED_W'(2 ** (SAMPLE_W - 1) - 1);
    localparam logic signed [SCALED_W-1:0] MIN = -SCALED_W'(2 ** (SAMPLE_W - 1));
    if (value > MAX) begin
      return MAX[SAMPLE_W-1:0];
    end else if (value < MIN) begin
      return MIN[SAMPLE_W-1:0];
    end
    return value[SAMPLE_W-1:0];
  endfunction

  logic                              read;
  logic                              read_stage2;
  logic [CHANNELS-1:0][SAMPLE_W-1:0] out_data;

  logic                              valid_p1;
  logic                              stage2_p1;
  logic                              first_p1;
  logic                              last_p1;
  logic                              tag_p1;
  logic                              valid_p2;
  logic                              stage2_p2;
  logic                              first_p2;
  logic                              last_p2;
  logic                              tag_p2;
  logic                              valid_p3;
  logic                              stage2_p3;
  logic                              first_p3;
  logic                              last_p3;
  logic                              tag_p3;

  // ARBITRATION
  // Stage 1 reads at most every other cycle and always wins. Stage 2 may read in either of
  // the two cycles after its odd write, so a request that loses waits exactly one cycle.
  assign stage1_grant = stage1_valid;
  assign stage2_grant = stage2_valid && !stage1_valid;
  assign read         = stage1_valid || stage2_valid;
  assign read_stage2  = !stage1_valid;

  // CONTROL PIPELINE
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
    end else begin
      valid_p1 <= read;
      valid_p2 <= valid_p1;
      valid_p3 <= valid_p2;
    end
  end

  always_ff @(posedge adc_clk) begin
    if (read) begin
      stage2_p1 <= read_stage2;
      first_p1  <= read_stage2 ? stage2_first : stage1_first;
      last_p1   <= read_stage2 ? stage2_last : stage1_last;
      tag_p1    <= !read_stage2 && stage1_tag;
    end
    if (valid_p1) begin
      stage2_p2 <= stage2_p1;
      first_p2  <= first_p1;
      last_p2   <= last_p1;
      tag_p2    <= tag_p1;
    end
    if (valid_p2) begin
      stage2_p3 <= stage2_p2;
      first_p3  <= first_p2;
      last_p3   <= last_p2;
      tag_p3    <= tag_p2;
    end
  end

  // DATAPATH PER LANE AND COMPONENT
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_channel
    logic        [ODD_TAPS-1:0][SAMPLE_W-1:0] odd;
    logic        [SAMPLE_W-1:0]               center;
    logic signed [PREADD_W-1:0]               pair_p1   [   PAIRS];
    logic signed [CENTER_W-1:0]               center_p1;
    logic signed [   ACC_W-1:0]               partial   [PARTIALS];
    logic signed [   ACC_W-1:0]               partial_p2[PARTIALS];
    logic signed [   ACC_W-1:0]               total;
    logic        [SAMPLE_W-1:0]               out_p3;

    assign odd    = read_stage2 ? stage2_odd[ch] : stage1_odd[ch];
    assign center = read_stage2 ? stage2_center[ch] : stage1_center[ch];

    // Symmetric pre-add
    // Pair p adds odd-line entries p and 15 - p, which share coefficient h[2p]. The rounding
    // half is added to the centre sample, whose tap is 2^16.
    always_ff @(posedge adc_clk) begin
      if (read) begin
        for (int p = 0; p < PAIRS; p++) begin
          pair_p1[p] <= PREADD_W'($signed(odd[p])) + PREADD_W'($signed(odd[ODD_TAPS-1-p]));
        end
        center_p1 <= CENTER_W'($signed(center)) + CENTER_W'(1);
      end
    end

    // Shift-and-add products in two partial sums
    always_comb begin
      for (int s = 0; s < PARTIALS; s++) begin
        partial[s] = (s == 0) ? (ACC_W'(center_p1) <<< CENTER_SHIFT) : '0;
        for (int j = 0; j < PAIRS_PER_PARTIAL; j++) begin
          partial[s] = partial[s] + pair_product(pair_p1[s*PAIRS_PER_PARTIAL+j],
                                                 PAIR_INDEX_W'(s * PAIRS_PER_PARTIAL + j));
        end
      end
    end

    always_ff @(posedge adc_clk) begin
      if (valid_p1) begin
        partial_p2 <= partial;
      end
    end

    // Total, round and saturate
    always_comb begin
      total = '0;
      for (int s = 0; s < PARTIALS; s++) begin
        total = total + partial_p2[s];
      end
    end

    always_ff @(posedge adc_clk) begin
      if (valid_p2) begin
        out_p3 <= saturate(SCALED_W'(total >>> OUT_SHIFT));
      end
    end

    assign out_data[ch] = out_p3;
  end

  // OUTPUT
  assign out_valid  = valid_p3;
  assign out_stage2 = stage2_p3;
  assign out_first  = first_p3;
  assign out_last   = last_p3;
  assign out_tag    = tag_p3;
  assign out_i      = out_data[LANES-1:0];
  assign out_q      = out_data[CHANNELS-1:LANES];

endmodule
