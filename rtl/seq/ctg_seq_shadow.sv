// Shadow register set, its validity check and the two configuration banks.
module ctg_seq_shadow
  import ctg_pkg::*;
  import ctg_regs_pkg::*;
  import ctg_seq_pkg::*;
#(
    parameter bit          FULL           = 1'b0,
    parameter int unsigned PROFILE_BLOCKS = NUM_PROFILES,
    parameter int unsigned SLOT_BLOCKS    = NUM_SLOTS,
    parameter int unsigned OFFSET_WORDS   = NUM_RX
) (
    input logic clk,
    input logic rst_n,

    // REGISTER MAP
    input  logic                      regs_shadow_write,
    input  logic [SHADOW_INDEX_W-1:0] regs_shadow_index,
    input  logic [   AXIL_DATA_W-1:0] regs_shadow_data,
    input  logic [        STRB_W-1:0] regs_shadow_strb,
    output logic [   AXIL_DATA_W-1:0] shadow_regs_rdata,
    output logic                      shadow_regs_exists,

    // COMMIT
    input  logic             commit_shadow_take,
    input  logic [GEN_W-1:0] commit_shadow_generation,
    output logic             shadow_commit_valid,
    output logic             shadow_commit_settled,

    // BANKS
    output ctg_bank_t        [1:0] shadow_bank,
    output ctg_seq_be_bank_t [1:0] shadow_be_bank
);

  // WORD POSITIONS
  localparam int unsigned WORD_FRAME_SIZE = shadow_index(REG_FRAME_SIZE);
  localparam int unsigned WORD_FRAME_PERIOD = shadow_index(REG_FRAME_PERIOD);
  localparam int unsigned WORD_FRAME_LIMIT = shadow_index(REG_FRAME_LIMIT);
  localparam int unsigned WORD_TIMING_CTRL = shadow_index(REG_TIMING_CTRL);
  localparam int unsigned WORD_SYNC_TIMEOUT = shadow_index(REG_SYNC_TIMEOUT);
  localparam int unsigned WORD_PROFILE = shadow_index(REG_PROFILE);
  localparam int unsigned WORD_SLOT = shadow_index(REG_SLOT);
  localparam int unsigned WORD_ADC_CTRL = shadow_index(REG_ADC_CTRL);
  localparam int unsigned WORD_DC_OFFSET = shadow_index(REG_DC_OFFSET);
  localparam int unsigned WORD_IFM_CTRL = shadow_index(REG_IFM_CTRL);
  localparam int unsigned WORD_IFM_MIN = shadow_index(REG_IFM_MIN);
  localparam int unsigned WORD_RANGE_CTRL = shadow_index(REG_RANGE_CTRL);
  localparam int unsigned WORD_RANGE_SEL = shadow_index(REG_RANGE_SEL);
  localparam int unsigned WORD_OUT_DST_LO = shadow_index(REG_OUT_DST_LO);
  localparam int unsigned WORD_OUT_DST_HI = shadow_index(REG_OUT_DST_HI);
  localparam int unsigned WORD_OUT_SRC_LO = shadow_index(REG_OUT_SRC_LO);
  localparam int unsigned WORD_OUT_SRC_HI = shadow_index(REG_OUT_SRC_HI);
  localparam int unsigned WORD_OUT_ETHERTYPE = shadow_index(REG_OUT_ETHERTYPE);
  localparam int unsigned WORD_OUT_PAIRS = shadow_index(REG_OUT_PAIRS);
  localparam int unsigned WORD_CUBE_A_MANT = shadow_index(REG_CUBE_A_MANT);
  localparam int unsigned WORD_CUBE_A_EXP = shadow_index(REG_CUBE_A_EXP);
  localparam int unsigned WORD_CUBE_B_MANT = shadow_index(REG_CUBE_B_MANT);
  localparam int unsigned WORD_CUBE_B_EXP = shadow_index(REG_CUBE_B_EXP);
  localparam int unsigned WORD_BACKEND = shadow_index(REG_BACKEND);
  localparam int unsigned WORD_DOPPLER_CTRL = shadow_index(REG_DOPPLER_CTRL);
  localparam int unsigned WORD_CFAR_CTRL = shadow_index(REG_CFAR_CTRL);
  localparam int unsigned WORD_CFAR_RANGE = shadow_index(REG_CFAR_RANGE);
  localparam int unsigned WORD_CFAR_DOPPLER = shadow_index(REG_CFAR_DOPPLER);
  localparam int unsigned WORD_CFAR_SCALE = shadow_index(REG_CFAR_SCALE);
  localparam int unsigned WORD_LIST_DEPTH = shadow_index(REG_LIST_DEPTH);
  localparam int unsigned WORD_LIST_A_BASE = shadow_index(REG_LIST_A_BASE);
  localparam int unsigned WORD_LIST_B_BASE = shadow_index(REG_LIST_B_BASE);
  localparam int unsigned WORD_AOA_CTRL = shadow_index(REG_AOA_CTRL);
  localparam int unsigned WORD_AOA_GRID = shadow_index(REG_AOA_GRID);
  localparam int unsigned WORDS_PER_BLOCK = PROFILE_STRIDE / 4;

  // LIMITS AND WIDTHS
  localparam int unsigned STEERING_MAX = 512;
  localparam int unsigned NUM_SLOTS_MIN = 1;
  localparam int unsigned LOG2_CHIRPS_MIN = 4;
  localparam int unsigned LOG2_CHIRPS_MAX = 8;
  localparam int unsigned LOG2_FFT_MIN = 7;
  localparam int unsigned DECIM_MAX = 2;
  localparam int unsigned IDLE_MIN = 16;
  localparam int unsigned TAPER_LEN_MAX = 16;
  localparam int unsigned PACKET_PAIRS_MAX = 64;
  localparam int unsigned WINDOW_LEN_W = 20;
  localparam int unsigned RANGE_END_W = COUNT_W + 1;
  localparam int unsigned SETTLE_CYCLES = FULL ? 4 : 2;  // depth of the validity check

  // BANK CONTENTS
  function automatic ctg_bank_t bank_from_words(input ctg_seq_shadow_words_t words,
                                                input logic [GEN_W-1:0] generation);
    ctg_bank_t bank;
    bank = '0;

    // Timing engine
    bank.tmg.num_slots = words[WORD_FRAME_SIZE][3:0];
    bank.tmg.log2_chirps = words[WORD_FRAME_SIZE][11:8];
    bank.tmg.log2_fft = words[WORD_FRAME_SIZE][19:16];
    bank.tmg.decim = ctg_decim_e'(words[WORD_FRAME_SIZE][25:24]);
    bank.tmg.frame_period = words[WORD_FRAME_PERIOD];
    bank.tmg.frame_limit = words[WORD_FRAME_LIMIT];
    bank.tmg.dither_en = words[WORD_TIMING_CTRL][0];
    bank.tmg.slave = words[WORD_TIMING_CTRL][1];
    bank.tmg.sync_out_en = words[WORD_TIMING_CTRL][2];
    bank.tmg.dither_seed = words[WORD_TIMING_CTRL][31:16];
    bank.tmg.sync_timeout = words[WORD_SYNC_TIMEOUT];
    for (int p = 0; p < NUM_PROFILES; p++) begin
      bank.tmg.profile[p].idle = words[WORD_PROFILE+WORDS_PER_BLOCK*p][CYCLE_W-1:0];
      bank.tmg.profile[p].ramp_len = words[WORD_PROFILE+WORDS_PER_BLOCK*p+1][CYCLE_W-1:0];
      bank.tmg.profile[p].adc_start = words[WORD_PROFILE+WORDS_PER_BLOCK*p+2][CYCLE_W-1:0];
      bank.tmg.profile[p].tx_lead = words[WORD_PROFILE+WORDS_PER_BLOCK*p+3][CYCLE_W-1:0];
    end
    for (int t = 0; t < NUM_SLOTS; t++) begin
      bank.tmg.slot[t].tx_en   = words[WORD_SLOT+WORDS_PER_BLOCK*t][NUM_TX-1:0];
      bank.tmg.slot[t].profile = words[WORD_SLOT+WORDS_PER_BLOCK*t][17:16];
      for (int x = 0; x < 5; x++) begin
        bank.tmg.slot[t].phase[x] = words[WORD_SLOT+WORDS_PER_BLOCK*t+1][PHASE_W*x+:PHASE_W];
      end
      for (int x = 5; x < 10; x++) begin
        bank.tmg.slot[t].phase[x] = words[WORD_SLOT+WORDS_PER_BLOCK*t+2][PHASE_W*(x-5)+:PHASE_W];
      end
      for (int x = 10; x < NUM_TX; x++) begin
        bank.tmg.slot[t].phase[x] = words[WORD_SLOT+WORDS_PER_BLOCK*t+3][PHASE_W*(x-10)+:PHASE_W];
      end
    end

    // ADC input side
    bank.adc.dc_mode  = ctg_dc_mode_e'(words[WORD_ADC_CTRL][1:0]);
    bank.adc.dc_shift = words[WORD_ADC_CTRL][12:8];
    for (int r = 0; r < NUM_RX; r++) begin
      bank.adc.dc_offset_i[r] = words[WORD_DC_OFFSET+r][15:0];
      bank.adc.dc_offset_q[r] = words[WORD_DC_OFFSET+r][31:16];
    end

    // Core front end
    bank.fe.generation = generation;
    bank.fe.ifm.enable = words[WORD_IFM_CTRL][0];
    bank.fe.ifm.avg_shift = words[WORD_IFM_CTRL][7:4];
    bank.fe.ifm.factor = words[WORD_IFM_CTRL][15:8];
    bank.fe.ifm.min_level = words[WORD_IFM_MIN][15:0];
    bank.fe.ifm.guard = words[WORD_IFM_CTRL][19:16];
    bank.fe.ifm.taper_len = words[WORD_IFM_CTRL][28:24];
    bank.fe.rfft.log2_fft = words[WORD_FRAME_SIZE][19:16];
    bank.fe.rfft.window_en = words[WORD_RANGE_CTRL][0];
    bank.fe.rfft.first_bin = words[WORD_RANGE_SEL][BIN_W-1:0];
    bank.fe.rfft.bin_count = words[WORD_RANGE_SEL][16+:COUNT_W];
    bank.fe.rfft.range_shift = words[WORD_RANGE_CTRL][7:4];
    bank.fe.out.mac_dst = {words[WORD_OUT_DST_HI][15:0], words[WORD_OUT_DST_LO]};
    bank.fe.out.mac_src = {words[WORD_OUT_SRC_HI][15:0], words[WORD_OUT_SRC_LO]};
    bank.fe.out.ethertype = words[WORD_OUT_ETHERTYPE][15:0];
    bank.fe.out.packet_pairs = words[WORD_OUT_PAIRS][6:0];
    bank.fe.cube.num_slots = words[WORD_FRAME_SIZE][3:0];
    bank.fe.cube.log2_chirps = words[WORD_FRAME_SIZE][11:8];
    bank.fe.cube.bin_count = words[WORD_RANGE_SEL][16+:COUNT_W];
    bank.fe.cube.mant_base[0] = {words[WORD_CUBE_A_MANT+1][7:0], words[WORD_CUBE_A_MANT]};
    bank.fe.cube.exp_base[0] = {words[WORD_CUBE_A_EXP+1][7:0], words[WORD_CUBE_A_EXP]};
    bank.fe.cube.mant_base[1] = {words[WORD_CUBE_B_MANT+1][7:0], words[WORD_CUBE_B_MANT]};
    bank.fe.cube.exp_base[1] = {words[WORD_CUBE_B_EXP+1][7:0], words[WORD_CUBE_B_EXP]};
    return bank;
  endfunction

  function automatic ctg_seq_be_bank_t be_bank_from_words(input ctg_seq_shadow_words_t words);
    ctg_seq_be_bank_t bank;
    bank = '0;
    bank.cfg.enable = words[WORD_BACKEND][0];
    bank.cfg.num_slots = words[WORD_FRAME_SIZE][3:0];
    bank.cfg.log2_chirps = words[WORD_FRAME_SIZE][11:8];
    bank.cfg.first_bin = words[WORD_RANGE_SEL][BIN_W-1:0];
    bank.cfg.bin_count = words[WORD_RANGE_SEL][16+:COUNT_W];
    bank.cfg.window_en = words[WORD_DOPPLER_CTRL][0];
    bank.cfg.doppler_shift = words[WORD_DOPPLER_CTRL][11:8];
    bank.cfg.nci_shift = words[WORD_DOPPLER_CTRL][20:16];
    bank.cfg.range_mode = ctg_range_mode_e'(words[WORD_CFAR_CTRL][1:0]);
    bank.cfg.doppler_mode = ctg_doppler_mode_e'(words[WORD_CFAR_CTRL][6:4]);
    bank.cfg.os_rank = words[WORD_CFAR_CTRL][13:8];
    bank.cfg.range_guard = words[WORD_CFAR_RANGE][4:0];
    bank.cfg.range_train = words[WORD_CFAR_RANGE][12:8];
    bank.cfg.doppler_guard = words[WORD_CFAR_DOPPLER][4:0];
    bank.cfg.doppler_train = words[WORD_CFAR_DOPPLER][12:8];
    bank.cfg.range_scale = words[WORD_CFAR_SCALE][15:0];
    bank.cfg.doppler_scale = words[WORD_CFAR_SCALE][31:16];
    bank.cfg.list_depth = words[WORD_LIST_DEPTH][LIST_COUNT_W-1:0];
    bank.cfg.aoa.enable = words[WORD_AOA_CTRL][0];
    bank.cfg.aoa.beam_shift = words[WORD_AOA_CTRL][12:8];
    bank.cfg.aoa.az_count = words[WORD_AOA_GRID][9:0];
    bank.cfg.aoa.el_count = words[WORD_AOA_GRID][25:16];
    bank.list_base[0] = {words[WORD_LIST_A_BASE+1][7:0], words[WORD_LIST_A_BASE]};
    bank.list_base[1] = {words[WORD_LIST_B_BASE+1][7:0], words[WORD_LIST_B_BASE]};
    return bank;
  endfunction

  // KEPT WORDS
  // A reduced build keeps the first blocks of the profile, slot and DC-offset registers, and
  // the others are absent, as registers of units the build lacks are.
  function automatic bit word_kept(int unsigned index);
    ctg_seq_addr_t address;
    address = shadow_address(index);
    if (in_block(address, REG_PROFILE, NUM_PROFILES * PROFILE_STRIDE)) begin
      return in_block(address, REG_PROFILE, PROFILE_BLOCKS * PROFILE_STRIDE);
    end
    if (in_block(address, REG_SLOT, NUM_SLOTS * SLOT_STRIDE)) begin
      return in_block(address, REG_SLOT, SLOT_BLOCKS * SLOT_STRIDE);
    end
    if (in_block(address, REG_DC_OFFSET, 4 * NUM_RX)) begin
      return in_block(address, REG_DC_OFFSET, 4 * OFFSET_WORDS);
    end
    return 1'b1;
  endfunction

  if (PROFILE_BLOCKS < 1 || PROFILE_BLOCKS > NUM_PROFILES || SLOT_BLOCKS < 1
      || SLOT_BLOCKS > NUM_SLOTS || OFFSET_WORDS < 1 || OFFSET_WORDS > NUM_RX) begin : g_bad_blocks
    $error("ctg_seq_shadow: kept blocks outside 1 to the shipped count");
  end

  ctg_seq_shadow_words_t                     words_q;
  logic                  [ SHADOW_WORDS-1:0] exists;
  logic                  [SETTLE_CYCLES-1:0] written_q;
  ctg_bank_t             [              1:0] bank_q;
  ctg_seq_be_bank_t      [              1:0] be_bank_q;
  logic                  [  AXIL_DATA_W-1:0] strobe_mask;

  for (genvar b = 0; b < STRB_W; b++) begin : g_strobe
    assign strobe_mask[8*b+:8] = {8{regs_shadow_strb[b]}};
  end

  // SHADOW WORDS
  // Reserved bits and registers the build lacks are constants, so no flop is kept for them.
  for (genvar w = 0; w < SHADOW_WORDS; w++) begin : g_word
    localparam logic [AXIL_DATA_W-1:0] MASK = word_kept(w) ? shadow_mask(w, FULL) : '0;
    localparam logic [AXIL_DATA_W-1:0] RESET = shadow_reset(w) & MASK;

    assign exists[w] = MASK != '0;

    if (MASK != '0) begin : g_flops
      logic [AXIL_DATA_W-1:0] word_q;
      logic                   word_write;

      assign word_write = regs_shadow_write && regs_shadow_index == SHADOW_INDEX_W'(w);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          word_q <= RESET;
        end else if (word_write) begin
          word_q <= ((word_q & ~strobe_mask) | (regs_shadow_data & strobe_mask)) & MASK;
        end
      end

      assign words_q[w] = word_q;
    end else begin : g_absent
      assign words_q[w] = '0;
    end
  end

  assign shadow_regs_rdata = (regs_shadow_index < SHADOW_INDEX_W'(SHADOW_WORDS))
      ? words_q[regs_shadow_index] : '0;
  assign shadow_regs_exists = (regs_shadow_index < SHADOW_INDEX_W'(SHADOW_WORDS))
      && exists[regs_shadow_index];

  // VALIDITY, STAGE 1
  logic [      SLOT_W-1:0] num_slots;
  logic [             3:0] log2_chirps;
  logic [             3:0] log2_fft;
  logic [             1:0] decim;
  logic [       BIN_W-1:0] first_bin;
  logic [     COUNT_W-1:0] bin_count;
  logic [             4:0] taper_len;
  logic [             6:0] packet_pairs;
  logic [ RANGE_END_W-1:0] range_end;
  logic [ RANGE_END_W-1:0] fft_size;
  logic [WINDOW_LEN_W-1:0] window_len;
  logic                    sizes_ok;
  logic                    range_ok_d;
  logic [NUM_PROFILES-1:0] profile_ok_d;
  logic [NUM_PROFILES-1:0] profile_used_d;
  logic                    range_ok_q;
  logic [NUM_PROFILES-1:0] profile_ok_q;
  logic [NUM_PROFILES-1:0] profile_used_q;
  logic                    valid_q;
  logic                    backend_ok_d;
  logic                    backend_ok_q;

  assign num_slots = words_q[WORD_FRAME_SIZE][3:0];
  assign log2_chirps = words_q[WORD_FRAME_SIZE][11:8];
  assign log2_fft = words_q[WORD_FRAME_SIZE][19:16];
  assign decim = words_q[WORD_FRAME_SIZE][25:24];
  assign first_bin = words_q[WORD_RANGE_SEL][BIN_W-1:0];
  assign bin_count = words_q[WORD_RANGE_SEL][16+:COUNT_W];
  assign taper_len = words_q[WORD_IFM_CTRL][28:24];
  assign packet_pairs = words_q[WORD_OUT_PAIRS][6:0];

  // Sizes out of range give meaningless sums below, but sizes_ok refuses them anyway.
  assign fft_size = RANGE_END_W'(1) << log2_fft[3:0];
  assign range_end = RANGE_END_W'(first_bin) + RANGE_END_W'(bin_count);
  assign window_len = WINDOW_LEN_W'(1) << (5'(log2_fft) + 5'(decim));

  assign sizes_ok = num_slots >= SLOT_W'(NUM_SLOTS_MIN) && num_slots <= SLOT_W'(NUM_SLOTS)
      && log2_chirps >= 4'(LOG2_CHIRPS_MIN) && log2_chirps <= 4'(LOG2_CHIRPS_MAX)
      && log2_fft >= 4'(LOG2_FFT_MIN) && log2_fft <= 4'(LOG2_FFT_N_MAX)
      && decim <= 2'(DECIM_MAX);

  assign range_ok_d = sizes_ok && !bin_count[0] && bin_count != '0 && range_end <= fft_size
      && words_q[WORD_FRAME_PERIOD] != '0 && words_q[WORD_SYNC_TIMEOUT] != 32'd1
      && taper_len <= 5'(TAPER_LEN_MAX)
      && (FULL || (packet_pairs != '0 && packet_pairs <= 7'(PACKET_PAIRS_MAX)));

  for (genvar p = 0; p < NUM_PROFILES; p++) begin : g_profile_check
    logic [     CYCLE_W-1:0] idle;
    logic [     CYCLE_W-1:0] ramp_len;
    logic [     CYCLE_W-1:0] adc_start;
    logic [     CYCLE_W-1:0] tx_lead;
    logic [WINDOW_LEN_W-1:0] window_end;
    logic [   NUM_SLOTS-1:0] named;

    assign idle = words_q[WORD_PROFILE+WORDS_PER_BLOCK*p][CYCLE_W-1:0];
    assign ramp_len = words_q[WORD_PROFILE+WORDS_PER_BLOCK*p+1][CYCLE_W-1:0];
    assign adc_start = words_q[WORD_PROFILE+WORDS_PER_BLOCK*p+2][CYCLE_W-1:0];
    assign tx_lead = words_q[WORD_PROFILE+WORDS_PER_BLOCK*p+3][CYCLE_W-1:0];
    assign window_end = WINDOW_LEN_W'(adc_start) + window_len;

    assign profile_ok_d[p] = idle >= CYCLE_W'(IDLE_MIN) && tx_lead <= idle
        && window_end <= WINDOW_LEN_W'(ramp_len);

    for (genvar t = 0; t < NUM_SLOTS; t++) begin : g_slot
      assign named[t] = num_slots > SLOT_W'(t)
          && words_q[WORD_SLOT+WORDS_PER_BLOCK*t][17:16] == PROFILE_W'(p);
    end

    assign profile_used_d[p] = |named;
  end

  // Back-end settings, checked only in the full build with BACKEND.ENABLE set
  if (FULL) begin : g_backend_check
    logic [             3:0] doppler_shift;
    logic [LIST_COUNT_W-1:0] list_depth;
    logic [             1:0] range_mode;
    logic [             2:0] doppler_mode;
    logic [             5:0] os_rank;
    logic [  CFAR_WIN_W-1:0] range_guard;
    logic [  CFAR_WIN_W-1:0] range_train;
    logic [  CFAR_WIN_W-1:0] doppler_guard;
    logic [  CFAR_WIN_W-1:0] doppler_train;
    logic [             5:0] range_span;
    logic [             5:0] doppler_span;
    logic [     COUNT_W-1:0] range_cells;
    logic [             9:0] doppler_cells;
    logic [             9:0] chirps;
    logic                    shift_ok;
    logic                    depth_ok;
    logic                    range_arm_ok;
    logic                    doppler_arm_ok;
    logic [             9:0] az_count;
    logic [             9:0] el_count;
    logic                    grid_ok_d;
    logic                    grid_ok_q;
    logic [            19:0] grid_q;
    logic                    aoa_enable_q;

    assign doppler_shift = words_q[WORD_DOPPLER_CTRL][11:8];
    assign list_depth = words_q[WORD_LIST_DEPTH][LIST_COUNT_W-1:0];
    assign range_mode = words_q[WORD_CFAR_CTRL][1:0];
    assign doppler_mode = words_q[WORD_CFAR_CTRL][6:4];
    assign os_rank = words_q[WORD_CFAR_CTRL][13:8];
    assign range_guard = words_q[WORD_CFAR_RANGE][4:0];
    assign range_train = words_q[WORD_CFAR_RANGE][12:8];
    assign doppler_guard = words_q[WORD_CFAR_DOPPLER][4:0];
    assign doppler_train = words_q[WORD_CFAR_DOPPLER][12:8];
    assign range_span = 6'(range_guard) + 6'(range_train);
    assign doppler_span = 6'(doppler_guard) + 6'(doppler_train);
    assign range_cells = (COUNT_W'(range_span) << 1) + COUNT_W'(1);
    assign doppler_cells = (10'(doppler_span) << 1) + 10'(1);
    assign chirps = 10'(1) << log2_chirps[3:0];

    assign shift_ok = 5'(doppler_shift) <= 5'(log2_chirps) + 5'(1);
    assign depth_ok = list_depth != '0 && list_depth <= LIST_COUNT_W'(LIST_DEPTH_MAX);
    assign range_arm_ok = range_mode == ARM_OFF
        || (range_train != '0 && range_span <= 6'(16) && bin_count >= range_cells);
    assign doppler_arm_ok = doppler_mode == DOPPLER_ARM_OFF
        || (doppler_mode <= DOPPLER_ARM_OS && doppler_train != '0 && doppler_span <= 6'(16)
            && doppler_cells <= chirps
            && (doppler_mode != DOPPLER_ARM_OS
                || (os_rank != '0 && 7'(os_rank) <= (7'(doppler_train) << 1))));

    // The steering grid product gets a register stage of its own, so the angle check trails
    // the others by one cycle and the take waits for it through the settle count.
    assign az_count = words_q[WORD_AOA_GRID][9:0];
    assign el_count = words_q[WORD_AOA_GRID][25:16];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grid_q       <= '0;
        aoa_enable_q <= 1'b0;
        grid_ok_q    <= 1'b0;
      end else begin
        grid_q       <= az_count * el_count;
        aoa_enable_q <= words_q[WORD_AOA_CTRL][0];
        grid_ok_q    <= grid_ok_d;
      end
    end

    assign grid_ok_d = !aoa_enable_q || (grid_q != '0 && grid_q <= 20'(STEERING_MAX));

    assign backend_ok_d = !words_q[WORD_BACKEND][0]
        || (shift_ok && depth_ok && range_arm_ok && doppler_arm_ok && grid_ok_q);
  end else begin : g_no_backend_check
    assign backend_ok_d = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_ok_q     <= 1'b0;
      profile_ok_q   <= '0;
      profile_used_q <= '0;
      backend_ok_q   <= 1'b0;
    end else begin
      range_ok_q     <= range_ok_d;
      profile_ok_q   <= profile_ok_d;
      profile_used_q <= profile_used_d;
      backend_ok_q   <= backend_ok_d;
    end
  end

  // VALIDITY, STAGE 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= range_ok_q && backend_ok_q && &(profile_ok_q | ~profile_used_q);
    end
  end

  // The check trails the words by two cycles (four in the full build, for the steering grid
  // product), so a take waits until that many cycles have passed without a shadow write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '1;
    end else begin
      written_q <= {written_q[SETTLE_CYCLES-2:0], regs_shadow_write};
    end
  end

  assign shadow_commit_valid   = valid_q;
  assign shadow_commit_settled = written_q == '0;

  // BANKS
  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_q[b] <= '0;
      end else if (commit_shadow_take && commit_shadow_generation[0] == b[0]) begin
        bank_q[b] <= bank_from_words(words_q, commit_shadow_generation);
      end
    end

    if (FULL) begin : g_be
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          be_bank_q[b] <= '0;
        end else if (commit_shadow_take && commit_shadow_generation[0] == b[0]) begin
          be_bank_q[b] <= be_bank_from_words(words_q);
        end
      end
    end else begin : g_no_be
      assign be_bank_q[b] = '0;
    end
  end

  assign shadow_bank    = bank_q;
  assign shadow_be_bank = be_bank_q;

endmodule
