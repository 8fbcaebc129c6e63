// Range FFT unit: chirp buffer, window, FFT core, reorder and lane-to-bin transpose.
module ctg_rfft
  import ctg_pkg::*;
  import ctg_rfft_pkg::*;
#(
    parameter int unsigned LANES      = NUM_RX,         // fewer only for a reduced layout run
    parameter int unsigned LOG2_N_MAX = LOG2_FFT_N_MAX  // smaller only for a reduced layout run
) (
    input  logic                             core_clk,
    // verilator lint_off SYNCASYNCNET
    // The bound checkers read the reset in disable iff, which lint counts as a data use.
    input  logic                             core_rst_n,
    // verilator lint_on SYNCASYNCNET
    input  ctg_fe_cfg_t                      cfg_bank0,
    input  ctg_fe_cfg_t                      cfg_bank1,
    input  logic                             seq_fe_flush,
    input  logic                             ifm_rfft_valid,
    output logic                             ifm_rfft_ready,
    input  ctg_beat_t                        ifm_rfft_beat,
    input  logic                             ifm_rfft_chirp_valid,
    output logic                             ifm_rfft_chirp_ready,
    input  ctg_chirp_t                       ifm_rfft_chirp,
    output logic                             rfft_bfp_valid,
    input  logic                             rfft_bfp_ready,
    output ctg_bin_t                         rfft_bfp_bin,
    output logic                             rfft_bfp_chirp_valid,
    input  logic                             rfft_bfp_chirp_ready,
    output ctg_chirp_t                       rfft_bfp_chirp,
    output logic                             rfft_seq_overrun,
    output logic                             rfft_seq_chirp_drop,
    output ctg_chirp_t                       rfft_seq_chirp,
    output logic                             rfft_seq_idle,
    output logic                             rfft_seq_busy,
    input  logic                             seq_rfft_table_req,
    input  logic                             seq_rfft_table_write,
    input  logic        [SAMPLE_INDEX_W-1:0] seq_rfft_table_index,
    input  logic        [      WINDOW_W-1:0] seq_rfft_table_wdata,
    output logic                             rfft_seq_table_rvalid,
    output logic        [      WINDOW_W-1:0] rfft_seq_table_rdata
);

  import ctg_fft_pkg::ctg_fft_sample_t;
  import ctg_fft_pkg::ctg_fft_word_t;
  import ctg_fft_pkg::SUB_EXP_W;
  import ctg_fft_pkg::BLOCK_EXP_W;

  localparam int unsigned LANE_W = $clog2(NUM_RX);
  localparam int unsigned GROUPS = LANES / 2;
  localparam int unsigned SEGMENTS = hint_segments(LOG2_N_MAX);
  localparam int unsigned CORE_LOG2_MIN = (LOG2_N_MAX < LOG2_FFT_MIN) ? LOG2_N_MAX : LOG2_FFT_MIN;

  if (LANES < 2 || LANES > NUM_RX || (LANES & (LANES - 1)) != 0) begin : g_bad_lanes
    $error("ctg_rfft: LANES must be a power of two from 2 to NUM_RX");
  end

  if (LOG2_N_MAX < 4 || LOG2_N_MAX > LOG2_FFT_N_MAX) begin : g_bad_size
    $error("ctg_rfft: LOG2_N_MAX must lie within 4 to LOG2_FFT_N_MAX");
  end

  // INPUT REGISTERS
  // The beat, its valid and the flush are registered together, so the framing, the chirp
  // buffer writes and the lane maxima see no port in its own cycle. The unit never holds a
  // beat back, so the beat register loads every cycle and needs no skid entry. The chirp
  // status waits in a one-entry slot whose ready is formed from flops.
  logic       beat_valid_q;
  ctg_beat_t  beat_q;
  logic       flush_q;
  logic       chirp_valid_q;
  ctg_chirp_t chirp_q;
  logic       chirp_take;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      beat_valid_q <= 1'b0;
      flush_q      <= 1'b0;
    end else begin
      beat_valid_q <= ifm_rfft_valid && ifm_rfft_ready;
      flush_q      <= seq_fe_flush;
    end
  end

  always_ff @(posedge core_clk) begin
    beat_q <= ifm_rfft_beat;
  end

  assign ifm_rfft_chirp_ready = !chirp_valid_q || chirp_take;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      chirp_valid_q <= 1'b0;
    end else if (ifm_rfft_chirp_ready) begin
      chirp_valid_q <= ifm_rfft_chirp_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (ifm_rfft_chirp_ready) begin
      chirp_q <= ifm_rfft_chirp;
    end
  end

  // The range settings of both banks are registered once, so a bank input loads one flop
  // and not the buffer's row addresses at a take. A bank is written only while no chirp in
  // the front end uses it, far ahead of the first chirp of its generation.
  ctg_rfft_cfg_t cfg_rfft0_q;
  ctg_rfft_cfg_t cfg_rfft1_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cfg_rfft0_q <= '0;
      cfg_rfft1_q <= '0;
    end else begin
      cfg_rfft0_q <= cfg_bank0.rfft;
      cfg_rfft1_q <= cfg_bank1.rfft;
    end
  end

  // INPUT SIDE
  logic                                                                     release_valid;
  logic                                                                     release_half;
  ctg_rfft_buffer_write_t [GROUPS-1:0]                                      buffer_write_request;
  ctg_beat_t                                                                buffer_write_beat;
  logic                   [       1:0][LANES-1:0][SEGMENTS-1:0][HINT_W-1:0] hint;
  logic                                                                     entry_valid;
  logic                                                                     entry_ready;
  ctg_rfft_entry_t                                                          entry;
  logic                                                                     write_filling;
  logic                                                                     entry_overflow;

  ctg_rfft_write #(
      .LANES     (LANES),
      .LOG2_N_MAX(LOG2_N_MAX)
  ) u_write (
      .core_clk                 (core_clk),
      .core_rst_n               (core_rst_n),
      .seq_fe_flush             (flush_q),
      .ifm_rfft_valid           (beat_valid_q),
      .ifm_rfft_ready           (ifm_rfft_ready),
      .ifm_rfft_beat            (beat_q),
      .engine_write_release     (release_valid),
      .engine_write_release_half(release_half),
      .write_buffer_request     (buffer_write_request),
      .write_buffer_beat        (buffer_write_beat),
      .write_engine_hint        (hint),
      .write_engine_entry_valid (entry_valid),
      .write_engine_entry_ready (entry_ready),
      .write_engine_entry       (entry),
      .write_filling            (write_filling),
      .entry_overflow           (entry_overflow)
  );

  // CHIRP BUFFER
  logic                                         buffer_read_valid;
  logic                                         buffer_read_half;
  logic [        LANE_W-1:0]                    buffer_read_lane;
  logic [SAMPLE_INDEX_W-1:0]                    buffer_read_low;
  logic [SAMPLE_INDEX_W-1:0]                    buffer_read_high;
  logic [SAMPLE_INDEX_W-1:0]                    buffer_next_low;
  logic [SAMPLE_INDEX_W-1:0]                    buffer_next_high;
  logic [               1:0][1:0][SAMPLE_W-1:0] buffer_read_data;

  ctg_rfft_buffer #(
      .LANES     (LANES),
      .LOG2_N_MAX(LOG2_N_MAX)
  ) u_buffer (
      .core_clk            (core_clk),
      .core_rst_n          (core_rst_n),
      .write_request       (buffer_write_request),
      .write_beat          (buffer_write_beat),
      .read_valid          (buffer_read_valid),
      .read_half           (buffer_read_half),
      .read_lane           (buffer_read_lane),
      .read_index_low      (buffer_read_low),
      .read_next_index_low (buffer_next_low),
      .read_next_index_high(buffer_next_high),
      .read_data           (buffer_read_data)
  );

  // WINDOW
  logic                     window_read_valid;
  logic [1:0][WINDOW_W-1:0] window_data;
  logic                     table_collision;

  // A unit built for fewer points keeps the low entries of the table
  ctg_window_table #(
      .DEPTH  (1 << LOG2_N_MAX),
      .WIDTH  (WINDOW_W),
      .INDEX_W(LOG2_N_MAX)
  ) u_window (
      .clk            (core_clk),
      .rst_n          (core_rst_n),
      .table_req      (seq_rfft_table_req),
      .table_write    (seq_rfft_table_write),
      .table_index    (seq_rfft_table_index[LOG2_N_MAX-1:0]),
      .table_wdata    (seq_rfft_table_wdata),
      .table_rvalid   (rfft_seq_table_rvalid),
      .table_rdata    (rfft_seq_table_rdata),
      .read_valid     (window_read_valid),
      .read_index_low (buffer_read_low[LOG2_N_MAX-1:0]),
      .read_index_high(buffer_read_high[LOG2_N_MAX-1:0]),
      .read_data      (window_data),
      .table_collision(table_collision)
  );

  // ENGINE
  logic                              core_in_valid;
  logic                              core_in_first;
  logic            [LOG2_SIZE_W-1:0] core_in_log2_size;
  logic            [     HINT_W-1:0] core_in_magnitude;
  ctg_fft_sample_t [            1:0] core_in_data;
  logic            [            1:0] transpose_free;
  logic                              transpose_claim;
  logic                              transpose_claim_half;
  logic                              job_room;
  logic                              reorder_drained;
  logic                              job_valid;
  ctg_rfft_job_t                     job;
  logic                              engine_idle;

  // The unit reads only its own part of each bank
  logic                              unused_cfg;

  assign unused_cfg = ^{cfg_bank0.generation, cfg_bank0.ifm, cfg_bank0.out, cfg_bank0.cube,
                        cfg_bank1.generation, cfg_bank1.ifm, cfg_bank1.out, cfg_bank1.cube};

  ctg_rfft_engine #(
      .LANES     (LANES),
      .LOG2_N_MAX(LOG2_N_MAX)
  ) u_engine (
      .core_clk                     (core_clk),
      .core_rst_n                   (core_rst_n),
      .cfg_rfft0                    (cfg_rfft0_q),
      .cfg_rfft1                    (cfg_rfft1_q),
      .write_engine_entry_valid     (entry_valid),
      .write_engine_entry_ready     (entry_ready),
      .write_engine_entry           (entry),
      .write_engine_hint            (hint),
      .ifm_rfft_chirp_valid         (chirp_valid_q),
      .ifm_rfft_chirp_ready         (chirp_take),
      .ifm_rfft_chirp               (chirp_q),
      .engine_write_release         (release_valid),
      .engine_write_release_half    (release_half),
      .engine_buffer_valid          (buffer_read_valid),
      .engine_buffer_half           (buffer_read_half),
      .engine_buffer_lane           (buffer_read_lane),
      .engine_buffer_index_low      (buffer_read_low),
      .engine_buffer_index_high     (buffer_read_high),
      .engine_buffer_next_index_low (buffer_next_low),
      .engine_buffer_next_index_high(buffer_next_high),
      .buffer_engine_data           (buffer_read_data),
      .engine_window_valid          (window_read_valid),
      .window_engine_data           (window_data),
      .engine_core_valid            (core_in_valid),
      .engine_core_first            (core_in_first),
      .engine_core_log2_size        (core_in_log2_size),
      .engine_core_magnitude        (core_in_magnitude),
      .engine_core_data             (core_in_data),
      .transpose_engine_free        (transpose_free),
      .engine_transpose_claim       (transpose_claim),
      .engine_transpose_half        (transpose_claim_half),
      .job_engine_room              (job_room),
      .reorder_engine_drained       (reorder_drained),
      .engine_job_valid             (job_valid),
      .engine_job                   (job),
      .rfft_seq_busy                (rfft_seq_busy),
      .rfft_seq_overrun             (rfft_seq_overrun),
      .rfft_seq_chirp_drop          (rfft_seq_chirp_drop),
      .rfft_seq_chirp               (rfft_seq_chirp),
      .engine_idle                  (engine_idle)
  );

  // FFT CORE
  logic                            core_out_valid;
  logic                            core_out_first;
  logic                            core_out_last;
  logic          [LOG2_SIZE_W-1:0] core_out_log2_size;
  ctg_fft_word_t [            1:0] core_out_data;
  logic signed   [  SUB_EXP_W-1:0] core_out_exponent;
  logic signed   [BLOCK_EXP_W-1:0] core_out_block_exponent;

  ctg_fft_core #(
      .LOG2_MIN(CORE_LOG2_MIN),
      .LOG2_MAX(LOG2_N_MAX)
  ) u_core (
      .clk               (core_clk),
      .rst_n             (core_rst_n),
      .in_valid          (core_in_valid),
      .in_first          (core_in_first),
      .in_log2_size      (core_in_log2_size),
      .in_magnitude      (core_in_magnitude),
      .in_data           (core_in_data),
      .out_valid         (core_out_valid),
      .out_first         (core_out_first),
      .out_last          (core_out_last),
      .out_log2_size     (core_out_log2_size),
      .out_data          (core_out_data),
      .out_exponent      (core_out_exponent),
      .out_block_exponent(core_out_block_exponent)
  );

  // REORDER AND CONVERSION
  logic                                       transpose_write_valid;
  logic                                       transpose_write_half;
  logic          [LANE_W-1:0]                 transpose_write_lane;
  logic          [ BIN_W-2:0]                 transpose_write_pair;
  logic          [       1:0][2*SAMPLE_W-1:0] transpose_write_data;
  logic                                       done_valid;
  ctg_rfft_job_t                              done_job;
  logic                                       reorder_idle;
  logic                                       lane_overwrite;

  ctg_rfft_reorder #(
      .LANES     (LANES),
      .LOG2_N_MAX(LOG2_N_MAX)
  ) u_reorder (
      .core_clk               (core_clk),
      .core_rst_n             (core_rst_n),
      .core_reorder_valid     (core_out_valid),
      .core_reorder_first     (core_out_first),
      .core_reorder_last      (core_out_last),
      .core_reorder_log2_size (core_out_log2_size),
      .core_reorder_data      (core_out_data),
      .core_reorder_exponent  (core_out_exponent),
      .engine_job_valid       (job_valid),
      .engine_job             (job),
      .job_engine_room        (job_room),
      .reorder_engine_drained (reorder_drained),
      .reorder_transpose_valid(transpose_write_valid),
      .reorder_transpose_half (transpose_write_half),
      .reorder_transpose_lane (transpose_write_lane),
      .reorder_transpose_pair (transpose_write_pair),
      .reorder_transpose_data (transpose_write_data),
      .reorder_done_valid     (done_valid),
      .reorder_done_job       (done_job),
      .reorder_idle           (reorder_idle),
      .lane_overwrite         (lane_overwrite)
  );

  // TRANSPOSE AND OUTPUT
  logic transpose_idle;
  logic done_in_ready;
  logic bin_overflow;

  ctg_rfft_transpose #(
      .LANES     (LANES),
      .LOG2_N_MAX(LOG2_N_MAX)
  ) u_transpose (
      .core_clk               (core_clk),
      .core_rst_n             (core_rst_n),
      .engine_transpose_claim (transpose_claim),
      .engine_transpose_half  (transpose_claim_half),
      .transpose_engine_free  (transpose_free),
      .reorder_transpose_valid(transpose_write_valid),
      .reorder_transpose_half (transpose_write_half),
      .reorder_transpose_lane (transpose_write_lane),
      .reorder_transpose_pair (transpose_write_pair),
      .reorder_transpose_data (transpose_write_data),
      .reorder_done_valid     (done_valid),
      .reorder_done_job       (done_job),
      .rfft_bfp_valid         (rfft_bfp_valid),
      .rfft_bfp_ready         (rfft_bfp_ready),
      .rfft_bfp_bin           (rfft_bfp_bin),
      .rfft_bfp_chirp_valid   (rfft_bfp_chirp_valid),
      .rfft_bfp_chirp_ready   (rfft_bfp_chirp_ready),
      .rfft_bfp_chirp         (rfft_bfp_chirp),
      .transpose_idle         (transpose_idle),
      .done_in_ready          (done_in_ready),
      .bin_overflow           (bin_overflow)
  );

  // IDLE
  // The core holds nothing once the engine, the reorder and the transpose are all idle,
  // because every lane in the core belongs to a chirp whose job the reorder still holds.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rfft_seq_idle <= 1'b0;
    end else begin
      rfft_seq_idle <= !beat_valid_q && !chirp_valid_q && !write_filling && !entry_valid
          && engine_idle && reorder_idle && transpose_idle;
    end
  end

  logic unused_status;

  assign unused_status = ^{entry_overflow, table_collision, lane_overwrite, done_in_ready,
                           bin_overflow};

  // The block exponent serves the Doppler FFT and the checkers, not the range datapath
  logic unused_block_exponent;

  assign unused_block_exponent = ^core_out_block_exponent;

endmodule
