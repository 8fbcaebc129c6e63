// Simulation model of the ASAP7 fakeram7_256x256 single-port macro.
module fakeram7_256x256 (
    input              clk,
    input              ce_in,
    input              we_in,
    input      [  7:0] addr_in,
    input      [255:0] wd_in,
    output reg [255:0] rd_out
);

  reg [255:0] mem[0:255];

  // The Liberty view times rd_out from the clock edge of a read and says nothing of write
  // or idle cycles. The model holds rd_out through them, as the RAM wrappers expect.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
