`include "dbf_defs.vh"

module dbf_xch_sva #(
    parameter int ROW_W   = 15,
    parameter int DATA_W  = 8192,
    parameter int COUNT_W = 9,
    parameter int LOG_L   = 8
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       s_issue_valid,
    input logic                       s_issue_ready,
    input logic [                7:0] s_issue_opcode,
    input logic                       m_done_valid,
    input logic                       m_done_ready,
    input logic [                5:0] m_done_slot,
    input logic [                7:0] m_done_status,
    input logic                       m_rd_req_valid,
    input logic                       m_rd_req_ready,
    input logic [          ROW_W-1:0] m_rd_req_row,
    input logic                       m_rd_req_mode,
    input logic [          LOG_L-1:0] m_rd_req_k,
    input logic [          LOG_L-1:0] m_rd_req_c,
    input logic                       s_rd_rsp_valid,
    input logic                       m_wr_req_valid,
    input logic                       m_wr_req_ready,
    input logic [          ROW_W-1:0] m_wr_req_row,
    input logic                       m_wr_req_mode,
    input logic [          LOG_L-1:0] m_wr_req_k,
    input logic [          LOG_L-1:0] m_wr_req_c,
    input logic [         DATA_W-1:0] m_wr_req_data,
    input logic                       m_local_tvalid,
    input logic                       m_local_tready,
    input logic                       m_local_tlast,
    input logic [`DBF_XCH_USER_W-1:0] m_local_tuser,
    input logic                       s_local_tvalid,
    input logic                       s_local_tready,
    input logic                       recv_number_step,
    input logic                       cts_hit,
    input logic                       cts_take,
    input logic                       send_idle,
    input logic                       recv_idle,
    input logic [          ROW_W-1:0] recv_row,
    input logic [        COUNT_W-1:0] recv_rows
);

  localparam int BEATS = DATA_W / `DBF_XCH_DATA_W;

  // requests and reports hold until taken
  a_done_hold :
  assert property (@(posedge clk) disable iff (rst)
    m_done_valid && !m_done_ready |=> m_done_valid && $stable(
      {m_done_slot, m_done_status}
  ));
  a_read_hold :
  assert property (@(posedge clk) disable iff (rst)
    m_rd_req_valid && !m_rd_req_ready |=> m_rd_req_valid && $stable(
      m_rd_req_row
  ));
  a_write_hold :
  assert property (@(posedge clk) disable iff (rst)
    m_wr_req_valid && !m_wr_req_ready |=> m_wr_req_valid && $stable(
      {m_wr_req_row, m_wr_req_data}
  ));

  // plain row requests, reserved fields zero
  a_read_row :
  assert property (@(posedge clk) disable iff (rst)
    m_rd_req_valid |-> m_rd_req_mode == `DBF_SPM_MODE_ROW && m_rd_req_k == '0 && m_rd_req_c == '0);
  a_write_row :
  assert property (@(posedge clk) disable iff (rst)
    m_wr_req_valid |-> m_wr_req_mode == `DBF_SPM_MODE_ROW && m_wr_req_k == '0 && m_wr_req_c == '0);

  // only exchange instructions reach the unit
  a_opcode :
  assert property (@(posedge clk) disable iff (rst)
    s_issue_valid && s_issue_ready |-> s_issue_opcode ==
  `DBF_OP_SEND
  || s_issue_opcode == `DBF_OP_RECV);

  // the local port neither offers nor takes a beat in reset
  a_closed_in_reset :
  assert property (@(posedge clk) rst |-> !m_local_tvalid && !s_local_tready);

  // the forwarder's state moves only for a running instruction
  a_take_on_hit :
  assert property (@(posedge clk) disable iff (rst) cts_take |-> cts_hit && !send_idle);
  a_step_on_recv :
  assert property (@(posedge clk) disable iff (rst)
    recv_number_step |-> s_issue_valid && s_issue_ready && s_issue_opcode == `DBF_OP_RECV);

  // read data only for granted reads
  int outstanding;
  always @(posedge clk) begin
    if (rst) outstanding <= 0;
    else outstanding <= outstanding + int'(m_rd_req_valid && m_rd_req_ready) - int'(s_rd_rsp_valid);
  end
  a_response_granted :
  assert property (@(posedge clk) disable iff (rst) s_rd_rsp_valid |-> outstanding > 0);

  // writes stay inside the running receive's rows
  a_write_in_limb :
  assert property (@(posedge clk) disable iff (rst)
    m_wr_req_valid |-> !recv_idle && m_wr_req_row >= recv_row
      && int'(m_wr_req_row) < int'(recv_row) + int'(recv_rows));
  a_done_from_engine :
  assert property (@(posedge clk) disable iff (rst) m_done_valid |-> !(send_idle && recv_idle));

  // data packets are whole rows, a clear-to-send is one beat
  int beat;
  always @(posedge clk) begin
    if (rst) beat <= 0;
    else if (m_local_tvalid && m_local_tready) beat <= m_local_tlast ? 0 : beat + 1;
  end
  a_data_length :
  assert property (@(posedge clk) disable iff (rst)
    m_local_tvalid && m_local_tuser[`DBF_XU_KIND] == `DBF_XK_DATA |-> m_local_tlast == (beat == BEATS - 1));
  a_cts_length :
  assert property (@(posedge clk) disable iff (rst)
    m_local_tvalid && m_local_tuser[`DBF_XU_KIND] == `DBF_XK_CTS |-> m_local_tlast && beat == 0);

  c_both_engines :
  cover property (@(posedge clk) disable iff (rst) !send_idle && !recv_idle);
  c_cts_between_rows :
  cover property (@(posedge clk) disable iff (rst)
    m_local_tvalid && m_local_tuser[`DBF_XU_KIND] == `DBF_XK_CTS && !send_idle);

endmodule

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
