// Sorted Doppler window of OS mode, two cells out and two in per step, and the next row's window.
module ctg_cfar_sorter
  import ctg_pkg::*;
  import ctg_cfar_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  load,          // window from the next-row window, which empties
    input  logic                  update,
    input  logic [    RD_W-1:0]   remove_low,    // remove_low <= remove_high
    input  logic [    RD_W-1:0]   remove_high,
    input  logic [    RD_W-1:0]   insert_low,    // insert_low <= insert_high
    input  logic [    RD_W-1:0]   insert_high,
    input  logic                  build,         // add a cell to the next-row window
    input  logic [    RD_W-1:0]   build_value,
    input  logic [OS_INDEX_W-1:0] rank_index,
    output logic [    RD_W-1:0]   rank_value     // one cycle after the update
);

  localparam int unsigned PAD = 2;

  typedef logic [OS_VALUE_W-1:0] value_t;

  value_t [OS_CELLS-1:0]     window_q;
  value_t [OS_CELLS-1:0]     next_q;
  value_t [OS_CELLS+PAD-1:0] current;
  value_t [OS_CELLS-1:0]     updated;
  value_t [OS_CELLS-1:0]     built;
  value_t                    remove_1;
  value_t                    remove_2;
  value_t                    insert_1;
  value_t                    insert_2;
  value_t                    build_cell;
  logic   [OS_CELLS+PAD-1:0] at_or_above_1;  // current[j] >= remove_1
  logic   [OS_CELLS+PAD-1:0] at_or_above_1_2;  // current[j] >= remove_2
  logic   [OS_CELLS+PAD-1:0] at_or_above_2;  // position j at or past the second removal
  logic   [OS_CELLS+PAD-1:0] below_1;        // current[j] < insert_1
  logic   [OS_CELLS+PAD-1:0] below_2;        // current[j] < insert_2
  logic   [OS_CELLS-1:0][1:0] take;          // kept[j] = current[j + take[j]]
  value_t [OS_CELLS-1:0]     kept;
  logic   [OS_CELLS-1:0]     kept_below_1;
  logic   [OS_CELLS-1:0]     kept_below_2;
  logic   [OS_CELLS-1:0]     build_below;
  value_t [OS_CELLS-1:0]     kept_after_1;    // kept[k - 1]
  value_t [OS_CELLS-1:0]     kept_after_2;    // kept[k - 2]
  logic   [OS_CELLS-1:0]     after_below_1;   // k <= position of insert_1
  logic   [OS_CELLS-1:0]     after_below_2;   // k <= position of insert_2 less one
  logic   [OS_CELLS-1:0]     after2_below_2;  // k <= position of insert_2
  value_t [OS_CELLS-1:0]     next_after;
  logic   [OS_CELLS-1:0]     build_after;
  logic   [    RD_W-1:0]     rank_q;
  logic                      unused_kept_below;

  // The last place never moves down past an insertion of insert_2
  assign unused_kept_below = kept_below_2[OS_CELLS-1];

  assign remove_1   = {1'b0, remove_low};
  assign remove_2   = {1'b0, remove_high};
  assign insert_1   = {1'b0, insert_low};
  assign insert_2   = {1'b0, insert_high};
  assign build_cell = {1'b0, build_value};
  assign current    = {{PAD{OS_EMPTY}}, window_q};

  // REMOVAL
  // The first copy of remove_1 sits where the values stop being smaller. An equal
  // remove_2 takes the place just after it.
  always_comb begin
    for (int j = 0; j < OS_CELLS + PAD; j++) begin
      at_or_above_1[j] = current[j] >= remove_1;
      below_1[j]       = current[j] < insert_1;
      below_2[j]       = current[j] < insert_2;
    end
  end

  assign at_or_above_2 = (remove_1 == remove_2) ? {at_or_above_1[OS_CELLS+PAD-2:0], 1'b0}
                                                : at_or_above_1_2;

  always_comb begin
    for (int j = 0; j < OS_CELLS + PAD; j++) begin
      at_or_above_1_2[j] = current[j] >= remove_2;
    end
  end

  always_comb begin
    for (int j = 0; j < OS_CELLS; j++) begin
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
  assign kept_after_1   = {kept[OS_CELLS-2:0], OS_EMPTY};
  assign kept_after_2   = {kept[OS_CELLS-3:0], OS_EMPTY, OS_EMPTY};
  assign after_below_1  = {kept_below_1[OS_CELLS-2:0], 1'b1};
  assign after_below_2  = {kept_below_2[OS_CELLS-2:0], 1'b1};
  assign after2_below_2 = {kept_below_2[OS_CELLS-3:0], 2'b11};

  always_comb begin
    for (int k = 0; k < OS_CELLS; k++) begin
      if (kept_below_1[k]) begin
        updated[k] = kept[k];
      end else if (after_below_1[k]) begin
        updated[k] = insert_1;
      end else if (after_below_2[k]) begin
        updated[k] = kept_after_1[k];
      end else if (after2_below_2[k]) begin
        updated[k] = insert_2;
      end else begin
        updated[k] = kept_after_2[k];
      end
    end
  end

  // NEXT-ROW WINDOW
  always_comb begin
    for (int k = 0; k < OS_CELLS; k++) begin
      build_below[k] = next_q[k] < build_cell;
    end
  end

  assign build_after = {build_below[OS_CELLS-2:0], 1'b1};
  assign next_after  = {next_q[OS_CELLS-2:0], OS_EMPTY};

  always_comb begin
    for (int k = 0; k < OS_CELLS; k++) begin
      if (build_below[k]) begin
        built[k] = next_q[k];
      end else if (build_after[k]) begin
        built[k] = build_cell;
      end else begin
        built[k] = next_after[k];
      end
    end
  end

  // WINDOWS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= {OS_CELLS{OS_EMPTY}};
    end else if (load) begin
      window_q <= next_q;
    end else if (update) begin
      window_q <= updated;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= {OS_CELLS{OS_EMPTY}};
    end else if (load) begin
      next_q <= {OS_CELLS{OS_EMPTY}};
    end else if (build) begin
      next_q <= built;
    end
  end

  // RANK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_q <= '0;
    end else begin
      rank_q <= window_q[rank_index][RD_W-1:0];
    end
  end

  assign rank_value = rank_q;

endmodule
