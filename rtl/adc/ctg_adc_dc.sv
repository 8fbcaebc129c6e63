// DC removal of every lane, programmed or estimated, straight from the pins.
module ctg_adc_dc
  import ctg_pkg::*;
(
    input  logic                                    adc_clk,
    input  logic                                    adc_rst_n,
    input  logic                                    tmg_adc_window,
    input  logic         [NUM_RX-1:0][   ADC_W-1:0] adc_lane_i,
    input  logic         [NUM_RX-1:0][   ADC_W-1:0] adc_lane_q,
    input  ctg_adc_cfg_t                            tmg_adc_cfg,
    output logic         [NUM_RX-1:0][SAMPLE_W-1:0] dc_i_s1,
    output logic         [NUM_RX-1:0][SAMPLE_W-1:0] dc_q_s1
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

  logic estimate_update;

  // The pins are corrected in their own cycle, together with the window and settings of
  // that cycle, because the settings may change in the cycle after a window closes.

  assign estimate_update = tmg_adc_window && (tmg_adc_cfg.dc_mode == DC_ESTIMATE);

  for (genvar lane = 0; lane < NUM_RX; lane++) begin : g_lane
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

      assign pin = (comp == 0) ? adc_lane_i[lane] : adc_lane_q[lane];
      assign offset = (comp == 0) ? tmg_adc_cfg.dc_offset_i[lane] : tmg_adc_cfg.dc_offset_q[lane];
      assign x = {pin, 2'b00};

      // ESTIMATE
      assign acc_diff = {{(DIFF_W - SAMPLE_W - ACC_FRAC) {x[SAMPLE_W-1]}}, x, {ACC_FRAC{1'b0}}}
                        - DIFF_W'(acc_q);
      assign acc_step = acc_diff >>> tmg_adc_cfg.dc_shift;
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
        unique case (tmg_adc_cfg.dc_mode)
          DC_PROGRAMED: y = saturate(RESULT_W'(x) - RESULT_W'(offset));
          DC_ESTIMATE:  y = saturate(RESULT_W'(x) - RESULT_W'(estimate));
          default:      y = x;
        endcase
      end

      always_ff @(posedge adc_clk) begin
        if (tmg_adc_window) begin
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
