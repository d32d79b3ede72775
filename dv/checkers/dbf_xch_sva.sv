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
    input logic [                4:0] s_issue_logn,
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
    input logic [        COUNT_W-1:0] recv_rows,
    input logic [                5:0] s_issue_slot,
    input logic [               15:0] s_issue_tag,
    input logic [                1:0] s_issue_peer,
    input logic [                1:0] cts_peer,
    input logic [               15:0] cts_tag,
    input logic [                7:0] cts_number,
    input logic [                7:0] recv_number,
    input logic                       send_beat,
    input logic [                1:0] send_dest,
    input logic [`DBF_XCH_USER_W-1:0] send_user,
    input logic                       cts_sent,
    input logic [                1:0] cts_dest,
    input logic [`DBF_XCH_USER_W-1:0] cts_user,
    input logic                       recv_accept,
    input logic                       recv_protocol_error,
    input logic [                1:0] s_local_tid,
    input logic [`DBF_XCH_USER_W-1:0] s_local_tuser,
    input logic                       report_send,
    input logic [               31:0] cfg_xch_timeout,
    input logic                       recv_waiting,
    input logic                       recv_writing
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

  // the running SEND and RECV as issued
  wire send_start = s_issue_valid && s_issue_ready && s_issue_opcode == `DBF_OP_SEND;
  wire recv_start = s_issue_valid && s_issue_ready && s_issue_opcode == `DBF_OP_RECV;
  wire done_taken = m_done_valid && m_done_ready;
  logic send_active;
  logic send_taken;
  logic [5:0] send_slot;
  logic [15:0] send_tag;
  logic [1:0] send_peer;
  logic [7:0] send_number;
  logic [4:0] send_logn;
  int send_left;
  logic recv_active;
  logic recv_posted;
  logic [5:0] recv_slot;
  logic [15:0] recv_tag;
  logic [1:0] recv_peer;
  logic [7:0] recv_expect;

  always @(posedge clk) begin
    if (rst) begin
      send_active <= 1'b0;
      send_taken  <= 1'b0;
      recv_active <= 1'b0;
      recv_posted <= 1'b0;
    end else begin
      if (send_start) begin
        send_active <= 1'b1;
        send_taken  <= 1'b0;
      end else if (done_taken && report_send) begin
        send_active <= 1'b0;
      end
      if (cts_take) send_taken <= 1'b1;
      if (recv_start) begin
        recv_active <= 1'b1;
        recv_posted <= 1'b0;
      end else if (done_taken && !report_send) begin
        recv_active <= 1'b0;
      end
      if (cts_sent) recv_posted <= 1'b1;
    end
    if (send_start) begin
      send_slot <= s_issue_slot;
      send_tag  <= s_issue_tag;
      send_peer <= s_issue_peer;
      send_logn <= s_issue_logn;
    end
    if (cts_take) send_number <= cts_number;
    if (recv_start) begin
      recv_slot   <= s_issue_slot;
      recv_tag    <= s_issue_tag;
      recv_peer   <= s_issue_peer;
      recv_expect <= recv_number + 1'b1;
    end
  end

  // a SEND takes one clear-to-send of its peer with its tag, and each of its
  // data beats carries that receive number
  a_take_own :
  assert property (@(posedge clk) disable iff (rst)
    cts_take |-> send_active && !send_taken && cts_peer == send_peer && cts_tag == send_tag);
  a_send_number :
  assert property (@(posedge clk) disable iff (rst)
    send_beat |-> send_active && send_taken && send_dest == send_peer
      && send_user[`DBF_XU_XTAG] == send_tag && send_user[`DBF_XU_RECV_NUM] == send_number);

  // A SEND reports OK only once the forwarder has taken every beat of its rows.
  always @(posedge clk) begin
    if (rst || send_start) send_left <= 0;
    else if (m_local_tvalid && m_local_tready && m_local_tuser[`DBF_XU_KIND] == `DBF_XK_DATA)
      send_left <= send_left + 1;
  end
  a_send_ok_left :
  assert property (@(posedge clk) disable iff (rst) done_taken && report_send && m_done_status ==
  `DBF_ST_OK
  |-> send_left == (1 << (int'(send_logn) - LOG_L)) * BEATS);

  // a beat that a reset cut fails the receive, whichever beat of the row it is
  a_cut_fails :
  assert property (@(posedge clk) disable iff (rst)
    recv_accept && s_local_tuser[`DBF_XU_CUT] |-> recv_protocol_error);

  // a receiver takes data only for its posted RECV
  a_cts_own :
  assert property (@(posedge clk) disable iff (rst)
    cts_sent |-> recv_active && !recv_posted && cts_dest == recv_peer
      && cts_user[`DBF_XU_XTAG] == recv_tag && cts_user[`DBF_XU_RECV_NUM] == recv_expect);
  a_accept_posted :
  assert property (@(posedge clk) disable iff (rst)
    recv_accept |-> recv_active && recv_posted && s_local_tid == recv_peer
      && s_local_tuser[`DBF_XU_KIND] == `DBF_XK_DATA && s_local_tuser[`DBF_XU_XTAG] == recv_tag
      && s_local_tuser[`DBF_XU_RECV_NUM] == recv_expect);

  // each instruction is reported once, with its slot, a RECV with its outcome
  a_report_once :
  assert property (@(posedge clk) disable iff (rst)
    done_taken |-> (report_send ? send_active && m_done_slot == send_slot
      : recv_active && m_done_slot == recv_slot));
  a_recv_outcome :
  assert property (@(posedge clk) disable iff (rst) done_taken && !report_send |-> m_done_status ==
  `DBF_ST_OK
  || m_done_status == `DBF_ST_XCH_TIMEOUT || m_done_status == `DBF_ST_XCH_PROTOCOL);

  // A posted RECV ends within rows * BEATS * (XCH_TIMEOUT + 2) cycles of its
  // clear-to-send leaving, not counting cycles in which its row write is held
  // up by the scratchpad.
  longint recv_wait;
  always @(posedge clk) begin
    if (rst || !recv_waiting) recv_wait <= 0;
    else if (!(recv_writing && !m_wr_req_ready)) recv_wait <= recv_wait + 1;
  end
  a_recv_finish :
  assert property (@(posedge clk) disable iff (rst)
    recv_waiting |-> recv_wait <= longint'(recv_rows) * BEATS * (longint'(cfg_xch_timeout) + 2));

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
    .clk                (clk),
    .rst                (rst),
    .s_issue_valid      (s_issue_valid),
    .s_issue_ready      (s_issue_ready),
    .s_issue_opcode     (s_issue_instr[7:0]),
    .s_issue_logn       (s_issue_instr[`DBF_F_LOGN]),
    .m_done_valid       (m_done_valid),
    .m_done_ready       (m_done_ready),
    .m_done_slot        (m_done_slot),
    .m_done_status      (m_done_status),
    .m_rd_req_valid     (m_rd_req_valid),
    .m_rd_req_ready     (m_rd_req_ready),
    .m_rd_req_row       (m_rd_req_row),
    .m_rd_req_mode      (m_rd_req_mode),
    .m_rd_req_k         (m_rd_req_k),
    .m_rd_req_c         (m_rd_req_c),
    .s_rd_rsp_valid     (s_rd_rsp_valid),
    .m_wr_req_valid     (m_wr_req_valid),
    .m_wr_req_ready     (m_wr_req_ready),
    .m_wr_req_row       (m_wr_req_row),
    .m_wr_req_mode      (m_wr_req_mode),
    .m_wr_req_k         (m_wr_req_k),
    .m_wr_req_c         (m_wr_req_c),
    .m_wr_req_data      (m_wr_req_data),
    .m_local_tvalid     (m_local_tvalid),
    .m_local_tready     (m_local_tready),
    .m_local_tlast      (m_local_tlast),
    .m_local_tuser      (m_local_tuser),
    .s_local_tvalid     (s_local_tvalid),
    .s_local_tready     (s_local_tready),
    .recv_number_step   (recv_number_step),
    .cts_hit            (cts_hit),
    .cts_take           (cts_take),
    .send_idle          (send_idle),
    .recv_idle          (recv_idle),
    .recv_row           (u_recv.row_reg),
    .recv_rows          (u_recv.rows_reg),
    .s_issue_slot       (s_issue_slot),
    .s_issue_tag        (s_issue_instr[207:192]),
    .s_issue_peer       (s_issue_instr[225:224]),
    .cts_peer           (cts_peer),
    .cts_tag            (cts_tag),
    .cts_number         (cts_number),
    .recv_number        (recv_number),
    .send_beat          (send_valid && send_ready),
    .send_dest          (send_dest),
    .send_user          (send_user),
    .cts_sent           (cts_valid && cts_ready),
    .cts_dest           (cts_dest),
    .cts_user           (cts_user),
    .recv_accept        (u_recv.accept),
    .recv_protocol_error(u_recv.protocol_error),
    .s_local_tid        (s_local_tid),
    .s_local_tuser      (s_local_tuser),
    .report_send        (report_send),
    .cfg_xch_timeout    (cfg_xch_timeout),
    .recv_waiting       (u_recv.state_reg == 3'd2 || u_recv.state_reg == 3'd3),
    .recv_writing       (u_recv.write_valid_reg)
);

module dbf_xch_fwd_sva (
    input logic                       clk,
    input logic                       rst,
    input logic                       cts_write,
    input logic [                1:0] in_tid,
    input logic [`DBF_XCH_USER_W-1:0] in_tuser,
    input logic                       cts_take,
    input logic                       local_open,
    input logic [                1:0] cts_peer,
    input logic [               15:0] cts_tag,
    input logic                       cts_hit,
    input logic [                7:0] cts_number,
    input logic                       local_sent,
    input logic                       local_last,
    input logic [`DBF_XCH_USER_W-1:0] local_user,
    input logic                       s_local_tvalid,
    input logic                       s_local_tready,
    input logic [`DBF_XCH_USER_W-1:0] s_local_tuser,
    input logic                       in_enable,
    input logic                       local_enable,
    input logic                       out_enable,
    input logic                       in_push,
    input logic                       local_push,
    input logic                       out_push,
    input logic                       in_held,
    input logic                       local_held,
    input logic                       out_held,
    input logic                       in_change,
    input logic                       local_change,
    input logic                       out_change
);

  // a closed slice clock holds back no beat, handshake or change of state
  a_in_gate_idle :
  assert property (@(posedge clk) !in_enable |-> !in_push && !in_held && !in_change);
  a_local_gate_idle :
  assert property (@(posedge clk) !local_enable |-> !local_push && !local_held && !local_change);
  a_out_gate_idle :
  assert property (@(posedge clk) !out_enable |-> !out_push && !out_held && !out_change);

  // the last clear-to-send from each peer, until a SEND takes it
  logic [3:0] kept;
  logic [15:0] kept_tag[4];
  logic [7:0] kept_number[4];

  always @(posedge clk) begin
    for (int p = 0; p < 4; p++) begin
      if (rst) begin
        kept[p] <= 1'b0;
      end else if (cts_write && in_tid == 2'(p)) begin
        kept[p] <= 1'b1;
        kept_tag[p] <= in_tuser[`DBF_XU_XTAG];
        kept_number[p] <= in_tuser[`DBF_XU_RECV_NUM];
      end else if (cts_take && local_open && cts_peer == 2'(p)) begin
        kept[p] <= 1'b0;
      end
    end
  end

  a_hit_newest :
  assert property (@(posedge clk) disable iff (rst)
    cts_hit == (kept[cts_peer] && kept_tag[cts_peer] == cts_tag));
  a_number_newest :
  assert property (@(posedge clk) disable iff (rst) cts_hit |-> cts_number == kept_number[cts_peer]);

  // only the closing beat of a cut packet carries the cut bit
  a_close_marked :
  assert property (@(posedge clk) disable iff (rst)
    local_sent && !local_open |-> local_last && local_user[`DBF_XU_CUT]);
  a_unit_unmarked :
  assert property (@(posedge clk) disable iff (rst)
    s_local_tvalid && s_local_tready |-> !s_local_tuser[`DBF_XU_CUT]);

endmodule

// a skid buffer whose registers would take a new value at this edge
`define DBF_SKID_CHANGE(skid) (skid.m_valid_next != skid.m_valid_reg \
    || skid.skid_valid_next != skid.skid_valid_reg || skid.s_ready_reg == skid.skid_valid_next \
    || skid.load_output || skid.load_skid)

bind dbf_xch_fwd dbf_xch_fwd_sva u_xch_fwd_sva (
    .clk           (clk),
    .rst           (rst),
    .cts_write     (cts_write),
    .in_tid        (in_tid),
    .in_tuser      (in_tuser),
    .cts_take      (cts_take),
    .local_open    (local_open),
    .cts_peer      (cts_peer),
    .cts_tag       (cts_tag),
    .cts_hit       (cts_hit),
    .cts_number    (cts_number),
    .local_sent    (local_sent),
    .local_last    (local_last),
    .local_user    (local_user),
    .s_local_tvalid(s_local_tvalid),
    .s_local_tready(s_local_tready),
    .s_local_tuser (s_local_tuser),
    .in_enable     (in_enable),
    .local_enable  (g_local.local_enable),
    .out_enable    (out_enable),
    .in_push       (u_in.push),
    .local_push    (g_local.u_local.push),
    .out_push      (u_out.push),
    .in_held       (u_in.m_valid_reg),
    .local_held    (g_local.u_local.m_valid_reg),
    .out_held      (u_out.m_valid_reg),
    .in_change     (`DBF_SKID_CHANGE(u_in)),
    .local_change  (`DBF_SKID_CHANGE(g_local.u_local)),
    .out_change    (`DBF_SKID_CHANGE(u_out))
);

`undef DBF_SKID_CHANGE
