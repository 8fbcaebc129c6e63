// Pipelined adder tree, one level of two-input adds per stage.
module ctg_cfar_adder_tree #(
    parameter int unsigned INPUTS = 33,
    parameter int unsigned WIDTH  = 44,
    localparam int unsigned LEVELS = $clog2(INPUTS)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic [INPUTS-1:0][WIDTH-1:0]  in_terms,
    output logic [ WIDTH-1:0]             out_sum    // LEVELS cycles on
);

  function automatic int unsigned level_size(int unsigned level);
    int unsigned size = INPUTS;
    for (int unsigned l = 0; l < level; l++) begin
      size = (size + 1) / 2;
    end
    return size;
  endfunction

  logic [LEVELS-1:0] valid_q;

  assign valid_q[0] = in_valid;

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned IN_SIZE = level_size(l);
    localparam int unsigned OUT_SIZE = level_size(l + 1);

    logic [IN_SIZE-1:0][WIDTH-1:0]  terms;
    logic [OUT_SIZE-1:0][WIDTH-1:0] sums_q;

    if (l == 0) begin : g_first
      assign terms = in_terms;
    end else begin : g_next
      assign terms = g_level[l-1].sums_q;
    end

    if (l + 1 < LEVELS) begin : g_valid
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[l+1] <= 1'b0;
        end else begin
          valid_q[l+1] <= valid_q[l];
        end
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
        end else if (valid_q[l]) begin
          sums_q[k] <= sum;
        end
      end
    end
  end

  assign out_sum = g_level[LEVELS-1].sums_q[0];

endmodule
