// Sample lines of one halfband decimation stage for every lane, read by the shared filter.
module ctg_adc_halfband
  import ctg_pkg::*;
#(
    parameter int unsigned SPACING = 1,  // ADC cycles between input samples
    parameter int unsigned LANES = NUM_RX,  // fewer only for a reduced synthesis run
    localparam int unsigned CHANNELS = 2 * LANES,
    localparam int unsigned ODD_TAPS = 16,
    localparam int unsigned EVEN_TAPS = 8  // even samples back to the centre tap
) (
    input  logic                                            adc_clk,
    input  logic                                            adc_rst_n,
    input  logic                                            in_valid,
    input  logic                                            in_first,
    input  logic                                            in_last,
    input  logic                                            in_tag,
    input  logic [   LANES-1:0][SAMPLE_W-1:0]               in_i,
    input  logic [   LANES-1:0][SAMPLE_W-1:0]               in_q,
    output logic                                            read_valid,
    input  logic                                            read_grant,
    output logic                                            read_first,
    output logic                                            read_last,
    output logic                                            read_tag,
    output logic [CHANNELS-1:0][ODD_TAPS-1:0][SAMPLE_W-1:0] read_odd,
    output logic [CHANNELS-1:0][SAMPLE_W-1:0]               read_center
);

  localparam int unsigned PAD_W = 2;

  if ((SPACING != 1) && (SPACING != 2)) begin : g_bad_spacing
    $error("ctg_adc_halfband: SPACING must be 1 or 2");
  end

  logic [CHANNELS-1:0][SAMPLE_W-1:0] in_data;

  logic                              parity_q;  // next input has an odd index
  logic                              first_pending_q;
  logic [   PAD_W-1:0]               pad_wait_q;
  logic                              pad_tag_q;
  logic                              pad_fire;
  logic                              in_odd;
  logic                              write_valid;
  logic                              write_first;
  logic                              write_odd;
  logic                              write_last;
  logic                              write_tag;

  logic                              output_due_q;  // lines hold an output not yet read
  logic                              output_first_q;
  logic                              output_last_q;
  logic                              output_tag_q;

  assign in_data     = {in_q, in_i};

  // INPUT ORDER
  // A window of odd length (cut short by an abort) is closed with one zero sample in the
  // next odd slot, so its last input still produces an output that carries last.
  assign in_odd      = !in_first && parity_q;
  assign pad_fire    = (pad_wait_q == PAD_W'(1));
  assign write_valid = in_valid || pad_fire;
  assign write_first = in_valid && in_first;
  assign write_odd   = pad_fire || (in_valid && in_odd);
  assign write_last  = pad_fire || in_last;
  assign write_tag   = pad_fire ? pad_tag_q : in_tag;

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      parity_q        <= 1'b0;
      first_pending_q <= 1'b0;
    end else if (write_valid) begin
      parity_q        <= !write_odd;
      first_pending_q <= write_first || (first_pending_q && !write_odd);
    end
  end

  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      pad_wait_q <= '0;
      pad_tag_q  <= 1'b0;
    end else if (in_valid && in_last && !in_odd) begin
      pad_wait_q <= PAD_W'(SPACING);
      pad_tag_q  <= in_tag;
    end else if (pad_wait_q != '0) begin
      pad_wait_q <= pad_wait_q - 1'b1;
    end
  end

  // READ REQUEST
  // Each odd input makes one output due. The odd line then holds still for 2 SPACING cycles
  // and the even line for SPACING cycles, so the filter must read by the SPACING-th cycle
  // after the write. The checker asserts that it does.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      output_due_q   <= 1'b0;
      output_first_q <= 1'b0;
      output_last_q  <= 1'b0;
      output_tag_q   <= 1'b0;
    end else if (write_valid && write_odd) begin
      output_due_q   <= 1'b1;
      output_first_q <= first_pending_q;
      output_last_q  <= write_last;
      output_tag_q   <= write_tag;
    end else if (read_grant) begin
      output_due_q <= 1'b0;
    end
  end

  assign read_valid = output_due_q;
  assign read_first = output_first_q;
  assign read_last  = output_last_q;
  assign read_tag   = output_tag_q;

  // DELAY LINES PER LANE AND COMPONENT
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_channel
    logic [SAMPLE_W-1:0] odd_line_q [ ODD_TAPS];
    logic [SAMPLE_W-1:0] even_line_q[EVEN_TAPS];

    // The first sample of a chirp clears the history, so u(j) = 0 for j < 0.
    always_ff @(posedge adc_clk) begin
      if (write_first) begin
        even_line_q[0] <= in_data[ch];
        for (int k = 1; k < EVEN_TAPS; k++) begin
          even_line_q[k] <= '0;
        end
        for (int k = 0; k < ODD_TAPS; k++) begin
          odd_line_q[k] <= '0;
        end
      end else if (write_valid && write_odd) begin
        odd_line_q[0] <= pad_fire ? '0 : in_data[ch];
        for (int k = 1; k < ODD_TAPS; k++) begin
          odd_line_q[k] <= odd_line_q[k-1];
        end
      end else if (write_valid) begin
        even_line_q[0] <= in_data[ch];
        for (int k = 1; k < EVEN_TAPS; k++) begin
          even_line_q[k] <= even_line_q[k-1];
        end
      end
    end

    for (genvar k = 0; k < ODD_TAPS; k++) begin : g_tap
      assign read_odd[ch][k] = odd_line_q[k];
    end
    assign read_center[ch] = even_line_q[EVEN_TAPS-1];
  end

endmodule
