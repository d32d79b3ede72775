bind dbf_cluster dbf_gate_window u_gate_window (
    .clk(clk),
    .ntt_issue(u_core.u_ntt.s_issue_valid && u_core.u_ntt.s_issue_ready),
    .ntt_done(u_core.u_ntt.m_done_valid && u_core.u_ntt.m_done_ready),
    .power_off(pwr_down_ack),
    .unit_enable(u_core.unit_clock_enable)
);
