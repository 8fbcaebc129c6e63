// Checker bind of the list writer's order (full build).

bind ctg_rsp_full ctg_list_order_checker u_list_order_checker (
    .clk(core_clk),
    .rst_n(core_rst_sync_n),
    .seq_out_start(seq_out_start),
    .seq_be_abort(seq_be_abort),
    .list_base(seq_be_cfg.list_base),
    .cfar_out_count(cfar_out_count),
    .out_seq_done(out_seq_done),
    .out_seq_idle(out_seq_idle),
    .aw_valid(out_cube_list_aw_valid),
    .aw_ready(out_cube_list_aw_ready),
    .aw_addr(out_cube_list_aw.addr),
    .w_valid(out_cube_list_w_valid),
    .w_ready(out_cube_list_w_ready),
    .w_last(out_cube_list_w.last),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bid(m_axi_bid),
    .be_irq_detections(u_front.u_seq.be_irq_detections)
);
