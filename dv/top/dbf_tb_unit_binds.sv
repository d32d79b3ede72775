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

bind dbf_aut dbf_aut_sva #(
    .LANES(LANES),
    .LOG_L(LOG_L),
    .ROW_W(ROW_W),
    .DATA_W(DATA_W)
) u_aut_sva (
    .clk(clk),
    .rst(rst),
    .s_issue_ready(s_issue_ready),
    .m_done_valid(m_done_valid),
    .m_done_ready(m_done_ready),
    .m_done_slot(m_done_slot),
    .m_done_status(m_done_status),
    .m_rd_req_valid(m_rd_req_valid),
    .m_rd_req_ready(m_rd_req_ready),
    .m_rd_req_row(m_rd_req_row),
    .m_rd_req_mode(m_rd_req_mode),
    .m_rd_req_k(m_rd_req_k),
    .m_rd_req_c(m_rd_req_c),
    .s_rd_rsp_valid(s_rd_rsp_valid),
    .m_wr_req_valid(m_wr_req_valid),
    .m_wr_req_ready(m_wr_req_ready),
    .m_wr_req_row(m_wr_req_row),
    .m_wr_req_mode(m_wr_req_mode),
    .m_wr_req_k(m_wr_req_k),
    .m_wr_req_c(m_wr_req_c),
    .m_wr_req_data(m_wr_req_data),
    .out_q(entry_q[out_id]),
    .tag_oldest_valid(tag_valid_reg[RD_LATENCY-1]),
    .queue_in_ready(queue_in_ready),
    .lane_valid(lane_valid_reg),
    .unit_idle(used_reg == '0),
    .m_wake(m_wake)
);

bind dbf_p2u dbf_p2u_sva #(
    .LANES(LANES),
    .ROW_W(ROW_W),
    .DATA_W(DATA_W)
) u_p2u_sva (
    .clk(clk),
    .rst(rst),
    .s_issue_ready(s_issue_ready),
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
    .m_wr_req_data(m_wr_req_data),
    .s_chain_ready(s_chain_ready),
    .m_chain_valid(m_chain_valid),
    .m_chain_ready(m_chain_ready),
    .m_chain_data(m_chain_data),
    .m_chain_last(m_chain_last),
    .out_valid(out_valid),
    .out_checked(!entry_error[out_id]),
    .out_data(out_data),
    .out_bound(entry_recover[out_id] ? (33'd1 << entry_beta[out_id]) :
                                       {1'b0, entry_q[3*out_id+out_limb]}),
    .tag_oldest_valid(tag_oldest_valid),
    .operand_push(s_rd_rsp_valid || direct_push),
    .operand_in_ready(operand_in_ready),
    .direct_push(direct_push),
    .unit_idle(used_reg == '0),
    .lane_enable(pipe_enable),
    .setup_idle(setup_idle)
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

bind dbf_msa_seq dbf_msa_seq_sva #(
    .ROWS(ARRAY_ROWS),
    .STEP_ROOTS(STEP_ROOTS),
    .STEP_WORDS(STEP_WORDS),
    .SELECT_ROOTS(SELECT_ROOTS),
    .SELECT_WORDS(SELECT_WORDS),
    .UPPER_ROWS(UPPER_ROWS)
) u_seq_sva (
    .clk(clk),
    .rst(rst),
    .weight_read(weight_read),
    .m_step_valid(m_step_valid),
    .load_a(load_a_reg),
    .read_a(read_a_reg),
    .step_a(step_a),
    .step_b(step_b),
    .select_a(select_a),
    .select_b(select_b),
    .split_b(split_b_reg),
    .split_c(split_c)
);

bind dbf_kxu dbf_kxu_sva #(
    .LANES(LANES),
    .ROW_W(ROW_W),
    .DATA_W(DATA_W),
    .OUT_SLOTS(OUT_SLOTS),
    .ROW_SLOTS(ROW_SLOTS),
    .SEQ_W(SEQ_W),
    .FILL_W(FILL_W),
    .ID_W(ID_W)
) u_kxu_sva (
    .clk(clk),
    .rst(rst),
    .s_issue_ready(s_issue_ready),
    .m_done_valid(m_done_valid),
    .m_done_ready(m_done_ready),
    .m_done_slot(m_done_slot),
    .m_done_status(m_done_status),
    .m_rd_req_valid(m_rd_req_valid),
    .m_rd_req_ready(m_rd_req_ready),
    .m_rd_req_row(m_rd_req_row),
    .m_rd_req_mode(m_rd_req_mode),
    .m_rd_req_k(m_rd_req_k),
    .m_rd_req_c(m_rd_req_c),
    .m_wr_req_valid(m_wr_req_valid),
    .m_wr_req_ready(m_wr_req_ready),
    .m_wr_req_row(m_wr_req_row),
    .m_wr_req_mode(m_wr_req_mode),
    .m_wr_req_k(m_wr_req_k),
    .m_wr_req_c(m_wr_req_c),
    .m_wr_req_data(m_wr_req_data),
    .m_chain_valid(m_chain_valid),
    .m_chain_ready(m_chain_ready),
    .m_chain_data(m_chain_data),
    .m_chain_last(m_chain_last),
    .out_valid(out_valid_reg),
    .out_checked(!out_error),
    .out_data(row_data),
    .out_q(entry_q[out_id_reg]),
    .sample_valid(sample_valid),
    .sample_slot_valid(sample_slot_valid),
    .sample_words(sample_words),
    .sample_q(u_sampler.reduce_q[4]),
    .return_valid(ctx_valid_reg[RETURN_POS]),
    .return_final(return_final),
    .count_valid(count_valid),
    .count_fill(count_fill),
    .count_pair_done(count_pair_done),
    .place_valid(place_valid_reg),
    .place_complete(pair_complete_reg[place_entry_reg]),
    .out_pop(out_pop),
    .out_row(out_row_reg),
    .out_id(out_id_reg),
    .rows_held(rows_held),
    .seeds_outstanding((entry_requested_reg & ~entry_seeded_reg) != 0),
    .s_rd_rsp_valid(s_rd_rsp_valid),
    .ring_enable(ring_enable),
    .ring_probe(ring_in_reg[63:0])
);

bind dbf_xch dbf_xch_sva #(
    .ROW_W  (ROW_W),
    .DATA_W (DATA_W),
    .COUNT_W(LOG_L + 1),
    .LOG_L  (LOG_L)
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
    .m_rd_req_mode   (m_rd_req_mode),
    .m_rd_req_k      (m_rd_req_k),
    .m_rd_req_c      (m_rd_req_c),
    .s_rd_rsp_valid  (s_rd_rsp_valid),
    .m_wr_req_valid  (m_wr_req_valid),
    .m_wr_req_ready  (m_wr_req_ready),
    .m_wr_req_row    (m_wr_req_row),
    .m_wr_req_mode   (m_wr_req_mode),
    .m_wr_req_k      (m_wr_req_k),
    .m_wr_req_c      (m_wr_req_c),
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
