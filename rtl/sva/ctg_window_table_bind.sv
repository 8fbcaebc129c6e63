// Checker bind for the window table.

bind ctg_window_table ctg_window_table_checker u_window_table_checker (
    .clk(clk),
    .rst_n(rst_n),
    .table_req(table_req),
    .table_write(table_write)
);
