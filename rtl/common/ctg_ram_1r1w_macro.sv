// One-read one-write RAM tiled onto ASAP7 fakeregfile macros.
module ctg_ram_1r1w_macro #(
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

  // WORD FOLDING
  // A RAM narrower than half a macro row keeps several words in one row, a power of two of
  // them, and writes one word through the write mask. Deep narrow RAMs then need half the
  // macros or fewer. The Liberty view gives no mask polarity, so a set bit is taken to
  // enable the write, as in the simulation model.
  function automatic int unsigned fold_of(int unsigned bits);
    int unsigned fold;

    fold = 1;
    for (int unsigned words = 2; words * WIDTH <= bits; words = 2 * words) begin
      fold = words;
    end
    return fold;
  endfunction

  // MACRO CHOICE
  // The macro whose tiles cover the array in the least placed area, halo included, is used.
  // Equal costs keep the larger macro, which comes first in the table.
  function automatic macro_e pick_macro();
    macro_e          best;
    longint unsigned best_cost;
    int unsigned     fold;
    longint unsigned tiles;
    longint unsigned cost;

    best      = REGFILE_128X64;
    best_cost = '1;
    for (int unsigned m = 0; m < MACRO_COUNT; m++) begin
      fold = fold_of(MACRO_BITS[m]);
      tiles = 64'(ceil_div(fold * WIDTH, MACRO_BITS[m])) *
          64'(ceil_div(ceil_div(DEPTH, fold), MACRO_WORDS[m]));
      cost = tiles * (MACRO_X_NM[m] + 2 * HALO_NM) * (MACRO_Y_NM[m] + 2 * HALO_NM);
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
  localparam int unsigned FOLD = fold_of(TILE_BITS);
  localparam int unsigned SLOT_W = $clog2(FOLD);  // zero when unfolded
  localparam int unsigned ROW_BITS = FOLD * WIDTH;
  localparam int unsigned SLICES = ceil_div(ROW_BITS, TILE_BITS);
  localparam int unsigned BANKS = ceil_div(ceil_div(DEPTH, FOLD), TILE_WORDS);
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned FULL_ADDR_W = SLOT_W + TILE_ADDR_W + BANK_W;
  localparam int unsigned PADDED_W = SLICES * TILE_BITS;

  localparam int unsigned TILES = BANKS * SLICES;

  // ADDRESS COPIES
  // The tiles are spread evenly over the address copies in bank order, and each group of
  // output bits takes the copy that serves its first bit. An enable copy goes with each
  // address copy when there are as many.
  function automatic int unsigned tile_copy(int unsigned bank, int unsigned slice);
    return (bank * SLICES + slice) * ADDR_COPIES / TILES;
  endfunction

  function automatic int unsigned bit_copy(int unsigned bit_index);
    return bit_index * ADDR_COPIES / WIDTH;
  endfunction

  function automatic int unsigned enable_copy(int unsigned copy);
    return (ENABLE_COPIES == 1) ? 0 : copy;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // A copy may serve no tile, and its row and bank bits are then left unread.
  logic [ADDR_COPIES-1:0][FULL_ADDR_W-1:0] wr_addr_full;
  logic [ADDR_COPIES-1:0][TILE_ADDR_W-1:0] wr_row;
  logic [ADDR_COPIES-1:0][     BANK_W-1:0] wr_bank;
  logic [ADDR_COPIES-1:0][   PADDED_W-1:0] wr_mask_row;
  logic [ADDR_COPIES-1:0][FULL_ADDR_W-1:0] rd_addr_full;
  logic [ADDR_COPIES-1:0][TILE_ADDR_W-1:0] rd_row;
  logic [ADDR_COPIES-1:0][     BANK_W-1:0] rd_bank;
  // Columns past the last word of a row are never read.
  logic [      BANKS-1:0][   PADDED_W-1:0] bank_rd_data;
  // verilator lint_on UNUSEDSIGNAL
  logic [   PADDED_W-1:0]                  wr_data_row;
  logic [      WIDTH-1:0]                  tile_rd_data;

  // ADDRESS SPLIT
  for (genvar c = 0; c < ADDR_COPIES; c++) begin : g_split
    assign wr_addr_full[c] = FULL_ADDR_W'(wr_addr[c]);
    assign wr_row[c]       = wr_addr_full[c][SLOT_W+:TILE_ADDR_W];
    assign wr_bank[c]      = wr_addr_full[c][SLOT_W+TILE_ADDR_W+:BANK_W];
    assign rd_addr_full[c] = FULL_ADDR_W'(rd_addr[c]);
    assign rd_row[c]       = rd_addr_full[c][SLOT_W+:TILE_ADDR_W];
    assign rd_bank[c]      = rd_addr_full[c][SLOT_W+TILE_ADDR_W+:BANK_W];

    // WRITE MASK
    if (FOLD == 1) begin : g_whole_row
      assign wr_mask_row[c] = '1;
    end else begin : g_folded_row
      logic [SLOT_W-1:0]            wr_slot;
      logic [  FOLD-1:0][WIDTH-1:0] wr_mask_words;

      assign wr_slot = wr_addr_full[c][SLOT_W-1:0];

      for (genvar w = 0; w < FOLD; w++) begin : g_word
        assign wr_mask_words[w] = {WIDTH{wr_slot == SLOT_W'(w)}};
      end

      assign wr_mask_row[c] = PADDED_W'(wr_mask_words);
    end
  end

  // WRITE ROW
  assign wr_data_row = PADDED_W'({FOLD{wr_data}});

  // TILES
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      localparam int unsigned COPY = tile_copy(b, s);
      localparam int unsigned ENABLE = enable_copy(COPY);

      logic tile_rd_enable;
      logic tile_wr_enable;

      assign tile_rd_enable = rd_en[ENABLE] && (rd_bank[COPY] == BANK_W'(b));
      assign tile_wr_enable = wr_en[ENABLE] && (wr_bank[COPY] == BANK_W'(b));

      if (MACRO == REGFILE_128X64) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .ren_in(tile_rd_enable),
            .raddr_in(rd_row[COPY]),
            .rdata_out(bank_rd_data[b][s*TILE_BITS+:TILE_BITS]),
            .wclk(clk),
            .wen_in(tile_wr_enable),
            .waddr_in(wr_row[COPY]),
            .wdata_in(wr_data_row[s*TILE_BITS+:TILE_BITS]),
            .wmask_in(wr_mask_row[COPY][s*TILE_BITS+:TILE_BITS])
        );
      end else if (MACRO == REGFILE_64X64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk(clk),
            .ren_in(tile_rd_enable),
            .raddr_in(rd_row[COPY]),
            .rdata_out(bank_rd_data[b][s*TILE_BITS+:TILE_BITS]),
            .wclk(clk),
            .wen_in(tile_wr_enable),
            .waddr_in(wr_row[COPY]),
            .wdata_in(wr_data_row[s*TILE_BITS+:TILE_BITS]),
            .wmask_in(wr_mask_row[COPY][s*TILE_BITS+:TILE_BITS])
        );
      end else begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk(clk),
            .ren_in(tile_rd_enable),
            .raddr_in(rd_row[COPY]),
            .rdata_out(bank_rd_data[b][s*TILE_BITS+:TILE_BITS]),
            .wclk(clk),
            .wen_in(tile_wr_enable),
            .waddr_in(wr_row[COPY]),
            .wdata_in(wr_data_row[s*TILE_BITS+:TILE_BITS]),
            .wmask_in(wr_mask_row[COPY][s*TILE_BITS+:TILE_BITS])
        );
      end
    end
  end

  // BANK AND WORD SELECT
  // The bank and word of the last read are kept as a one-hot pick, so the output holds until
  // the next read like the macro output does. Each pick bit gates SELECT_BITS output bits,
  // and every group of output bits has its own copy of the pick, kept apart in synthesis,
  // because one copy would drive hundreds of gates.
  localparam int unsigned SELECT_BITS = 32;
  localparam int unsigned SELECT_COPIES = ceil_div(WIDTH, SELECT_BITS);
  localparam int unsigned SOURCES = BANKS * FOLD;

  if (SOURCES == 1) begin : g_one_source
    assign tile_rd_data = bank_rd_data[0][WIDTH-1:0];
  end else begin : g_sources
    logic [SOURCES-1:0][WIDTH-1:0] source_words;
    logic [SELECT_COPIES-1:0][SOURCES-1:0] pick_q;

    for (genvar b = 0; b < BANKS; b++) begin : g_bank_word
      for (genvar f = 0; f < FOLD; f++) begin : g_fold_word
        assign source_words[b*FOLD+f] = bank_rd_data[b][f*WIDTH+:WIDTH];
      end
    end

    for (genvar c = 0; c < SELECT_COPIES; c++) begin : g_copy
      localparam int unsigned COPY = bit_copy(c * SELECT_BITS);

      logic [SOURCES-1:0] rd_source_hit;

      for (genvar b = 0; b < BANKS; b++) begin : g_bank_hit
        for (genvar f = 0; f < FOLD; f++) begin : g_word_hit
          if (FOLD == 1) begin : g_whole
            assign rd_source_hit[b*FOLD+f] = rd_bank[COPY] == BANK_W'(b);
          end else begin : g_folded
            assign rd_source_hit[b*FOLD+f] = (rd_bank[COPY] == BANK_W'(b))
                && (rd_addr_full[COPY][SLOT_W-1:0] == SLOT_W'(f));
          end
        end
      end

      (* keep *)
      always_ff @(posedge clk) begin
        if (rd_en[enable_copy(COPY)]) begin
          pick_q[c] <= rd_source_hit;
        end
      end
    end

    ctg_onehot_pick #(
        .WIDTH     (WIDTH),
        .SOURCES   (SOURCES),
        .GROUP_BITS(SELECT_BITS)
    ) u_pick (
        .sources(source_words),
        .pick   (pick_q),
        .picked (tile_rd_data)
    );
  end

  // OUTPUT STAGE
  // The tile output holds between reads, so the register loads every cycle.
  if (READ_LATENCY == 1) begin : g_macro_out
    assign rd_data = tile_rd_data;
  end else if (READ_LATENCY == 2) begin : g_registered_out
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      rd_data_q <= tile_rd_data;
    end

    assign rd_data = rd_data_q;
  end else begin : g_bad_latency
    $error("ctg_ram_1r1w_macro: READ_LATENCY must be 1 or 2");
  end

endmodule
