// Latch-based clock gate wrapper.
module ctg_clock_gate (
    input  logic clk_in,
    input  logic enable,
    input  logic test_enable,
    output logic clk_out
);

  logic enable_latched;

  // INTENDED LATCH
  // This is the only latch in the design. Latch checks exclude it by the module name
  // ctg_clock_gate.
  always_latch begin
    if (!clk_in) begin
      enable_latched = enable | test_enable;
    end
  end

  assign clk_out = clk_in & enable_latched;

endmodule
