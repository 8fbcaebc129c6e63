// Doppler unit with the corner turn, Doppler FFT, in-place write-back and noncoherent integration.
module ctg_dfft
  import ctg_pkg::*;
  import ctg_dfft_pkg::*;
#(
    // A layout run may shrink the core and the queues, and the shipped builds keep the
    // defaults. A core below LOG2_LOOPS_MAX serves runs up to its own size only.
    parameter int unsigned CORE_LOG2_MAX   = LOG2_LOOPS_MAX,  // largest Nc of the core
    parameter int unsigned WB_QUEUE_DEPTH  = 8,               // groups ahead of the encoder
    parameter int unsigned NCI_QUEUE_DEPTH = 8                // cells ahead of the map buffer
) (
    input  logic                                   clk,
    // verilator lint_off SYNCASYNCNET
    // The bound checkers read the reset in disable iff, which lint counts as a data use.
    input  logic                                   rst_n,
    // verilator lint_on SYNCASYNCNET
    input  ctg_be_cfg_t                            seq_be_cfg,
    input  ctg_be_frame_t                          seq_be_frame,
    input  logic                                   seq_dfft_start,
    input  logic                                   seq_be_abort,
    output logic                                   dfft_seq_done,
    output logic                                   dfft_seq_idle,
    output logic                                   dfft_seq_busy,
    input  logic                                   seq_dfft_table_req,
    input  logic                                   seq_dfft_table_write,
    input  logic              [WINDOW_INDEX_W-1:0] seq_dfft_table_index,
    input  logic              [      WINDOW_W-1:0] seq_dfft_table_wdata,
    output logic                                   dfft_seq_table_rvalid,
    output logic              [      WINDOW_W-1:0] dfft_seq_table_rdata,
    output logic                                   dfft_cube_rd_req_valid,
    input  logic                                   dfft_cube_rd_req_ready,
    output ctg_cube_rd_req_t                       dfft_cube_rd_req,
    input  logic                                   cube_dfft_rd_beat_valid,
    input  ctg_cube_rd_beat_t                      cube_dfft_rd_beat,
    output logic                                   dfft_cube_wb_valid,
    input  logic                                   dfft_cube_wb_ready,
    output ctg_cube_wb_t                           dfft_cube_wb,
    output logic                                   dfft_cfar_cell_valid,
    input  logic                                   dfft_cfar_cell_ready,
    output ctg_rd_cell_t                           dfft_cfar_cell
);

  // The write-back and map queues must be deeper than the three and four reads in flight.
  if (WB_QUEUE_DEPTH < 4 || NCI_QUEUE_DEPTH < 5 || CORE_LOG2_MAX < LOG2_LOOPS_MIN ||
      CORE_LOG2_MAX > LOG2_LOOPS_MAX) begin : g_bad_size
    $error("ctg_dfft: a queue depth or the core size is out of range");
  end

  // Settings of the frame
  logic [PAIR_W-1:0] last_pair;  // registered

  // Phase control
  logic running_q;
  logic writeback_seen_q;
  logic map_seen_q;
  logic done_q;
  logic idle_q;
  logic units_idle;
  logic [CORE_BLOCKS_W-1:0] core_blocks_q;
  logic core_block_in;
  logic core_block_out;
  logic scale_idle;
  logic halted_q;
  logic stop;

  // Between submodules
  logic fetch_feed_segment_ready;
  logic feed_fetch_slot_free;
  logic writeback_feed_slot_free;
  logic nci_feed_buffer_free;
  logic ring_wr_en;
  logic ring_wr_bank;
  logic ring_wr_half;
  logic [RING_ROW_W-1:0] ring_wr_row;
  logic [RING_WORD_W-1:0] ring_wr_data;
  logic hint_wr_en;
  logic [RING_SLOT_W-1:0] hint_wr_slot;
  logic [HINT_WORD_W-1:0] hint_wr_data;
  logic ring_rd_en;
  logic ring_rd_half;
  logic [1:0][1:0][RING_ROW_W-1:0] ring_rd_row;
  logic [1:0][1:0][RING_WORD_W-1:0] ring_rd_data;
  logic hint_rd_en;
  logic [RING_SLOT_W-1:0] hint_rd_slot;
  logic [HINT_WORD_W-1:0] hint_rd_data;
  logic feed_window_valid;
  logic [WINDOW_INDEX_W-1:0] feed_window_index_low;
  logic [WINDOW_INDEX_W-1:0] feed_window_index_high;
  logic [1:0][WINDOW_W-1:0] window_feed_data;
  logic table_collision;

  logic feed_core_valid;
  logic feed_core_first;
  logic [SAMPLE_W-2:0] feed_core_magnitude;
  ctg_fft_pkg::ctg_fft_sample_t [1:0] feed_core_data;
  logic core_scale_valid;
  logic core_first;
  logic core_last;
  logic [LOG2_SIZE_W-1:0] core_log2_size;
  ctg_fft_pkg::ctg_fft_word_t [1:0] core_scale_data;
  logic signed [ctg_fft_pkg::SUB_EXP_W-1:0] core_scale_exponent;
  logic signed [ctg_fft_pkg::BLOCK_EXP_W-1:0] core_block_exponent;

  logic scale_valid;
  logic [1:0][Z_W-1:0] scale_z;
  logic [LANE_W-1:0] scale_lane;
  logic scale_bin;
  logic [LOG2_LOOPS_MAX-2:0] scale_index;
  logic [STAGE_ROW_W-1:0] scale_stage_row;
  logic [NCI_BUFFER_W-1:0] scale_nci_buffer;
  logic scale_nci_first;
  logic scale_pair_end;
  logic scale_writeback_segment_done;

  logic fetch_idle;
  logic feed_idle;
  logic writeback_done;
  logic writeback_idle;
  logic nci_done;
  logic nci_idle;
  logic unused_core;
  logic unused_settings;

  // SETTINGS
  // The chirp count holds from the back end's start, a cycle before seq_dfft_start, so a
  // registered copy per part is settled when the parts start.
  localparam int unsigned SIZE_COPIES = 6;  // fetch, feed, core, scale, write-back, map

  logic [SIZE_COPIES-1:0][LOG2_SIZE_W-1:0] log2_chirps_q;
  logic [LOG2_SIZE_W-1:0] log2_chirps;  // the fetch's copy

  for (genvar copy = 0; copy < SIZE_COPIES; copy++) begin : g_size_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        log2_chirps_q[copy] <= '0;
      end else begin
        log2_chirps_q[copy] <= seq_be_cfg.log2_chirps;
      end
    end
  end

  assign log2_chirps = log2_chirps_q[0];

  // The slot count holds from the same start and is copied for the four parts that count
  // slots.
  localparam int unsigned SLOT_COPIES = 4;  // fetch, feed, scale, write-back

  logic [SLOT_COPIES-1:0][SLOT_W-1:0] num_slots_q;

  for (genvar copy = 0; copy < SLOT_COPIES; copy++) begin : g_slot_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        num_slots_q[copy] <= '0;
      end else begin
        num_slots_q[copy] <= seq_be_cfg.num_slots;
      end
    end
  end

  // The last pair index and the shifts and window flag, which reach the datapath widths of
  // their parts, are registered once from the same settings.
  logic       window_en_q;
  logic [3:0] doppler_shift_q;
  logic [4:0] nci_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pair       <= '0;
      window_en_q     <= 1'b0;
      doppler_shift_q <= '0;
      nci_shift_q     <= '0;
    end else begin
      last_pair       <= PAIR_W'(seq_be_cfg.bin_count[COUNT_W-1:1] - 1'b1);
      window_en_q     <= seq_be_cfg.window_en;
      doppler_shift_q <= seq_be_cfg.doppler_shift;
      nci_shift_q     <= seq_be_cfg.nci_shift;
    end
  end

  // The CFAR and list settings and the frame facts belong to other units.
  assign unused_settings = ^{seq_be_cfg, seq_be_frame};

  // STOP
  // The abort is registered once for the phase control and once per part, so the port loads
  // six flops. Every part stops a cycle after the sequencer raised it, in the same cycle as
  // the cube port, and the idle level follows from the parts' own state.
  logic abort_q;

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= seq_be_abort;
    end
  end

  // Work dropped by an abort stays dropped after the abort level falls, until the next start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q <= 1'b0;
    end else if (seq_dfft_start) begin
      halted_q <= 1'b0;
    end else if (abort_q) begin
      halted_q <= 1'b1;
    end
  end

  assign stop = abort_q || halted_q;

  // START COPIES
  // Each part starts from its own registered copy of the start, a cycle after the phase
  // control, so the start port does not select the start values of some 300 flops. The
  // settings hold through that cycle, and the parts are idle until they start. A part sees
  // its start with the abort raised, as it did when the start met the level left by an
  // aborted phase, so work counted before an abort is not taken up again in that cycle.
  localparam int unsigned PARTS = 5;
  localparam int unsigned PART_FETCH = 0;
  localparam int unsigned PART_FEED = 1;
  localparam int unsigned PART_SCALE = 2;
  localparam int unsigned PART_WRITEBACK = 3;
  localparam int unsigned PART_NCI = 4;

  logic [PARTS-1:0] part_start_q;
  logic [PARTS-1:0] part_abort_q;
  logic [PARTS-1:0] part_stop;

  for (genvar k = 0; k < PARTS; k++) begin : g_part_start
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        part_start_q[k] <= 1'b0;
        part_abort_q[k] <= 1'b0;
      end else begin
        part_start_q[k] <= seq_dfft_start;
        part_abort_q[k] <= seq_be_abort;
      end
    end

    assign part_stop[k] = part_abort_q[k] || halted_q || part_start_q[k];
  end

  // The scale follows the core's output and takes no abort.
  logic unused_scale_stop;

  assign unused_scale_stop = part_stop[PART_SCALE];

  // PHASE CONTROL
  // The phase ends when the last write-back record and the last map cell have been taken.
  // An abort ends it once nothing of the unit is in flight.
  assign units_idle = fetch_idle && feed_idle && (core_blocks_q == '0) && scale_idle &&
                      writeback_idle && nci_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q        <= 1'b0;
      writeback_seen_q <= 1'b0;
      map_seen_q       <= 1'b0;
      done_q           <= 1'b0;
      idle_q           <= 1'b0;
    end else begin
      done_q <= 1'b0;
      idle_q <= !running_q && !seq_dfft_start && units_idle;
      if (seq_dfft_start) begin
        running_q        <= 1'b1;
        writeback_seen_q <= 1'b0;
        map_seen_q       <= 1'b0;
      end else if (running_q) begin
        if (writeback_done) begin
          writeback_seen_q <= 1'b1;
        end
        if (nci_done) begin
          map_seen_q <= 1'b1;
        end
        if (stop) begin
          running_q <= !units_idle;
        end else if ((writeback_seen_q || writeback_done) && (map_seen_q || nci_done)) begin
          running_q <= 1'b0;
          done_q    <= 1'b1;
        end
      end
    end
  end

  assign dfft_seq_done = done_q;
  assign dfft_seq_idle = idle_q;
  assign dfft_seq_busy = running_q;

  // FETCH AND RING
  ctg_dfft_fetch u_fetch (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .start                   (part_start_q[PART_FETCH]),
      .abort                   (part_stop[PART_FETCH]),
      .buffer                  (seq_be_frame.buffer),
      .num_slots               (num_slots_q[0]),
      .log2_chirps             (log2_chirps),
      .last_pair               (last_pair),
      .dfft_cube_rd_req_valid  (dfft_cube_rd_req_valid),
      .dfft_cube_rd_req_ready  (dfft_cube_rd_req_ready),
      .dfft_cube_rd_req        (dfft_cube_rd_req),
      .cube_dfft_rd_beat_valid (cube_dfft_rd_beat_valid),
      .cube_dfft_rd_beat       (cube_dfft_rd_beat),
      .feed_fetch_slot_free    (feed_fetch_slot_free),
      .fetch_feed_segment_ready(fetch_feed_segment_ready),
      .ring_wr_en              (ring_wr_en),
      .ring_wr_bank            (ring_wr_bank),
      .ring_wr_half            (ring_wr_half),
      .ring_wr_row             (ring_wr_row),
      .ring_wr_data            (ring_wr_data),
      .hint_wr_en              (hint_wr_en),
      .hint_wr_slot            (hint_wr_slot),
      .hint_wr_data            (hint_wr_data),
      .fetch_idle              (fetch_idle)
  );

  ctg_dfft_ring u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .ring_wr_en  (ring_wr_en),
      .ring_wr_bank(ring_wr_bank),
      .ring_wr_half(ring_wr_half),
      .ring_wr_row (ring_wr_row),
      .ring_wr_data(ring_wr_data),
      .hint_wr_en  (hint_wr_en),
      .hint_wr_slot(hint_wr_slot),
      .hint_wr_data(hint_wr_data),
      .ring_rd_en  (ring_rd_en),
      .ring_rd_half(ring_rd_half),
      .ring_rd_row (ring_rd_row),
      .ring_rd_data(ring_rd_data),
      .hint_rd_en  (hint_rd_en),
      .hint_rd_slot(hint_rd_slot),
      .hint_rd_data(hint_rd_data)
  );

  // WINDOW TABLE
  // Table requests are registered at the port, so the request and write flags load one flop
  // each instead of the write stages and the read control of both copies. The payload flops
  // load in every cycle and are read only behind the registered request. Every access then
  // lands a cycle later, in the order ctg_seq issued it, and a read answers a cycle later.
  logic                      table_req_q;
  logic                      table_write_q;
  logic [WINDOW_INDEX_W-1:0] table_index_q;
  logic [      WINDOW_W-1:0] table_wdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_req_q   <= 1'b0;
      table_write_q <= 1'b0;
    end else begin
      table_req_q   <= seq_dfft_table_req;
      table_write_q <= seq_dfft_table_write;
    end
  end

  always_ff @(posedge clk) begin
    table_index_q <= seq_dfft_table_index;
    table_wdata_q <= seq_dfft_table_wdata;
  end

  ctg_window_table #(
      .DEPTH  (LOOPS_MAX),
      .WIDTH  (WINDOW_W),
      .INDEX_W(WINDOW_INDEX_W)
  ) u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .table_req      (table_req_q),
      .table_write    (table_write_q),
      .table_index    (table_index_q),
      .table_wdata    (table_wdata_q),
      .table_rvalid   (dfft_seq_table_rvalid),
      .table_rdata    (dfft_seq_table_rdata),
      .read_valid     (feed_window_valid),
      .read_index_low (feed_window_index_low),
      .read_index_high(feed_window_index_high),
      .read_data      (window_feed_data),
      .table_collision(table_collision)
  );

  // FEED
  ctg_dfft_feed u_feed (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .start                   (part_start_q[PART_FEED]),
      .abort                   (part_stop[PART_FEED]),
      .num_slots               (num_slots_q[1]),
      .log2_chirps             (log2_chirps_q[1]),
      .last_pair               (last_pair),
      .window_en               (window_en_q),
      .fetch_feed_segment_ready(fetch_feed_segment_ready),
      .feed_fetch_slot_free    (feed_fetch_slot_free),
      .writeback_feed_slot_free(writeback_feed_slot_free),
      .nci_feed_buffer_free    (nci_feed_buffer_free),
      .ring_rd_en              (ring_rd_en),
      .ring_rd_half            (ring_rd_half),
      .ring_rd_row             (ring_rd_row),
      .ring_rd_data            (ring_rd_data),
      .hint_rd_en              (hint_rd_en),
      .hint_rd_slot            (hint_rd_slot),
      .hint_rd_data            (hint_rd_data),
      .feed_window_valid       (feed_window_valid),
      .feed_window_index_low   (feed_window_index_low),
      .feed_window_index_high  (feed_window_index_high),
      .window_feed_data        (window_feed_data),
      .feed_core_valid         (feed_core_valid),
      .feed_core_first         (feed_core_first),
      .feed_core_magnitude     (feed_core_magnitude),
      .feed_core_data          (feed_core_data),
      .feed_idle               (feed_idle)
  );

  // FFT CORE
  ctg_fft_core #(
      .LOG2_MIN(LOG2_LOOPS_MIN),
      .LOG2_MAX(CORE_LOG2_MAX)
  ) u_core (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (feed_core_valid),
      .in_first          (feed_core_first),
      .in_log2_size      (log2_chirps_q[2]),
      .in_magnitude      (feed_core_magnitude),
      .in_data           (feed_core_data),
      .out_valid         (core_scale_valid),
      .out_first         (core_first),
      .out_last          (core_last),
      .out_log2_size     (core_log2_size),
      .out_data          (core_scale_data),
      .out_exponent      (core_scale_exponent),
      .out_block_exponent(core_block_exponent)
  );

  // The block exponent and the block flags are not needed, because the output side counts
  // pairs and every pair carries its own exponent.
  assign unused_core = ^{core_first, core_log2_size, core_block_exponent, table_collision};

  // Blocks in the core, so an aborted phase is idle only once the core is empty
  assign core_block_in = feed_core_valid && feed_core_first;
  assign core_block_out = core_scale_valid && core_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_blocks_q <= '0;
    end else if (core_block_in != core_block_out) begin
      core_blocks_q <= core_block_in ? core_blocks_q + 1'b1 : core_blocks_q - 1'b1;
    end
  end

  // DOPPLER SCALE
  ctg_dfft_scale u_scale (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .start                       (part_start_q[PART_SCALE]),
      .num_slots                   (num_slots_q[2]),
      .log2_chirps                 (log2_chirps_q[3]),
      .doppler_shift               (doppler_shift_q),
      .core_scale_valid            (core_scale_valid),
      .core_scale_data             (core_scale_data),
      .core_scale_exponent         (core_scale_exponent),
      .scale_valid                 (scale_valid),
      .scale_z                     (scale_z),
      .scale_lane                  (scale_lane),
      .scale_bin                   (scale_bin),
      .scale_index                 (scale_index),
      .scale_stage_row             (scale_stage_row),
      .scale_nci_buffer            (scale_nci_buffer),
      .scale_nci_first             (scale_nci_first),
      .scale_pair_end              (scale_pair_end),
      .scale_writeback_segment_done(scale_writeback_segment_done),
      .scale_idle                  (scale_idle)
  );

  // WRITE-BACK
  ctg_dfft_writeback #(
      .QUEUE_DEPTH(WB_QUEUE_DEPTH)
  ) u_writeback (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .start                       (part_start_q[PART_WRITEBACK]),
      .abort                       (part_stop[PART_WRITEBACK]),
      .buffer                      (seq_be_frame.buffer),
      .num_slots                   (num_slots_q[3]),
      .log2_chirps                 (log2_chirps_q[4]),
      .last_pair                   (last_pair),
      .scale_valid                 (scale_valid),
      .scale_z                     (scale_z),
      .scale_lane                  (scale_lane),
      .scale_stage_row             (scale_stage_row),
      .scale_writeback_segment_done(scale_writeback_segment_done),
      .writeback_feed_slot_free    (writeback_feed_slot_free),
      .dfft_cube_wb_valid          (dfft_cube_wb_valid),
      .dfft_cube_wb_ready          (dfft_cube_wb_ready),
      .dfft_cube_wb                (dfft_cube_wb),
      .writeback_done              (writeback_done),
      .writeback_idle              (writeback_idle)
  );

  // NONCOHERENT INTEGRATION
  ctg_dfft_nci #(
      .QUEUE_DEPTH(NCI_QUEUE_DEPTH)
  ) u_nci (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start               (part_start_q[PART_NCI]),
      .abort               (part_stop[PART_NCI]),
      .log2_chirps         (log2_chirps_q[5]),
      .last_pair           (last_pair),
      .nci_shift           (nci_shift_q),
      .scale_valid         (scale_valid),
      .scale_z             (scale_z),
      .scale_bin           (scale_bin),
      .scale_index         (scale_index),
      .scale_nci_buffer    (scale_nci_buffer),
      .scale_nci_first     (scale_nci_first),
      .scale_pair_end      (scale_pair_end),
      .nci_feed_buffer_free(nci_feed_buffer_free),
      .dfft_cfar_cell_valid(dfft_cfar_cell_valid),
      .dfft_cfar_cell_ready(dfft_cfar_cell_ready),
      .dfft_cfar_cell      (dfft_cfar_cell),
      .nci_done            (nci_done),
      .nci_idle            (nci_idle)
  );

endmodule
