// Delay-switch-delay commutator that pairs the outputs of one stage for the next.
module ctg_fft_commutator
  import ctg_fft_pkg::*;
#(
    parameter int unsigned SPAN_LOG2  = 0,
    parameter int unsigned ACTIVE_MIN = 1   // smallest block log2 size that uses this stage
) (
    input  logic             clk,
    input  logic             rst_n,
    input  ctg_fft_element_t in_upper,
    input  ctg_fft_element_t in_lower,
    output ctg_fft_element_t out_upper,
    output ctg_fft_element_t out_lower
);

  localparam int unsigned SPAN = 1 << SPAN_LOG2;

  logic             [SPAN_LOG2:0] phase_q;
  logic             [SPAN_LOG2:0] phase;
  logic                           active;
  logic                           crossed;
  ctg_fft_element_t               lower_delayed;
  ctg_fft_element_t               switch_upper;
  ctg_fft_element_t               switch_lower;
  ctg_fft_element_t               upper_delayed;
  ctg_fft_element_t               out_upper_q;
  ctg_fft_element_t               out_lower_q;

  // PHASE IN THE PARENT SUB-BLOCK
  assign phase = in_upper.tag.first ? '0 : phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (in_upper.tag.valid) begin
      phase_q <= phase + 1'b1;
    end
  end

  // The switch crosses in the second half of every parent sub-block of a block that uses
  // the stage. Bubbles and bypassed blocks pass straight, which is also what the tail of
  // the previous block needs.
  assign active  = in_upper.tag.log2_size >= SIZE_W'(ACTIVE_MIN);
  assign crossed = in_upper.tag.valid && active && phase[SPAN_LOG2];

  // DELAY, SWITCH, DELAY
  ctg_fft_delay #(
      .WIDTH(ELEMENT_W),
      .DELAY(SPAN)
  ) u_lower_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_lower),
      .out_data(lower_delayed)
  );

  assign switch_upper = crossed ? lower_delayed : in_upper;
  assign switch_lower = crossed ? in_upper : lower_delayed;

  ctg_fft_delay #(
      .WIDTH(ELEMENT_W),
      .DELAY(SPAN)
  ) u_upper_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (switch_upper),
      .out_data(upper_delayed)
  );

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_upper_q <= '0;
      out_lower_q <= '0;
    end else begin
      out_upper_q <= upper_delayed;
      out_lower_q <= switch_lower;
    end
  end

  assign out_upper = out_upper_q;
  assign out_lower = out_lower_q;

endmodule
