// Proof harness of the detection-list writer against a model of the list client of ctg_cube.
module ctg_out_list_formal
  import ctg_pkg::*;
#(
    parameter int unsigned COUNT_MAX = 1024,  // records in a list
    parameter int unsigned OPEN_MAX  = 6      // list bursts ctg_cube holds unanswered
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic                    abort,
    input logic [LIST_COUNT_W-1:0] count,
    input logic [  AXI_ADDR_W-1:0] list_base,
    input logic                    aw_ready,
    input logic                    w_ready,
    input logic                    b_valid
);

  localparam int unsigned OPEN_W = 4;

  ctg_be_cfg_t       cfg;
  ctg_be_frame_t     frame;
  ctg_detection_t    entry;
  ctg_angle_t        angle;
  logic              out_seq_done;
  logic              out_seq_idle;
  logic              out_cfar_rd_valid;
  logic [LIST_INDEX_W-1:0] out_cfar_rd_index;
  logic              out_aoa_rd_valid;
  logic [LIST_INDEX_W-1:0] out_aoa_rd_index;
  logic              out_cube_list_aw_valid;
  ctg_cube_list_aw_t out_cube_list_aw;
  logic              out_cube_list_w_valid;
  ctg_cube_list_w_t  out_cube_list_w;
  logic [3:0]        cube_seq_write_idle;

  logic              started_q = 1'b0;
  logic [1:0]        read_pipe_q;
  logic [OPEN_W-1:0] open_q;          // addresses taken, responses not returned
  logic [OPEN_W-1:0] answerable_q;    // last beats taken, responses not returned
  logic              list_idle;

  always_comb begin
    cfg           = '0;
    cfg.list_base = list_base;
    frame         = '0;
    entry         = '0;
    angle         = '0;
  end

  ctg_out_list u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_be_cfg(cfg),
      .seq_be_frame(frame),
      .seq_out_start(start),
      .seq_be_abort(abort),
      .out_seq_done(out_seq_done),
      .out_seq_idle(out_seq_idle),
      .cfar_out_count(count),
      .cfar_out_overwrites('0),
      .out_cfar_rd_valid(out_cfar_rd_valid),
      .out_cfar_rd_index(out_cfar_rd_index),
      .cfar_out_rd_valid(read_pipe_q[1]),
      .cfar_out_rd_entry(entry),
      .out_aoa_rd_valid(out_aoa_rd_valid),
      .out_aoa_rd_index(out_aoa_rd_index),
      .aoa_out_rd_valid(read_pipe_q[1]),
      .aoa_out_rd_angle(angle),
      .out_cube_list_aw_valid(out_cube_list_aw_valid),
      .out_cube_list_aw_ready(aw_ready),
      .out_cube_list_aw(out_cube_list_aw),
      .out_cube_list_w_valid(out_cube_list_w_valid),
      .out_cube_list_w_ready(w_ready),
      .out_cube_list_w(out_cube_list_w),
      .cube_seq_write_idle(cube_seq_write_idle)
  );

  // RESET IN THE FIRST CYCLE
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // LIST AND ANGLE READS
  // Both units answer a read two cycles after it is asked.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe_q <= '0;
    end else begin
      read_pipe_q <= {read_pipe_q[0], out_cfar_rd_valid};
    end
  end

  // LIST CLIENT OF CTG_CUBE
  // A burst counts from its address to its response, and a response comes only for a
  // burst whose last beat has been taken. The idle level is formed from these counts as
  // ctg_cube forms it from its queue levels and outstanding count.
  logic aw_take;
  logic w_take;
  logic last_take;
  logic b_take;

  assign aw_take   = out_cube_list_aw_valid && aw_ready;
  assign w_take    = out_cube_list_w_valid && w_ready;
  assign last_take = w_take && out_cube_list_w.last;
  assign b_take    = b_valid;

  always_comb begin
    if (answerable_q == '0) assume (!b_valid);
    if (open_q == OPEN_W'(OPEN_MAX)) assume (!aw_ready);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= '0;
      answerable_q <= '0;
    end else begin
      open_q       <= open_q + OPEN_W'(aw_take) - OPEN_W'(b_take);
      answerable_q <= answerable_q + OPEN_W'(last_take) - OPEN_W'(b_take);
    end
  end

  assign list_idle = open_q == '0;

  always_comb begin
    cube_seq_write_idle              = '1;
    cube_seq_write_idle[CLIENT_LIST] = list_idle;
  end

  // SEQUENCING
  // A list starts only on an idle writer whose previous writes are answered, with at most
  // M = 1,024 records and a base on a 32-byte beat, and never in the cycle after an abort.
  // The abort level stays up until the writer and its writes in ctg_cube are idle.
  logic abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort;
    end
  end

  // The writer takes the count and the base a cycle after the start, and both hold there.
  logic                    start_q;
  logic [LIST_COUNT_W-1:0] start_count_q;
  logic [  AXI_ADDR_W-1:0] start_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q       <= 1'b0;
      start_count_q <= '0;
      start_base_q  <= '0;
    end else begin
      start_q       <= start;
      start_count_q <= count;
      start_base_q  <= list_base;
    end
  end

  always_comb begin
    if (start) assume (out_seq_idle && list_idle && !abort_q && count <= LIST_COUNT_W'(COUNT_MAX)
        && list_base[4:0] == '0);
    if (start_q) assume (count == start_count_q && list_base == start_base_q);
    if (abort_q && !abort) assume (out_seq_idle && list_idle);
  end

  // REFERENCE
  // The header is the burst at the list base. Records sit from the base plus 32 bytes on,
  // less than 64 KB above it, so the low 16 address bits tell the header apart.
  logic                    running_q;
  logic [LIST_COUNT_W-1:0] count_q;
  logic [            15:0] base_q;
  logic [LIST_COUNT_W-1:0] record_beats_q;    // record beats taken
  logic                    header_aw_q;       // header address taken
  logic                    header_answered_q;
  logic                    done_seen_q;
  logic                    aborted_q;
  logic                    header_aw;
  logic                    start_take;

  assign start_take  = start && !abort;
  assign header_aw   = out_cube_list_aw_valid && out_cube_list_aw.addr[15:0] == base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q         <= 1'b0;
      count_q           <= '0;
      base_q            <= '0;
      record_beats_q    <= '0;
      header_aw_q       <= 1'b0;
      header_answered_q <= 1'b0;
      done_seen_q       <= 1'b0;
      aborted_q         <= 1'b0;
    end else if (start_take && out_seq_idle) begin
      running_q         <= 1'b1;
      count_q           <= count;
      base_q            <= list_base[15:0];
      record_beats_q    <= '0;
      header_aw_q       <= 1'b0;
      header_answered_q <= 1'b0;
      done_seen_q       <= 1'b0;
      aborted_q         <= 1'b0;
    end else begin
      if (w_take && !header_aw_q) record_beats_q <= record_beats_q + 1'b1;
      if (aw_take && header_aw) header_aw_q <= 1'b1;
      if (b_take && header_aw_q) header_answered_q <= 1'b1;
      if (out_seq_done) done_seen_q <= 1'b1;
      if (abort && running_q) aborted_q <= 1'b1;
      if (out_seq_idle && running_q && !start_take) running_q <= 1'b0;
    end
  end

  // PROPERTIES
  always_comb begin
    if (started_q && rst_n) begin
      a_header_after_records : assert (!header_aw || (running_q && !header_aw_q
          && record_beats_q == count_q && open_q == '0));
      a_no_record_after_header : assert (!(header_aw_q && out_cube_list_aw_valid));
      a_beat_addressed : assert (!out_cube_list_w_valid || (open_q != answerable_q));
      a_done_after_header_answer : assert (!out_seq_done || (header_answered_q && !done_seen_q));
      a_no_done_after_abort : assert (!out_seq_done || !aborted_q);
      a_idle_bursts_sent : assert (!out_seq_idle
          || (open_q == answerable_q && !out_cube_list_aw_valid && !out_cube_list_w_valid));
    end
  end

  // HELPERS
  // These tie the reference to the writer's own state so that the proof closes. They are
  // not rules of the interface and have no concurrent form. The burst queue is the FIFO
  // model, whose entries are the lengths of the record bursts addressed and not yet sent.
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_RECORDS = 3'd1;
  localparam logic [2:0] STATE_SETTLE = 3'd2;
  localparam logic [2:0] STATE_HEADER = 3'd3;
  localparam logic [2:0] STATE_ANSWER = 3'd4;
  localparam logic [2:0] STATE_DRAIN = 3'd5;

  logic [2:0]              state;
  logic                    header_taken;
  logic                    records_finished;
  logic [1:0]              queued;
  logic                    aw_record;
  logic                    pushing;           // length of the burst just taken on its way to the queue
  logic                    header_beat_q;
  logic [LIST_COUNT_W-1:0] pending;
  logic [1:0]              buffered;          // beats in the write buffer
  logic [1:0]              buffered_lasts;    // last beats among them
  logic                    header_buffered;
  logic [1:0]              record_beats_buffered;
  logic [1:0]              record_lasts_buffered;

  assign state            = 3'(u_dut.state_q);
  assign header_taken     = u_dut.aw_header_q && !u_dut.aw_valid_q;
  assign records_finished = state == STATE_SETTLE || state == STATE_HEADER
      || state == STATE_ANSWER;
  assign queued           = 2'(u_dut.u_bursts.level_q);
  assign aw_record        = u_dut.aw_valid_q && !u_dut.aw_header_q;
  assign pushing          = u_dut.burst_push_q;

  // The write buffer holds record beats until the header address is loaded, and then the
  // header beat alone. Its group 0 gives the flags and holds the last bit, which is bit 0 of
  // every entry. The entry written last sits below the write pointer.
  localparam int unsigned W_GROUPS = ($bits(ctg_cube_list_w_t) + 47) / 48;

  logic [1:0] w_held;
  logic       w_full;
  logic       w_write;
  logic       w_read;
  logic       w_newest_last;
  logic       w_oldest_last;

  assign w_held        = u_dut.w_held;
  assign w_full        = u_dut.u_w_buffer.full_q[0];
  assign w_write       = u_dut.u_w_buffer.write_q[0];
  assign w_read        = u_dut.u_w_buffer.read_q[0];
  assign w_newest_last = u_dut.u_w_buffer.entry_q[!w_write][0];
  assign w_oldest_last = u_dut.u_w_buffer.entry_q[w_read][0];

  assign buffered = 2'(w_held[0]) + 2'(w_held[1]);
  assign buffered_lasts = 2'(w_held[0] && u_dut.u_w_buffer.entry_q[0][0])
      + 2'(w_held[1] && u_dut.u_w_buffer.entry_q[1][0]);
  assign header_buffered = u_dut.aw_header_q && buffered != '0;
  assign record_beats_buffered = u_dut.aw_header_q ? 2'd0 : buffered;
  assign record_lasts_buffered = u_dut.aw_header_q ? 2'd0 : buffered_lasts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_beat_q <= 1'b0;
    end else if (start_take && out_seq_idle) begin
      header_beat_q <= 1'b0;
    end else if (w_take && header_aw_q) begin
      header_beat_q <= 1'b1;
    end
  end

  assign pending = ((queued != '0) ? LIST_COUNT_W'(u_dut.u_bursts.entry_q[0]) + 1'b1
      - LIST_COUNT_W'(u_dut.beat_q) : '0)
      + ((queued == 2'd2) ? LIST_COUNT_W'(u_dut.u_bursts.entry_q[1]) + 1'b1 : '0)
      + (aw_record || pushing ? LIST_COUNT_W'(u_dut.aw_q.len) + 1'b1 : '0);

  always_comb begin
    if (started_q && rst_n) begin
      h_running : assert (state == STATE_IDLE || (running_q && u_dut.count_q == count_q));
      h_record_beats : assert (state == STATE_IDLE
          || 32'(record_beats_q) + 32'(record_beats_buffered) == 32'(u_dut.beats_sent_q));
      h_sent_bounded : assert (state == STATE_IDLE
          || (u_dut.beats_sent_q <= u_dut.count_q && record_beats_q <= count_q));
      h_start : assert (u_dut.start_q == start_q
          && (!start_q || (state == STATE_IDLE && u_dut.list_base_q == start_base_q)));
      h_w_order : assert ((!w_full || w_read == w_write)
          && u_dut.u_w_buffer.full_q == {W_GROUPS{w_full}}
          && u_dut.u_w_buffer.write_q == {W_GROUPS{w_write}}
          && u_dut.u_w_buffer.read_q == {W_GROUPS{w_read}});
      h_w_burst_open : assert (u_dut.aw_header_q || buffered == '0 || w_newest_last
          || queued != '0);
      h_w_header : assert (!u_dut.aw_header_q || (buffered <= 2'd1
          && (!header_buffered || (w_oldest_last && header_aw_q && !header_beat_q))));
      h_w_header_open : assert (!header_buffered
          || (open_q == OPEN_W'(1) && answerable_q == '0 && !header_answered_q));
      h_w_idle : assert (state != STATE_IDLE || u_dut.aw_header_q || buffered == '0);
      h_queued : assert (32'(u_dut.u_bursts.level_q) + 32'(pushing) + 32'(aw_record) <= 2);
      h_pushing : assert (!pushing || (!u_dut.aw_valid_q && !u_dut.aw_header_q));
      h_beat : assert (queued != '0 ? u_dut.beat_q <= u_dut.u_bursts.entry_q[0]
          : u_dut.beat_q == '0);
      h_pending : assert (state == STATE_IDLE
          || u_dut.count_q - u_dut.address_left_q == u_dut.beats_sent_q + pending);
      h_left : assert (state == STATE_IDLE || u_dut.address_left_q <= u_dut.count_q);
      h_open : assert (32'(open_q) - 32'(answerable_q) == 32'(queued) + 32'(pushing)
          + 32'(record_lasts_buffered) + 32'(header_aw_q && !header_beat_q)
          && answerable_q <= open_q);
      h_records_finished : assert (!records_finished || (u_dut.beats_sent_q == count_q
          && u_dut.address_left_q == '0 && queued == '0 && !pushing));
      h_no_header_yet : assert (!(state == STATE_RECORDS || state == STATE_SETTLE
          || state == STATE_DRAIN) || (!header_aw_q && !u_dut.aw_header_q));
      h_header_taken : assert (!(state == STATE_HEADER || state == STATE_ANSWER)
          || header_aw_q == header_taken);
      h_header_beat : assert (!(state == STATE_HEADER)
          || (header_beat_q || header_buffered) == u_dut.header_sent_q);
      h_quiet_before_header : assert (!(state == STATE_HEADER && !header_taken)
          || (open_q == '0 && answerable_q == '0));
      h_header_open : assert (!(state == STATE_HEADER && header_taken && !header_answered_q)
          || open_q == OPEN_W'(1));
      h_answer_open : assert (!(state == STATE_ANSWER) || ((header_beat_q || header_buffered)
          && (header_answered_q ? open_q == '0 : (open_q == OPEN_W'(1)
          && answerable_q == OPEN_W'(header_beat_q)))));
      h_abort_held : assert (!(aborted_q && state != STATE_IDLE) || abort);
      h_open_bounded : assert (open_q <= OPEN_W'(OPEN_MAX) && count_q <= LIST_COUNT_W'(COUNT_MAX));
      h_header_flags : assert ((!header_beat_q || header_aw_q)
          && (!header_answered_q || header_beat_q) && (!done_seen_q || header_answered_q));
      h_next_addr : assert (state == STATE_IDLE || state == STATE_DRAIN
          || u_dut.next_addr_q[15:0] == base_q + 16'(32'(u_dut.count_q - u_dut.address_left_q + 1'b1) << 5));
      h_aw_addr : assert (!aw_record || u_dut.aw_q.addr[15:0]
          == u_dut.next_addr_q[15:0] - 16'(32'(u_dut.aw_q.len + 1'b1) << 5));
      h_base : assert (base_q[4:0] == '0
          && (state == STATE_IDLE || u_dut.base_q[15:0] == base_q));
      h_header_addr : assert (!(u_dut.aw_header_q && u_dut.aw_valid_q)
          || u_dut.aw_q.addr[15:0] == base_q);
      h_answered_closed : assert (!header_answered_q || state == STATE_IDLE
          || (open_q == '0 && answerable_q == '0));
    end
  end

  // REACHABILITY
  always_comb begin
    if (started_q && rst_n) begin
      c_done : cover (out_seq_done && count_q == LIST_COUNT_W'(9));
      c_header_waits : cover (running_q && record_beats_q == count_q && count_q != '0
          && open_q == OPEN_W'(2));
      c_abort_drain : cover (aborted_q && open_q != '0 && out_seq_idle);
      c_abort_header : cover (aborted_q && header_aw_q && !header_answered_q && out_seq_idle);
    end
  end

endmodule
