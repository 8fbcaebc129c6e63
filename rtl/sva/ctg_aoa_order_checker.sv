// Checker of the angle fetch: every beat reaches the correction with the detection and slot that asked for it.
module ctg_aoa_order_checker
  import ctg_pkg::*;
  import ctg_aoa_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       start,
    input logic                       stop,
    input logic                       request_issue,
    input logic [   LIST_INDEX_W-1:0] issue_index,
    input logic                       aoa_cube_rd_req_valid,
    input logic                       aoa_cube_rd_req_ready,
    input logic [         SLOT_W-1:0] request_slot,
    input logic                       request_exponent,
    input logic [SEGMENT_BEATS_W-1:0] request_beats,
    input logic                       cube_aoa_rd_beat_valid,
    input logic [     AXI_DATA_W-1:0] beat_data,
    input logic                       correct_slot_take,
    input logic [     AXI_DATA_W-1:0] fetch_slot_mantissas,
    input logic                       correct_pending_take,
    input logic [   LIST_INDEX_W-1:0] pending_index
);

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  // Requests taken wait here with their detection until their last beat. Each beat kept by
  // the fetch is copied into a queue of its plane with the detection and slot it answers,
  // and the correction must take the heads of both queues together, for the detection at
  // the head of the pending queue and its next slot.
  localparam int unsigned DEPTH = 64;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef struct packed {
    logic [LIST_INDEX_W-1:0]    index;
    logic [SLOT_W-1:0]          slot;
    logic                       exponent;
    logic [SEGMENT_BEATS_W-1:0] beats;
  } request_t;

  typedef struct packed {
    logic [LIST_INDEX_W-1:0] index;
    logic [SLOT_W-1:0]       slot;
    logic [AXI_DATA_W-1:0]   data;
  } beat_t;

  logic     [   LIST_INDEX_W-1:0] presented_index_q;
  request_t                       request_q                                         [DEPTH];
  logic     [          PTR_W-1:0] request_write_q;
  logic     [          PTR_W-1:0] request_read_q;
  logic     [SEGMENT_BEATS_W-1:0] beat_count_q;  // beats back of the oldest request
  beat_t                          mantissa_q                                        [DEPTH];
  logic     [          PTR_W-1:0] mantissa_write_q;
  logic     [          PTR_W-1:0] mantissa_read_q;
  beat_t                          exponent_q                                        [DEPTH];
  logic     [          PTR_W-1:0] exponent_write_q;
  logic     [          PTR_W-1:0] exponent_read_q;
  logic     [         SLOT_W-1:0] take_slot_q;
  logic     [   LIST_INDEX_W-1:0] next_detection_q;

  request_t                       oldest;
  logic                           request_take;
  logic                           request_done;
  logic                           keep;
  beat_t                          arriving;

  assign request_take = aoa_cube_rd_req_valid && aoa_cube_rd_req_ready;
  assign oldest = request_q[request_read_q];
  assign request_done = cube_aoa_rd_beat_valid && beat_count_q == oldest.beats - 1'b1;
  assign keep = cube_aoa_rd_beat_valid && !stop;
  assign arriving = '{
          index: oldest.index,
          slot: oldest.slot + SLOT_W'(beat_count_q),
          data: beat_data
      };

  always_ff @(posedge clk) begin
    if (request_issue) presented_index_q <= issue_index;
    if (request_take) begin
      request_q[request_write_q] <= '{
          index: presented_index_q,
          slot: request_slot,
          exponent: request_exponent,
          beats: request_beats
      };
    end
    if (keep && !oldest.exponent) mantissa_q[mantissa_write_q] <= arriving;
    if (keep && oldest.exponent) exponent_q[exponent_write_q] <= arriving;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_write_q  <= '0;
      request_read_q   <= '0;
      beat_count_q     <= '0;
      mantissa_write_q <= '0;
      mantissa_read_q  <= '0;
      exponent_write_q <= '0;
      exponent_read_q  <= '0;
      take_slot_q      <= '0;
      next_detection_q <= '0;
    end else begin
      if (request_take) request_write_q <= request_write_q + 1'b1;
      if (request_done) begin
        request_read_q <= request_read_q + 1'b1;
        beat_count_q   <= '0;
      end else if (cube_aoa_rd_beat_valid) begin
        beat_count_q <= beat_count_q + 1'b1;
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
        if (keep && oldest.exponent) exponent_write_q <= exponent_write_q + 1'b1;
        if (correct_slot_take) begin
          mantissa_read_q <= mantissa_read_q + 1'b1;
          exponent_read_q <= exponent_read_q + 1'b1;
          take_slot_q     <= correct_pending_take ? '0 : take_slot_q + 1'b1;
        end
        if (correct_pending_take) next_detection_q <= next_detection_q + 1'b1;
      end
    end
  end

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
        && mantissa_q[mantissa_read_q].data == fetch_slot_mantissas)
  else $error("the correction took a beat of another detection or slot");

  a_detections_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    correct_slot_take |-> pending_index == next_detection_q)
  else $error("detections reached the correction out of list order");

  /* verilator lint_on SYNCASYNCNET */

endmodule
