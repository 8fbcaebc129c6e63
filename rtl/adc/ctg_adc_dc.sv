// DC removal of every lane, programmed or estimated, behind an input register.
module ctg_adc_dc
  import ctg_pkg::*;
#(
    parameter int unsigned LANES = NUM_RX  // fewer only for a reduced synthesis run
) (
    input  logic                                   adc_clk,
    input  logic                                   adc_rst_n,
    input  logic                                   tmg_adc_window,
    input  logic         [LANES-1:0][   ADC_W-1:0] adc_lane_i,
    input  logic         [LANES-1:0][   ADC_W-1:0] adc_lane_q,
    input  ctg_adc_cfg_t                           tmg_adc_cfg,
    output logic         [LANES-1:0][SAMPLE_W-1:0] dc_i_s1,
    output logic         [LANES-1:0][SAMPLE_W-1:0] dc_q_s1
);

  localparam int unsigned COMPONENTS = 2;
  localparam int unsigned ACC_W = 34;  // estimate accumulator, 16 fraction bits
  localparam int unsigned ACC_FRAC = 16;
  localparam int unsigned DIFF_W = ACC_W + 1;
  localparam int unsigned EST_W = ACC_W - ACC_FRAC;
  localparam int unsigned RESULT_W = EST_W + 1;

  function automatic logic signed [SAMPLE_W-1:0] saturate(logic signed [RESULT_W-1:0] value);
    localparam logic signed [RESULT_W-1:0] MAX = RESULT_W'(2 ** (SAMPLE_W - 1) - 1);
    localparam logic signed [RESULT_W-1:0] MIN = -RESULT_W'(2 ** (SAMPLE_W - 1));
    if (value > MAX) begin
      return MAX[SAMPLE_W-1:0];
    end else if (value < MIN) begin
      return MIN[SAMPLE_W-1:0];
    end
    return value[SAMPLE_W-1:0];
  endfunction

  // Settings copies of every lane, observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [LANES-1:0]      window_copy;
  ctg_dc_mode_e [LANES-1:0]      mode_copy;
  logic         [LANES-1:0][4:0] shift_copy;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic         [ADC_W-1:0] pin_i_s0;
    logic         [ADC_W-1:0] pin_q_s0;
    logic                     window_s0;
    ctg_dc_mode_e             mode_s0;
    logic         [      4:0] shift_s0;
    logic                     estimate_update;

    // INPUT REGISTER
    // The pins are registered together with the window and the settings of their cycle,
    // because the settings may change in the cycle after a window closes. Each lane keeps
    // its own copy of the window and of the shared settings, so no input drives the enables
    // and shifters of every lane.
    always_ff @(posedge adc_clk) begin
      pin_i_s0 <= adc_lane_i[lane];
      pin_q_s0 <= adc_lane_q[lane];
    end

    (* keep *)
    always_ff @(posedge adc_clk or negedge adc_rst_n) begin
      if (!adc_rst_n) begin
        window_s0 <= 1'b0;
        mode_s0   <= DC_OFF;
        shift_s0  <= '0;
      end else begin
        window_s0 <= tmg_adc_window;
        mode_s0   <= tmg_adc_cfg.dc_mode;
        shift_s0  <= tmg_adc_cfg.dc_shift;
      end
    end

    assign estimate_update   = window_s0 && (mode_s0 == DC_ESTIMATE);
    assign window_copy[lane] = window_s0;
    assign mode_copy[lane]   = mode_s0;
    assign shift_copy[lane]  = shift_s0;

    for (genvar comp = 0; comp < COMPONENTS; comp++) begin : g_comp
      logic signed [   ADC_W-1:0] pin;
      logic signed [SAMPLE_W-1:0] offset;
      logic signed [SAMPLE_W-1:0] x;
      logic signed [   ACC_W-1:0] acc_q;
      logic signed [  DIFF_W-1:0] acc_diff;
      logic signed [  DIFF_W-1:0] acc_step;
      logic signed [   ACC_W-1:0] acc_sum;
      logic signed [   EST_W-1:0] estimate;
      logic signed [SAMPLE_W-1:0] y;
      logic        [SAMPLE_W-1:0] y_s1;

      assign pin = (comp == 0) ? pin_i_s0 : pin_q_s0;
      assign x   = {pin, 2'b00};

      always_ff @(posedge adc_clk) begin
        offset <= (comp == 0) ? tmg_adc_cfg.dc_offset_i[lane] : tmg_adc_cfg.dc_offset_q[lane];
      end

      // ESTIMATE
      assign acc_diff = {{(DIFF_W - SAMPLE_W - ACC_FRAC) {x[SAMPLE_W-1]}}, x, {ACC_FRAC{1'b0}}}
                        - DIFF_W'(acc_q);
      assign acc_step = acc_diff >>> shift_s0;
      assign acc_sum = ACC_W'(DIFF_W'(acc_q) + acc_step);
      assign estimate = acc_q[ACC_W-1:ACC_FRAC];

      // Cleared by the ADC reset only, so the estimate carries across chirps and frames.
      always_ff @(posedge adc_clk or negedge adc_rst_n) begin
        if (!adc_rst_n) begin
          acc_q <= '0;
        end else if (estimate_update) begin
          acc_q <= acc_sum;
        end
      end

      // OUTPUT
      always_comb begin
        unique case (mode_s0)
          DC_PROGRAMED: y = saturate(RESULT_W'(x) - RESULT_W'(offset));
          DC_ESTIMATE:  y = saturate(RESULT_W'(x) - RESULT_W'(estimate));
          default:      y = x;
        endcase
      end

      always_ff @(posedge adc_clk) begin
        if (window_s0) begin
          y_s1 <= y;
        end
      end

      if (comp == 0) begin : g_i
        assign dc_i_s1[lane] = y_s1;
      end else begin : g_q
        assign dc_q_s1[lane] = y_s1;
      end
    end
  end

endmodule
