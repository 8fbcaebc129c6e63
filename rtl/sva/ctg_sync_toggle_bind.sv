// Checker bind of the toggle synchronizer.

bind ctg_sync_toggle ctg_sync_toggle_checker u_sync_toggle_checker (
    .src_clk(src_clk),
    .src_rst_n(src_rst_n),
    .src_pulse(src_pulse),
    .dst_clk(dst_clk),
    .dst_pulse(dst_pulse),
    .rst_both_n(rst_both_n),
    .src_toggle_q(src_toggle_q),
    .dst_toggle_sync(dst_toggle_sync),
    .dst_toggle_prev_q(dst_toggle_prev_q)
);
