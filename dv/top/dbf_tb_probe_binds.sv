bind dbf_clock_gate dbf_tb_gate_probe u_tb_gate_probe (
    .clk_in(clk_in),
    .enable(enable)
);

bind dbf_spm dbf_tb_sleep_probe #(
    .LANES(LANES)
) u_tb_sleep_probe (
    .clk(clk),
    .rst(rst),
    .sleep_enable(sleep_enable),
    .s_rd_req_valid(s_rd_req_valid),
    .s_rd_req_ready(s_rd_req_ready),
    .s_wr_req_valid(s_wr_req_valid),
    .s_wr_req_ready(s_wr_req_ready),
    .s_wr_req_mode(s_wr_req_mode),
    .s_wr_req_mask(s_wr_req_mask),
    .s_wake(s_wake),
    .bank_asleep(bank_asleep)
);

bind dbf_stream_switch dbf_tb_route_probe u_tb_route_probe (
    .clk(clk),
    .rst(rst),
    .chain_out_room(chain_out_room),
    .chain_in_room(chain_in_room)
);

bind dbf_mem dbf_tb_mem_monitor u_tb_mem_monitor (
    .clk(clk),
    .rst(rst),
    .s_issue_valid(s_issue_valid),
    .s_issue_ready(s_issue_ready),
    .s_issue_slot(s_issue_slot),
    .s_issue_instr(s_issue_instr),
    .s_preview_valid(s_preview_valid),
    .s_preview_slot(s_preview_slot),
    .s_preview_instr(s_preview_instr),
    .m_done_valid(m_done_valid),
    .m_done_ready(m_done_ready),
    .m_done_slot(m_done_slot),
    .m_done_status(m_done_status)
);
