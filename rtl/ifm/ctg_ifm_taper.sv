// Taper table of the interference blanking, written through the indirect table port.
module ctg_ifm_taper #(
    parameter  int unsigned ENTRIES  = 16,
    localparam int unsigned ADDR_W   = $clog2(ENTRIES),
    localparam int unsigned WEIGHT_W = 16
) (
    input  logic                              core_clk,
    input  logic                              core_rst_n,
    input  logic                              table_wr_en,
    input  logic [  ADDR_W-1:0]               table_wr_addr,
    input  logic [WEIGHT_W-1:0]               table_wr_data,
    input  logic                              table_rd_en,
    input  logic [  ADDR_W-1:0]               table_rd_addr,
    output logic [WEIGHT_W-1:0]               table_rd_data,
    output logic [ ENTRIES-1:0][WEIGHT_W-1:0] taper
);

  // Each group of entries has its own registered copy of the write request, so no input of
  // the table port reaches more than one copy flop per group. A write lands one cycle after
  // its request.
  localparam int unsigned GROUP = 4;
  localparam int unsigned COPIES = ENTRIES / GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUP);

  // Flops rather than a RAM, because all sixteen lanes read their own entry every cycle.
  logic [ ENTRIES-1:0][WEIGHT_W-1:0] taper_q;
  logic [WEIGHT_W-1:0]               rd_data_q;

  // WRITE COPIES
  logic [  COPIES-1:0]               wr_en_q;
  logic [  COPIES-1:0][ GROUP_W-1:0] wr_entry_q;
  logic [  COPIES-1:0][WEIGHT_W-1:0] wr_data_q;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    (* keep *)logic                wr_en_copy_q;
    (* keep *)logic [ GROUP_W-1:0] wr_entry_copy_q;
    (* keep *)logic [WEIGHT_W-1:0] wr_data_copy_q;

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        wr_en_copy_q <= 1'b0;
      end else begin
        wr_en_copy_q <= table_wr_en && (table_wr_addr[ADDR_W-1:GROUP_W] == (ADDR_W - GROUP_W)'(copy));
      end
    end

    // Entry and data follow the port every cycle, so the request reaches only the enables.
    always_ff @(posedge core_clk) begin
      wr_entry_copy_q <= table_wr_addr[GROUP_W-1:0];
      wr_data_copy_q  <= table_wr_data;
    end

    assign wr_en_q[copy]    = wr_en_copy_q;
    assign wr_entry_q[copy] = wr_entry_copy_q;
    assign wr_data_q[copy]  = wr_data_copy_q;
  end

  // ENTRIES
  // The table reads zero after a core reset, so an unwritten taper blanks fully.
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    localparam int unsigned COPY = entry / GROUP;

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        taper_q[entry] <= '0;
      end else if (wr_en_q[COPY] && (wr_entry_q[COPY] == GROUP_W'(entry % GROUP))) begin
        taper_q[entry] <= wr_data_q[COPY];
      end
    end
  end

  // READ PORT
  // The read request is registered before the entry pick, so the index reaches one flop per
  // bit here, and the data returns two cycles after the request.
  logic              rd_en_q;
  logic [ADDR_W-1:0] rd_addr_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rd_en_q <= 1'b0;
    end else begin
      rd_en_q <= table_rd_en;
    end
  end

  always_ff @(posedge core_clk) begin
    rd_addr_q <= table_rd_addr;
  end

  always_ff @(posedge core_clk) begin
    if (rd_en_q) begin
      rd_data_q <= taper_q[rd_addr_q];
    end
  end

  assign table_rd_data = rd_data_q;
  assign taper         = taper_q;

endmodule
