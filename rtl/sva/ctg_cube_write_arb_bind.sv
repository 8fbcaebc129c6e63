// Checker bind of the cube write arbiter.

bind ctg_cube_write_arb ctg_cube_write_arb_checker #(
    .CLIENTS(CLIENTS)
) u_write_arb_checker (
    .clk(clk),
    .rst_n(rst_n),
    .grant(grant),
    .pick_index(pick_index),
    .client_aw_valid(client_aw_valid),
    .client_aw_allowed(client_aw_allowed),
    .client_aw_ready(client_aw_ready),
    .client_w_ready(client_w_ready),
    .aw_valid(aw_valid),
    .aw_ready(aw_ready),
    .aw_client(aw_entry.client),
    .beat_valid(beat_valid),
    .beat_ready(beat_ready),
    .beat_last(beat.last)
);
