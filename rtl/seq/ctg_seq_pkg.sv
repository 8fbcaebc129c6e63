// Types and sizes shared by the submodules of ctg_seq.
package ctg_seq_pkg;

  import ctg_pkg::*;
  import ctg_regs_pkg::*;

  // SIZES
  localparam int unsigned INFLIGHT_W = 10;
  localparam int unsigned ERR_COUNT_W = 16;
  localparam int unsigned HITS_W = 16;
  localparam int unsigned CYCLE_COUNT_W = 32;
  localparam int unsigned NUM_CLIENTS = 4;
  localparam int unsigned STRB_W = AXIL_DATA_W / 8;

  // Shadow words cover 0x100 to 0x344, one word per address
  localparam int unsigned SHADOW_BASE = 'h100;
  localparam int unsigned SHADOW_WORDS = 146;
  localparam int unsigned SHADOW_INDEX_W = 8;

  // Indirect table port
  localparam int unsigned TABLE_INDEX_W = 16;
  localparam int unsigned TABLE_SELECT_W = 8;
  localparam int unsigned TABLE_WORD_W = 16;
  localparam int unsigned WINDOW_INDEX_W = 10;
  localparam int unsigned TAPER_INDEX_W = 4;
  localparam int unsigned WINDOW_ENTRIES = 1024;
  localparam int unsigned TAPER_ENTRIES = 16;
  localparam int unsigned DWIN_INDEX_W = 8;
  localparam int unsigned WEIGHT_INDEX_W = 5;
  localparam int unsigned DWIN_ENTRIES = 256;
  localparam int unsigned WEIGHT_ENTRIES = 32;
  localparam int unsigned AOA_SELECT_W = 2;  // TABLE - 4
  localparam int unsigned AOA_INDEX_W = 16;
  localparam int unsigned AOA_WORD_W = 32;
  localparam int unsigned CALIBRATION_ENTRIES = 192;
  localparam int unsigned STEERING_ENTRIES = 49152;
  localparam int unsigned PHASE_STEP_ENTRIES = 12;

  typedef logic [SHADOW_WORDS-1:0][AXIL_DATA_W-1:0] ctg_seq_shadow_words_t;

  // One register access as the slave hands it to the register map
  typedef struct packed {
    logic                   write;
    logic [AXIL_ADDR_W-1:0] addr;
    logic [AXIL_DATA_W-1:0] data;
    logic [STRB_W-1:0]      strb;
  } ctg_seq_access_t;

  // Saturating error increments, up to two events of one error per cycle
  typedef logic [NUM_ERR-1:0][1:0] ctg_seq_err_incr_t;

  // Per-frame bookkeeping. A frame holds at most 12 x 256 chirps.
  localparam int unsigned CHIRP_COUNT_W = 12;
  localparam int unsigned SKIPPED_COUNT_W = 32;

  typedef struct packed {
    logic [FRAME_W-1:0]       number;
    logic [GEN_W-1:0]         generation;
    logic [TIME_W-1:0]        timestamp;
    logic [CYCLE_COUNT_W-1:0] start_cycle;
    logic                     chirp_overrun;
    logic                     frame_overrun;
    logic                     ifm_hit;
    logic                     bad;
    logic [CHIRP_COUNT_W-1:0] no_buffer_chirps;
    logic [CHIRP_COUNT_W-1:0] samples_lost_chirps;
  } ctg_seq_frame_t;

  // Back-end part of a bank, with the list base of either cube buffer
  typedef struct packed {
    ctg_be_cfg_t                cfg;
    logic [1:0][AXI_ADDR_W-1:0] list_base;
  } ctg_seq_be_bank_t;

  // Sequencer outputs toward the back-end units
  typedef struct packed {
    ctg_be_cfg_t               cfg;
    ctg_be_frame_t             frame;
    logic                      dfft_start;
    logic                      cfar_start;
    logic                      aoa_start;
    logic                      out_start;
    logic                      be_abort;
    logic                      dfft_table_req;
    logic                      dfft_table_write;
    logic [DWIN_INDEX_W-1:0]   dfft_table_index;
    logic [TABLE_WORD_W-1:0]   dfft_table_wdata;
    logic                      cfar_table_req;
    logic                      cfar_table_write;
    logic [WEIGHT_INDEX_W-1:0] cfar_table_index;
    logic [TABLE_WORD_W-1:0]   cfar_table_wdata;
    logic                      aoa_table_req;
    logic                      aoa_table_write;
    logic [AOA_SELECT_W-1:0]   aoa_table_select;
    logic [AOA_INDEX_W-1:0]    aoa_table_index;
    logic [AOA_WORD_W-1:0]     aoa_table_wdata;
  } ctg_seq_be_out_t;

  // Back-end unit reports toward the sequencer
  typedef struct packed {
    logic                    dfft_done;
    logic                    dfft_idle;
    logic                    dfft_busy;
    logic                    dfft_table_rvalid;
    logic [TABLE_WORD_W-1:0] dfft_table_rdata;
    logic                    cfar_done;
    logic                    cfar_idle;
    logic                    cfar_busy;
    logic                    cfar_table_rvalid;
    logic [TABLE_WORD_W-1:0] cfar_table_rdata;
    logic [LIST_COUNT_W-1:0] cfar_count;
    logic [OVERWRITE_W-1:0]  cfar_overwrites;
    logic                    aoa_done;
    logic                    aoa_idle;
    logic                    aoa_busy;
    logic                    aoa_table_rvalid;
    logic [AOA_WORD_W-1:0]   aoa_table_rdata;
    logic                    out_done;
    logic                    out_idle;
    logic                    cube_read_idle;
    logic                    cube_read_error;
    ctg_client_e             cube_read_error_client;
    ctg_axi_resp_e           cube_read_error_resp;
  } ctg_seq_be_in_t;

  typedef enum logic [1:0] {
    FRAME_END_DONE    = 2'd0,
    FRAME_END_DROPPED = 2'd1,
    FRAME_END_ABORTED = 2'd2
  } ctg_seq_frame_end_e;

  // SHADOW WORD LAYOUT

  typedef logic [REG_ADDR_W-1:0] ctg_seq_addr_t;

  function automatic int unsigned shadow_index(ctg_seq_addr_t address);
    return (int'(address) - SHADOW_BASE) >> 2;
  endfunction

  function automatic ctg_seq_addr_t shadow_address(int unsigned index);
    return REG_ADDR_W'(SHADOW_BASE + 4 * index);
  endfunction

  function automatic bit in_block(ctg_seq_addr_t address, ctg_seq_addr_t base, int unsigned bytes);
    return int'(address) >= int'(base) && int'(address) < int'(base) + bytes;
  endfunction

  // Implemented bits of each shadow word, zero where the build has no register
  function automatic logic [AXIL_DATA_W-1:0] shadow_mask(int unsigned index, bit full);
    ctg_seq_addr_t address;
    address = shadow_address(index);
    if (address == REG_FRAME_SIZE) return 32'h030F_0F0F;
    if (address == REG_FRAME_PERIOD) return 32'hFFFF_FFFF;
    if (address == REG_FRAME_LIMIT) return 32'hFFFF_FFFF;
    if (address == REG_TIMING_CTRL) return 32'hFFFF_0007;
    if (address == REG_SYNC_TIMEOUT) return 32'hFFFF_FFFF;
    if (in_block(address, REG_PROFILE, NUM_PROFILES * PROFILE_STRIDE)) return 32'h0000_FFFF;
    if (in_block(address, REG_SLOT, NUM_SLOTS * SLOT_STRIDE)) begin
      case (address & 'hF)
        'h0: return 32'h0003_0FFF;
        'h4: return 32'h3FFF_FFFF;
        'h8: return 32'h3FFF_FFFF;
        default: return 32'h0000_0FFF;
      endcase
    end
    if (address == REG_ADC_CTRL) return 32'h0000_1F03;
    if (in_block(address, REG_DC_OFFSET, 4 * NUM_RX)) return 32'hFFFF_FFFF;
    if (address == REG_IFM_CTRL) return 32'h1F0F_FFF1;
    if (address == REG_IFM_MIN) return 32'h0000_FFFF;
    if (address == REG_RANGE_CTRL) return 32'h0000_00F1;
    if (address == REG_RANGE_SEL) return 32'h07FF_03FF;
    if (!full) begin
      if (address == REG_OUT_DST_LO || address == REG_OUT_SRC_LO) return 32'hFFFF_FFFF;
      if (address == REG_OUT_DST_HI || address == REG_OUT_SRC_HI) return 32'h0000_FFFF;
      if (address == REG_OUT_ETHERTYPE) return 32'h0000_FFFF;
      if (address == REG_OUT_PAIRS) return 32'h0000_007F;
    end
    if (full && in_block(address, REG_CUBE_A_MANT, 32)) begin
      return (address & 'h4) != 0 ? 32'h0000_00FF : 32'hFFFF_F000;
    end
    if (full) begin
      if (address == REG_BACKEND) return 32'h0000_0001;
      if (address == REG_DOPPLER_CTRL) return 32'h001F_0F01;
      if (address == REG_CFAR_CTRL) return 32'h0000_3F73;
      if (address == REG_CFAR_RANGE || address == REG_CFAR_DOPPLER) return 32'h0000_1F1F;
      if (address == REG_CFAR_SCALE) return 32'hFFFF_FFFF;
      if (address == REG_LIST_DEPTH) return 32'h0000_07FF;
      if (address == REG_LIST_A_BASE || address == REG_LIST_B_BASE) return 32'hFFFF_FFE0;
      if (address == REG_LIST_A_BASE + 4 || address == REG_LIST_B_BASE + 4) return 32'h0000_00FF;
      if (address == REG_AOA_CTRL) return 32'h0000_1F01;
      if (address == REG_AOA_GRID) return 32'h03FF_03FF;
    end
    return '0;
  endfunction

  function automatic logic [AXIL_DATA_W-1:0] shadow_reset(int unsigned index);
    ctg_seq_addr_t address;
    address = shadow_address(index);
    if (address == REG_FRAME_SIZE) return RESET_FRAME_SIZE;
    if (address == REG_FRAME_PERIOD) return RESET_FRAME_PERIOD;
    if (address == REG_FRAME_LIMIT) return RESET_FRAME_LIMIT;
    if (address == REG_TIMING_CTRL) return RESET_TIMING_CTRL;
    if (address == REG_SYNC_TIMEOUT) return RESET_SYNC_TIMEOUT;
    if (in_block(address, REG_PROFILE, NUM_PROFILES * PROFILE_STRIDE)) begin
      case (address & 'hF)
        'h0: return {16'h0, RESET_IDLE};
        'h4: return {16'h0, RESET_RAMP_LEN};
        'h8: return {16'h0, RESET_ADC_START};
        default: return {16'h0, RESET_TX_LEAD};
      endcase
    end
    if (in_block(address, REG_SLOT, NUM_SLOTS * SLOT_STRIDE) && (address & 'hF) == 0) begin
      return 32'(1) << ((address - REG_SLOT) >> 4);
    end
    if (address == REG_ADC_CTRL) return RESET_ADC_CTRL;
    if (address == REG_IFM_CTRL) return RESET_IFM_CTRL;
    if (address == REG_IFM_MIN) return RESET_IFM_MIN;
    if (address == REG_RANGE_CTRL) return RESET_RANGE_CTRL;
    if (address == REG_RANGE_SEL) return RESET_RANGE_SEL;
    if (address == REG_OUT_ETHERTYPE) return RESET_OUT_ETHERTYPE;
    if (address == REG_OUT_PAIRS) return RESET_OUT_PAIRS;
    if (address == REG_CUBE_A_MANT) return RESET_CUBE_A_MANT[31:0];
    if (address == REG_CUBE_A_MANT + 4) return 32'(RESET_CUBE_A_MANT[39:32]);
    if (address == REG_CUBE_A_EXP) return RESET_CUBE_A_EXP[31:0];
    if (address == REG_CUBE_A_EXP + 4) return 32'(RESET_CUBE_A_EXP[39:32]);
    if (address == REG_CUBE_B_MANT) return RESET_CUBE_B_MANT[31:0];
    if (address == REG_CUBE_B_MANT + 4) return 32'(RESET_CUBE_B_MANT[39:32]);
    if (address == REG_CUBE_B_EXP) return RESET_CUBE_B_EXP[31:0];
    if (address == REG_CUBE_B_EXP + 4) return 32'(RESET_CUBE_B_EXP[39:32]);
    if (address == REG_BACKEND) return RESET_BACKEND;
    if (address == REG_DOPPLER_CTRL) return RESET_DOPPLER_CTRL;
    if (address == REG_CFAR_CTRL) return RESET_CFAR_CTRL;
    if (address == REG_CFAR_RANGE) return RESET_CFAR_RANGE;
    if (address == REG_CFAR_DOPPLER) return RESET_CFAR_DOPPLER;
    if (address == REG_CFAR_SCALE) return RESET_CFAR_SCALE;
    if (address == REG_LIST_DEPTH) return RESET_LIST_DEPTH;
    if (address == REG_LIST_A_BASE) return RESET_LIST_A_BASE[31:0];
    if (address == REG_LIST_A_BASE + 4) return 32'(RESET_LIST_A_BASE[39:32]);
    if (address == REG_LIST_B_BASE) return RESET_LIST_B_BASE[31:0];
    if (address == REG_LIST_B_BASE + 4) return 32'(RESET_LIST_B_BASE[39:32]);
    if (address == REG_AOA_CTRL) return RESET_AOA_CTRL;
    if (address == REG_AOA_GRID) return RESET_AOA_GRID;
    return '0;
  endfunction

endpackage
