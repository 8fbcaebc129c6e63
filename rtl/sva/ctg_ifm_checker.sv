// Checker bound to ctg_ifm.
module ctg_ifm_checker
  import ctg_pkg::*;
#(
    parameter int unsigned STATUS_LEVEL_W = 3
) (
    input logic                              core_clk,
    input logic                              core_rst_n,
    input ctg_ifm_cfg_t                      cfg_ifm0,
    input ctg_ifm_cfg_t                      cfg_ifm1,
    input logic         [              28:0] detect_cfg0_q,
    input logic         [              28:0] detect_cfg1_q,
    input logic         [               9:0] blank_cfg0_q,
    input logic         [               9:0] blank_cfg1_q,
    input logic                              flush_q,
    input logic                              beat_valid_q,
    input logic                              spare_valid_q,
    input logic                              beat_first,
    input logic                              beat_take,
    input logic                              desc_valid_q,
    input logic                              desc_take,
    input logic                              start_close,
    input logic                              ifm_rfft_valid,
    input logic                              ifm_rfft_ready,
    input ctg_beat_t                         ifm_rfft_beat,
    input logic                              ifm_rfft_chirp_valid,
    input logic                              ifm_rfft_chirp_ready,
    input ctg_chirp_t                        ifm_rfft_chirp,
    input logic                              table_req,
    input logic                              table_write,
    input logic                              table_wr_en,
    input logic                              table_lookup,
    input logic                              blank_valid,
    input logic                              out_in_ready,
    input logic                              status_push,
    input logic                              status_in_ready,
    input logic         [STATUS_LEVEL_W-1:0] status_level,
    input logic         [STATUS_LEVEL_W-1:0] released_q,
    input logic                              start_chirp,
    input logic                              line_drained,
    input logic                              drop_chirp,
    input logic                              in_chirp_q,
    input logic                              adc_ifm_valid,
    input logic                              adc_ifm_ready,
    input logic                              tmg_ifm_desc_valid
);

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  // OUTPUT CHANNELS
  ctg_handshake_checker #(
      .WIDTH($bits(ctg_beat_t))
  ) u_beat_handshake (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .valid(ifm_rfft_valid),
      .ready(ifm_rfft_ready),
      .data (ifm_rfft_beat)
  );

  ctg_handshake_checker #(
      .WIDTH($bits(ctg_chirp_t))
  ) u_chirp_handshake (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .valid(ifm_rfft_chirp_valid),
      .ready(ifm_rfft_chirp_ready),
      .data (ifm_rfft_chirp)
  );

  // QUEUES NEVER REFUSE
  a_out_fifo_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) blank_valid |-> out_in_ready)
  else $error("blanked beat found the output FIFO full");

  a_status_fifo_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) status_push |-> status_in_ready)
  else $error("chirp status found its FIFO full");

  // CHIRP STATUS AFTER THE LAST BEAT
  a_release_has_status :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) released_q <= status_level)
  else $error("a last beat left without a queued status");

  // INPUT SPARE
  a_spare_room :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    adc_ifm_valid && adc_ifm_ready |-> !spare_valid_q)
  else $error("beat taken from the crossing while the spare is held");

  a_spare_behind_beat :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) spare_valid_q |-> beat_valid_q)
  else $error("spare held with the input register empty");

  // FRAMING
  a_descriptor_with_first :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    desc_take && !flush_q && !start_close |-> beat_valid_q && beat_take)
  else $error("descriptor taken without a beat outside a flush");

  a_close_alone :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    start_close |-> !(beat_take && beat_first))
  else $error("closing descriptor taken together with a first beat");

  a_descriptor_held :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) desc_take |-> desc_valid_q)
  else $error("descriptor taken while none is held");

  a_one_chirp_in_line :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    start_chirp || start_close |-> line_drained)
  else $error("chirp started before the previous one drained");

  a_drop_inside_chirp :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) drop_chirp |-> in_chirp_q)
  else $error("drop outside a chirp");

  // FLUSH
  // An abort or a reset lowers the flush only once both crossings are empty, so nothing of
  // the flushed run is left to pair with a descriptor of the next.
  a_flush_ends_empty :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) $fell(
      flush_q
  ) |-> !beat_valid_q && !spare_valid_q && !desc_valid_q && !adc_ifm_valid && !tmg_ifm_desc_valid)
  else $error("flush ended with a beat or descriptor of the flushed run waiting");

  // SETTINGS COPIES
  // Both copies of each bank hold the port value of the cycle before.
  ctg_ifm_cfg_t cfg_ifm0_q;
  ctg_ifm_cfg_t cfg_ifm1_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cfg_ifm0_q <= '0;
      cfg_ifm1_q <= '0;
    end else begin
      cfg_ifm0_q <= cfg_ifm0;
      cfg_ifm1_q <= cfg_ifm1;
    end
  end

  a_bank_copies :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    detect_cfg0_q == {cfg_ifm0_q.enable, cfg_ifm0_q.avg_shift, cfg_ifm0_q.factor, cfg_ifm0_q.min_level}
    && detect_cfg1_q == {cfg_ifm1_q.enable, cfg_ifm1_q.avg_shift, cfg_ifm1_q.factor, cfg_ifm1_q.min_level}
    && blank_cfg0_q == {cfg_ifm0_q.enable, cfg_ifm0_q.guard, cfg_ifm0_q.taper_len}
    && blank_cfg1_q == {cfg_ifm1_q.enable, cfg_ifm1_q.guard, cfg_ifm1_q.taper_len})
  else $error("bank copy differs from the port a cycle before");

  // TAPER TABLE
  // A table write lands a cycle after its request, so a read right behind it would miss it.
  a_table_write_idle :
  assert property (@(posedge core_clk) disable iff (!core_rst_n) table_wr_en |-> !table_lookup)
  else $error("taper table written during a lookup");

  a_table_read_after_write :
  assert property (@(posedge core_clk) disable iff (!core_rst_n)
    table_req && table_write |=> !(table_req && !table_write))
  else $error("taper table read in the cycle after a write");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ctg_ifm ctg_ifm_checker #(
    .STATUS_LEVEL_W(STATUS_LEVEL_W)
) u_ifm_checker (
    .core_clk(core_clk),
    .core_rst_n(core_rst_n),
    .cfg_ifm0(cfg_bank0.ifm),
    .cfg_ifm1(cfg_bank1.ifm),
    .detect_cfg0_q(detect_cfg0_q),
    .detect_cfg1_q(detect_cfg1_q),
    .blank_cfg0_q(blank_cfg0_q),
    .blank_cfg1_q(blank_cfg1_q),
    .flush_q(flush_q),
    .beat_valid_q(beat_valid_q),
    .spare_valid_q(spare_valid_q),
    .beat_first(beat_first),
    .beat_take(beat_take),
    .desc_valid_q(desc_valid_q),
    .desc_take(desc_take),
    .start_close(start_close),
    .ifm_rfft_valid(ifm_rfft_valid),
    .ifm_rfft_ready(ifm_rfft_ready),
    .ifm_rfft_beat(ifm_rfft_beat),
    .ifm_rfft_chirp_valid(ifm_rfft_chirp_valid),
    .ifm_rfft_chirp_ready(ifm_rfft_chirp_ready),
    .ifm_rfft_chirp(ifm_rfft_chirp),
    .table_req(seq_ifm_table_req),
    .table_write(seq_ifm_table_write),
    .table_wr_en(|u_taper.wr_en_q),
    .table_lookup(table_lookup),
    .blank_valid(blank_valid),
    .out_in_ready(out_in_ready),
    .status_push(status_push),
    .status_in_ready(status_in_ready),
    .status_level(status_level),
    .released_q(released_q),
    .start_chirp(start_chirp),
    .line_drained(line_drained),
    .drop_chirp(drop_chirp),
    .in_chirp_q(in_chirp_q),
    .adc_ifm_valid(adc_ifm_valid),
    .adc_ifm_ready(adc_ifm_ready),
    .tmg_ifm_desc_valid(tmg_ifm_desc_valid)
);
