// Local-maximum test of the cell before each step, over three columns with the Doppler wrap.
module ctg_cfar_peak
  import ctg_pkg::*;
  import ctg_cfar_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  ctg_cfar_step_t         neighbour_step,  // stage 3
    input  ctg_cfar_column_t       column,          // stage 3
    output logic                   peak             // stage 4, for the cell of the step before
);

  // Rows i + 1, i, i - 1 of one bin
  typedef struct packed {
    logic [RD_W-1:0] up;
    logic [RD_W-1:0] cut;
    logic [RD_W-1:0] down;
  } trio_t;

  ctg_cfar_column_t older_q;      // column two steps back
  ctg_cfar_column_t previous_q;   // column one step back
  trio_t            first_q;      // column 0 of the current row period
  logic             has_up_q;     // of the cell one step back
  logic             has_down_q;
  trio_t            left;
  trio_t            centre;
  trio_t            right;
  logic             left_later;   // bin d - 1 follows the cell in scan order
  logic             right_earlier;
  logic             up_clear;
  logic             down_clear;
  logic             left_clear;
  logic             right_clear;
  logic             peak_q;

  // COLUMNS
  // The cell of step c is bin c - 1 of this row, or bin Nc - 1 of the row before when
  // c = 0. Across the period boundary the column of bin Nc - 1 was taken one row up,
  // so its rows shift by one.
  always_comb begin
    if (neighbour_step.bin_first) begin
      left   = '{up: older_q.up, cut: older_q.cut, down: older_q.down};
      centre = '{up: previous_q.up, cut: previous_q.cut, down: previous_q.down};
      right  = first_q;
    end else if (neighbour_step.bin_second) begin
      left   = '{up: older_q.cut, cut: older_q.down, down: older_q.down2};
      centre = '{up: previous_q.up, cut: previous_q.cut, down: previous_q.down};
      right  = '{up: column.up, cut: column.cut, down: column.down};
    end else begin
      left   = '{up: older_q.up, cut: older_q.cut, down: older_q.down};
      centre = '{up: previous_q.up, cut: previous_q.cut, down: previous_q.down};
      right  = '{up: column.up, cut: column.cut, down: column.down};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q    <= '0;
      previous_q <= '0;
      has_up_q   <= 1'b0;
      has_down_q <= 1'b0;
    end else if (neighbour_step.valid) begin
      older_q    <= previous_q;
      previous_q <= column;
      has_up_q   <= neighbour_step.has_up;
      has_down_q <= neighbour_step.has_down;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
    end else if (neighbour_step.valid && neighbour_step.bin_first) begin
      first_q <= '{up: column.up, cut: column.cut, down: column.down};
    end
  end

  // SCAN ORDER
  // Earlier neighbours must be strictly smaller and later ones smaller or equal. Row
  // i + 1 is earlier and row i - 1 later. Across the wrap the order follows the bin index.
  assign left_later    = neighbour_step.bin_second;
  assign right_earlier = neighbour_step.bin_first;

  assign up_clear = !has_up_q
      || (centre.cut > left.up && centre.cut > centre.up && centre.cut > right.up);
  assign down_clear = !has_down_q
      || (centre.cut >= left.down && centre.cut >= centre.down && centre.cut >= right.down);
  assign left_clear = left_later ? centre.cut >= left.cut : centre.cut > left.cut;
  assign right_clear = right_earlier ? centre.cut > right.cut : centre.cut >= right.cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q <= 1'b0;
    end else if (neighbour_step.valid) begin
      peak_q <= up_clear && down_clear && left_clear && right_clear;
    end
  end

  assign peak = peak_q;

  // Fields of the shared step that the test does not use
  logic unused_neighbour_step;

  assign unused_neighbour_step = ^neighbour_step;

endmodule
