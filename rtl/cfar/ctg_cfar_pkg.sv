// Sizes and types shared by the ctg_cfar modules.
package ctg_cfar_pkg;

  import ctg_pkg::*;

  // SIZES
  localparam int unsigned REACH_MAX = 16;  // Gr + Tr and Gd + Td
  localparam int unsigned LINE_SLOTS = 2 * REACH_MAX + 1;  // line-buffer rows
  localparam int unsigned LINE_SLOT_W = 6;
  localparam int unsigned LINE_DEPTH = CHIRPS_MAX;
  localparam int unsigned WEIGHT_ENTRIES = 32;
  localparam int unsigned WEIGHT_INDEX_W = 5;
  localparam int unsigned LEAD_WEIGHT_BASE = 16;
  localparam int unsigned OS_CELLS = 2 * REACH_MAX;  // sorted Doppler window
  localparam int unsigned OS_INDEX_W = 5;
  localparam int unsigned OS_VALUE_W = RD_W + 1;  // top bit marks an empty place
  localparam int unsigned DOPPLER_ROWS = 2;  // row under test and the next one
  localparam int unsigned TEST_ROW_W = 12;  // signed, row under test
  localparam logic signed [TEST_ROW_W-1:0] ROW_ONE = 1;
  localparam int unsigned TAP_PRODUCT_W = RD_W + CFAR_WEIGHT_W;
  localparam int unsigned ARM_SUM_W = TAP_PRODUCT_W + 4;  // up to 16 taps per side
  localparam int unsigned SIDE_W = CFAR_EST_W - 1;  // one side after the shift
  localparam int unsigned TEST_PRODUCT_W = CFAR_EST_W + CFAR_SCALE_W;
  localparam int unsigned DOPPLER_DIFF_W = RD_W + 1;  // signed change of a running sum

  // PIPELINE STAGES
  // Stage 0 is the step itself, where the line buffers are read and written.
  localparam int unsigned STAGE_ROTATE = 1;
  localparam int unsigned STAGE_COLUMN = 2;  // line-buffer words registered
  localparam int unsigned STAGE_NEIGHBOURS = 3;  // CUT column, Doppler buffer access
  localparam int unsigned STAGE_PEAK = 4;
  localparam int unsigned STAGE_DOPPLER_ENGINE = 6;
  localparam int unsigned STAGE_DOPPLER_EST = 8;
  localparam int unsigned STAGE_RANGE_SUM = 9;
  localparam int unsigned STAGE_DOPPLER_PASS = 10;
  localparam int unsigned STAGE_RANGE_EST = 10;
  localparam int unsigned STAGE_RANGE_PASS = 12;
  localparam int unsigned STAGE_DECIDE = 12;
  localparam int unsigned STAGE_LIST = 13;
  localparam int unsigned STAGES = 14;

  localparam logic [OS_VALUE_W-1:0] OS_EMPTY = {1'b1, {RD_W{1'b0}}};

  // One range-arm tap of a line-buffer row
  typedef struct packed {
    logic [CFAR_WEIGHT_W-1:0] weight;
    logic                     lead;
    logic                     lag;
  } ctg_cfar_tap_t;

  // One step of the test pipeline: a line-buffer column read and the cell tested with it
  typedef struct packed {
    logic                   valid;
    logic                   final_step;    // one step past the last row, ends the map
    logic                   rotate;        // first step of a row period after the first
    logic [DBIN_W-1:0]      bin;           // c, column read and bin of the cell
    logic                   bin_first;     // c = 0
    logic                   bin_second;    // c = 1
    logic                   parity;        // row period, selects the Doppler buffer half
    logic [LINE_SLOT_W-1:0] cut_slot;      // line-buffer slot of the row under test
    logic                   cell_valid;    // the row under test is on the map
    logic [MAP_ROW_W-1:0]   row;
    logic                   lead_dropped;
    logic                   lag_dropped;
    logic                   has_up;        // row i + 1 is on the map
    logic                   has_down;      // row i - 1 is on the map
  } ctg_cfar_step_t;

  // Column of the four rows around the row under test
  typedef struct packed {
    logic [RD_W-1:0] up;     // i + 1
    logic [RD_W-1:0] cut;    // i
    logic [RD_W-1:0] down;   // i - 1, also the next row for the Doppler buffer
    logic [RD_W-1:0] down2;  // i - 2
  } ctg_cfar_column_t;

  // Settings of the frame, held from the start
  typedef struct packed {
    logic                    range_on;
    logic                    doppler_on;
    ctg_range_mode_e         range_mode;
    ctg_doppler_mode_e       doppler_mode;
    logic [CFAR_WIN_W-1:0]   lag_rows;         // rows the test trails the input by, less one
    logic [COUNT_W-1:0]      rows;             // R
    logic [DBIN_W-1:0]       last_bin;         // Nc - 1, also the bin mask
    logic [DBIN_W-1:0]       lead_in_offset;   // Gd + Td
    logic [DBIN_W-1:0]       lead_out_offset;  // Gd
    logic [DBIN_W-1:0]       lag_in_offset;    // -1 - Gd
    logic [DBIN_W-1:0]       lag_out_offset;   // -1 - Gd - Td
    logic [DBIN_W-1:0]       lead_first;       // first bin of the lead side at d = 0
    logic [DBIN_W-1:0]       lead_last;
    logic [DBIN_W-1:0]       lag_first;        // first bin of the lag side at d = 0
    logic [DBIN_W-1:0]       lag_last;
    logic [OS_INDEX_W-1:0]   os_index;         // OS_RANK - 1
    logic [CFAR_SCALE_W-1:0] range_scale;
    logic [CFAR_SCALE_W-1:0] doppler_scale;
  } ctg_cfar_frame_t;

endpackage
