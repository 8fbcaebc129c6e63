// Segment fetch from ctg_cube into the corner-turn ring, with the hint of every segment.
module ctg_dfft_fetch
  import ctg_pkg::*;
  import ctg_dfft_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                start,
    input  logic                                abort,
    input  logic                                buffer,
    input  logic              [     SLOT_W-1:0] num_slots,
    input  logic              [LOG2_SIZE_W-1:0] log2_chirps,
    input  logic              [     PAIR_W-1:0] last_pair,
    output logic                                dfft_cube_rd_req_valid,
    input  logic                                dfft_cube_rd_req_ready,
    output ctg_cube_rd_req_t                    dfft_cube_rd_req,
    input  logic                                cube_dfft_rd_beat_valid,
    input  ctg_cube_rd_beat_t                   cube_dfft_rd_beat,
    input  logic                                feed_fetch_slot_free,
    output logic                                fetch_feed_segment_ready,
    output logic                                ring_wr_en,
    output logic                                ring_wr_bank,
    output logic                                ring_wr_half,
    output logic              [ RING_ROW_W-1:0] ring_wr_row,
    output logic              [RING_WORD_W-1:0] ring_wr_data,
    output logic                                hint_wr_en,
    output logic              [RING_SLOT_W-1:0] hint_wr_slot,
    output logic              [HINT_WORD_W-1:0] hint_wr_data,
    output logic                                fetch_idle
);

  localparam int unsigned OUTSTANDING_W = 10;
  localparam int unsigned CHUNK_W = LOG2_LOOPS_MAX - 5;
  localparam int unsigned CHUNK_BEATS_W = 7;  // 0 for the exponent beat, 1 to 64 for mantissas
  localparam int unsigned NIBBLES = 2 * BEAT_W / 8;  // exponents in an exponent beat
  localparam int unsigned NIBBLE_W = $clog2(NIBBLES);

  typedef logic [1:0][NUM_RX-1:0][HINT_LEN_W-1:0] hint_acc_t;

  // Sizes of the run
  logic small_segment;  // Nc = 16, one exponent beat holds two segments
  logic [CHUNK_W-1:0] last_chunk;
  logic [CHUNK_BEATS_W-1:0] chunk_beats;
  logic [RING_ROW_W-1:0] half_rows;
  logic [RING_SLOT_W-1:0] ring_slots;

  // Issue side
  logic issue_active_q;
  logic [PAIR_W-1:0] issue_pair_q;
  logic [SLOT_W-1:0] issue_slot_q;
  logic [CHUNK_W-1:0] issue_chunk_q;
  logic issue_exponent_q;  // next request is the exponent beat of a chunk
  logic [RING_SLOT_W-1:0] credit_q;
  logic request_valid_q;
  ctg_cube_rd_req_t request_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;

  logic need_slot;
  logic request_load;
  logic request_issue;
  logic request_take;
  logic segment_last_chunk;
  logic run_last_segment;
  logic previous_odd;
  ctg_cube_rd_req_t request_next;

  // Receive side
  logic [2:0] port_valid_q;  // receive position, outstanding count, beat stage
  logic port_last_q;
  logic [BEAT_W-1:0] port_data_q;
  logic [RING_ROW_W-1:0] receive_row_base_q;
  logic [RING_SLOT_W-1:0] receive_hint_slot_q;
  logic [CHUNK_W-1:0] receive_chunk_q;
  logic [CHUNK_BEATS_W-1:0] receive_beat_q;
  logic [SLOT_W-1:0] receive_slot_q;
  logic receive_pair_odd_q;
  logic receive_parity;
  logic receive_segment_end;
  logic [LOG2_LOOPS_MAX-1:0] receive_record;
  logic [CHUNK_BEATS_W-1:0] mantissa_beat;
  logic unused_beat;

  logic beat_valid_r1;
  logic beat_exponent_r1;
  logic beat_half_r1;
  logic beat_bank_r1;
  logic beat_first_r1;  // record 0 of the segment
  logic beat_segment_end_r1;
  logic [RING_ROW_W-1:0] beat_row_r1;
  logic [NIBBLES-1:0] beat_nibble_r1;  // one-hot exponent nibble of the beat
  logic [RING_SLOT_W-1:0] beat_hint_slot_r1;
  logic [BEAT_W-1:0] beat_data_r1;

  logic [BEAT_W-1:0] exponent_bytes_q;
  logic [GEXP_W-1:0] beat_exponent;
  hint_acc_t hint_acc_q;
  logic hint_write_r2;
  logic [RING_SLOT_W-1:0] hint_slot_r2;

  // SIZES
  assign small_segment = (log2_chirps == LOG2_SIZE_W'(LOG2_LOOPS_MIN));
  assign last_chunk = small_segment ? '0 : CHUNK_W'((1 << (log2_chirps - 5)) - 1);
  assign chunk_beats = small_segment ? CHUNK_BEATS_W'(32) : CHUNK_BEATS_W'(64);
  assign half_rows = RING_ROW_W'(1 << (log2_chirps - 1));
  assign ring_slots = RING_SLOT_W'(RING_RECORDS >> log2_chirps);

  // REQUESTS
  // Each chunk of 32 records is asked for as its exponent beat, then its 64 mantissa
  // beats, so one exponent register covers the mantissa beats that follow it.
  assign need_slot = issue_exponent_q && (issue_chunk_q == '0);
  assign segment_last_chunk = (issue_chunk_q == last_chunk);
  assign run_last_segment = (issue_pair_q == '0) && (issue_slot_q == num_slots - 1'b1);
  // A request is formed only while the request register is empty, never in the cycle it is
  // taken, so the cube's ready reaches the valid flop and the count and not the issue state.
  // A request then leaves at most every other cycle, far faster than its beats return.
  assign request_load = !request_valid_q || dfft_cube_rd_req_ready;
  assign request_issue = !request_valid_q && issue_active_q && !abort &&
      (!need_slot || (credit_q != '0));
  assign request_take = request_valid_q && dfft_cube_rd_req_ready;

  // At Nc = 16 an odd segment's exponent bytes sit in the upper half of the beat that
  // starts with the segment before it, and a read must start on a beat boundary.
  assign previous_odd = small_segment && ((issue_pair_q[0] && num_slots[0]) ^ issue_slot_q[0]);

  always_comb begin
    request_next        = '0;
    request_next.buffer = buffer;
    request_next.pair   = issue_pair_q;
    request_next.slot   = issue_slot_q;
    request_next.loop   = LOOP_W'({issue_chunk_q, 5'd0});
    if (issue_exponent_q) begin
      request_next.exponent_plane = 1'b1;
      request_next.beats          = SEGMENT_BEATS_W'(1);
      if (previous_odd) begin
        if (issue_slot_q == '0) begin
          request_next.pair = issue_pair_q - 1'b1;
          request_next.slot = num_slots - 1'b1;
        end else begin
          request_next.slot = issue_slot_q - 1'b1;
        end
      end
    end else begin
      request_next.beats = SEGMENT_BEATS_W'(chunk_beats);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (request_load) begin
      request_valid_q <= request_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (!request_valid_q) begin
      request_q <= request_next;
    end
  end

  assign dfft_cube_rd_req_valid = request_valid_q;
  assign dfft_cube_rd_req       = request_q;

  // ISSUE POSITION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q   <= 1'b0;
      issue_pair_q     <= '0;
      issue_slot_q     <= '0;
      issue_chunk_q    <= '0;
      issue_exponent_q <= 1'b1;
    end else if (start) begin
      issue_active_q   <= 1'b1;
      issue_pair_q     <= last_pair;
      issue_slot_q     <= '0;
      issue_chunk_q    <= '0;
      issue_exponent_q <= 1'b1;
    end else if (abort) begin
      issue_active_q <= 1'b0;
    end else if (request_issue) begin
      issue_exponent_q <= !issue_exponent_q;
      if (!issue_exponent_q) begin
        if (!segment_last_chunk) begin
          issue_chunk_q <= issue_chunk_q + 1'b1;
        end else begin
          issue_chunk_q <= '0;
          if (run_last_segment) begin
            issue_active_q <= 1'b0;
          end else if (issue_slot_q == num_slots - 1'b1) begin
            issue_slot_q <= '0;
            issue_pair_q <= issue_pair_q - 1'b1;
          end else begin
            issue_slot_q <= issue_slot_q + 1'b1;
          end
        end
      end
    end
  end

  // RING SLOT CREDIT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (start) begin
      credit_q <= ring_slots;
    end else if ((request_issue && need_slot) != feed_fetch_slot_free) begin
      credit_q <= feed_fetch_slot_free ? credit_q + 1'b1 : credit_q - 1'b1;
    end
  end

  // OUTSTANDING REQUESTS
  // ctg_cube drops the requests it has not yet issued when the abort rises, so their last
  // beats never come. The count is therefore cleared while stopped, and the beats of issued
  // bursts are dropped as they come. The sequencer abandons the phase only once the cube's
  // read side is idle too, so none of them reaches the next phase.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (abort) begin
      outstanding_q <= '0;
    end else if (request_take != (port_valid_q[1] && port_last_q)) begin
      outstanding_q <= request_take ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  assign fetch_idle = !request_valid_q && (outstanding_q == '0) && !beat_valid_r1 && !hint_write_r2;

  // BEAT PORT REGISTER
  // The beat is registered at the port, and its valid once for each group that it moves, so
  // the port valid loads three flops. The data and last flops load in every cycle and are
  // used only behind a registered valid. A beat in the start cycle belongs to no run. Beats
  // that arrive while stopped are dropped behind the register, where the stop has held since
  // they arrived.
  for (genvar copy = 0; copy < 3; copy++) begin : g_port_valid
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_valid_q[copy] <= 1'b0;
      end else begin
        port_valid_q[copy] <= cube_dfft_rd_beat_valid && !start;
      end
    end
  end

  always_ff @(posedge clk) begin
    port_last_q <= cube_dfft_rd_beat.last;
    port_data_q <= cube_dfft_rd_beat.data;
  end

  // RECEIVE POSITION
  // Beats return in request order, so the receive side follows the issue order on its own.
  assign mantissa_beat = receive_beat_q - 1'b1;
  assign receive_record = LOG2_LOOPS_MAX'({receive_chunk_q, mantissa_beat[5:1]});
  assign receive_parity = (receive_pair_odd_q && num_slots[0]) ^ receive_slot_q[0];
  assign receive_segment_end = (receive_chunk_q == last_chunk) && (receive_beat_q == chunk_beats);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      receive_row_base_q  <= '0;
      receive_hint_slot_q <= '0;
      receive_chunk_q     <= '0;
      receive_beat_q      <= '0;
      receive_slot_q      <= '0;
      receive_pair_odd_q  <= 1'b0;
    end else if (start) begin
      receive_row_base_q  <= '0;
      receive_hint_slot_q <= '0;
      receive_chunk_q     <= '0;
      receive_beat_q      <= '0;
      receive_slot_q      <= '0;
      receive_pair_odd_q  <= last_pair[0];
    end else if (port_valid_q[0]) begin
      if (receive_beat_q != chunk_beats) begin
        receive_beat_q <= receive_beat_q + 1'b1;
      end else begin
        receive_beat_q <= '0;
        if (receive_chunk_q != last_chunk) begin
          receive_chunk_q <= receive_chunk_q + 1'b1;
        end else begin
          receive_chunk_q <= '0;
          receive_row_base_q  <= (receive_row_base_q + half_rows == RING_ROW_W'(RING_ROWS)) ?
                                 '0 : receive_row_base_q + half_rows;
          receive_hint_slot_q <= (receive_hint_slot_q == ring_slots - 1'b1) ?
                                 '0 : receive_hint_slot_q + 1'b1;
          if (receive_slot_q == num_slots - 1'b1) begin
            receive_slot_q     <= '0;
            receive_pair_odd_q <= !receive_pair_odd_q;
          end else begin
            receive_slot_q <= receive_slot_q + 1'b1;
          end
        end
      end
    end
  end

  // An error beat arrives with zero data, which the ring takes like any other beat. The
  // top bit of the mantissa beat count is only reached past a chunk.
  assign unused_beat = ^{cube_dfft_rd_beat.error, mantissa_beat[CHUNK_BEATS_W-1]};

  // BEAT STAGE
  // Beats that arrive while stopped belong to dropped work and are not kept.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_r1 <= 1'b0;
    end else begin
      beat_valid_r1 <= port_valid_q[2] && !abort;
    end
  end

  // The beat registers load in every cycle and are used only behind beat_valid_r1, so no
  // valid flop enables about 350 flops.
  always_ff @(posedge clk) begin
    beat_exponent_r1 <= (receive_beat_q == '0);
    beat_half_r1 <= mantissa_beat[0];
    beat_bank_r1 <= receive_record[log2_chirps-1];
    beat_first_r1 <= (receive_record == '0);
    beat_segment_end_r1 <= receive_segment_end;
    beat_row_r1         <= receive_row_base_q +
                           RING_ROW_W'(receive_record & LOG2_LOOPS_MAX'(half_rows - 1'b1));
    for (int n = 0; n < NIBBLES; n++) begin
      beat_nibble_r1[n] <= NIBBLE_W'(n) == {small_segment ? {receive_parity, receive_record[3:0]}
                                               : receive_record[4:0], mantissa_beat[0]};
    end
    beat_hint_slot_r1 <= receive_hint_slot_q;
    beat_data_r1 <= port_data_q;
  end

  // EXPONENT BEAT
  always_ff @(posedge clk) begin
    if (beat_valid_r1 && beat_exponent_r1) begin
      exponent_bytes_q <= beat_data_r1;
    end
  end

  // The nibble of byte b and half h is picked one-hot, at place 2 b + h, so the byte and
  // half flops do not drive the whole 64-way select.
  always_comb begin
    beat_exponent = '0;
    for (int n = 0; n < NIBBLES; n++) begin
      beat_exponent = beat_exponent | (exponent_bytes_q[4*n+:4] & {4{beat_nibble_r1[n]}});
    end
  end

  // RING WRITE
  assign ring_wr_en   = beat_valid_r1 && !beat_exponent_r1;
  assign ring_wr_bank = beat_bank_r1;
  assign ring_wr_half = beat_half_r1;
  assign ring_wr_row  = beat_row_r1;
  assign ring_wr_data = {beat_exponent, beat_data_r1};

  // HINTS
  // len(mag(m 2^e)) is len(mag(m)) + e for mag(m) > 0, e for m = -1 and 0 for m = 0.
  function automatic logic [HINT_LEN_W-1:0] decoded_length(input logic [MANT_W-1:0] in_phase,
                                                           input logic [MANT_W-1:0] quadrature,
                                                           input logic [GEXP_W-1:0] exponent);
    logic [MANT_W-2:0] magnitude;
    logic              negative;
    logic [       3:0] length;
    logic [GEXP_W-1:0] shift;
    magnitude = (in_phase[MANT_W-1] ? ~in_phase[MANT_W-2:0] : in_phase[MANT_W-2:0]) |
                (quadrature[MANT_W-1] ? ~quadrature[MANT_W-2:0] : quadrature[MANT_W-2:0]);
    negative = in_phase[MANT_W-1] || quadrature[MANT_W-1];
    shift = (exponent > GEXP_W'(8)) ? GEXP_W'(8) : exponent;
    length = '0;
    for (int i = 0; i < MANT_W - 1; i++) begin
      if (magnitude[i]) begin
        length = 4'(i + 1);
      end
    end
    if (magnitude != '0) begin
      return HINT_LEN_W'(length + shift);
    end
    return negative ? HINT_LEN_W'(shift) : '0;
  endfunction

  always_ff @(posedge clk) begin
    if (beat_valid_r1 && !beat_exponent_r1) begin
      for (int r = 0; r < NUM_RX; r++) begin
        logic [HINT_LEN_W-1:0] length;
        length = decoded_length(beat_data_r1[16*r+:8], beat_data_r1[16*r+8+:8], beat_exponent);
        if (beat_first_r1 || (length > hint_acc_q[beat_half_r1][r])) begin
          hint_acc_q[beat_half_r1][r] <= length;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hint_write_r2 <= 1'b0;
    end else begin
      hint_write_r2 <= beat_valid_r1 && !beat_exponent_r1 && beat_segment_end_r1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_r1) begin
      hint_slot_r2 <= beat_hint_slot_r1;
    end
  end

  assign hint_wr_en               = hint_write_r2;
  assign hint_wr_slot             = hint_slot_r2;
  assign hint_wr_data             = hint_acc_q;
  assign fetch_feed_segment_ready = hint_write_r2;

endmodule
