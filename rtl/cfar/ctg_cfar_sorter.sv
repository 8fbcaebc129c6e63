// Sorted Doppler window of OS mode, two cells out and two in per step, and the next row's window.
module ctg_cfar_sorter
  import ctg_pkg::*;
  import ctg_cfar_pkg::*;
#(
    parameter int unsigned COPIES = 2,  // operand copies, each for one part of the window
    parameter int unsigned CELLS = OS_CELLS  // fewer only for a reduced synthesis run
) (
    input logic clk,
    input logic rst_n,
    input logic load_next,  // load a cycle on: window from the next-row window, which empties
    input logic update_next,  // update a cycle on
    input logic [COPIES-1:0][RD_W-1:0] remove_low,  // remove_low <= remove_high
    input logic [COPIES-1:0][RD_W-1:0] remove_high,
    input logic [COPIES-1:0][RD_W-1:0] insert_low,  // insert_low <= insert_high
    input logic [COPIES-1:0][RD_W-1:0] insert_high,
    input logic build_next,  // add a cell to the next-row window a cycle on
    input logic [COPIES-1:0][RD_W-1:0] build_value,
    input logic [OS_INDEX_W-1:0] rank_index,  // held through the frame
    output logic [RD_W-1:0] rank_value  // one cycle after the update
);

  localparam int unsigned PAD = 2;
  localparam int unsigned PART = (CELLS + PAD + COPIES - 1) / COPIES;  // places per copy
  localparam int unsigned RANK_BITS = 8;  // output bits per copy of the rank pick
  localparam int unsigned RANK_COPIES = (RD_W + RANK_BITS - 1) / RANK_BITS;

  typedef logic [OS_VALUE_W-1:0] value_t;

  value_t [CELLS-1:0] window_q;
  value_t [CELLS-1:0] next_q;
  value_t [CELLS+PAD-1:0] current;
  value_t [CELLS-1:0] updated;
  logic [CELLS-1:0] window_load_q;  // copies by place
  logic [CELLS-1:0] window_update_q;
  logic [CELLS-1:0] next_load_q;
  logic [CELLS-1:0] next_build_q;
  value_t [CELLS-1:0] built;
  value_t [COPIES-1:0] remove_1;
  value_t [COPIES-1:0] remove_2;
  value_t [COPIES-1:0] insert_1;
  value_t [COPIES-1:0] insert_2;
  value_t [COPIES-1:0] build_cell;
  logic [CELLS-1:0] rank_hot;
  logic [RANK_COPIES-1:0][CELLS-1:0] rank_pick_q;
  logic [CELLS+PAD-1:0] at_or_above_1;  // current[j] >= remove_1
  logic [CELLS+PAD-1:0] at_or_above_1_2;  // current[j] >= remove_2
  logic [CELLS+PAD-1:0] at_or_above_2;  // position j at or past the second removal
  logic [CELLS+PAD-1:0] below_1;  // current[j] < insert_1
  logic [CELLS+PAD-1:0] below_2;  // current[j] < insert_2
  logic [CELLS-1:0][1:0] take;  // kept[j] = current[j + take[j]]
  value_t [CELLS-1:0] kept;
  logic [CELLS-1:0] kept_below_1;
  logic [CELLS-1:0] kept_below_2;
  logic [CELLS-1:0] build_below;
  value_t [CELLS-1:0] kept_after_1;  // kept[k - 1]
  value_t [CELLS-1:0] kept_after_2;  // kept[k - 2]
  logic [CELLS-1:0] after_below_1;  // k <= position of insert_1
  logic [CELLS-1:0] after_below_2;  // k <= position of insert_2 less one
  logic [CELLS-1:0] after2_below_2;  // k <= position of insert_2
  value_t [CELLS-1:0] next_after;
  logic [CELLS-1:0] build_after;
  logic [RD_W-1:0] rank_q;
  logic [RD_W-1:0] rank_picked;
  logic unused_kept_below;

  // The last place never moves down past an insertion of insert_2
  assign unused_kept_below = kept_below_2[CELLS-1];

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    assign remove_1[c]   = {1'b0, remove_low[c]};
    assign remove_2[c]   = {1'b0, remove_high[c]};
    assign insert_1[c]   = {1'b0, insert_low[c]};
    assign insert_2[c]   = {1'b0, insert_high[c]};
    assign build_cell[c] = {1'b0, build_value[c]};
  end
  assign current = {{PAD{OS_EMPTY}}, window_q};

  // REMOVAL
  // The first copy of remove_1 sits where the values stop being smaller. An equal
  // remove_2 takes the place just after it.
  always_comb begin
    for (int j = 0; j < CELLS + PAD; j++) begin
      at_or_above_1[j] = current[j] >= remove_1[j/PART];
      below_1[j]       = current[j] < insert_1[j/PART];
      below_2[j]       = current[j] < insert_2[j/PART];
    end
  end

  always_comb begin
    for (int j = 0; j < CELLS + PAD; j++) begin
      at_or_above_1_2[j] = current[j] >= remove_2[j/PART];
    end
    for (int j = 0; j < CELLS + PAD; j++) begin
      at_or_above_2[j] = (remove_1[j/PART] == remove_2[j/PART])
                       ? ((j == 0) ? 1'b0 : at_or_above_1[j-1]) : at_or_above_1_2[j];
    end
  end

  always_comb begin
    for (int j = 0; j < CELLS; j++) begin
      if (!at_or_above_1[j]) begin
        take[j] = 2'd0;
      end else if (!at_or_above_2[j+1]) begin
        take[j] = 2'd1;
      end else begin
        take[j] = 2'd2;
      end
      kept[j]         = current[j+int'(take[j])];
      kept_below_1[j] = below_1[j+int'(take[j])];
      kept_below_2[j] = below_2[j+int'(take[j])];
    end
  end

  // INSERTION
  // Merge of the kept values with insert_1 <= insert_2, by position thermometers.
  assign kept_after_1   = {kept[CELLS-2:0], OS_EMPTY};
  assign kept_after_2   = {kept[CELLS-3:0], OS_EMPTY, OS_EMPTY};
  assign after_below_1  = {kept_below_1[CELLS-2:0], 1'b1};
  assign after_below_2  = {kept_below_2[CELLS-2:0], 1'b1};
  assign after2_below_2 = {kept_below_2[CELLS-3:0], 2'b11};

  always_comb begin
    for (int k = 0; k < CELLS; k++) begin
      if (kept_below_1[k]) begin
        updated[k] = kept[k];
      end else if (after_below_1[k]) begin
        updated[k] = insert_1[k/PART];
      end else if (after_below_2[k]) begin
        updated[k] = kept_after_1[k];
      end else if (after2_below_2[k]) begin
        updated[k] = insert_2[k/PART];
      end else begin
        updated[k] = kept_after_2[k];
      end
    end
  end

  // NEXT-ROW WINDOW
  always_comb begin
    for (int k = 0; k < CELLS; k++) begin
      build_below[k] = next_q[k] < build_cell[k/PART];
    end
  end

  assign build_after = {build_below[CELLS-2:0], 1'b1};
  assign next_after  = {next_q[CELLS-2:0], OS_EMPTY};

  always_comb begin
    for (int k = 0; k < CELLS; k++) begin
      if (build_below[k]) begin
        built[k] = next_q[k];
      end else if (build_after[k]) begin
        built[k] = build_cell[k/PART];
      end else begin
        built[k] = next_after[k];
      end
    end
  end

  // WINDOWS
  // Every place has its own registered copies of the load, update and build controls,
  // kept apart in synthesis, so no control drives the enables of all 64 places.
  for (genvar k = 0; k < CELLS; k++) begin : g_place
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_load_q[k]   <= 1'b0;
        window_update_q[k] <= 1'b0;
      end else begin
        window_load_q[k]   <= load_next;
        window_update_q[k] <= update_next;
      end
    end

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        next_load_q[k]  <= 1'b0;
        next_build_q[k] <= 1'b0;
      end else begin
        next_load_q[k]  <= load_next;
        next_build_q[k] <= build_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_q[k] <= OS_EMPTY;
      end else if (window_load_q[k]) begin
        window_q[k] <= next_q[k];
      end else if (window_update_q[k]) begin
        window_q[k] <= updated[k];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        next_q[k] <= OS_EMPTY;
      end else if (next_load_q[k]) begin
        next_q[k] <= OS_EMPTY;
      end else if (next_build_q[k]) begin
        next_q[k] <= built[k];
      end
    end
  end

  // RANK
  // The rank is held through the frame, so its place is kept as a one-hot pick, one copy
  // per eight output bits, kept apart in synthesis.
  always_comb begin
    for (int j = 0; j < CELLS; j++) begin
      rank_hot[j] = rank_index == OS_INDEX_W'(j);
    end
  end

  for (genvar c = 0; c < RANK_COPIES; c++) begin : g_rank
    localparam int unsigned LOW = c * RANK_BITS;
    localparam int unsigned BITS = (RD_W - LOW < RANK_BITS) ? RD_W - LOW : RANK_BITS;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rank_pick_q[c] <= '0;
      end else begin
        rank_pick_q[c] <= rank_hot;
      end
    end

    always_comb begin
      rank_picked[LOW+:BITS] = '0;
      for (int j = 0; j < CELLS; j++) begin
        rank_picked[LOW+:BITS] = rank_picked[LOW+:BITS]
            | (window_q[j][LOW+:BITS] & {BITS{rank_pick_q[c][j]}});
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_q <= '0;
    end else begin
      rank_q <= rank_picked;
    end
  end

  assign rank_value = rank_q;

endmodule
