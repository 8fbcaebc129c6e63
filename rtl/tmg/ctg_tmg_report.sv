// Crossing of engine events, frame reports and engine state into the core domain.
module ctg_tmg_report
  import ctg_pkg::*;
(
    input  logic                          adc_clk,
    input  logic                          adc_rst_n,
    input  logic                          core_clk,
    input  logic                          core_rst_n,
    input  ctg_adc_events_t               sequencer_report_event,
    input  logic                          sequencer_report_adopt,
    input  logic                          sequencer_report_abort_done,
    input  logic            [FRAME_W-1:0] sequencer_report_frame,
    input  logic            [  GEN_W-1:0] sequencer_report_frame_gen,
    input  logic            [ TIME_W-1:0] sequencer_report_frame_time,
    input  logic                          sequencer_report_frame_skipped,
    input  logic            [  GEN_W-1:0] sequencer_report_engine_gen,
    input  logic                          sequencer_report_running,
    input  logic                          sequencer_report_configured,
    output ctg_adc_events_t               tmg_seq_event,
    output logic                          tmg_seq_adopt,
    output logic                          tmg_seq_abort_done,
    output logic            [FRAME_W-1:0] tmg_seq_frame,
    output logic            [  GEN_W-1:0] tmg_seq_frame_gen,
    output logic            [ TIME_W-1:0] tmg_seq_frame_time,
    output logic                          tmg_seq_frame_skipped,
    output logic                          tmg_seq_running,
    output logic                          tmg_seq_configured,
    output logic            [  GEN_W-1:0] tmg_seq_engine_gen
);

  // PULSE POSITIONS
  localparam int unsigned PULSE_FRAME_START = 0;
  localparam int unsigned PULSE_FRAME_OVERRUN = 1;
  localparam int unsigned PULSE_FRAME_ABORTED = 2;
  localparam int unsigned PULSE_SYNC_TIMEOUT = 3;
  localparam int unsigned PULSE_FIFO_OVERFLOW = 4;
  localparam int unsigned PULSE_ADOPT = 5;
  localparam int unsigned PULSE_ABORT_DONE = 6;
  localparam int unsigned PULSE_CHIRP_SKIPPED = 7;
  localparam int unsigned PULSE_W = 8;

  logic [PULSE_W-1:0] adc_pulse;
  logic [PULSE_W-1:0] core_pulse;
  logic [PULSE_W-1:0] core_pulse_q;
  logic               core_running_sync;
  logic               core_configured_sync;
  logic [FRAME_W-1:0] frame_q;
  logic [  GEN_W-1:0] frame_gen_q;
  logic [ TIME_W-1:0] frame_time_q;
  logic               frame_skipped_q;
  logic [  GEN_W-1:0] engine_gen_q;
  logic               adopted_q;

  // EVENT TOGGLES
  // The engine keeps each pulse source at least two ADC cycles between events.
  always_comb begin
    adc_pulse[PULSE_FRAME_START]   = sequencer_report_event.frame_start;
    adc_pulse[PULSE_FRAME_OVERRUN] = sequencer_report_event.frame_overrun;
    adc_pulse[PULSE_FRAME_ABORTED] = sequencer_report_event.frame_aborted;
    adc_pulse[PULSE_SYNC_TIMEOUT]  = sequencer_report_event.sync_timeout;
    adc_pulse[PULSE_FIFO_OVERFLOW] = sequencer_report_event.fifo_overflow;
    adc_pulse[PULSE_ADOPT]         = sequencer_report_adopt;
    adc_pulse[PULSE_ABORT_DONE]    = sequencer_report_abort_done;
    adc_pulse[PULSE_CHIRP_SKIPPED] = sequencer_report_event.chirp_skipped;
  end

  for (genvar bit_index = 0; bit_index < PULSE_W; bit_index++) begin : g_pulse
    ctg_sync_toggle u_pulse_sync (
        .src_clk  (adc_clk),
        .src_rst_n(adc_rst_n),
        .src_pulse(adc_pulse[bit_index]),
        .dst_clk  (core_clk),
        .dst_rst_n(core_rst_n),
        .dst_pulse(core_pulse[bit_index])
    );
  end

  // A register stage lines the pulses up with the values sampled below.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      core_pulse_q <= '0;
    end else begin
      core_pulse_q <= core_pulse;
    end
  end

  // HELD VALUES
  // These are ADC-domain registers that load a cycle before their pulse and hold until the
  // next one, so they are sampled here without a synchronizer.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      frame_q         <= '0;
      frame_gen_q     <= '0;
      frame_time_q    <= '0;
      frame_skipped_q <= 1'b0;
    end else if (core_pulse[PULSE_FRAME_START]) begin
      frame_q         <= sequencer_report_frame;
      frame_gen_q     <= sequencer_report_frame_gen;
      frame_time_q    <= sequencer_report_frame_time;
      frame_skipped_q <= sequencer_report_frame_skipped;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      engine_gen_q <= '0;
    end else if (core_pulse[PULSE_ADOPT]) begin
      engine_gen_q <= sequencer_report_engine_gen;
    end
  end

  // ENGINE LEVELS
  ctg_sync_2ff #(
      .WIDTH(2),
      .RESET_VALUE(2'b00)
  ) u_level_sync (
      .clk(core_clk),
      .rst_n(core_rst_n),
      .in_async({sequencer_report_configured, sequencer_report_running}),
      .out_sync({core_configured_sync, core_running_sync})
  );

  // An adoption report can arrive after the engine was reset, so the configured level gates
  // it and the flag clears once the level is seen low.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      adopted_q <= 1'b0;
    end else if (core_pulse[PULSE_ADOPT]) begin
      adopted_q <= 1'b1;
    end else if (!core_configured_sync) begin
      adopted_q <= 1'b0;
    end
  end

  // OUTPUTS
  always_comb begin
    tmg_seq_event.frame_start   = core_pulse_q[PULSE_FRAME_START];
    tmg_seq_event.frame_overrun = core_pulse_q[PULSE_FRAME_OVERRUN];
    tmg_seq_event.frame_aborted = core_pulse_q[PULSE_FRAME_ABORTED];
    tmg_seq_event.sync_timeout  = core_pulse_q[PULSE_SYNC_TIMEOUT];
    tmg_seq_event.fifo_overflow = core_pulse_q[PULSE_FIFO_OVERFLOW];
    tmg_seq_event.chirp_skipped = core_pulse_q[PULSE_CHIRP_SKIPPED];
  end

  assign tmg_seq_adopt         = core_pulse_q[PULSE_ADOPT];
  assign tmg_seq_abort_done    = core_pulse_q[PULSE_ABORT_DONE];
  assign tmg_seq_frame         = frame_q;
  assign tmg_seq_frame_gen     = frame_gen_q;
  assign tmg_seq_frame_time    = frame_time_q;
  assign tmg_seq_frame_skipped = frame_skipped_q;
  assign tmg_seq_running       = core_running_sync;
  assign tmg_seq_configured    = adopted_q && core_configured_sync;
  assign tmg_seq_engine_gen    = tmg_seq_configured ? engine_gen_q : '0;

endmodule
