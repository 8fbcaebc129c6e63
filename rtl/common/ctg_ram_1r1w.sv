// One-read one-write RAM wrapper around a behavioural array.
module ctg_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned READ_LATENCY = 1,
    parameter int unsigned ADDR_COPIES = 1,
    parameter int unsigned ENABLE_COPIES = 1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                                 clk,
    input  logic [ENABLE_COPIES-1:0]             wr_en,
    input  logic [  ADDR_COPIES-1:0][ADDR_W-1:0] wr_addr,
    input  logic [        WIDTH-1:0]             wr_data,
    input  logic [ENABLE_COPIES-1:0]             rd_en,
    input  logic [  ADDR_COPIES-1:0][ADDR_W-1:0] rd_addr,
    output logic [        WIDTH-1:0]             rd_data
);

  // ADDRESS AND ENABLE COPIES
  // The caller may drive several equal copies of each address from separate flops. Copy c
  // serves the data bits from ceil(c * WIDTH / ADDR_COPIES) up to the next copy's first bit,
  // so no address flop drives the whole width. With ENABLE_COPIES equal to ADDR_COPIES the
  // enables come in equal copies too, one beside each address copy.
  if (ADDR_COPIES < 1 || ADDR_COPIES > WIDTH) begin : g_bad_copies
    $error("ctg_ram_1r1w: ADDR_COPIES must be from 1 to WIDTH");
  end

  if (ENABLE_COPIES != 1 && ENABLE_COPIES != ADDR_COPIES) begin : g_bad_enables
    $error("ctg_ram_1r1w: ENABLE_COPIES must be 1 or ADDR_COPIES");
  end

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
        .READ_LATENCY(READ_LATENCY),
        .ADDR_COPIES(ADDR_COPIES),
        .ENABLE_COPIES(ENABLE_COPIES)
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
    logic [WIDTH-1:0] macro_rdata;

    // ARRAY
    // A read and a write of one address in one cycle return the old data, as the register
    // file macro does. Callers that need the new word must bypass it themselves. Each
    // address copy has its own array of its bits, written in an always_ff without reset so
    // synthesis infers a memory. With several copies and few words, every copy reads through
    // a decoded pick, so each pick bit gates one group of bits instead of an address bit
    // steering every mux of the group.
    localparam bit PICK_READ = (ADDR_COPIES > 1) && (DEPTH <= 32);

    for (genvar c = 0; c < ADDR_COPIES; c++) begin : g_group
      localparam int unsigned LOW = (c * WIDTH + ADDR_COPIES - 1) / ADDR_COPIES;
      localparam int unsigned HIGH = ((c + 1) * WIDTH + ADDR_COPIES - 1) / ADDR_COPIES;
      localparam int unsigned BITS = HIGH - LOW;
      localparam int unsigned ENABLE = (ENABLE_COPIES == 1) ? 0 : c;

      logic [BITS-1:0] mem[DEPTH];

      always_ff @(posedge clk) begin
        if (wr_en[ENABLE]) begin
          mem[wr_addr[c]] <= wr_data[LOW+:BITS];
        end
      end

      if (PICK_READ) begin : g_pick
        logic [DEPTH-1:0]           rd_pick;
        logic [DEPTH-1:0][BITS-1:0] words;
        logic [ BITS-1:0]           picked;

        for (genvar w = 0; w < DEPTH; w++) begin : g_word
          assign rd_pick[w] = rd_addr[c] == ADDR_W'(w);
          assign words[w]   = mem[w];
        end

        ctg_onehot_pick #(
            .WIDTH  (BITS),
            .SOURCES(DEPTH)
        ) u_pick (
            .sources(words),
            .pick   (rd_pick),
            .picked (picked)
        );

        always_ff @(posedge clk) begin
          if (rd_en[ENABLE]) begin
            macro_rdata[LOW+:BITS] <= picked;
          end
        end
      end else begin : g_index
        always_ff @(posedge clk) begin
          if (rd_en[ENABLE]) begin
            macro_rdata[LOW+:BITS] <= mem[rd_addr[c]];
          end
        end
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
