// Proof harness of ctg_fifo_sync with a one-word scoreboard.
module ctg_fifo_sync_formal #(
    parameter  int unsigned WIDTH   = 4,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             track          // picks the word the scoreboard follows
);

  // A free choice of the tracked word makes the check hold for every word, so the order is
  // kept and no word is lost or duplicated.

  typedef enum logic [1:0] {
    TRACK_IDLE = 2'd0,
    TRACK_HELD = 2'd1,
    TRACK_DONE = 2'd2
  } track_state_e;

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [  LEVEL_W-1:0] level;

  logic               started_q = 1'b0;
  logic [LEVEL_W-1:0] model_level_q;
  track_state_e       track_state_q;
  logic [  WIDTH-1:0] track_data_q;
  logic [LEVEL_W-1:0] track_ahead_q;
  logic [        1:0] empty_wait_q;
  logic               push;
  logic               pop;
  logic               track_pop;

  ctg_fifo_sync #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .level(level)
  );

  // RESET IN THE FIRST CYCLE
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // REFERENCE
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;
  assign track_pop = (track_state_q == TRACK_HELD) && pop && (track_ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_level_q <= '0;
    end else if (clear) begin
      model_level_q <= '0;
    end else begin
      model_level_q <= model_level_q + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  // SCOREBOARD
  // A pop in a clear cycle still delivers its word, and the clear then drops the rest.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_state_q <= TRACK_IDLE;
      track_ahead_q <= '0;
    end else if (track_state_q == TRACK_IDLE) begin
      if (push && track) begin
        track_state_q <= TRACK_HELD;
        track_ahead_q <= model_level_q - LEVEL_W'(pop);
      end
    end else if (track_state_q == TRACK_HELD) begin
      if (track_pop) begin
        track_state_q <= TRACK_DONE;
      end else if (clear) begin
        track_state_q <= TRACK_IDLE;
      end else if (pop) begin
        track_ahead_q <= track_ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((track_state_q == TRACK_IDLE) && push && track) begin
      track_data_q <= in_data;
    end
  end

  // Cycles with words held and none offered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_wait_q <= '0;
    end else if (clear || out_valid || (model_level_q == '0)) begin
      empty_wait_q <= '0;
    end else if (empty_wait_q != 2'd3) begin
      empty_wait_q <= empty_wait_q + 1'b1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (started_q && rst_n) begin
      a_order_kept : assert (!track_pop || (out_data == track_data_q));
      a_tracked_inside : assert ((track_state_q != TRACK_HELD) || (track_ahead_q < model_level_q));
      a_level_tracks : assert (level == model_level_q);
      a_no_overflow : assert (!push || (model_level_q < LEVEL_W'(DEPTH)));
      a_no_underflow : assert (!out_valid || (model_level_q != '0));
      a_full_correct : assert (in_ready == (!clear && (model_level_q != LEVEL_W'(DEPTH))));
      a_output_within_bound : assert (empty_wait_q <= 2'd1);
    end
  end

  // REACHABILITY
  always_comb begin
    if (started_q && rst_n) begin
      c_full : cover (model_level_q == LEVEL_W'(DEPTH));
      c_tracked_out_last : cover (track_pop && (level == LEVEL_W'(DEPTH)));
    end
  end

endmodule
