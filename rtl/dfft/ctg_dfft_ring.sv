// Corner-turn ring of 3,072 records and the hint of every segment slot.
module ctg_dfft_ring
  import ctg_pkg::*;
  import ctg_dfft_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    ring_wr_en,
    input  logic                                    ring_wr_bank,
    input  logic                                    ring_wr_half,
    input  logic [ RING_ROW_W-1:0]                  ring_wr_row,
    input  logic [RING_WORD_W-1:0]                  ring_wr_data,
    input  logic                                    hint_wr_en,
    input  logic [RING_SLOT_W-1:0]                  hint_wr_slot,
    input  logic [HINT_WORD_W-1:0]                  hint_wr_data,
    input  logic                                    ring_rd_en,
    input  logic                                    ring_rd_half,
    input  logic [            1:0][1:0][RING_ROW_W-1:0] ring_rd_row,   // copies by bank and half
    output logic [            1:0][1:0][RING_WORD_W-1:0] ring_rd_data,  // 2 cycles on, by bank and half
    input  logic                                    hint_rd_en,
    input  logic [RING_SLOT_W-1:0]                  hint_rd_slot,
    output logic [HINT_WORD_W-1:0]                  hint_rd_data   // 2 cycles on
);


  logic [1:0][1:0]                  write_enable_q;  // [bank][half]
  logic [1:0][1:0][RING_ROW_W-1:0]  write_row_q;
  logic [RING_WORD_W-1:0]           write_data_q;

  // WRITE COPIES
  // Every RAM has its own registered copy of the write enable and row, kept apart in
  // synthesis, so no flop drives the address pins of all four. The write lands a cycle
  // after the fetch presents it, which is still before the segment-ready pulse that lets
  // the feed read the segment.
  for (genvar bank = 0; bank < 2; bank++) begin : g_write_bank
    for (genvar half = 0; half < 2; half++) begin : g_write_half
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_enable_q[bank][half] <= 1'b0;
          write_row_q[bank][half]    <= '0;
        end else begin
          write_enable_q[bank][half] <= ring_wr_en && (ring_wr_bank == 1'(bank))
                                                   && (ring_wr_half == 1'(half));
          if (ring_wr_en) begin
            write_row_q[bank][half] <= ring_wr_row;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ring_wr_en) begin
      write_data_q <= ring_wr_data;
    end
  end

  // RING BANKS
  // Bank 0 holds loops below Nc / 2 and bank 1 the rest, so records k and k + Nc / 2 of a
  // segment are read in one cycle. Each bank is split into the two halves of a record,
  // which hold bins 2p and 2p + 1. Every RAM takes its own copy of the read row, and the
  // feed picks the half of its channel from the four outputs.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar half = 0; half < 2; half++) begin : g_half
      ctg_ram_1r1w #(
          .WIDTH       (RING_WORD_W),
          .DEPTH       (RING_ROWS),
          .READ_LATENCY(2)
      ) u_ram (
          .clk    (clk),
          .wr_en  (write_enable_q[bank][half]),
          .wr_addr(write_row_q[bank][half]),
          .wr_data(write_data_q),
          .rd_en  (ring_rd_en && (ring_rd_half == 1'(half))),
          .rd_addr(ring_rd_row[bank][half]),
          .rd_data(ring_rd_data[bank][half])
      );
    end
  end

  // HINTS
  ctg_ram_1r1w #(
      .WIDTH       (HINT_WORD_W),
      .DEPTH       (RING_SLOTS_MAX),
      .READ_LATENCY(2)
  ) u_hint_ram (
      .clk    (clk),
      .wr_en  (hint_wr_en),
      .wr_addr(hint_wr_slot),
      .wr_data(hint_wr_data),
      .rd_en  (hint_rd_en),
      .rd_addr(hint_rd_slot),
      .rd_data(hint_rd_data)
  );

endmodule
