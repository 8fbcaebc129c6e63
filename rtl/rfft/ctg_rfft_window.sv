// Window table, two copies so the transform reads entries n and n + N/2 in one cycle.
module ctg_rfft_window
  import ctg_pkg::*;
  import ctg_rfft_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,
    input logic seq_rfft_table_req,
    input logic seq_rfft_table_write,
    input logic [SAMPLE_INDEX_W-1:0] seq_rfft_table_index,
    input logic [WINDOW_W-1:0] seq_rfft_table_wdata,
    output logic rfft_seq_table_rvalid,
    output logic [WINDOW_W-1:0] rfft_seq_table_rdata,
    input logic engine_window_valid,
    input logic [SAMPLE_INDEX_W-1:0] engine_window_index_low,
    input logic [SAMPLE_INDEX_W-1:0] engine_window_index_high,
    output logic [1:0][WINDOW_W-1:0] window_engine_data,  // 3 cycles on
    output logic table_collision  // for the bound checker
);

  logic                                    table_write;
  logic                                    table_read;
  logic [               2:0]               table_read_q;
  logic [               1:0][WINDOW_W-1:0] copy_data;
  logic [               1:0][WINDOW_W-1:0] window_q;
  logic [      WINDOW_W-1:0]               table_rdata_q;
  logic [SAMPLE_INDEX_W-1:0]               low_address;

  assign table_write     = seq_rfft_table_req && seq_rfft_table_write;
  assign table_read      = seq_rfft_table_req && !seq_rfft_table_write;
  assign table_collision = table_read && engine_window_valid;
  assign low_address     = engine_window_valid ? engine_window_index_low : seq_rfft_table_index;

  // COPIES
  ctg_ram_1r1w #(
      .WIDTH       (WINDOW_W),
      .DEPTH       (FFT_N_MAX),
      .READ_LATENCY(2)
  ) u_low_copy (
      .clk    (core_clk),
      .wr_en  (table_write),
      .wr_addr(seq_rfft_table_index),
      .wr_data(seq_rfft_table_wdata),
      .rd_en  (engine_window_valid || table_read),
      .rd_addr(low_address),
      .rd_data(copy_data[0])
  );

  ctg_ram_1r1w #(
      .WIDTH       (WINDOW_W),
      .DEPTH       (FFT_N_MAX),
      .READ_LATENCY(2)
  ) u_high_copy (
      .clk    (core_clk),
      .wr_en  (table_write),
      .wr_addr(seq_rfft_table_index),
      .wr_data(seq_rfft_table_wdata),
      .rd_en  (engine_window_valid),
      .rd_addr(engine_window_index_high),
      .rd_data(copy_data[1])
  );

  // ENGINE READ
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      window_q <= '0;
    end else begin
      window_q <= copy_data;
    end
  end

  assign window_engine_data = window_q;

  // TABLE READ
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      table_read_q <= '0;
    end else begin
      table_read_q <= {table_read_q[1:0], table_read};
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      table_rdata_q <= '0;
    end else if (table_read_q[1]) begin
      table_rdata_q <= copy_data[0];
    end
  end

  assign rfft_seq_table_rvalid = table_read_q[2];
  assign rfft_seq_table_rdata  = table_rdata_q;

endmodule
