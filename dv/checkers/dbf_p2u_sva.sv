module dbf_p2u_sva #(
    parameter int LANES = 256,
    parameter int ROW_W = 15,
    parameter int LOG_L = $clog2(LANES),
    parameter int SHIFT_W = $clog2(LOG_L + 1),
    parameter int DATA_W = 32 * LANES
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         s_issue_ready,
    input logic                         m_done_valid,
    input logic                         m_done_ready,
    input logic [                  5:0] m_done_slot,
    input logic [                  7:0] m_done_status,
    input logic                         m_rd_req_valid,
    input logic                         m_rd_req_ready,
    input logic [            ROW_W-1:0] m_rd_req_row,
    input logic                         s_rd_rsp_valid,
    input logic                         m_wr_req_valid,
    input logic                         m_wr_req_ready,
    input logic [            ROW_W-1:0] m_wr_req_row,
    input logic [           DATA_W-1:0] m_wr_req_data,
    input logic                         s_chain_ready,
    input logic                         m_chain_valid,
    input logic                         m_chain_ready,
    input logic [           DATA_W-1:0] m_chain_data,
    input logic                         m_chain_last,
    input logic                         out_valid,
    input logic                         out_checked,
    input logic [           DATA_W-1:0] out_data,
    input logic [                 32:0] out_bound,
    input logic                         tag_oldest_valid,
    input logic                         operand_push,
    input logic                         operand_in_ready,
    input logic                         direct_push,
    input logic                         response_all,
    input logic                         response_any,
    input logic                         unit_idle,
    input logic                         lane_enable,
    input logic                         setup_idle,
    input logic                         push,
    input logic                         push_ready,
    input logic [            ROW_W-1:0] write_source,
    input logic                         write_reads,
    input logic                         write_recover,
    input logic [                  1:0] write_m,
    input logic [          SHIFT_W-1:0] write_shift,
    input logic                         write_sequencing,
    input logic [            LOG_L-1:0] sequencer_row,
    input logic [                  1:0] sequencer_slot,
    input logic                         write_read_held
);

  // a read of the written row by the same instruction that the scratchpad has
  // not granted, either held at the port or not yet issued by the sequencer
  function automatic bit read_pending(logic [ROW_W-1:0] row, logic [ROW_W-1:0] source,
                                      logic reads, logic recover, logic [1:0] m,
                                      logic [SHIFT_W-1:0] shift, logic sequencing,
                                      logic [LOG_L-1:0] next_row, logic [1:0] next_slot,
                                      logic held, logic [ROW_W-1:0] held_row);
    logic [ROW_W-1:0] offset = row - source;
    logic [ROW_W-1:0] limb = offset >> shift;
    logic [ROW_W-1:0] element = offset & ((ROW_W'(1) << shift) - 1'b1);
    if (!reads || limb >= ROW_W'(recover ? m : 2'd1)) return 0;
    if (held && held_row == row) return 1;
    if (!sequencing) return 0;
    return element > ROW_W'(next_row) || (element == ROW_W'(next_row) && limb >= ROW_W'(next_slot));
  endfunction

  function automatic bit all_below(logic [DATA_W-1:0] data, logic [32:0] bound);
    for (int b = 0; b < LANES; b++) if ({1'b0, data[32*b+:32]} >= bound) return 0;
    return 1;
  endfunction

  // every result word of an instruction that ran lies below its modulus, or below 2^beta
  a_residue_range :
  assert property (@(posedge clk) disable iff (rst) out_valid && out_checked |-> all_below(
      out_data, out_bound
  ));

  // requests and streams hold until taken
  a_read_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_rd_req_valid && !m_rd_req_ready |=> m_rd_req_valid && $stable(
      m_rd_req_row
  ));
  a_write_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_wr_req_valid && !m_wr_req_ready |=> m_wr_req_valid && $stable(
      m_wr_req_row
  ) && $stable(
      m_wr_req_data
  ));
  a_chain_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_chain_valid && !m_chain_ready |=> m_chain_valid && $stable(
      m_chain_data
  ) && $stable(
      m_chain_last
  ));
  a_done_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_done_valid && !m_done_ready |=> m_done_valid && $stable(
      m_done_slot
  ) && $stable(
      m_done_status
  ));

  // read data arrives exactly for a granted read, never beside a chained row, and finds room
  a_read_tag :
  assert property (@(posedge clk) disable iff (rst) s_rd_rsp_valid == tag_oldest_valid);
  a_direct_alone :
  assert property (@(posedge clk) disable iff (rst) !(s_rd_rsp_valid && direct_push));
  a_response_select :
  assert property (@(posedge clk) disable iff (rst)
      response_all == s_rd_rsp_valid && response_any == s_rd_rsp_valid);
  a_operand_room :
  assert property (@(posedge clk) disable iff (rst) operand_push |-> operand_in_ready);

  // lanes and the set-up multiplier hold while the unit has no instruction
  a_idle :
  assert property (@(posedge clk) disable iff (rst) $past(
      unit_idle
  ) && unit_idle |-> !lane_enable && setup_idle);

  // a beat leaving the lanes always finds room in the result queue
  a_push_room :
  assert property (@(posedge clk) disable iff (rst) push |-> push_ready);

  // every source row is read before the instruction writes over it
  a_write_after_read :
  assert property (@(posedge clk) disable iff (rst) m_wr_req_valid |-> !read_pending(
      m_wr_req_row,
      write_source,
      write_reads,
      write_recover,
      write_m,
      write_shift,
      write_sequencing,
      sequencer_row,
      sequencer_slot,
      write_read_held,
      m_rd_req_row
  ));

  // no chained row is left behind once every instruction is reported
  a_chain_empty :
  assert property (@(posedge clk) disable iff (rst) unit_idle |-> !m_chain_valid);

  // nothing is taken in reset or in the cycle after it
  a_reset_ready :
  assert property (@(posedge clk) rst |=> !s_issue_ready && !s_chain_ready);

endmodule

bind dbf_p2u dbf_p2u_sva #(
    .LANES(LANES),
    .ROW_W(ROW_W),
    .LOG_L(LOG_L),
    .SHIFT_W(SHIFT_W),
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
    .out_valid(u_writer.out_valid),
    .out_checked(!entry_error[out_id]),
    .out_data(u_writer.out_data),
    .out_bound(entry_recover[out_id] ? (33'd1 << entry_beta[out_id]) :
                                       {1'b0, entry_q[3*out_id+out_limb]}),
    .tag_oldest_valid(tag_oldest_valid),
    .operand_push(s_rd_rsp_valid || direct_push),
    .operand_in_ready(operand_in_ready),
    .direct_push(direct_push),
    .response_all(&u_reader.response_select),
    .response_any(|u_reader.response_select),
    .unit_idle(used_reg == '0),
    .lane_enable(pipe_enable),
    .setup_idle(setup_idle),
    .push(u_writer.push_reg),
    .push_ready(u_writer.out_in_ready),
    .write_source(entry_src_row[out_id]),
    .write_reads(!entry_chain_in[out_id]),
    .write_recover(entry_recover[out_id]),
    .write_m(entry_m[out_id]),
    .write_shift(entry_row_shift[out_id]),
    .write_sequencing(entry_read_todo_reg[read_id] && read_id == out_id),
    .sequencer_row(u_reader.read_row_reg),
    .sequencer_slot(u_reader.read_slot_reg),
    .write_read_held(m_rd_req_valid && u_reader.u_row_reader.request_tag_reg[ROW_TAG_W-1-:ID_W] == out_id)
);
