// APPLY queue, commit of a generation to the timing engine, and front-end chirp accounting.
module ctg_seq_commit
  import ctg_pkg::*;
  import ctg_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REGISTER MAP
    input logic regs_commit_apply,
    input logic regs_commit_abort,
    input logic axil_commit_write_pending,

    // RESETS AND ABORT
    input logic adc_in_reset,
    input logic adc_reset_enter,
    input logic abort_busy,
    input logic abort_end,

    // SHADOW SET
    input  logic             shadow_commit_valid,
    input  logic             shadow_commit_settled,
    output logic             commit_shadow_take,
    output logic [GEN_W-1:0] commit_shadow_generation,

    // TIMING ENGINE
    input  logic             tmg_commit_adopt,
    input  logic             tmg_commit_configured,
    input  logic [GEN_W-1:0] tmg_commit_engine_gen,
    output logic             commit_tmg_apply_toggle,
    output logic             commit_tmg_bank,

    // CHIRP ACCOUNTING
    input  logic                       fe_commit_enter,
    input  logic                       fe_commit_enter_parity,
    input  logic [2:0]                 fe_commit_leave,
    input  logic [2:0]                 fe_commit_leave_parity,
    output logic [1:0][INFLIGHT_W-1:0] commit_inflight,

    // STATUS AND EVENTS
    output logic             commit_refused,
    output logic             commit_applied,
    output logic             commit_pending,
    output logic             commit_apply_request,
    output logic [GEN_W-1:0] commit_last_taken,
    output logic [GEN_W-1:0] commit_committed
);

  logic                             apply_request_q;
  logic                             pending_q;
  logic                             adopted_q;
  logic                             toggle_q;
  logic                             bank_q;
  logic [GEN_W-1:0]                 last_taken_q;
  logic [GEN_W-1:0]                 committed_q;
  logic [      1:0][INFLIGHT_W-1:0] inflight_q;
  logic                             refused_q;
  logic                             applied_q;

  logic [GEN_W-1:0]                 next_generation;
  logic                             bank_free;
  logic                             ready_to_take;
  logic                             take;
  logic                             refuse;
  logic                             cancel;
  logic                             complete;
  logic                             adopt_this;

  // TAKE OR REFUSE
  // The bank of the next generation must hold no chirp in flight. After a normal commit that
  // is already so, after an ADC-domain reset it waits for chirps still being delivered.
  // A take also waits until every write the slave has accepted is performed and seen by the
  // validity check, so the bank holds exactly the writes accepted before the take.
  assign next_generation = last_taken_q + GEN_W'(1);
  assign bank_free = inflight_q[next_generation[0]] == '0;
  assign ready_to_take = apply_request_q && !pending_q && !abort_busy && !adc_in_reset && bank_free
      && !axil_commit_write_pending && shadow_commit_settled;
  assign take = ready_to_take && shadow_commit_valid;
  assign refuse = ready_to_take && !shadow_commit_valid;
  assign cancel = regs_commit_abort || adc_reset_enter;

  assign commit_shadow_take = take;
  assign commit_shadow_generation = next_generation;

  // An APPLY written in the cycle a queued one is taken or refused starts a new request, and
  // one written with ABORT survives the cancel.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_request_q <= 1'b0;
    end else if (regs_commit_apply || cancel || take || refuse) begin
      apply_request_q <= regs_commit_apply;
    end
  end

  // COMMIT IN PROGRESS
  // Completion needs the adopt of this commit's generation and no chirp of the older parity
  // left in the front end. Inferring it from the core alone would free a bank before a
  // waiting slave adopts.
  assign adopt_this = pending_q && tmg_commit_adopt && tmg_commit_engine_gen == last_taken_q;
  assign complete   = pending_q && adopted_q && inflight_q[!last_taken_q[0]] == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (cancel || take || complete) begin
      pending_q <= take && !cancel;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adopted_q <= 1'b0;
    end else if (cancel || take || adopt_this) begin
      adopted_q <= !cancel && !take;
    end
  end

  // The bank shown to the engine moves only with a take, never with the renumbering below.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      toggle_q <= 1'b0;
      bank_q   <= 1'b0;
    end else if (take) begin
      toggle_q <= !toggle_q;
      bank_q   <= next_generation[0];
    end
  end

  // GENERATION NUMBERS
  // After an abort the numbers follow the engine, so the next APPLY goes into the bank the
  // engine does not hold even when a cancelled commit was adopted on the way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_taken_q <= '0;
    end else if (take) begin
      last_taken_q <= next_generation;
    end else if (abort_end && tmg_commit_configured) begin
      last_taken_q <= tmg_commit_engine_gen;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_q <= '0;
    end else if (complete && !cancel) begin
      committed_q <= last_taken_q;
    end else if (abort_end && tmg_commit_configured) begin
      committed_q <= tmg_commit_engine_gen;
    end
  end

  // CHIRPS IN FLIGHT PER BANK PARITY
  for (genvar p = 0; p < 2; p++) begin : g_inflight
    logic                  enter;
    logic [           1:0] leave_count;
    logic [INFLIGHT_W-1:0] inflight_next;

    assign enter = fe_commit_enter && fe_commit_enter_parity == p[0];
    assign leave_count = 2'(fe_commit_leave[0] && fe_commit_leave_parity[0] == p[0])
        + 2'(fe_commit_leave[1] && fe_commit_leave_parity[1] == p[0])
        + 2'(fe_commit_leave[2] && fe_commit_leave_parity[2] == p[0]);
    assign inflight_next = inflight_q[p] + INFLIGHT_W'(enter) - INFLIGHT_W'(leave_count);

    // The front end is empty when an abort ends, so the counts restart from zero there.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight_q[p] <= '0;
      end else if (abort_end) begin
        inflight_q[p] <= '0;
      end else if (enter || leave_count != '0) begin
        inflight_q[p] <= inflight_next;
      end
    end
  end

  // EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= 1'b0;
      applied_q <= 1'b0;
    end else begin
      refused_q <= refuse;
      applied_q <= complete && !cancel;
    end
  end

  assign commit_tmg_apply_toggle = toggle_q;
  assign commit_tmg_bank = bank_q;
  assign commit_inflight = inflight_q;
  assign commit_refused = refused_q;
  assign commit_applied = applied_q;
  assign commit_pending = pending_q;
  assign commit_apply_request = apply_request_q;
  assign commit_last_taken = last_taken_q;
  assign commit_committed = committed_q;

endmodule
