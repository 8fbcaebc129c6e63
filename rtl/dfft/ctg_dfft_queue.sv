// First-word-fall-through queue of wide words with its control copied for every 32-bit chunk.
module ctg_dfft_queue #(
    parameter  int unsigned WIDTH   = 512,
    parameter  int unsigned DEPTH   = 8,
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

  // The stages and counts follow ctg_fifo_sync cycle for cycle: a storage array, a read
  // register and an output register, with a bypass into the output register. Every chunk
  // keeps its own copy of the stage control and one-hot slots, kept apart in synthesis,
  // so no control flop drives more than one chunk of the 512-bit datapath.

  localparam int unsigned CHUNK_BITS = 32;
  localparam int unsigned CHUNKS = (WIDTH + CHUNK_BITS - 1) / CHUNK_BITS;

  logic [LEVEL_W-1:0] level_q;
  logic               push;
  logic [ CHUNKS-1:0] chunk_out_valid;

  if (DEPTH < 2) begin : g_bad_depth
    $error("ctg_dfft_queue: DEPTH must be at least 2");
  end

  // LEVEL
  assign in_ready = level_q != LEVEL_W'(DEPTH);
  assign push     = in_valid && in_ready;
  assign level    = level_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (push != (out_valid && out_ready)) begin
      level_q <= push ? level_q + 1'b1 : level_q - 1'b1;
    end
  end

  // CHUNKS
  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
    localparam int unsigned LOW = chunk * CHUNK_BITS;
    localparam int unsigned BITS = (WIDTH - LOW < CHUNK_BITS) ? WIDTH - LOW : CHUNK_BITS;

    logic [LEVEL_W-1:0]           stored_q;  // words in the array
    logic                         read_valid_q;
    logic                         out_valid_q;
    logic [  DEPTH-1:0]           write_slot_q;
    logic [  DEPTH-1:0]           read_slot_q;
    logic [  DEPTH-1:0][BITS-1:0] entry_q;
    logic [   BITS-1:0]           read_data_q;
    logic [   BITS-1:0]           out_data_q;
    logic [   BITS-1:0]           picked;
    logic                         out_load;
    logic                         bypass;
    logic                         store;
    logic                         read_free;
    logic                         fetch;

    assign out_load  = !out_valid_q || out_ready;
    assign bypass    = push && (stored_q == '0) && !read_valid_q && out_load;
    assign store     = push && !bypass;
    assign read_free = !read_valid_q || out_load;
    assign fetch     = (stored_q != '0) && read_free;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stored_q     <= '0;
        read_valid_q <= 1'b0;
        out_valid_q  <= 1'b0;
        write_slot_q <= DEPTH'(1);
        read_slot_q  <= DEPTH'(1);
      end else begin
        if (store != fetch) begin
          stored_q <= store ? stored_q + 1'b1 : stored_q - 1'b1;
        end
        if (read_free) begin
          read_valid_q <= fetch;
        end
        if (out_load) begin
          out_valid_q <= read_valid_q || bypass;
        end
        if (store) begin
          write_slot_q <= {write_slot_q[DEPTH-2:0], write_slot_q[DEPTH-1]};
        end
        if (fetch) begin
          read_slot_q <= {read_slot_q[DEPTH-2:0], read_slot_q[DEPTH-1]};
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        if (store && write_slot_q[slot]) begin
          entry_q[slot] <= in_data[LOW+:BITS];
        end
      end
    end

    always_comb begin
      picked = '0;
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        picked = picked | (entry_q[slot] & {BITS{read_slot_q[slot]}});
      end
    end

    always_ff @(posedge clk) begin
      if (fetch) begin
        read_data_q <= picked;
      end
    end

    always_ff @(posedge clk) begin
      if (out_load && (read_valid_q || bypass)) begin
        out_data_q <= read_valid_q ? read_data_q : in_data[LOW+:BITS];
      end
    end

    assign out_data[LOW+:BITS] = out_data_q;
    assign chunk_out_valid[chunk] = out_valid_q;
  end

  // Every chunk holds the same valid, so the first one speaks for the queue.
  assign out_valid = chunk_out_valid[0];

  logic unused_out_valid;

  assign unused_out_valid = ^chunk_out_valid[CHUNKS-1:1];

endmodule
