// Checker bind of the angle fetch order.

bind ctg_aoa ctg_aoa_order_checker #(
    .MANTISSA_W(MANTISSA_W)
) u_aoa_order_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(u_fetch.start),
    .stop(u_fetch.stop),
    .seq_be_abort(seq_be_abort),
    .buffer(u_fetch.buffer),
    .num_slots(u_fetch.num_slots),
    .log2_chirps(u_fetch.log2_chirps),
    .count(u_fetch.count),
    .aoa_cfar_rd_valid(aoa_cfar_rd_valid),
    .aoa_cfar_rd_index(aoa_cfar_rd_index),
    .entry_row(cfar_out_rd_entry.row),
    .entry_dbin(cfar_out_rd_entry.dbin),
    .request_issue(u_fetch.request_issue),
    .issue_index(u_fetch.list_head.index),
    .aoa_cube_rd_req_valid(aoa_cube_rd_req_valid),
    .aoa_cube_rd_req_ready(aoa_cube_rd_req_ready),
    .aoa_cube_rd_req(aoa_cube_rd_req),
    .cube_aoa_rd_beat_valid(cube_aoa_rd_beat_valid),
    .beat_data(cube_aoa_rd_beat.data),
    .correct_slot_take(correct_slot_take),
    .fetch_slot_mantissas(fetch_slot_mantissas),
    .fetch_slot_exponent(fetch_slot_exponent),
    .correct_pending_take(correct_pending_take),
    .pending_index(fetch_pending.index)
);
