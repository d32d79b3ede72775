module dbf_aut_sva #(
    parameter int LANES = 256,
    parameter int LOG_L = 8,
    parameter int ROW_W = 15,
    parameter int DATA_W = 32 * LANES,
    parameter int POS_W = LOG_L + 1,
    parameter int GROUPS = 8
) (
    input logic                             clk,
    input logic                             rst,
    input logic                             s_issue_ready,
    input logic                             m_done_valid,
    input logic                             m_done_ready,
    input logic [                      5:0] m_done_slot,
    input logic [                      7:0] m_done_status,
    input logic                             m_rd_req_valid,
    input logic                             m_rd_req_ready,
    input logic [                ROW_W-1:0] m_rd_req_row,
    input logic                             m_rd_req_mode,
    input logic [                LOG_L-1:0] m_rd_req_k,
    input logic [                LOG_L-1:0] m_rd_req_c,
    input logic                             s_rd_rsp_valid,
    input logic                             m_wr_req_valid,
    input logic                             m_wr_req_ready,
    input logic [                ROW_W-1:0] m_wr_req_row,
    input logic                             m_wr_req_mode,
    input logic [                LOG_L-1:0] m_wr_req_k,
    input logic [                LOG_L-1:0] m_wr_req_c,
    input logic [               DATA_W-1:0] m_wr_req_data,
    input logic [                     31:0] out_q,
    input logic                             tag_oldest_valid,
    input logic                             queue_in_ready,
    input logic                             lane_valid,
    input logic                             unit_idle,
    input logic [               GROUPS-1:0] enable_copy,
    input logic [                LANES-1:0] lane_negate,
    input logic                             rsp_negate,
    input logic [                POS_W-1:0] rsp_k2l,
    input logic [                POS_W-1:0] rsp_position
);

  function automatic bit all_below(logic [DATA_W-1:0] data, logic [31:0] q);
    for (int b = 0; b < LANES; b++) if (data[32*b+:32] >= q) return 0;
    return 1;
  endfunction

  // every written word lies in [0, q)
  a_residue_range :
  assert property (@(posedge clk) disable iff (rst) m_wr_req_valid |-> all_below(
      m_wr_req_data, out_q
  ));

  // requests hold until granted
  a_read_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_rd_req_valid && !m_rd_req_ready |=> m_rd_req_valid && $stable(
      m_rd_req_row
  ) && $stable(
      m_rd_req_mode
  ) && $stable(
      m_rd_req_k
  ) && $stable(
      m_rd_req_c
  ));
  a_write_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_wr_req_valid && !m_wr_req_ready |=> m_wr_req_valid && $stable(
      m_wr_req_row
  ) && $stable(
      m_wr_req_mode
  ) && $stable(
      m_wr_req_k
  ) && $stable(
      m_wr_req_c
  ) && $stable(
      m_wr_req_data
  ));
  a_done_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_done_valid && !m_done_ready |=> m_done_valid && $stable(
      m_done_slot
  ) && $stable(
      m_done_status
  ));

  // affine maps need an odd k, and a row access carries none
  a_read_map :
  assert property (@(posedge clk) disable iff (rst)
      m_rd_req_valid |-> (m_rd_req_mode ? m_rd_req_k[0] : (m_rd_req_k == '0 && m_rd_req_c == '0)));
  a_write_map :
  assert property (@(posedge clk) disable iff (rst)
      m_wr_req_valid |-> (m_wr_req_mode ? m_wr_req_k[0] : (m_wr_req_k == '0 && m_wr_req_c == '0)));

  // read data arrives exactly for a granted read and always has room
  a_read_tag :
  assert property (@(posedge clk) disable iff (rst) s_rd_rsp_valid == tag_oldest_valid);
  a_queue_room :
  assert property (@(posedge clk) disable iff (rst) lane_valid |-> queue_in_ready);

  // the lanes load only with read data, and nothing moves while idle
  a_idle :
  assert property (@(posedge clk) disable iff (rst)
      unit_idle |-> !m_rd_req_valid && !m_wr_req_valid && !s_rd_rsp_valid && !lane_valid);

  // lane b of a coefficient-form row is negated when (k b + a) mod 2L >= L
  function automatic logic [LANES-1:0] negated_lanes(logic negate, logic [POS_W-1:0] k2l,
                                                     logic [POS_W-1:0] position);
    logic [LANES-1:0] lanes;
    for (int b = 0; b < LANES; b++) begin
      logic [POS_W-1:0] landing = POS_W'(k2l * b + position);
      lanes[b] = negate && landing[LOG_L];
    end
    return lanes;
  endfunction

  // the lanes are enabled exactly with the read data
  a_enable_data :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> enable_copy == {GROUPS{s_rd_rsp_valid}});
  a_lane_negate :
  assert property (@(posedge clk) disable iff (rst) s_rd_rsp_valid |-> lane_negate == negated_lanes(
      rsp_negate, rsp_k2l, rsp_position
  ));

  // nothing is taken in reset or in the cycle after it
  a_reset_ready :
  assert property (@(posedge clk) rst |=> !s_issue_ready);

endmodule

bind dbf_aut dbf_aut_sva #(
    .LANES(LANES),
    .LOG_L(LOG_L),
    .ROW_W(ROW_W),
    .DATA_W(DATA_W),
    .POS_W(POS_W),
    .GROUPS(GROUPS)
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
    .tag_oldest_valid(tag_oldest_valid),
    .queue_in_ready(queue_in_ready),
    .lane_valid(lane_valid_reg),
    .unit_idle(used_reg == '0),
    .enable_copy(enable_copy),
    .lane_negate(lane_negate),
    .rsp_negate(!entry_form[rsp_tag[TAG_W-1-:ID_W]]),
    .rsp_k2l(entry_k2l[rsp_tag[TAG_W-1-:ID_W]]),
    .rsp_position(rsp_tag[POS_W-1:0])
);
