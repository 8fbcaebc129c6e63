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
  // so the input valid reaches three flops and never the data enables.
  for (genvar entry = 0; entry < 2; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (!entry_valid_q[entry] && write_entry_q == entry[0]) begin
        entry_q[entry] <= in_data;
      end
    end
  end

  assign out_valid = entry_valid_q[read_entry_q];
  assign out_data  = entry_q[read_entry_q];
  assign held      = entry_valid_q;

endmodule
