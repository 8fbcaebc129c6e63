// ADC receiver: DC removal, halfband decimation, chirp tagging and the crossing to core_clk.
module ctg_adc
  import ctg_pkg::*;
#(
    parameter int unsigned LANES = NUM_RX  // fewer only for a reduced synthesis run
) (
    input  logic                                 adc_clk,
    /* verilator lint_off SYNCASYNCNET */
    // The crossing FIFO and the core reset synchronizer also sample both resets as data.
    input  logic                                 adc_rst_n,
    input  logic         [NUM_RX-1:0][ADC_W-1:0] adc_lane_i,
    input  logic         [NUM_RX-1:0][ADC_W-1:0] adc_lane_q,
    input  logic                                 tmg_adc_window,
    input  logic                                 tmg_adc_skip,
    input  logic                                 tmg_adc_abort,
    input  ctg_adc_cfg_t                         tmg_adc_cfg,
    input  ctg_decim_e                           tmg_adc_decim,
    input  logic                                 core_clk,
    input  logic                                 core_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    output logic                                 adc_ifm_valid,
    input  logic                                 adc_ifm_ready,
    output ctg_beat_t                            adc_ifm_beat,
    output logic                                 adc_seq_overflow
);

  // Crossing FIFO depth. At D = 1 a beat is written every ADC cycle, and a written slot is
  // seen free again on the write side about four ADC cycles later (two core flops and the
  // read register, then two ADC flops and the pointer register), so five slots are in use
  // with a reader that never waits. The other eleven let ctg_ifm hold its input for about
  // 80 core cycles, which covers its drain of up to 36 cycles at a chirp boundary when a
  // decimation change brings the next chirp early.
  localparam int unsigned FIFO_LOG2_DEPTH = 4;
  localparam int unsigned CHANNELS = 2 * LANES;
  localparam int unsigned ODD_TAPS = 16;
  // A chirp owed a marker has a descriptor that no chirp has opened with yet: in the four
  // entries of the descriptor FIFO, in its output register or in ctg_ifm's input register.
  // ctg_ifm opens a chirp only with its first beat, and a skipped chirp writes nothing here,
  // so no more than six chirps are ever owed.
  localparam int unsigned LOST_MAX = 6;
  localparam int unsigned LOST_W = $clog2(LOST_MAX + 1);

  // A beat of the lanes built, the whole beat in a full-size build
  typedef struct packed {
    logic                           first;
    logic                           last;
    logic [LANES-1:0][SAMPLE_W-1:0] i;
    logic [LANES-1:0][SAMPLE_W-1:0] q;
  } lane_beat_t;

  localparam int unsigned BEAT_W = $bits(lane_beat_t);

  // INPUT REGISTER
  logic window_s0;
  logic abort_s0;
  ctg_decim_e decim_s0;

  // AFTER DC REMOVAL
  logic window_s1;
  logic first_s1;
  logic last_s1;
  ctg_decim_e decim_s1;
  logic [LANES-1:0][SAMPLE_W-1:0] dc_i_s1;
  logic [LANES-1:0][SAMPLE_W-1:0] dc_q_s1;

  // DECIMATION PATHS
  logic direct_valid;
  logic stage1_in_valid;
  logic stage1_in_tag;  // sample goes on to stage 2
  logic stage1_read_valid;
  logic stage1_read_grant;
  logic stage1_read_first;
  logic stage1_read_last;
  logic stage1_read_tag;
  logic [CHANNELS-1:0][ODD_TAPS-1:0][SAMPLE_W-1:0] stage1_read_odd;
  logic [CHANNELS-1:0][SAMPLE_W-1:0] stage1_read_center;
  logic stage2_in_valid;
  logic stage2_read_valid;
  logic stage2_read_grant;
  logic stage2_read_first;
  logic stage2_read_last;
  /* verilator lint_off UNUSEDSIGNAL */
  logic stage2_read_tag;  // stage 2 is the last
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHANNELS-1:0][ODD_TAPS-1:0][SAMPLE_W-1:0] stage2_read_odd;
  logic [CHANNELS-1:0][SAMPLE_W-1:0] stage2_read_center;
  logic filter_valid;
  logic filter_stage2;
  logic filter_first;
  logic filter_last;
  logic filter_tag;
  logic [LANES-1:0][SAMPLE_W-1:0] filter_i;
  logic [LANES-1:0][SAMPLE_W-1:0] filter_q;
  logic stage1_out_valid;
  logic stage2_valid;
  logic decimated_valid;

  // BEAT REGISTER AND WRITE SIDE
  logic beat_valid_s2;
  lane_beat_t beat_s2;
  logic beat_load;
  lane_beat_t beat_next;
  logic core_up_sync;
  logic skip_q;
  logic chirp_skip_q;  // descriptor refused, nothing written
  logic cut_q;  // chirp cut by an abort, nothing written
  logic fifo_wr_valid;
  logic fifo_wr_ready;
  lane_beat_t fifo_wr_beat;
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_wr_overflow;  // writes wait for wr_ready
  /* verilator lint_on UNUSEDSIGNAL */
  logic beat_offered;
  logic beat_write;
  logic beat_refused;
  logic owed;
  logic owed_write;
  logic close_q;  // the open chirp is owed a closing beat
  logic tail_drop_q;  // rest of the chirp is not written
  logic [LOST_W-1:0] lost_q;  // chirps owed a one-beat marker
  logic overflow_seen_q;
  logic overflow_event;
  logic [BEAT_W-1:0] fifo_rd_data;
  lane_beat_t fifo_rd_beat;

  // INPUT REGISTER
  // The window and the decimation are registered with the pins in ctg_adc_dc, so the
  // window reaches only this copy and one per lane there.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      window_s0 <= 1'b0;
      abort_s0  <= 1'b0;
      decim_s0  <= DECIM_1;
    end else begin
      window_s0 <= tmg_adc_window;
      abort_s0  <= tmg_adc_abort;
      decim_s0  <= tmg_adc_decim;
    end
  end

  // WINDOW AND FLAGS
  // The last flag needs the window of the following cycle, so it is formed as the sample
  // leaves the first register.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      window_s1 <= 1'b0;
      first_s1  <= 1'b0;
    end else begin
      window_s1 <= window_s0;
      first_s1  <= window_s0 && !window_s1;
    end
  end

  always_ff @(posedge adc_clk) begin
    if (window_s0) begin
      decim_s1 <= decim_s0;
    end
  end

  // The skip level holds from the ramp start to the next one. It is taken once the window
  // has opened and holds until the next window opens, at least 16 cycles after this chirp's
  // last beat has left the beat register.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      chirp_skip_q <= 1'b0;
    end else if (first_s1) begin
      chirp_skip_q <= tmg_adc_skip;
    end
  end

  assign last_s1 = window_s1 && !window_s0;

  // ABORT CUT
  // Beats of a chirp whose window opened before the engine stopped for an abort are not
  // written, including those still in the filters, so the core can empty the FIFO of the
  // aborted run. The cut lasts until a window opens after the stop, which is far later than
  // the filter latency because it needs a new RUN. The registered window shows an opening a
  // cycle late, so the abort is registered beside it. An opening in the abort cycle itself
  // belongs to the cut chirp and does not end the cut.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      cut_q <= 1'b0;
    end else if (tmg_adc_abort) begin
      cut_q <= 1'b1;
    end else if (window_s0 && !window_s1 && !abort_s0) begin
      cut_q <= 1'b0;
    end
  end

  // DC REMOVAL
  ctg_adc_dc #(
      .LANES(LANES)
  ) u_dc (
      .adc_clk(adc_clk),
      .adc_rst_n(adc_rst_n),
      .tmg_adc_window(tmg_adc_window),
      .adc_lane_i(adc_lane_i[LANES-1:0]),
      .adc_lane_q(adc_lane_q[LANES-1:0]),
      .tmg_adc_cfg(tmg_adc_cfg),
      .dc_i_s1(dc_i_s1),
      .dc_q_s1(dc_q_s1)
  );

  // DECIMATION
  assign direct_valid    = window_s1 && (decim_s1 != DECIM_2) && (decim_s1 != DECIM_4);
  assign stage1_in_valid = window_s1 && ((decim_s1 == DECIM_2) || (decim_s1 == DECIM_4));
  assign stage1_in_tag   = (decim_s1 == DECIM_4);

  // Stage 2 runs at half the rate of stage 1, so both share one filter. Results of stage 1
  // that carry the tag are the input samples of stage 2.
  ctg_adc_halfband #(
      .SPACING(1),
      .LANES  (LANES)
  ) u_stage1 (
      .adc_clk(adc_clk),
      .adc_rst_n(adc_rst_n),
      .in_valid(stage1_in_valid),
      .in_first(first_s1),
      .in_last(last_s1),
      .in_tag(stage1_in_tag),
      .in_i(dc_i_s1),
      .in_q(dc_q_s1),
      .read_valid(stage1_read_valid),
      .read_grant(stage1_read_grant),
      .read_first(stage1_read_first),
      .read_last(stage1_read_last),
      .read_tag(stage1_read_tag),
      .read_odd(stage1_read_odd),
      .read_center(stage1_read_center)
  );

  assign stage2_in_valid  = filter_valid && !filter_stage2 && filter_tag;
  assign stage1_out_valid = filter_valid && !filter_stage2 && !filter_tag;
  assign stage2_valid     = filter_valid && filter_stage2;
  assign decimated_valid  = stage1_out_valid || stage2_valid;

  ctg_adc_halfband #(
      .SPACING(2),
      .LANES  (LANES)
  ) u_stage2 (
      .adc_clk(adc_clk),
      .adc_rst_n(adc_rst_n),
      .in_valid(stage2_in_valid),
      .in_first(filter_first),
      .in_last(filter_last),
      .in_tag(1'b0),
      .in_i(filter_i),
      .in_q(filter_q),
      .read_valid(stage2_read_valid),
      .read_grant(stage2_read_grant),
      .read_first(stage2_read_first),
      .read_last(stage2_read_last),
      .read_tag(stage2_read_tag),
      .read_odd(stage2_read_odd),
      .read_center(stage2_read_center)
  );

  ctg_adc_halfband_filter #(
      .LANES(LANES)
  ) u_filter (
      .adc_clk(adc_clk),
      .adc_rst_n(adc_rst_n),
      .stage1_valid(stage1_read_valid),
      .stage1_grant(stage1_read_grant),
      .stage1_first(stage1_read_first),
      .stage1_last(stage1_read_last),
      .stage1_tag(stage1_read_tag),
      .stage1_odd(stage1_read_odd),
      .stage1_center(stage1_read_center),
      .stage2_valid(stage2_read_valid),
      .stage2_grant(stage2_read_grant),
      .stage2_first(stage2_read_first),
      .stage2_last(stage2_read_last),
      .stage2_odd(stage2_read_odd),
      .stage2_center(stage2_read_center),
      .out_valid(filter_valid),
      .out_stage2(filter_stage2),
      .out_first(filter_first),
      .out_last(filter_last),
      .out_tag(filter_tag),
      .out_i(filter_i),
      .out_q(filter_q)
  );

  // BEAT REGISTER
  // The paths differ in latency by 9 ADC cycles at most, and chirp windows are at least
  // 16 idle cycles apart, so the two paths never deliver in the same cycle.
  assign beat_load = direct_valid || decimated_valid;

  always_comb begin
    if (decimated_valid) begin
      beat_next.first = filter_first;
      beat_next.last  = filter_last;
      beat_next.i     = filter_i;
      beat_next.q     = filter_q;
    end else begin
      beat_next.first = first_s1;
      beat_next.last  = last_s1;
      beat_next.i     = dc_i_s1;
      beat_next.q     = dc_q_s1;
    end
  end

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      beat_valid_s2 <= 1'b0;
    end else begin
      beat_valid_s2 <= beat_load;
    end
  end

  always_ff @(posedge adc_clk) begin
    if (beat_load) begin
      beat_s2 <= beat_next;
    end
  end

  // CORE RESET SEEN FROM THE ADC SIDE
  // After a core reset the rest of the interrupted chirp is not written, so the reopened
  // FIFO starts on a first beat and the closed FIFO raises no overflow for the tail.
  ctg_sync_2ff #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_core_up_sync (
      .clk(adc_clk),
      .rst_n(adc_rst_n),
      .in_async(core_rst_n),
      .out_sync(core_up_sync)
  );

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      skip_q <= 1'b1;
    end else if (!core_up_sync) begin
      skip_q <= 1'b1;
    end else if (beat_valid_s2 && beat_s2.first) begin
      skip_q <= 1'b0;
    end
  end

  assign beat_offered = beat_valid_s2 && core_up_sync && !chirp_skip_q && !cut_q
                        && (!skip_q || beat_s2.first);

  // LOST BEATS
  // Every chirp crosses as exactly one group from a first to a last beat, so ctg_ifm keeps
  // its descriptors paired. A chirp that loses a beat writes nothing more and is owed a
  // closing beat, and a chirp whose first beat is lost is owed a one-beat marker (first and
  // last). Owed beats carry zero data and go ahead of new beats as soon as a slot is free.
  // An abort forgets them with the descriptors they belong to.
  assign owed = close_q || (lost_q != '0);
  assign owed_write = owed && fifo_wr_ready;
  assign beat_write = beat_offered && !owed && fifo_wr_ready && (beat_s2.first || !tail_drop_q);
  assign beat_refused = beat_offered && !beat_write && (beat_s2.first || !tail_drop_q);

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      close_q     <= 1'b0;
      tail_drop_q <= 1'b0;
      lost_q      <= '0;
    end else if (!core_up_sync || tmg_adc_abort) begin
      close_q     <= 1'b0;
      tail_drop_q <= 1'b0;
      lost_q      <= '0;
    end else begin
      if (owed_write && close_q) begin
        close_q <= 1'b0;
      end else if (beat_refused && !beat_s2.first) begin
        close_q <= 1'b1;
      end

      if (beat_offered && (beat_s2.first || !tail_drop_q)) begin
        tail_drop_q <= beat_refused && !beat_s2.last;
      end else if (beat_offered && beat_s2.last) begin
        tail_drop_q <= 1'b0;
      end

      if ((owed_write && !close_q) != (beat_refused && beat_s2.first)) begin
        lost_q <= (owed_write && !close_q) ? lost_q - 1'b1 : lost_q + 1'b1;
      end
    end
  end

  always_comb begin
    fifo_wr_beat = beat_s2;
    if (owed) begin
      fifo_wr_beat       = '0;
      fifo_wr_beat.first = !close_q;
      fifo_wr_beat.last  = 1'b1;
    end
  end

  assign fifo_wr_valid = owed_write || beat_write;

  // CROSSING
  ctg_fifo_async #(
      .WIDTH(BEAT_W),
      .LOG2_DEPTH(FIFO_LOG2_DEPTH)
  ) u_beat_fifo (
      .wr_clk(adc_clk),
      .wr_rst_n(adc_rst_n),
      .wr_valid(fifo_wr_valid),
      .wr_ready(fifo_wr_ready),
      .wr_data(fifo_wr_beat),
      .wr_overflow(fifo_wr_overflow),
      .rd_clk(core_clk),
      .rd_rst_n(core_rst_n),
      .rd_valid(adc_ifm_valid),
      .rd_ready(adc_ifm_ready),
      .rd_data(fifo_rd_data)
  );

  assign fifo_rd_beat = lane_beat_t'(fifo_rd_data);

  always_comb begin
    adc_ifm_beat              = '0;
    adc_ifm_beat.first        = fifo_rd_beat.first;
    adc_ifm_beat.last         = fifo_rd_beat.last;
    adc_ifm_beat.i[LANES-1:0] = fifo_rd_beat.i;
    adc_ifm_beat.q[LANES-1:0] = fifo_rd_beat.q;
  end

  // OVERFLOW EVENT
  // One event per chirp that loses beats. The toggle synchronizer needs its events more
  // than one ADC cycle apart, and a full FIFO can refuse every beat of a chirp.
  assign overflow_event = beat_refused && (beat_s2.first || !overflow_seen_q);

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      overflow_seen_q <= 1'b0;
    end else if (beat_offered && beat_s2.first) begin
      overflow_seen_q <= beat_refused;
    end else if (beat_refused) begin
      overflow_seen_q <= 1'b1;
    end
  end

  ctg_sync_toggle u_overflow_sync (
      .src_clk  (adc_clk),
      .src_rst_n(adc_rst_n),
      .src_pulse(overflow_event),
      .dst_clk  (core_clk),
      .dst_rst_n(core_rst_n),
      .dst_pulse(adc_seq_overflow)
  );

endmodule
