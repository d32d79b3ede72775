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
