// Two-entry buffer whose ready, valid and data outputs all come from flops.
module ctg_skid_buffer #(
    parameter int unsigned WIDTH      = 8,
    parameter int unsigned GROUP_BITS = 48  // data bits per copy of the state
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

  // The state is kept once per group of up to GROUP_BITS data bits, and every group forms its
  // own push and pop from the ports and its own state. The input valid and the output ready
  // therefore drive one gate per group and reach two flops per group, and no control flop
  // drives more than one group. Group 0 gives the ready, the valid and the flags. A wide
  // payload takes wider groups where the handshake inputs must reach fewer flops.
  localparam int unsigned GROUPS = (WIDTH + GROUP_BITS - 1) / GROUP_BITS;

  logic [       1:0][WIDTH-1:0] entry_q;
  logic [GROUPS-1:0]            full_q;  // both entries held
  logic [GROUPS-1:0]            write_q;  // entry written next
  logic [GROUPS-1:0]            read_q;  // entry presented

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned LOW = g * GROUP_BITS;
    localparam int unsigned BITS = (WIDTH - LOW < GROUP_BITS) ? WIDTH - LOW : GROUP_BITS;

    logic one_held;
    logic push;
    logic pop;

    // HANDSHAKE
    // The producer may write only while an entry is free, which the state shows a cycle
    // ahead, so entries still leave back to back under a steady ready.
    assign one_held = write_q[g] != read_q[g];
    assign push     = in_valid && !full_q[g] && !clear;
    assign pop      = (full_q[g] || one_held) && out_ready && !clear;

    // STATE
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        full_q[g]  <= 1'b0;
        write_q[g] <= 1'b0;
        read_q[g]  <= 1'b0;
      end else if (clear) begin
        full_q[g]  <= 1'b0;
        write_q[g] <= 1'b0;
        read_q[g]  <= 1'b0;
      end else begin
        if (push) write_q[g] <= !write_q[g];
        if (pop) read_q[g] <= !read_q[g];
        if (pop) begin
          full_q[g] <= 1'b0;
        end else if (push && one_held) begin
          full_q[g] <= 1'b1;
        end
      end
    end

    // ENTRIES
    // The entry at the write pointer loads in every cycle while the buffer is not full, and
    // a push only moves the pointer, so the input valid never reaches the data enables.
    for (genvar entry = 0; entry < 2; entry++) begin : g_entry
      always_ff @(posedge clk) begin
        if (write_q[g] == entry[0] && !full_q[g]) begin
          entry_q[entry][LOW+:BITS] <= in_data[LOW+:BITS];
        end
      end
    end

    assign out_data[LOW+:BITS] = entry_q[read_q[g]][LOW+:BITS];
  end

  // PORTS
  assign in_ready  = !full_q[0];
  assign out_valid = full_q[0] || (write_q[0] != read_q[0]);
  assign held[0]   = full_q[0] || (out_valid && read_q[0] == 1'b0);
  assign held[1]   = full_q[0] || (out_valid && read_q[0] == 1'b1);

endmodule
