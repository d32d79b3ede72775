module dbf_ewu_sva #(
    parameter int LANES = 256,
    parameter int ROW_W = 15,
    parameter int DATA_W = 32 * LANES,
    parameter int RD_LATENCY = 6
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
    input logic                        lane_enable,
    input logic                        push,
    input logic                        push_ready
);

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
    .unit_idle((entry_fire_todo_reg == '0) && (stage_valid_reg == '0) && !i1_valid_reg),
    .lane_enable(pipe_enable),
    .push(u_writer.push_reg),
    .push_ready(u_writer.out_in_ready)
);
