// Single-port RAM wrapper around a behavioural array.
module ctg_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned READ_LATENCY = 1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // MACRO MAPPING
`ifdef CTG_ASAP7_MACROS
  // Arrays over 4,096 bits are tiled onto macros. The flow builds nothing larger from flops.
  localparam bit USE_MACRO = WIDTH * DEPTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    ctg_ram_sp_macro #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .READ_LATENCY(READ_LATENCY)
    ) u_macro (
        .clk(clk),
        .en(en),
        .we(we),
        .addr(addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] macro_rdata;

    // ARRAY
    // Kept in one always_ff without reset so synthesis infers a memory.
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          macro_rdata <= mem[addr];
        end
      end
    end

    // OUTPUT STAGE
    if (READ_LATENCY == 1) begin : g_macro_out
      assign rdata = macro_rdata;
    end else if (READ_LATENCY == 2) begin : g_registered_out
      logic [WIDTH-1:0] rdata_q;

      // The macro output holds until the next read, so the register can load every cycle.
      always_ff @(posedge clk) begin
        rdata_q <= macro_rdata;
      end

      assign rdata = rdata_q;
    end else begin : g_bad_latency
      $error("ctg_ram_sp: READ_LATENCY must be 1 or 2");
    end
  end

endmodule
