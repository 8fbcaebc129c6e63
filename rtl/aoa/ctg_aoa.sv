// Angle unit: steering-vector beamforming of every detection in the list, in the AOA phase.
module ctg_aoa
  import ctg_pkg::*;
  import ctg_aoa_pkg::*;
#(
    // A layout run may build the unit smaller, and the shipped builds keep the defaults. A
    // build of fewer MACs serves receivers 0 to MACS / 2 - 1 of every slot.
    parameter int unsigned MACS = LANES,  // complex MACs, channels of one z row
    parameter int unsigned MANTISSA_QUEUE_DEPTH = BEAT_QUEUE_DEPTH  // mantissa beats in flight
) (
    input  logic                                 clk,
    // verilator lint_off SYNCASYNCNET
    // The bound checkers read the reset in disable iff, which lint counts as a data use.
    input  logic                                 rst_n,
    // verilator lint_on SYNCASYNCNET
    input  ctg_be_cfg_t                          seq_be_cfg,
    input  ctg_be_frame_t                        seq_be_frame,
    input  logic                                 seq_aoa_start,
    input  logic                                 seq_be_abort,
    output logic                                 aoa_seq_done,
    output logic                                 aoa_seq_idle,
    output logic                                 aoa_seq_busy,
    // TABLES 4 TO 7
    input  logic                                 seq_aoa_table_req,
    input  logic                                 seq_aoa_table_write,
    input  logic              [AOA_SELECT_W-1:0] seq_aoa_table_select,
    input  logic              [ AOA_INDEX_W-1:0] seq_aoa_table_index,
    input  logic              [  AOA_WORD_W-1:0] seq_aoa_table_wdata,
    output logic                                 aoa_seq_table_rvalid,
    output logic              [  AOA_WORD_W-1:0] aoa_seq_table_rdata,
    // LIST
    input  logic              [LIST_COUNT_W-1:0] cfar_out_count,
    output logic                                 aoa_cfar_rd_valid,
    output logic              [LIST_INDEX_W-1:0] aoa_cfar_rd_index,
    input  logic                                 cfar_out_rd_valid,
    input  ctg_detection_t                       cfar_out_rd_entry,
    // CUBE READS
    output logic                                 aoa_cube_rd_req_valid,
    input  logic                                 aoa_cube_rd_req_ready,
    output ctg_cube_rd_req_t                     aoa_cube_rd_req,
    input  logic                                 cube_aoa_rd_beat_valid,
    input  ctg_cube_rd_beat_t                    cube_aoa_rd_beat,
    // ANGLE FIELDS
    input  logic                                 out_aoa_rd_valid,
    input  logic              [LIST_INDEX_W-1:0] out_aoa_rd_index,
    output logic                                 aoa_out_rd_valid,
    output ctg_angle_t                           aoa_out_rd_angle
);

  localparam int unsigned RECEIVERS = MACS / 2;
  localparam int unsigned MANTISSA_W = 2 * RECEIVERS * MANT_W;

  if (MACS < 2 || MACS > LANES || (MACS & (MACS - 1)) != 0 || MANTISSA_QUEUE_DEPTH < 2
      || MANTISSA_QUEUE_DEPTH > BEAT_QUEUE_DEPTH) begin : g_bad_size
    $error("ctg_aoa: MACS or MANTISSA_QUEUE_DEPTH is out of range");
  end

  localparam int unsigned PARTS = 4;
  localparam int unsigned PART_FETCH = 0;
  localparam int unsigned PART_CORRECT = 1;
  localparam int unsigned PART_BEAM = 2;
  localparam int unsigned PART_PEAK = 3;

  // Settings of the frame
  ctg_aoa_cfg_t aoa_cfg;
  logic [LIST_COUNT_W-1:0] count_q;

  // Phase control
  logic running_q;
  logic halted_q;
  logic done_q;
  logic idle_q;
  logic stop;
  logic [PARTS-1:0] part_stop;
  logic begin_work;
  logic [LIST_COUNT_W-1:0] results_q;
  logic last_result;
  logic units_idle;

  // Between submodules
  logic fetch_slot_valid;
  logic [MANTISSA_W-1:0] fetch_slot_mantissas;
  logic [GEXP_W-1:0] fetch_slot_exponent;
  logic correct_slot_take;
  logic fetch_pending_valid;
  ctg_aoa_pending_t fetch_pending;
  logic correct_pending_take;
  logic correct_z_wr_en;
  logic [Z_ROW_ADDR_W-1:0] correct_z_wr_addr;
  ctg_aoa_complex_t [MACS-1:0] correct_z_wr_data;
  logic correct_beam_ready;
  logic [BANK_W-1:0] correct_beam_bank;
  logic [LIST_INDEX_W-1:0] correct_beam_index;
  logic beam_correct_release;
  logic [BANK_W-1:0] beam_correct_bank;
  logic beam_peak_valid;
  ctg_aoa_beam_t beam_peak;
  logic [1:0] beam_power_wr_en;
  logic [1:0][POWER_ROW_W-1:0] beam_power_wr_row;
  logic beam_power_wr_pair;
  logic peak_result_valid;
  logic [LIST_INDEX_W-1:0] peak_result_index;
  ctg_angle_t peak_result_angle;
  logic fetch_idle;
  logic correct_idle;
  logic beam_idle;
  logic peak_idle;

  // Tables
  logic table_steer_req;
  logic table_steer_write;
  ctg_aoa_steer_access_t [MACS-1:0] table_steer_lane;
  logic table_cal_req;
  logic table_cal_write;
  ctg_aoa_cal_access_t [RECEIVERS-1:0] table_cal_rx;
  ctg_aoa_step_access_t table_step;
  logic correct_table_rvalid;
  logic [AOA_WORD_W-1:0] correct_table_rdata;
  logic beam_table_rvalid;
  logic [AOA_WORD_W-1:0] beam_table_rdata;

  // Angle fields
  ctg_angle_t result_rdata;
  logic unused_settings;

  assign aoa_cfg = seq_be_cfg.aoa;

  // The Doppler and CFAR settings and the frame facts other than the buffer belong to other units.
  assign unused_settings = ^{seq_be_cfg, seq_be_frame};

  // STOP
  // The abort is registered once for the phase control and once per part, so the port loads
  // five flops. Every part stops a cycle after the sequencer raised it, in the same cycle as
  // the cube port, and the idle level follows from the parts' own state.
  logic abort_q;
  logic [PARTS-1:0] part_abort_q;

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= seq_be_abort;
    end
  end

  for (genvar k = 0; k < PARTS; k++) begin : g_part_abort
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        part_abort_q[k] <= 1'b0;
      end else begin
        part_abort_q[k] <= seq_be_abort;
      end
    end
  end

  // Work dropped by an abort stays dropped after the abort level falls, until the next start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q <= 1'b0;
    end else if (seq_aoa_start) begin
      halted_q <= 1'b0;
    end else if (abort_q) begin
      halted_q <= 1'b1;
    end
  end

  assign stop = abort_q || halted_q;
  assign part_stop = part_abort_q | {PARTS{halted_q}};

  // PHASE CONTROL
  // With ENABLE clear or an empty list the start is answered in the next cycle.
  assign begin_work = seq_aoa_start && aoa_cfg.enable && (cfar_out_count != '0);

  // SIZE COPIES
  // The sizes hold from the back end's start, long before AOA, so each part that forms
  // segment places takes its own registered copy.
  logic [PART_BEAM:0][SLOT_W-1:0] part_num_slots_q;
  logic [PART_CORRECT:0][3:0] part_log2_chirps_q;

  for (genvar k = 0; k <= PART_BEAM; k++) begin : g_part_slots
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        part_num_slots_q[k] <= '0;
      end else begin
        part_num_slots_q[k] <= seq_be_cfg.num_slots;
      end
    end
  end

  for (genvar k = 0; k <= PART_CORRECT; k++) begin : g_part_chirps
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        part_log2_chirps_q[k] <= '0;
      end else begin
        part_log2_chirps_q[k] <= seq_be_cfg.log2_chirps;
      end
    end
  end

  // The angle grid counts, once for the beamformer and once for the peak search
  logic [PART_PEAK:PART_BEAM][GRID_W-1:0] part_az_count_q;
  logic [PART_PEAK:PART_BEAM][GRID_W-1:0] part_el_count_q;

  for (genvar k = PART_BEAM; k <= PART_PEAK; k++) begin : g_part_grid
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        part_az_count_q[k] <= '0;
        part_el_count_q[k] <= '0;
      end else begin
        part_az_count_q[k] <= aoa_cfg.az_count;
        part_el_count_q[k] <= aoa_cfg.el_count;
      end
    end
  end

  // START COPIES
  // The fetch, the correction and the beamformer start from their own registered copy of the
  // start, a cycle after the phase control, so the start port, ENABLE and the list count do
  // not select the start values of several thousand flops. The settings and COUNT hold
  // through that cycle, and the parts are idle until they start.
  logic [PART_BEAM:0] part_start_q;  // the peak search has no start

  for (genvar k = 0; k <= PART_BEAM; k++) begin : g_part_start
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        part_start_q[k] <= 1'b0;
      end else begin
        part_start_q[k] <= begin_work;
      end
    end
  end

  // PHASE STATE
  assign last_result = peak_result_valid && (results_q + 1'b1 == count_q);
  assign units_idle  = fetch_idle && correct_idle && beam_idle && peak_idle;

  // COUNT loads only on a start with work. The fetch reads the list while its read index
  // differs from COUNT, and only its own start clears that index, so a start without work
  // must leave COUNT at the index the last phase reached. The result count clears in every
  // cycle outside the phase, so the start port does not select it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (begin_work) begin
      count_q <= cfar_out_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      results_q <= '0;
    end else if (!running_q) begin
      results_q <= '0;
    end else if (peak_result_valid && !stop) begin
      results_q <= results_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      done_q    <= 1'b0;
      idle_q    <= 1'b0;
    end else begin
      done_q <= 1'b0;
      idle_q <= !running_q && !seq_aoa_start && units_idle;
      if (seq_aoa_start) begin
        running_q <= begin_work;
        done_q    <= !begin_work;
      end else if (running_q) begin
        if (stop) begin
          running_q <= 1'b0;
        end else if (last_result) begin
          running_q <= 1'b0;
          done_q    <= 1'b1;
        end
      end
    end
  end

  assign aoa_seq_done = done_q;
  assign aoa_seq_idle = idle_q;
  assign aoa_seq_busy = running_q;

  // FETCH
  ctg_aoa_fetch #(
      .QUEUE_DEPTH(MANTISSA_QUEUE_DEPTH),
      .MANTISSA_W (MANTISSA_W)
  ) u_fetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .start                 (part_start_q[PART_FETCH]),
      .stop                  (part_stop[PART_FETCH]),
      .buffer                (seq_be_frame.buffer),
      .num_slots             (part_num_slots_q[PART_FETCH]),
      .log2_chirps           (part_log2_chirps_q[PART_FETCH]),
      .count                 (count_q),
      .aoa_cfar_rd_valid     (aoa_cfar_rd_valid),
      .aoa_cfar_rd_index     (aoa_cfar_rd_index),
      .cfar_aoa_rd_valid     (cfar_out_rd_valid),
      .cfar_aoa_rd_entry     (cfar_out_rd_entry),
      .aoa_cube_rd_req_valid (aoa_cube_rd_req_valid),
      .aoa_cube_rd_req_ready (aoa_cube_rd_req_ready),
      .aoa_cube_rd_req       (aoa_cube_rd_req),
      .cube_aoa_rd_beat_valid(cube_aoa_rd_beat_valid),
      .cube_aoa_rd_beat      (cube_aoa_rd_beat),
      .fetch_slot_valid      (fetch_slot_valid),
      .fetch_slot_mantissas  (fetch_slot_mantissas),
      .fetch_slot_exponent   (fetch_slot_exponent),
      .correct_slot_take     (correct_slot_take),
      .fetch_pending_valid   (fetch_pending_valid),
      .fetch_pending         (fetch_pending),
      .correct_pending_take  (correct_pending_take),
      .fetch_idle            (fetch_idle)
  );

  // TABLE PORT
  // Every access reaches its RAM two cycles after the port, reads and writes alike, so the
  // port order holds.
  ctg_aoa_table #(
      .MACS(MACS)
  ) u_table (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_aoa_table_req   (seq_aoa_table_req),
      .seq_aoa_table_write (seq_aoa_table_write),
      .seq_aoa_table_select(seq_aoa_table_select),
      .seq_aoa_table_index (seq_aoa_table_index),
      .seq_aoa_table_wdata (seq_aoa_table_wdata),
      .table_steer_req     (table_steer_req),
      .table_steer_write   (table_steer_write),
      .table_steer_lane    (table_steer_lane),
      .table_cal_req       (table_cal_req),
      .table_cal_write     (table_cal_write),
      .table_cal_rx        (table_cal_rx),
      .table_step          (table_step)
  );

  assign aoa_seq_table_rvalid = correct_table_rvalid || beam_table_rvalid;
  assign aoa_seq_table_rdata  = beam_table_rvalid ? beam_table_rdata : correct_table_rdata;

  // CORRECTION
  ctg_aoa_correct #(
      .RECEIVERS(RECEIVERS)
  ) u_correct (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start               (part_start_q[PART_CORRECT]),
      .stop                (part_stop[PART_CORRECT]),
      .num_slots           (part_num_slots_q[PART_CORRECT]),
      .log2_chirps         (part_log2_chirps_q[PART_CORRECT]),
      .table_cal_req       (table_cal_req),
      .table_cal_write     (table_cal_write),
      .table_cal_rx        (table_cal_rx),
      .table_step          (table_step),
      .table_rvalid        (correct_table_rvalid),
      .table_rdata         (correct_table_rdata),
      .fetch_slot_valid    (fetch_slot_valid),
      .fetch_slot_mantissas(fetch_slot_mantissas),
      .fetch_slot_exponent (fetch_slot_exponent),
      .correct_slot_take   (correct_slot_take),
      .fetch_pending_valid (fetch_pending_valid),
      .fetch_pending       (fetch_pending),
      .correct_pending_take(correct_pending_take),
      .correct_z_wr_en     (correct_z_wr_en),
      .correct_z_wr_addr   (correct_z_wr_addr),
      .correct_z_wr_data   (correct_z_wr_data),
      .correct_beam_ready  (correct_beam_ready),
      .correct_beam_bank   (correct_beam_bank),
      .correct_beam_index  (correct_beam_index),
      .beam_correct_release(beam_correct_release),
      .beam_correct_bank   (beam_correct_bank),
      .correct_idle        (correct_idle)
  );

  // BEAMFORMER
  ctg_aoa_beam #(
      .MACS(MACS)
  ) u_beam (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start               (part_start_q[PART_BEAM]),
      .stop                (part_stop[PART_BEAM]),
      .num_slots           (part_num_slots_q[PART_BEAM]),
      .az_count            (part_az_count_q[PART_BEAM]),
      .el_count            (part_el_count_q[PART_BEAM]),
      .beam_shift          (aoa_cfg.beam_shift),
      .table_req           (table_steer_req),
      .table_write         (table_steer_write),
      .table_lane          (table_steer_lane),
      .table_rvalid        (beam_table_rvalid),
      .table_rdata         (beam_table_rdata),
      .correct_z_wr_en     (correct_z_wr_en),
      .correct_z_wr_addr   (correct_z_wr_addr),
      .correct_z_wr_data   (correct_z_wr_data),
      .correct_beam_ready  (correct_beam_ready),
      .correct_beam_bank   (correct_beam_bank),
      .correct_beam_index  (correct_beam_index),
      .beam_correct_release(beam_correct_release),
      .beam_correct_bank   (beam_correct_bank),
      .beam_peak_valid     (beam_peak_valid),
      .beam_peak           (beam_peak),
      .beam_power_wr_en    (beam_power_wr_en),
      .beam_power_wr_row   (beam_power_wr_row),
      .beam_power_wr_pair  (beam_power_wr_pair),
      .beam_idle           (beam_idle)
  );

  // PEAK AND NEIGHBOURS
  ctg_aoa_peak u_peak (
      .clk               (clk),
      .rst_n             (rst_n),
      .stop              (part_stop[PART_PEAK]),
      .az_count          (part_az_count_q[PART_PEAK]),
      .el_count          (part_el_count_q[PART_PEAK]),
      .beam_peak_valid   (beam_peak_valid),
      .beam_peak         (beam_peak),
      .beam_power_wr_en  (beam_power_wr_en),
      .beam_power_wr_row (beam_power_wr_row),
      .beam_power_wr_pair(beam_power_wr_pair),
      .peak_result_valid (peak_result_valid),
      .peak_result_index (peak_result_index),
      .peak_result_angle (peak_result_angle),
      .peak_idle         (peak_idle)
  );

  // ANGLE FIELDS BY LIST POSITION
  // The read and its index are registered at the port and the fields leave straight from
  // the RAM output, so ctg_out_list still sees them two cycles after its read while its read
  // strobe loads two flops here.
  logic                    out_read_q;
  logic [LIST_INDEX_W-1:0] out_index_q;
  logic                    out_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_read_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      out_read_q  <= out_aoa_rd_valid;
      out_valid_q <= out_read_q;
    end
  end

  always_ff @(posedge clk) begin
    out_index_q <= out_aoa_rd_index;
  end

  ctg_ram_1r1w #(
      .WIDTH($bits(ctg_angle_t)),
      .DEPTH(LIST_DEPTH_MAX),
      .READ_LATENCY(1)
  ) u_results (
      .clk    (clk),
      .wr_en  (peak_result_valid && running_q && !part_stop[PART_PEAK]),
      .wr_addr(peak_result_index),
      .wr_data(peak_result_angle),
      .rd_en  (out_read_q),
      .rd_addr(out_index_q),
      .rd_data(result_rdata)
  );

  // A frame without angles reads zero, whatever an earlier frame left in the RAM.
  // Every 32-bit chunk of the fields gates with its own kept copy of the frame's ENABLE,
  // because one copy would drive all 160 gates.
  localparam int unsigned ANGLE_W = $bits(ctg_angle_t);
  localparam int unsigned CHUNK_W = 32;
  localparam int unsigned CHUNKS = (ANGLE_W + CHUNK_W - 1) / CHUNK_W;

  for (genvar c = 0; c < CHUNKS; c++) begin : g_angle_chunk
    localparam int unsigned LOW = c * CHUNK_W;
    localparam int unsigned BITS = (ANGLE_W - LOW < CHUNK_W) ? ANGLE_W - LOW : CHUNK_W;

    logic angles_copy_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        angles_copy_q <= 1'b0;
      end else if (seq_aoa_start) begin
        angles_copy_q <= aoa_cfg.enable;
      end
    end

    assign aoa_out_rd_angle[LOW+:BITS] = angles_copy_q ? result_rdata[LOW+:BITS] : '0;
  end

  assign aoa_out_rd_valid = out_valid_q;

endmodule
