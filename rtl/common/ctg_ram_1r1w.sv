// One-read one-write RAM wrapper around a behavioural array.
module ctg_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned READ_LATENCY = 1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // MACRO MAPPING
`ifdef CTG_ASAP7_MACROS
  // Arrays over 4,096 bits are tiled onto macros. The flow builds nothing larger from flops.
  localparam bit USE_MACRO = WIDTH * DEPTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    ctg_ram_1r1w_macro #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .READ_LATENCY(READ_LATENCY)
    ) u_macro (
        .clk(clk),
        .wr_en(wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en(rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end else begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] macro_rdata;

    // ARRAY
    // A read and a write of one address in one cycle return the old data, as the register
    // file macro does. Callers that need the new word must bypass it themselves.
    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        macro_rdata <= mem[rd_addr];
      end
    end

    // OUTPUT STAGE
    if (READ_LATENCY == 1) begin : g_macro_out
      assign rd_data = macro_rdata;
    end else if (READ_LATENCY == 2) begin : g_registered_out
      logic [WIDTH-1:0] rd_data_q;

      // The macro output holds until the next read, so the register can load every cycle.
      always_ff @(posedge clk) begin
        rd_data_q <= macro_rdata;
      end

      assign rd_data = rd_data_q;
    end else begin : g_bad_latency
      $error("ctg_ram_1r1w: READ_LATENCY must be 1 or 2");
    end
  end

endmodule
