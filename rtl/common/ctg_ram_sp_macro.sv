// Single-port RAM tiled onto ASAP7 fakeram macros.
module ctg_ram_sp_macro #(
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

  // MACRO TABLE
  localparam int unsigned MACRO_COUNT = 5;

  typedef enum int unsigned {
    RAM_2048X39 = 0,
    RAM_256X256 = 1,
    RAM_64X256  = 2,
    RAM_128X64  = 3,
    RAM_256X32  = 4
  } macro_e;

  localparam int unsigned MACRO_WORDS[MACRO_COUNT] = '{2048, 256, 64, 128, 256};
  localparam int unsigned MACRO_BITS[MACRO_COUNT] = '{39, 256, 256, 64, 32};
  localparam longint unsigned MACRO_X_NM[MACRO_COUNT] = '{20330, 33250, 33250, 16720, 8360};
  localparam longint unsigned MACRO_Y_NM[MACRO_COUNT] = '{166600, 84000, 46800, 21600, 42000};
  localparam longint unsigned HALO_NM = 2000;  // MACRO_PLACE_HALO

  function automatic int unsigned ceil_div(int unsigned numerator, int unsigned denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  // MACRO CHOICE
  // The macro whose tiles cover the array in the least placed area, halo included, is used.
  // Every fakeram has about the same area per bit, so the halo and the unused columns and
  // rows decide. Equal costs keep the larger macro, which comes first in the table.
  function automatic macro_e pick_macro();
    macro_e          best;
    longint unsigned best_cost;
    longint unsigned tiles;
    longint unsigned cost;

    best      = RAM_2048X39;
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

  logic [TILE_ADDR_W+BANK_W-1:0]               addr_full;
  logic [       TILE_ADDR_W-1:0]               tile_addr;
  logic [            BANK_W-1:0]               bank;
  logic [             BANKS-1:0]               bank_enable;
  logic [          PADDED_W-1:0]               wdata_padded;
  // verilator lint_off UNUSEDSIGNAL
  // Columns past WIDTH in the last slice are written as zero and never read.
  logic [             BANKS-1:0][PADDED_W-1:0] bank_rdata;
  // verilator lint_on UNUSEDSIGNAL
  logic [             WIDTH-1:0]               tile_rdata;

  // ADDRESS SPLIT
  assign addr_full    = (TILE_ADDR_W + BANK_W)'(addr);
  assign tile_addr    = addr_full[TILE_ADDR_W-1:0];
  assign bank         = addr_full[TILE_ADDR_W+:BANK_W];
  assign wdata_padded = PADDED_W'(wdata);

  // TILES
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_enable[b] = en && (bank == BANK_W'(b));

    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      if (MACRO == RAM_2048X39) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk(clk),
            .ce_in(bank_enable[b]),
            .we_in(we),
            .addr_in(tile_addr),
            .wd_in(wdata_padded[s*TILE_BITS+:TILE_BITS]),
            .rd_out(bank_rdata[b][s*TILE_BITS+:TILE_BITS])
        );
      end else if (MACRO == RAM_256X256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk(clk),
            .ce_in(bank_enable[b]),
            .we_in(we),
            .addr_in(tile_addr),
            .wd_in(wdata_padded[s*TILE_BITS+:TILE_BITS]),
            .rd_out(bank_rdata[b][s*TILE_BITS+:TILE_BITS])
        );
      end else if (MACRO == RAM_64X256) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk(clk),
            .ce_in(bank_enable[b]),
            .we_in(we),
            .addr_in(tile_addr),
            .wd_in(wdata_padded[s*TILE_BITS+:TILE_BITS]),
            .rd_out(bank_rdata[b][s*TILE_BITS+:TILE_BITS])
        );
      end else if (MACRO == RAM_128X64) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk(clk),
            .ce_in(bank_enable[b]),
            .we_in(we),
            .addr_in(tile_addr),
            .wd_in(wdata_padded[s*TILE_BITS+:TILE_BITS]),
            .rd_out(bank_rdata[b][s*TILE_BITS+:TILE_BITS])
        );
      end else begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk(clk),
            .ce_in(bank_enable[b]),
            .we_in(we),
            .addr_in(tile_addr),
            .wd_in(wdata_padded[s*TILE_BITS+:TILE_BITS]),
            .rd_out(bank_rdata[b][s*TILE_BITS+:TILE_BITS])
        );
      end
    end
  end

  // BANK SELECT
  // The bank of the last read is kept as a one-hot pick, so the output holds through writes
  // and idle cycles like the macro output does. Every group of SELECT_BITS output bits has
  // its own copy of the pick, kept apart in synthesis, because one copy would drive the
  // output mux of the whole word.
  localparam int unsigned SELECT_BITS = 32;
  localparam int unsigned SELECT_COPIES = ceil_div(WIDTH, SELECT_BITS);

  if (BANKS == 1) begin : g_one_bank
    assign tile_rdata = bank_rdata[0][WIDTH-1:0];
  end else begin : g_banks
    logic [        BANKS-1:0][WIDTH-1:0] bank_words;
    logic [SELECT_COPIES-1:0][BANKS-1:0] pick_q;

    for (genvar b = 0; b < BANKS; b++) begin : g_bank_word
      assign bank_words[b] = bank_rdata[b][WIDTH-1:0];
    end

    for (genvar c = 0; c < SELECT_COPIES; c++) begin : g_copy
      (* keep *)
      always_ff @(posedge clk) begin
        if (en && !we) begin
          pick_q[c] <= bank_enable;
        end
      end
    end

    ctg_onehot_pick #(
        .WIDTH     (WIDTH),
        .SOURCES   (BANKS),
        .GROUP_BITS(SELECT_BITS)
    ) u_pick (
        .sources(bank_words),
        .pick   (pick_q),
        .picked (tile_rdata)
    );
  end

  // OUTPUT STAGE
  if (READ_LATENCY == 1) begin : g_macro_out
    assign rdata = tile_rdata;
  end else if (READ_LATENCY == 2) begin : g_registered_out
    logic             read_q;
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      read_q <= en && !we;
    end

    always_ff @(posedge clk) begin
      if (read_q) begin
        rdata_q <= tile_rdata;
      end
    end

    assign rdata = rdata_q;
  end else begin : g_bad_latency
    $error("ctg_ram_sp_macro: READ_LATENCY must be 1 or 2");
  end

endmodule
