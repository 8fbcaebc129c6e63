// Corner-turn ring of 3,072 records and the hint of every segment slot.
module ctg_dfft_ring
  import ctg_pkg::*;
  import ctg_dfft_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         ring_wr_en,
    input  logic                                         ring_wr_bank,
    input  logic                                         ring_wr_half,
    input  logic [ RING_ROW_W-1:0]                       ring_wr_row,
    input  logic [RING_WORD_W-1:0]                       ring_wr_data,
    input  logic                                         hint_wr_en,
    input  logic [RING_SLOT_W-1:0]                       hint_wr_slot,
    input  logic [HINT_WORD_W-1:0]                       hint_wr_data,
    input  logic                                         ring_rd_en,
    input  logic                                         ring_rd_half,
    input  logic [            1:0][1:0][ RING_ROW_W-1:0] ring_rd_row,   // by bank and half
    output logic [            1:0][1:0][RING_WORD_W-1:0] ring_rd_data,  // 3 cycles on
    input  logic                                         hint_rd_en,
    input  logic [RING_SLOT_W-1:0]                       hint_rd_slot,
    output logic [HINT_WORD_W-1:0]                       hint_rd_data   // 3 cycles on
);

  localparam int unsigned COLUMN_W = RING_WORD_W / RING_COLUMNS;

  if (COLUMN_W * RING_COLUMNS != RING_WORD_W) begin : g_bad_columns
    $error("ctg_dfft_ring: the ring word must split into equal columns");
  end

  logic [1:0][1:0][RING_COLUMNS-1:0] write_enable_q;  // [bank][half][column]
  logic [1:0][1:0][RING_COLUMNS-1:0][RING_ROW_W-1:0] write_row_q;
  logic [1:0][1:0][RING_WORD_W-1:0] write_data_q;
  logic [1:0][1:0][RING_COLUMNS-1:0] read_enable_q;
  logic [1:0][1:0][RING_COLUMNS-1:0][RING_ROW_W-1:0] read_row_q;
  logic hint_read_enable_q;
  logic [RING_SLOT_W-1:0] hint_read_slot_q;

  // RING BANKS
  // Bank 0 holds loops below Nc / 2 and bank 1 the rest, so records k and k + Nc / 2 of a
  // segment are read in one cycle. Each bank is split into the two halves of a record,
  // which hold bins 2p and 2p + 1, and the feed picks the half of its channel from the four
  // outputs. A half is one RAM of five column groups, twelve macros each.
  //
  // Every column group has its own registered write enable, write row, read enable and
  // read row, kept apart in synthesis and handed to the RAM wrapper as its copies, so no
  // flop drives the pins of more than one column group. The write lands a cycle after the
  // fetch presents it, still before the segment-ready pulse lets the feed read the segment.
  // Row and data registers load in every cycle and are used only under their enables.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar half = 0; half < 2; half++) begin : g_half
      (* keep *)
      always_ff @(posedge clk) begin
        write_data_q[bank][half] <= ring_wr_data;
      end

      for (genvar column = 0; column < RING_COLUMNS; column++) begin : g_column
        (* keep *)
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            write_enable_q[bank][half][column] <= 1'b0;
            write_row_q[bank][half][column]    <= '0;
            read_enable_q[bank][half][column]  <= 1'b0;
            read_row_q[bank][half][column]     <= '0;
          end else begin
            write_enable_q[bank][half][column] <= ring_wr_en && (ring_wr_bank == 1'(bank)) &&
                                                  (ring_wr_half == 1'(half));
            write_row_q[bank][half][column] <= ring_wr_row;
            read_enable_q[bank][half][column] <= ring_rd_en && (ring_rd_half == 1'(half));
            read_row_q[bank][half][column] <= ring_rd_row[bank][half];
          end
        end
      end

      ctg_ram_1r1w #(
          .WIDTH        (RING_WORD_W),
          .DEPTH        (RING_ROWS),
          .READ_LATENCY (2),
          .ADDR_COPIES  (RING_COLUMNS),
          .ENABLE_COPIES(RING_COLUMNS)
      ) u_ram (
          .clk    (clk),
          .wr_en  (write_enable_q[bank][half]),
          .wr_addr(write_row_q[bank][half]),
          .wr_data(write_data_q[bank][half]),
          .rd_en  (read_enable_q[bank][half]),
          .rd_addr(read_row_q[bank][half]),
          .rd_data(ring_rd_data[bank][half])
      );
    end
  end

  // HINTS
  // The hint read is registered like the ring reads, so both arrive together.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hint_read_enable_q <= 1'b0;
      hint_read_slot_q   <= '0;
    end else begin
      hint_read_enable_q <= hint_rd_en;
      hint_read_slot_q   <= hint_rd_slot;
    end
  end

  ctg_ram_1r1w #(
      .WIDTH       (HINT_WORD_W),
      .DEPTH       (RING_SLOTS_MAX),
      .READ_LATENCY(2)
  ) u_hint_ram (
      .clk    (clk),
      .wr_en  (hint_wr_en),
      .wr_addr(hint_wr_slot),
      .wr_data(hint_wr_data),
      .rd_en  (hint_read_enable_q),
      .rd_addr(hint_read_slot_q),
      .rd_data(hint_rd_data)
  );

endmodule
