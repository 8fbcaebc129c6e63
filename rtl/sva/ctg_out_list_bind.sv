// Checker bind for the detection-list writer.

bind ctg_out_list ctg_out_list_checker u_out_list_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .seq_out_start         (seq_out_start),
    .seq_be_abort          (seq_be_abort),
    .out_seq_done          (out_seq_done),
    .out_seq_idle          (out_seq_idle),
    .out_cfar_rd_valid     (out_cfar_rd_valid),
    .out_cube_list_aw_valid(out_cube_list_aw_valid),
    .out_cube_list_aw_ready(out_cube_list_aw_ready),
    .out_cube_list_aw      (out_cube_list_aw),
    .out_cube_list_w_valid (out_cube_list_w_valid),
    .out_cube_list_w_ready (out_cube_list_w_ready),
    .out_cube_list_w       (out_cube_list_w)
);
