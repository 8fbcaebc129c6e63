// One halfband decimation stage for every lane, multipliers shared across phases.
module ctg_adc_halfband
  import ctg_pkg::*;
  import ctg_halfband_pkg::*;
#(
    parameter int unsigned MULTS = 4,  // multipliers per lane and component
    parameter int unsigned SPACING = 1,  // ADC cycles between input samples
    localparam int unsigned PHASES = 8 / MULTS,
    localparam int unsigned PHASE_INDEX_W = (PHASES > 1) ? $clog2(PHASES) : 1
) (
    input  logic                            adc_clk,
    input  logic                            adc_rst_n,
    input  logic                            in_valid,
    input  logic                            in_first,
    input  logic                            in_last,
    input  logic                            in_tag,
    input  logic [NUM_RX-1:0][SAMPLE_W-1:0] in_i,
    input  logic [NUM_RX-1:0][SAMPLE_W-1:0] in_q,
    output logic                            out_valid,
    output logic                            out_first,
    output logic                            out_last,
    output logic                            out_tag,
    output logic [NUM_RX-1:0][SAMPLE_W-1:0] out_i,
    output logic [NUM_RX-1:0][SAMPLE_W-1:0] out_q
);

  localparam int unsigned CHANNELS = 2 * NUM_RX;
  localparam int unsigned PAIRS = 8;  // symmetric pairs of non-zero outer taps
  localparam int unsigned PAIR_INDEX_W = $clog2(PAIRS);
  localparam int unsigned SELECT_W = $clog2(MULTS);
  localparam int unsigned ODD_TAPS = 2 * PAIRS;
  localparam int unsigned EVEN_TAPS = 8;  // even samples back to the centre tap
  localparam int unsigned PREADD_W = SAMPLE_W + 1;
  localparam int unsigned CENTER_W = SAMPLE_W + 1;
  localparam int unsigned PRODUCT_W = PREADD_W + HB_COEF_W;
  localparam int unsigned SUMS = MULTS / 2;
  // The full sum stays below 1.56 x 2^15 x 2^17, so 34 bits hold every partial sum too.
  localparam int unsigned ACC_W = 34;
  localparam int unsigned OUT_SHIFT = HB_FRAC;
  localparam int unsigned CENTER_TAP = (HB_TAPS - 1) / 2;
  localparam int unsigned CENTER_SHIFT = HB_FRAC - 1;  // the centre tap is one half
  localparam int unsigned SCALED_W = ACC_W - OUT_SHIFT;
  localparam int unsigned PAD_W = 2;

  if ((MULTS != 2) && (MULTS != 4)) begin : g_bad_mults
    $error("ctg_adc_halfband: MULTS must be 2 or 4");
  end
  if (PHASE_INDEX_W + SELECT_W != PAIR_INDEX_W) begin : g_bad_pairs
    $error("ctg_adc_halfband: phases and multipliers must cover the eight pairs");
  end
  if (2 * SPACING != PHASES) begin : g_bad_spacing
    $error("ctg_adc_halfband: an odd input must arrive every PHASES cycles");
  end

  // The datapath relies on the halfband shape of the generated table.
  if (HB_TAPS != 2 * ODD_TAPS - 1) begin : g_bad_taps
    $error("ctg_adc_halfband: the table must have 31 taps");
  end
  for (genvar k = 0; k < HB_TAPS; k++) begin : g_coef_check
    if ((k == CENTER_TAP) && (HB_COEF[k] != HB_COEF_W'(2 ** CENTER_SHIFT))) begin : g_center
      $error("ctg_adc_halfband: the centre tap must be one half");
    end
    if ((k % 2 == 1) && (k != CENTER_TAP) && (HB_COEF[k] != '0)) begin : g_odd
      $error("ctg_adc_halfband: odd taps other than the centre must be zero");
    end
    if (HB_COEF[k] != HB_COEF[HB_TAPS-1-k]) begin : g_symmetric
      $error("ctg_adc_halfband: the table must be symmetric");
    end
  end

  // Pair p adds odd-line entries p and 15 - p, which share coefficient 2p. Phase and
  // multiplier select the pair by concatenation, so no index arithmetic is built.
  function automatic logic [PAIR_INDEX_W-1:0] pair_index(logic [PHASE_INDEX_W-1:0] phase,
                                                         logic [SELECT_W-1:0] select);
    return {phase, select};
  endfunction

  function automatic logic signed [HB_COEF_W-1:0] pair_coef(logic [PAIR_INDEX_W-1:0] pair);
    return HB_COEF[{1'b0, pair, 1'b0}];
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

  logic [     CHANNELS-1:0][SAMPLE_W-1:0] in_data;
  logic [     CHANNELS-1:0][SAMPLE_W-1:0] out_data;

  logic                                   parity_q;  // next input has an odd index
  logic                                   first_pending_q;
  logic [        PAD_W-1:0]               pad_wait_q;
  logic                                   pad_tag_q;
  logic                                   pad_fire;
  logic                                   in_odd;
  logic                                   write_valid;
  logic                                   write_first;
  logic                                   write_odd;
  logic                                   write_last;
  logic                                   write_tag;

  logic                                   seq_active_q;
  logic [PHASE_INDEX_W-1:0]               seq_phase_q;
  logic                                   seq_first_q;
  logic                                   seq_last_q;
  logic                                   seq_tag_q;

  logic                                   valid_p1;
  logic                                   start_p1;
  logic                                   end_p1;
  logic [PHASE_INDEX_W-1:0]               phase_p1;
  logic                                   first_p1;
  logic                                   last_p1;
  logic                                   tag_p1;
  logic                                   valid_p2;
  logic                                   start_p2;
  logic                                   end_p2;
  logic                                   first_p2;
  logic                                   last_p2;
  logic                                   tag_p2;
  logic                                   valid_p3;
  logic                                   start_p3;
  logic                                   end_p3;
  logic                                   first_p3;
  logic                                   last_p3;
  logic                                   tag_p3;
  logic                                   done_p4;
  logic                                   first_p4;
  logic                                   last_p4;
  logic                                   tag_p4;
  logic                                   valid_p5;
  logic                                   first_p5;
  logic                                   last_p5;
  logic                                   tag_p5;

  assign in_data     = {in_q, in_i};

  // INPUT ORDER
  // A window of odd length (cut short by an abort) is closed with one zero sample in the
  // next odd slot, so its last input still produces an output that carries last.
  assign in_odd      = !in_first && parity_q;
  assign pad_fire    = (pad_wait_q == PAD_W'(1));
  assign write_valid = in_valid || pad_fire;
  assign write_first = in_valid && in_first;
  assign write_odd   = pad_fire || (in_valid && in_odd);
  assign write_last  = pad_fire || in_last;
  assign write_tag   = pad_fire ? pad_tag_q : in_tag;

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      parity_q        <= 1'b0;
      first_pending_q <= 1'b0;
    end else if (write_valid) begin
      parity_q        <= !write_odd;
      first_pending_q <= write_first || (first_pending_q && !write_odd);
    end
  end

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      pad_wait_q <= '0;
      pad_tag_q  <= 1'b0;
    end else if (in_valid && in_last && !in_odd) begin
      pad_wait_q <= PAD_W'(SPACING);
      pad_tag_q  <= in_tag;
    end else if (pad_wait_q != '0) begin
      pad_wait_q <= pad_wait_q - 1'b1;
    end
  end

  // PHASE SEQUENCER
  // Each odd input starts PHASES cycles of MULTS products. The odd line then holds still
  // until the next odd input, which arrives exactly when the sequence ends.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      seq_active_q <= 1'b0;
      seq_phase_q  <= '0;
      seq_first_q  <= 1'b0;
      seq_last_q   <= 1'b0;
      seq_tag_q    <= 1'b0;
    end else if (write_valid && write_odd) begin
      seq_active_q <= 1'b1;
      seq_phase_q  <= '0;
      seq_first_q  <= first_pending_q;
      seq_last_q   <= write_last;
      seq_tag_q    <= write_tag;
    end else if (seq_active_q) begin
      seq_active_q <= (seq_phase_q != PHASE_INDEX_W'(PHASES - 1));
      seq_phase_q  <= seq_phase_q + 1'b1;
    end
  end

  // CONTROL PIPELINE
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
      done_p4  <= 1'b0;
      valid_p5 <= 1'b0;
    end else begin
      valid_p1 <= seq_active_q;
      valid_p2 <= valid_p1;
      valid_p3 <= valid_p2;
      done_p4  <= valid_p3 && end_p3;
      valid_p5 <= done_p4;
    end
  end

  always_ff @(posedge adc_clk) begin
    if (seq_active_q) begin
      start_p1 <= (seq_phase_q == '0);
      end_p1   <= (seq_phase_q == PHASE_INDEX_W'(PHASES - 1));
      phase_p1 <= seq_phase_q;
      first_p1 <= seq_first_q;
      last_p1  <= seq_last_q;
      tag_p1   <= seq_tag_q;
    end
    if (valid_p1) begin
      start_p2 <= start_p1;
      end_p2   <= end_p1;
      first_p2 <= first_p1;
      last_p2  <= last_p1;
      tag_p2   <= tag_p1;
    end
    if (valid_p2) begin
      start_p3 <= start_p2;
      end_p3   <= end_p2;
      first_p3 <= first_p2;
      last_p3  <= last_p2;
      tag_p3   <= tag_p2;
    end
    if (valid_p3 && end_p3) begin
      first_p4 <= first_p3;
      last_p4  <= last_p3;
      tag_p4   <= tag_p3;
    end
    if (done_p4) begin
      first_p5 <= first_p4;
      last_p5  <= last_p4;
      tag_p5   <= tag_p4;
    end
  end

  // DATAPATH PER LANE AND COMPONENT
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_channel
    logic        [ SAMPLE_W-1:0] odd_line_q [ ODD_TAPS];
    logic        [ SAMPLE_W-1:0] even_line_q[EVEN_TAPS];
    logic signed [ PREADD_W-1:0] pair_p1    [    MULTS];
    logic signed [ CENTER_W-1:0] center_p1;
    logic signed [PRODUCT_W-1:0] product    [    MULTS];
    logic signed [    ACC_W-1:0] product_p2 [    MULTS];
    logic signed [    ACC_W-1:0] sum_p3     [     SUMS];
    logic signed [    ACC_W-1:0] acc_p4;
    logic signed [    ACC_W-1:0] acc_base;
    logic signed [    ACC_W-1:0] acc_next;
    logic        [ SAMPLE_W-1:0] out_p5;

    // Delay lines
    // The first sample of a chirp clears the history, so u(j) = 0 for j < 0.
    always_ff @(posedge adc_clk) begin
      if (write_first) begin
        even_line_q[0] <= in_data[ch];
        for (int k = 1; k < EVEN_TAPS; k++) begin
          even_line_q[k] <= '0;
        end
        for (int k = 0; k < ODD_TAPS; k++) begin
          odd_line_q[k] <= '0;
        end
      end else if (write_valid && write_odd) begin
        odd_line_q[0] <= pad_fire ? '0 : in_data[ch];
        for (int k = 1; k < ODD_TAPS; k++) begin
          odd_line_q[k] <= odd_line_q[k-1];
        end
      end else if (write_valid) begin
        even_line_q[0] <= in_data[ch];
        for (int k = 1; k < EVEN_TAPS; k++) begin
          even_line_q[k] <= even_line_q[k-1];
        end
      end
    end

    // Symmetric pre-add
    always_ff @(posedge adc_clk) begin
      if (seq_active_q) begin
        for (int j = 0; j < MULTS; j++) begin
          pair_p1[j] <= PREADD_W'($signed(odd_line_q[{1'b0, pair_index(seq_phase_q, SELECT_W'(j))}])
              ) + PREADD_W'($signed(odd_line_q[{1'b1, ~pair_index(seq_phase_q, SELECT_W'(j))}]));
        end
        center_p1 <= CENTER_W'($signed(even_line_q[EVEN_TAPS-1])) + CENTER_W'(1);
      end
    end

    // Multiply, with the centre tap and the rounding half folded into the first product
    always_comb begin
      for (int j = 0; j < MULTS; j++) begin
        product[j] = pair_p1[j] * pair_coef(pair_index(phase_p1, SELECT_W'(j)));
      end
    end

    always_ff @(posedge adc_clk) begin
      if (valid_p1) begin
        for (int j = 0; j < MULTS; j++) begin
          if ((j == 0) && start_p1) begin
            product_p2[j] <= ACC_W'(product[j]) + (ACC_W'(center_p1) <<< CENTER_SHIFT);
          end else begin
            product_p2[j] <= ACC_W'(product[j]);
          end
        end
      end
    end

    // Pair sums
    always_ff @(posedge adc_clk) begin
      if (valid_p2) begin
        for (int k = 0; k < SUMS; k++) begin
          sum_p3[k] <= product_p2[2*k] + product_p2[2*k+1];
        end
      end
    end

    // Accumulate over the phases
    assign acc_base = start_p3 ? '0 : acc_p4;

    always_comb begin
      acc_next = acc_base;
      for (int k = 0; k < SUMS; k++) begin
        acc_next = acc_next + sum_p3[k];
      end
    end

    always_ff @(posedge adc_clk) begin
      if (valid_p3) begin
        acc_p4 <= acc_next;
      end
    end

    // Round and saturate
    always_ff @(posedge adc_clk) begin
      if (done_p4) begin
        out_p5 <= saturate(SCALED_W'(acc_p4 >>> OUT_SHIFT));
      end
    end

    assign out_data[ch] = out_p5;
  end

  // OUTPUT
  assign out_valid = valid_p5;
  assign out_first = first_p5;
  assign out_last  = last_p5;
  assign out_tag   = tag_p5;
  assign out_i     = out_data[NUM_RX-1:0];
  assign out_q     = out_data[CHANNELS-1:NUM_RX];

endmodule
