// Checker binds for ctg_cfar.

bind ctg_cfar ctg_cfar_checker u_cfar_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .seq_cfar_start      (seq_cfar_start),
    .seq_be_abort        (seq_be_abort),
    .cfar_seq_done       (cfar_seq_done),
    .cfar_seq_busy       (cfar_seq_busy),
    .cfar_seq_idle       (cfar_seq_idle),
    .seq_cfar_table_req  (seq_cfar_table_req),
    .dfft_cfar_cell_valid(dfft_cfar_cell_valid),
    .dfft_cfar_cell_ready(dfft_cfar_cell_ready),
    .dfft_cfar_cell      (dfft_cfar_cell),
    .out_cfar_rd_valid   (out_cfar_rd_valid),
    .cfar_out_count      (cfar_out_count),
    .cell_take           (cell_take),
    .cell_q              (cell_q),
    .step_valid          (step_valid),
    .bin_q               (bin_q),
    .test_row_q          (test_row_q),
    .frame_q             (frame_q),
    .list_depth_q        (list_depth_q),
    .reads_open_q        (reads_open_q),
    .cut_slot_q          (cut_slot_q),
    .write_slot_q        (write_slot_q),
    .weight_table_access (u_range.table_req_q[0]),
    .weight_ring_read    (u_range.ring_read),
    .weight_requests     (u_range.table_req_q),
    .weight_writes       (u_range.table_write_q),
    .weight_indices      (u_range.table_index_q),
    .row_write_enables   (u_doppler.write_enable_q),
    .row_write_addresses (u_doppler.write_address_q)
);

bind ctg_cfar_sorter ctg_cfar_sorter_checker u_sorter_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .window_q(window_q),
    .next_q  (next_q)
);
