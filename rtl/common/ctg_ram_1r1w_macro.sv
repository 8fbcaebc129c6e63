// One-read one-write RAM tiled onto ASAP7 fakeregfile macros.
module ctg_ram_1r1w_macro #(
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

  // MACRO TABLE
  localparam int unsigned MACRO_COUNT = 3;

  typedef enum int unsigned {
    REGFILE_128X64 = 0,
    REGFILE_64X64  = 1,
    REGFILE_32X46  = 2
  } macro_e;

  localparam int unsigned MACRO_WORDS[MACRO_COUNT] = '{128, 64, 32};
  localparam int unsigned MACRO_BITS[MACRO_COUNT] = '{64, 64, 46};
  localparam longint unsigned MACRO_X_NM[MACRO_COUNT] = '{8360, 8360, 6080};
  localparam longint unsigned MACRO_Y_NM[MACRO_COUNT] = '{33600, 28000, 16800};
  localparam longint unsigned HALO_NM = 2000;  // MACRO_PLACE_HALO

  function automatic int unsigned ceil_div(int unsigned numerator, int unsigned denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  // MACRO CHOICE
  // The macro whose tiles cover the array in the least placed area, halo included, is used.
  // Equal costs keep the larger macro, which comes first in the table.
  function automatic macro_e pick_macro();
    macro_e          best;
    longint unsigned best_cost;
    longint unsigned tiles;
    longint unsigned cost;

    best      = REGFILE_128X64;
    best_cost = '1;
    for (int unsigned m = 0; m < MACRO_COUNT; m++) begin
      tiles = 64'(ceil_div(WIDTH, MACRO_BITS[m])) * 64'(ceil_div(DEPTH, MACRO_WORDS[m]));
      cost  = tiles * (MACRO_X_NM[m] + 2 * HALO_NM) * (MACRO_Y_NM[m] + 2 * HALO_NM);
      if (cost < best_cost) begin
        best      = macro_e'(m);
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam macro_e MACRO = pick_macro();
  localparam int unsigned TILE_WORDS = MACRO_WORDS[MACRO];
  localparam int unsigned TILE_BITS = MACRO_BITS[MACRO];
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_WORDS);
  localparam int unsigned SLICES = ceil_div(WIDTH, TILE_BITS);
  localparam int unsigned BANKS = ceil_div(DEPTH, TILE_WORDS);
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_W = SLICES * TILE_BITS;

  logic [TILE_ADDR_W+BANK_W-1:0]               wr_addr_full;
  logic [       TILE_ADDR_W-1:0]               wr_tile_addr;
  logic [            BANK_W-1:0]               wr_bank;
  logic [             BANKS-1:0]               wr_bank_enable;
  logic [          PADDED_W-1:0]               wr_data_padded;
  logic [TILE_ADDR_W+BANK_W-1:0]               rd_addr_full;
  logic [       TILE_ADDR_W-1:0]               rd_tile_addr;
  logic [            BANK_W-1:0]               rd_bank;
  logic [             BANKS-1:0]               rd_bank_enable;
  // verilator lint_off UNUSEDSIGNAL
  // Columns past WIDTH in the last slice are written as zero and never read.
  logic [             BANKS-1:0][PADDED_W-1:0] bank_rd_data;
  // verilator lint_on UNUSEDSIGNAL
  logic [             WIDTH-1:0]               tile_rd_data;

  // ADDRESS SPLIT
  assign wr_addr_full   = (TILE_ADDR_W + BANK_W)'(wr_addr);
  assign wr_tile_addr   = wr_addr_full[TILE_ADDR_W-1:0];
  assign wr_bank        = wr_addr_full[TILE_ADDR_W+:BANK_W];
  assign wr_data_padded = PADDED_W'(wr_data);
  assign rd_addr_full   = (TILE_ADDR_W + BANK_W)'(rd_addr);
  assign rd_tile_addr   = rd_addr_full[TILE_ADDR_W-1:0];
  assign rd_bank        = rd_addr_full[TILE_ADDR_W+:BANK_W];

  // TILES
  // The write mask is tied open because the wrapper always writes whole words.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign wr_bank_enable[b] = wr_en && (wr_bank == BANK_W'(b));
    assign rd_bank_enable[b] = rd_en && (rd_bank == BANK_W'(b));

    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      if (MACRO == REGFILE_128X64) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .ren_in(rd_bank_enable[b]),
            .raddr_in(rd_tile_addr),
            .rdata_out(bank_rd_data[b][s*TILE_BITS+:TILE_BITS]),
            .wclk(clk),
            .wen_in(wr_bank_enable[b]),
            .waddr_in(wr_tile_addr),
            .wdata_in(wr_data_padded[s*TILE_BITS+:TILE_BITS]),
            .wmask_in({TILE_BITS{1'b1}})
        );
      end else if (MACRO == REGFILE_64X64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk(clk),
            .ren_in(rd_bank_enable[b]),
            .raddr_in(rd_tile_addr),
            .rdata_out(bank_rd_data[b][s*TILE_BITS+:TILE_BITS]),
            .wclk(clk),
            .wen_in(wr_bank_enable[b]),
            .waddr_in(wr_tile_addr),
            .wdata_in(wr_data_padded[s*TILE_BITS+:TILE_BITS]),
            .wmask_in({TILE_BITS{1'b1}})
        );
      end else begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk(clk),
            .ren_in(rd_bank_enable[b]),
            .raddr_in(rd_tile_addr),
            .rdata_out(bank_rd_data[b][s*TILE_BITS+:TILE_BITS]),
            .wclk(clk),
            .wen_in(wr_bank_enable[b]),
            .waddr_in(wr_tile_addr),
            .wdata_in(wr_data_padded[s*TILE_BITS+:TILE_BITS]),
            .wmask_in({TILE_BITS{1'b1}})
        );
      end
    end
  end

  // BANK SELECT
  // The bank of the last read is kept, so the output holds until the next read like the
  // macro output does.
  if (BANKS == 1) begin : g_one_bank
    assign tile_rd_data = bank_rd_data[0][WIDTH-1:0];
  end else begin : g_banks
    logic [BANK_W-1:0] read_bank_q;

    always_ff @(posedge clk) begin
      if (rd_en) begin
        read_bank_q <= rd_bank;
      end
    end

    assign tile_rd_data = bank_rd_data[read_bank_q][WIDTH-1:0];
  end

  // OUTPUT STAGE
  if (READ_LATENCY == 1) begin : g_macro_out
    assign rd_data = tile_rd_data;
  end else if (READ_LATENCY == 2) begin : g_registered_out
    logic             read_q;
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      read_q <= rd_en;
    end

    always_ff @(posedge clk) begin
      if (read_q) begin
        rd_data_q <= tile_rd_data;
      end
    end

    assign rd_data = rd_data_q;
  end else begin : g_bad_latency
    $error("ctg_ram_1r1w_macro: READ_LATENCY must be 1 or 2");
  end

endmodule
