// Line buffers of the RD map, one RAM per row slot, read a whole column per step.
module ctg_cfar_lines
  import ctg_pkg::*;
  import ctg_cfar_pkg::*;
#(
    parameter int unsigned SLOTS = LINE_SLOTS  // fewer only for a reduced synthesis run
) (
    input logic clk,
    input logic rst_n,
    input logic step_valid,  // stage 0
    input logic [DBIN_W-1:0] step_bin,
    input logic [DBIN_W-1:0] step_bin_next,  // bin of the next cycle
    input logic write_valid,
    input logic [LINE_SLOT_W-1:0] write_slot,
    input logic [RD_W-1:0] write_power,
    input logic rotate_valid,  // stage 1, dropped by an abort
    input logic [LINE_SLOT_W-1:0] rotate_cut_slot,  // stage 1
    output logic [SLOTS-1:0][RD_W-1:0] slot_power,  // stage 2
    output ctg_cfar_column_t column  // stage 3
);

  localparam int unsigned GROUP_SLOTS = 4;
  localparam int unsigned GROUPS = (SLOTS + GROUP_SLOTS - 1) / GROUP_SLOTS;
  localparam int unsigned ROWS = 4;  // up, cut, down, down2

  logic             [ SLOTS-1:0][  RD_W-1:0] ram_rdata;
  logic             [GROUPS-1:0][DBIN_W-1:0] read_bin_q;
  logic             [ SLOTS-1:0]             write_enable_q;
  logic             [ SLOTS-1:0][DBIN_W-1:0] write_bin_q;
  logic             [ SLOTS-1:0][  RD_W-1:0] write_power_q;
  logic             [ SLOTS-1:0]             cut_hot;
  logic             [  ROWS-1:0][ SLOTS-1:0] row_hot;
  logic             [  ROWS-1:0][ SLOTS-1:0] pick_q;
  logic             [  ROWS-1:0]             column_valid_q;
  logic             [  ROWS-1:0][  RD_W-1:0] picked;
  ctg_cfar_column_t                          column_q;

  // READ COPIES
  // Each group of four slots has its own registered copy of the step bin, which equals
  // step_bin in every cycle, so no flop drives the address of more than four RAMs. The
  // keep stops synthesis from merging the copies.
  for (genvar g = 0; g < GROUPS; g++) begin : g_read
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_bin_q[g] <= '0;
      end else begin
        read_bin_q[g] <= step_bin_next;
      end
    end
  end

  // WRITE COPIES
  // The write of a cell reaches its slot one cycle after the step. The column read of that
  // step has then taken the old word, and the next read of the address is a row period on.
  for (genvar s = 0; s < SLOTS; s++) begin : g_write
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_enable_q[s] <= 1'b0;
        write_bin_q[s]    <= '0;
        write_power_q[s]  <= '0;
      end else begin
        write_enable_q[s] <= write_valid && write_slot == LINE_SLOT_W'(s);
        if (write_valid && write_slot == LINE_SLOT_W'(s)) begin
          write_bin_q[s]   <= step_bin;
          write_power_q[s] <= write_power;
        end
      end
    end
  end

  // ROW SLOTS
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    ctg_ram_1r1w #(
        .WIDTH       (RD_W),
        .DEPTH       (LINE_DEPTH),
        .READ_LATENCY(2)
    ) u_row (
        .clk    (clk),
        .wr_en  (write_enable_q[s]),
        .wr_addr(write_bin_q[s]),
        .wr_data(write_power_q[s]),
        .rd_en  (step_valid),
        .rd_addr(read_bin_q[s/GROUP_SLOTS]),
        .rd_data(ram_rdata[s])
    );
  end

  assign slot_power = ram_rdata;

  // NEIGHBOUR ROWS
  // Row i + k sits in slot cut - k, modulo the slot count. The four picks are one-hot,
  // registered a stage early, and every pick bit has its own flop that gates one word.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      cut_hot[s] = rotate_cut_slot == LINE_SLOT_W'(s);
    end
    for (int s = 0; s < SLOTS; s++) begin
      row_hot[0][s] = cut_hot[(s+1)%SLOTS];  // up, i + 1
      row_hot[1][s] = cut_hot[s];  // cut, i
      row_hot[2][s] = cut_hot[(s+SLOTS-1)%SLOTS];  // down, i - 1
      row_hot[3][s] = cut_hot[(s+SLOTS-2)%SLOTS];  // down2, i - 2
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar s = 0; s < SLOTS; s++) begin : g_pick
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pick_q[r][s] <= 1'b0;
        end else begin
          pick_q[r][s] <= row_hot[r][s];
        end
      end
    end

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        column_valid_q[r] <= 1'b0;
      end else begin
        column_valid_q[r] <= rotate_valid;
      end
    end

    always_comb begin
      picked[r] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        picked[r] = picked[r] | (ram_rdata[s] & {RD_W{pick_q[r][s]}});
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_q.up <= '0;
    end else if (column_valid_q[0]) begin
      column_q.up <= picked[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_q.cut <= '0;
    end else if (column_valid_q[1]) begin
      column_q.cut <= picked[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_q.down <= '0;
    end else if (column_valid_q[2]) begin
      column_q.down <= picked[2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_q.down2 <= '0;
    end else if (column_valid_q[3]) begin
      column_q.down2 <= picked[3];
    end
  end

  assign column = column_q;

endmodule
