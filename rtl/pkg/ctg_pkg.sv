// Widths, formats and configuration structures shared by every unit.
package ctg_pkg;

  // ARRAY SIZES
  localparam int unsigned NUM_RX = 16;
  localparam int unsigned NUM_TX = 12;
  localparam int unsigned NUM_SLOTS = 12;
  localparam int unsigned NUM_PROFILES = 4;
  localparam int unsigned FFT_N_MAX = 1024;
  localparam int unsigned LOG2_FFT_N_MAX = 10;
  localparam int unsigned CHIRPS_MAX = 256;

  // FIELD WIDTHS
  localparam int unsigned ADC_W = 14;
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned FFT_W = 18;
  localparam int unsigned FFT_EXP_W = 5;
  localparam int unsigned MANT_W = 8;
  localparam int unsigned GEXP_W = 4;
  localparam int unsigned PHASE_W = 6;
  localparam int unsigned GEN_W = 8;
  localparam int unsigned FRAME_W = 32;
  localparam int unsigned TIME_W = 64;
  localparam int unsigned LOOP_W = 8;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned PROFILE_W = 2;
  localparam int unsigned BIN_W = 10;
  localparam int unsigned COUNT_W = 11;
  localparam int unsigned PAIR_W = 9;
  localparam int unsigned CYCLE_W = 16;
  localparam int unsigned PERIOD_W = 32;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned RECORD_BYTES = 64;
  localparam int unsigned RECORD_W = RECORD_BYTES * 8;

  // AXI
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXIS_DATA_W = 128;
  localparam int unsigned AXIS_KEEP_W = AXIS_DATA_W / 8;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } ctg_axi_resp_e;

  // AXI write and read clients of ctg_cube
  typedef enum logic [1:0] {
    CLIENT_FRONT_END = 2'd0,
    CLIENT_DOPPLER   = 2'd1,
    CLIENT_LIST      = 2'd2,
    CLIENT_ANGLE     = 2'd3
  } ctg_client_e;

  // SETTINGS ENCODINGS
  typedef enum logic [1:0] {
    DECIM_1 = 2'd0,
    DECIM_2 = 2'd1,
    DECIM_4 = 2'd2
  } ctg_decim_e;

  typedef enum logic [1:0] {
    DC_OFF       = 2'd0,
    DC_PROGRAMED = 2'd1,
    DC_ESTIMATE  = 2'd2
  } ctg_dc_mode_e;

  // Error status bits, also the index of each error count register
  typedef enum logic [3:0] {
    ERR_CHIRP_OVERRUN  = 4'd0,
    ERR_FIFO_OVERFLOW  = 4'd1,
    ERR_FRAME_OVERRUN  = 4'd2,
    ERR_FRAME_DROPPED  = 4'd3,
    ERR_FRAME_ABORTED  = 4'd4,
    ERR_AXI_ERROR      = 4'd5,
    ERR_LIST_OVERFLOW  = 4'd6,
    ERR_CONFIG_REFUSED = 4'd7,
    ERR_SYNC_TIMEOUT   = 4'd8
  } ctg_err_e;
  localparam int unsigned NUM_ERR = 9;

  typedef enum logic [2:0] {
    IRQ_FRAME_START    = 3'd0,
    IRQ_FRAME_DONE     = 3'd1,
    IRQ_DETECTIONS     = 3'd2,
    IRQ_CONFIG_APPLIED = 3'd3,
    IRQ_ERROR          = 3'd4
  } ctg_irq_e;
  localparam int unsigned NUM_IRQ = 5;

  // Tables behind the indirect port
  typedef enum logic [7:0] {
    TABLE_RANGE_WINDOW = 8'd0,
    TABLE_IFM_TAPER    = 8'd1
  } ctg_table_e;

  // CONFIGURATION PARTS

  typedef struct packed {
    logic [CYCLE_W-1:0] idle;
    logic [CYCLE_W-1:0] ramp_len;
    logic [CYCLE_W-1:0] adc_start;
    logic [CYCLE_W-1:0] tx_lead;
  } ctg_profile_t;

  typedef struct packed {
    logic [NUM_TX-1:0]              tx_en;
    logic [NUM_TX-1:0][PHASE_W-1:0] phase;
    logic [PROFILE_W-1:0]           profile;
  } ctg_tx_slot_t;

  // Timing engine part, taken by the ADC-domain receiver
  typedef struct packed {
    logic [SLOT_W-1:0]                   num_slots;
    logic [3:0]                          log2_chirps;
    logic [3:0]                          log2_fft;
    ctg_decim_e                          decim;
    logic [PERIOD_W-1:0]                 frame_period;
    logic [PERIOD_W-1:0]                 frame_limit;
    logic                                dither_en;
    logic [15:0]                         dither_seed;
    logic                                slave;
    logic                                sync_out_en;
    logic [PERIOD_W-1:0]                 sync_timeout;
    ctg_profile_t [NUM_PROFILES-1:0]     profile;
    ctg_tx_slot_t [NUM_SLOTS-1:0]        slot;
  } ctg_tmg_cfg_t;

  // ADC input side, also taken by the ADC-domain receiver
  typedef struct packed {
    ctg_dc_mode_e                         dc_mode;
    logic [4:0]                           dc_shift;
    logic [NUM_RX-1:0][SAMPLE_W-1:0]      dc_offset_i;
    logic [NUM_RX-1:0][SAMPLE_W-1:0]      dc_offset_q;
  } ctg_adc_cfg_t;

  typedef struct packed {
    logic        enable;
    logic [3:0]  avg_shift;
    logic [7:0]  factor;
    logic [15:0] min_level;
    logic [3:0]  guard;
    logic [4:0]  taper_len;
  } ctg_ifm_cfg_t;

  typedef struct packed {
    logic [3:0]         log2_fft;
    logic               window_en;
    logic [BIN_W-1:0]   first_bin;
    logic [COUNT_W-1:0] bin_count;
    logic [3:0]         range_shift;
  } ctg_rfft_cfg_t;

  typedef struct packed {
    logic [47:0] mac_dst;
    logic [47:0] mac_src;
    logic [15:0] ethertype;
    logic [6:0]  packet_pairs;
  } ctg_out_cfg_t;

  typedef struct packed {
    logic [SLOT_W-1:0]                    num_slots;
    logic [3:0]                           log2_chirps;
    logic [COUNT_W-1:0]                   bin_count;
    logic [1:0][AXI_ADDR_W-1:0]           mant_base;
    logic [1:0][AXI_ADDR_W-1:0]           exp_base;
  } ctg_cube_cfg_t;

  // One configuration bank as the core front end reads it
  typedef struct packed {
    logic [GEN_W-1:0] generation;
    ctg_ifm_cfg_t     ifm;
    ctg_rfft_cfg_t    rfft;
    ctg_out_cfg_t     out;
    ctg_cube_cfg_t    cube;
  } ctg_fe_cfg_t;

  // Everything APPLY copies into a bank
  typedef struct packed {
    ctg_tmg_cfg_t tmg;
    ctg_adc_cfg_t adc;
    ctg_fe_cfg_t  fe;
  } ctg_bank_t;

  // DATA ON THE FRONT-END PATH

  // One decimated sample of every lane
  typedef struct packed {
    logic                            first;
    logic                            last;
    logic [NUM_RX-1:0][SAMPLE_W-1:0] i;
    logic [NUM_RX-1:0][SAMPLE_W-1:0] q;
  } ctg_beat_t;

  // Chirp descriptor as the timing engine issues it
  typedef struct packed {
    logic [FRAME_W-1:0]   frame;
    logic [LOOP_W-1:0]    loop;
    logic [SLOT_W-1:0]    slot;
    logic [PROFILE_W-1:0] profile;
    logic [TIME_W-1:0]    timestamp;
    logic [GEN_W-1:0]     generation;
    logic                 first_of_frame;
    logic                 last_of_frame;
    logic                 frame_overrun;
  } ctg_desc_t;

  // Descriptor with the status the front end adds on the way
  typedef struct packed {
    ctg_desc_t desc;
    logic      ifm_hit;
    logic      chirp_overrun;
  } ctg_chirp_t;

  // One range bin of every lane, on the cube scale
  typedef struct packed {
    logic                            first;
    logic                            last;
    logic [NUM_RX-1:0][SAMPLE_W-1:0] i;
    logic [NUM_RX-1:0][SAMPLE_W-1:0] q;
  } ctg_bin_t;

  // One compressed record: bins 2p and 2p+1 of one chirp
  typedef struct packed {
    logic                first;
    logic                last;
    logic [PAIR_W-1:0]   pair;
    logic [7:0]          exponents;
    logic [RECORD_W-1:0] data;
  } ctg_record_t;

  // ADC-domain events toward ctg_seq
  typedef struct packed {
    logic fifo_overflow;
    logic frame_overrun;
    logic frame_aborted;
    logic sync_timeout;
    logic frame_start;
  } ctg_adc_events_t;

  // HELPERS

  function automatic int unsigned decim_factor(ctg_decim_e decim);
    case (decim)
      DECIM_2: return 2;
      DECIM_4: return 4;
      default: return 1;
    endcase
  endfunction

endpackage
