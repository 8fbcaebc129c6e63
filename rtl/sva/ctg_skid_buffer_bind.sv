// Checker bind for ctg_skid_buffer.

bind ctg_skid_buffer ctg_skid_buffer_checker #(
    .WIDTH     (WIDTH),
    .GROUP_BITS(GROUP_BITS)
) u_skid_buffer_checker (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .held(held),
    .group_full(full_q),
    .group_write(write_q),
    .group_read(read_q)
);
