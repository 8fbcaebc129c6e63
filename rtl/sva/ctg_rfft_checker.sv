// Channel rules, queue bounds and table port timing of the range FFT unit.
module ctg_rfft_checker
  import ctg_pkg::*;
(
    input logic       core_clk,
    input logic       core_rst_n,
    input logic       ifm_rfft_valid,
    input logic       ifm_rfft_ready,
    input logic       ifm_rfft_chirp_valid,
    input logic       ifm_rfft_chirp_ready,
    input ctg_chirp_t ifm_rfft_chirp,
    input logic       chirp_slot_valid,
    input logic       chirp_slot_take,
    input ctg_chirp_t chirp_slot,
    input logic       rfft_bfp_valid,
    input logic       rfft_bfp_ready,
    input ctg_bin_t   rfft_bfp_bin,
    input logic       rfft_bfp_chirp_valid,
    input logic       rfft_bfp_chirp_ready,
    input ctg_chirp_t rfft_bfp_chirp,
    input logic       rfft_seq_busy,
    input logic       seq_rfft_table_req,
    input logic       seq_rfft_table_write,
    input logic       rfft_seq_table_rvalid,
    input logic       entry_overflow,
    input logic       done_in_ready,
    input logic       done_valid,
    input logic       table_collision,
    input logic       lane_overwrite,
    input logic       bin_overflow
);

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  // OUTPUT CHANNELS
  ctg_handshake_checker #(
      .WIDTH($bits(ctg_bin_t))
  ) u_bin_handshake (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .valid(rfft_bfp_valid),
      .ready(rfft_bfp_ready),
      .data (rfft_bfp_bin)
  );

  ctg_handshake_checker #(
      .WIDTH($bits(ctg_chirp_t))
  ) u_chirp_handshake (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .valid(rfft_bfp_chirp_valid),
      .ready(rfft_bfp_chirp_ready),
      .data (rfft_bfp_chirp)
  );

  // Upstream keeps its status stable until taken
  ctg_handshake_checker #(
      .WIDTH($bits(ctg_chirp_t))
  ) u_status_handshake (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .valid(ifm_rfft_chirp_valid),
      .ready(ifm_rfft_chirp_ready),
      .data (ifm_rfft_chirp)
  );

  // The status slot holds its status until the engine takes it
  ctg_handshake_checker #(
      .WIDTH($bits(ctg_chirp_t))
  ) u_slot_handshake (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .valid(chirp_slot_valid),
      .ready(chirp_slot_take),
      .data (chirp_slot)
  );

  // A status leaves only after every bin of the chirp before it, the output stage included
  a_status_after_bins :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    rfft_bfp_chirp_valid |-> !rfft_bfp_valid)
  else $error("rfft: status offered while a bin of the chirp before waits");

  // Beats are never held back once out of reset
  logic out_of_reset_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  a_beats_taken :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    out_of_reset_q && ifm_rfft_valid |-> ifm_rfft_ready)
  else $error("rfft: beat held back");

  // OVERRUN KINDS
  // ctg_ifm sets none of the overrun flags, so an overrun is always one of the two kinds.
  a_overrun_kind :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    rfft_bfp_chirp_valid |-> rfft_bfp_chirp.chirp_overrun
    == (rfft_bfp_chirp.no_buffer || rfft_bfp_chirp.samples_lost))
  else $error("rfft: overrun flag without its kind, or a kind without the flag");

  // BIN FRAMING
  // A chirp status goes out first, then its bins from first to last, and no status while
  // a chirp's bins are still going out.
  logic in_chirp_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      in_chirp_q <= 1'b0;
    end else if (rfft_bfp_chirp_valid && rfft_bfp_chirp_ready) begin
      in_chirp_q <= 1'b1;
    end else if (rfft_bfp_valid && rfft_bfp_ready && rfft_bfp_bin.last) begin
      in_chirp_q <= 1'b0;
    end
  end

  a_status_first :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) rfft_bfp_valid |-> in_chirp_q)
  else $error("rfft: bin offered before its chirp status");

  a_no_status_inside :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    rfft_bfp_chirp_valid |-> !in_chirp_q)
  else $error("rfft: status offered inside a chirp");

  logic first_expected_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      first_expected_q <= 1'b1;
    end else if (rfft_bfp_valid && rfft_bfp_ready) begin
      first_expected_q <= rfft_bfp_bin.last;
    end
  end

  a_first_flag :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    rfft_bfp_valid |-> rfft_bfp_bin.first == first_expected_q)
  else $error("rfft: first flag misplaced");

  // QUEUES
  a_entry_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !entry_overflow)
  else $error("rfft: chirp entry queue overflow");

  a_done_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) done_valid |-> done_in_ready)
  else $error("rfft: finished chirp queue overflow");

  a_bin_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !bin_overflow)
  else $error("rfft: bin output buffer overflow");

  a_lane_order :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !lane_overwrite)
  else $error("rfft: a lane overwrote one not yet read");

  // TABLE PORT
  a_table_idle :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) seq_rfft_table_req |-> !$past(
      rfft_seq_busy
  ))
  else $error("rfft: table access while busy");

  a_table_port_free :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) !table_collision)
  else $error("rfft: table read met a window read");

  a_table_read_data :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    seq_rfft_table_req && !seq_rfft_table_write |-> ##3 rfft_seq_table_rvalid)
  else $error("rfft: table read data late");

  a_table_read_once :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) rfft_seq_table_rvalid |-> $past(
      seq_rfft_table_req && !seq_rfft_table_write, 3
  ))
  else $error("rfft: table read data without a request");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ctg_rfft ctg_rfft_checker u_rfft_checker (
    .core_clk             (core_clk),
    .core_rst_n           (core_rst_n),
    .ifm_rfft_valid       (ifm_rfft_valid),
    .ifm_rfft_ready       (ifm_rfft_ready),
    .ifm_rfft_chirp_valid (ifm_rfft_chirp_valid),
    .ifm_rfft_chirp_ready (ifm_rfft_chirp_ready),
    .ifm_rfft_chirp       (ifm_rfft_chirp),
    .chirp_slot_valid     (chirp_valid_q),
    .chirp_slot_take      (chirp_take),
    .chirp_slot           (chirp_q),
    .rfft_bfp_valid       (rfft_bfp_valid),
    .rfft_bfp_ready       (rfft_bfp_ready),
    .rfft_bfp_bin         (rfft_bfp_bin),
    .rfft_bfp_chirp_valid (rfft_bfp_chirp_valid),
    .rfft_bfp_chirp_ready (rfft_bfp_chirp_ready),
    .rfft_bfp_chirp       (rfft_bfp_chirp),
    .rfft_seq_busy        (rfft_seq_busy),
    .seq_rfft_table_req   (seq_rfft_table_req),
    .seq_rfft_table_write (seq_rfft_table_write),
    .rfft_seq_table_rvalid(rfft_seq_table_rvalid),
    .entry_overflow       (entry_overflow),
    .done_in_ready        (done_in_ready),
    .done_valid           (done_valid),
    .table_collision      (table_collision),
    .lane_overwrite       (lane_overwrite),
    .bin_overflow         (bin_overflow)
);

bind ctg_rfft_queue ctg_fifo_sync_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_queue_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (1'b0),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .level    (level)
);
