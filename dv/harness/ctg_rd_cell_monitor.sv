// Hands every RD cell that ctg_cfar takes to the C++ testbench.
module ctg_rd_cell_monitor
  import ctg_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         dfft_cfar_cell_valid,
    input logic         dfft_cfar_cell_ready,
    input ctg_rd_cell_t dfft_cfar_cell
);

  import "DPI-C" function void ctg_rd_cell_seen(
    input int unsigned row,
    input int unsigned dbin,
    input int unsigned power,
    input bit          row_first,
    input bit          row_last,
    input bit          map_last
  );

  always_ff @(posedge clk) begin
    if (rst_n && dfft_cfar_cell_valid && dfft_cfar_cell_ready) begin
      ctg_rd_cell_seen(32'(dfft_cfar_cell.row), 32'(dfft_cfar_cell.dbin), 32'(dfft_cfar_cell.power),
                       dfft_cfar_cell.row_first, dfft_cfar_cell.row_last, dfft_cfar_cell.map_last);
    end
  end

endmodule

bind ctg_cfar ctg_rd_cell_monitor u_rd_cell_monitor (
    .clk                 (clk),
    .rst_n               (rst_n),
    .dfft_cfar_cell_valid(dfft_cfar_cell_valid),
    .dfft_cfar_cell_ready(dfft_cfar_cell_ready),
    .dfft_cfar_cell      (dfft_cfar_cell)
);
