// ADC-domain receiver of the configuration bank, run level, abort and core reset.
module ctg_tmg_receiver
  import ctg_pkg::*;
  import ctg_tmg_pkg::*;
(
    input  logic          adc_clk,
    input  logic          adc_rst_n,
    input  logic          core_rst_n,
    input  ctg_bank_t     seq_tmg_bank,
    input  logic          seq_tmg_apply_toggle,
    input  logic          seq_tmg_abort_toggle,
    input  logic          seq_tmg_run,
    input  logic          tmg_run_clear_toggle,
    input  logic          sequencer_receiver_adopt,
    output ctg_tmg_copy_t receiver_pending,
    output logic          receiver_pending_ready,
    output logic          receiver_sequencer_core_up,
    output logic          receiver_sequencer_abort,
    output logic          receiver_sequencer_run
);

  logic                       rst_both_n;
  logic                       core_up_sync;
  logic                       apply_sync;
  logic                       abort_sync;
  logic                       run_sync;
  logic                       run_clear_sync;
  logic                       apply_prev_q;
  logic                       abort_prev_q;
  logic                       run_clear_prev_q;
  logic                       apply_change;
  logic                       abort_change;
  logic                       run_clear_change;
  logic                       take_copy;
  logic                       drop_copy;

  logic                       pending_valid_q;
  logic          [HOLD_W-1:0] pending_age_q;
  ctg_tmg_copy_t              pending_q;

  // SYNCHRONIZERS
  // The synchronizers and the previous toggle values keep running through an ADC-domain
  // reset alone and are cleared only while both resets are asserted. The engine then leaves
  // reset knowing the toggle levels and the state of the core reset.
  assign rst_both_n = adc_rst_n | core_rst_n;

  // The core reset is sampled as data, so its assertion reaches the engine at an ADC edge
  // and the engine stops as a whole instead of losing a few flops at an arbitrary time.
  ctg_sync_2ff #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_core_rst_sync (
      .clk(adc_clk),
      .rst_n(rst_both_n),
      .in_async(core_rst_n),
      .out_sync(core_up_sync)
  );

  ctg_sync_2ff #(
      .WIDTH(4),
      .RESET_VALUE(4'b0000)
  ) u_control_sync (
      .clk(adc_clk),
      .rst_n(rst_both_n),
      .in_async({tmg_run_clear_toggle, seq_tmg_run, seq_tmg_abort_toggle, seq_tmg_apply_toggle}),
      .out_sync({run_clear_sync, run_sync, abort_sync, apply_sync})
  );

  // TOGGLE EDGES
  // During an ADC-domain reset the previous values follow the toggles, so a level left from
  // before the reset is not taken as a request. While a core reset is seen they are held at
  // zero, because that reset returns both toggles to zero, and the first toggle after its
  // release is then taken however soon it comes.
  always_ff @(posedge adc_clk or negedge rst_both_n) begin
    if (!rst_both_n) begin
      apply_prev_q     <= 1'b0;
      abort_prev_q     <= 1'b0;
      run_clear_prev_q <= 1'b0;
    end else if (!adc_rst_n) begin
      apply_prev_q     <= apply_sync;
      abort_prev_q     <= abort_sync;
      run_clear_prev_q <= run_clear_sync;
    end else if (!core_up_sync) begin
      apply_prev_q     <= 1'b0;
      abort_prev_q     <= 1'b0;
      run_clear_prev_q <= 1'b0;
    end else begin
      apply_prev_q     <= apply_sync;
      abort_prev_q     <= abort_sync;
      run_clear_prev_q <= run_clear_sync;
    end
  end

  assign apply_change = core_up_sync && (apply_sync != apply_prev_q);
  assign abort_change = core_up_sync && (abort_sync != abort_prev_q);
  assign run_clear_change = core_up_sync && (run_clear_sync != run_clear_prev_q);

  // An APPLY toggle is never sent between an abort and its completion, so an apply and an
  // abort seen in one cycle were sent in that order and the abort cancels the copy.
  assign drop_copy = !core_up_sync || abort_change;
  assign take_copy = apply_change && !abort_change;

  // PENDING COPY
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      pending_valid_q <= 1'b0;
    end else if (drop_copy) begin
      pending_valid_q <= 1'b0;
    end else if (take_copy) begin
      pending_valid_q <= 1'b1;
    end else if (sequencer_receiver_adopt) begin
      pending_valid_q <= 1'b0;
    end
  end

  // A copy is usable only once it has survived COPY_HOLD cycles without a core reset being
  // seen, because the bank it was taken from may have been cleared by that reset.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      pending_age_q <= '0;
    end else if (take_copy) begin
      pending_age_q <= '0;
    end else if (pending_valid_q && (pending_age_q != HOLD_W'(COPY_HOLD))) begin
      pending_age_q <= pending_age_q + 1'b1;
    end
  end

  always_ff @(posedge adc_clk) begin
    if (take_copy) begin
      pending_q.generation <= seq_tmg_bank.fe.generation;
      pending_q.tmg        <= seq_tmg_bank.tmg;
      pending_q.adc        <= seq_tmg_bank.adc;
    end
  end

  // OUTPUTS
  assign receiver_pending = pending_q;
  assign receiver_pending_ready     = pending_valid_q && core_up_sync
                                      && (pending_age_q == HOLD_W'(COPY_HOLD));
  assign receiver_sequencer_core_up = core_up_sync;
  assign receiver_sequencer_abort = abort_change;

  // A clear seen by its toggle alone shows the engine RUN low for this one cycle, so the
  // engine takes the clear and then sees RUN rise again.
  assign receiver_sequencer_run = run_sync && core_up_sync && !run_clear_change;

endmodule
