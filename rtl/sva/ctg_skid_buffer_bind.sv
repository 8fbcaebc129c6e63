// Checker bind for ctg_skid_buffer.

bind ctg_skid_buffer ctg_skid_buffer_checker #(
    .WIDTH(WIDTH)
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
    .entry_valid(entry_valid_q),
    .write_entry(write_entry_q),
    .read_entry(read_entry_q),
    .copy_valid(copy_valid_q),
    .copy_write(copy_write_q),
    .copy_read(copy_read_q)
);
