// Line buffers of the RD map, one RAM per row slot, read a whole column per step.
module ctg_cfar_lines
  import ctg_pkg::*;
  import ctg_cfar_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  step_valid,      // stage 0
    input  logic             [      DBIN_W-1:0]   step_bin,
    input  logic                                  write_valid,
    input  logic             [ LINE_SLOT_W-1:0]   write_slot,
    input  logic             [        RD_W-1:0]   write_power,
    input  ctg_cfar_step_t                        column_step,     // stage 2
    output logic             [  LINE_SLOTS-1:0][RD_W-1:0] slot_power,  // stage 2
    output ctg_cfar_column_t                      column           // stage 3
);

  logic             [LINE_SLOTS-1:0][RD_W-1:0] ram_rdata;
  logic             [LINE_SLOT_W-1:0]          up_slot;
  logic             [LINE_SLOT_W-1:0]          down_slot;
  logic             [LINE_SLOT_W-1:0]          down2_slot;
  ctg_cfar_column_t                            column_q;

  // ROW SLOTS
  for (genvar s = 0; s < LINE_SLOTS; s++) begin : g_slot
    ctg_ram_1r1w #(
        .WIDTH       (RD_W),
        .DEPTH       (LINE_DEPTH),
        .READ_LATENCY(2)
    ) u_row (
        .clk    (clk),
        .wr_en  (write_valid && write_slot == LINE_SLOT_W'(s)),
        .wr_addr(step_bin),
        .wr_data(write_power),
        .rd_en  (step_valid),
        .rd_addr(step_bin),
        .rd_data(ram_rdata[s])
    );
  end

  assign slot_power = ram_rdata;

  // NEIGHBOUR ROWS
  // Row i + k sits in slot cut - k, modulo the slot count.
  assign up_slot    = (column_step.cut_slot == '0) ? LINE_SLOT_W'(LINE_SLOTS - 1)
                                                   : column_step.cut_slot - 1'b1;
  assign down_slot  = (column_step.cut_slot == LINE_SLOT_W'(LINE_SLOTS - 1)) ? '0
                                                   : column_step.cut_slot + 1'b1;
  assign down2_slot = (column_step.cut_slot >= LINE_SLOT_W'(LINE_SLOTS - 2))
                    ? column_step.cut_slot - LINE_SLOT_W'(LINE_SLOTS - 2)
                    : column_step.cut_slot + LINE_SLOT_W'(2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_q <= '0;
    end else if (column_step.valid) begin
      column_q.up    <= ram_rdata[up_slot];
      column_q.cut   <= ram_rdata[column_step.cut_slot];
      column_q.down  <= ram_rdata[down_slot];
      column_q.down2 <= ram_rdata[down2_slot];
    end
  end

  assign column = column_q;

  // Fields of the shared step that the buffers do not use
  logic unused_column_step;

  assign unused_column_step = ^column_step;

endmodule
