// Delay line and tapered blanking around interference hits.
module ctg_ifm_blank
  import ctg_pkg::*;
#(
    parameter int unsigned TAPER_ENTRIES = 16,
    parameter int unsigned LANES = NUM_RX,  // fewer only for a reduced synthesis run
    localparam int unsigned WEIGHT_W = 16
) (
    input  logic                                           core_clk,
    input  logic                                           core_rst_n,
    input  logic                                           in_valid,
    input  logic                                           in_first,
    input  logic                                           in_last,
    input  logic                                           in_bank,
    input  logic         [        LANES-1:0]               in_hit,
    input  logic         [        LANES-1:0][SAMPLE_W-1:0] in_i,
    input  logic         [        LANES-1:0][SAMPLE_W-1:0] in_q,
    input  logic                                           kill,
    input  logic                                           space_ok,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only ENABLE, GUARD and TAPER_LEN are used here.
    input  ctg_ifm_cfg_t                                   cfg_ifm0,
    input  ctg_ifm_cfg_t                                   cfg_ifm1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [TAPER_ENTRIES-1:0][WEIGHT_W-1:0] taper,
    output logic                                           out_valid,
    output logic                                           out_first,
    output logic                                           out_last,
    output logic         [        LANES-1:0][SAMPLE_W-1:0] out_i,
    output logic         [        LANES-1:0][SAMPLE_W-1:0] out_q,
    output logic                                           tail_busy,
    output logic                                           pipe_busy,
    output logic                                           table_busy,
    output logic                                           table_lookup
);

  // Every sample waits in the line until the 31 samples after it have entered, which is
  // the largest GUARD + TAPER_LEN, so the hits on both sides of it are known.
  localparam int unsigned LINE_DELAY = 31;
  localparam int unsigned LINE_SLOTS = LINE_DELAY + 1;
  localparam int unsigned TAP = LINE_DELAY;
  localparam int unsigned PTR_W = $clog2(LINE_SLOTS);
  localparam int unsigned DIST_W = $clog2(LINE_SLOTS) + 1;
  localparam logic [DIST_W-1:0] DIST_NONE = DIST_W'(LINE_SLOTS);  // no hit within reach
  localparam int unsigned TREE_LEVELS = $clog2(LINE_SLOTS);
  localparam int unsigned TAPER_INDEX_W = $clog2(TAPER_ENTRIES);
  localparam int unsigned CHANNELS = 2 * LANES;
  localparam int unsigned DATA_W = CHANNELS * SAMPLE_W;
  localparam int unsigned PRODUCT_W = SAMPLE_W + WEIGHT_W + 1;
  localparam int unsigned WEIGHT_FRAC = 15;
  localparam logic [WEIGHT_W-1:0] WEIGHT_UNITY = WEIGHT_W'(2 ** WEIGHT_FRAC);
  localparam logic signed [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(2 ** (WEIGHT_FRAC - 1));
  localparam int unsigned SCALED_W = PRODUCT_W - WEIGHT_FRAC;

  // Distance to the nearest hit among the newer samples, bit d - 1 standing for distance d.
  // A tree of pairwise picks keeps the depth at five muxes.
  function automatic logic [DIST_W-1:0] nearest(logic [LINE_DELAY-1:0] newer);
    logic [LINE_SLOTS-1:0]                  found;
    logic [LINE_SLOTS-1:0][TREE_LEVELS-1:0] index;
    found = {1'b0, newer};
    for (int k = 0; k < LINE_SLOTS; k++) begin
      index[k] = TREE_LEVELS'(k);
    end
    for (int level = 0; level < TREE_LEVELS; level++) begin
      for (int k = 0; k < (LINE_SLOTS >> (level + 1)); k++) begin
        index[k] = found[2*k] ? index[2*k] : index[2*k+1];
        found[k] = found[2*k] || found[2*k+1];
      end
    end
    return found[0] ? DIST_W'(index[0]) + DIST_W'(1) : DIST_NONE;
  endfunction

  function automatic logic [SAMPLE_W-1:0] saturate(logic signed [SCALED_W-1:0] value);
    localparam logic signed [SCALED_W-1:0] MAX = SCALED_W'(2 ** (SAMPLE_W - 1) - 1);
    localparam logic signed [SCALED_W-1:0] MIN = -SCALED_W'(2 ** (SAMPLE_W - 1));
    if (value > MAX) begin
      return MAX[SAMPLE_W-1:0];
    end else if (value < MIN) begin
      return MIN[SAMPLE_W-1:0];
    end
    return value[SAMPLE_W-1:0];
  endfunction

  // LINE
  logic [LINE_SLOTS-1:0]               slot_valid_q;
  logic [LINE_SLOTS-1:0]               slot_first_q;
  logic [LINE_SLOTS-1:0]               slot_last_q;
  logic [LINE_SLOTS-1:0]               slot_bank_q;
  logic [LINE_SLOTS-1:0][   LANES-1:0] slot_hit_q;
  logic [LINE_SLOTS-1:0]               slot_enabled;
  logic [     PTR_W-1:0]               head_q;
  logic [     PTR_W-1:0]               head_next;
  logic [    DIST_W-1:0]               tail_count_q;
  logic                                bubble;
  logic                                advance;
  logic                                advance_q;
  logic [    DATA_W-1:0]               ram_rd_data;

  // BLANKING PIPELINE
  logic                                valid_p1;
  logic                                first_p1;
  logic                                last_p1;
  logic                                bank_p1;
  logic [     LANES-1:0]               hit_p1;
  logic [     LANES-1:0][  DIST_W-1:0] future_p1;
  logic                                valid_p2;
  logic                                first_p2;
  logic                                last_p2;
  logic                                bank_p2;
  logic [     LANES-1:0][  DIST_W-1:0] dist_p2;
  logic [  CHANNELS-1:0][SAMPLE_W-1:0] data_p2;
  logic                                valid_p3;
  logic                                first_p3;
  logic                                last_p3;
  logic [     LANES-1:0][WEIGHT_W-1:0] weight_p3;
  logic [  CHANNELS-1:0][SAMPLE_W-1:0] data_p3;
  logic                                valid_p4;
  logic                                first_p4;
  logic                                last_p4;
  logic                                valid_p5;
  logic                                first_p5;
  logic                                last_p5;
  logic [  CHANNELS-1:0][SAMPLE_W-1:0] data_p5;
  logic                                enable_p2;
  logic [           3:0]               guard_p2;
  logic [           4:0]               taper_len_p2;

  // ADVANCE
  // The line moves once per input sample. After a chirp's last sample it moves on its own
  // until that sample reaches the tap, so the chirp leaves without waiting for the next.
  assign bubble    = !in_valid && (tail_count_q != '0) && space_ok;
  assign advance   = in_valid || bubble;
  assign head_next = head_q + 1'b1;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      head_q       <= '0;
      tail_count_q <= '0;
      advance_q    <= 1'b0;
    end else begin
      advance_q <= advance && !kill;
      if (advance) begin
        head_q <= head_next;
      end
      if (kill) begin
        tail_count_q <= '0;
      end else if (advance && in_valid && in_last) begin
        tail_count_q <= DIST_W'(LINE_DELAY);
      end else if (advance && (tail_count_q != '0)) begin
        tail_count_q <= tail_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slot_valid_q <= '0;
      slot_hit_q   <= '0;
    end else if (kill) begin
      slot_valid_q <= '0;
      slot_hit_q   <= '0;
    end else if (advance) begin
      slot_valid_q <= {slot_valid_q[LINE_SLOTS-2:0], in_valid};
      slot_hit_q   <= {slot_hit_q[LINE_SLOTS-2:0], in_valid ? in_hit : LANES'(0)};
    end
  end

  always_ff @(posedge core_clk) begin
    if (advance) begin
      slot_first_q <= {slot_first_q[LINE_SLOTS-2:0], in_first};
      slot_last_q  <= {slot_last_q[LINE_SLOTS-2:0], in_last};
      slot_bank_q  <= {slot_bank_q[LINE_SLOTS-2:0], in_bank};
    end
  end

  // Samples sit in a RAM addressed as a ring. The tap slot was written LINE_DELAY advances
  // before the incoming one, which is the address just after it.
  ctg_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(LINE_SLOTS),
      .READ_LATENCY(2)
  ) u_line_ram (
      .clk(core_clk),
      .wr_en(advance && in_valid),
      .wr_addr(head_next),
      .wr_data({in_q, in_i}),
      .rd_en(advance),
      .rd_addr(head_next + 1'b1),
      .rd_data(ram_rd_data)
  );

  // NEAREST HIT AHEAD
  // One cycle after an advance the line is a snapshot around the tap slot. The RAM word of
  // the tap slot arrives together with this stage.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      valid_p1 <= 1'b0;
    end else if (kill) begin
      valid_p1 <= 1'b0;
    end else begin
      valid_p1 <= advance_q && slot_valid_q[TAP];
    end
  end

  always_ff @(posedge core_clk) begin
    if (advance_q) begin
      first_p1 <= slot_first_q[TAP];
      last_p1  <= slot_last_q[TAP];
      bank_p1  <= slot_bank_q[TAP];
      hit_p1   <= slot_hit_q[TAP];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_future
    logic [LINE_DELAY-1:0] newer;

    for (genvar d = 1; d <= LINE_DELAY; d++) begin : g_dist
      assign newer[d-1] = slot_hit_q[TAP-d][lane];
    end

    always_ff @(posedge core_clk) begin
      if (advance_q) begin
        future_p1[lane] <= nearest(newer);
      end
    end
  end

  // NEAREST HIT EITHER SIDE
  for (genvar lane = 0; lane < LANES; lane++) begin : g_dist
    logic [DIST_W-1:0] past_q;  // distance of the last hit behind the next sample
    logic [DIST_W-1:0] past;
    logic [DIST_W-1:0] nearest_either;

    assign past           = first_p1 ? DIST_NONE : past_q;
    assign nearest_either = (future_p1[lane] < past) ? future_p1[lane] : past;

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        past_q <= DIST_NONE;
      end else if (valid_p1) begin
        if (hit_p1[lane]) begin
          past_q <= DIST_W'(1);
        end else if (past != DIST_NONE) begin
          past_q <= past + 1'b1;
        end else begin
          past_q <= DIST_NONE;
        end
      end
    end

    always_ff @(posedge core_clk) begin
      if (valid_p1) begin
        dist_p2[lane] <= hit_p1[lane] ? '0 : nearest_either;
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
      valid_p4 <= 1'b0;
      valid_p5 <= 1'b0;
    end else begin
      valid_p2 <= valid_p1;
      valid_p3 <= valid_p2;
      valid_p4 <= valid_p3;
      valid_p5 <= valid_p4;
    end
  end

  always_ff @(posedge core_clk) begin
    if (valid_p1) begin
      first_p2 <= first_p1;
      last_p2  <= last_p1;
      bank_p2  <= bank_p1;
      data_p2  <= ram_rd_data;
    end
    if (valid_p2) begin
      first_p3 <= first_p2;
      last_p3  <= last_p2;
      data_p3  <= data_p2;
    end
    if (valid_p3) begin
      first_p4 <= first_p3;
      last_p4  <= last_p3;
    end
    if (valid_p4) begin
      first_p5 <= first_p4;
      last_p5  <= last_p4;
    end
  end

  // WEIGHT
  assign enable_p2    = bank_p2 ? cfg_ifm1.enable : cfg_ifm0.enable;
  assign guard_p2     = bank_p2 ? cfg_ifm1.guard : cfg_ifm0.guard;
  assign taper_len_p2 = bank_p2 ? cfg_ifm1.taper_len : cfg_ifm0.taper_len;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_weight
    logic [       DIST_W-1:0] guard;
    logic [         DIST_W:0] reach;
    logic [TAPER_INDEX_W-1:0] taper_index;
    logic [     WEIGHT_W-1:0] weight;

    assign guard       = DIST_W'(guard_p2);
    assign reach       = (DIST_W + 1)'(guard_p2) + (DIST_W + 1)'(taper_len_p2);
    assign taper_index = TAPER_INDEX_W'(dist_p2[lane] - guard - 1'b1);

    always_comb begin
      if (dist_p2[lane] <= guard) begin
        weight = '0;
      end else if ((DIST_W + 1)'(dist_p2[lane]) <= reach) begin
        weight = taper[taper_index];
      end else begin
        weight = WEIGHT_UNITY;
      end
    end

    always_ff @(posedge core_clk) begin
      if (valid_p2) begin
        weight_p3[lane] <= weight;
      end
    end
  end

  // SCALE
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_scale
    logic signed [PRODUCT_W-1:0] product;
    logic signed [PRODUCT_W-1:0] product_p4;
    logic signed [PRODUCT_W-1:0] rounded;

    assign product = $signed(data_p3[ch]) * $signed({1'b0, weight_p3[ch%LANES]});

    always_ff @(posedge core_clk) begin
      if (valid_p3) begin
        product_p4 <= product;
      end
    end

    assign rounded = product_p4 + ROUND_HALF;

    always_ff @(posedge core_clk) begin
      if (valid_p4) begin
        data_p5[ch] <= saturate(SCALED_W'(rounded >>> WEIGHT_FRAC));
      end
    end
  end

  // OUTPUT
  assign out_valid = valid_p5;
  assign out_first = first_p5;
  assign out_last  = last_p5;
  assign out_i     = data_p5[LANES-1:0];
  assign out_q     = data_p5[CHANNELS-1:LANES];

  // STATUS
  for (genvar slot = 0; slot < LINE_SLOTS; slot++) begin : g_slot_enabled
    assign slot_enabled[slot] = slot_valid_q[slot]
                                && (slot_bank_q[slot] ? cfg_ifm1.enable : cfg_ifm0.enable);
  end

  assign tail_busy = (tail_count_q != '0);
  assign pipe_busy = advance_q || valid_p1 || valid_p2 || valid_p3 || valid_p4 || valid_p5;
  assign table_lookup = valid_p2 && enable_p2;
  // A sample left at the tap after the tail has drained was looked up already, so it does not
  // keep the table busy.
  assign table_busy   = (|slot_enabled[TAP-1:0]) || (slot_enabled[TAP] && advance_q) || table_lookup
                        || (valid_p1 && (bank_p1 ? cfg_ifm1.enable : cfg_ifm0.enable));

endmodule
