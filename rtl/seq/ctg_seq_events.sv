// Interrupt and error status, error counts and the interrupt line.
module ctg_seq_events
  import ctg_pkg::*;
  import ctg_seq_pkg::*;
#(
    parameter bit FULL = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // REGISTER MAP
    input logic               regs_irq_status_clear,
    input logic [NUM_IRQ-1:0] regs_irq_status_mask,
    input logic               regs_irq_enable_write,
    input logic [NUM_IRQ-1:0] regs_irq_enable_data,
    input logic               regs_err_status_clear,
    input logic [NUM_ERR-1:0] regs_err_status_mask,
    input logic [NUM_ERR-1:0] regs_err_count_clear,
    input logic               regs_skipped_clear,

    // EVENTS
    input logic              [NUM_IRQ-1:0] event_irq,
    input ctg_seq_err_incr_t               event_err,
    input ctg_client_e                     event_axi_client,
    input ctg_axi_resp_e                   event_axi_resp,
    input logic                            event_chirp_skipped,

    // REGISTERS
    output logic [        NUM_IRQ-1:0]                  events_irq_status,
    output logic [        NUM_IRQ-1:0]                  events_irq_enable,
    output logic [        NUM_ERR-1:0]                  events_err_status,
    output logic [        NUM_ERR-1:0][ERR_COUNT_W-1:0] events_err_count,
    output logic [                3:0]                  events_axi_err_info,
    output logic [SKIPPED_COUNT_W-1:0]                  events_skipped,
    output logic                                        irq
);

  // Head build has no detection interrupt to enable
  localparam logic [NUM_IRQ-1:0] IRQ_IMPLEMENTED = FULL ? '1 : ~(NUM_IRQ'(1) << IRQ_DETECTIONS);

  logic [NUM_IRQ-1:0]                  irq_status_q;
  logic [NUM_IRQ-1:0]                  irq_enable_q;
  logic [NUM_ERR-1:0]                  err_status_q;
  logic [NUM_ERR-1:0][ERR_COUNT_W-1:0] err_count_q;
  logic [        3:0]                  axi_err_info_q;
  logic                                irq_q;

  logic [NUM_ERR-1:0]                  err_any;
  logic [NUM_IRQ-1:0]                  irq_set;
  logic [NUM_IRQ-1:0]                  irq_clear;
  logic [NUM_ERR-1:0]                  err_clear;

  for (genvar e = 0; e < NUM_ERR; e++) begin : g_err_any
    assign err_any[e] = event_err[e] != '0;
  end

  // STATUS
  // An event in the cycle of a write-1-to-clear leaves its bit set.
  assign irq_set   = (event_irq | (NUM_IRQ'(|err_any) << IRQ_ERROR)) & IRQ_IMPLEMENTED;
  assign irq_clear = regs_irq_status_clear ? regs_irq_status_mask : '0;
  assign err_clear = regs_err_status_clear ? regs_err_status_mask : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (regs_irq_status_clear || irq_set != '0) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= '0;
    end else if (regs_err_status_clear || err_any != '0) begin
      err_status_q <= (err_status_q & ~err_clear) | err_any;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (regs_irq_enable_write) begin
      irq_enable_q <= regs_irq_enable_data & IRQ_IMPLEMENTED;
    end
  end

  // COUNTS
  // A clear in the cycle of an event leaves the count of that cycle's events.
  for (genvar e = 0; e < NUM_ERR; e++) begin : g_count
    logic [ERR_COUNT_W:0] sum;

    assign sum = {1'b0, err_count_q[e]} + (ERR_COUNT_W + 1)'(event_err[e]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        err_count_q[e] <= '0;
      end else if (regs_err_count_clear[e]) begin
        err_count_q[e] <= ERR_COUNT_W'(event_err[e]);
      end else if (err_any[e]) begin
        err_count_q[e] <= sum[ERR_COUNT_W] ? '1 : sum[ERR_COUNT_W-1:0];
      end
    end
  end

  // SKIPPED CHIRPS
  logic [SKIPPED_COUNT_W-1:0] skipped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skipped_q <= '0;
    end else if (regs_skipped_clear) begin
      skipped_q <= SKIPPED_COUNT_W'(event_chirp_skipped);
    end else if (event_chirp_skipped && skipped_q != '1) begin
      skipped_q <= skipped_q + 1'b1;
    end
  end

  // FIRST AXI ERROR
  if (FULL) begin : g_axi_info
    logic axi_first;

    assign axi_first = err_any[ERR_AXI_ERROR]
        && (!err_status_q[ERR_AXI_ERROR] || err_clear[ERR_AXI_ERROR]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        axi_err_info_q <= '0;
      end else if (axi_first) begin
        axi_err_info_q <= {event_axi_resp, event_axi_client};
      end
    end
  end else begin : g_no_axi_info
    // lint_off reason: the head build has no AXI master, so its error details go unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic [3:0] unused_axi;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_axi = {event_axi_resp, event_axi_client};
    assign axi_err_info_q = '0;
  end

  // INTERRUPT LINE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign events_irq_status   = irq_status_q;
  assign events_irq_enable   = irq_enable_q;
  assign events_err_status   = err_status_q;
  assign events_err_count    = err_count_q;
  assign events_axi_err_info = axi_err_info_q;
  assign events_skipped      = skipped_q;
  assign irq                 = irq_q;

endmodule
