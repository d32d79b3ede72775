bind dbf_cp dbf_invariants_sva #(
    .LANES(LANES)
) u_invariants_sva (
    .clk(clk),
    .rst(rst),
    .m_issue_valid(m_issue_valid),
    .m_issue_ready(m_issue_ready),
    .m_issue_instr(m_issue_instr),
    .m_issue_slot(m_issue_slot),
    .m_issue_chain_in(m_issue_chain_in),
    .m_issue_chain_out(m_issue_chain_out),
    .s_done_valid(s_done_valid),
    .s_done_ready(s_done_ready),
    .s_done_slot(s_done_slot),
    .s_done_status(s_done_status)
);

bind dbf_cp dbf_tb_cp_monitor u_tb_cp_monitor (
    .clk(clk),
    .rst(rst),
    .m_issue_valid(m_issue_valid),
    .m_issue_ready(m_issue_ready),
    .m_issue_instr(m_issue_instr),
    .m_issue_slot(m_issue_slot),
    .s_done_valid(s_done_valid),
    .s_done_ready(s_done_ready),
    .s_done_slot(s_done_slot),
    .s_done_status(s_done_status),
    .m_preview_valid(m_preview_valid),
    .m_preview_instr(m_preview_instr)
);

bind dbf_ewu dbf_residue_sva #(
    .LANES(LANES),
    .IS_NTT(0)
) u_residue_sva (
    .clk(clk),
    .rst(rst),
    .s_issue_valid(s_issue_valid),
    .s_issue_ready(s_issue_ready),
    .s_issue_instr(s_issue_instr),
    .s_issue_chain_out(s_issue_chain_out),
    .m_wr_req_valid(m_wr_req_valid),
    .m_wr_req_ready(m_wr_req_ready),
    .m_wr_req_mask(m_wr_req_mask),
    .m_wr_req_data(m_wr_req_data),
    .m_chain_valid(m_chain_valid),
    .m_chain_ready(m_chain_ready),
    .m_chain_data(m_chain_data),
    .m_done_valid(m_done_valid),
    .m_done_ready(m_done_ready)
);

bind dbf_ntt dbf_residue_sva #(
    .LANES(LANES),
    .IS_NTT(1)
) u_residue_sva (
    .clk(clk),
    .rst(rst),
    .s_issue_valid(s_issue_valid),
    .s_issue_ready(s_issue_ready),
    .s_issue_instr(s_issue_instr),
    .s_issue_chain_out(s_issue_chain_out),
    .m_wr_req_valid(m_wr_req_valid),
    .m_wr_req_ready(m_wr_req_ready),
    .m_wr_req_mask(m_wr_req_mask),
    .m_wr_req_data(m_wr_req_data),
    .m_chain_valid(m_chain_valid),
    .m_chain_ready(m_chain_ready),
    .m_chain_data(m_chain_data),
    .m_done_valid(m_done_valid),
    .m_done_ready(m_done_ready)
);

bind dbf_aut dbf_residue_sva #(
    .LANES(LANES),
    .IS_NTT(0)
) u_residue_sva (
    .clk(clk),
    .rst(rst),
    .s_issue_valid(s_issue_valid),
    .s_issue_ready(s_issue_ready),
    .s_issue_instr(s_issue_instr),
    .s_issue_chain_out(s_issue_chain_out),
    .m_wr_req_valid(m_wr_req_valid),
    .m_wr_req_ready(m_wr_req_ready),
    .m_wr_req_mask(m_wr_req_mask),
    .m_wr_req_data(m_wr_req_data),
    .m_chain_valid(1'b0),
    .m_chain_ready(1'b0),
    .m_chain_data('0),
    .m_done_valid(m_done_valid),
    .m_done_ready(m_done_ready)
);

bind dbf_ntt dbf_tb_unit_monitor u_tb_monitor (
    .clk(clk),
    .s_issue_valid(s_issue_valid),
    .s_issue_ready(s_issue_ready),
    .m_done_valid(m_done_valid),
    .m_done_ready(m_done_ready)
);

bind dbf_spm dbf_tb_spm_peek #(
    .LANES     (LANES),
    .BANK_DEPTH(BANK_DEPTH)
) u_tb_peek ();

bind dbf_stream_switch dbf_chain_route_sva u_chain_route_sva (
    .clk(clk),
    .rst(rst),
    .chain_route_valid(chain_route_valid),
    .chain_route_producer(chain_route_producer),
    .chain_route_consumer(chain_route_consumer),
    .chain_out_room(chain_out_room),
    .chain_in_room(chain_in_room),
    .route_overflow(route_overflow)
);
