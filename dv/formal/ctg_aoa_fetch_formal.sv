// Proof harness of the angle fetch: requests of each detection, and every beat back to its slot.
module ctg_aoa_fetch_formal
  import ctg_pkg::*;
  import ctg_aoa_pkg::*;
#(
    parameter int unsigned LOG2_CHIRPS = 5,  // Nc of the run, exponent bursts at 32
    parameter int unsigned RUN_SLOTS   = 3,  // S of the run
    parameter int unsigned COUNT_MAX   = 64  // detections in the list
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic                    stop,
    input logic                    buffer,
    input logic [LIST_COUNT_W-1:0] count,
    input logic                    rd_req_ready,
    input logic                    rd_beat_valid,
    input logic                    take
);

  // List entry i carries row i and Doppler bin i mod Nc, so every detection has its own
  // place. Beat b of the run (from 0) carries b in its low bits as a mantissa beat, and
  // b mod 16 in every nibble as an exponent beat.
  localparam logic BURST = LOG2_CHIRPS == 5;
  localparam int unsigned DETECTION_BEATS = 2 * RUN_SLOTS;
  localparam int unsigned NUMBER_W = 12;

  typedef logic [NUMBER_W-1:0] number_t;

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
  number_t beat_place_q;      // its place within the detection's 2 S beats
  number_t beat_number;
  logic    beat_exponent;

  assign request_take = aoa_cube_rd_req_valid && rd_req_ready;
  assign beat_number  = beat_detection_q * DETECTION_BEATS + beat_place_q;
  assign beat_exponent = BURST ? (beat_place_q >= 1 && beat_place_q <= RUN_SLOTS)
      : beat_place_q[0];

  always_comb begin
    beat      = '0;
    beat.last = !BURST || !beat_exponent || beat_place_q == number_t'(RUN_SLOTS);
    if (beat_exponent) begin
      beat.data = {(AXI_DATA_W / 4) {beat_number[3:0]}};
    end else begin
      beat.data = AXI_DATA_W'(beat_number);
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
  // beat of an earlier phase back, and with at most COUNT_MAX detections. The count and the buffer hold for the phase, and the stop level
  // holds until the next start.
  logic                    running_q;
  logic                    stopped_q;
  logic [LIST_COUNT_W-1:0] count_q;
  logic                    buffer_q;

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
  // Beat numbers of slot k of detection d: mantissa then exponent slot by slot, or at
  // Nc = 32 the mantissa of slot 0, the exponent burst and the other mantissas.
  function automatic number_t mantissa_beat(input number_t detection, input number_t slot);
    if (BURST) begin
      return detection * DETECTION_BEATS + ((slot == '0) ? '0 : number_t'(RUN_SLOTS) + slot);
    end
    return detection * DETECTION_BEATS + 2 * slot;
  endfunction

  function automatic number_t exponent_beat(input number_t detection, input number_t slot);
    if (BURST) begin
      return detection * DETECTION_BEATS + 1 + slot;
    end
    return detection * DETECTION_BEATS + 2 * slot + 1;
  endfunction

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

  // PROPERTIES
  logic [MAP_ROW_W-1:0] request_row;
  logic [ DBIN_W-1:0]   request_dbin;

  assign request_row  = entry_row(request_detection_q);
  assign request_dbin = entry_dbin(request_detection_q);

  always_comb begin
    if (started_q && rst_n && running_q && !stopped_q) begin
      a_request_of_detection : assert (!aoa_cube_rd_req_valid
          || (request_detection_q < number_t'(count_q)
              && aoa_cube_rd_req.buffer == buffer_q
              && aoa_cube_rd_req.pair == PAIR_W'(request_row >> 1)
              && aoa_cube_rd_req.loop == LOOP_W'(request_dbin)
              && aoa_cube_rd_req.slot == SLOT_W'(request_slot_q)
              && aoa_cube_rd_req.exponent_plane == request_exponent_q
              && aoa_cube_rd_req.half == (!request_exponent_q && request_row[0])
              && aoa_cube_rd_req.beats == SEGMENT_BEATS_W'((BURST && request_exponent_q)
                  ? RUN_SLOTS : 1)));
      a_pending_in_order : assert (!correct_slot_take
          || (fetch_pending.index == LIST_INDEX_W'(detection_q)
              && fetch_pending.dbin == entry_dbin(detection_q)));
      a_mantissa_of_slot : assert (!correct_slot_take
          || number_t'(fetch_slot_mantissas) == mantissa_beat(detection_q, slot_q));
      a_exponent_of_slot : assert (!correct_slot_take
          || fetch_slot_exponent == GEXP_W'(exponent_beat(detection_q, slot_q)));
    end
  end

  // REACHABILITY
  always_comb begin
    if (started_q && rst_n && running_q) begin
      c_second_detection : cover (correct_pending_take && detection_q == number_t'(1));
    end
  end

endmodule
