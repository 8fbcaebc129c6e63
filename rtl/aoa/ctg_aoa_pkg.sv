// Sizes and types of the angle unit.
package ctg_aoa_pkg;
  import ctg_pkg::*;

  // CHANNELS AND ROWS
  localparam int unsigned LANES = 32;  // MAC lanes, one z row
  localparam int unsigned CHANNELS_MAX = NUM_RX * NUM_SLOTS;
  localparam int unsigned ROWS_MAX = CHANNELS_MAX / LANES;  // z rows per detection
  localparam int unsigned ROW_W = 3;
  localparam int unsigned BANKS = 4;  // z banks, detections in flight past the fetch
  localparam int unsigned BANK_W = 2;
  localparam int unsigned Z_ROWS = BANKS * ROWS_MAX;
  localparam int unsigned Z_ROW_ADDR_W = 5;

  // GRID AND STEERING TABLE
  localparam int unsigned VECTORS_MAX = 512;
  localparam int unsigned VECTOR_W = 9;
  localparam int unsigned GRID_W = 10;  // AZ_COUNT and EL_COUNT fields
  localparam int unsigned STEER_ROWS = VECTORS_MAX * ROWS_MAX;  // per lane
  localparam int unsigned STEER_ROW_W = 12;
  localparam int unsigned STEER_TABLE_ROWS = STEER_ROWS / 2;  // rows of table 5

  // TABLE PORT
  localparam int unsigned AOA_SELECT_W = 2;  // TABLE - 4
  localparam int unsigned AOA_INDEX_W = 16;
  localparam int unsigned AOA_WORD_W = 32;
  localparam int unsigned CAL_ROW_W = 4;
  localparam int unsigned STEP_W = 16;

  typedef enum logic [AOA_SELECT_W-1:0] {
    AOA_TABLE_CALIBRATION   = 2'd0,
    AOA_TABLE_STEERING_LOW  = 2'd1,
    AOA_TABLE_STEERING_HIGH = 2'd2,
    AOA_TABLE_PHASE_STEP    = 2'd3
  } ctg_aoa_table_e;

  localparam int unsigned STEER_GROUPS = 4;  // request copies, eight lanes each
  localparam int unsigned CAL_GROUPS = 2;  // request copies, eight receivers each

  // Table access as it reaches one steering RAM, calibration RAM or the phase steps
  typedef struct packed {
    logic                   req;
    logic                   write;
    logic [STEER_ROW_W-1:0] row;
    logic [AOA_WORD_W-1:0]  wdata;
  } ctg_aoa_steer_access_t;

  typedef struct packed {
    logic                  req;
    logic                  write;
    logic [CAL_ROW_W-1:0]  row;
    logic [AOA_WORD_W-1:0] wdata;
  } ctg_aoa_cal_access_t;

  typedef struct packed {
    logic              req;
    logic              write;
    logic [SLOT_W-1:0] slot;
    logic [STEP_W-1:0] wdata;
  } ctg_aoa_step_access_t;

  // ARITHMETIC
  localparam int unsigned COEF_W = 16;  // calibration and steering parts
  localparam int unsigned Z_W = 16;
  localparam int unsigned DS_W = DBIN_W + 1;  // signed Doppler bin
  localparam int unsigned TURN_W = 10;  // phase in 1/1,024 turns
  localparam int unsigned TWIDDLE_W = 18;
  localparam int unsigned CAL_SUM_W = 2 * COEF_W + 1;
  localparam int unsigned ROTATE_SUM_W = Z_W + TWIDDLE_W + 1;
  localparam int unsigned PRODUCT_W = 2 * COEF_W;
  localparam int unsigned LANE_SUM_W = PRODUCT_W + 1;
  localparam int unsigned TREE_LEVELS = 5;
  localparam int unsigned TREE_W = LANE_SUM_W + TREE_LEVELS;
  localparam int unsigned ACC_W = TREE_W + ROW_W;
  localparam int unsigned ROUND_W = ACC_W + 1;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned NEIGHBOUR_W = 24;
  localparam int unsigned POWER_ROW_W = VECTOR_W - 1;  // power RAM row, two vectors a row

  // QUEUES
  localparam int unsigned LIST_QUEUE_DEPTH = 4;
  localparam int unsigned BEAT_QUEUE_DEPTH = 16;  // mantissa beats
  localparam int unsigned EXPONENT_QUEUE_DEPTH = 32;  // room for two bursts of 12 slots
  localparam int unsigned DETECTION_QUEUE_DEPTH = 16;
  localparam int unsigned CREDIT_W = $clog2(BEAT_QUEUE_DEPTH + 1);
  localparam int unsigned EXPONENT_CREDIT_W = $clog2(EXPONENT_QUEUE_DEPTH + 1);
  localparam int unsigned DETECTION_CYCLES_MIN = 4;  // one neighbour read per cycle

  // Complex sample, I in the low half as in the tables
  typedef struct packed {
    logic signed [Z_W-1:0] q;
    logic signed [Z_W-1:0] i;
  } ctg_aoa_complex_t;

  // Detection taken from the list
  typedef struct packed {
    logic [LIST_INDEX_W-1:0] index;
    logic [MAP_ROW_W-1:0]    row;
    logic [DBIN_W-1:0]       dbin;
  } ctg_aoa_detection_t;

  // Detection between the fetch and the correction
  typedef struct packed {
    logic [LIST_INDEX_W-1:0] index;
    logic [DBIN_W-1:0]       dbin;
  } ctg_aoa_pending_t;

  // Exponent byte place in its beat
  typedef struct packed {
    logic [4:0] byte_index;
    logic       high;        // bin 2p + 1
  } ctg_aoa_exp_tag_t;

  // Exponents of one exponent beat, up to two slots at Nc = 16
  typedef struct packed {
    logic              pair;    // second holds the next slot
    logic [GEXP_W-1:0] second;
    logic [GEXP_W-1:0] first;
  } ctg_aoa_exponents_t;

  // One beam power toward the peak search
  typedef struct packed {
    logic [POWER_W-1:0]      power;
    logic [VECTOR_W-1:0]     vector;
    logic [GRID_W-1:0]       azimuth;
    logic [GRID_W-1:0]       elevation;
    logic                    first;
    logic                    last;
    logic                    bank;       // power bank, the detection's parity
    logic [LIST_INDEX_W-1:0] index;
  } ctg_aoa_beam_t;

  // Channel of MAC lane l in a build of MACS lanes. A z row holds receivers 0 to MACS / 2 - 1
  // of its even slot in the lower lanes and of its odd slot in the upper lanes.
  function automatic int unsigned lane_channel(input int unsigned lane, input int unsigned macs);
    return (lane < macs / 2) ? lane : LANES / 2 + lane - macs / 2;
  endfunction

  // First z row of bank b, row 6 b
  function automatic logic [Z_ROW_ADDR_W-1:0] bank_row(input logic [BANK_W-1:0] bank);
    return (Z_ROW_ADDR_W'(bank) << 2) + (Z_ROW_ADDR_W'(bank) << 1);
  endfunction

endpackage
