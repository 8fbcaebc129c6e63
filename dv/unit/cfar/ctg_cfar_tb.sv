// Testbench top for ctg_cfar and the list writer, with the structured ports unpacked.
module ctg_cfar_tb
  import ctg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SETTINGS AND FRAME FACTS
    input logic [     SLOT_W-1:0] cfg_num_slots,
    input logic [            3:0] cfg_log2_chirps,
    input logic [      BIN_W-1:0] cfg_first_bin,
    input logic [    COUNT_W-1:0] cfg_bin_count,
    input logic [            1:0] cfg_range_mode,
    input logic [            2:0] cfg_doppler_mode,
    input logic [ CFAR_WIN_W-1:0] cfg_range_guard,
    input logic [ CFAR_WIN_W-1:0] cfg_range_train,
    input logic [ CFAR_WIN_W-1:0] cfg_doppler_guard,
    input logic [ CFAR_WIN_W-1:0] cfg_doppler_train,
    input logic [            5:0] cfg_os_rank,
    input logic [CFAR_SCALE_W-1:0] cfg_range_scale,
    input logic [CFAR_SCALE_W-1:0] cfg_doppler_scale,
    input logic [LIST_COUNT_W-1:0] cfg_list_depth,
    input logic [ AXI_ADDR_W-1:0] cfg_list_base,
    input logic                   cfg_aoa_enable,
    input logic [    FRAME_W-1:0] frame_number,
    input logic [     TIME_W-1:0] frame_timestamp,
    input logic [      GEN_W-1:0] frame_generation,
    input logic                   frame_bad,
    input logic                   frame_chirp_overrun,
    input logic                   frame_frame_overrun,

    // SEQUENCING
    input  logic seq_cfar_start,
    input  logic seq_out_start,
    input  logic seq_be_abort,
    output logic cfar_seq_done,
    output logic cfar_seq_busy,
    output logic cfar_seq_idle,
    output logic out_seq_done,
    output logic out_seq_idle,

    // TABLE 3
    input  logic        table_req,
    input  logic        table_write,
    input  logic [ 4:0] table_index,
    input  logic [15:0] table_wdata,
    output logic        table_rvalid,
    output logic [15:0] table_rdata,

    // RD CELLS
    input  logic                 cell_valid,
    output logic                 cell_ready,
    input  logic [     RD_W-1:0] cell_power,
    input  logic [MAP_ROW_W-1:0] cell_row,
    input  logic [   DBIN_W-1:0] cell_dbin,
    input  logic                 cell_row_first,
    input  logic                 cell_row_last,
    input  logic                 cell_map_last,

    // LIST
    output logic [LIST_COUNT_W-1:0] list_count,
    output logic [ OVERWRITE_W-1:0] list_overwrites,
    input  logic                    probe_rd_valid,   // testbench reads, writer idle
    input  logic [LIST_INDEX_W-1:0] probe_rd_index,
    output logic                    entry_valid,
    output logic [MAP_ROW_W-1:0]    entry_row,
    output logic [   DBIN_W-1:0]    entry_dbin,
    output logic [     RD_W-1:0]    entry_power,
    output logic [CFAR_EST_W-1:0]   entry_estimate,
    output logic                    entry_lead_dropped,
    output logic                    entry_lag_dropped,

    // ANGLE FIELDS
    output logic                    angle_rd_valid,
    output logic [LIST_INDEX_W-1:0] angle_rd_index,
    input  logic                    angle_valid,
    input  logic [159:0]            angle_fields,

    // LIST WRITES
    output logic                  aw_valid,
    input  logic                  aw_ready,
    output logic [AXI_ADDR_W-1:0] aw_addr,
    output logic [           2:0] aw_len,
    output logic                  w_valid,
    input  logic                  w_ready,
    output logic [AXI_DATA_W-1:0] w_data,
    output logic                  w_last,
    input  logic [           3:0] write_idle
);

  ctg_be_cfg_t       cfg;
  ctg_be_frame_t     frame;
  ctg_rd_cell_t      rd_cell;
  ctg_detection_t    entry;
  ctg_cube_list_aw_t aw;
  ctg_cube_list_w_t  w;
  logic              writer_rd_valid;
  logic [LIST_INDEX_W-1:0] writer_rd_index;

  always_comb begin
    cfg               = '0;
    cfg.enable        = 1'b1;
    cfg.num_slots     = cfg_num_slots;
    cfg.log2_chirps   = cfg_log2_chirps;
    cfg.first_bin     = cfg_first_bin;
    cfg.bin_count     = cfg_bin_count;
    cfg.range_mode    = ctg_range_mode_e'(cfg_range_mode);
    cfg.doppler_mode  = ctg_doppler_mode_e'(cfg_doppler_mode);
    cfg.range_guard   = cfg_range_guard;
    cfg.range_train   = cfg_range_train;
    cfg.doppler_guard = cfg_doppler_guard;
    cfg.doppler_train = cfg_doppler_train;
    cfg.os_rank       = cfg_os_rank;
    cfg.range_scale   = cfg_range_scale;
    cfg.doppler_scale = cfg_doppler_scale;
    cfg.list_depth    = cfg_list_depth;
    cfg.list_base     = cfg_list_base;
    cfg.aoa.enable    = cfg_aoa_enable;
    frame             = '0;
    frame.frame       = frame_number;
    frame.timestamp   = frame_timestamp;
    frame.generation  = frame_generation;
    frame.bad         = frame_bad;
    frame.chirp_overrun = frame_chirp_overrun;
    frame.frame_overrun = frame_frame_overrun;
    rd_cell.power        = cell_power;
    rd_cell.row          = cell_row;
    rd_cell.dbin         = cell_dbin;
    rd_cell.row_first    = cell_row_first;
    rd_cell.row_last     = cell_row_last;
    rd_cell.map_last     = cell_map_last;
  end

  ctg_cfar u_cfar (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_be_cfg           (cfg),
      .seq_cfar_start       (seq_cfar_start),
      .seq_be_abort         (seq_be_abort),
      .cfar_seq_done        (cfar_seq_done),
      .cfar_seq_busy        (cfar_seq_busy),
      .cfar_seq_idle        (cfar_seq_idle),
      .seq_cfar_table_req   (table_req),
      .seq_cfar_table_write (table_write),
      .seq_cfar_table_index (table_index),
      .seq_cfar_table_wdata (table_wdata),
      .cfar_seq_table_rvalid(table_rvalid),
      .cfar_seq_table_rdata (table_rdata),
      .dfft_cfar_cell_valid (cell_valid),
      .dfft_cfar_cell_ready (cell_ready),
      .dfft_cfar_cell       (rd_cell),
      .cfar_out_count       (list_count),
      .cfar_out_overwrites  (list_overwrites),
      .out_cfar_rd_valid    (writer_rd_valid || probe_rd_valid),
      .out_cfar_rd_index    (probe_rd_valid ? probe_rd_index : writer_rd_index),
      .cfar_out_rd_valid    (entry_valid),
      .cfar_out_rd_entry    (entry)
  );

  ctg_out_list u_list (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_be_cfg            (cfg),
      .seq_be_frame          (frame),
      .seq_out_start         (seq_out_start),
      .seq_be_abort          (seq_be_abort),
      .out_seq_done          (out_seq_done),
      .out_seq_idle          (out_seq_idle),
      .cfar_out_count        (list_count),
      .cfar_out_overwrites   (list_overwrites),
      .out_cfar_rd_valid     (writer_rd_valid),
      .out_cfar_rd_index     (writer_rd_index),
      .cfar_out_rd_valid     (entry_valid && !out_seq_idle),
      .cfar_out_rd_entry     (entry),
      .out_aoa_rd_valid      (angle_rd_valid),
      .out_aoa_rd_index      (angle_rd_index),
      .aoa_out_rd_valid      (angle_valid),
      .aoa_out_rd_angle      (angle_fields),
      .out_cube_list_aw_valid(aw_valid),
      .out_cube_list_aw_ready(aw_ready),
      .out_cube_list_aw      (aw),
      .out_cube_list_w_valid (w_valid),
      .out_cube_list_w_ready (w_ready),
      .out_cube_list_w       (w),
      .cube_seq_write_idle   (write_idle)
  );

  assign entry_row          = entry.row;
  assign entry_dbin         = entry.dbin;
  assign entry_power        = entry.power;
  assign entry_estimate     = entry.estimate;
  assign entry_lead_dropped = entry.lead_dropped;
  assign entry_lag_dropped  = entry.lag_dropped;
  assign aw_addr            = aw.addr;
  assign aw_len             = aw.len;
  assign w_data             = w.data;
  assign w_last             = w.last;

endmodule
