// One-hot pick of one source word, with a copy of the pick for every group of output bits.
module ctg_onehot_pick #(
    parameter  int unsigned WIDTH      = 32,
    parameter  int unsigned SOURCES    = 2,
    parameter  int unsigned GROUP_BITS = 32,
    localparam int unsigned GROUPS     = (WIDTH + GROUP_BITS - 1) / GROUP_BITS
) (
    input  logic [SOURCES-1:0][  WIDTH-1:0] sources,
    input  logic [ GROUPS-1:0][SOURCES-1:0] pick,     // one-hot or zero, equal copies
    output logic [  WIDTH-1:0]              picked
);

  // Group g of the output is gated by pick copy g only, so a caller that registers one
  // copy per group keeps each pick flop at GROUP_BITS gates. No pick bit set gives zero.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned LOW = g * GROUP_BITS;
    localparam int unsigned BITS = (WIDTH - LOW < GROUP_BITS) ? WIDTH - LOW : GROUP_BITS;

    always_comb begin
      picked[LOW+:BITS] = '0;
      for (int unsigned s = 0; s < SOURCES; s++) begin
        picked[LOW+:BITS] = picked[LOW+:BITS] | (sources[s][LOW+:BITS] & {BITS{pick[g][s]}});
      end
    end
  end

endmodule
