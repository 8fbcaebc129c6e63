// Checker bound to ctg_aoa.
module ctg_aoa_checker
  import ctg_pkg::*;
  import ctg_aoa_pkg::*;
#(
    parameter int unsigned CORRECT_STAGES = 10
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          seq_aoa_start,
    input logic                          seq_be_abort,
    input logic                          aoa_seq_done,
    input logic                          aoa_seq_idle,
    input logic                          aoa_seq_busy,
    input logic                          seq_aoa_table_req,
    input logic                          aoa_cube_rd_req_valid,
    input logic                          aoa_cube_rd_req_ready,
    input ctg_cube_rd_req_t              aoa_cube_rd_req,
    input logic                          aoa_cfar_rd_valid,
    input logic                          out_aoa_rd_valid,
    input logic                          list_push,
    input logic                          list_in_ready,
    input logic                          cfar_rd_valid,
    input logic                          pending_push,
    input logic                          pending_in_ready,
    input logic                          mantissa_push,
    input logic                          mantissa_in_ready,
    input logic                          exponent_push,
    input logic                          exponent_in_ready,
    input logic                          tag_valid,
    input logic         [  CREDIT_W-1:0] mantissa_credit,
    input logic         [  CREDIT_W-1:0] exponent_credit,
    input logic                          z_wr_en,
    input logic         [Z_ROW_ADDR_W-1:0] z_wr_addr,
    input logic                          beam_running,
    input logic         [    BANK_W-1:0] beam_bank,
    input logic                          beam_ready_in,
    input logic         [    BANK_W-1:0] beam_ready_bank,
    input logic         [     BANKS-1:0] beam_ready,
    input logic                          peak_handoff,
    input logic                          peak_reading,
    input logic         [           1:0] peak_step,
    input logic         [LANES-1:0][3:0] beam_product_load,
    input logic                          beam_product_valid,
    input logic         [           1:0] beam_acc_load,
    input logic                          beam_acc_valid,
    input logic [NUM_RX-1:0][1:0][CORRECT_STAGES:1] correct_load,
    input logic         [CORRECT_STAGES:1] correct_valid,
    input logic                          power_write_agrees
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

  a_request_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      aoa_cube_rd_req_valid |-> aoa_cube_rd_req.beats == SEGMENT_BEATS_W'(1))
  else $error("angle read request of more than one beat");

  a_request_mantissa_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      aoa_cube_rd_req_valid && aoa_cube_rd_req.exponent_plane |-> !aoa_cube_rd_req.half)
  else $error("exponent-plane request with the half bit set");

  // LIST READS
  a_list_answer :
  assert property (@(posedge clk) disable iff (!rst_n) list_push |-> cfar_rd_valid)
  else $error("list entry expected but not answered");

  a_list_room :
  assert property (@(posedge clk) disable iff (!rst_n) list_push |-> list_in_ready)
  else $error("list queue overflow");

  a_list_reads_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) aoa_cfar_rd_valid |-> aoa_seq_busy)
  else $error("list read outside the phase");

  // QUEUES AND CREDITS
  a_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n) pending_push |-> pending_in_ready)
  else $error("detection queue overflow");

  a_mantissa_room :
  assert property (@(posedge clk) disable iff (!rst_n) mantissa_push |-> mantissa_in_ready)
  else $error("mantissa beat without room");

  a_exponent_room :
  assert property (@(posedge clk) disable iff (!rst_n) exponent_push |-> exponent_in_ready && tag_valid)
  else $error("exponent beat without room or place");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      mantissa_credit <= CREDIT_W'(BEAT_QUEUE_DEPTH) && exponent_credit <= CREDIT_W'(BEAT_QUEUE_DEPTH))
  else $error("beat credit above the queue depth");

  // Z BANKS
  a_z_write_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      z_wr_en && beam_running |-> z_wr_addr < bank_row(beam_bank)
      || z_wr_addr >= bank_row(beam_bank) + Z_ROW_ADDR_W'(ROWS_MAX))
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
  assert property (@(posedge clk) disable iff (!rst_n) aoa_seq_done |-> !seq_be_abort)
  else $error("done under an abort");

  a_done_after_start :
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
      beam_product_load == {(LANES * 4){beam_product_valid}}
      && beam_acc_load == {2{beam_acc_valid}})
  else $error("beamformer valid copy differs from its stage valid");

  a_correct_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      correct_load == {(NUM_RX * 2){correct_valid}})
  else $error("correction valid copy differs from its stage valid");

  a_power_write_copy :
  assert property (@(posedge clk) disable iff (!rst_n) power_write_agrees)
  else $error("power RAM write copy differs from the beam power");

  /* verilator lint_on SYNCASYNCNET */

endmodule
