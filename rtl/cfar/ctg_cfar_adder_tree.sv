// Pipelined adder tree, one level of two-input adds per stage.
module ctg_cfar_adder_tree #(
    parameter  int unsigned INPUTS = 33,
    parameter  int unsigned WIDTH  = 44,
    localparam int unsigned LEVELS = $clog2(INPUTS),
    localparam int unsigned PAIRS  = (INPUTS + 1) / 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [ PAIRS-1:0]            in_valid,  // one copy per first-level add
    input  logic [INPUTS-1:0][WIDTH-1:0] in_terms,
    output logic [ WIDTH-1:0]            out_sum    // LEVELS cycles on
);

  function automatic int unsigned level_size(int unsigned level);
    int unsigned size = INPUTS;
    for (int unsigned l = 0; l < level; l++) begin
      size = (size + 1) / 2;
    end
    return size;
  endfunction

  // Every add has its own copy of the valid, which loads the WIDTH bits of its sum and
  // the copy of the add it feeds. The keep stops synthesis from merging the copies.
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned IN_SIZE = level_size(l);
    localparam int unsigned OUT_SIZE = level_size(l + 1);

    logic [ IN_SIZE-1:0][WIDTH-1:0] terms;
    logic [OUT_SIZE-1:0][WIDTH-1:0] sums_q;
    logic [OUT_SIZE-1:0]            enable;
    logic [OUT_SIZE-1:0]            valid_q;

    if (l == 0) begin : g_first
      assign terms  = in_terms;
      assign enable = in_valid;
    end else begin : g_next
      assign terms = g_level[l-1].sums_q;
      for (genvar k = 0; k < OUT_SIZE; k++) begin : g_enable
        assign enable[k] = g_level[l-1].valid_q[2*k];
      end
    end

    for (genvar k = 0; k < OUT_SIZE; k++) begin : g_add
      logic [WIDTH-1:0] sum;

      if (2 * k + 1 < IN_SIZE) begin : g_pair
        assign sum = terms[2*k] + terms[2*k+1];
      end else begin : g_single
        assign sum = terms[2*k];
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sums_q[k] <= '0;
        end else if (enable[k]) begin
          sums_q[k] <= sum;
        end
      end

      if (l + 1 < LEVELS && k % 2 == 0) begin : g_valid
        (* keep *)
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            valid_q[k] <= 1'b0;
          end else begin
            valid_q[k] <= enable[k];
          end
        end
      end else begin : g_no_valid
        assign valid_q[k] = 1'b0;
      end
    end

    logic unused_valid;

    assign unused_valid = ^valid_q;
  end

  assign out_sum = g_level[LEVELS-1].sums_q[0];

endmodule
