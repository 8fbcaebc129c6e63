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

  // Flops rather than a RAM, because all sixteen lanes read their own entry every cycle.
  logic [ ENTRIES-1:0][WEIGHT_W-1:0] taper_q;
  logic [WEIGHT_W-1:0]               rd_data_q;

  // ENTRIES
  // The table reads zero after a core reset, so an unwritten taper blanks fully.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      taper_q <= '0;
    end else if (table_wr_en) begin
      taper_q[table_wr_addr] <= table_wr_data;
    end
  end

  // READ PORT
  always_ff @(posedge core_clk) begin
    if (table_rd_en) begin
      rd_data_q <= taper_q[table_rd_addr];
    end
  end

  assign table_rd_data = rd_data_q;
  assign taper         = taper_q;

endmodule
