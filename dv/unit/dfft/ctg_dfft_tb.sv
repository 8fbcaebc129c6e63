// Testbench top for ctg_dfft that packs and unpacks the structured ports.
module ctg_dfft_tb
  import ctg_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [    SLOT_W-1:0] cfg_num_slots,
    input  logic [           3:0] cfg_log2_chirps,
    input  logic [   COUNT_W-1:0] cfg_bin_count,
    input  logic                  cfg_window_en,
    input  logic [           3:0] cfg_doppler_shift,
    input  logic [           4:0] cfg_nci_shift,
    input  logic                  frame_buffer,
    input  logic                  start,
    input  logic                  be_abort,
    output logic                  done,
    output logic                  idle,
    output logic                  busy,
    input  logic                  table_req,
    input  logic                  table_write,
    input  logic [           7:0] table_index,
    input  logic [          15:0] table_wdata,
    output logic                  table_rvalid,
    output logic [          15:0] table_rdata,
    output logic                  req_valid,
    input  logic                  req_ready,
    output logic                  req_buffer,
    output logic                  req_exponent_plane,
    output logic [    PAIR_W-1:0] req_pair,
    output logic [    SLOT_W-1:0] req_slot,
    output logic [    LOOP_W-1:0] req_loop,
    output logic                  req_half,
    output logic [           9:0] req_beats,
    input  logic                  beat_valid,
    input  logic                  beat_last,
    input  logic                  beat_error,
    input  logic [AXI_DATA_W-1:0] beat_data,
    output logic                  wb_valid,
    input  logic                  wb_ready,
    output logic                  wb_buffer,
    output logic [    PAIR_W-1:0] wb_pair,
    output logic [    SLOT_W-1:0] wb_slot,
    output logic [    LOOP_W-1:0] wb_loop,
    output logic [           7:0] wb_exponents,
    output logic [  RECORD_W-1:0] wb_data,
    output logic                  cell_valid,
    input  logic                  cell_ready,
    output logic [      RD_W-1:0] cell_power,
    output logic [ MAP_ROW_W-1:0] cell_row,
    output logic [    DBIN_W-1:0] cell_dbin,
    output logic                  cell_row_first,
    output logic                  cell_row_last,
    output logic                  cell_map_last,
    output logic                  feed_issue,
    output logic                  feed_wait_ring,
    output logic                  feed_wait_other
);

  ctg_be_cfg_t       cfg;
  ctg_be_frame_t     frame;
  ctg_cube_rd_req_t  request;
  ctg_cube_rd_beat_t beat;
  ctg_cube_wb_t      record;
  ctg_rd_cell_t      map_cell;

  always_comb begin
    cfg               = '0;
    cfg.enable        = 1'b1;
    cfg.num_slots     = cfg_num_slots;
    cfg.log2_chirps   = cfg_log2_chirps;
    cfg.bin_count     = cfg_bin_count;
    cfg.window_en     = cfg_window_en;
    cfg.doppler_shift = cfg_doppler_shift;
    cfg.nci_shift     = cfg_nci_shift;
    frame             = '0;
    frame.buffer      = frame_buffer;
    beat.last         = beat_last;
    beat.error        = beat_error;
    beat.data         = beat_data;
  end

  ctg_dfft u_dfft (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .seq_be_cfg             (cfg),
      .seq_be_frame           (frame),
      .seq_dfft_start         (start),
      .seq_be_abort           (be_abort),
      .dfft_seq_done          (done),
      .dfft_seq_idle          (idle),
      .dfft_seq_busy          (busy),
      .seq_dfft_table_req     (table_req),
      .seq_dfft_table_write   (table_write),
      .seq_dfft_table_index   (table_index),
      .seq_dfft_table_wdata   (table_wdata),
      .dfft_seq_table_rvalid  (table_rvalid),
      .dfft_seq_table_rdata   (table_rdata),
      .dfft_cube_rd_req_valid (req_valid),
      .dfft_cube_rd_req_ready (req_ready),
      .dfft_cube_rd_req       (request),
      .cube_dfft_rd_beat_valid(beat_valid),
      .cube_dfft_rd_beat      (beat),
      .dfft_cube_wb_valid     (wb_valid),
      .dfft_cube_wb_ready     (wb_ready),
      .dfft_cube_wb           (record),
      .dfft_cfar_cell_valid   (cell_valid),
      .dfft_cfar_cell_ready   (cell_ready),
      .dfft_cfar_cell         (map_cell)
  );

  assign req_buffer = request.buffer;
  assign req_exponent_plane = request.exponent_plane;
  assign req_pair = request.pair;
  assign req_slot = request.slot;
  assign req_loop = request.loop;
  assign req_half = request.half;
  assign req_beats = request.beats;
  assign wb_buffer = record.buffer;
  assign wb_pair = record.pair;
  assign wb_slot = record.slot;
  assign wb_loop = record.loop;
  assign wb_exponents = record.exponents;
  assign wb_data = record.data;
  assign cell_power = map_cell.power;
  assign cell_row = map_cell.row;
  assign cell_dbin = map_cell.dbin;
  assign cell_row_first = map_cell.row_first;
  assign cell_row_last = map_cell.row_last;
  assign cell_map_last = map_cell.map_last;

  // Feed waits at a segment start, read through the hierarchy for the throughput report
  assign feed_issue = u_dfft.u_feed.issue;
  assign feed_wait_ring     = u_dfft.u_feed.active_q && u_dfft.u_feed.segment_start &&
                              (u_dfft.u_feed.ready_q == '0);
  assign feed_wait_other    = u_dfft.u_feed.active_q && u_dfft.u_feed.segment_start &&
                              !u_dfft.u_feed.segment_go && !feed_wait_ring;

endmodule
