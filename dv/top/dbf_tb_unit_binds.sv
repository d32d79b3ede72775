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
    .s_done_slot(s_done_slot)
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

bind dbf_msa dbf_msa_sva #(
    .LANES(LANES),
    .ROW_W(ROW_W),
    .ROWS(ARRAY_ROWS),
    .COLS(ARRAY_COLS),
    .ID_W(ID_W),
    .OUT_DEPTH(OUT_DEPTH)
) u_msa_sva (
    .clk(clk),
    .rst(rst),
    .s_issue_valid(s_issue_valid),
    .s_issue_ready(s_issue_ready),
    .s_issue_instr(s_issue_instr),
    .m_done_valid(m_done_valid),
    .m_done_ready(m_done_ready),
    .m_done_slot(m_done_slot),
    .m_done_status(m_done_status),
    .m_rd_req_valid(m_rd_req_valid),
    .m_rd_req_ready(m_rd_req_ready),
    .m_rd_req_row(m_rd_req_row),
    .s_rd_rsp_valid(s_rd_rsp_valid),
    .m_wr_req_valid(m_wr_req_valid),
    .m_wr_req_ready(m_wr_req_ready),
    .m_wr_req_row(m_wr_req_row),
    .m_wr_req_mask(m_wr_req_mask),
    .m_wr_req_data(m_wr_req_data),
    .tag_oldest_valid(tag_oldest_valid),
    .row_in_ready(row_in_ready),
    .decode_valid(decode_valid_reg),
    .decode_id(decode_id_reg),
    .decode_rowload(decode_rowload),
    .load_done(load_done),
    .load_done_id(load_done_id),
    .weight_read(weight_read),
    .weight_read_id(weight_read_id),
    .step_valid(step_valid),
    .step_last(step_last),
    .step_data(step_data),
    .step_mod_q(step_mod_q),
    .out_valid(core_out_valid),
    .out_row(core_out_row),
    .out_data(core_out_data),
    .buffer_push(core_out_valid),
    .buffer_used0(16'(u_out.g_group[0].stored_reg) + 16'(u_out.g_group[0].head_loaded_reg)),
    .buffer_used1(16'(u_out.g_group[1].stored_reg) + 16'(u_out.g_group[1].head_loaded_reg))
);
