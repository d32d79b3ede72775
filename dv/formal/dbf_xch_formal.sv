`include "dbf_defs.vh"

module dbf_xch_formal #(
    parameter int LANES = 16,
    parameter int BANK_DEPTH = 64,
    parameter bit CHECK_BOUND = 0
) (
    input logic clk,
    input logic rst,

    input logic                     s_issue_valid,
    input logic                     issue_send,
    input logic [              1:0] issue_shift,
    input logic [              3:0] issue_buffer,
    input logic [   `DBF_TAG_W-1:0] issue_tag,
    input logic [`DBF_XCH_ID_W-1:0] issue_peer,
    input logic [  `DBF_SLOT_W-1:0] s_issue_slot,
    input logic                     m_done_ready,
    input logic [             31:0] cfg_xch_timeout,

    input logic m_rd_req_ready,
    input logic s_rd_rsp_valid,
    input logic m_wr_req_ready,

    input logic [  `DBF_XCH_ID_W-1:0] cluster_id,
    input logic                       s_xch_tvalid,
    input logic                       s_xch_tlast,
    input logic [  `DBF_XCH_ID_W-1:0] s_xch_tid,
    input logic [  `DBF_XCH_ID_W-1:0] s_xch_tdest,
    input logic [`DBF_XCH_USER_W-1:0] s_xch_tuser,
    input logic                       m_xch_tready,
    input logic                       local_open
);

  localparam int LOG_L = $clog2(LANES);
  localparam int ROW_W = $clog2(BANK_DEPTH);
  localparam int DATA_W = 32 * LANES;
  localparam int ID_W = `DBF_XCH_ID_W;
  localparam int USER_W = `DBF_XCH_USER_W;
  localparam int NUM_W = `DBF_XCH_RECV_NUM_W;
  localparam int PEERS = 1 << ID_W;

  // instruction fields that the unit reads
  logic [`DBF_INSTR_W-1:0] s_issue_instr;

  always_comb begin
    s_issue_instr = '0;
    s_issue_instr[`DBF_F_OPCODE] = issue_send ? `DBF_OP_SEND : `DBF_OP_RECV;
    s_issue_instr[`DBF_F_LOGN] = 5'(LOG_L) + 5'(issue_shift);
    s_issue_instr[`DBF_F_SRC0] = 16'(issue_buffer);
    s_issue_instr[`DBF_F_DST0] = 16'(issue_buffer);
    s_issue_instr[`DBF_F_IMM] = 32'(issue_tag);
    s_issue_instr[`DBF_F_AUX] = 32'(issue_peer);
  end

  // unit and forwarder, joined as in the cluster
  logic                       s_issue_ready;
  logic                       m_done_valid;
  logic [    `DBF_SLOT_W-1:0] m_done_slot;
  logic [  `DBF_STATUS_W-1:0] m_done_status;
  logic                       m_rd_req_valid;
  logic [          ROW_W-1:0] m_rd_req_row;
  logic                       m_rd_req_mode;
  logic [          LOG_L-1:0] m_rd_req_k;
  logic [          LOG_L-1:0] m_rd_req_c;
  logic                       m_rd_req_boost;
  logic                       m_wr_req_valid;
  logic [          ROW_W-1:0] m_wr_req_row;
  logic                       m_wr_req_mode;
  logic [          LOG_L-1:0] m_wr_req_k;
  logic [          LOG_L-1:0] m_wr_req_c;
  logic [          LANES-1:0] m_wr_req_mask;
  logic [         DATA_W-1:0] m_wr_req_data;
  logic                       up_tvalid;
  logic                       up_tready;
  logic [`DBF_XCH_DATA_W-1:0] up_tdata;
  logic                       up_tlast;
  logic [           ID_W-1:0] up_tdest;
  logic [         USER_W-1:0] up_tuser;
  logic                       down_tvalid;
  logic                       down_tready;
  logic [`DBF_XCH_DATA_W-1:0] down_tdata;
  logic                       down_tlast;
  logic [           ID_W-1:0] down_tid;
  logic [         USER_W-1:0] down_tuser;
  logic                       recv_number_step;
  logic [          NUM_W-1:0] recv_number;
  logic [           ID_W-1:0] cts_peer;
  logic [     `DBF_TAG_W-1:0] cts_tag;
  logic                       cts_hit;
  logic [          NUM_W-1:0] cts_number;
  logic                       cts_take;
  logic                       s_xch_tready;
  logic                       m_xch_tvalid;
  logic [`DBF_XCH_DATA_W-1:0] m_xch_tdata;
  logic                       m_xch_tlast;
  logic [           ID_W-1:0] m_xch_tid;
  logic [           ID_W-1:0] m_xch_tdest;
  logic [         USER_W-1:0] m_xch_tuser;
  logic                       local_pending;
  logic                       dropped_beat;

  dbf_xch #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_xch (
      .clk             (clk),
      .rst             (rst),
      .s_issue_valid   (s_issue_valid),
      .s_issue_ready   (s_issue_ready),
      .s_issue_instr   (s_issue_instr),
      .s_issue_slot    (s_issue_slot),
      .m_done_valid    (m_done_valid),
      .m_done_ready    (m_done_ready),
      .m_done_slot     (m_done_slot),
      .m_done_status   (m_done_status),
      .cfg_xch_timeout (cfg_xch_timeout),
      .m_rd_req_valid  (m_rd_req_valid),
      .m_rd_req_ready  (m_rd_req_ready),
      .m_rd_req_row    (m_rd_req_row),
      .m_rd_req_mode   (m_rd_req_mode),
      .m_rd_req_k      (m_rd_req_k),
      .m_rd_req_c      (m_rd_req_c),
      .m_rd_req_boost  (m_rd_req_boost),
      .s_rd_rsp_valid  (s_rd_rsp_valid),
      .s_rd_rsp_data   ('0),
      .m_wr_req_valid  (m_wr_req_valid),
      .m_wr_req_ready  (m_wr_req_ready),
      .m_wr_req_row    (m_wr_req_row),
      .m_wr_req_mode   (m_wr_req_mode),
      .m_wr_req_k      (m_wr_req_k),
      .m_wr_req_c      (m_wr_req_c),
      .m_wr_req_mask   (m_wr_req_mask),
      .m_wr_req_data   (m_wr_req_data),
      .m_local_tvalid  (up_tvalid),
      .m_local_tready  (up_tready),
      .m_local_tdata   (up_tdata),
      .m_local_tlast   (up_tlast),
      .m_local_tdest   (up_tdest),
      .m_local_tuser   (up_tuser),
      .s_local_tvalid  (down_tvalid),
      .s_local_tready  (down_tready),
      .s_local_tdata   (down_tdata),
      .s_local_tlast   (down_tlast),
      .s_local_tid     (down_tid),
      .s_local_tuser   (down_tuser),
      .recv_number_step(recv_number_step),
      .recv_number     (recv_number),
      .cts_peer        (cts_peer),
      .cts_tag         (cts_tag),
      .cts_hit         (cts_hit),
      .cts_number      (cts_number),
      .cts_take        (cts_take)
  );

  dbf_xch_fwd #(
      .LOCAL_PRESENT(1)
  ) u_fwd (
      .clk             (clk),
      .rst             (rst),
      .cluster_id      (cluster_id),
      .s_xch_tvalid    (s_xch_tvalid),
      .s_xch_tready    (s_xch_tready),
      .s_xch_tdata     ('0),
      .s_xch_tlast     (s_xch_tlast),
      .s_xch_tid       (s_xch_tid),
      .s_xch_tdest     (s_xch_tdest),
      .s_xch_tuser     (s_xch_tuser),
      .m_xch_tvalid    (m_xch_tvalid),
      .m_xch_tready    (m_xch_tready),
      .m_xch_tdata     (m_xch_tdata),
      .m_xch_tlast     (m_xch_tlast),
      .m_xch_tid       (m_xch_tid),
      .m_xch_tdest     (m_xch_tdest),
      .m_xch_tuser     (m_xch_tuser),
      .local_open      (local_open),
      .m_local_tvalid  (down_tvalid),
      .m_local_tready  (down_tready),
      .m_local_tdata   (down_tdata),
      .m_local_tlast   (down_tlast),
      .m_local_tid     (down_tid),
      .m_local_tuser   (down_tuser),
      .s_local_tvalid  (up_tvalid),
      .s_local_tready  (up_tready),
      .s_local_tdata   (up_tdata),
      .s_local_tlast   (up_tlast),
      .s_local_tdest   (up_tdest),
      .s_local_tuser   (up_tuser),
      .recv_number_step(recv_number_step),
      .recv_number     (recv_number),
      .cts_peer        (cts_peer),
      .cts_tag         (cts_tag),
      .cts_hit         (cts_hit),
      .cts_number      (cts_number),
      .cts_take        (cts_take),
      .local_pending   (local_pending),
      .dropped_beat    (dropped_beat)
  );

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (rst);

  // the cluster identity is fixed, and the scratchpad answers only reads it took
  logic [ID_W-1:0] first_id;
  logic [3:0] reads_open;

  always_ff @(posedge clk) begin
    if (!started) first_id <= cluster_id;
    if (rst) reads_open <= '0;
    else reads_open <= reads_open + 4'(m_rd_req_valid && m_rd_req_ready) - 4'(s_rd_rsp_valid);
  end

  always_comb begin
    if (started) assume (cluster_id == first_id);
    if (!rst && s_rd_rsp_valid) assume (reads_open != '0);
  end

  // kept clear-to-send as the neighbors last sent it
  logic [PEERS-1:0] sh_cts_valid;
  logic [PEERS-1:0][`DBF_TAG_W-1:0] sh_cts_tag;
  logic [PEERS-1:0][NUM_W-1:0] sh_cts_number;
  wire cts_arrive = u_fwd.cts_write;
  wire [ID_W-1:0] cts_from = u_fwd.in_tid;
  wire [USER_W-1:0] cts_user = u_fwd.in_tuser;

  always_ff @(posedge clk) begin
    if (rst) begin
      sh_cts_valid <= '0;
    end else begin
      for (int p = 0; p < PEERS; p++) begin
        if (cts_arrive && cts_from == ID_W'(p)) begin
          sh_cts_valid[p] <= 1'b1;
          sh_cts_tag[p] <= cts_user[`DBF_XU_XTAG];
          sh_cts_number[p] <= cts_user[`DBF_XU_RECV_NUM];
        end else if (cts_take && local_open && cts_peer == ID_W'(p)) begin
          sh_cts_valid[p] <= 1'b0;
        end
      end
    end
  end

  // instructions in the engines
  wire take_issue = s_issue_valid && s_issue_ready;
  wire send_start = take_issue && issue_send;
  wire recv_start = take_issue && !issue_send;
  wire done_taken = m_done_valid && m_done_ready;

  logic send_active;
  logic send_taken;
  logic [`DBF_SLOT_W-1:0] send_slot;
  logic [`DBF_TAG_W-1:0] send_tag;
  logic [ID_W-1:0] send_peer;
  logic [NUM_W-1:0] send_number;
  logic recv_active;
  logic recv_posted;
  logic [`DBF_SLOT_W-1:0] recv_slot;
  logic [`DBF_TAG_W-1:0] recv_tag;
  logic [ID_W-1:0] recv_peer;
  logic [NUM_W-1:0] recv_expect;
  logic [4:0] recv_logn;

  wire send_reported = done_taken && send_active && u_xch.report_send;
  wire recv_reported = done_taken && recv_active && !u_xch.report_send;

  always_ff @(posedge clk) begin
    if (rst) begin
      send_active <= 1'b0;
      send_taken  <= 1'b0;
      recv_active <= 1'b0;
      recv_posted <= 1'b0;
    end else begin
      if (send_start) begin
        send_active <= 1'b1;
        send_taken  <= 1'b0;
      end else if (send_reported) begin
        send_active <= 1'b0;
      end
      if (cts_take) send_taken <= 1'b1;
      if (recv_start) begin
        recv_active <= 1'b1;
        recv_posted <= 1'b0;
      end else if (recv_reported) begin
        recv_active <= 1'b0;
      end
      if (u_xch.cts_valid && u_xch.cts_ready) recv_posted <= 1'b1;
    end
    if (send_start) begin
      send_slot <= s_issue_slot;
      send_tag  <= issue_tag;
      send_peer <= issue_peer;
    end
    if (cts_take) send_number <= sh_cts_number[cts_peer];
    if (recv_start) begin
      recv_slot   <= s_issue_slot;
      recv_tag    <= issue_tag;
      recv_peer   <= issue_peer;
      recv_expect <= recv_number + 1'b1;
      recv_logn   <= 5'(LOG_L) + 5'(issue_shift);
    end
  end

  // data beats of the SEND on their way out
  wire send_beat = u_xch.send_valid && u_xch.send_ready;

  always_comb begin
    if (!rst) begin
      // a SEND takes only the newest clear-to-send of its peer with its tag
      if (cts_take) begin
        assert (send_active && !send_taken);
        assert (cts_peer == send_peer && cts_tag == send_tag);
        assert (sh_cts_valid[cts_peer] && sh_cts_tag[cts_peer] == send_tag);
        assert (cts_number == sh_cts_number[cts_peer]);
      end
      if (send_beat) begin
        assert (send_active && send_taken);
        assert (u_xch.send_dest == send_peer);
        assert (u_xch.send_user[`DBF_XU_XTAG] == send_tag);
        assert (u_xch.send_user[`DBF_XU_RECV_NUM] == send_number);
        assert (u_xch.send_user[`DBF_XU_KIND] == `DBF_XK_DATA);
      end

      // a receiver takes data only for its posted RECV
      if (u_xch.u_recv.accept) begin
        assert (recv_active && recv_posted);
        assert (down_tid == recv_peer);
        assert (down_tuser[`DBF_XU_KIND] == `DBF_XK_DATA);
        assert (down_tuser[`DBF_XU_XTAG] == recv_tag);
        assert (down_tuser[`DBF_XU_RECV_NUM] == recv_expect);
      end
      if (u_xch.cts_valid && u_xch.cts_ready) begin
        assert (recv_active && !recv_posted);
        assert (u_xch.cts_dest == recv_peer);
        assert (u_xch.cts_user[`DBF_XU_XTAG] == recv_tag);
        assert (u_xch.cts_user[`DBF_XU_RECV_NUM] == recv_expect);
      end
      if (m_wr_req_valid) assert (recv_active);

      // each instruction is reported once, with its own slot
      if (done_taken) begin
        assert (send_active || recv_active);
        assert (m_done_slot == (u_xch.report_send ? send_slot : recv_slot));
        if (!u_xch.report_send) begin
          assert (m_done_status == `DBF_ST_OK || m_done_status ==
          `DBF_ST_XCH_TIMEOUT
          || m_done_status == `DBF_ST_XCH_PROTOCOL);
        end
      end
      if (take_issue)
        assert (issue_send ? !send_active || send_reported : !recv_active || recv_reported);

      // engine state follows the shadow
      assert (u_xch.u_recv.status_reg == `DBF_ST_OK || u_xch.u_recv.status_reg ==
      `DBF_ST_XCH_TIMEOUT
      || u_xch.u_recv.status_reg == `DBF_ST_XCH_PROTOCOL);
      assert (u_xch.u_recv.state_reg <= 3'd4);
      if (u_xch.u_recv.write_valid_reg)
        assert (u_xch.u_recv.state_reg == 3'd2 || u_xch.u_recv.state_reg == 3'd3);
      assert (send_active == !u_xch.send_idle);
      assert (recv_active == !u_xch.recv_idle);
      if (u_xch.u_send.state_reg == 2'd1) assert (!send_taken);
      if (u_xch.u_send.state_reg == 2'd2) assert (send_taken);
      if (recv_active) begin
        assert ((u_xch.u_recv.state_reg >= 3'd2) == recv_posted || u_xch.u_recv.state_reg == 3'd4);
        assert (u_xch.u_recv.peer_reg == recv_peer && u_xch.u_recv.tag_reg == recv_tag);
        assert (u_xch.u_recv.number_reg == recv_expect);
      end
      if (send_active) begin
        assert (u_xch.u_send.peer_reg == send_peer && u_xch.u_send.tag_reg == send_tag);
        if (send_taken) assert (u_xch.u_send.number_reg == send_number);
      end
      for (int p = 0; p < PEERS; p++) begin
        assert (u_fwd.cts_valid_reg[p] == sh_cts_valid[p]);
        if (sh_cts_valid[p]) begin
          assert (u_fwd.cts_tag_reg[p*`DBF_TAG_W+:`DBF_TAG_W] == sh_cts_tag[p]);
          assert (u_fwd.cts_number_reg[p*NUM_W+:NUM_W] == sh_cts_number[p]);
        end
      end
    end
  end

  // SEND beats still inside the unit, none of which may remain at an OK report
  localparam int PKT_W = `DBF_XCH_DATA_W + 1 + ID_W + USER_W;
  localparam int KIND_AT = PKT_W - USER_W;

  wire up_data = up_tvalid && up_tready && up_tuser[`DBF_XU_KIND] == `DBF_XK_DATA;
  wire out_data = u_xch.u_out.m_valid_reg && u_xch.u_out.m_data_reg[KIND_AT+:2] == `DBF_XK_DATA;
  wire skid_data = u_xch.u_out.skid_valid_reg
      && u_xch.u_out.skid_data_reg[KIND_AT+:2] == `DBF_XK_DATA;
  logic [1:0] send_held;

  // a matching beat that carries the cut bit, seen by the running RECV
  logic cut_seen;

  always_ff @(posedge clk) begin
    if (rst) send_held <= '0;
    else send_held <= send_held + 2'(send_beat) - 2'(up_data);
    if (rst || recv_start) cut_seen <= 1'b0;
    else if (u_xch.u_recv.accept && down_tuser[`DBF_XU_CUT]) cut_seen <= 1'b1;
  end

  always_comb begin
    if (!rst) begin
      if (send_reported && m_done_status == `DBF_ST_OK) assert (send_held == 2'd0);
      if (recv_reported && cut_seen) assert (m_done_status == `DBF_ST_XCH_PROTOCOL);

      // induction helpers
      assert (send_held == 2'(out_data) + 2'(skid_data));
      if (u_xch.u_out.skid_valid_reg) assert (u_xch.u_out.m_valid_reg && !u_xch.u_out.s_ready_reg);
      if (recv_active && cut_seen) begin
        assert (u_xch.u_recv.state_reg == 3'd3 || u_xch.u_recv.state_reg == 3'd4);
        assert (u_xch.u_recv.status_reg == `DBF_ST_XCH_PROTOCOL);
      end
    end
  end

  // A posted RECV finishes within a bound set by its row count and the
  // time-out, counting the cycles in which no row write is held up. The
  // bound proof keeps XCH_TIMEOUT below 4 and steady while a RECV runs.
  localparam int BEATS = DATA_W / `DBF_XCH_DATA_W;

  logic [31:0] last_timeout;
  logic [6:0] recv_wait;
  wire recv_waiting = u_xch.u_recv.state_reg == 3'd2 || u_xch.u_recv.state_reg == 3'd3;
  wire write_stall = u_xch.u_recv.write_valid_reg && !m_wr_req_ready;
  wire [6:0] recv_rows = 7'(u_xch.u_recv.rows_reg);
  wire [6:0] recv_limit = recv_rows * 7'(BEATS) * (7'(cfg_xch_timeout) + 7'd2);
  wire [6:0] beats_taken = 7'(u_xch.u_recv.row_count_reg) * 7'(BEATS) + 7'(u_xch.u_recv.beat_reg);

  always_ff @(posedge clk) begin
    last_timeout <= cfg_xch_timeout;
    if (rst || !recv_waiting) recv_wait <= '0;
    else if (!write_stall && recv_wait != '1) recv_wait <= recv_wait + 1'b1;
  end

  always_comb begin
    if (CHECK_BOUND) begin
      assume (cfg_xch_timeout < 32'd4);
      if (started && recv_active) assume (cfg_xch_timeout == last_timeout);
      if (!rst && recv_active) begin
        assert (recv_rows >= 7'd1 && recv_rows <= 7'd8);
        if (recv_waiting) assert (recv_wait <= recv_limit);
      end

      // induction helpers
      if (!rst && recv_active) begin
        if (BEATS == 1) assert (u_xch.u_recv.beat_reg == '0);
        if (u_xch.u_recv.state_reg <= 3'd1) begin
          assert (u_xch.u_recv.timer_reg == 32'd0 && recv_wait == 7'd0);
          assert (u_xch.u_recv.row_count_reg == '0 && u_xch.u_recv.beat_reg == '0);
          assert (!u_xch.u_recv.write_valid_reg);
        end
        if (u_xch.u_recv.state_reg == 3'd2) begin
          assert (u_xch.u_recv.timer_reg <= cfg_xch_timeout);
          assert (7'(u_xch.u_recv.row_count_reg) < recv_rows);
          assert (recv_wait + 7'(u_xch.u_recv.write_valid_reg)
              <= beats_taken * (7'(cfg_xch_timeout) + 7'd2) + 7'(u_xch.u_recv.timer_reg) + 7'd1);
        end
        if (u_xch.u_recv.state_reg == 3'd3) assert (recv_wait <= recv_limit);
      end
    end
  end

endmodule
