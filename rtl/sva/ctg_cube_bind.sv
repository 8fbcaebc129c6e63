// Checker bind for ctg_cube.

bind ctg_cube ctg_cube_checker u_cube_checker (
    .clk(clk),
    .rst_n(rst_n),
    .bfp_cube_chirp_valid(bfp_cube_chirp_valid),
    .bfp_cube_chirp_ready(bfp_cube_chirp_ready),
    .bfp_cube_chirp(bfp_cube_chirp),
    .bfp_cube_record_valid(bfp_cube_record_valid),
    .bfp_cube_record_ready(bfp_cube_record_ready),
    .bfp_cube_record(bfp_cube_record),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_arvalid(m_axi_arvalid),
    .tag_out_valid(tag_out_valid),
    .outstanding_q(outstanding_q)
);
