// Sizes and helpers shared by the submodules of the Doppler unit.
package ctg_dfft_pkg;

  import ctg_pkg::*;

  // SIZES
  localparam int unsigned LOG2_LOOPS_MIN = 4;
  localparam int unsigned LOG2_LOOPS_MAX = 8;
  localparam int unsigned LOOPS_MAX = 1 << LOG2_LOOPS_MAX;
  localparam int unsigned CHANNELS = 2 * NUM_RX;  // two bins of sixteen receivers per segment
  localparam int unsigned CHANNEL_W = $clog2(CHANNELS);
  localparam int unsigned LANE_W = $clog2(NUM_RX);
  localparam int unsigned LOG2_SIZE_W = 4;

  // Corner-turn ring: 3,072 records in two banks by the top loop bit, each bank split
  // into the two 32-byte halves of a record
  localparam int unsigned RING_RECORDS = 3072;
  localparam int unsigned RING_ROWS = RING_RECORDS / 2;
  localparam int unsigned RING_ROW_W = $clog2(RING_ROWS);
  localparam int unsigned RING_SLOTS_MAX = RING_RECORDS >> LOG2_LOOPS_MIN;  // 192 at Nc = 16
  localparam int unsigned RING_SLOT_W = $clog2(RING_SLOTS_MAX + 1);
  localparam int unsigned BEAT_W = AXI_DATA_W;
  localparam int unsigned RING_WORD_W = BEAT_W + GEXP_W;  // one half record and its exponent
  localparam int unsigned RING_COLUMNS = 5;  // column RAMs of 52 bits, twelve macros each

  // Hint of a segment: len() of the magnitude OR of every channel
  localparam int unsigned HINT_LEN_W = 4;
  localparam int unsigned HINT_WORD_W = CHANNELS * HINT_LEN_W;

  // Write-back staging: per lane and loop half, 512 words of 16-bit I and Q
  localparam int unsigned STAGE_ROWS = 512;
  localparam int unsigned STAGE_ROW_W = $clog2(STAGE_ROWS);
  localparam int unsigned STAGE_SLOTS_MAX = STAGE_ROWS / 16;
  localparam int unsigned STAGE_SLOT_W = $clog2(STAGE_SLOTS_MAX + 1);
  localparam int unsigned Z_W = 2 * SAMPLE_W;

  // Noncoherent integration: three buffers of two rows, each in two banks by the top bin bit
  localparam int unsigned NCI_BUFFERS = 3;
  localparam int unsigned NCI_BUFFER_W = 2;
  localparam int unsigned NCI_ROWS = LOOPS_MAX;  // two map rows of Nc / 2 words per bank
  localparam int unsigned NCI_ROW_W = $clog2(NCI_ROWS);
  localparam int unsigned POWER_W = 2 * SAMPLE_W + 1;  // I^2 + Q^2 of one channel

  // Window table
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned WINDOW_INDEX_W = LOG2_LOOPS_MAX;
  localparam logic [WINDOW_W:0] WINDOW_UNITY = 17'd32768;

  // Blocks inside the core: 255 cycles of latency hold at most 32 blocks of 8 pairs
  localparam int unsigned CORE_BLOCKS_W = 6;

  // HELPERS

  function automatic logic [LOG2_LOOPS_MAX-1:0] reverse_bins(
      input logic [LOG2_LOOPS_MAX-1:0] value, input logic [LOG2_SIZE_W-1:0] log2_size);
    logic [LOG2_LOOPS_MAX-1:0] reversed;
    for (int i = 0; i < LOG2_LOOPS_MAX; i++) begin
      reversed[i] = value[LOG2_LOOPS_MAX-1-i];
    end
    return reversed >> (LOG2_SIZE_W'(LOG2_LOOPS_MAX) - log2_size);
  endfunction

endpackage
