// Proof harness of the angle fetch: requests of each detection, and every beat back to its slot.
module ctg_aoa_fetch_formal
  import ctg_pkg::*;
  import ctg_aoa_pkg::*;
#(
    parameter int unsigned LOG2_CHIRPS = 5,  // Nc of the run, exponent bursts at 16 and 32
    parameter int unsigned RUN_SLOTS   = 3,  // S of the run
    parameter int unsigned COUNT_MAX   = 64,  // detections in the list
    parameter bit          HELPERS     = 1    // the induction's helper assertions
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic                    stop,
    input logic                    buffer,
    input logic [LIST_COUNT_W-1:0] count,
    input logic                    rd_req_ready,
    input logic                    rd_beat_valid,
    input logic [            31:0] mantissa_data,    // free data of a mantissa beat
    input logic [      GEXP_W-1:0] exponent_value,   // in every nibble of an exponent beat
    input logic                    track,            // picks the beat the reference follows
    input logic                    take
);

  // List entry i carries row i and Doppler bin i mod Nc, so every detection has its own
  // place. Beat data is free, and one mantissa beat and one exponent beat of the run are
  // followed to the correction. Every nibble of an exponent beat is equal, so the choice of
  // byte and nibble within the beat is not checked here. At Nc = 16 an exponent beat holds
  // two segments, so a detection has E = ceil(S / 2) exponent beats and queue entries.
  localparam logic BURST = LOG2_CHIRPS <= 5;
  localparam logic PAIRS = LOG2_CHIRPS == 4;
  localparam int unsigned DETECTION_EXPONENTS = PAIRS ? (RUN_SLOTS + 1) / 2 : RUN_SLOTS;
  localparam int unsigned BURST_BEATS = BURST ? DETECTION_EXPONENTS : 1;
  localparam int unsigned DETECTION_BEATS = RUN_SLOTS + DETECTION_EXPONENTS;
  localparam int unsigned DETECTION_REQUESTS = BURST ? RUN_SLOTS + 1 : 2 * RUN_SLOTS;
  localparam int unsigned NUMBER_W = 12;
  localparam int unsigned MANTISSA_GROUPS = AXI_DATA_W / 32;  // select copies of the fetch

  typedef logic [NUMBER_W-1:0] number_t;

  localparam number_t SLOTS = number_t'(RUN_SLOTS);
  localparam number_t EXPONENTS = number_t'(DETECTION_EXPONENTS);

  logic                    started_q = 1'b0;
  logic                    aoa_cfar_rd_valid;
  logic [LIST_INDEX_W-1:0] aoa_cfar_rd_index;
  ctg_detection_t          entry;
  logic                    aoa_cube_rd_req_valid;
  ctg_cube_rd_req_t        aoa_cube_rd_req;
  ctg_cube_rd_beat_t       beat;
  logic                    fetch_slot_valid;
  logic [AXI_DATA_W-1:0]   fetch_slot_mantissas;
  logic [    GEXP_W-1:0]   fetch_slot_exponent;
  logic                    correct_slot_take;
  logic                    fetch_pending_valid;
  ctg_aoa_pending_t        fetch_pending;
  logic                    correct_pending_take;
  logic                    fetch_idle;
  number_t                 detection_q;  // detections the correction has taken
  number_t                 slot_q;       // slots it has taken of the next one

  function automatic logic [MAP_ROW_W-1:0] entry_row(input number_t index);
    return MAP_ROW_W'(index);
  endfunction

  function automatic logic [DBIN_W-1:0] entry_dbin(input number_t index);
    return DBIN_W'(index & number_t'((1 << LOG2_CHIRPS) - 1));
  endfunction

  // At Nc = 16 segment p S of detection i is odd when S is odd and p = i div 2 is odd, and
  // its slot 0 then sits alone in the upper half of the first exponent beat.
  function automatic logic detection_odd(input number_t detection);
    return PAIRS && RUN_SLOTS % 2 == 1 && detection[1];
  endfunction

  // PLACES WITHIN A DETECTION
  // The S + E beats of a detection are the mantissa and then the exponent of each slot, or
  // at Nc = 32 and 16 the mantissa of slot 0, the exponent burst and the other mantissas.
  function automatic logic place_exponent(input number_t place);
    return BURST ? (place >= 1 && place <= EXPONENTS) : place[0];
  endfunction

  // First and last slot that a beat answers
  function automatic number_t place_slot(input number_t place, input logic odd);
    if (BURST) begin
      if (place == '0) return '0;
      if (place > EXPONENTS) return place - EXPONENTS;
      if (PAIRS) return (place == number_t'(1)) ? '0 : 2 * (place - 1'b1) - number_t'(odd);
      return place - 1'b1;
    end
    return place >> 1;
  endfunction

  function automatic number_t place_last_slot(input number_t place, input logic odd);
    number_t last;
    if (BURST && PAIRS && place >= 1 && place <= EXPONENTS) begin
      last = 2 * place - 1'b1 - number_t'(odd);
      return (last >= SLOTS) ? SLOTS - 1'b1 : last;
    end
    return place_slot(place, odd);
  endfunction

  function automatic number_t mantissas_before(input number_t place);
    if (BURST) begin
      return (place == '0) ? '0 : (place <= EXPONENTS) ? number_t'(1) : place - EXPONENTS;
    end
    return (place + 1'b1) >> 1;
  endfunction

  // Slots whose exponent came in the beats before a place
  function automatic number_t exponents_before(input number_t place, input logic odd);
    if (BURST) begin
      if (place <= number_t'(1)) return '0;
      if (place > EXPONENTS) return SLOTS;
      return place_last_slot(place - 1'b1, odd) + 1'b1;
    end
    return place >> 1;
  endfunction

  // Exponent beats, one queue entry each, before a place
  function automatic number_t entries_before(input number_t place);
    if (BURST) begin
      return (place == '0) ? '0 : (place <= EXPONENTS) ? place - 1'b1 : EXPONENTS;
    end
    return place >> 1;
  endfunction

  // Whether exponent entry n of the run holds two slots
  function automatic logic entry_pair(input number_t entry);
    number_t detection;
    number_t place;
    detection = entry / EXPONENTS;
    place = entry - detection * EXPONENTS + 1'b1;
    return PAIRS && place_last_slot(place, detection_odd(detection))
        != place_slot(place, detection_odd(detection));
  endfunction

  // Queue entries the correction has used up after taking k slots of a detection
  function automatic number_t entries_taken(input number_t slots, input logic odd);
    return PAIRS ? (slots + number_t'(odd)) >> 1 : slots;
  endfunction

  // A request is named by its slot and plane, as the fetch's own issue state names it.
  function automatic number_t request_place(input number_t slot, input logic exponent);
    return BURST ? ((slot == '0) ? number_t'(exponent) : slot + 1'b1)
        : 2 * slot + number_t'(exponent);
  endfunction

  function automatic number_t request_first_beat(input number_t slot, input logic exponent);
    return BURST ? ((slot == '0) ? number_t'(exponent) : EXPONENTS + slot)
        : 2 * slot + number_t'(exponent);
  endfunction

  function automatic number_t request_mantissas(input number_t slot, input logic exponent);
    return BURST ? ((slot == '0) ? number_t'(exponent) : slot) : slot + number_t'(exponent);
  endfunction

  function automatic number_t request_exponents(input number_t slot, input logic exponent);
    return BURST ? ((slot == '0) ? '0 : EXPONENTS) : slot;
  endfunction

  // LIST
  // ctg_cfar answers a read two cycles after it is asked.
  logic [1:0]                   read_pipe_q;
  logic [1:0][LIST_INDEX_W-1:0] read_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe_q  <= '0;
      read_index_q <= '0;
    end else begin
      read_pipe_q  <= {read_pipe_q[0], aoa_cfar_rd_valid};
      read_index_q <= {read_index_q[0], aoa_cfar_rd_index};
    end
  end

  always_comb begin
    entry      = '0;
    entry.row  = entry_row(number_t'(read_index_q[1]));
    entry.dbin = entry_dbin(number_t'(read_index_q[1]));
  end

  // MEMORY
  // Beats come back in request order, only for requests taken. The place of a beat within
  // its detection tells its plane, because the fetch asks in a fixed order (checked below).
  logic    request_take;
  number_t owed_q;
  number_t beat_detection_q;  // detection of the next beat
  number_t beat_place_q;      // its place within the detection's S + E beats
  logic    beat_exponent;

  assign request_take  = aoa_cube_rd_req_valid && rd_req_ready;
  assign beat_exponent = place_exponent(beat_place_q);

  always_comb begin
    beat      = '0;
    beat.last = !BURST || !beat_exponent || beat_place_q == EXPONENTS;
    if (beat_exponent) begin
      beat.data = {(AXI_DATA_W / GEXP_W) {exponent_value}};
    end else begin
      beat.data = AXI_DATA_W'(mantissa_data);
    end
    if (owed_q == '0) assume (!rd_beat_valid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q           <= '0;
      beat_detection_q <= '0;
      beat_place_q     <= '0;
    end else begin
      owed_q <= owed_q + (request_take ? number_t'(aoa_cube_rd_req.beats) : '0)
          - number_t'(rd_beat_valid);
      if (start) begin
        beat_detection_q <= '0;
        beat_place_q     <= '0;
      end else if (rd_beat_valid) begin
        if (beat_place_q == number_t'(DETECTION_BEATS - 1)) begin
          beat_detection_q <= beat_detection_q + 1'b1;
          beat_place_q     <= '0;
        end else begin
          beat_place_q <= beat_place_q + 1'b1;
        end
      end
    end
  end

  ctg_aoa_fetch u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .stop(stop),
      .buffer(buffer),
      .num_slots(SLOT_W'(RUN_SLOTS)),
      .log2_chirps(4'(LOG2_CHIRPS)),
      .count(count),
      .aoa_cfar_rd_valid(aoa_cfar_rd_valid),
      .aoa_cfar_rd_index(aoa_cfar_rd_index),
      .cfar_aoa_rd_valid(read_pipe_q[1]),
      .cfar_aoa_rd_entry(entry),
      .aoa_cube_rd_req_valid(aoa_cube_rd_req_valid),
      .aoa_cube_rd_req_ready(rd_req_ready),
      .aoa_cube_rd_req(aoa_cube_rd_req),
      .cube_aoa_rd_beat_valid(rd_beat_valid),
      .cube_aoa_rd_beat(beat),
      .fetch_slot_valid(fetch_slot_valid),
      .fetch_slot_mantissas(fetch_slot_mantissas),
      .fetch_slot_exponent(fetch_slot_exponent),
      .correct_slot_take(correct_slot_take),
      .fetch_pending_valid(fetch_pending_valid),
      .fetch_pending(fetch_pending),
      .correct_pending_take(correct_pending_take),
      .fetch_idle(fetch_idle)
  );

  // RESET IN THE FIRST CYCLE
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // PHASE
  // A phase starts once the previous one has ended or stopped, with the fetch idle and every
  // beat of an earlier phase back, and with at most COUNT_MAX detections. The count and the
  // buffer hold for the phase, and the stop level holds until the next start.
  logic                    running_q;
  logic                    stopped_q;
  logic [LIST_COUNT_W-1:0] count_q;
  logic                    buffer_q;
  logic                    checked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      stopped_q <= 1'b0;
      count_q   <= '0;
      buffer_q  <= 1'b0;
    end else if (start) begin
      running_q <= 1'b1;
      stopped_q <= 1'b0;
      count_q   <= count;
      buffer_q  <= buffer;
    end else if (stop) begin
      stopped_q <= 1'b1;
    end
  end

  assign checked = started_q && rst_n && running_q && !stopped_q;

  always_comb begin
    if (start) begin
      assume (fetch_idle && owed_q == '0 && !stop && count <= LIST_COUNT_W'(COUNT_MAX));
      assume (!running_q || stopped_q || detection_q == number_t'(count_q));
    end
    if (running_q && !start) assume (count == count_q && buffer == buffer_q);
    if (stopped_q && !start) assume (stop);
  end

  // CORRECTION
  // Like ctg_aoa_correct, the consumer takes a slot only with the detection at the head of
  // the pending queue, and takes that detection with its last slot.
  assign correct_slot_take    = take && fetch_slot_valid && fetch_pending_valid && !stop;
  assign correct_pending_take = correct_slot_take && slot_q == number_t'(RUN_SLOTS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detection_q <= '0;
      slot_q      <= '0;
    end else if (start) begin
      detection_q <= '0;
      slot_q      <= '0;
    end else if (correct_slot_take) begin
      slot_q <= correct_pending_take ? '0 : slot_q + 1'b1;
      if (correct_pending_take) detection_q <= detection_q + 1'b1;
    end
  end

  // REFERENCE
  // Requests of the run in order: detection, slot and plane of the next one
  number_t request_detection_q;
  number_t request_slot_q;
  logic    request_exponent_q;
  logic    request_last;

  assign request_last = request_slot_q == number_t'(RUN_SLOTS - 1)
      && (BURST ? (RUN_SLOTS == 1 ? request_exponent_q : !request_exponent_q)
                : request_exponent_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_detection_q <= '0;
      request_slot_q      <= '0;
      request_exponent_q  <= 1'b0;
    end else if (start) begin
      request_detection_q <= '0;
      request_slot_q      <= '0;
      request_exponent_q  <= 1'b0;
    end else if (request_take) begin
      if (request_last) begin
        request_detection_q <= request_detection_q + 1'b1;
        request_slot_q      <= '0;
        request_exponent_q  <= 1'b0;
      end else if (BURST && request_slot_q == '0 && !request_exponent_q) begin
        request_exponent_q <= 1'b1;
      end else if (BURST) begin
        request_exponent_q <= 1'b0;
        request_slot_q     <= request_slot_q + 1'b1;
      end else begin
        request_exponent_q <= !request_exponent_q;
        if (request_exponent_q) request_slot_q <= request_slot_q + 1'b1;
      end
    end
  end

  // Slots are numbered through the run, detection by detection. The followed beats keep
  // their slot number and data until the correction takes that slot.
  number_t beat_slot;
  number_t taken_slots;
  logic    mantissa_tracked_q;
  number_t mantissa_detection_q;
  number_t mantissa_place_q;
  number_t mantissa_beat_q;
  number_t mantissa_slot_q;
  logic [31:0] mantissa_data_q;
  logic    exponent_tracked_q;
  number_t exponent_detection_q;
  number_t exponent_place_q;
  number_t exponent_beat_q;
  number_t exponent_entry_q;
  number_t exponent_slot_q;
  number_t exponent_last_slot_q;
  logic [GEXP_W-1:0] exponent_value_q;
  logic    track_beat;

  assign beat_slot   = beat_detection_q * RUN_SLOTS
      + place_slot(beat_place_q, detection_odd(beat_detection_q));
  assign taken_slots = detection_q * RUN_SLOTS + slot_q;
  assign track_beat  = checked && !start && !stop && rd_beat_valid && track;
  assign mantissa_beat_q = mantissa_detection_q * DETECTION_BEATS + mantissa_place_q;
  assign mantissa_slot_q = mantissa_detection_q * RUN_SLOTS + place_slot(mantissa_place_q, 1'b0);
  assign exponent_beat_q = exponent_detection_q * DETECTION_BEATS + exponent_place_q;
  assign exponent_entry_q = exponent_detection_q * DETECTION_EXPONENTS
      + entries_before(exponent_place_q);
  assign exponent_slot_q = exponent_detection_q * RUN_SLOTS
      + place_slot(exponent_place_q, detection_odd(exponent_detection_q));
  assign exponent_last_slot_q = exponent_detection_q * RUN_SLOTS
      + place_last_slot(exponent_place_q, detection_odd(exponent_detection_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mantissa_tracked_q <= 1'b0;
      exponent_tracked_q <= 1'b0;
    end else if (start) begin
      mantissa_tracked_q <= 1'b0;
      exponent_tracked_q <= 1'b0;
    end else if (track_beat) begin
      if (!beat_exponent) mantissa_tracked_q <= 1'b1;
      if (beat_exponent) exponent_tracked_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (track_beat && !beat_exponent && !mantissa_tracked_q) begin
      mantissa_detection_q <= beat_detection_q;
      mantissa_place_q     <= beat_place_q;
      mantissa_data_q <= mantissa_data;
    end
    if (track_beat && beat_exponent && !exponent_tracked_q) begin
      exponent_detection_q <= beat_detection_q;
      exponent_place_q     <= beat_place_q;
      exponent_value_q <= exponent_value;
    end
  end

  // PROPERTIES
  logic [MAP_ROW_W-1:0] request_row;
  logic [ DBIN_W-1:0]   request_dbin;
  number_t              mantissas_arrived;
  number_t              exponents_arrived;

  assign request_row  = entry_row(request_detection_q);
  assign request_dbin = entry_dbin(request_detection_q);
  assign mantissas_arrived = beat_detection_q * RUN_SLOTS + mantissas_before(beat_place_q);
  assign exponents_arrived = beat_detection_q * RUN_SLOTS
      + exponents_before(beat_place_q, detection_odd(beat_detection_q));

  always_comb begin
    if (checked) begin
      a_request_of_detection : assert (!aoa_cube_rd_req_valid
          || (request_detection_q < number_t'(count_q)
              && aoa_cube_rd_req.buffer == buffer_q
              && aoa_cube_rd_req.pair == PAIR_W'(request_row >> 1)
              && aoa_cube_rd_req.loop == LOOP_W'(request_dbin)
              && aoa_cube_rd_req.slot == SLOT_W'(request_slot_q)
              && aoa_cube_rd_req.exponent_plane == request_exponent_q
              && aoa_cube_rd_req.half == (!request_exponent_q && request_row[0])
              && aoa_cube_rd_req.beats == SEGMENT_BEATS_W'(request_exponent_q ? BURST_BEATS : 1)));
      a_pending_in_order : assert (!correct_slot_take
          || (fetch_pending.index == LIST_INDEX_W'(detection_q)
              && fetch_pending.dbin == entry_dbin(detection_q)));
      a_slot_received : assert (!correct_slot_take
          || (mantissas_arrived > taken_slots && exponents_arrived > taken_slots));
      a_mantissa_of_slot : assert (!(correct_slot_take && mantissa_tracked_q
          && mantissa_slot_q == taken_slots) || fetch_slot_mantissas[31:0] == mantissa_data_q);
      a_exponent_of_slot : assert (!(correct_slot_take && exponent_tracked_q
          && exponent_slot_q <= taken_slots && taken_slots <= exponent_last_slot_q)
          || fetch_slot_exponent == exponent_value_q);
    end
  end

  // HELPERS
  // These tie the reference to the fetch's own state and to the queue models so that an
  // induction closes. They are not rules of the interface and have no concurrent form.
  // The fetch registers each beat before its receive state and queues take it, so the
  // counts of beats received stop at the beat in that stage.
  if (HELPERS) begin : g_helpers
    number_t list_pops_q;  // detections the fetch has finished asking for

    // The request after the one offered, which the entry behind it must hold
    number_t              next_detection;
    number_t              next_slot;
    logic                 next_exponent;
    logic [MAP_ROW_W-1:0] next_row;
    logic [ DBIN_W-1:0]   next_dbin;
    ctg_cube_rd_req_t     queued_request;

    always_comb begin
      next_detection = request_detection_q;
      next_slot      = request_slot_q;
      next_exponent  = request_exponent_q;
      if (request_last) begin
        next_detection = request_detection_q + 1'b1;
        next_slot      = '0;
        next_exponent  = 1'b0;
      end else if (BURST && request_slot_q == '0 && !request_exponent_q) begin
        next_exponent = 1'b1;
      end else if (BURST) begin
        next_exponent = 1'b0;
        next_slot     = request_slot_q + 1'b1;
      end else begin
        next_exponent = !request_exponent_q;
        if (request_exponent_q) next_slot = request_slot_q + 1'b1;
      end
    end

    assign next_row       = entry_row(next_detection);
    assign next_dbin      = entry_dbin(next_detection);
    assign queued_request = u_dut.request_q[!u_dut.request_read_q];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        list_pops_q <= '0;
      end else if (start) begin
        list_pops_q <= '0;
      end else if (u_dut.list_pop) begin
        list_pops_q <= list_pops_q + 1'b1;
      end
    end

    number_t issue_slot;
    number_t issue_requests;
    number_t taken_requests;
    number_t requested_beats;
    number_t received_beats;
    number_t issued_mantissas;
    number_t issued_exponents;
    number_t issued_detections;
    number_t entries;
    number_t reads;
    number_t list_level;
    number_t pending_level;
    number_t mantissa_level;
    number_t exponent_level;
    number_t receive_place;
    number_t stage_detection;
    number_t stage_place;
    number_t mantissas_received;
    number_t exponents_received;
    number_t taken_entries;
    logic    stage_odd;
    logic    take_odd;

    assign stage_detection = (u_dut.beat_valid_q && beat_place_q == '0) ? beat_detection_q - 1'b1
        : beat_detection_q;
    assign stage_place = !u_dut.beat_valid_q ? beat_place_q
        : (beat_place_q == '0) ? number_t'(DETECTION_BEATS - 1) : beat_place_q - 1'b1;
    assign mantissas_received = stage_detection * RUN_SLOTS + mantissas_before(stage_place);
    assign stage_odd = detection_odd(stage_detection);
    assign take_odd = detection_odd(detection_q);
    assign exponents_received = stage_detection * DETECTION_EXPONENTS + entries_before(stage_place);
    assign taken_entries = detection_q * DETECTION_EXPONENTS + entries_taken(slot_q, take_odd);

    always_comb begin
      issue_slot        = number_t'(u_dut.issue_slot_q);
      issue_requests    = list_pops_q * DETECTION_REQUESTS
          + request_place(issue_slot, u_dut.issue_exponent_q);
      taken_requests    = request_detection_q * DETECTION_REQUESTS
          + request_place(request_slot_q, request_exponent_q);
      requested_beats   = request_detection_q * DETECTION_BEATS
          + request_first_beat(request_slot_q, request_exponent_q);
      received_beats    = beat_detection_q * DETECTION_BEATS + beat_place_q;
      issued_mantissas  = list_pops_q * RUN_SLOTS
          + request_mantissas(issue_slot, u_dut.issue_exponent_q);
      issued_exponents  = list_pops_q * DETECTION_EXPONENTS
          + request_exponents(issue_slot, u_dut.issue_exponent_q);
      issued_detections = list_pops_q
          + number_t'(u_dut.issue_slot_q != '0 || u_dut.issue_exponent_q);
      entries           = number_t'(u_dut.entry_index_q);
      reads             = number_t'(u_dut.read_index_q);
      list_level        = number_t'(u_dut.list_level);
      pending_level     = number_t'(u_dut.pending_level);
      mantissa_level    = number_t'(u_dut.mantissa_level);
      exponent_level    = number_t'(u_dut.exponent_level);
      receive_place     = BURST ? (u_dut.receive_exponent_q
          ? entries_taken(number_t'(u_dut.receive_slot_q), stage_odd) + 1'b1
          : (u_dut.receive_slot_q == '0) ? '0 : EXPONENTS + number_t'(u_dut.receive_slot_q))
          : 2 * number_t'(u_dut.receive_slot_q) + number_t'(u_dut.receive_exponent_q);
    end

    always_comb begin
      if (checked) begin
        h_ranges : assert (count_q <= LIST_COUNT_W'(COUNT_MAX)
            && detection_q <= number_t'(count_q) && request_detection_q <= number_t'(count_q)
            && beat_detection_q <= number_t'(count_q) && list_pops_q <= number_t'(count_q)
            && slot_q < number_t'(RUN_SLOTS) && request_slot_q < number_t'(RUN_SLOTS)
            && issue_slot < number_t'(RUN_SLOTS) && beat_place_q < number_t'(DETECTION_BEATS)
            && 32'(u_dut.receive_slot_q) < RUN_SLOTS
            && (!BURST || request_slot_q == '0 || !request_exponent_q)
            && (!BURST || issue_slot == '0 || !u_dut.issue_exponent_q));
        h_list_count : assert (reads <= number_t'(count_q) && list_pops_q + list_level == entries
            && reads == entries + number_t'(u_dut.read_pipe_q[0]) + number_t'(u_dut.read_pipe_q[1]));
        h_list_credit : assert (number_t'(u_dut.list_credit_q) + list_level
            + number_t'(u_dut.read_pipe_q[0]) + number_t'(u_dut.read_pipe_q[1])
            == number_t'(LIST_QUEUE_DEPTH));
        h_list_reads : assert ((!u_dut.read_pipe_q[1] || number_t'(read_index_q[1]) == entries)
            && (!u_dut.read_pipe_q[0]
                || number_t'(read_index_q[0]) == entries + number_t'(u_dut.read_pipe_q[1])));
        h_issue : assert (issue_requests == taken_requests + number_t'(u_dut.request_full_q[0])
            + number_t'(u_dut.request_full_q[1]));
        h_queued_request : assert (u_dut.request_full_q != 2'b11
            || (next_detection < number_t'(count_q)
                && queued_request.buffer == buffer_q
                && queued_request.pair == PAIR_W'(next_row >> 1)
                && queued_request.loop == LOOP_W'(next_dbin)
                && queued_request.slot == SLOT_W'(next_slot)
                && queued_request.exponent_plane == next_exponent
                && queued_request.half == (!next_exponent && next_row[0])
                && queued_request.beats == SEGMENT_BEATS_W'(next_exponent ? BURST_BEATS : 1)));
        h_owed : assert (received_beats + owed_q == requested_beats
            && received_beats <= requested_beats);
        h_receive : assert (receive_place == stage_place
            && (!u_dut.beat_valid_q || received_beats != '0)
            && (!BURST || !u_dut.receive_exponent_q
                || number_t'(u_dut.receive_slot_q) == place_slot(stage_place, stage_odd)));
        h_issue_head : assert (list_level != '0 || (issue_slot == '0 && !u_dut.issue_exponent_q));
        h_pending_level : assert (detection_q + pending_level == issued_detections);
        h_mantissa_level : assert (taken_slots + mantissa_level == mantissas_received);
        h_mantissa_empty : assert (u_dut.mantissa_empty_q == {MANTISSA_GROUPS{mantissa_level == '0}});
        h_exponent_level : assert (taken_entries + exponent_level == exponents_received);
        h_exponent_second : assert (u_dut.exponent_second_q == (PAIRS && slot_q != '0
            && ((slot_q + number_t'(take_odd)) & number_t'(1)) != '0));
        h_mantissa_credit : assert (number_t'(u_dut.mantissa_credit_q) + issued_mantissas
            == taken_slots + number_t'(BEAT_QUEUE_DEPTH)
            && u_dut.mantissa_credit_q <= CREDIT_W'(BEAT_QUEUE_DEPTH));
        h_exponent_credit : assert (number_t'(u_dut.exponent_credit_q) + issued_exponents
            == taken_entries + number_t'(EXPONENT_QUEUE_DEPTH)
            && u_dut.exponent_credit_q <= EXPONENT_CREDIT_W'(EXPONENT_QUEUE_DEPTH));
        h_received : assert (mantissas_received <= issued_mantissas
            && exponents_received <= issued_exponents);
        h_tracked_mantissa : assert (!mantissa_tracked_q || (mantissa_detection_q <= beat_detection_q
            && mantissa_beat_q < received_beats
            && mantissa_place_q < number_t'(DETECTION_BEATS) && !place_exponent(mantissa_place_q)
            && ((u_dut.beat_valid_q && mantissa_beat_q == received_beats - 1'b1)
                ? u_dut.beat_data_q == AXI_DATA_W'(mantissa_data_q)
                : (mantissa_slot_q < mantissas_received && (mantissa_slot_q < taken_slots
                    || u_dut.u_mantissas.entry_q[mantissa_slot_q - taken_slots]
                        == mantissa_data_q)))));
        h_tracked_exponent : assert (!exponent_tracked_q || (exponent_detection_q <= beat_detection_q
            && exponent_beat_q < received_beats
            && exponent_place_q < number_t'(DETECTION_BEATS) && place_exponent(exponent_place_q)
            && ((u_dut.beat_valid_q && exponent_beat_q == received_beats - 1'b1)
                ? u_dut.beat_data_q == {(AXI_DATA_W / GEXP_W) {exponent_value_q}}
                : (exponent_entry_q < exponents_received && (exponent_entry_q < taken_entries
                    || u_dut.u_exponents.entry_q[exponent_entry_q - taken_entries][7:0]
                        == {2{exponent_value_q}})))));
      end
    end

    // The request buffer's pointers agree with its full flags at all times.
    always_comb begin
      if (started_q && rst_n) begin
        h_request_order : assert ((u_dut.request_full_q == 2'b00 || u_dut.request_full_q == 2'b11)
            ? u_dut.request_read_q == u_dut.request_write_q
            : (u_dut.request_full_q[u_dut.request_read_q]
                && u_dut.request_write_q != u_dut.request_read_q));
      end
    end

    // Before the first phase and after a stop the fetch is empty and asks for nothing.
    always_comb begin
      if (started_q && rst_n && (!running_q || stopped_q)) begin
        h_quiet : assert (list_level == '0 && u_dut.read_pipe_q == '0 && u_dut.list_credit_q == '0
            && (running_q || (owed_q == '0 && u_dut.request_full_q == '0 && !u_dut.beat_valid_q)));
      end
    end

    // Entries of the list queue and of the pending queue, in list order
    ctg_aoa_detection_t list_entry    [LIST_QUEUE_DEPTH];
    ctg_aoa_pending_t   pending_entry [DETECTION_QUEUE_DEPTH];

    for (genvar i = 0; i < LIST_QUEUE_DEPTH; i++) begin : g_list
      assign list_entry[i] = ctg_aoa_detection_t'(u_dut.u_list.entry_q[i]);
      always_comb begin
        if (checked && number_t'(i) < list_level) begin
          h_list_entry : assert (number_t'(list_entry[i].index) == list_pops_q + number_t'(i)
              && list_entry[i].row == entry_row(list_pops_q + number_t'(i))
              && list_entry[i].dbin == entry_dbin(list_pops_q + number_t'(i)));
        end
      end
    end

    // At Nc = 16 each exponent entry carries whether it holds two slots
    for (genvar i = 0; i < EXPONENT_QUEUE_DEPTH; i++) begin : g_exponent
      always_comb begin
        if (checked && number_t'(i) < exponent_level) begin
          h_exponent_entry : assert (ctg_aoa_exponents_t'(u_dut.u_exponents.entry_q[i]).pair
              == entry_pair(taken_entries + number_t'(i)));
        end
      end
    end

    // At Nc = 16 each place of a burst still to come carries the half of its slot 0
    number_t tag_detection;

    assign tag_detection = stage_detection + number_t'(stage_place > EXPONENTS);

    always_comb begin
      if (PAIRS && checked) begin
        h_tag_level : assert (tag_detection + number_t'(u_dut.tag_level)
            == list_pops_q + number_t'(u_dut.issue_slot_q != '0));
        // The queue model may offer a new head a cycle late, which is never when an
        // exponent beat needs it.
        h_tag_offered : assert (u_dut.tag_level == '0 || u_dut.u_tag.out_valid_q
            || !(u_dut.beat_valid_q && u_dut.receive_exponent_q));
      end
    end

    for (genvar i = 0; i < EXPONENT_QUEUE_DEPTH; i++) begin : g_tag
      always_comb begin
        if (PAIRS && checked && number_t'(i) < number_t'(u_dut.tag_level)) begin
          h_tag_entry : assert (ctg_aoa_exp_tag_t'(u_dut.u_tag.entry_q[i]).byte_index[4]
              == detection_odd(tag_detection + number_t'(i)));
        end
      end
    end

    for (genvar i = 0; i < DETECTION_QUEUE_DEPTH; i++) begin : g_pending
      assign pending_entry[i] = ctg_aoa_pending_t'(u_dut.u_pending.entry_q[i]);
      always_comb begin
        if (checked && number_t'(i) < pending_level) begin
          h_pending_entry : assert (number_t'(pending_entry[i].index) == detection_q + number_t'(i)
              && pending_entry[i].dbin == entry_dbin(detection_q + number_t'(i)));
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (started_q && rst_n && running_q) begin
      c_second_detection : cover (correct_pending_take && detection_q == number_t'(1));
    end
  end

endmodule
