// Proof harness of ctg_fifo_async with two free clocks and a one-word scoreboard.
module ctg_fifo_async_formal #(
    parameter  int unsigned WIDTH      = 1,
    parameter  int unsigned LOG2_DEPTH = 2,
    localparam int unsigned DEPTH      = 1 << LOG2_DEPTH,
    localparam int unsigned COUNT_W    = LOG2_DEPTH + 2
) (
    input logic             wr_clk,
    input logic             rd_clk,
    input logic             release_reset,  // ends the common reset at a write-clock edge
    input logic             wr_valid,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_ready,
    input logic             track           // picks the word the scoreboard follows
);

  // The storage holds DEPTH words and the read register one more.
  //
  // Both resets start asserted and end together at a write-clock edge, which is an arbitrary
  // point of the read clock. Resets during traffic are left to simulation, because the FIFO
  // may drop the words of the cycles before a reset is seen.

  logic               rst_n_q = 1'b0;
  logic               wr_ready;
  logic               wr_overflow;
  logic               rd_valid;
  logic [  WIDTH-1:0] rd_data;
  logic               push;
  logic               pop;

  logic [COUNT_W-1:0] wr_count_q;
  logic [COUNT_W-1:0] rd_count_q;
  logic [COUNT_W-1:0] words;
  logic               track_set_q;
  logic               track_done_q;
  logic [COUNT_W-1:0] track_index_q;
  logic [  WIDTH-1:0] track_data_q;
  logic               track_held;
  logic               pop_q;
  logic               pop_before_q;

  always_ff @(posedge wr_clk) begin
    rst_n_q <= rst_n_q || release_reset;
  end

  ctg_fifo_async #(
      .WIDTH(WIDTH),
      .LOG2_DEPTH(LOG2_DEPTH)
  ) u_dut (
      .wr_clk(wr_clk),
      .wr_rst_n(rst_n_q),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data(wr_data),
      .wr_overflow(wr_overflow),
      .rd_clk(rd_clk),
      .rd_rst_n(rst_n_q),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data(rd_data)
  );

  assign push = wr_valid && wr_ready;
  assign pop  = rd_valid && rd_ready;

  // WORD COUNTS
  always_ff @(posedge wr_clk or negedge rst_n_q) begin
    if (!rst_n_q) begin
      wr_count_q <= '0;
    end else if (push) begin
      wr_count_q <= wr_count_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk or negedge rst_n_q) begin
    if (!rst_n_q) begin
      rd_count_q <= '0;
    end else if (pop) begin
      rd_count_q <= rd_count_q + 1'b1;
    end
  end

  assign words = wr_count_q - rd_count_q;

  // SCOREBOARD
  // The tracked word is named by its position, which the read side compares with its count.
  always_ff @(posedge wr_clk or negedge rst_n_q) begin
    if (!rst_n_q) begin
      track_set_q   <= 1'b0;
      track_index_q <= '0;
    end else if (push && track && !track_set_q) begin
      track_set_q   <= 1'b1;
      track_index_q <= wr_count_q;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (push && track && !track_set_q) begin
      track_data_q <= wr_data;
    end
  end

  always_ff @(posedge rd_clk or negedge rst_n_q) begin
    if (!rst_n_q) begin
      track_done_q <= 1'b0;
    end else if (pop && track_held && (rd_count_q == track_index_q)) begin
      track_done_q <= 1'b1;
    end
  end

  assign track_held = track_set_q && !track_done_q;

  // TAKES OF THE LAST TWO READ CYCLES
  always_ff @(posedge rd_clk or negedge rst_n_q) begin
    if (!rst_n_q) begin
      pop_q        <= 1'b0;
      pop_before_q <= 1'b0;
    end else begin
      pop_q        <= pop;
      pop_before_q <= pop_q;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n_q) begin
      a_order_kept : assert (!(rd_valid && track_held && (rd_count_q == track_index_q)) ||
                             (rd_data == track_data_q));
      a_tracked_inside : assert (!track_held || ((track_index_q - rd_count_q) < words));
      a_no_overflow : assert (words <= COUNT_W'(DEPTH + 1));
      a_no_underflow : assert (!rd_valid || (words != '0));
      a_overflow_flag : assert (wr_overflow == (wr_valid && !wr_ready));
      a_write_pointer : assert (u_dut.wr_bin_q == wr_count_q[LOG2_DEPTH:0]);
      a_load_only_empty : assert (!(u_dut.rd_load && u_dut.rd_out_valid_q));
      a_take_gap : assert (!(pop_q && rd_valid));
      a_read_pointer : assert (u_dut.rd_bin_q == rd_count_q[LOG2_DEPTH:0] + (LOG2_DEPTH + 1)'(u_dut.rd_out_valid_q));
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n_q) begin
      c_full : cover (words == COUNT_W'(DEPTH + 1) && !wr_ready);
      c_full_rate : cover (pop && pop_before_q && words > COUNT_W'(1));
      c_tracked_out : cover (track_done_q && (wr_count_q > COUNT_W'(DEPTH)));
    end
  end

endmodule
