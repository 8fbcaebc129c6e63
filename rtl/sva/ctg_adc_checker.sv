// Checker bound to ctg_adc.
module ctg_adc_checker
  import ctg_pkg::*;
#(
    parameter int unsigned LANES = NUM_RX
) (
    input logic                          adc_clk,
    input logic                          adc_rst_n,
    input logic                          tmg_adc_window,
    input ctg_decim_e                    tmg_adc_decim,
    input ctg_dc_mode_e                  tmg_adc_dc_mode,
    input logic         [      4:0]      tmg_adc_dc_shift,
    input logic                          window_s0,
    input logic         [LANES-1:0]      window_copy,
    input ctg_dc_mode_e [LANES-1:0]      mode_copy,
    input logic         [LANES-1:0][4:0] shift_copy,
    input logic                          direct_valid,
    input logic                          stage1_out_valid,
    input logic                          stage2_valid,
    input logic                          stage1_read_valid,
    input logic                          stage1_read_grant,
    input logic                          stage2_read_valid,
    input logic                          stage2_read_grant,
    input logic                          beat_valid_s2,
    input logic                          beat_first,
    input logic                          beat_last,
    input logic                          overflow_event,
    input logic                          core_up_sync,
    input logic                          fifo_wr_valid,
    input logic                          fifo_wr_ready,
    input logic                          fifo_wr_first,
    input logic                          fifo_wr_last,
    input logic                          beat_refused,
    input logic                          beat_offered,
    input logic                          chirp_skip,
    input logic         [      2:0]      lost_count,
    input logic                          lost_full,
    input logic                          close_owed,
    input logic                          tmg_adc_abort
);

  // The reset only disables the properties here and clears the reference counters.
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned TALLY_W = 16;
  localparam int unsigned LOST_MAX = 6;  // descriptors written and not yet opened

  logic                     window_prev_q;
  ctg_decim_e               decim_q;
  logic       [TALLY_W-1:0] window_count_q;
  logic       [TALLY_W-1:0] expected_q;
  logic       [TALLY_W-1:0] beat_count_q;
  logic       [TALLY_W-1:0] beat_count_next;
  logic                     chirp_open_q;

  // REFERENCE COUNTS
  // Beats per chirp are ceil(L / D) for a window of L cycles, so N for a whole window.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      window_prev_q  <= 1'b0;
      decim_q        <= DECIM_1;
      window_count_q <= '0;
      expected_q     <= '0;
    end else begin
      window_prev_q <= tmg_adc_window;
      if (tmg_adc_window) begin
        window_count_q <= window_prev_q ? window_count_q + 1'b1 : TALLY_W'(1);
        decim_q        <= tmg_adc_decim;
      end else if (window_prev_q) begin
        unique case (decim_q)
          DECIM_2: expected_q <= (window_count_q + TALLY_W'(1)) >> 1;
          DECIM_4: expected_q <= (window_count_q + TALLY_W'(3)) >> 2;
          default: expected_q <= window_count_q;
        endcase
      end
    end
  end

  assign beat_count_next = beat_first ? TALLY_W'(1) : beat_count_q + 1'b1;

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      beat_count_q <= '0;
      chirp_open_q <= 1'b0;
    end else if (beat_valid_s2) begin
      beat_count_q <= beat_count_next;
      chirp_open_q <= !beat_last;
    end
  end

  // PROPERTIES
  a_one_path :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) $countones(
      {direct_valid, stage1_out_valid, stage2_valid}
  ) <= 1)
  else $error("two decimation paths delivered in one cycle");

  // The stage 1 lines shift at the end of the request cycle and the stage 2 lines one cycle
  // later, so a later read would take shifted lines.
  a_stage1_read_at_once :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    stage1_read_valid |-> stage1_read_grant)
  else $error("stage 1 read not granted in its request cycle");

  a_stage2_read_in_two :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    stage2_read_valid && !stage2_read_grant |=> stage2_read_valid && stage2_read_grant)
  else $error("stage 2 read not granted within two cycles");

  a_first_opens :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    beat_valid_s2 |-> (beat_first != chirp_open_q))
  else $error("beat outside a chirp or first beat inside one");

  a_beats_per_chirp :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    beat_valid_s2 && beat_last |-> beat_count_next == expected_q)
  else $error("chirp closed with a wrong number of beats");

  // CROSSING GROUPS
  // A core reset closes the FIFO, and the reopened FIFO starts on a first beat. An abort cuts
  // the open group, whose start the core discards under the flush.
  logic write_open_q;

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      write_open_q <= 1'b0;
    end else if (!core_up_sync || tmg_adc_abort) begin
      write_open_q <= 1'b0;
    end else if (fifo_wr_valid && fifo_wr_ready) begin
      write_open_q <= !fifo_wr_last;
    end
  end

  a_write_waits_for_room :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) fifo_wr_valid |-> fifo_wr_ready)
  else $error("crossing write offered to a full FIFO");

  a_write_groups :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    fifo_wr_valid |-> (fifo_wr_first != write_open_q))
  else $error("crossing write outside a chirp group or first beat inside one");

  a_lost_count_room :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    beat_refused && beat_first |-> !lost_full)
  else $error("count of chirps owed a marker wraps");

  a_lost_count_bound :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) lost_count <= 3'(LOST_MAX))
  else $error("more chirps owed a marker than descriptors wait for their chirps");

  a_skipped_chirp_silent :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    beat_valid_s2 && chirp_skip |-> !beat_offered)
  else $error("a beat of a skipped chirp was offered to the crossing");

  // ABORT
  // From the stop nothing is written until a window opens again, and nothing owed survives.
  logic abort_cut_q;

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      abort_cut_q <= 1'b0;
    end else if (tmg_adc_abort) begin
      abort_cut_q <= 1'b1;
    end else if (tmg_adc_window && !window_prev_q) begin
      abort_cut_q <= 1'b0;
    end
  end

  a_abort_forgets_owed :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    tmg_adc_abort |=> (lost_count == '0) && !close_owed)
  else $error("closing beat or marker still owed after an abort");

  a_abort_cut_silent :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
    abort_cut_q |-> !fifo_wr_valid && !overflow_event)
  else $error("beat of an aborted run written or lost after the stop");

  // INPUT REGISTER
  // Every lane's copy of the window and the shared settings holds the port value of the
  // cycle before, as the framing copy does.
  logic               window_port_q;
  ctg_dc_mode_e       mode_port_q;
  logic         [4:0] shift_port_q;

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      window_port_q <= 1'b0;
      mode_port_q   <= DC_OFF;
      shift_port_q  <= '0;
    end else begin
      window_port_q <= tmg_adc_window;
      mode_port_q   <= tmg_adc_dc_mode;
      shift_port_q  <= tmg_adc_dc_shift;
    end
  end

  a_window_register :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) window_s0 == window_port_q)
  else $error("framing window copy differs from the port a cycle before");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_copy
    a_lane_copies :
    assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
      window_copy[lane] == window_port_q && mode_copy[lane] == mode_port_q
      && shift_copy[lane] == shift_port_q)
    else $error("lane copy of the window or the DC settings differs from the port a cycle before");
  end

  a_overflow_spacing :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) overflow_event |=> !overflow_event)
  else $error("overflow events too close for the toggle synchronizer");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ctg_adc ctg_adc_checker #(
    .LANES(LANES)
) u_adc_checker (
    .adc_clk(adc_clk),
    .adc_rst_n(adc_rst_n),
    .tmg_adc_window(tmg_adc_window),
    .tmg_adc_decim(tmg_adc_decim),
    .tmg_adc_dc_mode(tmg_adc_cfg.dc_mode),
    .tmg_adc_dc_shift(tmg_adc_cfg.dc_shift),
    .window_s0(window_s0),
    .window_copy(u_dc.window_copy),
    .mode_copy(u_dc.mode_copy),
    .shift_copy(u_dc.shift_copy),
    .direct_valid(direct_valid),
    .stage1_out_valid(stage1_out_valid),
    .stage2_valid(stage2_valid),
    .stage1_read_valid(stage1_read_valid),
    .stage1_read_grant(stage1_read_grant),
    .stage2_read_valid(stage2_read_valid),
    .stage2_read_grant(stage2_read_grant),
    .beat_valid_s2(beat_valid_s2),
    .beat_first(beat_s2.first),
    .beat_last(beat_s2.last),
    .overflow_event(overflow_event),
    .core_up_sync(core_up_sync),
    .fifo_wr_valid(fifo_wr_valid),
    .fifo_wr_ready(fifo_wr_ready),
    .fifo_wr_first(fifo_wr_beat.first),
    .fifo_wr_last(fifo_wr_beat.last),
    .beat_refused(beat_refused),
    .beat_offered(beat_offered),
    .chirp_skip(chirp_skip_q),
    .lost_count(lost_q),
    .lost_full(&lost_q),
    .close_owed(close_q),
    .tmg_adc_abort(tmg_adc_abort)
);
