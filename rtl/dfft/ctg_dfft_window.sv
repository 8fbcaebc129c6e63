// Doppler window table, two copies so the feed reads entries k and k + Nc/2 in one cycle.
module ctg_dfft_window
  import ctg_pkg::*;
  import ctg_dfft_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic seq_dfft_table_req,
    input logic seq_dfft_table_write,
    input logic [WINDOW_INDEX_W-1:0] seq_dfft_table_index,
    input logic [WINDOW_W-1:0] seq_dfft_table_wdata,
    output logic dfft_seq_table_rvalid,
    output logic [WINDOW_W-1:0] dfft_seq_table_rdata,
    input logic feed_window_valid,
    input logic [WINDOW_INDEX_W-1:0] feed_window_index_low,
    input logic [WINDOW_INDEX_W-1:0] feed_window_index_high,
    output logic [1:0][WINDOW_W-1:0] window_feed_data,  // 3 cycles on
    output logic table_collision  // for the bound checker
);

  logic                                    table_write;
  logic                                    table_read;
  logic [               2:0]               table_read_q;
  logic [               1:0][WINDOW_W-1:0] copy_data;
  logic [               1:0][WINDOW_W-1:0] window_q;
  logic [      WINDOW_W-1:0]               table_rdata_q;
  logic [WINDOW_INDEX_W-1:0]               low_address;

  assign table_write     = seq_dfft_table_req && seq_dfft_table_write;
  assign table_read      = seq_dfft_table_req && !seq_dfft_table_write;
  assign table_collision = table_read && feed_window_valid;
  assign low_address     = feed_window_valid ? feed_window_index_low : seq_dfft_table_index;

  // COPIES
  ctg_ram_1r1w #(
      .WIDTH       (WINDOW_W),
      .DEPTH       (LOOPS_MAX),
      .READ_LATENCY(2)
  ) u_low_copy (
      .clk    (clk),
      .wr_en  (table_write),
      .wr_addr(seq_dfft_table_index),
      .wr_data(seq_dfft_table_wdata),
      .rd_en  (feed_window_valid || table_read),
      .rd_addr(low_address),
      .rd_data(copy_data[0])
  );

  ctg_ram_1r1w #(
      .WIDTH       (WINDOW_W),
      .DEPTH       (LOOPS_MAX),
      .READ_LATENCY(2)
  ) u_high_copy (
      .clk    (clk),
      .wr_en  (table_write),
      .wr_addr(seq_dfft_table_index),
      .wr_data(seq_dfft_table_wdata),
      .rd_en  (feed_window_valid),
      .rd_addr(feed_window_index_high),
      .rd_data(copy_data[1])
  );

  // FEED READ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else begin
      window_q <= copy_data;
    end
  end

  assign window_feed_data = window_q;

  // TABLE READ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_read_q <= '0;
    end else begin
      table_read_q <= {table_read_q[1:0], table_read};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_rdata_q <= '0;
    end else if (table_read_q[1]) begin
      table_rdata_q <= copy_data[0];
    end
  end

  assign dfft_seq_table_rvalid = table_read_q[2];
  assign dfft_seq_table_rdata  = table_rdata_q;

endmodule
