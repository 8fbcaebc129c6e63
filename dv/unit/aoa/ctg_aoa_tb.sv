// Testbench top for ctg_aoa, with the structured ports unpacked.
module ctg_aoa_tb
  import ctg_pkg::*;
  import ctg_aoa_pkg::*;
#(
    parameter int unsigned MACS = LANES,
    parameter int unsigned MANTISSA_QUEUE_DEPTH = BEAT_QUEUE_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // SETTINGS
    input logic [      SLOT_W-1:0] cfg_num_slots,
    input logic [             3:0] cfg_log2_chirps,
    input logic                    cfg_aoa_enable,
    input logic [             4:0] cfg_beam_shift,
    input logic [             9:0] cfg_az_count,
    input logic [             9:0] cfg_el_count,
    input logic                    frame_buffer,

    // SEQUENCING
    input  logic seq_aoa_start,
    input  logic seq_be_abort,
    output logic aoa_seq_done,
    output logic aoa_seq_idle,
    output logic aoa_seq_busy,

    // TABLES
    input  logic                    table_req,
    input  logic                    table_write,
    input  logic [AOA_SELECT_W-1:0] table_select,
    input  logic [ AOA_INDEX_W-1:0] table_index,
    input  logic [  AOA_WORD_W-1:0] table_wdata,
    output logic                    table_rvalid,
    output logic [  AOA_WORD_W-1:0] table_rdata,

    // LIST
    input  logic [LIST_COUNT_W-1:0] list_count,
    output logic                    list_rd_valid,
    output logic [LIST_INDEX_W-1:0] list_rd_index,
    input  logic                    entry_valid,
    input  logic [   MAP_ROW_W-1:0] entry_row,
    input  logic [      DBIN_W-1:0] entry_dbin,

    // CUBE READS
    output logic                       req_valid,
    input  logic                       req_ready,
    output logic                       req_buffer,
    output logic                       req_exponent_plane,
    output logic [         PAIR_W-1:0] req_pair,
    output logic [         SLOT_W-1:0] req_slot,
    output logic [         LOOP_W-1:0] req_loop,
    output logic                       req_half,
    output logic [SEGMENT_BEATS_W-1:0] req_beats,
    input  logic                       beat_valid,
    input  logic                       beat_last,
    input  logic                       beat_error,
    input  logic [     AXI_DATA_W-1:0] beat_data,

    // ANGLE FIELDS
    input  logic                    angle_rd_valid,
    input  logic [LIST_INDEX_W-1:0] angle_rd_index,
    output logic                    angle_valid,
    output logic [            15:0] angle_azimuth,
    output logic [            15:0] angle_elevation,
    output logic [            31:0] angle_peak_power,
    output logic [            23:0] angle_az_left,
    output logic [            23:0] angle_az_right,
    output logic [            23:0] angle_el_down,
    output logic [            23:0] angle_el_up,

    // CONSTANTS
    output logic [             7:0] beat_queue_depth,
    output logic [             7:0] exponent_queue_depth,
    output logic [             7:0] receivers
);

  ctg_be_cfg_t       cfg;
  ctg_be_frame_t     frame;
  ctg_detection_t    entry;
  ctg_cube_rd_req_t  req;
  ctg_cube_rd_beat_t beat;
  ctg_angle_t        angle;

  always_comb begin
    cfg                = '0;
    cfg.enable         = 1'b1;
    cfg.num_slots      = cfg_num_slots;
    cfg.log2_chirps    = cfg_log2_chirps;
    cfg.aoa.enable     = cfg_aoa_enable;
    cfg.aoa.beam_shift = cfg_beam_shift;
    cfg.aoa.az_count   = cfg_az_count;
    cfg.aoa.el_count   = cfg_el_count;
    frame              = '0;
    frame.buffer       = frame_buffer;
    entry              = '0;
    entry.row          = entry_row;
    entry.dbin         = entry_dbin;
    beat               = '{last: beat_last, error: beat_error, data: beat_data};
  end

  ctg_aoa #(
      .MACS(MACS),
      .MANTISSA_QUEUE_DEPTH(MANTISSA_QUEUE_DEPTH)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_be_cfg            (cfg),
      .seq_be_frame          (frame),
      .seq_aoa_start         (seq_aoa_start),
      .seq_be_abort          (seq_be_abort),
      .aoa_seq_done          (aoa_seq_done),
      .aoa_seq_idle          (aoa_seq_idle),
      .aoa_seq_busy          (aoa_seq_busy),
      .seq_aoa_table_req     (table_req),
      .seq_aoa_table_write   (table_write),
      .seq_aoa_table_select  (table_select),
      .seq_aoa_table_index   (table_index),
      .seq_aoa_table_wdata   (table_wdata),
      .aoa_seq_table_rvalid  (table_rvalid),
      .aoa_seq_table_rdata   (table_rdata),
      .cfar_out_count        (list_count),
      .aoa_cfar_rd_valid     (list_rd_valid),
      .aoa_cfar_rd_index     (list_rd_index),
      .cfar_out_rd_valid     (entry_valid),
      .cfar_out_rd_entry     (entry),
      .aoa_cube_rd_req_valid (req_valid),
      .aoa_cube_rd_req_ready (req_ready),
      .aoa_cube_rd_req       (req),
      .cube_aoa_rd_beat_valid(beat_valid),
      .cube_aoa_rd_beat      (beat),
      .out_aoa_rd_valid      (angle_rd_valid),
      .out_aoa_rd_index      (angle_rd_index),
      .aoa_out_rd_valid      (angle_valid),
      .aoa_out_rd_angle      (angle)
  );

  assign beat_queue_depth     = 8'(MANTISSA_QUEUE_DEPTH);
  assign exponent_queue_depth = 8'(EXPONENT_QUEUE_DEPTH);
  assign receivers            = 8'(MACS / 2);

  assign req_buffer         = req.buffer;
  assign req_exponent_plane = req.exponent_plane;
  assign req_pair           = req.pair;
  assign req_slot           = req.slot;
  assign req_loop           = req.loop;
  assign req_half           = req.half;
  assign req_beats          = req.beats;

  assign angle_azimuth    = angle.azimuth;
  assign angle_elevation  = angle.elevation;
  assign angle_peak_power = angle.peak_power;
  assign angle_az_left    = angle.power_az_left;
  assign angle_az_right   = angle.power_az_right;
  assign angle_el_down    = angle.power_el_down;
  assign angle_el_up      = angle.power_el_up;

endmodule
