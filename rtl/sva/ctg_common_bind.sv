// Checker binds for the common library.

bind ctg_fifo_sync ctg_fifo_sync_checker #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .COPIES(COPIES)
) u_fifo_sync_checker (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .level(level),
    .wr_addr_q(wr_addr_q),
    .rd_addr_q(rd_addr_q),
    .read_valid_q(read_valid_q),
    .wr_addr_copy_q(wr_addr_copy_q),
    .rd_addr_copy_q(rd_addr_copy_q),
    .read_valid_copy_q(read_valid_copy_q)
);

bind ctg_fifo_async ctg_fifo_async_checker #(
    .WIDTH(WIDTH),
    .LOG2_DEPTH(LOG2_DEPTH),
    .COPIES(COPIES)
) u_fifo_async_checker (
    .wr_clk(wr_clk),
    .wr_rst_n(wr_rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data(wr_data),
    .wr_overflow(wr_overflow),
    .rd_clk(rd_clk),
    .rd_rst_n(rd_rst_n),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data(rd_data),
    .rst_both_n(rst_both_n),
    .wr_state(wr_state),
    .wr_open(wr_open),
    .wr_clear(wr_clear),
    .wr_bin_q(wr_bin_q),
    .wr_gray_q(wr_gray_q),
    .wr_rd_bin_q(wr_rd_bin_q),
    .rd_state(rd_state),
    .rd_open(rd_open),
    .rd_clear(rd_clear),
    .rd_load(rd_load),
    .rd_bin_q(rd_bin_q),
    .rd_gray_q(rd_gray_q),
    .rd_wr_bin_next(rd_wr_bin_next),
    .rd_avail_q(rd_avail_q),
    .rd_out_valid_q(rd_out_valid_q),
    .rd_avail_copy_q(rd_avail_copy_q),
    .rd_out_valid_copy_q(rd_out_valid_copy_q),
    .rd_slot_copy_q(rd_slot_copy_q)
);

bind ctg_ram_sp ctg_ram_sp_checker #(
    .DEPTH(DEPTH)
) u_ram_sp_checker (
    .clk (clk),
    .en  (en),
    .addr(addr)
);

bind ctg_ram_1r1w ctg_ram_1r1w_checker #(
    .DEPTH(DEPTH),
    .ADDR_COPIES(ADDR_COPIES),
    .ENABLE_COPIES(ENABLE_COPIES)
) u_ram_1r1w_checker (
    .clk(clk),
    .wr_en(wr_en),
    .wr_addr(wr_addr),
    .rd_en(rd_en),
    .rd_addr(rd_addr)
);
