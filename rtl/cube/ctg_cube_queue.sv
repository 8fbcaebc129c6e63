// Small flop queue of ctg_cube whose head is read straight from its entry.
module ctg_cube_queue #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [LEVEL_W-1:0] level
);

  // The queue hands over its head in the cycle after the push, with no read stage, so a
  // stream of short bursts keeps the write channel busy every cycle.
  logic [WIDTH-1:0] entry_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [LEVEL_W-1:0] level_q;
  logic push;
  logic pop;

  assign in_ready = level_q != LEVEL_W'(DEPTH);
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      if (push != pop) level_q <= push ? level_q + 1'b1 : level_q - 1'b1;
    end
  end

  // The free entry at the write pointer loads in every cycle and the push moves only the
  // pointer and the level, so the input valid never reaches the data enables.
  always_ff @(posedge clk) begin
    if (in_ready) entry_q[wr_ptr_q] <= in_data;
  end

  assign out_valid = level_q != '0;
  assign out_data  = entry_q[rd_ptr_q];
  assign level     = level_q;

endmodule
