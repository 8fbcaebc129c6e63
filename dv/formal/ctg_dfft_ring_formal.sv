// Proof harness of the corner-turn ring slots between the segment fetch and the FFT feed.
module ctg_dfft_ring_formal
  import ctg_pkg::*;
  import ctg_dfft_pkg::*;
#(
    parameter int unsigned LOG2_CHIRPS = 8,  // Nc of the run, 12 ring slots at 256
    parameter int unsigned RUN_SLOTS   = 3   // S of the run
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   start,
    input logic                   abort,
    input logic [     SLOT_W-1:0] num_slots,
    input logic [     PAIR_W-1:0] last_pair,
    input logic                   rd_req_ready,
    input logic                   rd_beat_valid,
    input logic                   writeback_slot_free,
    input logic                   nci_buffer_free,
    input logic [RING_SLOT_W-1:0] track_slot     // the ring slot the reference follows
);

  localparam int unsigned ROW_SHIFT = LOG2_CHIRPS - 1;  // rows of a slot in each bank
  localparam int unsigned SLOTS = RING_RECORDS >> LOG2_CHIRPS;
  localparam int unsigned SEGMENT_WORDS = 2 << LOG2_CHIRPS;  // half records of a segment
  localparam int unsigned SEGMENT_READS = 16 << LOG2_CHIRPS;  // feed issues of a segment
  localparam int unsigned CHUNK_BEATS = (LOG2_CHIRPS == LOG2_LOOPS_MIN) ? 32 : 64;
  localparam int unsigned OWED_W = 16;
  localparam int unsigned WORDS_W = $clog2(SEGMENT_WORDS + 1);
  localparam int unsigned READS_W = $clog2(SEGMENT_READS + 1);

  logic                                  started_q = 1'b0;
  logic                                  dfft_cube_rd_req_valid;
  ctg_cube_rd_req_t                      dfft_cube_rd_req;
  ctg_cube_rd_beat_t                     beat;
  logic                                  feed_fetch_slot_free;
  logic                                  fetch_feed_segment_ready;
  logic                                  ring_wr_en;
  logic                                  ring_wr_bank;
  logic                                  ring_wr_half;
  logic [RING_ROW_W-1:0]                 ring_wr_row;
  logic [RING_WORD_W-1:0]                ring_wr_data;
  logic                                  hint_wr_en;
  logic [RING_SLOT_W-1:0]                hint_wr_slot;
  logic [HINT_WORD_W-1:0]                hint_wr_data;
  logic                                  fetch_idle;
  logic                                  ring_rd_en;
  logic                                  ring_rd_half;
  logic [1:0][1:0][RING_ROW_W-1:0]       ring_rd_row;
  logic                                  hint_rd_en;
  logic [RING_SLOT_W-1:0]                hint_rd_slot;
  logic                                  feed_window_valid;
  logic [WINDOW_INDEX_W-1:0]             feed_window_index_low;
  logic [WINDOW_INDEX_W-1:0]             feed_window_index_high;
  logic                                  feed_core_valid;
  logic                                  feed_core_first;
  logic [SAMPLE_W-2:0]                   feed_core_magnitude;
  ctg_fft_pkg::ctg_fft_sample_t [1:0]    feed_core_data;
  logic                                  feed_idle;

  // MEMORY
  // Beats return in request order and only for requests taken. The chunks alternate
  // between one exponent beat and the mantissa beats, which gives each beat its last flag.
  logic [OWED_W-1:0] owed_q;
  logic              beat_before_q;  // a beat in the cycle before
  logic [       6:0] chunk_beat_q;
  logic              request_take;

  assign request_take = dfft_cube_rd_req_valid && rd_req_ready;

  always_comb begin
    beat      = '0;
    beat.last = (chunk_beat_q == '0) || (chunk_beat_q == 7'(CHUNK_BEATS));
    if (owed_q == '0) assume (!rd_beat_valid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q        <= '0;
      chunk_beat_q  <= '0;
      beat_before_q <= 1'b0;
    end else begin
      beat_before_q <= rd_beat_valid;
      owed_q <= owed_q + (request_take ? OWED_W'(dfft_cube_rd_req.beats) : '0)
          - OWED_W'(rd_beat_valid);
      if (start) begin
        chunk_beat_q <= '0;
      end else if (rd_beat_valid) begin
        chunk_beat_q <= (chunk_beat_q == 7'(CHUNK_BEATS)) ? '0 : chunk_beat_q + 1'b1;
      end
    end
  end

  ctg_dfft_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .abort(abort),
      .buffer(1'b0),
      .num_slots(num_slots),
      .log2_chirps(LOG2_SIZE_W'(LOG2_CHIRPS)),
      .last_pair(last_pair),
      .dfft_cube_rd_req_valid(dfft_cube_rd_req_valid),
      .dfft_cube_rd_req_ready(rd_req_ready),
      .dfft_cube_rd_req(dfft_cube_rd_req),
      .cube_dfft_rd_beat_valid(rd_beat_valid),
      .cube_dfft_rd_beat(beat),
      .feed_fetch_slot_free(feed_fetch_slot_free),
      .fetch_feed_segment_ready(fetch_feed_segment_ready),
      .ring_wr_en(ring_wr_en),
      .ring_wr_bank(ring_wr_bank),
      .ring_wr_half(ring_wr_half),
      .ring_wr_row(ring_wr_row),
      .ring_wr_data(ring_wr_data),
      .hint_wr_en(hint_wr_en),
      .hint_wr_slot(hint_wr_slot),
      .hint_wr_data(hint_wr_data),
      .fetch_idle(fetch_idle)
  );

  ctg_dfft_feed u_feed (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .abort(abort),
      .num_slots(num_slots),
      .log2_chirps(LOG2_SIZE_W'(LOG2_CHIRPS)),
      .last_pair(last_pair),
      .window_en(1'b0),
      .fetch_feed_segment_ready(fetch_feed_segment_ready),
      .feed_fetch_slot_free(feed_fetch_slot_free),
      .writeback_feed_slot_free(writeback_slot_free),
      .nci_feed_buffer_free(nci_buffer_free),
      .ring_rd_en(ring_rd_en),
      .ring_rd_half(ring_rd_half),
      .ring_rd_row(ring_rd_row),
      .ring_rd_data('0),
      .hint_rd_en(hint_rd_en),
      .hint_rd_slot(hint_rd_slot),
      .hint_rd_data('0),
      .feed_window_valid(feed_window_valid),
      .feed_window_index_low(feed_window_index_low),
      .feed_window_index_high(feed_window_index_high),
      .window_feed_data('0),
      .feed_core_valid(feed_core_valid),
      .feed_core_first(feed_core_first),
      .feed_core_magnitude(feed_core_magnitude),
      .feed_core_data(feed_core_data),
      .feed_idle(feed_idle)
  );

  // RESET IN THE FIRST CYCLE
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // PHASE
  // A run starts only with the unit idle and every beat of an earlier run returned before
  // the start cycle, with a valid slot count, and its settings and the tracked slot hold
  // from then on. The abort level stays up until the next start.
  logic                  running_q;
  logic                  aborted_q;
  logic [    SLOT_W-1:0] num_slots_q;
  logic [    PAIR_W-1:0] last_pair_q;
  logic [RING_SLOT_W-1:0] track_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q    <= 1'b0;
      aborted_q    <= 1'b0;
      num_slots_q  <= '0;
      last_pair_q  <= '0;
      track_slot_q <= '0;
    end else if (start) begin
      running_q    <= 1'b1;
      aborted_q    <= 1'b0;
      num_slots_q  <= num_slots;
      last_pair_q  <= last_pair;
      track_slot_q <= track_slot;
    end else if (abort) begin
      aborted_q <= 1'b1;
    end
  end

  always_comb begin
    if (start) begin
      assume (fetch_idle && feed_idle && owed_q == '0 && !beat_before_q && !abort);
      assume (num_slots == SLOT_W'(RUN_SLOTS));
      assume (track_slot < RING_SLOT_W'(SLOTS));
    end
    if (running_q && !start) begin
      assume (num_slots == num_slots_q && last_pair == last_pair_q);
      assume (track_slot == track_slot_q);
    end
    if (aborted_q && !start) assume (abort);
  end

  // REFERENCE
  // The tracked slot is empty, filling, or full and being read. Its words are counted as
  // the fetch presents them and its reads as the feed issues them. A write lands in the
  // ring a cycle after it is presented and a read reads it a cycle after it is issued, so
  // these counts order the writes and reads as the ring RAMs see them.
  logic [ WORDS_W-1:0] words_q;
  logic [ READS_W-1:0] reads_q;
  logic                write_here;
  logic                read_here;
  logic                read_other_bank;
  logic                full;

  assign write_here      = ring_wr_en && (ring_wr_row >> ROW_SHIFT) == RING_ROW_W'(track_slot_q);
  assign read_here       = ring_rd_en
      && (ring_rd_row[0][ring_rd_half] >> ROW_SHIFT) == RING_ROW_W'(track_slot_q);
  assign read_other_bank = ring_rd_en
      && (ring_rd_row[1][ring_rd_half] >> ROW_SHIFT) == RING_ROW_W'(track_slot_q);
  assign full            = words_q == WORDS_W'(SEGMENT_WORDS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_q <= '0;
      reads_q <= '0;
    end else if (start) begin
      words_q <= '0;
      reads_q <= '0;
    end else if (read_here && reads_q == READS_W'(SEGMENT_READS - 1)) begin
      words_q <= '0;
      reads_q <= '0;
    end else begin
      if (write_here) words_q <= words_q + 1'b1;
      if (read_here) reads_q <= reads_q + 1'b1;
    end
  end

  // PROPERTIES
  // A segment in the tracked slot is written whole before any read of it, and read
  // SEGMENT_READS times before the slot is written again, so no slot is refilled early and
  // no segment is read twice. A run that ends without an abort leaves the slot empty, so
  // no fetched segment is skipped.
  always_comb begin
    if (started_q && rst_n) begin
      a_refill_after_reads : assert (!write_here || !full);
      a_read_after_fill : assert (!read_here || full);
      a_banks_agree : assert (read_here == read_other_bank);
      a_all_read_at_end : assert (!(running_q && !aborted_q && feed_idle && fetch_idle && !start)
          || (words_q == '0 && reads_q == '0));
    end
  end

  // HELPERS
  // These tie the reference to the fetch's and the feed's own counters so that an
  // induction closes. They are not rules of the interface and have no concurrent form.
  // Segments are counted from the start: issued (I, a slot taken at the first request),
  // received (R, the last beat back) and freed (E, the feed's last read). Beats are
  // counted within a segment: an exponent beat and the mantissa beats of each chunk.
  localparam int unsigned CHUNKS = (LOG2_CHIRPS <= 5) ? 1 : 1 << (LOG2_CHIRPS - 5);
  localparam int unsigned SEGMENT_BEATS = CHUNKS * (CHUNK_BEATS + 1);
  localparam int unsigned HALF_ROWS = 1 << ROW_SHIFT;
  localparam int unsigned COUNT_W = 16;

  logic [COUNT_W-1:0] issued_q;
  logic [COUNT_W-1:0] received_q;
  logic [COUNT_W-1:0] freed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q   <= '0;
      received_q <= '0;
      freed_q    <= '0;
    end else if (start) begin
      issued_q   <= '0;
      received_q <= '0;
      freed_q    <= '0;
    end else begin
      if (u_fetch.request_issue && u_fetch.need_slot) issued_q <= issued_q + 1'b1;
      if (u_fetch.port_valid_q[0] && u_fetch.receive_segment_end) received_q <= received_q + 1'b1;
      if (u_feed.issue && u_feed.segment_end) freed_q <= freed_q + 1'b1;
    end
  end

  typedef logic [COUNT_W-1:0] count_t;

  function automatic count_t ring_offset(input count_t slot, input count_t from);
    return (slot >= from) ? slot - from : slot + count_t'(SLOTS) - from;
  endfunction

  function automatic count_t wrap(input count_t value);
    return (value >= count_t'(SLOTS)) ? value - count_t'(SLOTS) : value;
  endfunction

  count_t issued;
  count_t received;
  count_t freed;
  count_t feed_slot;
  count_t receive_slot;
  count_t reading;           // the feed is inside a segment
  count_t filled;            // segments whose hint is written, from the feed's slot on
  count_t landing;           // a mantissa beat waits in the fetch's beat stage
  count_t landing_end;       // and it is a segment's last
  count_t landing_slot;
  count_t landing_here;
  count_t pending;           // a beat waits in the fetch's port register
  count_t receive_beats;     // beats of the segment being received
  count_t receive_words;     // its mantissa beats
  count_t issue_beats;       // beats asked for of the segment being issued
  count_t request_beats;
  count_t total;
  count_t offset;
  count_t feed_reads;

  always_comb begin
    issued        = issued_q;
    pending       = count_t'(u_fetch.port_valid_q[0]);
    received      = received_q;
    freed         = freed_q;
    feed_slot     = count_t'(u_feed.hint_slot_q);
    receive_slot  = count_t'(u_fetch.receive_hint_slot_q);
    reading       = count_t'(u_feed.channel_q != '0 || u_feed.index_q != '0);
    landing       = count_t'(u_fetch.beat_valid_r1 && !u_fetch.beat_exponent_r1);
    landing_end   = count_t'(u_fetch.beat_valid_r1 && !u_fetch.beat_exponent_r1
        && u_fetch.beat_segment_end_r1);
    landing_slot  = count_t'(u_fetch.beat_row_r1 >> ROW_SHIFT);
    landing_here  = count_t'(landing != '0 && landing_slot == count_t'(track_slot_q));
    filled        = count_t'(u_feed.ready_q) + reading;
    receive_beats = count_t'(u_fetch.receive_chunk_q) * count_t'(CHUNK_BEATS + 1)
        + count_t'(u_fetch.receive_beat_q);
    receive_words = count_t'(u_fetch.receive_chunk_q) * count_t'(CHUNK_BEATS)
        + ((u_fetch.receive_beat_q == '0) ? '0 : count_t'(u_fetch.receive_beat_q) - 1'b1);
    issue_beats   = count_t'(u_fetch.issue_chunk_q) * count_t'(CHUNK_BEATS + 1)
        + count_t'(!u_fetch.issue_exponent_q);
    request_beats = u_fetch.request_valid_q ? count_t'(u_fetch.request_q.beats) : '0;
    total         = (count_t'(last_pair_q) + 1'b1) * count_t'(RUN_SLOTS);
    offset        = ring_offset(count_t'(track_slot_q), feed_slot);
    feed_reads    = count_t'(u_feed.channel_q) * count_t'(HALF_ROWS) + count_t'(u_feed.index_q);
  end

  always_comb begin
    if (started_q && rst_n && !running_q) begin
      h_before_start : assert (!u_fetch.issue_active_q && !u_feed.active_q && owed_q == '0
          && !u_fetch.request_valid_q && u_fetch.port_valid_q == '0 && !u_fetch.beat_valid_r1
          && !u_fetch.hint_write_r2
          && reading == 0 && !feed_fetch_slot_free && words_q == '0 && reads_q == '0);
    end
    if (started_q && rst_n && running_q) begin
      h_ranges : assert (feed_slot < count_t'(SLOTS) && receive_slot < count_t'(SLOTS)
          && 32'(u_fetch.receive_chunk_q) < CHUNKS && 32'(u_fetch.issue_chunk_q) < CHUNKS
          && 32'(u_fetch.receive_beat_q) <= CHUNK_BEATS && 32'(u_feed.index_q) < HALF_ROWS
          && 32'(track_slot_q) < SLOTS && num_slots_q == SLOT_W'(RUN_SLOTS));
      h_rows : assert (count_t'(u_fetch.receive_row_base_q) == receive_slot << ROW_SHIFT
          && count_t'(u_feed.row_base_q) == feed_slot << ROW_SHIFT
          && u_feed.row_q[0][0] == u_feed.row_base_q + RING_ROW_W'(u_feed.index_q)
          && u_feed.row_q[0][1] == u_feed.row_q[0][0] && u_feed.row_q[1][0] == u_feed.row_q[0][0]
          && u_feed.row_q[1][1] == u_feed.row_q[0][0]);
      h_counts : assert (freed <= received && received <= issued
          && issued <= freed + count_t'(SLOTS) && issued <= total);
      h_credit : assert (count_t'(u_fetch.credit_q) + issued - freed
          + count_t'(feed_fetch_slot_free) == count_t'(SLOTS));
      h_receive_slot : assert (receive_slot == wrap(feed_slot + received - freed));
      h_receiving : assert (receive_beats == '0 || received < issued);
      h_chunk_beat : assert (chunk_beat_q == (pending == '0 ? u_fetch.receive_beat_q
          : (u_fetch.receive_beat_q == 7'(CHUNK_BEATS)) ? '0 : u_fetch.receive_beat_q + 1'b1));
      h_request : assert (!u_fetch.request_valid_q
          || request_beats == (u_fetch.issue_exponent_q ? count_t'(CHUNK_BEATS) : count_t'(1)));
      h_owed_bounded : assert (count_t'(owed_q) <= count_t'(SLOTS * SEGMENT_BEATS)
          && total <= count_t'(NUM_SLOTS << PAIR_W));
      h_port : assert ((u_fetch.port_valid_q == '0 || u_fetch.port_valid_q == '1) && (pending == '0
          || u_fetch.port_last_q == (u_fetch.receive_beat_q == '0
              || u_fetch.receive_beat_q == 7'(CHUNK_BEATS))));
      h_owed : assert (count_t'(owed_q) + pending + request_beats + receive_beats
          + (u_fetch.need_slot ? '0 : count_t'(SEGMENT_BEATS) - issue_beats)
          == (issued - received) * count_t'(SEGMENT_BEATS));
      h_filled : assert (aborted_q || received - freed == filled + landing_end
          + count_t'(u_fetch.hint_write_r2));
      h_landing : assert (landing == '0 || landing_slot
          == (landing_end != '0 ? wrap(receive_slot + count_t'(SLOTS - 1)) : receive_slot));
      h_landing_end : assert (landing == '0 || landing_end
          == count_t'(u_fetch.receive_beat_q == '0 && u_fetch.receive_chunk_q == '0));
      h_landing_first : assert (!(u_fetch.beat_valid_r1 && u_fetch.beat_exponent_r1)
          || u_fetch.receive_beat_q == 7'd1);
      h_landing_inside : assert (landing == '0 || landing_end != '0 || receive_beats >= 2);
      h_hint_pending : assert (!(landing_end != '0 && u_fetch.hint_write_r2)
          || received - freed >= 2);
      h_issue_position : assert (!u_fetch.issue_active_q
          || issued - count_t'(!u_fetch.need_slot)
          == (count_t'(last_pair_q) - count_t'(u_fetch.issue_pair_q)) * count_t'(RUN_SLOTS)
          + count_t'(u_fetch.issue_slot_q));
      h_issue_slot : assert (!u_fetch.issue_active_q || (u_fetch.issue_slot_q < num_slots_q
          && u_fetch.issue_pair_q <= last_pair_q));
      h_issue_end : assert (u_fetch.issue_active_q || aborted_q || !running_q
          || (issued == total && u_fetch.need_slot));
      h_feed_position : assert (!u_feed.active_q || freed
          == (count_t'(last_pair_q) - count_t'(u_feed.pair_q)) * count_t'(RUN_SLOTS)
          + count_t'(u_feed.slot_q));
      h_feed_slot : assert (!u_feed.active_q || (u_feed.slot_q < num_slots_q
          && u_feed.pair_q <= last_pair_q));
      h_feed_end : assert (u_feed.active_q || aborted_q || !running_q || freed == total);
      h_feed_stopped : assert (u_feed.active_q || aborted_q || reading == '0);
      h_tracked : assert (aborted_q || (offset < filled ? (words_q == WORDS_W'(SEGMENT_WORDS)
          && count_t'(reads_q) == ((offset == '0 && reading != '0) ? feed_reads : '0))
          : offset < received - freed ? (count_t'(words_q) == count_t'(SEGMENT_WORDS)
              - landing_here && reads_q == '0)
          : (offset == received - freed && received < issued) ? (count_t'(words_q)
              == receive_words - landing_here && reads_q == '0)
          : (words_q == '0 && reads_q == '0)));
      // Beats are dropped behind the port register from the first cycle of an abort, so a
      // segment received after that never lands and only the segments handed to the feed
      // and the one whose hint is being written are known to be whole.
      h_abort_quiet : assert (!aborted_q || !u_fetch.beat_valid_r1);
      h_abort_filled : assert (!aborted_q
          || filled + count_t'(u_fetch.hint_write_r2) <= received - freed);
      h_abort_tracked : assert (!aborted_q || (offset < filled ? (words_q
          == WORDS_W'(SEGMENT_WORDS) && count_t'(reads_q)
          == ((offset == '0 && reading != '0) ? feed_reads : '0))
          : offset < filled + count_t'(u_fetch.hint_write_r2) ? (words_q
              == WORDS_W'(SEGMENT_WORDS) && reads_q == '0)
          : reads_q == '0));
    end
  end

  // REACHABILITY
  always_comb begin
    if (started_q && rst_n) begin
      c_first_word : cover (write_here && words_q == '0);
      c_slot_read : cover (read_here && reads_q == '0);
    end
  end

endmodule
