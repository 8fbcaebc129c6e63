// Head build netlist reset from X, with X and Z checks on its control outputs.
`timescale 1ns / 1ps

module ctg_gate_x_tb;

  // WIDTHS
  // The netlist has no package, so the widths of ctg_pkg are repeated here. run.sh fails on
  // any port width warning, so a change in the package cannot pass unnoticed.
  localparam int NUM_RX = 16;
  localparam int NUM_TX = 12;
  localparam int ADC_W = 14;
  localparam int PHASE_W = 6;
  localparam int TIME_W = 64;
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;
  localparam int AXIS_DATA_W = 128;
  localparam int AXIS_KEEP_W = AXIS_DATA_W / 8;

  localparam real CORE_HALF_PERIOD = 1.302;  // 384 MHz
  localparam real ADC_HALF_PERIOD = 10.0;  // 50 MHz

  // PORTS
  logic                      adc_clk = 1'b0;
  logic                      adc_rst_n = 1'b0;
  logic                      core_clk = 1'b0;
  logic                      core_rst_n = 1'b0;
  logic [  NUM_RX*ADC_W-1:0] adc_lane_i = '0;
  logic [  NUM_RX*ADC_W-1:0] adc_lane_q = '0;
  logic [        TIME_W-1:0] time_ns = '0;
  logic                      sync_in = 1'b0;
  wire                       sync_out;
  wire                       mmic_ramp_start;
  wire  [        NUM_TX-1:0] mmic_tx_enable;
  wire  [NUM_TX*PHASE_W-1:0] mmic_tx_phase;
  wire                       mmic_adc_window;
  wire                       s_axil_awready;
  wire                       s_axil_wready;
  wire                       s_axil_bvalid;
  wire  [               1:0] s_axil_bresp;
  wire                       s_axil_arready;
  wire                       s_axil_rvalid;
  wire  [   AXIL_DATA_W-1:0] s_axil_rdata;
  wire  [               1:0] s_axil_rresp;
  wire                       irq;
  wire                       m_axis_tvalid;
  wire  [   AXIS_DATA_W-1:0] m_axis_tdata;
  wire  [   AXIS_KEEP_W-1:0] m_axis_tkeep;
  wire                       m_axis_tlast;

  always #(CORE_HALF_PERIOD) core_clk = ~core_clk;
  always #(ADC_HALF_PERIOD) adc_clk = ~adc_clk;

  // Time bus in nanoseconds, one step per ADC cycle
  always @(posedge adc_clk) time_ns <= time_ns + TIME_W'(20);

  ctg_rsp_head u_dut (
      .adc_clk        (adc_clk),
      .adc_rst_n      (adc_rst_n),
      .core_clk       (core_clk),
      .core_rst_n     (core_rst_n),
      .adc_lane_i     (adc_lane_i),
      .adc_lane_q     (adc_lane_q),
      .time_ns        (time_ns),
      .sync_in        (sync_in),
      .sync_out       (sync_out),
      .mmic_ramp_start(mmic_ramp_start),
      .mmic_tx_enable (mmic_tx_enable),
      .mmic_tx_phase  (mmic_tx_phase),
      .mmic_adc_window(mmic_adc_window),
      .s_axil_awvalid (1'b0),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (AXIL_ADDR_W'(0)),
      .s_axil_awprot  (3'b000),
      .s_axil_wvalid  (1'b0),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   ('0),
      .s_axil_wstrb   ('0),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (1'b1),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (1'b0),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (AXIL_ADDR_W'(0)),
      .s_axil_arprot  (3'b000),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (1'b1),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .irq            (irq),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (1'b1),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast)
  );

  // CONTROL OUTPUTS
  localparam int CONTROLS = 14;

  function automatic logic control_known(input int index);
    case (index)
      0: control_known = !$isunknown(mmic_ramp_start);
      1: control_known = !$isunknown(mmic_tx_enable);
      2: control_known = !$isunknown(mmic_tx_phase);
      3: control_known = !$isunknown(mmic_adc_window);
      4: control_known = !$isunknown(sync_out);
      5: control_known = !$isunknown(s_axil_awready);
      6: control_known = !$isunknown(s_axil_wready);
      7: control_known = !$isunknown(s_axil_bvalid);
      8: control_known = !$isunknown(s_axil_bresp);
      9: control_known = !$isunknown(s_axil_arready);
      10: control_known = !$isunknown(s_axil_rvalid);
      11: control_known = !$isunknown(s_axil_rresp);
      12: control_known = !$isunknown(m_axis_tvalid);
      default: control_known = !$isunknown(irq);
    endcase
  endfunction

  function automatic string control_name(input int index);
    case (index)
      0: control_name = "mmic_ramp_start";
      1: control_name = "mmic_tx_enable";
      2: control_name = "mmic_tx_phase";
      3: control_name = "mmic_adc_window";
      4: control_name = "sync_out";
      5: control_name = "s_axil_awready";
      6: control_name = "s_axil_wready";
      7: control_name = "s_axil_bvalid";
      8: control_name = "s_axil_bresp";
      9: control_name = "s_axil_arready";
      10: control_name = "s_axil_rvalid";
      11: control_name = "s_axil_rresp";
      12: control_name = "m_axis_tvalid";
      default: control_name = "irq";
    endcase
  endfunction

  function automatic int unknown_bits(input logic [AXIS_DATA_W-1:0] value, input int width);
    unknown_bits = 0;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if ($isunknown(value[bit_index])) unknown_bits++;
    end
  endfunction

  // SEQUENCE
  // Both resets are asserted from time zero and released at different points of their
  // clocks, the core reset last, after at least eight ADC cycles as in the C++ harness.
  int cycles;
  int errors = 0;
  int first_error[CONTROLS];
  int failing[CONTROLS];
  int tdata_unknown;
  int tkeep_unknown;
  int tlast_unknown;
  int rdata_unknown;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 4096;
    for (int index = 0; index < CONTROLS; index++) begin
      first_error[index] = -1;
      failing[index] = 0;
    end

    #(8.0 * 2.0 * ADC_HALF_PERIOD + 3.1) adc_rst_n = 1'b1;
    #(40.0 * CORE_HALF_PERIOD + 0.7) core_rst_n = 1'b1;

    // Unknown outputs in reset are reported but are not the check
    for (int index = 0; index < CONTROLS; index++) begin
      if (!control_known(index))
        $display("note: %s unknown at the end of reset", control_name(index));
    end

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge core_clk);
      if (cycle % 1024 == 0) $display("cycle %0d after reset at %0t", cycle, $realtime);
      for (int index = 0; index < CONTROLS; index++) begin
        if (!control_known(index)) begin
          if (failing[index] == 0) first_error[index] = cycle;
          failing[index]++;
          errors++;
        end
      end
    end

    // RESULT
    for (int index = 0; index < CONTROLS; index++) begin
      if (failing[index] != 0) begin
        $display("ERROR: %s unknown in %0d of %0d core cycles after reset, first in cycle %0d",
                 control_name(index), failing[index], cycles, first_error[index]);
      end
    end
    tdata_unknown = unknown_bits(m_axis_tdata, AXIS_DATA_W);
    tkeep_unknown = unknown_bits(AXIS_DATA_W'(m_axis_tkeep), AXIS_KEEP_W);
    tlast_unknown = unknown_bits(AXIS_DATA_W'(m_axis_tlast), 1);
    rdata_unknown = unknown_bits(AXIS_DATA_W'(s_axil_rdata), AXIL_DATA_W);
    $display("unknown data bits at the end: m_axis_tdata %0d, m_axis_tkeep %0d, m_axis_tlast %0d",
             tdata_unknown, tkeep_unknown, tlast_unknown);
    $display("unknown data bits at the end: s_axil_rdata %0d", rdata_unknown);
    if (errors == 0) begin
      $display("PASS x_check: %0d control outputs known in each of %0d core cycles after reset",
               CONTROLS, cycles);
    end else begin
      $display("FAIL x_check: %0d unknown samples of control outputs", errors);
    end
    $finish;
  end

endmodule
