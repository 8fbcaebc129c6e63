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
    TABLE_RANGE_WINDOW   = 8'd0,
    TABLE_IFM_TAPER      = 8'd1,
    TABLE_DOPPLER_WINDOW = 8'd2,
    TABLE_CFAR_WEIGHT    = 8'd3,
    TABLE_CALIBRATION    = 8'd4,
    TABLE_STEERING_LOW   = 8'd5,
    TABLE_STEERING_HIGH  = 8'd6,
    TABLE_PHASE_STEP     = 8'd7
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
    logic [SLOT_W-1:0]               num_slots;
    logic [3:0]                      log2_chirps;
    logic [3:0]                      log2_fft;
    ctg_decim_e                      decim;
    logic [PERIOD_W-1:0]             frame_period;
    logic [PERIOD_W-1:0]             frame_limit;
    logic                            dither_en;
    logic [15:0]                     dither_seed;
    logic                            slave;
    logic                            sync_out_en;
    logic [PERIOD_W-1:0]             sync_timeout;
    ctg_profile_t [NUM_PROFILES-1:0] profile;
    ctg_tx_slot_t [NUM_SLOTS-1:0]    slot;
  } ctg_tmg_cfg_t;

  // ADC input side, also taken by the ADC-domain receiver
  typedef struct packed {
    ctg_dc_mode_e                    dc_mode;
    logic [4:0]                      dc_shift;
    logic [NUM_RX-1:0][SAMPLE_W-1:0] dc_offset_i;
    logic [NUM_RX-1:0][SAMPLE_W-1:0] dc_offset_q;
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
    logic [SLOT_W-1:0]          num_slots;
    logic [3:0]                 log2_chirps;
    logic [COUNT_W-1:0]         bin_count;
    logic [1:0][AXI_ADDR_W-1:0] mant_base;
    logic [1:0][AXI_ADDR_W-1:0] exp_base;
  } ctg_cube_cfg_t;

  // Frame that took a cube buffer
  typedef struct packed {
    logic               writing;     // the frame still writes the buffer
    logic [FRAME_W-1:0] frame;
    logic [GEN_W-1:0]   generation;
  } ctg_cube_owner_t;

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
    logic                 close;           // closes a frame whose later chirps were skipped
  } ctg_desc_t;

  // Descriptor with the status the front end adds on the way
  typedef struct packed {
    ctg_desc_t desc;
    logic      ifm_hit;
    logic      chirp_overrun;
    logic      samples_lost;   // sample count other than N at the range FFT
    logic      no_buffer;      // no free range-FFT buffer half at the first beat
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
    logic chirp_skipped;
    logic fifo_overflow;
    logic frame_overrun;
    logic frame_aborted;
    logic sync_timeout;
    logic frame_start;
  } ctg_adc_events_t;

  // BACK END

  localparam int unsigned RD_W = 24;  // range-Doppler map word
  localparam int unsigned NCI_W = 39;  // exact sum of I^2 + Q^2 over 192 channels
  localparam int unsigned DBIN_W = 8;  // Doppler bin 0 to Nc - 1
  localparam int unsigned MAP_ROW_W = 10;  // range row 0 to R - 1 of the map
  localparam int unsigned CFAR_WIN_W = 5;  // guard and training sizes, 0 to 16
  localparam int unsigned CFAR_WEIGHT_W = 16;  // range weights, 16 fraction bits
  localparam int unsigned CFAR_SCALE_W = 16;  // arm scales, 8 fraction bits
  localparam int unsigned CFAR_EST_W = 29;  // arm estimates
  localparam int unsigned LIST_DEPTH_MAX = 1024;
  localparam int unsigned LIST_INDEX_W = 10;
  localparam int unsigned LIST_COUNT_W = 11;
  localparam int unsigned OVERWRITE_W = 19;  // up to R x Nc cells
  localparam int unsigned DET_RECORD_BYTES = 32;
  localparam int unsigned DET_RECORD_W = DET_RECORD_BYTES * 8;
  localparam int unsigned SEGMENT_BEATS_W = 10;  // up to 512 beats of 32 bytes

  typedef enum logic [1:0] {
    ARM_OFF = 2'd0,
    ARM_CA  = 2'd1,
    ARM_GO  = 2'd2,
    ARM_SO  = 2'd3
  } ctg_range_mode_e;

  typedef enum logic [2:0] {
    DOPPLER_ARM_OFF = 3'd0,
    DOPPLER_ARM_CA  = 3'd1,
    DOPPLER_ARM_GO  = 3'd2,
    DOPPLER_ARM_SO  = 3'd3,
    DOPPLER_ARM_OS  = 3'd4
  } ctg_doppler_mode_e;

  typedef enum logic [1:0] {
    PHASE_IDLE    = 2'd0,
    PHASE_DOPPLER = 2'd1,
    PHASE_AOA     = 2'd2,
    PHASE_LIST    = 2'd3
  } ctg_phase_e;

  // Angle settings, latched with the rest of the back-end part
  typedef struct packed {
    logic       enable;
    logic [4:0] beam_shift;
    logic [9:0] az_count;
    logic [9:0] el_count;
  } ctg_aoa_cfg_t;

  // Back-end part of a bank, latched with each cube buffer
  typedef struct packed {
    logic                    enable;
    logic [SLOT_W-1:0]       num_slots;
    logic [3:0]              log2_chirps;
    logic [BIN_W-1:0]        first_bin;
    logic [COUNT_W-1:0]      bin_count;
    logic                    window_en;      // Doppler window
    logic [3:0]              doppler_shift;
    logic [4:0]              nci_shift;
    ctg_range_mode_e         range_mode;
    ctg_doppler_mode_e       doppler_mode;
    logic [CFAR_WIN_W-1:0]   range_guard;
    logic [CFAR_WIN_W-1:0]   range_train;
    logic [CFAR_WIN_W-1:0]   doppler_guard;
    logic [CFAR_WIN_W-1:0]   doppler_train;
    logic [5:0]              os_rank;        // k of OS mode, 1 to 2 x doppler_train
    logic [CFAR_SCALE_W-1:0] range_scale;
    logic [CFAR_SCALE_W-1:0] doppler_scale;
    logic [LIST_COUNT_W-1:0] list_depth;     // M, 1 to 1,024
    logic [AXI_ADDR_W-1:0]   list_base;      // of the frame's cube buffer
    ctg_aoa_cfg_t            aoa;
  } ctg_be_cfg_t;

  // Angle fields of one detection, bytes 12 to 31 of its record
  typedef struct packed {
    logic [23:0] power_el_up;
    logic [23:0] power_el_down;
    logic [23:0] power_az_right;
    logic [23:0] power_az_left;
    logic [31:0] peak_power;
    logic [15:0] elevation;
    logic [15:0] azimuth;
  } ctg_angle_t;

  // Frame facts the back end carries into the list header
  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [TIME_W-1:0]  timestamp;
    logic [GEN_W-1:0]   generation;
    logic               buffer;         // 1 for cube buffer B
    logic               bad;            // AXI error so far
    logic               chirp_overrun;
    logic               frame_overrun;
  } ctg_be_frame_t;

  // Read request to ctg_cube, addressed by cube indices
  typedef struct packed {
    logic                       buffer;          // 1 for cube buffer B
    logic                       exponent_plane;
    logic [PAIR_W-1:0]          pair;
    logic [SLOT_W-1:0]          slot;
    logic [LOOP_W-1:0]          loop;
    logic                       half;            // mantissa plane: second 32 bytes of the record
    logic [SEGMENT_BEATS_W-1:0] beats;           // 32-byte beats, 1 to 512
  } ctg_cube_rd_req_t;

  // Read data returned to the requesting client, in request order
  typedef struct packed {
    logic                  last;   // last beat of its request
    logic                  error;  // SLVERR or DECERR on this beat
    logic [AXI_DATA_W-1:0] data;
  } ctg_cube_rd_beat_t;

  // Doppler write-back: record (p, t, d) and its exponent byte
  typedef struct packed {
    logic                buffer;
    logic [PAIR_W-1:0]   pair;
    logic [SLOT_W-1:0]   slot;
    logic [LOOP_W-1:0]   loop;       // Doppler bin d
    logic [7:0]          exponents;
    logic [RECORD_W-1:0] data;
  } ctg_cube_wb_t;

  // Detection-list write: burst address, then its beats
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [2:0]            len;   // beats - 1, 0 to 7, never across 4 KB
  } ctg_cube_list_aw_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } ctg_cube_list_w_t;

  // One cell of the range-Doppler map toward CFAR, rows from the longest range inward
  typedef struct packed {
    logic [RD_W-1:0]      power;
    logic [MAP_ROW_W-1:0] row;        // i, 0 to R - 1
    logic [DBIN_W-1:0]    dbin;       // d, 0 to Nc - 1
    logic                 row_first;
    logic                 row_last;
    logic                 map_last;   // last cell of row 0
  } ctg_rd_cell_t;

  // One detection as CFAR keeps it in its list
  typedef struct packed {
    logic [MAP_ROW_W-1:0]  row;
    logic [DBIN_W-1:0]     dbin;
    logic [RD_W-1:0]       power;
    logic [CFAR_EST_W-1:0] estimate;
    logic                  lead_dropped;
    logic                  lag_dropped;
  } ctg_detection_t;

  // HELPERS

  function automatic int unsigned decim_factor(ctg_decim_e decim);
    case (decim)
      DECIM_2: return 2;
      DECIM_4: return 4;
      default: return 1;
    endcase
  endfunction

endpackage
