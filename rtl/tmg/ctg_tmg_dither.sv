// Frame dither from sixteen steps of the Galois LFSR, unrolled.
module ctg_tmg_dither
  import ctg_tmg_pkg::*;
(
    input  logic                enable,
    input  logic [  LFSR_W-1:0] seed,
    input  logic [  LFSR_W-1:0] frame,
    output logic [DITHER_W-1:0] dither
);

  logic [  LFSR_W-1:0]             start;
  logic [LFSR_STEPS:0][LFSR_W-1:0] state;

  // START STATE
  assign start = ((seed ^ frame) == '0) ? LFSR_ZERO_SEED : (seed ^ frame);

  // STEPS
  assign state[0] = start;

  for (genvar step = 0; step < LFSR_STEPS; step++) begin : g_step
    assign state[step+1] = (state[step] >> 1) ^ (state[step][0] ? LFSR_FEEDBACK : '0);
  end

  assign dither = enable ? state[LFSR_STEPS][DITHER_W-1:0] : '0;

endmodule
