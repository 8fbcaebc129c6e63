// Register byte addresses and field positions of the AXI4-Lite map.
package ctg_regs_pkg;

  localparam int unsigned REG_ADDR_W = 12;

  // IDENTIFICATION AND CONTROL
  localparam logic [REG_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_GENERATION = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_STATUS = 12'h01C;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_COUNT = 12'h020;  // nine words, one per error
  localparam logic [REG_ADDR_W-1:0] REG_AXI_ERR_INFO = 12'h048;
  localparam logic [REG_ADDR_W-1:0] REG_SKIPPED_CHIRPS = 12'h04C;

  // FRAME REPORTS
  localparam logic [REG_ADDR_W-1:0] REG_FRAME_STATUS = 12'h050;
  localparam logic [REG_ADDR_W-1:0] REG_FRAME_NUMBER = 12'h054;
  localparam logic [REG_ADDR_W-1:0] REG_FRAME_TIME_LO = 12'h058;
  localparam logic [REG_ADDR_W-1:0] REG_FRAME_TIME_HI = 12'h05C;
  localparam logic [REG_ADDR_W-1:0] REG_START_NUMBER = 12'h060;
  localparam logic [REG_ADDR_W-1:0] REG_START_GEN = 12'h064;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_CYCLES = 12'h068;
  localparam logic [REG_ADDR_W-1:0] REG_FRAME_CHIRPS = 12'h06C;

  // INDIRECT TABLE PORT
  localparam logic [REG_ADDR_W-1:0] REG_TABLE_ADDR = 12'h070;
  localparam logic [REG_ADDR_W-1:0] REG_TABLE_DATA = 12'h074;

  // INTERFERENCE HIT COUNTS
  localparam logic [REG_ADDR_W-1:0] REG_IFM_HITS = 12'h080;  // sixteen words, one per lane

  // CUBE BUFFERS (full build)
  localparam logic [REG_ADDR_W-1:0] REG_CUBE_RELEASE = 12'h0C0;
  localparam logic [REG_ADDR_W-1:0] REG_CUBE_STATUS = 12'h0C4;

  // BACK-END REPORTS (full build)
  localparam logic [REG_ADDR_W-1:0] REG_BE_STATUS = 12'h0C8;
  localparam logic [REG_ADDR_W-1:0] REG_DOPPLER_CYCLES = 12'h0CC;
  localparam logic [REG_ADDR_W-1:0] REG_AOA_CYCLES = 12'h0D0;
  localparam logic [REG_ADDR_W-1:0] REG_LIST_CYCLES = 12'h0D4;
  localparam logic [REG_ADDR_W-1:0] REG_LATENCY_CYCLES = 12'h0D8;
  localparam logic [REG_ADDR_W-1:0] REG_LIST_FRAME = 12'h0DC;
  localparam logic [REG_ADDR_W-1:0] REG_LIST_COUNT = 12'h0E0;
  localparam logic [REG_ADDR_W-1:0] REG_LIST_OVERWRITES = 12'h0E4;

  // SHADOWED CONFIGURATION
  localparam logic [REG_ADDR_W-1:0] REG_FRAME_SIZE = 12'h100;
  localparam logic [REG_ADDR_W-1:0] REG_FRAME_PERIOD = 12'h104;
  localparam logic [REG_ADDR_W-1:0] REG_FRAME_LIMIT = 12'h108;
  localparam logic [REG_ADDR_W-1:0] REG_TIMING_CTRL = 12'h10C;
  localparam logic [REG_ADDR_W-1:0] REG_SYNC_TIMEOUT = 12'h110;
  localparam logic [REG_ADDR_W-1:0] REG_PROFILE = 12'h120;  // four blocks of 16 bytes
  localparam logic [REG_ADDR_W-1:0] REG_SLOT = 12'h160;  // twelve blocks of 16 bytes
  localparam logic [REG_ADDR_W-1:0] REG_ADC_CTRL = 12'h220;
  localparam logic [REG_ADDR_W-1:0] REG_DC_OFFSET = 12'h240;  // sixteen words, one per lane
  localparam logic [REG_ADDR_W-1:0] REG_IFM_CTRL = 12'h280;
  localparam logic [REG_ADDR_W-1:0] REG_IFM_MIN = 12'h284;
  localparam logic [REG_ADDR_W-1:0] REG_RANGE_CTRL = 12'h290;
  localparam logic [REG_ADDR_W-1:0] REG_RANGE_SEL = 12'h294;
  localparam logic [REG_ADDR_W-1:0] REG_OUT_DST_LO = 12'h2A0;
  localparam logic [REG_ADDR_W-1:0] REG_OUT_DST_HI = 12'h2A4;
  localparam logic [REG_ADDR_W-1:0] REG_OUT_SRC_LO = 12'h2A8;
  localparam logic [REG_ADDR_W-1:0] REG_OUT_SRC_HI = 12'h2AC;
  localparam logic [REG_ADDR_W-1:0] REG_OUT_ETHERTYPE = 12'h2B0;
  localparam logic [REG_ADDR_W-1:0] REG_OUT_PAIRS = 12'h2B4;
  localparam logic [REG_ADDR_W-1:0] REG_CUBE_A_MANT = 12'h2C0;  // low word, high word
  localparam logic [REG_ADDR_W-1:0] REG_CUBE_A_EXP = 12'h2C8;
  localparam logic [REG_ADDR_W-1:0] REG_CUBE_B_MANT = 12'h2D0;
  localparam logic [REG_ADDR_W-1:0] REG_CUBE_B_EXP = 12'h2D8;
  localparam logic [REG_ADDR_W-1:0] REG_BACKEND = 12'h300;
  localparam logic [REG_ADDR_W-1:0] REG_DOPPLER_CTRL = 12'h304;
  localparam logic [REG_ADDR_W-1:0] REG_CFAR_CTRL = 12'h310;
  localparam logic [REG_ADDR_W-1:0] REG_CFAR_RANGE = 12'h314;
  localparam logic [REG_ADDR_W-1:0] REG_CFAR_DOPPLER = 12'h318;
  localparam logic [REG_ADDR_W-1:0] REG_CFAR_SCALE = 12'h31C;
  localparam logic [REG_ADDR_W-1:0] REG_LIST_DEPTH = 12'h320;
  localparam logic [REG_ADDR_W-1:0] REG_LIST_A_BASE = 12'h328;  // low word, high word
  localparam logic [REG_ADDR_W-1:0] REG_LIST_B_BASE = 12'h330;
  localparam logic [REG_ADDR_W-1:0] REG_AOA_CTRL = 12'h340;
  localparam logic [REG_ADDR_W-1:0] REG_AOA_GRID = 12'h344;

  // BLOCK STRIDES
  localparam int unsigned PROFILE_STRIDE = 16;
  localparam int unsigned SLOT_STRIDE = 16;

  // CTRL FIELDS
  localparam int unsigned CTRL_RUN = 0;
  localparam int unsigned CTRL_APPLY = 1;
  localparam int unsigned CTRL_ABORT = 2;
  localparam int unsigned CTRL_CUBE_HOLD = 3;
  localparam int unsigned CTRL_BACKEND_PAUSE = 4;

  // STATUS FIELDS
  localparam int unsigned STATUS_RUNNING = 0;
  localparam int unsigned STATUS_COMMIT_PENDING = 1;
  localparam int unsigned STATUS_APPLY_QUEUED = 2;
  localparam int unsigned STATUS_ABORT_BUSY = 3;
  localparam int unsigned STATUS_CONFIGURED = 4;
  localparam int unsigned STATUS_FRAME_ACTIVE = 5;

  // FRAME_STATUS FIELDS
  localparam int unsigned FRAME_STATUS_BUFFER = 8;
  localparam int unsigned FRAME_STATUS_CHIRP_OVERRUN = 9;
  localparam int unsigned FRAME_STATUS_FRAME_OVERRUN = 10;
  localparam int unsigned FRAME_STATUS_BAD = 11;
  localparam int unsigned FRAME_STATUS_DROPPED = 12;
  localparam int unsigned FRAME_STATUS_ABORTED = 13;
  localparam int unsigned FRAME_STATUS_IFM_HIT = 14;
  localparam int unsigned FRAME_STATUS_VALID = 15;

  // IDENTIFICATION VALUES
  localparam logic [31:0] ID_VALUE = 32'h4354_4731;
  localparam logic [7:0] VERSION_VALUE = 8'h01;

  // RESET VALUES OF THE SHADOW SET (the default frame)
  localparam logic [31:0] RESET_FRAME_SIZE = 32'h0109_060C;
  localparam logic [31:0] RESET_FRAME_PERIOD = 32'd2_500_000;
  localparam logic [31:0] RESET_FRAME_LIMIT = 32'd0;
  localparam logic [31:0] RESET_TIMING_CTRL = 32'hACE1_0004;
  localparam logic [31:0] RESET_SYNC_TIMEOUT = 32'd5_000_000;
  localparam logic [15:0] RESET_IDLE = 16'd200;
  localparam logic [15:0] RESET_RAMP_LEN = 16'd1025;
  localparam logic [15:0] RESET_ADC_START = 16'd1;
  localparam logic [15:0] RESET_TX_LEAD = 16'd10;
  localparam logic [31:0] RESET_ADC_CTRL = 32'h0000_0A00;
  localparam logic [31:0] RESET_IFM_CTRL = 32'h0802_4060;
  localparam logic [31:0] RESET_IFM_MIN = 32'd256;
  localparam logic [31:0] RESET_RANGE_CTRL = 32'h0000_0090;
  localparam logic [31:0] RESET_RANGE_SEL = 32'h0200_0000;
  localparam logic [31:0] RESET_OUT_ETHERTYPE = 32'h0000_88B5;
  localparam logic [31:0] RESET_OUT_PAIRS = 32'd16;
  localparam logic [39:0] RESET_CUBE_A_MANT = 40'h00_0000_0000;
  localparam logic [39:0] RESET_CUBE_A_EXP = 40'h00_0800_0000;
  localparam logic [39:0] RESET_CUBE_B_MANT = 40'h00_1000_0000;
  localparam logic [39:0] RESET_CUBE_B_EXP = 40'h00_1800_0000;
  localparam logic [31:0] RESET_BACKEND = 32'd0;
  localparam logic [31:0] RESET_DOPPLER_CTRL = 32'h000A_0500;
  localparam logic [31:0] RESET_CFAR_CTRL = 32'h0000_0111;
  localparam logic [31:0] RESET_CFAR_RANGE = 32'h0000_0802;
  localparam logic [31:0] RESET_CFAR_DOPPLER = 32'h0000_0402;
  localparam logic [31:0] RESET_CFAR_SCALE = 32'h0800_0800;
  localparam logic [31:0] RESET_LIST_DEPTH = 32'd1024;
  localparam logic [39:0] RESET_LIST_A_BASE = 40'h00_2000_0000;
  localparam logic [39:0] RESET_LIST_B_BASE = 40'h00_2010_0000;
  localparam logic [31:0] RESET_AOA_CTRL = 32'h0000_1700;
  localparam logic [31:0] RESET_AOA_GRID = 32'h0008_0020;

endpackage
