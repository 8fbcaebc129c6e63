// Peak search over the beam powers and the neighbour powers read back by index.
module ctg_aoa_peak
  import ctg_pkg::*;
  import ctg_aoa_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              stop,
    input logic [GRID_W-1:0] az_count,
    input logic [GRID_W-1:0] el_count,

    input logic                                 beam_peak_valid,
    input ctg_aoa_beam_t                        beam_peak,
    input logic          [1:0]                  beam_power_wr_en,
    input logic          [1:0][POWER_ROW_W-1:0] beam_power_wr_row,
    input logic                                 beam_power_wr_pair,

    output logic                          peak_result_valid,
    output logic       [LIST_INDEX_W-1:0] peak_result_index,
    output ctg_angle_t                    peak_result_angle,
    output logic                          peak_idle
);

  localparam int unsigned READ_LATENCY = 2;

  typedef struct packed {
    logic [POWER_W-1:0]      power;
    logic [VECTOR_W-1:0]     vector;
    logic [GRID_W-1:0]       azimuth;
    logic [GRID_W-1:0]       elevation;
    logic                    bank;
    logic [LIST_INDEX_W-1:0] index;
  } peak_t;

  // Running peak
  peak_t running_q;
  logic take;
  peak_t current;
  peak_t best;

  // Neighbour reads
  logic reading_q;
  logic [1:0] step_q;
  peak_t held_q;
  peak_t result_q;
  logic [3:0] on_grid;
  logic [3:0] on_grid_q;
  logic read_en;
  logic [NEIGHBOUR_W-1:0] power_high;
  logic [NEIGHBOUR_W-1:0] even_power_q;
  logic [2*NEIGHBOUR_W-1:0] power_wr_data;
  logic [1:0][2*NEIGHBOUR_W-1:0] bank_rdata;
  logic [VECTOR_W-1:0] neighbour;
  logic [READ_LATENCY-2:0][1:0] read_source_q;
  logic [3:0] read_pick_q;  // one-hot bank and half of the returning word
  logic [READ_LATENCY-1:0] read_pipe_q;
  logic [READ_LATENCY-1:0][1:0] read_step_q;
  logic [NEIGHBOUR_W-1:0] power_rdata;
  logic [3:0][NEIGHBOUR_W-1:0] neighbour_power_q;
  logic result_valid_q;
  logic unused_result;

  // PEAK
  // A later vector replaces the peak only when strictly larger, so the smallest index wins.
  assign current = '{
          power: beam_peak.power,
          vector: beam_peak.vector,
          azimuth: beam_peak.azimuth,
          elevation: beam_peak.elevation,
          bank: beam_peak.bank,
          index: beam_peak.index
      };
  assign take = beam_peak.first || (beam_peak.power > running_q.power);
  assign best = take ? current : running_q;

  always_ff @(posedge clk) begin
    if (beam_peak_valid) begin
      running_q <= best;
    end
  end

  // POWERS
  // Only the upper bits of a neighbour's power are reported, so a row holds those bits of
  // vectors 2k (low half) and 2k + 1 (high half). The even power waits here for its pair. An
  // even last vector is written alone, and the high half of its row is never read as a
  // neighbour, because the vector after the last is off the grid.
  assign power_high = beam_peak.power[POWER_W-1-:NEIGHBOUR_W];

  always_ff @(posedge clk) begin
    if (beam_peak_valid && !beam_peak.vector[0]) begin
      even_power_q <= power_high;
    end
  end

  assign power_wr_data = {power_high, beam_power_wr_pair ? even_power_q : power_high};

  // Bank b holds the powers of every other detection, so one detection's neighbours are
  // read while the next writes the other bank. Each bank is its own RAM with its own copy
  // of the write from the beamformer.
  for (genvar b = 0; b < 2; b++) begin : g_power_bank
    ctg_ram_1r1w #(
        .WIDTH(2 * NEIGHBOUR_W),
        .DEPTH(VECTORS_MAX / 2),
        .READ_LATENCY(READ_LATENCY)
    ) u_powers (
        .clk    (clk),
        .wr_en  (beam_power_wr_en[b]),
        .wr_addr(beam_power_wr_row[b]),
        .wr_data(power_wr_data),
        .rd_en  (read_en && held_q.bank == 1'(b)),
        .rd_addr(neighbour[VECTOR_W-1:1]),
        .rd_data(bank_rdata[b])
    );
  end

  // The returning word is picked by a one-hot of its bank and half, registered with the read.
  always_ff @(posedge clk) begin
    read_source_q[0] <= {held_q.bank, neighbour[0]};
    for (int s = 1; s < READ_LATENCY - 1; s++) begin
      read_source_q[s] <= read_source_q[s-1];
    end
    for (int k = 0; k < 4; k++) begin
      read_pick_q[k] <= read_source_q[READ_LATENCY-2] == 2'(k);
    end
  end

  ctg_onehot_pick #(
      .WIDTH  (NEIGHBOUR_W),
      .SOURCES(4)
  ) u_power_pick (
      .sources(bank_rdata),
      .pick   (read_pick_q),
      .picked (power_rdata)
  );

  // NEIGHBOUR READS
  // Steps 0 to 3 read az - 1, az + 1, el - 1 and el + 1 of the peak in consecutive cycles.
  // The next detection's last power comes at least four cycles after this one's.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q <= 1'b0;
      step_q    <= '0;
    end else if (stop) begin
      reading_q <= 1'b0;
      step_q    <= '0;
    end else if (beam_peak_valid && beam_peak.last) begin
      reading_q <= 1'b1;
      step_q    <= '0;
    end else if (reading_q) begin
      step_q <= step_q + 1'b1;
      if (step_q == 2'd3) begin
        reading_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beam_peak_valid && beam_peak.last) begin
      held_q <= best;
    end
  end

  assign on_grid = {
    held_q.elevation != el_count - 1'b1,
    held_q.elevation != '0,
    held_q.azimuth != az_count - 1'b1,
    held_q.azimuth != '0
  };

  always_comb begin
    unique case (step_q)
      2'd0:    neighbour = held_q.vector - 1'b1;
      2'd1:    neighbour = held_q.vector + 1'b1;
      2'd2:    neighbour = held_q.vector - VECTOR_W'(az_count);
      default: neighbour = held_q.vector + VECTOR_W'(az_count);
    endcase
  end

  assign read_en = reading_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe_q <= '0;
    end else if (stop) begin
      read_pipe_q <= '0;
    end else begin
      read_pipe_q <= {read_pipe_q[READ_LATENCY-2:0], reading_q && step_q == 2'd3};
    end
  end

  always_ff @(posedge clk) begin
    read_step_q <= {read_step_q[READ_LATENCY-2:0], step_q};
  end

  always_ff @(posedge clk) begin
    if (reading_q && step_q == 2'd3) begin
      result_q  <= held_q;
      on_grid_q <= on_grid;
    end
  end

  // The read of step s returns two cycles later. The last one completes the record. The
  // register of step 0 loads again in the idle cycles after it, which is harmless because
  // the result RAM takes the record in the cycle that its valid is high.
  always_ff @(posedge clk) begin
    neighbour_power_q[read_step_q[READ_LATENCY-1]] <= power_rdata;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else if (stop) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= read_pipe_q[READ_LATENCY-1];
    end
  end

  assign peak_result_valid = result_valid_q;
  assign peak_result_index = result_q.index;
  assign peak_result_angle = '{
          power_el_up: on_grid_q[3] ? neighbour_power_q[3] : '0,
          power_el_down: on_grid_q[2] ? neighbour_power_q[2] : '0,
          power_az_right: on_grid_q[1] ? neighbour_power_q[1] : '0,
          power_az_left: on_grid_q[0] ? neighbour_power_q[0] : '0,
          peak_power: result_q.power,
          elevation: 16'(result_q.elevation),
          azimuth: 16'(result_q.azimuth)
      };

  // The place of the peak in its bank is not reported.
  assign unused_result = ^{result_q.vector, result_q.bank};

  assign peak_idle = !reading_q && (read_pipe_q == '0) && !result_valid_q;

endmodule
