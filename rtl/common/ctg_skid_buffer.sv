// Two-entry buffer whose ready, valid and data outputs all come from flops.
module ctg_skid_buffer #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,      // empties both entries, a push in the same cycle is lost
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic [      1:0] held        // entry flags
);

  logic [1:0]            entry_valid_q;
  logic [1:0][WIDTH-1:0] entry_q;
  logic                  write_entry_q;
  logic                  read_entry_q;
  logic                  push;
  logic                  pop;

  // HANDSHAKE
  // The producer may write only when the entry at the write pointer is free, which the flags
  // show a cycle ahead, so entries still leave back to back under a steady ready.
  assign in_ready = !entry_valid_q[write_entry_q];
  assign push     = in_valid && in_ready && !clear;
  assign pop      = out_valid && out_ready && !clear;

  // ENTRY FLAGS AND POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      write_entry_q <= 1'b0;
      read_entry_q  <= 1'b0;
    end else if (clear) begin
      entry_valid_q <= '0;
      write_entry_q <= 1'b0;
      read_entry_q  <= 1'b0;
    end else begin
      for (int entry = 0; entry < 2; entry++) begin
        if (push && write_entry_q == entry[0]) begin
          entry_valid_q[entry] <= 1'b1;
        end else if (pop && read_entry_q == entry[0]) begin
          entry_valid_q[entry] <= 1'b0;
        end
      end
      if (push) write_entry_q <= !write_entry_q;
      if (pop) read_entry_q <= !read_entry_q;
    end
  end

  // ENTRIES
  // A free entry at the write pointer loads in every cycle and the push only sets its flag,
  // so the input valid reaches the flags, the pointer and their copies, never the data
  // enables. Every group of up to COPY_BITS data bits takes its load enables and its read
  // select from copies of the flags and pointers of its own, so no control flop drives the
  // whole width.
  localparam int unsigned COPY_BITS = 32;
  localparam int unsigned COPIES = (WIDTH + COPY_BITS - 1) / COPY_BITS;

  logic [COPIES-1:0][1:0] copy_valid_q;
  logic [COPIES-1:0]      copy_write_q;
  logic [COPIES-1:0]      copy_read_q;

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    localparam int unsigned LOW = c * COPY_BITS;
    localparam int unsigned BITS = (WIDTH - LOW < COPY_BITS) ? WIDTH - LOW : COPY_BITS;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        copy_valid_q[c] <= '0;
        copy_write_q[c] <= 1'b0;
        copy_read_q[c]  <= 1'b0;
      end else if (clear) begin
        copy_valid_q[c] <= '0;
        copy_write_q[c] <= 1'b0;
        copy_read_q[c]  <= 1'b0;
      end else begin
        for (int entry = 0; entry < 2; entry++) begin
          if (push && write_entry_q == entry[0]) begin
            copy_valid_q[c][entry] <= 1'b1;
          end else if (pop && read_entry_q == entry[0]) begin
            copy_valid_q[c][entry] <= 1'b0;
          end
        end
        if (push) copy_write_q[c] <= !copy_write_q[c];
        if (pop) copy_read_q[c] <= !copy_read_q[c];
      end
    end

    for (genvar entry = 0; entry < 2; entry++) begin : g_entry
      always_ff @(posedge clk) begin
        if (!copy_valid_q[c][entry] && copy_write_q[c] == entry[0]) begin
          entry_q[entry][LOW+:BITS] <= in_data[LOW+:BITS];
        end
      end
    end

    assign out_data[LOW+:BITS] = entry_q[copy_read_q[c]][LOW+:BITS];
  end

  assign out_valid = entry_valid_q[read_entry_q];
  assign held      = entry_valid_q;

endmodule
