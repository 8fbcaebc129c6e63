// Envelope, running average and hit decision of every lane.
module ctg_ifm_detect
  import ctg_pkg::*;
#(
    parameter int unsigned LANES = NUM_RX  // fewer only for a reduced synthesis run
) (
    input  logic                           core_clk,
    input  logic                           core_rst_n,
    input  logic                           accept,
    input  logic                           beat_first,
    input  logic                           beat_last,
    input  logic [LANES-1:0][SAMPLE_W-1:0] beat_i,
    input  logic [LANES-1:0][SAMPLE_W-1:0] beat_q,
    input  logic                           kill,
    input  logic                           average_save,
    input  logic                           average_restore,
    input  logic                           enable,
    input  logic [      3:0]               avg_shift,
    input  logic [      7:0]               factor,
    input  logic [     15:0]               min_level,
    output logic                           valid_r3,
    output logic                           first_r3,
    output logic                           last_r3,
    output logic [LANES-1:0]               hit_r3,
    output logic [LANES-1:0][SAMPLE_W-1:0] i_r3,
    output logic [LANES-1:0][SAMPLE_W-1:0] q_r3,
    output logic                           busy
);

  localparam int unsigned MAG_W = SAMPLE_W + 1;
  localparam int unsigned ENV_W = 16;
  localparam int unsigned AVG_W = 16;
  localparam int unsigned FACTOR_W = 8;
  localparam int unsigned FACTOR_FRAC = 4;
  localparam int unsigned SCALED_W = AVG_W + FACTOR_W;
  localparam int unsigned DIFF_W = AVG_W + 1;
  localparam logic [ENV_W-1:0] ENV_MAX = '1;

  function automatic logic [MAG_W-1:0] magnitude(logic [SAMPLE_W-1:0] value);
    logic signed [MAG_W-1:0] wide;
    wide = MAG_W'($signed(value));
    return wide[MAG_W-1] ? MAG_W'(-wide) : MAG_W'(wide);
  endfunction

  logic                           valid_r0;
  logic                           first_r0;
  logic                           last_r0;
  logic [LANES-1:0][SAMPLE_W-1:0] i_r0;
  logic [LANES-1:0][SAMPLE_W-1:0] q_r0;
  logic                           valid_r1;
  logic                           first_r1;
  logic                           last_r1;
  logic [LANES-1:0][SAMPLE_W-1:0] i_r1;
  logic [LANES-1:0][SAMPLE_W-1:0] q_r1;
  logic                           valid_r2;
  logic                           first_r2;
  logic                           last_r2;
  logic [LANES-1:0][SAMPLE_W-1:0] i_r2;
  logic [LANES-1:0][SAMPLE_W-1:0] q_r2;
  logic                           average_update;

  // VALID PIPELINE
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      valid_r0 <= 1'b0;
      valid_r1 <= 1'b0;
      valid_r2 <= 1'b0;
      valid_r3 <= 1'b0;
    end else if (kill) begin
      valid_r0 <= 1'b0;
      valid_r1 <= 1'b0;
      valid_r2 <= 1'b0;
      valid_r3 <= 1'b0;
    end else begin
      valid_r0 <= accept;
      valid_r1 <= valid_r0;
      valid_r2 <= valid_r1;
      valid_r3 <= valid_r2;
    end
  end

  // SAMPLES AND FLAGS
  always_ff @(posedge core_clk) begin
    if (accept) begin
      first_r0 <= beat_first;
      last_r0  <= beat_last;
      i_r0     <= beat_i;
      q_r0     <= beat_q;
    end
    if (valid_r0) begin
      first_r1 <= first_r0;
      last_r1  <= last_r0;
      i_r1     <= i_r0;
      q_r1     <= q_r0;
    end
    if (valid_r1) begin
      first_r2 <= first_r1;
      last_r2  <= last_r1;
      i_r2     <= i_r1;
      q_r2     <= q_r1;
    end
    if (valid_r2) begin
      first_r3 <= first_r2;
      last_r3  <= last_r2;
      i_r3     <= i_r2;
      q_r3     <= q_r2;
    end
  end

  // A chirp of one sample (a marker or a close) kept no real sample, so it leaves the averages
  // alone. A sample that is both first and last occurs only there, since N is at least 128.
  assign average_update = valid_r2 && enable && !(first_r2 && last_r2);

  // PER LANE
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [   MAG_W-1:0] mag_i_r1;
    logic [   MAG_W-1:0] mag_q_r1;
    logic [     MAG_W:0] mag_sum;
    logic [   ENV_W-1:0] env_r2;
    logic [   AVG_W-1:0] average_q;
    logic [   AVG_W-1:0] average_start_q;
    logic [SCALED_W-1:0] average_scaled;
    logic [SCALED_W-1:0] env_scaled;
    logic                hit;
    logic [  DIFF_W-1:0] average_diff;
    logic [   AVG_W-1:0] average_step;
    logic [   AVG_W-1:0] average_next;
    logic [   AVG_W-1:0] average_hit_step;
    logic [   AVG_W-1:0] average_hit_next;

    // Magnitudes
    always_ff @(posedge core_clk) begin
      if (valid_r0) begin
        mag_i_r1 <= magnitude(i_r0[lane]);
        mag_q_r1 <= magnitude(q_r0[lane]);
      end
    end

    // Envelope
    assign mag_sum = (MAG_W + 1)'(mag_i_r1) + (MAG_W + 1)'(mag_q_r1);

    always_ff @(posedge core_clk) begin
      if (valid_r1) begin
        env_r2 <= (mag_sum > (MAG_W + 1)'(ENV_MAX)) ? ENV_MAX : mag_sum[ENV_W-1:0];
      end
    end

    // Hit decision
    // The average feeds back into itself every cycle. e > max(MIN, aF >> 4) is evaluated as
    // e > MIN and 16 e > aF, so only the multiply and one compare sit on the loop.
    assign average_scaled   = average_q * factor;
    assign env_scaled       = SCALED_W'({env_r2, {FACTOR_FRAC{1'b0}}});
    assign hit              = enable && (env_r2 > min_level) && (env_scaled > average_scaled);

    // Running average
    assign average_diff     = DIFF_W'(env_r2) - DIFF_W'(average_q);
    assign average_step     = AVG_W'($signed(average_diff) >>> avg_shift);
    assign average_next     = average_q + average_step;

    // A hit still moves the average, sixteen times slower, so a lane whose level settles above
    // the minimum threshold cannot stay blanked for ever.
    assign average_hit_step = AVG_W'($signed(average_diff) >>> (avg_shift + 5'd4));
    assign average_hit_next = average_q + average_hit_step;

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        average_q <= '0;
      end else if (average_restore) begin
        average_q <= average_start_q;
      end else if (average_update) begin
        average_q <= hit ? average_hit_next : average_next;
      end
    end

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        average_start_q <= '0;
      end else if (average_save) begin
        average_start_q <= average_q;
      end
    end

    always_ff @(posedge core_clk) begin
      if (valid_r2) begin
        hit_r3[lane] <= hit;
      end
    end
  end

  assign busy = valid_r0 || valid_r1 || valid_r2 || valid_r3;

endmodule
