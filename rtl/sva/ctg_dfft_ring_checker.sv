// Checker of the corner-turn ring slots of ctg_dfft.
module ctg_dfft_ring_checker
  import ctg_pkg::*;
  import ctg_dfft_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        start,
    input logic                                        stop,
    input logic [LOG2_SIZE_W-1:0]                      log2_chirps,
    input logic                                        ring_wr_en,
    input logic [ RING_ROW_W-1:0]                      ring_wr_row,
    input logic                                        ring_rd_en,
    input logic                                        ring_rd_half,
    input logic [            1:0][1:0][RING_ROW_W-1:0] ring_rd_row,
    input logic                                        fetch_idle,
    input logic                                        feed_idle
);

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  // Every slot counts the words the fetch has written into it and the reads the feed has
  // issued of it. A segment is 2 Nc words and 16 Nc reads, after which the slot is empty.
  localparam int unsigned WORDS_W = LOG2_LOOPS_MAX + 2;
  localparam int unsigned READS_W = LOG2_LOOPS_MAX + 5;
  localparam int unsigned SLOT_COUNT_W = $clog2(RING_SLOTS_MAX + 1);
  localparam int unsigned SLOT_INDEX_W = $clog2(RING_SLOTS_MAX);

  logic [     WORDS_W-1:0] words_q                        [RING_SLOTS_MAX];
  logic [     READS_W-1:0] reads_q                        [RING_SLOTS_MAX];
  logic [SLOT_COUNT_W-1:0] used_q;  // slots holding words
  logic                    running_q;
  logic                    aborted_q;
  logic [     WORDS_W-1:0] segment_words;
  logic [     READS_W-1:0] segment_reads;
  logic [SLOT_INDEX_W-1:0] write_slot;
  logic [SLOT_INDEX_W-1:0] read_slot;
  logic [SLOT_INDEX_W-1:0] read_slot_high;
  logic                    write_starts;
  logic                    read_ends;

  assign segment_words  = WORDS_W'(2) << log2_chirps;
  assign segment_reads  = READS_W'(16) << log2_chirps;
  assign write_slot     = SLOT_INDEX_W'(ring_wr_row >> (log2_chirps - 1'b1));
  assign read_slot      = SLOT_INDEX_W'(ring_rd_row[0][ring_rd_half] >> (log2_chirps - 1'b1));
  assign read_slot_high = SLOT_INDEX_W'(ring_rd_row[1][ring_rd_half] >> (log2_chirps - 1'b1));
  assign write_starts   = ring_wr_en && words_q[write_slot] == '0;
  assign read_ends      = ring_rd_en && reads_q[read_slot] == segment_reads - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      aborted_q <= 1'b0;
      used_q    <= '0;
      for (int s = 0; s < RING_SLOTS_MAX; s++) begin
        words_q[s] <= '0;
        reads_q[s] <= '0;
      end
    end else if (start) begin
      running_q <= 1'b1;
      aborted_q <= 1'b0;
      used_q    <= '0;
      for (int s = 0; s < RING_SLOTS_MAX; s++) begin
        words_q[s] <= '0;
        reads_q[s] <= '0;
      end
    end else begin
      if (stop) aborted_q <= 1'b1;
      if (ring_wr_en) words_q[write_slot] <= words_q[write_slot] + 1'b1;
      if (read_ends) begin
        words_q[read_slot] <= '0;
        reads_q[read_slot] <= '0;
      end else if (ring_rd_en) begin
        reads_q[read_slot] <= reads_q[read_slot] + 1'b1;
      end
      used_q <= used_q + SLOT_COUNT_W'(write_starts) - SLOT_COUNT_W'(read_ends);
    end
  end

  a_refill_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_wr_en |-> words_q[write_slot] < segment_words)
  else $error("ring slot written again before the feed read all of its segment");

  a_read_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_rd_en |-> words_q[read_slot] == segment_words && read_slot_high == read_slot)
  else $error("ring slot read before its segment was whole, or the banks read different slots");

  a_all_read_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    running_q && !aborted_q && !start && fetch_idle && feed_idle |-> used_q == '0)
  else $error("the Doppler phase ended with a fetched segment not read");

  /* verilator lint_on SYNCASYNCNET */

endmodule
