// Checker of the angle fetch: every beat reaches the correction with the detection and slot that asked for it.
module ctg_aoa_order_checker
  import ctg_pkg::*;
  import ctg_aoa_pkg::*;
#(
    parameter int unsigned MANTISSA_W = AXI_DATA_W  // low beat bits the fetch keeps
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                start,
    input logic                                stop,
    input logic                                seq_be_abort,
    input logic                                buffer,
    input logic             [      SLOT_W-1:0] num_slots,
    input logic             [             3:0] log2_chirps,
    input logic             [LIST_COUNT_W-1:0] count,
    input logic                                aoa_cfar_rd_valid,
    input logic             [LIST_INDEX_W-1:0] aoa_cfar_rd_index,
    input logic             [   MAP_ROW_W-1:0] entry_row,
    input logic             [      DBIN_W-1:0] entry_dbin,
    input logic                                request_issue,
    input logic             [LIST_INDEX_W-1:0] issue_index,
    input logic                                aoa_cube_rd_req_valid,
    input logic                                aoa_cube_rd_req_ready,
    input ctg_cube_rd_req_t                    aoa_cube_rd_req,
    input logic                                cube_aoa_rd_beat_valid,
    input logic             [  AXI_DATA_W-1:0] beat_data,
    input logic                                correct_slot_take,
    input logic             [  MANTISSA_W-1:0] fetch_slot_mantissas,
    input logic             [      GEXP_W-1:0] fetch_slot_exponent,
    input logic                                correct_pending_take,
    input logic             [LIST_INDEX_W-1:0] pending_index
);

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  // Requests that ctg_cube keeps wait here with their detection until their last beat. Each beat kept by
  // the fetch is copied into a queue of its plane with the detection and slot it answers,
  // and the correction must take the heads of both queues together, for the detection at
  // the head of the pending queue and its next slot. At Nc = 16 an exponent beat answers
  // two slots when its first slot is in the lower half, and is then queued once per slot.
  localparam int unsigned DEPTH = 64;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LIST_ENTRIES = 1 << LIST_INDEX_W;

  typedef struct packed {
    logic [LIST_INDEX_W-1:0]    index;
    logic [SLOT_W-1:0]          slot;
    logic                       exponent;
    logic                       odd;       // segment p S is odd
    logic [SEGMENT_BEATS_W-1:0] beats;
  } request_t;

  typedef struct packed {
    logic [LIST_INDEX_W-1:0] index;
    logic [SLOT_W-1:0]       slot;
    logic [GEXP_W-1:0]       exponent;
    logic [AXI_DATA_W-1:0]   data;
  } beat_t;

  logic [1:0][LIST_INDEX_W-1:0] issued_index_q;  // offered, then behind it
  logic [1:0] issued_count_q;
  logic [1:0][LIST_INDEX_W-1:0] issued_index;
  logic [1:0] issued_count;
  request_t request_q[DEPTH];
  logic [PTR_W-1:0] request_write_q;
  logic [PTR_W-1:0] request_read_q;
  logic [SEGMENT_BEATS_W-1:0] beat_count_q;  // beats back of the oldest request
  logic [SLOT_W-1:0] beat_slot_q;  // slots answered so far by the oldest request
  beat_t mantissa_q[DEPTH];
  logic [PTR_W-1:0] mantissa_write_q;
  logic [PTR_W-1:0] mantissa_read_q;
  beat_t exponent_q[DEPTH];
  logic [PTR_W-1:0] exponent_write_q;
  logic [PTR_W-1:0] exponent_read_q;
  logic [SLOT_W-1:0] take_slot_q;
  logic [LIST_INDEX_W-1:0] next_detection_q;
  logic [MAP_ROW_W-1:0] entry_row_q[LIST_ENTRIES];  // list entries read, by index
  logic [DBIN_W-1:0] entry_dbin_q[LIST_ENTRIES];

  request_t oldest;
  logic cube_abort_q;  // ctg_cube's registered abort
  logic request_take;
  logic request_kept;
  logic request_done;
  logic keep;
  logic pairs;
  logic arriving_upper;
  logic arriving_pair;
  logic [SLOT_W-1:0] arriving_slot;
  logic arriving_high;  // bin 2p + 1
  logic [4:0] arriving_dbin;  // low bits of the bin, its byte place
  beat_t arriving;
  beat_t arriving_second;

  // Expected exponent of a slot: byte d of its beat, or of its half at Nc = 16
  function automatic logic [GEXP_W-1:0] exponent_of(input logic [AXI_DATA_W-1:0] data,
                                                    input logic pair_mode, input logic upper,
                                                    input logic [4:0] dbin, input logic high);
    logic [4:0] place;
    logic [7:0] exponent_byte;
    place = pair_mode ? {upper, dbin[3:0]} : dbin[4:0];
    exponent_byte = data[8*place+:8];
    return high ? exponent_byte[7:4] : exponent_byte[3:0];
  endfunction

  assign request_take = aoa_cube_rd_req_valid && aoa_cube_rd_req_ready;

  // ctg_cube registers the abort at its port, as the unit does, and drops a request taken
  // under it. That is the request held in the fetch's buffer, taken in the stop's first
  // cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cube_abort_q <= 1'b0;
    end else begin
      cube_abort_q <= seq_be_abort;
    end
  end

  assign request_kept = request_take && !cube_abort_q;
  assign oldest = request_q[request_read_q];
  assign request_done = cube_aoa_rd_beat_valid && beat_count_q == oldest.beats - 1'b1;
  assign keep = cube_aoa_rd_beat_valid && !stop;
  assign pairs = log2_chirps == 4'd4;
  assign arriving_slot = oldest.slot + beat_slot_q;
  assign arriving_upper = oldest.odd ^ beat_slot_q[0];
  assign arriving_pair = pairs && oldest.exponent && !arriving_upper
      && arriving_slot != num_slots - 1'b1;
  assign arriving_high = entry_row_q[oldest.index][0];
  assign arriving_dbin = entry_dbin_q[oldest.index][4:0];
  assign arriving = '{
          index: oldest.index,
          slot: arriving_slot,
          exponent: exponent_of(beat_data, pairs, arriving_upper, arriving_dbin, arriving_high),
          data: beat_data
      };
  assign arriving_second = '{
          index: oldest.index,
          slot: arriving_slot + 1'b1,
          exponent: exponent_of(beat_data, 1'b1, 1'b1, arriving_dbin, arriving_high),
          data: beat_data
      };

  // The fetch offers its requests from a two-entry buffer, so the detection of each request
  // issued waits here until the request is taken. A stop drops the request not yet offered.
  always_comb begin
    issued_index = issued_index_q;
    issued_count = issued_count_q;
    if (request_take) begin
      issued_index[0] = issued_index_q[1];
      issued_count    = issued_count_q - 1'b1;
    end
    if (stop) begin
      issued_count = (issued_count_q != '0 && !request_take) ? 2'd1 : 2'd0;
    end else if (request_issue) begin
      issued_index[issued_count[0]] = issue_index;
      issued_count = issued_count + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_count_q <= '0;
    end else begin
      issued_count_q <= issued_count;
    end
  end

  always_ff @(posedge clk) begin
    issued_index_q <= issued_index;
  end

  always_ff @(posedge clk) begin
    if (request_kept) begin
      request_q[request_write_q] <= '{
          index: issued_index_q[0],
          slot: aoa_cube_rd_req.slot,
          exponent: aoa_cube_rd_req.exponent_plane,
          odd: aoa_cube_rd_req.pair[0] && num_slots[0],
          beats: aoa_cube_rd_req.beats
      };
    end
    if (keep && !oldest.exponent) mantissa_q[mantissa_write_q] <= arriving;
    if (keep && oldest.exponent) exponent_q[exponent_write_q] <= arriving;
    if (keep && arriving_pair) exponent_q[exponent_write_q+1'b1] <= arriving_second;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_write_q  <= '0;
      request_read_q   <= '0;
      beat_count_q     <= '0;
      beat_slot_q      <= '0;
      mantissa_write_q <= '0;
      mantissa_read_q  <= '0;
      exponent_write_q <= '0;
      exponent_read_q  <= '0;
      take_slot_q      <= '0;
      next_detection_q <= '0;
    end else begin
      // Requests that ctg_cube still held in its request stages at the abort are dropped
      // there too, and get no beat. Every beat of a stopped phase is back before the next
      // start, which therefore forgets the requests still waiting.
      if (start) begin
        request_write_q <= '0;
        request_read_q  <= '0;
        beat_count_q    <= '0;
        beat_slot_q     <= '0;
      end else begin
        if (request_kept) request_write_q <= request_write_q + 1'b1;
        if (request_done) begin
          request_read_q <= request_read_q + 1'b1;
          beat_count_q   <= '0;
          beat_slot_q    <= '0;
        end else if (cube_aoa_rd_beat_valid) begin
          beat_count_q <= beat_count_q + 1'b1;
          beat_slot_q  <= beat_slot_q + SLOT_W'(arriving_pair) + 1'b1;
        end
      end
      if (start || stop) begin
        mantissa_write_q <= '0;
        mantissa_read_q  <= '0;
        exponent_write_q <= '0;
        exponent_read_q  <= '0;
        take_slot_q      <= '0;
        next_detection_q <= '0;
      end else begin
        if (keep && !oldest.exponent) mantissa_write_q <= mantissa_write_q + 1'b1;
        if (keep && oldest.exponent) begin
          exponent_write_q <= exponent_write_q + PTR_W'(arriving_pair) + 1'b1;
        end
        if (correct_slot_take) begin
          mantissa_read_q <= mantissa_read_q + 1'b1;
          exponent_read_q <= exponent_read_q + 1'b1;
          take_slot_q     <= correct_pending_take ? '0 : take_slot_q + 1'b1;
        end
        if (correct_pending_take) next_detection_q <= next_detection_q + 1'b1;
      end
    end
  end

  // LIST ENTRIES AND REQUEST ORDER
  // ctg_cfar answers a list read two cycles later, as the fetch expects. The entries read are
  // kept by index, and every request taken in a phase must be the next of the sequence
  // below: per detection in list order, the mantissa then the exponent of each slot, or at
  // Nc = 32 and 16 the mantissa of slot 0, one exponent burst and the other mantissas. The
  // burst is S beats at Nc = 32 and ceil(S / 2) at Nc = 16.
  logic [             1:0] list_pipe_q;
  logic [LIST_INDEX_W-1:0] list_index_q       [2];
  logic                    checking_q;
  logic [LIST_COUNT_W-1:0] expect_detection_q;
  logic [      SLOT_W-1:0] expect_slot_q;
  logic                    expect_exponent_q;
  logic                    burst;
  logic                    expect_last;
  logic [   MAP_ROW_W-1:0] expect_row;
  logic [      DBIN_W-1:0] expect_dbin;

  assign burst = log2_chirps <= 4'd5;
  assign expect_last = expect_slot_q == num_slots - 1'b1
      && (burst ? (num_slots == SLOT_W'(1) ? expect_exponent_q : !expect_exponent_q)
                : expect_exponent_q);
  assign expect_row = entry_row_q[expect_detection_q[LIST_INDEX_W-1:0]];
  assign expect_dbin = entry_dbin_q[expect_detection_q[LIST_INDEX_W-1:0]];

  always_ff @(posedge clk) begin
    list_index_q[0] <= aoa_cfar_rd_index;
    list_index_q[1] <= list_index_q[0];
    if (list_pipe_q[1]) begin
      entry_row_q[list_index_q[1]]  <= entry_row;
      entry_dbin_q[list_index_q[1]] <= entry_dbin;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_pipe_q        <= '0;
      checking_q         <= 1'b0;
      expect_detection_q <= '0;
      expect_slot_q      <= '0;
      expect_exponent_q  <= 1'b0;
    end else begin
      list_pipe_q <= {list_pipe_q[0], aoa_cfar_rd_valid};
      if (start) begin
        checking_q         <= 1'b1;
        expect_detection_q <= '0;
        expect_slot_q      <= '0;
        expect_exponent_q  <= 1'b0;
      end else if (stop) begin
        checking_q <= 1'b0;
      end else if (request_take) begin
        if (expect_last) begin
          expect_detection_q <= expect_detection_q + 1'b1;
          expect_slot_q      <= '0;
          expect_exponent_q  <= 1'b0;
        end else if (burst && expect_slot_q == '0 && !expect_exponent_q) begin
          expect_exponent_q <= 1'b1;
        end else if (burst) begin
          expect_exponent_q <= 1'b0;
          expect_slot_q     <= expect_slot_q + 1'b1;
        end else begin
          expect_exponent_q <= !expect_exponent_q;
          if (expect_exponent_q) expect_slot_q <= expect_slot_q + 1'b1;
        end
      end
    end
  end

  a_offer_of_issue :
  assert property (@(posedge clk) disable iff (!rst_n) aoa_cube_rd_req_valid == (issued_count_q != '0))
  else $error("request offered without one issued, or issued and not offered");

  a_request_of_detection :
  assert property (@(posedge clk) disable iff (!rst_n)
    request_take && checking_q && !stop |-> expect_detection_q < count
        && aoa_cube_rd_req.buffer == buffer
        && aoa_cube_rd_req.pair == PAIR_W'(expect_row >> 1)
        && aoa_cube_rd_req.loop == LOOP_W'(expect_dbin)
        && aoa_cube_rd_req.slot == expect_slot_q
        && aoa_cube_rd_req.exponent_plane == expect_exponent_q
        && aoa_cube_rd_req.half == (!expect_exponent_q && expect_row[0])
        && aoa_cube_rd_req.beats == (!(burst && expect_exponent_q) ? SEGMENT_BEATS_W'(1)
            : pairs ? SEGMENT_BEATS_W'((SEGMENT_BEATS_W'(num_slots) + 1'b1) >> 1)
            : SEGMENT_BEATS_W'(num_slots)))
  else $error("angle read of another detection, slot or plane than the one due");

  a_beat_answers_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    cube_aoa_rd_beat_valid |-> request_read_q != request_write_q)
  else $error("angle beat without a request taken");

  a_slot_of_detection :
  assert property (@(posedge clk) disable iff (!rst_n)
    correct_slot_take |-> mantissa_read_q != mantissa_write_q
        && exponent_read_q != exponent_write_q
        && mantissa_q[mantissa_read_q].index == pending_index
        && exponent_q[exponent_read_q].index == pending_index
        && mantissa_q[mantissa_read_q].slot == take_slot_q
        && exponent_q[exponent_read_q].slot == take_slot_q
        && mantissa_q[mantissa_read_q].data[MANTISSA_W-1:0] == fetch_slot_mantissas
        && exponent_q[exponent_read_q].exponent == fetch_slot_exponent)
  else $error("the correction took a beat of another detection or slot");

  a_detections_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    correct_slot_take |-> pending_index == next_detection_q)
  else $error("detections reached the correction out of list order");

  /* verilator lint_on SYNCASYNCNET */

endmodule
