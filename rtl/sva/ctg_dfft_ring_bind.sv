// Checker bind of the corner-turn ring slots.

bind ctg_dfft ctg_dfft_ring_checker u_dfft_ring_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(u_fetch.start),
    .stop(stop),
    .log2_chirps(log2_chirps),
    .ring_wr_en(ring_wr_en),
    .ring_wr_row(ring_wr_row),
    .ring_rd_en(ring_rd_en),
    .ring_rd_half(ring_rd_half),
    .ring_rd_row(ring_rd_row),
    .fetch_idle(fetch_idle),
    .feed_idle(feed_idle)
);
