// Types and constants shared by the timing engine submodules.
package ctg_tmg_pkg;

  import ctg_pkg::*;

  // WIDTHS
  localparam int unsigned DITHER_W = 8;
  localparam int unsigned LFSR_W = 16;
  localparam int unsigned IDLE_LEN_W = CYCLE_W + 1;  // IDLE plus dither
  localparam int unsigned WINDOW_END_W = CYCLE_W + 1;  // ADC_START plus N D
  localparam int unsigned SHIFT_W = 5;

  // DITHER LFSR
  localparam int unsigned LFSR_STEPS = 16;
  localparam logic [LFSR_W-1:0] LFSR_FEEDBACK = 16'hB400;
  localparam logic [LFSR_W-1:0] LFSR_ZERO_SEED = 16'hACE1;

  // CROSSING TIMES IN ADC CYCLES
  localparam int unsigned COPY_HOLD = 3;  // copy unusable after it is taken
  localparam int unsigned ABORT_SETTLE = 3;  // run level ignored after an abort
  localparam int unsigned HOLD_W = 2;

  // Descriptor FIFO depth, enough for the chirps between ramp start and first beat
  localparam int unsigned DESC_LOG2_DEPTH = 2;

  // Descriptor counts on both sides of the FIFO. At most six descriptors are unread (four
  // entries, the read register and an owed close), so the difference never reaches the sign.
  localparam int unsigned DESC_COUNT_W = DESC_LOG2_DEPTH + 3;
  typedef logic [DESC_COUNT_W-1:0] ctg_desc_count_t;

  // ADC-domain part of one configuration bank
  typedef struct packed {
    logic [GEN_W-1:0] generation;
    ctg_tmg_cfg_t     tmg;
    ctg_adc_cfg_t     adc;
  } ctg_tmg_copy_t;

  // One chirp as the sequencer runs it
  typedef struct packed {
    logic                           adopt;       // built from the pending copy
    logic [SLOT_W-1:0]              slot;
    logic [LOOP_W-1:0]              loop;
    logic [PROFILE_W-1:0]           profile;
    logic                           first;
    logic                           last;
    logic [DITHER_W-1:0]            dither;
    logic [IDLE_LEN_W-1:0]          idle_len;
    logic [CYCLE_W-1:0]             tx_lead;
    logic [CYCLE_W-1:0]             ramp_len;
    logic [CYCLE_W-1:0]             adc_start;
    logic [WINDOW_END_W-1:0]        window_end;
    logic [NUM_TX-1:0]              tx_en;
    logic [NUM_TX-1:0][PHASE_W-1:0] phase;
  } ctg_tmg_chirp_t;

  typedef enum logic [2:0] {
    ST_STOPPED     = 3'd0,
    ST_WAIT_SYNC   = 3'd1,
    ST_WAIT_PERIOD = 3'd2,
    ST_CHIRP_IDLE  = 3'd3,
    ST_CHIRP_RAMP  = 3'd4
  } ctg_tmg_state_e;

endpackage
