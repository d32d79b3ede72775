module dbf_ewu_sva #(
    parameter int LANES = 256,
    parameter int ROW_W = 15,
    parameter int DATA_W = 32 * LANES,
    parameter int RD_LATENCY = 6,
    parameter int LOG_L = $clog2(LANES)
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        s_issue_valid,
    input logic                        s_issue_ready,
    input logic                        m_done_valid,
    input logic                        m_done_ready,
    input logic [                 5:0] m_done_slot,
    input logic [                 7:0] m_done_status,
    input logic                        m_rd_req_valid,
    input logic                        m_rd_req_ready,
    input logic [           ROW_W-1:0] m_rd_req_row,
    input logic                        m_rd_req_boost,
    input logic                        s_rd_rsp_valid,
    input logic                        m_wr_req_valid,
    input logic                        m_wr_req_ready,
    input logic [           ROW_W-1:0] m_wr_req_row,
    input logic [          DATA_W-1:0] m_wr_req_data,
    input logic                        s_chain_valid,
    input logic                        s_chain_ready,
    input logic                        m_chain_valid,
    input logic                        m_chain_ready,
    input logic [          DATA_W-1:0] m_chain_data,
    input logic                        m_chain_last,
    input logic                        out_valid,
    input logic [          DATA_W-1:0] out_data,
    input logic [                31:0] out_q,
    input logic                        out_checked,
    input logic                        tag_oldest_valid,
    input logic                        operand_in_ready,
    input logic                        unit_idle,
    input logic                        unit_empty,
    input logic                        lane_enable,
    input logic                        push,
    input logic                        push_ready,
    input logic [                 2:0] write_id,
    input logic [           LOG_L-1:0] write_row,
    input logic                        read_active,
    input logic [                 2:0] read_id,
    input logic [           LOG_L-1:0] read_row,
    input logic [                 4:0] read_mask,
    input logic [                 4:0] read_left,
    input logic [         5*ROW_W-1:0] read_bases,
    input logic [                 2:0] held_read_id
);

  // a read of the written row that the scratchpad has not yet granted, either
  // held at the port or still to be issued by the sequencer
  function automatic bit read_pending(
      logic [ROW_W-1:0] row, logic [2:0] id, logic [LOG_L-1:0] offset, logic active,
      logic [2:0] sequencer_id, logic [LOG_L-1:0] sequencer_row, logic [4:0] mask,
      logic [4:0] left, logic [5*ROW_W-1:0] bases, logic held, logic [ROW_W-1:0] held_row,
      logic [2:0] held_id);
    if (held && held_id == id && held_row == row) return 1;
    if (!active || sequencer_id != id) return 0;
    for (int s = 0; s < 5; s++) begin
      if (mask[s] && ROW_W'(bases[s*ROW_W+:ROW_W] + ROW_W'(offset)) == row
          && (sequencer_row < offset || (sequencer_row == offset && left[s])))
        return 1;
    end
    return 0;
  endfunction

  function automatic bit all_below(logic [DATA_W-1:0] data, logic [31:0] q);
    for (int b = 0; b < LANES; b++) if (data[32*b+:32] >= q) return 0;
    return 1;
  endfunction

  // every result word of an instruction that ran lies in [0, q)
  assert property (@(posedge clk) disable iff (rst) out_valid && out_checked |-> all_below(
      out_data, out_q
  ));

  // requests hold until granted
  assert property (@(posedge clk) disable iff (rst)
      m_rd_req_valid && !m_rd_req_ready |=> m_rd_req_valid && $stable(
      m_rd_req_row
  ) && $stable(
      m_rd_req_boost
  ));
  assert property (@(posedge clk) disable iff (rst)
      m_wr_req_valid && !m_wr_req_ready |=> m_wr_req_valid && $stable(
      m_wr_req_row
  ) && $stable(
      m_wr_req_data
  ));
  assert property (@(posedge clk) disable iff (rst)
      m_chain_valid && !m_chain_ready |=> m_chain_valid && $stable(
      m_chain_data
  ) && $stable(
      m_chain_last
  ));
  assert property (@(posedge clk) disable iff (rst)
      m_done_valid && !m_done_ready |=> m_done_valid && $stable(
      m_done_slot
  ) && $stable(
      m_done_status
  ));

  // read data arrives exactly for a granted read and always has room
  assert property (@(posedge clk) disable iff (rst) s_rd_rsp_valid == tag_oldest_valid);
  assert property (@(posedge clk) disable iff (rst) s_rd_rsp_valid |-> operand_in_ready);

  // multiplier inputs hold while the unit has no work
  assert property (@(posedge clk) disable iff (rst) $past(unit_idle) && unit_idle |-> !lane_enable);

  // a row leaving the lanes always finds room in the result queue
  assert property (@(posedge clk) disable iff (rst) push |-> push_ready);

  // no row is written while a read of it by the same instruction waits
  a_write_after_read :
  assert property (@(posedge clk) disable iff (rst) m_wr_req_valid |-> !read_pending(
      m_wr_req_row,
      write_id,
      write_row,
      read_active,
      read_id,
      read_row,
      read_mask,
      read_left,
      read_bases,
      m_rd_req_valid,
      m_rd_req_row,
      held_read_id
  ));

  // no chained row is left behind once every instruction is reported
  a_chain_empty :
  assert property (@(posedge clk) disable iff (rst) unit_empty |-> !m_chain_valid);

  // nothing is taken in reset or in the cycle after it
  assert property (@(posedge clk) rst |=> !s_issue_ready && !s_chain_ready);

endmodule

bind dbf_ewu dbf_ewu_sva #(
    .LANES(LANES),
    .ROW_W(ROW_W),
    .DATA_W(DATA_W),
    .RD_LATENCY(RD_LATENCY)
) u_ewu_sva (
    .clk(clk),
    .rst(rst),
    .s_issue_valid(s_issue_valid),
    .s_issue_ready(s_issue_ready),
    .m_done_valid(m_done_valid),
    .m_done_ready(m_done_ready),
    .m_done_slot(m_done_slot),
    .m_done_status(m_done_status),
    .m_rd_req_valid(m_rd_req_valid),
    .m_rd_req_ready(m_rd_req_ready),
    .m_rd_req_row(m_rd_req_row),
    .m_rd_req_boost(m_rd_req_boost),
    .s_rd_rsp_valid(s_rd_rsp_valid),
    .m_wr_req_valid(m_wr_req_valid),
    .m_wr_req_ready(m_wr_req_ready),
    .m_wr_req_row(m_wr_req_row),
    .m_wr_req_data(m_wr_req_data),
    .s_chain_valid(s_chain_valid),
    .s_chain_ready(s_chain_ready),
    .m_chain_valid(m_chain_valid),
    .m_chain_ready(m_chain_ready),
    .m_chain_data(m_chain_data),
    .m_chain_last(m_chain_last),
    .out_valid(u_writer.out_valid),
    .out_data(u_writer.out_data),
    .out_q(entry_q[out_id]),
    .out_checked(!entry_error[out_id]),
    .tag_oldest_valid(tag_oldest_valid),
    .operand_in_ready(operand_in_ready),
    .unit_idle((entry_fire_todo_reg == '0) && (stage_valid_reg == '0) && !decode_valid),
    .unit_empty(used_reg == '0),
    .lane_enable(pipe_enable),
    .push(u_writer.push_reg),
    .push_ready(u_writer.out_in_ready),
    .write_id(out_id),
    .write_row(u_writer.out_row),
    .read_active(entry_read_todo_reg[read_id]),
    .read_id(read_id),
    .read_row(u_reader.read_row_reg),
    .read_mask(entry_read_mask[read_id]),
    .read_left(u_reader.read_left),
    .read_bases(entry_base[read_id]),
    .held_read_id(u_reader.u_row_reader.request_tag_reg[ID_W-1:0])
);
