// Checker bind of the angle fetch order.

bind ctg_aoa ctg_aoa_order_checker u_aoa_order_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(u_fetch.start),
    .stop(u_fetch.stop),
    .request_issue(u_fetch.request_issue),
    .issue_index(u_fetch.list_head.index),
    .aoa_cube_rd_req_valid(aoa_cube_rd_req_valid),
    .aoa_cube_rd_req_ready(aoa_cube_rd_req_ready),
    .request_slot(aoa_cube_rd_req.slot),
    .request_exponent(aoa_cube_rd_req.exponent_plane),
    .request_beats(aoa_cube_rd_req.beats),
    .cube_aoa_rd_beat_valid(cube_aoa_rd_beat_valid),
    .beat_data(cube_aoa_rd_beat.data),
    .correct_slot_take(correct_slot_take),
    .fetch_slot_mantissas(fetch_slot_mantissas),
    .correct_pending_take(correct_pending_take),
    .pending_index(fetch_pending.index)
);
