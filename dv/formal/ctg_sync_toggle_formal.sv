// Proof harness of ctg_sync_toggle with two free clocks.
module ctg_sync_toggle_formal (
    input logic src_clk,
    input logic dst_clk,
    input logic release_reset,  // ends the common reset at a source-clock edge
    input logic src_pulse
);

  // Events are offered only once the previous one has come out, which keeps the spacing
  // of three destination cycles plus one source cycle that the synchronizer needs.

  localparam int unsigned COUNT_W = 3;

  logic               rst_n_q = 1'b0;
  logic               dst_pulse;
  logic               src_event;
  logic [COUNT_W-1:0] src_count_q;
  logic [COUNT_W-1:0] dst_count_q;
  logic [        2:0] dst_wait_q;
  logic               pending;

  always_ff @(posedge src_clk) begin
    rst_n_q <= rst_n_q || release_reset;
  end

  ctg_sync_toggle u_dut (
      .src_clk(src_clk),
      .src_rst_n(rst_n_q),
      .src_pulse(src_pulse),
      .dst_clk(dst_clk),
      .dst_rst_n(rst_n_q),
      .dst_pulse(dst_pulse)
  );

  // EVENT COUNTS
  assign src_event = src_pulse && rst_n_q;
  assign pending   = src_count_q != dst_count_q;

  always_comb begin
    if (pending) assume (!src_pulse);
  end

  always_ff @(posedge src_clk or negedge rst_n_q) begin
    if (!rst_n_q) begin
      src_count_q <= '0;
    end else if (src_event) begin
      src_count_q <= src_count_q + 1'b1;
    end
  end

  always_ff @(posedge dst_clk or negedge rst_n_q) begin
    if (!rst_n_q) begin
      dst_count_q <= '0;
    end else if (dst_pulse) begin
      dst_count_q <= dst_count_q + 1'b1;
    end
  end

  // Destination edges since the event was taken
  always_ff @(posedge dst_clk or negedge rst_n_q) begin
    if (!rst_n_q) begin
      dst_wait_q <= '0;
    end else if (!pending || dst_pulse) begin
      dst_wait_q <= '0;
    end else if (dst_wait_q != 3'd7) begin
      dst_wait_q <= dst_wait_q + 1'b1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n_q) begin
      a_no_invented_event : assert ((src_count_q - dst_count_q) <= COUNT_W'(1));
      a_event_within_bound : assert (!pending || dst_pulse || (dst_wait_q <= 3'd2));
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n_q) begin
      c_two_events : cover (dst_count_q == COUNT_W'(2));
    end
  end

endmodule
