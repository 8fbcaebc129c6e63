// Stand-in for ctg_fifo_sync in the proofs of the blocks that use it.
module ctg_fifo_sync #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [LEVEL_W-1:0] level
);

  // The model keeps the FIFO's order, its level and its ready exactly. It offers the head
  // word at once or one cycle late, by a free choice, and holds it until it is taken. Every behaviour of ctg_fifo_sync
  // is one of these, by the properties its own proof shows, so a block proved with the
  // model holds with the FIFO. The model's shift register is easy for a solver to relate to
  // a harness, which the FIFO's RAM and read stage are not.

  // A proof that looks only at the low bits of wide words may keep just those, by defining
  // CTG_FIFO_MODEL_BITS, and the other bits read as zero. This keeps a 256-bit beat queue
  // from filling the solver with bits no property reads.
`ifdef CTG_FIFO_MODEL_BITS
  localparam int unsigned KEPT_W = (WIDTH < `CTG_FIFO_MODEL_BITS) ? WIDTH : `CTG_FIFO_MODEL_BITS;
`else
  localparam int unsigned KEPT_W = WIDTH;
`endif

  logic [DEPTH-1:0][KEPT_W-1:0] entry_q;
  logic [LEVEL_W-1:0] level_q;
  logic               out_valid_q;
  logic               offer;  // free, left undriven for the solver
  logic               push;
  logic               pop;
  logic [LEVEL_W-1:0] level_next;

  assign in_ready   = !clear && (level_q != LEVEL_W'(DEPTH));
  assign push       = in_valid && in_ready;
  assign pop        = out_valid_q && out_ready;
  assign level_next = clear ? '0 : level_q + LEVEL_W'(push) - LEVEL_W'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q     <= '0;
      out_valid_q <= 1'b0;
    end else begin
      level_q     <= level_next;
      out_valid_q <= !clear && ((out_valid_q && !pop)
          || (level_next != '0 && (offer || (level_q != '0 && !out_valid_q))));
    end
  end

  // The head is entry 0. A pop shifts the entries down, and a push lands behind the last.
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (pop && i + 1 < DEPTH) begin
        entry_q[i] <= entry_q[i+1];
      end
      if (push && LEVEL_W'(i) == level_q - LEVEL_W'(pop)) begin
        entry_q[i] <= in_data[KEPT_W-1:0];
      end
    end
  end

  // The model's own invariant, which an induction needs.
  always_comb begin
    if (rst_n) begin
      a_model_level : assert (level_q <= LEVEL_W'(DEPTH) && (!out_valid_q || level_q != '0));
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = WIDTH'(entry_q[0]);
  assign level     = level_q;

endmodule
