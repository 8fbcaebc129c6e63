// Interference mitigation: chirp framing, detection, blanking and hit counts.
module ctg_ifm
  import ctg_pkg::*;
#(
    parameter int unsigned LANES = NUM_RX,  // fewer only for a reduced synthesis run
    localparam int unsigned TAPER_ENTRIES = 16,
    localparam int unsigned TAPER_ADDR_W = $clog2(TAPER_ENTRIES),
    localparam int unsigned WEIGHT_W = 16,
    localparam int unsigned HITS_W = 16
) (
    input  logic                                       core_clk,
    input  logic                                       core_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the ifm part of each bank is used here.
    input  ctg_fe_cfg_t                                cfg_bank0,
    input  ctg_fe_cfg_t                                cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       seq_fe_flush,
    input  logic                                       adc_ifm_valid,
    output logic                                       adc_ifm_ready,
    input  ctg_beat_t                                  adc_ifm_beat,
    input  logic                                       tmg_ifm_desc_valid,
    output logic                                       tmg_ifm_desc_ready,
    input  ctg_desc_t                                  tmg_ifm_desc,
    output logic                                       ifm_rfft_valid,
    input  logic                                       ifm_rfft_ready,
    output ctg_beat_t                                  ifm_rfft_beat,
    output logic                                       ifm_rfft_chirp_valid,
    input  logic                                       ifm_rfft_chirp_ready,
    output ctg_chirp_t                                 ifm_rfft_chirp,
    output logic                                       ifm_seq_chirp_start,
    output logic        [       GEN_W-1:0]             ifm_seq_start_gen,
    output logic                                       ifm_seq_chirp_drop,
    output ctg_chirp_t                                 ifm_seq_chirp,
    output logic                                       ifm_seq_hits_valid,
    output logic        [      NUM_RX-1:0][HITS_W-1:0] ifm_seq_hits,
    output logic                                       ifm_seq_idle,
    output logic                                       ifm_seq_busy,
    output logic                                       ifm_seq_take,
    output ctg_desc_t                                  ifm_seq_take_desc,
    output logic                                       ifm_seq_take_last,
    input  logic                                       seq_ifm_table_req,
    input  logic                                       seq_ifm_table_write,
    input  logic        [TAPER_ADDR_W-1:0]             seq_ifm_table_index,
    input  logic        [    WEIGHT_W-1:0]             seq_ifm_table_wdata,
    output logic                                       ifm_seq_table_rvalid,
    output logic        [    WEIGHT_W-1:0]             ifm_seq_table_rdata
);

  // The output FIFO is never pushed back on. New samples and drain steps are let in only
  // while the FIFO level leaves room for the ten stages between the input and the FIFO,
  // plus two more admissions before the level registers.
  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OUT_ROOM_LIMIT = 3;
  localparam int unsigned STATUS_DEPTH = 4;
  localparam int unsigned STATUS_LEVEL_W = $clog2(STATUS_DEPTH + 1);

  // A beat of the lanes built, the whole beat in a full-size build
  typedef struct packed {
    logic                           first;
    logic                           last;
    logic [LANES-1:0][SAMPLE_W-1:0] i;
    logic [LANES-1:0][SAMPLE_W-1:0] q;
  } lane_beat_t;

  localparam int unsigned BEAT_W = $bits(lane_beat_t);
  localparam int unsigned CHIRP_W = $bits(ctg_chirp_t);
  localparam logic [HITS_W-1:0] HITS_MAX = '1;

  // INPUT REGISTERS
  logic                                          flush_q;
  logic                                          beat_valid_q;
  lane_beat_t                                    beat_q;
  logic                                          spare_valid_q;
  lane_beat_t                                    spare_q;
  lane_beat_t                                    port_beat;
  logic                                          beat_push;
  logic                                          beat_load;
  logic                                          desc_valid_q;
  ctg_desc_t                                     desc_next_q;
  logic                                          close_next;
  lane_beat_t                                    detect_beat;

  // INPUT FRAMING
  logic                                          beat_first;
  logic                                          beat_last;
  logic                                          in_chirp_q;
  logic                                          discard_q;
  logic                                          bank_q;
  ctg_desc_t                                     desc_q;
  logic                                          chirp_enable;
  logic       [               3:0]               chirp_avg_shift;
  logic       [               7:0]               chirp_factor;
  logic       [              15:0]               chirp_min_level;
  logic                                          detect_enable_q;
  logic       [               3:0]               detect_avg_shift_q;
  logic       [               7:0]               detect_factor_q;
  logic       [              15:0]               detect_min_level_q;
  logic                                          line_drained;
  logic                                          status_room;
  logic                                          space_ok_q;
  logic                                          drop_chirp;
  logic                                          start_chirp;
  logic                                          start_close;
  logic                                          continue_chirp;
  logic                                          discard_beat;
  logic                                          lost_first;
  logic                                          flush_take;
  logic                                          accept;
  logic                                          beat_take;
  logic                                          desc_take;

  // DATAPATH
  logic                                          detect_valid;
  logic                                          detect_first;
  logic                                          detect_last;
  logic       [         LANES-1:0]               detect_hit;
  logic       [         LANES-1:0][SAMPLE_W-1:0] detect_i;
  logic       [         LANES-1:0][SAMPLE_W-1:0] detect_q;
  logic                                          detect_busy;
  logic       [ TAPER_ENTRIES-1:0][WEIGHT_W-1:0] taper;
  logic                                          blank_valid;
  lane_beat_t                                    blank_beat;
  logic                                          tail_busy;
  logic                                          pipe_busy;
  logic                                          table_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          table_lookup;  // observed by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  // OUTPUT QUEUES
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          out_in_ready;  // observed by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [        BEAT_W-1:0]               out_data;
  logic       [   OUT_LEVEL_W-1:0]               out_level;
  logic                                          out_last_sent;
  logic                                          status_push;
  ctg_chirp_t                                    status_in;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          status_in_ready;  // observed by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          status_out_valid;
  logic                                          status_out_ready;
  logic       [       CHIRP_W-1:0]               status_out_data;
  logic       [STATUS_LEVEL_W-1:0]               status_level;
  logic       [STATUS_LEVEL_W-1:0]               released_q;
  logic                                          status_load;

  // HIT COUNTS
  logic       [         LANES-1:0][  HITS_W-1:0] count_q;
  logic       [         LANES-1:0][  HITS_W-1:0] count_next;
  logic       [         LANES-1:0][  HITS_W-1:0] frame_hits_q;
  logic                                          chirp_hit_q;
  logic                                          chirp_hit_next;

  // INPUTS
  // Beats and descriptors are registered on the way in, so every admission decision is
  // formed from flops of this unit and neither crossing FIFO's output feeds the other's
  // read port in the same cycle. The flush level is registered for the same reason.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= seq_fe_flush;
    end
  end

  // A beat that arrives while the input register is held waits in a spare register, so
  // adc_ifm_ready is a flop of its own, equal to an empty spare. The crossing FIFO offers a
  // beat at most every second cycle, and the input register is free again by then whenever
  // the unit is not waiting, so the spare costs no rate.
  assign beat_push = adc_ifm_valid && adc_ifm_ready;
  assign beat_load = !beat_valid_q || beat_take;

  always_comb begin
    port_beat.first = adc_ifm_beat.first;
    port_beat.last  = adc_ifm_beat.last;
    port_beat.i     = adc_ifm_beat.i[LANES-1:0];
    port_beat.q     = adc_ifm_beat.q[LANES-1:0];
  end

  (* keep *)
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      beat_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      adc_ifm_ready <= 1'b1;
    end else begin
      if (beat_load) begin
        beat_valid_q <= spare_valid_q || beat_push;
      end
      spare_valid_q <= !beat_load && (spare_valid_q || beat_push);
      adc_ifm_ready <= beat_load || (!spare_valid_q && !beat_push);
    end
  end

  // The spare loads in every cycle while empty, so the input valid reaches no data enable.
  always_ff @(posedge core_clk) begin
    if (beat_load) begin
      beat_q <= spare_valid_q ? spare_q : port_beat;
    end
    if (!spare_valid_q) begin
      spare_q <= port_beat;
    end
  end

  // One descriptor is held at a time. It is taken from the FIFO a cycle after the previous
  // one leaves, which is far quicker than chirps follow each other.
  assign tmg_ifm_desc_ready = !desc_valid_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      desc_valid_q <= 1'b0;
    end else if (desc_take) begin
      desc_valid_q <= 1'b0;
    end else if (!desc_valid_q) begin
      desc_valid_q <= tmg_ifm_desc_valid;
    end
  end

  always_ff @(posedge core_clk) begin
    if (!desc_valid_q) begin
      desc_next_q <= tmg_ifm_desc;
    end
  end

  assign beat_first = beat_q.first;
  assign beat_last  = beat_q.last;
  assign close_next = desc_valid_q && desc_next_q.close;

  // SETTINGS COPIES
  // Each bank is registered once for the detection line and once for the blanking, so a
  // bank input loads two flops. A bank is written only while no chirp in the front end uses
  // it, and a chirp of its generation reaches this unit through both crossings later still,
  // so the copies following a cycle late are never seen.
  typedef struct packed {
    logic        enable;
    logic [3:0]  avg_shift;
    logic [7:0]  factor;
    logic [15:0] min_level;
  } detect_cfg_t;

  typedef struct packed {
    logic       enable;
    logic [3:0] guard;
    logic [4:0] taper_len;
  } blank_cfg_t;

  detect_cfg_t  detect_cfg0_q;
  detect_cfg_t  detect_cfg1_q;
  blank_cfg_t   blank_cfg0_q;
  blank_cfg_t   blank_cfg1_q;
  ctg_ifm_cfg_t blank_cfg0;
  ctg_ifm_cfg_t blank_cfg1;

  (* keep *)
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      detect_cfg0_q <= '0;
      detect_cfg1_q <= '0;
      blank_cfg0_q  <= '0;
      blank_cfg1_q  <= '0;
    end else begin
      detect_cfg0_q <= {
        cfg_bank0.ifm.enable, cfg_bank0.ifm.avg_shift, cfg_bank0.ifm.factor, cfg_bank0.ifm.min_level
      };
      detect_cfg1_q <= {
        cfg_bank1.ifm.enable, cfg_bank1.ifm.avg_shift, cfg_bank1.ifm.factor, cfg_bank1.ifm.min_level
      };
      blank_cfg0_q <= {cfg_bank0.ifm.enable, cfg_bank0.ifm.guard, cfg_bank0.ifm.taper_len};
      blank_cfg1_q <= {cfg_bank1.ifm.enable, cfg_bank1.ifm.guard, cfg_bank1.ifm.taper_len};
    end
  end

  // The blanking reads only ENABLE, GUARD and TAPER_LEN
  always_comb begin
    blank_cfg0           = '0;
    blank_cfg0.enable    = blank_cfg0_q.enable;
    blank_cfg0.guard     = blank_cfg0_q.guard;
    blank_cfg0.taper_len = blank_cfg0_q.taper_len;
    blank_cfg1           = '0;
    blank_cfg1.enable    = blank_cfg1_q.enable;
    blank_cfg1.guard     = blank_cfg1_q.guard;
    blank_cfg1.taper_len = blank_cfg1_q.taper_len;
  end

  // SETTINGS OF THE CHIRP IN DETECTION
  assign chirp_enable    = bank_q ? detect_cfg1_q.enable : detect_cfg0_q.enable;
  assign chirp_avg_shift = bank_q ? detect_cfg1_q.avg_shift : detect_cfg0_q.avg_shift;
  assign chirp_factor    = bank_q ? detect_cfg1_q.factor : detect_cfg0_q.factor;
  assign chirp_min_level = bank_q ? detect_cfg1_q.min_level : detect_cfg0_q.min_level;

  // The detection line takes its settings from registers, so the bank inputs and the bank
  // select are not on its average loop. A chirp starts only with the line drained, and its
  // first beat reaches the average three cycles later, after the registers hold its bank.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      detect_enable_q    <= 1'b0;
      detect_avg_shift_q <= '0;
      detect_factor_q    <= '0;
      detect_min_level_q <= '0;
    end else begin
      detect_enable_q    <= chirp_enable;
      detect_avg_shift_q <= chirp_avg_shift;
      detect_factor_q    <= chirp_factor;
      detect_min_level_q <= chirp_min_level;
    end
  end

  // ADMISSION
  // A chirp starts on its first beat together with its descriptor, and only once the
  // previous chirp has drained from the line, so the line never holds two chirps.
  assign line_drained = !detect_busy && !tail_busy;
  assign status_room  = (status_level < STATUS_LEVEL_W'(STATUS_DEPTH));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      space_ok_q <= 1'b0;
    end else begin
      space_ok_q <= (out_level <= OUT_LEVEL_W'(OUT_ROOM_LIMIT));
    end
  end

  // A first beat inside a chirp means the rest of that chirp was lost on the way.
  assign drop_chirp = in_chirp_q && (flush_q || (beat_valid_q && beat_first));

  assign start_chirp = !in_chirp_q && !flush_q && beat_valid_q && beat_first && desc_valid_q
                       && !close_next && line_drained && status_room && space_ok_q;

  // A closing descriptor has no beats. It opens a chirp of one zero sample on its own, ahead
  // of any beat, because every beat still waiting belongs to a later descriptor.
  assign start_close = !in_chirp_q && !flush_q && close_next && line_drained && status_room
                       && space_ok_q;

  assign continue_chirp = in_chirp_q && !drop_chirp && beat_valid_q && space_ok_q;

  // Beats outside a chirp are discarded during a flush and after a drop. A middle beat that
  // arrives otherwise belongs to a chirp whose first beat was lost, so it takes and drops
  // that chirp's descriptor to keep descriptors paired with chirps.
  assign discard_beat = !in_chirp_q && beat_valid_q && (flush_q || (!beat_first && discard_q));

  assign lost_first = !in_chirp_q && !flush_q && beat_valid_q && !beat_first && !discard_q
                      && desc_valid_q && !close_next;

  // A flush takes and drops every descriptor, including those whose chirp never opened.
  assign flush_take = !in_chirp_q && flush_q && desc_valid_q;

  assign accept = start_chirp || continue_chirp || start_close;
  assign beat_take = start_chirp || continue_chirp || discard_beat || lost_first;
  assign desc_take = start_chirp || start_close || lost_first || flush_take;

  always_comb begin
    detect_beat = beat_q;
    if (!in_chirp_q && close_next) begin
      detect_beat       = '0;
      detect_beat.first = 1'b1;
      detect_beat.last  = 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      in_chirp_q <= 1'b0;
    end else if (drop_chirp) begin
      in_chirp_q <= 1'b0;
    end else if (start_chirp) begin
      in_chirp_q <= !beat_last;
    end else if (continue_chirp && beat_last) begin
      in_chirp_q <= 1'b0;
    end
  end

  // Set out of reset, so a stray tail after a reset is discarded without a descriptor.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      discard_q <= 1'b1;
    end else if (flush_q || drop_chirp) begin
      discard_q <= 1'b1;
    end else if (start_chirp) begin
      discard_q <= 1'b0;
    end else if (lost_first) begin
      discard_q <= !beat_last;
    end else if (discard_beat && beat_last) begin
      discard_q <= 1'b0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      bank_q <= 1'b0;
      desc_q <= '0;
    end else if (start_chirp || start_close) begin
      bank_q <= desc_next_q.generation[0];
      desc_q <= desc_next_q;
    end
  end

  // TAPS FOR THE LATENCY STAMP
  // The last-sample tap follows a cycle later, so a chirp of one sample is seen opening
  // before it closes.
  assign ifm_seq_take      = start_chirp || start_close;
  assign ifm_seq_take_desc = desc_next_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ifm_seq_take_last <= 1'b0;
    end else begin
      ifm_seq_take_last <= accept && detect_beat.last;
    end
  end

  // REPORTS TO CTG_SEQ
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ifm_seq_chirp_start <= 1'b0;
      ifm_seq_start_gen   <= '0;
      ifm_seq_chirp_drop  <= 1'b0;
      ifm_seq_chirp       <= '0;
    end else begin
      ifm_seq_chirp_start <= tmg_ifm_desc_valid && tmg_ifm_desc_ready;
      ifm_seq_chirp_drop  <= drop_chirp || lost_first || flush_take;
      if (tmg_ifm_desc_valid && tmg_ifm_desc_ready) begin
        ifm_seq_start_gen <= tmg_ifm_desc.generation;
      end
      if (drop_chirp) begin
        ifm_seq_chirp      <= '0;
        ifm_seq_chirp.desc <= desc_q;
      end else if (lost_first || flush_take) begin
        ifm_seq_chirp      <= '0;
        ifm_seq_chirp.desc <= desc_next_q;
      end
    end
  end

  // DETECTION
  ctg_ifm_detect #(
      .LANES(LANES)
  ) u_detect (
      .core_clk(core_clk),
      .core_rst_n(core_rst_n),
      .accept(accept),
      .beat_first(detect_beat.first),
      .beat_last(detect_beat.last),
      .beat_i(detect_beat.i),
      .beat_q(detect_beat.q),
      .kill(drop_chirp),
      .average_save(start_chirp),
      .average_restore(drop_chirp),
      .enable(detect_enable_q),
      .avg_shift(detect_avg_shift_q),
      .factor(detect_factor_q),
      .min_level(detect_min_level_q),
      .valid_r3(detect_valid),
      .first_r3(detect_first),
      .last_r3(detect_last),
      .hit_r3(detect_hit),
      .i_r3(detect_i),
      .q_r3(detect_q),
      .busy(detect_busy)
  );

  // HITS PER CHIRP AND FRAME
  assign chirp_hit_next = (!detect_first && chirp_hit_q) || (|detect_hit);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_count
    logic [HITS_W-1:0] base;

    assign base = (detect_first && desc_q.first_of_frame) ? '0 : count_q[lane];
    assign count_next[lane] = (detect_hit[lane] && (base != HITS_MAX)) ? base + 1'b1 : base;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      count_q     <= '0;
      chirp_hit_q <= 1'b0;
    end else if (detect_valid) begin
      count_q     <= count_next;
      chirp_hit_q <= chirp_hit_next;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      frame_hits_q <= '0;
    end else if (detect_valid && detect_last && desc_q.last_of_frame) begin
      frame_hits_q <= count_next;
    end
  end

  // BLANKING
  ctg_ifm_taper #(
      .ENTRIES(TAPER_ENTRIES)
  ) u_taper (
      .core_clk(core_clk),
      .core_rst_n(core_rst_n),
      .table_wr_en(seq_ifm_table_req && seq_ifm_table_write),
      .table_wr_addr(seq_ifm_table_index),
      .table_wr_data(seq_ifm_table_wdata),
      .table_rd_en(seq_ifm_table_req && !seq_ifm_table_write),
      .table_rd_addr(seq_ifm_table_index),
      .table_rd_data(ifm_seq_table_rdata),
      .taper(taper)
  );

  // Table read data follows the request by two cycles
  logic table_read_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      table_read_q         <= 1'b0;
      ifm_seq_table_rvalid <= 1'b0;
    end else begin
      table_read_q         <= seq_ifm_table_req && !seq_ifm_table_write;
      ifm_seq_table_rvalid <= table_read_q;
    end
  end

  ctg_ifm_blank #(
      .TAPER_ENTRIES(TAPER_ENTRIES),
      .LANES(LANES)
  ) u_blank (
      .core_clk(core_clk),
      .core_rst_n(core_rst_n),
      .in_valid(detect_valid),
      .in_first(detect_first),
      .in_last(detect_last),
      .in_bank(bank_q),
      .in_hit(detect_hit),
      .in_i(detect_i),
      .in_q(detect_q),
      .kill(drop_chirp),
      .space_ok(space_ok_q),
      .cfg_ifm0(blank_cfg0),
      .cfg_ifm1(blank_cfg1),
      .taper(taper),
      .out_valid(blank_valid),
      .out_first(blank_beat.first),
      .out_last(blank_beat.last),
      .out_i(blank_beat.i),
      .out_q(blank_beat.q),
      .tail_busy(tail_busy),
      .pipe_busy(pipe_busy),
      .table_busy(table_busy),
      .table_lookup(table_lookup)
  );

  // BEATS TO CTG_RFFT
  logic                    out_ready;
  logic                    out_valid;
  logic       [BEAT_W-1:0] out_buffer_data;
  lane_beat_t              out_beat;
  logic       [       1:0] out_held;

  ctg_fifo_sync #(
      .WIDTH(BEAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk(core_clk),
      .rst_n(core_rst_n),
      .clear(1'b0),
      .in_valid(blank_valid),
      .in_ready(out_in_ready),
      .in_data(blank_beat),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .level(out_level)
  );

  // OUTPUT BUFFER
  // Two entries behind the output FIFO, read from flops, so ifm_rfft_ready reaches only the
  // buffer's state and beats still leave in consecutive cycles. Groups of 72 bits keep the
  // state eight times for a beat of all lanes.
  ctg_skid_buffer #(
      .WIDTH(BEAT_W),
      .GROUP_BITS(72)
  ) u_out_buffer (
      .clk(core_clk),
      .rst_n(core_rst_n),
      .clear(1'b0),
      .in_valid(out_valid),
      .in_ready(out_ready),
      .in_data(out_data),
      .out_valid(ifm_rfft_valid),
      .out_ready(ifm_rfft_ready),
      .out_data(out_buffer_data),
      .held(out_held)
  );

  assign out_beat      = lane_beat_t'(out_buffer_data);
  assign out_last_sent = ifm_rfft_valid && ifm_rfft_ready && out_beat.last;

  always_comb begin
    ifm_rfft_beat              = '0;
    ifm_rfft_beat.first        = out_beat.first;
    ifm_rfft_beat.last         = out_beat.last;
    ifm_rfft_beat.i[LANES-1:0] = out_beat.i;
    ifm_rfft_beat.q[LANES-1:0] = out_beat.q;
  end

  // CHIRP STATUS
  // The status is queued when the chirp's last sample has been judged, and released to
  // ctg_rfft only after the chirp's last beat has gone out.
  assign status_push = detect_valid && detect_last;
  always_comb begin
    status_in         = '0;
    status_in.desc    = desc_q;
    status_in.ifm_hit = chirp_hit_next;
  end

  ctg_fifo_sync #(
      .WIDTH(CHIRP_W),
      .DEPTH(STATUS_DEPTH)
  ) u_status_fifo (
      .clk(core_clk),
      .rst_n(core_rst_n),
      .clear(1'b0),
      .in_valid(status_push),
      .in_ready(status_in_ready),
      .in_data(status_in),
      .out_valid(status_out_valid),
      .out_ready(status_out_ready),
      .out_data(status_out_data),
      .level(status_level)
  );

  // A released status moves into a register that loads only while empty, so
  // ifm_rfft_chirp_ready reaches only its valid flag. One status a chirp needs no more rate.
  logic       status_valid_q;
  ctg_chirp_t status_q;

  assign status_out_ready = !status_valid_q && (released_q != '0);
  assign status_load      = status_out_valid && status_out_ready;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      status_valid_q <= 1'b0;
    end else if (status_load) begin
      status_valid_q <= 1'b1;
    end else if (ifm_rfft_chirp_ready) begin
      status_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge core_clk) begin
    if (status_load) begin
      status_q <= ctg_chirp_t'(status_out_data);
    end
  end

  assign ifm_rfft_chirp_valid = status_valid_q;
  assign ifm_rfft_chirp       = status_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      released_q <= '0;
    end else if (out_last_sent && !status_load) begin
      released_q <= released_q + 1'b1;
    end else if (status_load && !out_last_sent) begin
      released_q <= released_q - 1'b1;
    end
  end

  // FRAME HITS
  // The counts are published when the frame's last sample has been judged. That chirp is
  // always delivered, and publishing at its status would let a one-sample last chirp of the
  // next frame overwrite the counts while the status still waits in its queue.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ifm_seq_hits_valid <= 1'b0;
    end else begin
      ifm_seq_hits_valid <= detect_valid && detect_last && desc_q.last_of_frame;
    end
  end

  always_comb begin
    ifm_seq_hits            = '0;
    ifm_seq_hits[LANES-1:0] = frame_hits_q;
  end

  // IDLE AND TABLE OWNERSHIP
  // Idle also needs both crossing FIFOs and the input registers empty, so an abort ends only
  // once nothing of the aborted run is left to pair with a descriptor of the next.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      ifm_seq_idle <= 1'b0;
      ifm_seq_busy <= 1'b0;
    end else begin
      ifm_seq_idle <= !in_chirp_q && !detect_busy && !tail_busy && !pipe_busy
                      && (out_level == '0) && (out_held == '0) && (status_level == '0)
                      && !status_valid_q && !beat_valid_q && !spare_valid_q
                      && !desc_valid_q && !adc_ifm_valid && !tmg_ifm_desc_valid;
      ifm_seq_busy <= ((in_chirp_q || detect_busy) && chirp_enable) || table_busy;
    end
  end

endmodule
