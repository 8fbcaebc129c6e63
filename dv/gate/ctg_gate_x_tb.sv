// Head or full build netlist reset from X, with X and Z checks on its control outputs.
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
`ifdef CTG_GATE_FULL
  localparam int AXI_ID_W = 4;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
`else
  localparam int AXIS_DATA_W = 128;
  localparam int AXIS_KEEP_W = AXIS_DATA_W / 8;
`endif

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
`ifdef CTG_GATE_FULL
  wire [  AXI_ID_W-1:0] m_axi_awid;
  wire [AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [           7:0] m_axi_awlen;
  wire [           2:0] m_axi_awsize;
  wire [           1:0] m_axi_awburst;
  wire                  m_axi_awlock;
  wire [           3:0] m_axi_awcache;
  wire [           2:0] m_axi_awprot;
  wire [           3:0] m_axi_awqos;
  wire                  m_axi_awvalid;
  wire [AXI_DATA_W-1:0] m_axi_wdata;
  wire [AXI_STRB_W-1:0] m_axi_wstrb;
  wire                  m_axi_wlast;
  wire                  m_axi_wvalid;
  wire                  m_axi_bready;
  wire [  AXI_ID_W-1:0] m_axi_arid;
  wire [AXI_ADDR_W-1:0] m_axi_araddr;
  wire [           7:0] m_axi_arlen;
  wire [           2:0] m_axi_arsize;
  wire [           1:0] m_axi_arburst;
  wire                  m_axi_arlock;
  wire [           3:0] m_axi_arcache;
  wire [           2:0] m_axi_arprot;
  wire [           3:0] m_axi_arqos;
  wire                  m_axi_arvalid;
  wire                  m_axi_rready;
`else
  wire                   m_axis_tvalid;
  wire [AXIS_DATA_W-1:0] m_axis_tdata;
  wire [AXIS_KEEP_W-1:0] m_axis_tkeep;
  wire                   m_axis_tlast;
`endif

  always #(CORE_HALF_PERIOD) core_clk = ~core_clk;
  always #(ADC_HALF_PERIOD) adc_clk = ~adc_clk;

  // Time bus in nanoseconds, one step per ADC cycle
  always @(posedge adc_clk) time_ns <= time_ns + TIME_W'(20);

`ifdef CTG_GATE_FULL
  // Memory with every channel ready and no response or read data
  ctg_rsp_full u_dut (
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
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awqos    (m_axi_awqos),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (1'b1),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (1'b1),
      .m_axi_bid      (AXI_ID_W'(0)),
      .m_axi_bresp    (2'b00),
      .m_axi_bvalid   (1'b0),
      .m_axi_bready   (m_axi_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arqos    (m_axi_arqos),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (1'b1),
      .m_axi_rid      (AXI_ID_W'(0)),
      .m_axi_rdata    (AXI_DATA_W'(0)),
      .m_axi_rresp    (2'b00),
      .m_axi_rlast    (1'b0),
      .m_axi_rvalid   (1'b0),
      .m_axi_rready   (m_axi_rready)
  );
`else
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
`endif

  // CONTROL OUTPUTS
`ifdef CTG_GATE_FULL
  localparam int CONTROLS = 18;
`else
  localparam int CONTROLS = 14;
`endif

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
      12: control_known = !$isunknown(irq);
`ifdef CTG_GATE_FULL
      13: control_known = !$isunknown(m_axi_awvalid);
      14: control_known = !$isunknown(m_axi_wvalid);
      15: control_known = !$isunknown(m_axi_bready);
      16: control_known = !$isunknown(m_axi_arvalid);
      default: control_known = !$isunknown(m_axi_rready);
`else
      default: control_known = !$isunknown(m_axis_tvalid);
`endif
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
      12: control_name = "irq";
`ifdef CTG_GATE_FULL
      13: control_name = "m_axi_awvalid";
      14: control_name = "m_axi_wvalid";
      15: control_name = "m_axi_bready";
      16: control_name = "m_axi_arvalid";
      default: control_name = "m_axi_rready";
`else
      default: control_name = "m_axis_tvalid";
`endif
    endcase
  endfunction

  // DATA OUTPUTS
  localparam int DATA_W = 256;

`ifdef CTG_GATE_FULL
  localparam int ADDRESS_FIELDS_W = AXI_ID_W + AXI_ADDR_W + 25;  // and len to qos
  wire [ADDRESS_FIELDS_W-1:0] write_address = {
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos
  };
  wire [ADDRESS_FIELDS_W-1:0] read_address = {
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arqos
  };
`endif

  function automatic int unknown_bits(input logic [DATA_W-1:0] value, input int width);
    unknown_bits = 0;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if ($isunknown(value[bit_index])) unknown_bits++;
    end
  endfunction

  task automatic report_data(input string name, input logic [DATA_W-1:0] value, input int width);
    $display("unknown data bits at the end: %s %0d of %0d", name, unknown_bits(value, width),
             width);
  endtask

  task automatic report_all_data;
    report_data("s_axil_rdata", DATA_W'(s_axil_rdata), AXIL_DATA_W);
`ifdef CTG_GATE_FULL
    report_data("m_axi_aw fields", DATA_W'(write_address), ADDRESS_FIELDS_W);
    report_data("m_axi_wdata", m_axi_wdata, AXI_DATA_W);
    report_data("m_axi_wstrb", DATA_W'(m_axi_wstrb), AXI_STRB_W);
    report_data("m_axi_wlast", DATA_W'(m_axi_wlast), 1);
    report_data("m_axi_ar fields", DATA_W'(read_address), ADDRESS_FIELDS_W);
`else
    report_data("m_axis_tdata", DATA_W'(m_axis_tdata), AXIS_DATA_W);
    report_data("m_axis_tkeep", DATA_W'(m_axis_tkeep), AXIS_KEEP_W);
    report_data("m_axis_tlast", DATA_W'(m_axis_tlast), 1);
`endif
  endtask

  // SEQUENCE
  // Both resets are asserted from time zero and released at different points of their
  // clocks, the core reset last, after at least eight ADC cycles as in the C++ harness.
  int cycles;
  int errors = 0;
  int first_error[CONTROLS];
  int failing[CONTROLS];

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
    report_all_data();
    if (errors == 0) begin
      $display("PASS x_check: %0d control outputs known in each of %0d core cycles after reset",
               CONTROLS, cycles);
    end else begin
      $display("FAIL x_check: %0d unknown samples of control outputs", errors);
    end
    $finish;
  end

endmodule
