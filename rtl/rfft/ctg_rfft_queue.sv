// Short queue of wide entries, with its slot pointers copied for every chunk of an entry.
module ctg_rfft_queue #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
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

  localparam int unsigned CHUNK_BITS = 32;
  localparam int unsigned CHUNKS = (WIDTH + CHUNK_BITS - 1) / CHUNK_BITS;

  logic [LEVEL_W-1:0] level_q;
  logic               push;
  logic               pop;

  if (DEPTH < 2) begin : g_bad_depth
    $error("ctg_rfft_queue: DEPTH must be at least 2");
  end

  // LEVEL
  assign in_ready  = level_q != LEVEL_W'(DEPTH);
  assign out_valid = level_q != '0;
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;
  assign level     = level_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (push != pop) begin
      level_q <= push ? level_q + 1'b1 : level_q - 1'b1;
    end
  end

  // CHUNKS
  // Every chunk keeps its own one-hot write and read slots, kept apart in synthesis, so no
  // slot flop drives more than one chunk of the entries.
  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
    localparam int unsigned LOW = chunk * CHUNK_BITS;
    localparam int unsigned BITS = (WIDTH - LOW < CHUNK_BITS) ? WIDTH - LOW : CHUNK_BITS;

    logic [DEPTH-1:0]           write_slot_q;
    logic [DEPTH-1:0]           read_slot_q;
    logic [DEPTH-1:0][BITS-1:0] entry_q;
    logic [ BITS-1:0]           picked;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_slot_q <= DEPTH'(1);
        read_slot_q  <= DEPTH'(1);
      end else begin
        if (push) begin
          write_slot_q <= {write_slot_q[DEPTH-2:0], write_slot_q[DEPTH-1]};
        end
        if (pop) begin
          read_slot_q <= {read_slot_q[DEPTH-2:0], read_slot_q[DEPTH-1]};
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q <= '0;
      end else begin
        for (int unsigned slot = 0; slot < DEPTH; slot++) begin
          if (push && write_slot_q[slot]) begin
            entry_q[slot] <= in_data[LOW+:BITS];
          end
        end
      end
    end

    always_comb begin
      picked = '0;
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        picked = picked | (entry_q[slot] & {BITS{read_slot_q[slot]}});
      end
    end

    assign out_data[LOW+:BITS] = picked;
  end

endmodule
