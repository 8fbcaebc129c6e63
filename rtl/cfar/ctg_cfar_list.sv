// M-deep circular detection list, overwriting its oldest entry once full, with the read port.
module ctg_cfar_list
  import ctg_pkg::*;
  import ctg_cfar_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,               // a frame starts
    input  logic           [LIST_COUNT_W-1:0] depth,               // M, stable while the frame runs
    input  logic                              write_valid,
    input  ctg_detection_t                    write_entry,
    input  logic                              reads_open,
    input  logic                              out_cfar_rd_valid,
    input  logic           [LIST_INDEX_W-1:0] out_cfar_rd_index,
    output logic                              cfar_out_rd_valid,
    output ctg_detection_t                    cfar_out_rd_entry,
    output logic           [LIST_COUNT_W-1:0] cfar_out_count,
    output logic           [ OVERWRITE_W-1:0] cfar_out_overwrites
);

  logic        [LIST_COUNT_W-1:0] count_q;
  logic        [LIST_INDEX_W-1:0] write_index_q;
  logic        [ OVERWRITE_W-1:0] overwrites_q;
  logic        [LIST_COUNT_W-1:0] last_index;
  logic        [LIST_INDEX_W-1:0] next_write_index;
  logic                           full;
  logic        [LIST_INDEX_W-1:0] oldest_q;
  logic signed [  LIST_COUNT_W:0] oldest_less_depth_q;  // oldest - M
  logic        [LIST_INDEX_W-1:0] plain_index;
  logic signed [  LIST_COUNT_W:0] wrapped_index;
  logic        [LIST_INDEX_W-1:0] read_address;
  logic                           read_q;
  logic        [LIST_INDEX_W-1:0] read_index_q;
  logic                           entry_valid_q;

  assign last_index = depth - 1'b1;
  assign full = count_q == depth;
  assign next_write_index = (LIST_COUNT_W'(write_index_q) == last_index) ? '0 : write_index_q + 1'b1;

  // WRITE SIDE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q       <= '0;
      write_index_q <= '0;
      overwrites_q  <= '0;
    end else if (clear) begin
      count_q       <= '0;
      write_index_q <= '0;
      overwrites_q  <= '0;
    end else if (write_valid) begin
      write_index_q <= next_write_index;
      if (full) begin
        overwrites_q <= overwrites_q + 1'b1;
      end else begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // The oldest entry is slot 0 until the list wraps, then the next slot to be written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_q            <= '0;
      oldest_less_depth_q <= '0;
    end else if (clear) begin
      oldest_q            <= '0;
      oldest_less_depth_q <= -$signed({1'b0, depth});
    end else if (write_valid) begin
      if (full || count_q == last_index) begin
        oldest_q            <= next_write_index;
        oldest_less_depth_q <= $signed({2'b00, next_write_index}) - $signed({1'b0, depth});
      end
    end
  end

  // READ PORT
  // The read and its position are registered at the port, and the entry leaves straight
  // from the RAM output, so an entry still comes two cycles after its read. Position n is
  // slot oldest + n, less M past the end, and both sums are formed side by side.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q        <= 1'b0;
      entry_valid_q <= 1'b0;
    end else begin
      read_q        <= out_cfar_rd_valid && reads_open;
      entry_valid_q <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    read_index_q <= out_cfar_rd_index;
  end

  assign plain_index   = oldest_q + read_index_q;
  assign wrapped_index = oldest_less_depth_q + $signed({2'b00, read_index_q});
  assign read_address  = wrapped_index < 0 ? plain_index : LIST_INDEX_W'(wrapped_index);

  ctg_ram_1r1w #(
      .WIDTH       ($bits(ctg_detection_t)),
      .DEPTH       (LIST_DEPTH_MAX),
      .READ_LATENCY(1)
  ) u_entries (
      .clk    (clk),
      .wr_en  (write_valid),
      .wr_addr(write_index_q),
      .wr_data(write_entry),
      .rd_en  (read_q),
      .rd_addr(read_address),
      .rd_data(cfar_out_rd_entry)
  );

  assign cfar_out_rd_valid   = entry_valid_q;
  assign cfar_out_count      = count_q;
  assign cfar_out_overwrites = overwrites_q;

endmodule
