// Abort sequence and the front-end flush level.
module ctg_seq_abort (
    input logic clk,
    input logic rst_n,

    // REGISTER MAP
    input logic regs_abort_request,
    input logic regs_abort_run,

    // RESETS AND FRONT END
    input logic adc_in_reset,
    input logic fe_abort_idle,

    // TIMING ENGINE
    input  logic tmg_abort_done,
    output logic abort_tmg_toggle,
    output logic abort_tmg_run,

    // STATUS
    output logic abort_busy,
    output logic abort_start,
    output logic abort_end,
    output logic abort_fe_flush,
    output logic abort_fe_abort
);

  // The flush stays up at least this long after the engine has stopped. The ADC side writes
  // nothing of the aborted run after the stop, so the count is margin over the FIFO pointer
  // crossing, and the end also waits for both FIFOs to be seen empty (fe_abort_idle).
  localparam int unsigned DRAIN_CYCLES = 256;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  logic               busy_q;
  logic               engine_stopped_q;
  logic [DRAIN_W-1:0] drain_q;
  logic               toggle_q;
  logic               flush_q;
  logic               fe_abort_q;
  logic               run_q;

  logic               start;
  logic               drained;
  logic               finish;

  assign start   = regs_abort_request && !busy_q;
  assign drained = drain_q == DRAIN_W'(DRAIN_CYCLES);
  assign finish  = busy_q && engine_stopped_q && drained && fe_abort_idle;

  // ABORT STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (start || finish) begin
      busy_q <= start;
    end
  end

  // A toggle sent into an ADC domain held in reset is lost, and the reset has stopped the
  // engine anyway, so the reset counts as the engine's answer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_stopped_q <= 1'b0;
    end else if (start) begin
      engine_stopped_q <= adc_in_reset;
    end else if (busy_q && (tmg_abort_done || adc_in_reset)) begin
      engine_stopped_q <= 1'b1;
    end
  end

  // DRAIN COUNT FROM THE ENGINE STOP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else if (start) begin
      drain_q <= '0;
    end else if (engine_stopped_q && !drained) begin
      drain_q <= drain_q + DRAIN_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      toggle_q <= 1'b0;
    end else if (start) begin
      toggle_q <= !toggle_q;
    end
  end

  // OUTPUT LEVELS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q    <= 1'b1;
      fe_abort_q <= 1'b0;
      run_q      <= 1'b0;
    end else begin
      flush_q    <= adc_in_reset || busy_q || start;
      fe_abort_q <= (busy_q || start) && !finish;
      run_q      <= regs_abort_run && !busy_q && !start;
    end
  end

  assign abort_busy       = busy_q;
  assign abort_start      = start;
  assign abort_end        = finish;
  assign abort_tmg_toggle = toggle_q;
  assign abort_tmg_run    = run_q;
  assign abort_fe_flush   = flush_q;
  assign abort_fe_abort   = fe_abort_q;

endmodule
