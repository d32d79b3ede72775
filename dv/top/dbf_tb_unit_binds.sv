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

bind dbf_ntt dbf_tb_unit_monitor u_tb_monitor (
    .clk(clk),
    .s_issue_valid(s_issue_valid),
    .s_issue_ready(s_issue_ready),
    .m_done_valid(m_done_valid),
    .m_done_ready(m_done_ready)
);

bind dbf_spm dbf_tb_spm_peek #(
    .LANES(LANES)
) u_tb_peek ();

bind dbf_xch dbf_xch_sva #(
    .ROW_W  (ROW_W),
    .DATA_W (DATA_W),
    .COUNT_W(LOG_L + 1)
) u_xch_sva (
    .clk             (clk),
    .rst             (rst),
    .s_issue_valid   (s_issue_valid),
    .s_issue_ready   (s_issue_ready),
    .s_issue_opcode  (s_issue_instr[7:0]),
    .m_done_valid    (m_done_valid),
    .m_done_ready    (m_done_ready),
    .m_done_slot     (m_done_slot),
    .m_done_status   (m_done_status),
    .m_rd_req_valid  (m_rd_req_valid),
    .m_rd_req_ready  (m_rd_req_ready),
    .m_rd_req_row    (m_rd_req_row),
    .s_rd_rsp_valid  (s_rd_rsp_valid),
    .m_wr_req_valid  (m_wr_req_valid),
    .m_wr_req_ready  (m_wr_req_ready),
    .m_wr_req_row    (m_wr_req_row),
    .m_wr_req_data   (m_wr_req_data),
    .m_local_tvalid  (m_local_tvalid),
    .m_local_tready  (m_local_tready),
    .m_local_tlast   (m_local_tlast),
    .m_local_tuser   (m_local_tuser),
    .s_local_tvalid  (s_local_tvalid),
    .s_local_tready  (s_local_tready),
    .recv_number_step(recv_number_step),
    .cts_hit         (cts_hit),
    .cts_take        (cts_take),
    .send_idle       (send_idle),
    .recv_idle       (recv_idle),
    .recv_row        (u_recv.row_reg),
    .recv_rows       (u_recv.rows_reg)
);
