// Checker bound to ctg_aoa.
module ctg_aoa_checker
  import ctg_pkg::*;
  import ctg_aoa_pkg::*;
#(
    parameter int unsigned CORRECT_STAGES = 10,
    parameter int unsigned MACS = LANES,
    parameter int unsigned MANTISSA_QUEUE_DEPTH = BEAT_QUEUE_DEPTH
) (
    input logic                                                            clk,
    input logic                                                            rst_n,
    input logic                                                            seq_aoa_start,
    input logic                                                            seq_be_abort,
    input logic             [           SLOT_W-1:0]                        num_slots,
    input logic             [                  3:0]                        log2_chirps,
    input logic                                                            aoa_seq_done,
    input logic                                                            aoa_seq_idle,
    input logic                                                            aoa_seq_busy,
    input logic                                                            seq_aoa_table_req,
    input logic                                                            aoa_cube_rd_req_valid,
    input logic                                                            aoa_cube_rd_req_ready,
    input ctg_cube_rd_req_t                                                aoa_cube_rd_req,
    input logic                                                            aoa_cfar_rd_valid,
    input logic                                                            out_aoa_rd_valid,
    input logic                                                            fetch_stop,
    input logic             [     LIST_COUNT_W-1:0]                        fetch_read_index,
    input logic             [     LIST_COUNT_W-1:0]                        fetch_count,
    input logic                                                            list_push,
    input logic                                                            list_in_ready,
    input logic                                                            cfar_rd_valid,
    input logic                                                            pending_push,
    input logic                                                            pending_in_ready,
    input logic                                                            mantissa_beat,
    input logic                                                            mantissa_push,
    input logic                                                            mantissa_queue_empty,
    input logic             [   (8*MACS+31)/32-1:0]                        mantissa_select_empty,
    input logic                                                            mantissa_in_ready,
    input logic                                                            exponent_push,
    input logic                                                            exponent_in_ready,
    input logic                                                            tag_valid,
    input logic             [         CREDIT_W-1:0]                        mantissa_credit,
    input logic             [EXPONENT_CREDIT_W-1:0]                        exponent_credit,
    input logic                                                            z_wr_en,
    input logic             [     Z_ROW_ADDR_W-1:0]                        z_wr_addr,
    input logic                                                            beam_running,
    input logic             [           BANK_W-1:0]                        beam_bank,
    input logic                                                            beam_ready_in,
    input logic             [           BANK_W-1:0]                        beam_ready_bank,
    input logic             [            BANKS-1:0]                        beam_ready,
    input logic                                                            peak_handoff,
    input logic                                                            peak_reading,
    input logic             [                  1:0]                        peak_step,
    input logic             [             MACS-1:0][3:0]                   beam_product_load,
    input logic                                                            beam_product_valid,
    input logic             [                  1:0]                        beam_acc_load,
    input logic                                                            beam_acc_valid,
    input logic             [           MACS/2-1:0][1:0][CORRECT_STAGES:1] correct_load,
    input logic             [     CORRECT_STAGES:1]                        correct_valid,
    input logic                                                            power_write_agrees
);

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  // CHANNEL RULES
  ctg_handshake_checker #(
      .WIDTH($bits(ctg_cube_rd_req_t))
  ) u_request_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(aoa_cube_rd_req_valid),
      .ready(aoa_cube_rd_req_ready),
      .data (aoa_cube_rd_req)
  );

  a_request_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      aoa_cube_rd_req_valid |-> aoa_cube_rd_req.beats == SEGMENT_BEATS_W'(1)
      || aoa_cube_rd_req.exponent_plane && aoa_cube_rd_req.slot == '0
      && aoa_cube_rd_req.beats <= SEGMENT_BEATS_W'(NUM_SLOTS) && aoa_cube_rd_req.beats != '0)
  else $error("angle read request of more than one beat outside an exponent burst");

  a_request_mantissa_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      aoa_cube_rd_req_valid && aoa_cube_rd_req.exponent_plane |-> !aoa_cube_rd_req.half)
  else $error("exponent-plane request with the half bit set");

  // LIST READS
  a_list_answer :
  assert property (@(posedge clk) disable iff (!rst_n) list_push |-> cfar_rd_valid)
  else $error("list entry expected but not answered");

  // The stop clears the list queue in every cycle, and an entry read just before it
  // arrives in its first cycle to be dropped. No entry is read under the stop, so no other
  // entry may meet the clear.
  logic fetch_stop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_stop_q <= 1'b0;
    end else begin
      fetch_stop_q <= fetch_stop;
    end
  end

  a_list_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_push |-> list_in_ready || fetch_stop && !fetch_stop_q)
  else $error("list queue overflow");

  a_list_reads_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) aoa_cfar_rd_valid |-> aoa_seq_busy)
  else $error("list read outside the phase");

  // Only a start with work clears the fetch's read index, so outside the phase it must sit
  // at COUNT, or the fetch reads on.
  a_list_index_at_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !aoa_seq_busy && !fetch_stop |-> fetch_read_index == fetch_count)
  else $error("list read index short of COUNT outside the phase");

  a_requests_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      aoa_cube_rd_req_valid |-> aoa_seq_busy || fetch_stop)
  else $error("cube read request outside the phase");

  // QUEUES AND CREDITS
  a_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n) pending_push |-> pending_in_ready)
  else $error("detection queue overflow");

  a_mantissa_room :
  assert property (@(posedge clk) disable iff (!rst_n) mantissa_push |-> mantissa_in_ready)
  else $error("mantissa beat without room");

  // A mantissa beat leaves the stage for the queue or, with the queue empty, straight for
  // the correction, whose word each group picks by its own copy of the empty state.
  a_mantissa_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
      mantissa_beat && !mantissa_push |-> mantissa_queue_empty)
  else $error("mantissa beat taken past a queue that holds older beats");

  a_mantissa_select :
  assert property (@(posedge clk) disable iff (!rst_n) mantissa_select_empty == {$bits(
      mantissa_select_empty
  ) {mantissa_queue_empty}})
  else $error("mantissa select copy differs from the queue's empty state");

  a_exponent_room :
  assert property (@(posedge clk) disable iff (!rst_n) exponent_push |-> exponent_in_ready && tag_valid)
  else $error("exponent beat without room or place");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      mantissa_credit <= CREDIT_W'(MANTISSA_QUEUE_DEPTH)
      && exponent_credit <= EXPONENT_CREDIT_W'(EXPONENT_QUEUE_DEPTH))
  else $error("beat credit above the queue depth");

  // REQUEST ORDER
  // Slot by slot, a mantissa request and then the exponent request of the same place, or at
  // Nc = 32 and 16 the mantissa of slot 0, one exponent burst from slot 0 and the mantissas
  // of slots 1 to S - 1. The beats are told apart by their order alone, so this order is what
  // ties them to their slot. An abort forgets the requests, because their beats are dropped.
  typedef struct packed {
    logic              buffer;
    logic [PAIR_W-1:0] pair;
    logic [SLOT_W-1:0] slot;
    logic [LOOP_W-1:0] loop;
    logic              half;
  } place_t;

  logic   abort_q;  // the unit's registered abort
  logic   tracking;
  logic   request_take;
  logic   mantissa_seen_q;
  logic   exponent_last_q;
  place_t request_place;
  place_t mantissa_place_q;
  logic   same_place;
  logic   next_slot;
  logic   burst_open_q;  // mantissas after an exponent burst still to come
  logic   burst_closed_q;  // last request ended a burst's detection
  logic   burst_close;
  logic   burst_order;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= seq_be_abort;
    end
  end

  assign tracking = aoa_seq_busy && !abort_q;
  assign request_take = aoa_cube_rd_req_valid && aoa_cube_rd_req_ready && tracking;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mantissa_seen_q <= 1'b0;
      exponent_last_q <= 1'b0;
    end else if (seq_aoa_start || abort_q) begin
      mantissa_seen_q <= 1'b0;
      exponent_last_q <= 1'b0;
    end else if (request_take) begin
      mantissa_seen_q <= 1'b1;
      exponent_last_q <= aoa_cube_rd_req.exponent_plane;
    end
  end

  assign request_place = '{
          buffer: aoa_cube_rd_req.buffer,
          pair: aoa_cube_rd_req.pair,
          slot: aoa_cube_rd_req.slot,
          loop: aoa_cube_rd_req.loop,
          half: aoa_cube_rd_req.half
      };

  always_ff @(posedge clk) begin
    if (request_take && !aoa_cube_rd_req.exponent_plane) begin
      mantissa_place_q <= request_place;
    end
  end

  // A burst of one beat (S of 1 or 2 at Nc = 16) still opens the burst order, so the order
  // follows Nc and S rather than the beat count.
  assign burst_order = log2_chirps <= 4'd5 && num_slots != SLOT_W'(1);
  assign burst_close = burst_open_q && !aoa_cube_rd_req.exponent_plane
      && request_place.slot == num_slots - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_open_q   <= 1'b0;
      burst_closed_q <= 1'b0;
    end else if (seq_aoa_start || abort_q) begin
      burst_open_q   <= 1'b0;
      burst_closed_q <= 1'b0;
    end else if (request_take) begin
      burst_closed_q <= burst_close;
      if (aoa_cube_rd_req.exponent_plane && burst_order) begin
        burst_open_q <= 1'b1;
      end else if (burst_close) begin
        burst_open_q <= 1'b0;
      end
    end
  end

  assign same_place = request_place.buffer == mantissa_place_q.buffer
      && request_place.pair == mantissa_place_q.pair && request_place.loop == mantissa_place_q.loop;
  assign next_slot = request_place.slot == '0 || (same_place
      && request_place.half == mantissa_place_q.half
      && request_place.slot == mantissa_place_q.slot + 1'b1);

  a_request_exponent_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_take && aoa_cube_rd_req.exponent_plane |-> mantissa_seen_q && !exponent_last_q
      && !burst_open_q && !burst_closed_q && same_place && request_place.slot == mantissa_place_q.slot)
  else $error("exponent request not after the mantissa request of its slot");

  a_request_mantissa_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_take && !aoa_cube_rd_req.exponent_plane
      |-> (!mantissa_seen_q || burst_closed_q ? request_place.slot == '0
      : burst_open_q ? same_place && request_place.half == mantissa_place_q.half
      && request_place.slot == mantissa_place_q.slot + 1'b1
      : exponent_last_q && next_slot))
  else $error("mantissa request out of slot order");

  // BEAT ORDER
  // Every request taken in the phase waits here with its plane and length until its last
  // beat leaves the beat stage, and each of its beats must leave for the queue of the same
  // plane, a mantissa also straight for the correction.
  localparam int unsigned FLIGHT_DEPTH = MANTISSA_QUEUE_DEPTH + EXPONENT_QUEUE_DEPTH;
  localparam int unsigned FLIGHT_PTR_W = $clog2(FLIGHT_DEPTH);
  localparam int unsigned FLIGHT_LEVEL_W = $clog2(FLIGHT_DEPTH + 1);

  logic beat_push;
  logic flight_pop;
  logic [(1 << FLIGHT_PTR_W)-1:0] flight_plane_q;
  logic [SEGMENT_BEATS_W-1:0] flight_beats_q[1 << FLIGHT_PTR_W];
  logic [SEGMENT_BEATS_W-1:0] flight_count_q;  // beats pushed of the oldest request
  logic [FLIGHT_PTR_W-1:0] flight_write_q;
  logic [FLIGHT_PTR_W-1:0] flight_read_q;
  logic [FLIGHT_LEVEL_W-1:0] flight_level_q;

  assign beat_push  = mantissa_beat || exponent_push;
  assign flight_pop = beat_push && (flight_count_q == flight_beats_q[flight_read_q] - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_write_q <= '0;
      flight_read_q  <= '0;
      flight_level_q <= '0;
      flight_count_q <= '0;
    end else if (seq_aoa_start || abort_q) begin
      flight_write_q <= '0;
      flight_read_q  <= '0;
      flight_level_q <= '0;
      flight_count_q <= '0;
    end else begin
      if (request_take) begin
        flight_write_q <= flight_write_q + 1'b1;
      end
      if (beat_push) begin
        flight_count_q <= flight_pop ? '0 : flight_count_q + 1'b1;
      end
      if (flight_pop) begin
        flight_read_q <= flight_read_q + 1'b1;
      end
      if (request_take != flight_pop) begin
        flight_level_q <= request_take ? flight_level_q + 1'b1 : flight_level_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_take) begin
      flight_plane_q[flight_write_q] <= aoa_cube_rd_req.exponent_plane;
      flight_beats_q[flight_write_q] <= aoa_cube_rd_req.beats;
    end
  end

  a_beat_requested :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> flight_level_q != '0)
  else $error("angle beat pushed without a request in flight");

  a_beat_plane :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_push |-> !(mantissa_beat && exponent_push)
      && exponent_push == flight_plane_q[flight_read_q])
  else $error("angle beat pushed into the queue of the other plane");

  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      flight_level_q <= FLIGHT_LEVEL_W'(FLIGHT_DEPTH))
  else $error("more angle reads in flight than the beat queues can take");

  // Z BANKS
  a_z_write_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      z_wr_en && beam_running |-> z_wr_addr < bank_row(
      beam_bank
  ) || z_wr_addr >= bank_row(
      beam_bank
  ) + Z_ROW_ADDR_W'(ROWS_MAX))
  else $error("z row written in the bank under the MACs");

  a_z_ready_once :
  assert property (@(posedge clk) disable iff (!rst_n) beam_ready_in |-> !beam_ready[beam_ready_bank])
  else $error("z bank reported ready twice");

  // NEIGHBOUR READS
  a_peak_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) peak_handoff |-> !peak_reading || peak_step == 2'd3)
  else $error("next detection's peak before the neighbour reads ended");

  // PHASE
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) aoa_seq_done |=> !aoa_seq_done)
  else $error("done longer than one cycle");

  a_done_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) aoa_seq_done |-> !$past(abort_q))
  else $error("done under an abort");

  a_start_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) seq_aoa_start |-> !abort_q)
  else $error("AOA started in the cycle after an abort");

  a_done_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) aoa_seq_done |-> !aoa_seq_busy)
  else $error("done while busy");

  a_idle_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) aoa_seq_idle |-> !aoa_seq_busy)
  else $error("idle while busy");

  a_table_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) seq_aoa_table_req |-> !aoa_seq_busy)
  else $error("table access while busy");

  a_angle_reads_outside :
  assert property (@(posedge clk) disable iff (!rst_n) out_aoa_rd_valid |-> !aoa_seq_busy && !seq_aoa_start)
  else $error("angle fields read during the phase");

  // REGISTERED COPIES
  // The kept copies that split the large loads must equal the signal they copy.
  a_beam_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      beam_product_load == {(MACS * 4){beam_product_valid}}
      && beam_acc_load == {2{beam_acc_valid}})
  else $error("beamformer valid copy differs from its stage valid");

  a_correct_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      correct_load == {(MACS / 2 * 2){correct_valid}})
  else $error("correction valid copy differs from its stage valid");

  a_power_write_copy :
  assert property (@(posedge clk) disable iff (!rst_n) power_write_agrees)
  else $error("power RAM write copy differs from the beam power");

  /* verilator lint_on SYNCASYNCNET */

endmodule
