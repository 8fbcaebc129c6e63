// Checker bind for the angle unit's table copies.

bind ctg_aoa ctg_aoa_table_checker #(
    .MACS(MACS)
) u_aoa_table_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seq_aoa_table_req(seq_aoa_table_req),
    .seq_aoa_table_write(seq_aoa_table_write),
    .seq_aoa_table_select(seq_aoa_table_select),
    .seq_aoa_table_index(seq_aoa_table_index),
    .seq_aoa_table_wdata(seq_aoa_table_wdata),
    .table_steer_req(table_steer_req),
    .table_steer_write(table_steer_write),
    .table_steer_lane(table_steer_lane),
    .table_cal_req(table_cal_req),
    .table_cal_write(table_cal_write),
    .table_cal_rx(table_cal_rx),
    .table_step(table_step),
    .correct_take(u_correct.take),
    .correct_idle(correct_idle),
    .beam_idle(beam_idle)
);
