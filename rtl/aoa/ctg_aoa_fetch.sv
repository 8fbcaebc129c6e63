// Angle fetch: list reads, cube read requests for every slot of each detection and the beats back.
module ctg_aoa_fetch
  import ctg_pkg::*;
  import ctg_aoa_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = BEAT_QUEUE_DEPTH,  // mantissa beats
    parameter int unsigned MANTISSA_W  = AXI_DATA_W         // low beat bits kept
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic                    stop,
    input logic                    buffer,
    input logic [      SLOT_W-1:0] num_slots,
    input logic [             3:0] log2_chirps,
    input logic [LIST_COUNT_W-1:0] count,

    // LIST READ PORT
    output logic                              aoa_cfar_rd_valid,
    output logic           [LIST_INDEX_W-1:0] aoa_cfar_rd_index,
    input  logic                              cfar_aoa_rd_valid,
    input  ctg_detection_t                    cfar_aoa_rd_entry,

    // CUBE READS
    output logic              aoa_cube_rd_req_valid,
    input  logic              aoa_cube_rd_req_ready,
    output ctg_cube_rd_req_t  aoa_cube_rd_req,
    input  logic              cube_aoa_rd_beat_valid,
    input  ctg_cube_rd_beat_t cube_aoa_rd_beat,

    // TOWARD THE CORRECTION
    output logic                              fetch_slot_valid,
    output logic             [MANTISSA_W-1:0] fetch_slot_mantissas,
    output logic             [    GEXP_W-1:0] fetch_slot_exponent,
    input  logic                              correct_slot_take,
    output logic                              fetch_pending_valid,
    output ctg_aoa_pending_t                  fetch_pending,
    input  logic                              correct_pending_take,
    output logic                              fetch_idle
);

  localparam int unsigned LIST_LEVEL_W = $clog2(LIST_QUEUE_DEPTH + 1);
  localparam int unsigned BEAT_LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned EXPONENT_LEVEL_W = $clog2(EXPONENT_QUEUE_DEPTH + 1);
  localparam int unsigned PENDING_LEVEL_W = $clog2(DETECTION_QUEUE_DEPTH + 1);
  localparam int unsigned GROUP_W = 32;  // mantissa bits per select copy
  localparam int unsigned GROUPS = (MANTISSA_W + GROUP_W - 1) / GROUP_W;

  logic                                       clear;

  // List reads
  logic               [     LIST_COUNT_W-1:0] read_index_q;
  logic               [     LIST_LEVEL_W-1:0] list_credit_q;
  logic               [                  1:0] read_pipe_q;
  logic               [     LIST_INDEX_W-1:0] entry_index_q;
  logic                                       list_read;
  logic                                       list_push;
  ctg_aoa_detection_t                         list_in;
  logic                                       list_valid;
  ctg_aoa_detection_t                         list_head;
  logic                                       list_pop;

  // Requests
  logic               [                  1:0] request_full_q;
  ctg_cube_rd_req_t   [                  1:0] request_q;
  logic                                       request_write_q;  // entry written next
  logic                                       request_read_q;  // entry offered
  logic                                       request_room;
  logic                                       request_take;
  logic               [           SLOT_W-1:0] issue_slot_q;
  logic                                       issue_exponent_q;
  logic               [         CREDIT_W-1:0] mantissa_credit_q;
  logic               [EXPONENT_CREDIT_W-1:0] exponent_credit_q;
  logic                                       exponent_burst;
  logic                                       exponent_pairs;
  logic                                       request_issue;
  logic                                       issue_first;
  logic                                       issue_last;
  logic                                       issue_after_burst;
  logic               [EXPONENT_CREDIT_W-1:0] issue_exponents;
  logic                                       credit_ok;
  logic                                       pending_room;
  logic                                       first_segment_odd;
  ctg_cube_rd_req_t                           request_next;
  ctg_aoa_exp_tag_t                           tag_in;
  ctg_aoa_pending_t                           pending_in;
  logic                                       pending_in_ready;

  // Beats
  logic                                       receive_exponent_q;
  logic               [           SLOT_W-1:0] receive_slot_q;
  logic                                       receive_after_burst;
  logic                                       receive_burst_end;
  logic                                       beat_valid_q;
  logic               [       AXI_DATA_W-1:0] beat_data_q;
  logic                                       beat_take;
  logic                                       mantissa_beat;
  logic                                       mantissa_direct;  // beat stage to the correction
  logic                                       mantissa_push;
  logic                                       mantissa_pop;
  logic               [     BEAT_LEVEL_W-1:0] mantissa_level_next;
  logic               [           GROUPS-1:0] mantissa_empty_q;  // select copies, queue empty
  logic               [       MANTISSA_W-1:0] mantissa_head;
  logic                                       exponent_push;
  logic                                       tag_valid;
  ctg_aoa_exp_tag_t                           tag_head;
  logic                                       receive_upper;
  logic                                       receive_pair;
  logic               [                  4:0] tag_byte_index;
  logic               [                  4:0] first_byte_index;
  logic               [                  7:0] first_byte;
  logic               [                  7:0] second_byte;
  ctg_aoa_exponents_t                         exponent_in;
  logic                                       mantissa_valid;
  logic                                       exponent_valid;
  ctg_aoa_exponents_t                         exponent_head;
  logic                                       exponent_second_q;  // head's first slot taken
  logic                                       exponent_pop;

  logic               [     LIST_LEVEL_W-1:0] list_level;
  logic               [     BEAT_LEVEL_W-1:0] mantissa_level;
  logic               [ EXPONENT_LEVEL_W-1:0] exponent_level;
  logic               [ EXPONENT_LEVEL_W-1:0] tag_level;
  logic               [  PENDING_LEVEL_W-1:0] pending_level;
  logic                                       list_in_ready;
  logic                                       mantissa_in_ready;
  logic                                       exponent_in_ready;
  logic                                       tag_in_ready;
  logic                                       unused_fifo;

  assign clear = start || stop;

  // LIST READS
  // A read is asked only with room for its entry, which returns two cycles later.
  assign list_read = !stop && (read_index_q != count) && (list_credit_q != '0);
  assign list_push = read_pipe_q[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index_q  <= '0;
      read_pipe_q   <= '0;
      entry_index_q <= '0;
    end else if (clear) begin
      read_index_q  <= start ? '0 : count;
      read_pipe_q   <= '0;
      entry_index_q <= '0;
    end else begin
      read_pipe_q <= {read_pipe_q[0], list_read};
      if (list_read) begin
        read_index_q <= read_index_q + 1'b1;
      end
      if (list_push) begin
        entry_index_q <= entry_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_credit_q <= '0;
    end else if (clear) begin
      list_credit_q <= start ? LIST_LEVEL_W'(LIST_QUEUE_DEPTH) : '0;
    end else if (list_read != list_pop) begin
      list_credit_q <= list_read ? list_credit_q - 1'b1 : list_credit_q + 1'b1;
    end
  end

  assign aoa_cfar_rd_valid = list_read;
  assign aoa_cfar_rd_index = read_index_q[LIST_INDEX_W-1:0];

  assign list_in = '{
          index: entry_index_q,
          row: cfar_aoa_rd_entry.row,
          dbin: cfar_aoa_rd_entry.dbin
      };

  ctg_fifo_sync #(
      .WIDTH($bits(ctg_aoa_detection_t)),
      .DEPTH(LIST_QUEUE_DEPTH)
  ) u_list (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (list_push),
      .in_ready (list_in_ready),
      .in_data  (list_in),
      .out_valid(list_valid),
      .out_ready(list_pop),
      .out_data (list_head),
      .level    (list_level)
  );

  // REQUESTS
  // Each slot is asked for as its mantissa beat, then its exponent beat, so the beats
  // alternate on return. At Nc = 32 and 16 the exponent bytes of a detection's slots sit in
  // consecutive beats, so the mantissa of slot 0 is followed by one exponent burst and then by
  // the mantissas of the other slots. The burst is S beats at Nc = 32, and ceil(S / 2) at
  // Nc = 16, where a beat holds two segments. Credits hold room for every beat in the queues.
  assign exponent_burst = log2_chirps <= 4'd5;
  assign exponent_pairs = log2_chirps == 4'd4;
  assign issue_first = (issue_slot_q == '0) && !issue_exponent_q;
  assign issue_after_burst = exponent_burst && (issue_slot_q != '0);
  assign issue_last = (issue_slot_q == num_slots - 1'b1) && (issue_exponent_q ^ issue_after_burst);
  assign issue_exponents = exponent_pairs
      ? (EXPONENT_CREDIT_W'(num_slots) + EXPONENT_CREDIT_W'(1)) >> 1
      : exponent_burst ? EXPONENT_CREDIT_W'(num_slots) : EXPONENT_CREDIT_W'(1);
  // A mantissa credit that the correction returns is used in the same cycle, because the
  // credits set the fetch rate on small grids and a registered return adds a cycle to every
  // round trip.
  assign credit_ok = issue_exponent_q ? (exponent_credit_q >= issue_exponents)
      : (mantissa_credit_q != '0 || correct_slot_take);
  assign pending_room = pending_level != PENDING_LEVEL_W'(DETECTION_QUEUE_DEPTH);
  assign request_issue = request_room && list_valid && !stop && credit_ok
      && (!issue_first || pending_room);
  assign list_pop = request_issue && issue_last;

  // At Nc = 16 the exponent bytes of an odd segment (p S + t) sit in the upper half of the beat.
  assign first_segment_odd = list_head.row[1] && num_slots[0];

  always_comb begin
    request_next = '0;
    request_next.buffer = buffer;
    request_next.exponent_plane = issue_exponent_q;
    request_next.pair = PAIR_W'(list_head.row[MAP_ROW_W-1:1]);
    request_next.slot = issue_slot_q;
    request_next.loop = LOOP_W'(list_head.dbin);
    request_next.half = !issue_exponent_q && list_head.row[0];
    request_next.beats = SEGMENT_BEATS_W'(issue_exponent_q ? issue_exponents : EXPONENT_CREDIT_W'(1));
  end

  // At Nc = 16 bit 4 of the place is the half of slot 0
  assign tag_byte_index = exponent_pairs ? {first_segment_odd, list_head.dbin[3:0]}
      : list_head.dbin[4:0];

  assign tag_in = '{byte_index: tag_byte_index, high: list_head.row[0]};

  // Requests leave through a two-entry buffer. An entry is written only when it is empty at
  // the start of the cycle, so the ready of ctg_cube moves the read side and the full flags
  // alone, and requests still leave back to back. A stop drops the entry not yet offered,
  // while the one offered is held until ctg_cube takes it.
  assign request_room = !request_full_q[request_write_q];
  assign request_take = request_full_q[request_read_q] && aoa_cube_rd_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_full_q  <= '0;
      request_write_q <= 1'b0;
      request_read_q  <= 1'b0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (request_issue && request_write_q == 1'(e)) begin
          request_full_q[e] <= 1'b1;
        end else if (request_take && request_read_q == 1'(e)) begin
          request_full_q[e] <= 1'b0;
        end else if (stop && request_read_q != 1'(e)) begin
          request_full_q[e] <= 1'b0;
        end
      end
      if (stop) begin
        request_write_q <= request_full_q[request_read_q] ? !request_read_q : request_read_q;
      end else if (request_issue) begin
        request_write_q <= !request_write_q;
      end
      if (request_take) begin
        request_read_q <= !request_read_q;
      end
    end
  end

  for (genvar e = 0; e < 2; e++) begin : g_request
    always_ff @(posedge clk) begin
      if (request_issue && request_write_q == 1'(e)) begin
        request_q[e] <= request_next;
      end
    end
  end

  assign aoa_cube_rd_req_valid = request_full_q[request_read_q];
  assign aoa_cube_rd_req = request_q[request_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_slot_q     <= '0;
      issue_exponent_q <= 1'b0;
    end else if (clear) begin
      issue_slot_q     <= '0;
      issue_exponent_q <= 1'b0;
    end else if (request_issue) begin
      issue_exponent_q <= !issue_exponent_q && !issue_after_burst;
      if (issue_exponent_q || issue_after_burst) begin
        issue_slot_q <= issue_last ? '0 : issue_slot_q + 1'b1;
      end
    end
  end

  // CREDITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mantissa_credit_q <= '0;
      exponent_credit_q <= '0;
    end else if (clear) begin
      mantissa_credit_q <= start ? CREDIT_W'(QUEUE_DEPTH) : '0;
      exponent_credit_q <= start ? EXPONENT_CREDIT_W'(EXPONENT_QUEUE_DEPTH) : '0;
    end else begin
      if ((request_issue && !issue_exponent_q) != correct_slot_take) begin
        mantissa_credit_q <= correct_slot_take ? mantissa_credit_q + 1'b1 : mantissa_credit_q - 1'b1;
      end
      if ((request_issue && issue_exponent_q) || exponent_pop) begin
        exponent_credit_q <= exponent_credit_q + EXPONENT_CREDIT_W'(exponent_pop)
            - ((request_issue && issue_exponent_q) ? issue_exponents : '0);
      end
    end
  end

  // DETECTIONS IN FLIGHT
  assign pending_in = '{index: list_head.index, dbin: list_head.dbin};

  ctg_fifo_sync #(
      .WIDTH($bits(ctg_aoa_pending_t)),
      .DEPTH(DETECTION_QUEUE_DEPTH)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (request_issue && issue_first),
      .in_ready (pending_in_ready),
      .in_data  (pending_in),
      .out_valid(fetch_pending_valid),
      .out_ready(correct_pending_take),
      .out_data (fetch_pending),
      .level    (pending_level)
  );

  // EXPONENT PLACES
  ctg_fifo_sync #(
      .WIDTH($bits(ctg_aoa_exp_tag_t)),
      .DEPTH(EXPONENT_QUEUE_DEPTH)
  ) u_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (request_issue && issue_exponent_q),
      .in_ready (tag_in_ready),
      .in_data  (tag_in),
      .out_valid(tag_valid),
      .out_ready(exponent_push && receive_burst_end),
      .out_data (tag_head),
      .level    (tag_level)
  );

  // BEATS
  // A beat is registered before the receive state and the queues take it, so the valid and
  // the data from ctg_cube load only this stage. Its queue place was counted as a credit
  // when the request was issued, so the extra cycle never overfills a queue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= cube_aoa_rd_beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    beat_data_q <= cube_aoa_rd_beat.data;
  end

  // Beats that arrive after a stop belong to dropped work and are not kept. An error beat
  // carries zero data and is used as it is. The beats return in request order, and the
  // receive state walks the same sequence, with the slot counting the slots of a burst. At
  // Nc = 16 a beat whose first slot is in the lower half also holds the next slot, if any.
  assign beat_take = beat_valid_q && !stop;
  assign mantissa_beat = beat_take && !receive_exponent_q;
  assign exponent_push = beat_take && receive_exponent_q;
  assign receive_after_burst = exponent_burst && (receive_slot_q != '0);
  assign receive_upper = tag_head.byte_index[4] ^ receive_slot_q[0];
  assign receive_pair = exponent_pairs && !receive_upper && (receive_slot_q != num_slots - 1'b1);
  assign receive_burst_end = !exponent_burst
      || (receive_slot_q + SLOT_W'(receive_pair) == num_slots - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      receive_exponent_q <= 1'b0;
      receive_slot_q     <= '0;
    end else if (clear) begin
      receive_exponent_q <= 1'b0;
      receive_slot_q     <= '0;
    end else if (beat_take) begin
      if (receive_exponent_q) begin
        receive_exponent_q <= !receive_burst_end;
        if (!receive_burst_end) begin
          receive_slot_q <= receive_slot_q + SLOT_W'(receive_pair) + 1'b1;
        end else begin
          receive_slot_q <= (exponent_burst && (num_slots != SLOT_W'(1))) ? SLOT_W'(1) : '0;
        end
      end else begin
        receive_exponent_q <= !receive_after_burst;
        if (receive_after_burst) begin
          receive_slot_q <= (receive_slot_q == num_slots - 1'b1) ? '0 : receive_slot_q + 1'b1;
        end
      end
    end
  end

  assign first_byte_index = {
    exponent_pairs ? receive_upper : tag_head.byte_index[4], tag_head.byte_index[3:0]
  };
  assign first_byte = beat_data_q[8*first_byte_index+:8];
  assign second_byte = beat_data_q[8*{1'b1, tag_head.byte_index[3:0]}+:8];
  assign exponent_in = '{
          pair: receive_pair,
          second: tag_head.high ? second_byte[7:4] : second_byte[3:0],
          first: tag_head.high ? first_byte[7:4] : first_byte[3:0]
      };

  // MANTISSA QUEUE
  // A mantissa beat that finds the queue empty is offered to the correction from the beat
  // stage, and enters the queue only if the correction does not take it in that cycle. The
  // credit loop is then one cycle shorter, which sets the fetch rate on small grids. Each
  // 32-bit group of the offered word picks the stage or the queue head with its own kept
  // copy of the queue's empty state, so no single net selects the whole beat.
  assign mantissa_direct = mantissa_beat && (mantissa_level == '0);
  assign mantissa_push = mantissa_beat && !(mantissa_direct && correct_slot_take);
  assign mantissa_pop = mantissa_valid && correct_slot_take;
  assign mantissa_level_next = clear ? '0
      : mantissa_level + BEAT_LEVEL_W'(mantissa_push) - BEAT_LEVEL_W'(mantissa_pop);

  ctg_fifo_sync #(
      .WIDTH(MANTISSA_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_mantissas (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (mantissa_push),
      .in_ready (mantissa_in_ready),
      .in_data  (beat_data_q[MANTISSA_W-1:0]),
      .out_valid(mantissa_valid),
      .out_ready(correct_slot_take),
      .out_data (mantissa_head),
      .level    (mantissa_level)
  );

  for (genvar g = 0; g < GROUPS; g++) begin : g_mantissa_group
    localparam int unsigned LOW = g * GROUP_W;
    localparam int unsigned BITS = (MANTISSA_W - LOW < GROUP_W) ? MANTISSA_W - LOW : GROUP_W;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mantissa_empty_q[g] <= 1'b1;
      end else begin
        mantissa_empty_q[g] <= mantissa_level_next == '0;
      end
    end

    assign fetch_slot_mantissas[LOW+:BITS] = mantissa_empty_q[g] ? beat_data_q[LOW+:BITS]
        : mantissa_head[LOW+:BITS];
  end

  // An entry of two slots is popped with its second slot.
  assign exponent_pop = correct_slot_take && (!exponent_head.pair || exponent_second_q);

  ctg_fifo_sync #(
      .WIDTH($bits(ctg_aoa_exponents_t)),
      .DEPTH(EXPONENT_QUEUE_DEPTH)
  ) u_exponents (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (exponent_push),
      .in_ready (exponent_in_ready),
      .in_data  (exponent_in),
      .out_valid(exponent_valid),
      .out_ready(exponent_pop),
      .out_data (exponent_head),
      .level    (exponent_level)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exponent_second_q <= 1'b0;
    end else if (clear) begin
      exponent_second_q <= 1'b0;
    end else if (correct_slot_take) begin
      exponent_second_q <= exponent_head.pair && !exponent_second_q;
    end
  end

  assign fetch_slot_exponent = exponent_second_q ? exponent_head.second : exponent_head.first;

  assign fetch_slot_valid = (mantissa_valid || mantissa_direct) && exponent_valid;

  // IDLE
  // A request already presented is held until ctg_cube takes it, also under a stop.
  assign fetch_idle = (request_full_q == '0) && (read_pipe_q == '0) && !beat_valid_q;

  // The credits imply the queue levels and input readiness. A beat's last and error flags and
  // the list entry's fields other than the row and the bin are not used.
  assign unused_fifo = ^{list_level, list_in_ready, mantissa_level, mantissa_in_ready,
                         exponent_level, exponent_in_ready, pending_in_ready, tag_level, tag_in_ready, tag_valid,
                         cube_aoa_rd_beat.last, cube_aoa_rd_beat.error, cfar_aoa_rd_valid,
                         cfar_aoa_rd_entry.power, cfar_aoa_rd_entry.estimate,
                         cfar_aoa_rd_entry.lead_dropped, cfar_aoa_rd_entry.lag_dropped};

endmodule
