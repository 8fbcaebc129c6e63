// Checker bind for ctg_aoa.

bind ctg_aoa ctg_aoa_checker #(
    .MACS(MACS),
    .MANTISSA_QUEUE_DEPTH(MANTISSA_QUEUE_DEPTH)
) u_aoa_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seq_aoa_start(seq_aoa_start),
    .seq_be_abort(seq_be_abort),
    .aoa_seq_done(aoa_seq_done),
    .aoa_seq_idle(aoa_seq_idle),
    .aoa_seq_busy(aoa_seq_busy),
    .seq_aoa_table_req(seq_aoa_table_req),
    .aoa_cube_rd_req_valid(aoa_cube_rd_req_valid),
    .aoa_cube_rd_req_ready(aoa_cube_rd_req_ready),
    .aoa_cube_rd_req(aoa_cube_rd_req),
    .aoa_cfar_rd_valid(aoa_cfar_rd_valid),
    .out_aoa_rd_valid(out_aoa_rd_valid),
    .list_push(u_fetch.list_push),
    .list_in_ready(u_fetch.list_in_ready),
    .cfar_rd_valid(cfar_out_rd_valid),
    .pending_push(u_fetch.request_issue && u_fetch.issue_first),
    .pending_in_ready(u_fetch.pending_in_ready),
    .mantissa_push(u_fetch.mantissa_push),
    .mantissa_in_ready(u_fetch.mantissa_in_ready),
    .exponent_push(u_fetch.exponent_push),
    .exponent_in_ready(u_fetch.exponent_in_ready),
    .tag_valid(u_fetch.tag_valid),
    .mantissa_credit(u_fetch.mantissa_credit_q),
    .exponent_credit(u_fetch.exponent_credit_q),
    .z_wr_en(correct_z_wr_en),
    .z_wr_addr(correct_z_wr_addr),
    .beam_running(u_beam.running_q),
    .beam_bank(u_beam.bank_q),
    .beam_ready_in(correct_beam_ready),
    .beam_ready_bank(correct_beam_bank),
    .beam_ready(u_beam.ready_q),
    .peak_handoff(beam_peak_valid && beam_peak.last),
    .peak_reading(u_peak.reading_q),
    .peak_step(u_peak.step_q),
    .beam_product_load(u_beam.product_load),
    .beam_product_valid(u_beam.meta_q[2].valid),
    .beam_acc_load(u_beam.acc_load),
    .beam_acc_valid(u_beam.meta_q[9].valid),
    .correct_load(u_correct.load),
    .correct_valid({
      u_correct.meta_q[10].valid,
      u_correct.meta_q[9].valid,
      u_correct.meta_q[8].valid,
      u_correct.meta_q[7].valid,
      u_correct.meta_q[6].valid,
      u_correct.meta_q[5].valid,
      u_correct.meta_q[4].valid,
      u_correct.meta_q[3].valid,
      u_correct.meta_q[2].valid,
      u_correct.meta_q[1].valid
    }),
    .power_write_agrees(beam_power_wr_en == ({2{beam_peak_valid
        && (beam_peak.vector[0] || beam_peak.last)}} & {beam_peak.bank, !beam_peak.bank})
        && (!beam_peak_valid || beam_power_wr_pair == beam_peak.vector[0]
        && beam_power_wr_row[beam_peak.bank] == beam_peak.vector[ctg_aoa_pkg::VECTOR_W-1:1]))
);
