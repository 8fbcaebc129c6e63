// Local-maximum test of the cell before each step, over three columns with the Doppler wrap.
module ctg_cfar_peak
  import ctg_pkg::*;
  import ctg_cfar_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             column_valid,    // stage 2, dropped by an abort
    input  logic             column_first,    // stage 2, bin 0
    input  logic             column_second,   // stage 2, bin 1
    input  ctg_cfar_step_t   neighbour_step,  // stage 3
    input  ctg_cfar_column_t column,          // stage 3
    output logic             peak             // stage 4, for the cell of the step before
);

  localparam int unsigned WORDS = 4;  // rows of a column

  // Rows i + 1, i, i - 1 of one bin
  typedef struct packed {
    logic [RD_W-1:0] up;
    logic [RD_W-1:0] cut;
    logic [RD_W-1:0] down;
  } trio_t;

  ctg_cfar_column_t             older_q;  // column two steps back
  ctg_cfar_column_t             previous_q;  // column one step back
  trio_t                        first_q;  // column 0 of the current row period
  logic                         has_up_q;  // of the cell one step back
  logic                         has_down_q;
  trio_t                        left;
  trio_t                        centre;
  trio_t                        right;
  logic                         left_later;  // bin d - 1 follows the cell in scan order
  logic                         right_earlier;
  logic                         up_clear;
  logic                         down_clear;
  logic                         left_clear;
  logic                         right_clear;
  logic                         peak_q;
  logic             [WORDS-1:0] shift_q;  // stage 3 copies: valid
  logic             [WORDS-1:0] hold_q;  // valid of bin 0
  logic             [WORDS-1:0] first_select_q;  // bin 0
  logic             [WORDS-1:0] second_select_q;  // bin 1
  logic                         test_valid_q;

  // STAGE COPIES
  // The valid and the bin flags of stage 3 are kept once per row of the column, kept apart
  // in synthesis, so each drives the enables and selects of one word.
  for (genvar w = 0; w < WORDS; w++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shift_q[w]         <= 1'b0;
        hold_q[w]          <= 1'b0;
        first_select_q[w]  <= 1'b0;
        second_select_q[w] <= 1'b0;
      end else begin
        shift_q[w]         <= column_valid;
        hold_q[w]          <= column_valid && column_first;
        first_select_q[w]  <= column_first;
        second_select_q[w] <= column_second;
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_valid_q <= 1'b0;
    end else begin
      test_valid_q <= column_valid;
    end
  end

  // COLUMNS
  // The cell of step c is bin c - 1 of this row, or bin Nc - 1 of the row before when
  // c = 0. Across the period boundary the column of bin Nc - 1 was taken one row up,
  // so its rows shift by one.
  assign centre = '{up: previous_q.up, cut: previous_q.cut, down: previous_q.down};

  assign left.up = second_select_q[0] ? older_q.cut : older_q.up;
  assign left.cut = second_select_q[1] ? older_q.down : older_q.cut;
  assign left.down = second_select_q[2] ? older_q.down2 : older_q.down;

  assign right.up = first_select_q[0] ? first_q.up : column.up;
  assign right.cut = first_select_q[1] ? first_q.cut : column.cut;
  assign right.down = first_select_q[2] ? first_q.down : column.down;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q.up    <= '0;
      previous_q.up <= '0;
    end else if (shift_q[0]) begin
      older_q.up    <= previous_q.up;
      previous_q.up <= column.up;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q.cut    <= '0;
      previous_q.cut <= '0;
    end else if (shift_q[1]) begin
      older_q.cut    <= previous_q.cut;
      previous_q.cut <= column.cut;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q.down    <= '0;
      previous_q.down <= '0;
    end else if (shift_q[2]) begin
      older_q.down    <= previous_q.down;
      previous_q.down <= column.down;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q.down2    <= '0;
      previous_q.down2 <= '0;
      has_up_q         <= 1'b0;
      has_down_q       <= 1'b0;
    end else if (shift_q[3]) begin
      older_q.down2    <= previous_q.down2;
      previous_q.down2 <= column.down2;
      has_up_q         <= neighbour_step.has_up;
      has_down_q       <= neighbour_step.has_down;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q.up <= '0;
    end else if (hold_q[0]) begin
      first_q.up <= column.up;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q.cut <= '0;
    end else if (hold_q[1]) begin
      first_q.cut <= column.cut;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q.down <= '0;
    end else if (hold_q[2]) begin
      first_q.down <= column.down;
    end
  end

  // SCAN ORDER
  // Earlier neighbours must be strictly smaller and later ones smaller or equal. Row
  // i + 1 is earlier and row i - 1 later. Across the wrap the order follows the bin index.
  assign left_later = second_select_q[3];
  assign right_earlier = first_select_q[3];

  assign up_clear = !has_up_q
      || (centre.cut > left.up && centre.cut > centre.up && centre.cut > right.up);
  assign down_clear = !has_down_q
      || (centre.cut >= left.down && centre.cut >= centre.down && centre.cut >= right.down);
  assign left_clear = left_later ? centre.cut >= left.cut : centre.cut > left.cut;
  assign right_clear = right_earlier ? centre.cut > right.cut : centre.cut >= right.cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q <= 1'b0;
    end else if (test_valid_q) begin
      peak_q <= up_clear && down_clear && left_clear && right_clear;
    end
  end

  assign peak = peak_q;

  // Fields of the shared step that the test does not use
  logic unused_neighbour_step;
  logic unused_hold;

  assign unused_neighbour_step = ^neighbour_step;
  assign unused_hold = hold_q[3];

endmodule
