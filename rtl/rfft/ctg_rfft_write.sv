// Input side of the range FFT: chirp buffer halves, sample writes and lane maxima.
module ctg_rfft_write
  import ctg_pkg::*;
  import ctg_rfft_pkg::*;
#(
    parameter  int unsigned LANES      = NUM_RX,
    parameter  int unsigned LOG2_N_MAX = LOG2_FFT_N_MAX,
    localparam int unsigned GROUPS     = LANES / 2,
    localparam int unsigned SEGMENTS   = hint_segments(LOG2_N_MAX)
) (
    input logic core_clk,
    input logic core_rst_n,
    input logic seq_fe_flush,
    input logic ifm_rfft_valid,
    output logic ifm_rfft_ready,
    input ctg_beat_t ifm_rfft_beat,
    input logic engine_write_release,  // a half was read
    input logic engine_write_release_half,
    output ctg_rfft_buffer_write_t [GROUPS-1:0] write_buffer_request,
    output ctg_beat_t write_buffer_beat,
    output logic [1:0][LANES-1:0][SEGMENTS-1:0][HINT_W-1:0] write_engine_hint,
    output logic write_engine_entry_valid,
    input logic write_engine_entry_ready,
    output ctg_rfft_entry_t write_engine_entry,
    output logic write_filling,
    output logic entry_overflow  // for the bound checker
);

  localparam int unsigned ENTRY_W = $bits(ctg_rfft_entry_t);
  localparam logic [BEAT_COUNT_W-1:0] COUNT_MAX = BEAT_COUNT_W'(FFT_N_MAX + 1);
  localparam int unsigned SEGMENT_W = width_of(SEGMENTS);

  typedef enum logic [1:0] {
    WRITE_IDLE    = 2'd0,
    WRITE_FILL    = 2'd1,
    WRITE_DISCARD = 2'd2
  } write_state_e;

  write_state_e state_q;
  write_state_e state_next;
  logic ready_q;
  logic [1:0] owned_q;
  logic [1:0] owned_next;
  logic [1:0] free_halves;
  logic [1:0] freeing;
  logic abandon;
  logic has_half_q;
  logic half_q;
  logic [BEAT_COUNT_W-1:0] count_q;

  logic beat_take;
  logic drop_now;
  logic start;
  logic start_half_free;
  logic start_half;
  logic fill_beat;
  logic write_beat;
  logic write_half;
  logic [SAMPLE_INDEX_W-1:0] write_index;
  logic complete;
  logic dropped_end;
  logic entry_push;
  logic entry_in_ready;
  ctg_rfft_entry_t entry_in;
  logic [$clog2(ENTRY_DEPTH+1)-1:0] entry_level;
  logic unused_entry_level;

  logic [1:0][LANES-1:0][SEGMENTS-1:0][HINT_W-1:0] hint_q;
  logic [SEGMENT_W-1:0] write_segment;

  // INPUT
  // Beats are never held back, because the ADC cannot be. Ready rises one cycle after reset.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign ifm_rfft_ready = ready_q;
  assign beat_take      = ifm_rfft_valid && ready_q;

  // CHIRP FRAMING
  // A chirp still open while the flush is high is dropped. A first beat inside an open
  // chirp means upstream dropped that chirp, so it is discarded without a report.
  assign drop_now       = (state_q == WRITE_FILL) && seq_fe_flush;
  assign start          = beat_take && ifm_rfft_beat.first;
  assign fill_beat      = beat_take && !ifm_rfft_beat.first && (state_q == WRITE_FILL) && !drop_now;

  // A half freed in this cycle can be taken by a first beat in the same cycle
  assign abandon        = has_half_q && (state_q == WRITE_FILL) && (drop_now || start);

  always_comb begin
    freeing = '0;
    if (engine_write_release) begin
      freeing[engine_write_release_half] = 1'b1;
    end
    if (abandon) begin
      freeing[half_q] = 1'b1;
    end
  end

  assign free_halves = ~owned_q | freeing;
  assign start_half_free = free_halves != 2'b00;
  assign start_half = !free_halves[0];

  assign complete = (start && ifm_rfft_beat.last) || (fill_beat && ifm_rfft_beat.last);
  assign dropped_end = beat_take && !ifm_rfft_beat.first && ifm_rfft_beat.last
      && ((state_q == WRITE_DISCARD) || drop_now);

  always_comb begin
    state_next = state_q;
    if (start) begin
      state_next = ifm_rfft_beat.last ? WRITE_IDLE : WRITE_FILL;
    end else if (dropped_end) begin
      state_next = WRITE_IDLE;
    end else if (drop_now) begin
      state_next = WRITE_DISCARD;
    end else if (fill_beat && ifm_rfft_beat.last) begin
      state_next = WRITE_IDLE;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q <= WRITE_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  // HALF OWNERSHIP
  // A half is owned from the first beat of its chirp until the engine has read it, or until
  // the chirp is dropped.
  always_comb begin
    owned_next = owned_q & ~freeing;
    if (start && start_half_free) begin
      owned_next[start_half] = 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      owned_q <= '0;
    end else begin
      owned_q <= owned_next;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      has_half_q <= 1'b0;
      half_q     <= 1'b0;
    end else if (start) begin
      has_half_q <= start_half_free;
      half_q     <= start_half;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      count_q <= '0;
    end else if (start) begin
      count_q <= BEAT_COUNT_W'(1);
    end else if (fill_beat && (count_q != COUNT_MAX)) begin
      count_q <= count_q + 1'b1;
    end
  end

  // SAMPLE WRITES
  assign write_half = start ? start_half : half_q;
  assign write_index = start ? '0 : count_q[SAMPLE_INDEX_W-1:0];
  assign write_beat  = (start && start_half_free)
      || (fill_beat && has_half_q && (count_q < BEAT_COUNT_W'(1 << LOG2_N_MAX)));

  // One copy of the address and enable per lane pair, each driving the macros of one RAM pair.
  // The keep stops synthesis from merging the copies back into one flop.
  for (genvar group = 0; group < GROUPS; group++) begin : g_request
    (* keep *)
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        write_buffer_request[group] <= '0;
      end else begin
        write_buffer_request[group].valid <= write_beat;
        if (write_beat) begin
          write_buffer_request[group].half  <= write_half;
          write_buffer_request[group].index <= write_index;
        end
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      write_buffer_beat <= '0;
    end else if (write_beat) begin
      write_buffer_beat <= ifm_rfft_beat;
    end
  end

  // LANE MAXIMA
  always_comb begin
    write_segment = '0;
    for (int unsigned segment = 1; segment < SEGMENTS; segment++) begin
      if (write_index >= SAMPLE_INDEX_W'(1 << (LOG2_FFT_MIN + segment - 1))) begin
        write_segment = segment[SEGMENT_W-1:0];
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_hint
    logic [HINT_W-1:0] beat_magnitude;

    logic [HINT_W-1:0] i_magnitude;
    logic [HINT_W-1:0] q_magnitude;

    assign i_magnitude    = sample_magnitude(ifm_rfft_beat.i[lane]);
    assign q_magnitude    = sample_magnitude(ifm_rfft_beat.q[lane]);
    assign beat_magnitude = i_magnitude | q_magnitude;

    for (genvar half = 0; half < 2; half++) begin : g_half
      for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment
        always_ff @(posedge core_clk or negedge core_rst_n) begin
          if (!core_rst_n) begin
            hint_q[half][lane][segment] <= '0;
          end else if (write_beat && (write_half == 1'(half))) begin
            if (start) begin
              hint_q[half][lane][segment] <= (segment == 0) ? beat_magnitude : '0;
            end else if (write_segment == segment) begin
              hint_q[half][lane][segment] <= hint_q[half][lane][segment] | beat_magnitude;
            end
          end
        end
      end
    end
  end

  assign write_engine_hint = hint_q;

  // ENTRIES
  assign entry_push        = complete || dropped_end;

  always_comb begin
    entry_in = '0;
    entry_in.dropped = dropped_end;
    entry_in.has_half = start ? start_half_free : has_half_q;
    entry_in.half = start ? start_half : half_q;
    entry_in.count = start ? BEAT_COUNT_W'(1) : ((count_q == COUNT_MAX) ? count_q : count_q + 1'b1);
  end

  ctg_fifo_sync #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRY_DEPTH)
  ) u_entry_fifo (
      .clk      (core_clk),
      .rst_n    (core_rst_n),
      .clear    (1'b0),
      .in_valid (entry_push),
      .in_ready (entry_in_ready),
      .in_data  (entry_in),
      .out_valid(write_engine_entry_valid),
      .out_ready(write_engine_entry_ready),
      .out_data (write_engine_entry),
      .level    (entry_level)
  );

  assign unused_entry_level = ^entry_level;
  assign entry_overflow     = entry_push && !entry_in_ready;
  assign write_filling      = state_q == WRITE_FILL;

endmodule
