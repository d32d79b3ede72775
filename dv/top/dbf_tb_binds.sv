// ring limits of master 0: 16 fetch beats and one record beat, four completion writes
bind dbf_cluster dbf_axi4_sva #(
    .RING_READ_BEATS(17),
    .RING_WRITES(4)
) u_m0_axi_sva (
    .clk(clk),
    .rst(rst),
    .awvalid(m0_axi_awvalid),
    .awready(m0_axi_awready),
    .awid(m0_axi_awid),
    .awaddr(m0_axi_awaddr),
    .awlen(m0_axi_awlen),
    .awsize(m0_axi_awsize),
    .awburst(m0_axi_awburst),
    .awlock(m0_axi_awlock),
    .awcache(m0_axi_awcache),
    .awprot(m0_axi_awprot),
    .wvalid(m0_axi_wvalid),
    .wready(m0_axi_wready),
    .wdata(m0_axi_wdata),
    .wstrb(m0_axi_wstrb),
    .wlast(m0_axi_wlast),
    .bvalid(m0_axi_bvalid),
    .bready(m0_axi_bready),
    .bid(m0_axi_bid),
    .arvalid(m0_axi_arvalid),
    .arready(m0_axi_arready),
    .arid(m0_axi_arid),
    .araddr(m0_axi_araddr),
    .arlen(m0_axi_arlen),
    .arsize(m0_axi_arsize),
    .arburst(m0_axi_arburst),
    .arlock(m0_axi_arlock),
    .arcache(m0_axi_arcache),
    .arprot(m0_axi_arprot),
    .rvalid(m0_axi_rvalid),
    .rready(m0_axi_rready),
    .rid(m0_axi_rid),
    .rlast(m0_axi_rlast)
);

bind dbf_cluster dbf_axi4_sva u_m1_axi_sva (
    .clk(clk),
    .rst(rst),
    .awvalid(m1_axi_awvalid),
    .awready(m1_axi_awready),
    .awid(m1_axi_awid),
    .awaddr(m1_axi_awaddr),
    .awlen(m1_axi_awlen),
    .awsize(m1_axi_awsize),
    .awburst(m1_axi_awburst),
    .awlock(m1_axi_awlock),
    .awcache(m1_axi_awcache),
    .awprot(m1_axi_awprot),
    .wvalid(m1_axi_wvalid),
    .wready(m1_axi_wready),
    .wdata(m1_axi_wdata),
    .wstrb(m1_axi_wstrb),
    .wlast(m1_axi_wlast),
    .bvalid(m1_axi_bvalid),
    .bready(m1_axi_bready),
    .bid(m1_axi_bid),
    .arvalid(m1_axi_arvalid),
    .arready(m1_axi_arready),
    .arid(m1_axi_arid),
    .araddr(m1_axi_araddr),
    .arlen(m1_axi_arlen),
    .arsize(m1_axi_arsize),
    .arburst(m1_axi_arburst),
    .arlock(m1_axi_arlock),
    .arcache(m1_axi_arcache),
    .arprot(m1_axi_arprot),
    .rvalid(m1_axi_rvalid),
    .rready(m1_axi_rready),
    .rid(m1_axi_rid),
    .rlast(m1_axi_rlast)
);

bind dbf_cluster dbf_axil_sva u_axil_sva (
    .clk(clk),
    .rst(rst),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .awaddr(s_axil_awaddr),
    .wvalid(s_axil_wvalid),
    .wready(s_axil_wready),
    .wdata(s_axil_wdata),
    .wstrb(s_axil_wstrb),
    .bvalid(s_axil_bvalid),
    .bready(s_axil_bready),
    .bresp(s_axil_bresp),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .araddr(s_axil_araddr),
    .rvalid(s_axil_rvalid),
    .rready(s_axil_rready),
    .rdata(s_axil_rdata),
    .rresp(s_axil_rresp)
);

bind dbf_cluster dbf_axis_sva u_xch_in_sva (
    .clk(clk),
    .rst(rst),
    .tvalid(s_xch_tvalid),
    .tready(s_xch_tready),
    .tdata(s_xch_tdata),
    .tlast(s_xch_tlast),
    .tid(s_xch_tid),
    .tdest(s_xch_tdest),
    .tuser(s_xch_tuser),
    .sink_in_reset(rst),
    .source_in_reset(1'b0)
);

bind dbf_cluster dbf_axis_sva u_xch_out_sva (
    .clk(clk),
    .rst(rst),
    .tvalid(m_xch_tvalid),
    .tready(m_xch_tready),
    .tdata(m_xch_tdata),
    .tlast(m_xch_tlast),
    .tid(m_xch_tid),
    .tdest(m_xch_tdest),
    .tuser(m_xch_tuser),
    .sink_in_reset(1'b0),
    .source_in_reset(rst)
);

bind dbf_cluster dbf_qchannel_sva u_qchannel_sva (
    .clk(clk),
    .rst(rst),
    .qreqn(qreqn),
    .qacceptn(qacceptn),
    .qdeny(qdeny),
    .qactive(qactive),
    .pwr_iso_req(pwr_iso_req),
    .pwr_ret_req(pwr_ret_req),
    .pwr_down_req(pwr_down_req),
    .pwr_down_ack(pwr_down_ack),
    .axi_busy(m0_axi_awvalid || m0_axi_wvalid || m0_axi_arvalid || m0_axi_rvalid || m0_axi_bvalid ||
              m1_axi_awvalid || m1_axi_wvalid || m1_axi_arvalid || m1_axi_rvalid || m1_axi_bvalid)
);

// the checker reads nets inside the units, which a netlist build does not keep
`ifndef DBF_GATE_NETLIST
bind dbf_cluster dbf_cluster_sva #(
    .WINDOW_DEPTH(WINDOW_DEPTH)
) u_cluster_sva (
    .clk(clk),
    .clk_compute(clk_compute),
    .rst(u_aon.rst_sync),
    .compute_rst(compute_rst[0]),
    .window_count(window_count),
    .cpl_room(u_core.u_cp.cpl_room),
    .cpl_valid(u_core.cpl_req_valid),
    .cpl_ready(u_core.cpl_req_ready),
    .cpl_data(u_core.cpl_req_data),
    .register_access(s_axil_awvalid || s_axil_arvalid),
    .axi_busy(m0_axi_awvalid || m0_axi_wvalid || m0_axi_arvalid || m0_axi_rvalid || m0_axi_bvalid ||
              m1_axi_awvalid || m1_axi_wvalid || m1_axi_arvalid || m1_axi_rvalid || m1_axi_bvalid),
    .spm_rd_req_valid(u_core.rd_req_valid),
    .spm_wr_req_valid(u_core.wr_req_valid),
    .spm_wake(u_core.wake)
);
`endif
