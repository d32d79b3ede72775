`include "dbf_defs.vh"

module dbf_xch #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter LOG_L = $clog2(LANES),
    parameter ROW_W = $clog2(BANK_DEPTH),
    parameter DATA_W = `DBF_WORD_W * LANES
) (
    input wire clk,
    input wire rst,

    // issue and done
    input  wire                     s_issue_valid,
    output wire                     s_issue_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the opcode, LOGN, SRC0, DST0, IMM[15:0] and AUX[1:0] are read
    input  wire [ `DBF_INSTR_W-1:0] s_issue_instr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `DBF_SLOT_W-1:0] s_issue_slot,
    output wire                     m_done_valid,
    input  wire                     m_done_ready,
    output wire [  `DBF_SLOT_W-1:0] m_done_slot,
    output wire [`DBF_STATUS_W-1:0] m_done_status,

    input wire [31:0] cfg_xch_timeout,

    // scratchpad client
    output wire              m_rd_req_valid,
    input  wire              m_rd_req_ready,
    output wire [ ROW_W-1:0] m_rd_req_row,
    output wire              m_rd_req_mode,
    output wire [ LOG_L-1:0] m_rd_req_k,
    output wire [ LOG_L-1:0] m_rd_req_c,
    output wire              m_rd_req_boost,
    input  wire              s_rd_rsp_valid,
    input  wire [DATA_W-1:0] s_rd_rsp_data,
    output wire              m_wr_req_valid,
    input  wire              m_wr_req_ready,
    output wire [ ROW_W-1:0] m_wr_req_row,
    output wire              m_wr_req_mode,
    output wire [ LOG_L-1:0] m_wr_req_k,
    output wire [ LOG_L-1:0] m_wr_req_c,
    output wire [ LANES-1:0] m_wr_req_mask,
    output wire [DATA_W-1:0] m_wr_req_data,

    // packets to the forwarder
    output wire                       m_local_tvalid,
    input  wire                       m_local_tready,
    output wire [`DBF_XCH_DATA_W-1:0] m_local_tdata,
    output wire                       m_local_tlast,
    output wire [  `DBF_XCH_ID_W-1:0] m_local_tdest,
    output wire [`DBF_XCH_USER_W-1:0] m_local_tuser,

    // packets for this cluster
    input  wire                       s_local_tvalid,
    output wire                       s_local_tready,
    input  wire [`DBF_XCH_DATA_W-1:0] s_local_tdata,
    input  wire                       s_local_tlast,
    input  wire [  `DBF_XCH_ID_W-1:0] s_local_tid,
    input  wire [`DBF_XCH_USER_W-1:0] s_local_tuser,

    // state kept in the forwarder
    output wire                           recv_number_step,
    input  wire [`DBF_XCH_RECV_NUM_W-1:0] recv_number,
    output wire [      `DBF_XCH_ID_W-1:0] cts_peer,
    output wire [         `DBF_TAG_W-1:0] cts_tag,
    input  wire                           cts_hit,
    input  wire [`DBF_XCH_RECV_NUM_W-1:0] cts_number,
    output wire                           cts_take
);

  localparam BUF_SHIFT = LOG_L - 3;
  localparam PKT_W = `DBF_XCH_DATA_W + 1 + `DBF_XCH_ID_W + `DBF_XCH_USER_W;

  // decode
  wire [`DBF_OP_W-1:0] opcode = s_issue_instr[`DBF_F_OPCODE];
  wire is_send = opcode == `DBF_OP_SEND;
  /* verilator lint_off UNUSEDSIGNAL */
  // buffer bits above the row space are zero after the decode range check
  wire [`DBF_BUF_W-1:0] buffer = is_send ? s_issue_instr[`DBF_F_SRC0] : s_issue_instr[`DBF_F_DST0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROW_W-1:0] start_row = {buffer[ROW_W-BUF_SHIFT-1:0], {BUF_SHIFT{1'b0}}};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DBF_WORD_W-1:0] imm = s_issue_instr[`DBF_F_IMM];
  wire [`DBF_WORD_W-1:0] aux = s_issue_instr[`DBF_F_AUX];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`DBF_XCH_ID_W-1:0] start_peer = aux[`DBF_XCH_ID_W-1:0];
  wire [`DBF_TAG_W-1:0] start_tag = imm[`DBF_TAG_W-1:0];
  wire [`DBF_LOGN_W-1:0] start_logn = s_issue_instr[`DBF_F_LOGN];

  wire send_idle;
  wire send_finished;
  wire [`DBF_STATUS_W-1:0] send_status;
  wire recv_idle;
  wire recv_finished;
  wire [`DBF_STATUS_W-1:0] recv_status;

  // A SEND and a RECV run side by side, each behind the one before it of its
  // own kind, so ready follows the opcode on offer.
  assign s_issue_ready = is_send ? send_idle : recv_idle;

  wire start_send = s_issue_valid && s_issue_ready && is_send;
  wire start_recv = s_issue_valid && s_issue_ready && !is_send;

  // report in issue order
  reg [`DBF_SLOT_W-1:0] send_slot_reg;
  reg [`DBF_SLOT_W-1:0] recv_slot_reg;
  reg send_older_reg;

  wire report_send = !send_idle && (recv_idle || send_older_reg);

  // A SEND reports only once the output slice is empty, because a beat still
  // in the slice is lost to a compute-domain reset. A RECV may report past the
  // beats of a running SEND, whose own report keeps the unit clock running.
  wire out_valid;
  wire report_allowed = !out_valid || (!report_send && !send_idle);
  wire report_finished = report_send ? send_finished : recv_finished;

  wire retire_send = report_send && m_done_ready && send_finished && report_allowed;
  wire retire_recv = !report_send && m_done_ready && recv_finished && report_allowed;

  always @(posedge clk) begin
    if (rst) begin
      send_older_reg <= 1'b0;
    end else if (start_send) begin
      send_older_reg <= recv_idle;
    end else if (start_recv) begin
      send_older_reg <= !send_idle;
    end
  end

  always @(posedge clk) begin
    if (start_send) begin
      send_slot_reg <= s_issue_slot;
    end
    if (start_recv) begin
      recv_slot_reg <= s_issue_slot;
    end
  end

  assign m_done_valid  = report_finished && report_allowed;
  assign m_done_slot   = report_send ? send_slot_reg : recv_slot_reg;
  assign m_done_status = report_send ? send_status : recv_status;

  // engines
  wire send_valid;
  wire send_ready;
  wire [`DBF_XCH_DATA_W-1:0] send_data;
  wire send_last;
  wire [`DBF_XCH_ID_W-1:0] send_dest;
  wire [`DBF_XCH_USER_W-1:0] send_user;
  wire recv_ready;
  wire cts_valid;
  wire cts_ready;
  wire [`DBF_XCH_ID_W-1:0] cts_dest;
  wire [`DBF_XCH_USER_W-1:0] cts_user;

  dbf_xch_send #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_send (
      .clk           (clk),
      .rst           (rst),
      .start         (start_send),
      .start_peer    (start_peer),
      .start_tag     (start_tag),
      .start_logn    (start_logn),
      .start_row     (start_row),
      .cfg_timeout   (cfg_xch_timeout),
      .idle          (send_idle),
      .finished      (send_finished),
      .status        (send_status),
      .retire        (retire_send),
      .cts_peer      (cts_peer),
      .cts_tag       (cts_tag),
      .cts_hit       (cts_hit),
      .cts_number    (cts_number),
      .cts_take      (cts_take),
      .m_rd_req_valid(m_rd_req_valid),
      .m_rd_req_ready(m_rd_req_ready),
      .m_rd_req_row  (m_rd_req_row),
      .s_rd_rsp_valid(s_rd_rsp_valid),
      .s_rd_rsp_data (s_rd_rsp_data),
      .m_pkt_valid   (send_valid),
      .m_pkt_ready   (send_ready),
      .m_pkt_data    (send_data),
      .m_pkt_last    (send_last),
      .m_pkt_dest    (send_dest),
      .m_pkt_user    (send_user)
  );

  dbf_xch_recv #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_recv (
      .clk             (clk),
      .rst             (rst),
      .start           (start_recv),
      .start_peer      (start_peer),
      .start_tag       (start_tag),
      .start_logn      (start_logn),
      .start_row       (start_row),
      .cfg_timeout     (cfg_xch_timeout),
      .idle            (recv_idle),
      .finished        (recv_finished),
      .status          (recv_status),
      .retire          (retire_recv),
      .recv_number     (recv_number),
      .recv_number_step(recv_number_step),
      .m_cts_valid     (cts_valid),
      .m_cts_ready     (cts_ready),
      .m_cts_dest      (cts_dest),
      .m_cts_user      (cts_user),
      .s_local_tvalid  (s_local_tvalid),
      .s_local_tready  (recv_ready),
      .s_local_tdata   (s_local_tdata),
      .s_local_tlast   (s_local_tlast),
      .s_local_tid     (s_local_tid),
      .s_local_tuser   (s_local_tuser),
      .m_wr_req_valid  (m_wr_req_valid),
      .m_wr_req_ready  (m_wr_req_ready),
      .m_wr_req_row    (m_wr_req_row),
      .m_wr_req_data   (m_wr_req_data)
  );

  // packet merge, a clear-to-send only between data packets
  reg  send_open_reg;
  wire pick_cts = cts_valid && !send_open_reg;
  wire merge_valid = pick_cts || send_valid;
  wire merge_ready;

  assign cts_ready  = pick_cts && merge_ready;
  assign send_ready = !pick_cts && merge_ready;

  always @(posedge clk) begin
    if (rst) begin
      send_open_reg <= 1'b0;
    end else if (send_valid && send_ready) begin
      send_open_reg <= !send_last;
    end
  end

  wire [PKT_W-1:0] merge_pkt = pick_cts ? {cts_user, cts_dest, 1'b1, {`DBF_XCH_DATA_W{1'b0}}}
      : {send_user, send_dest, send_last, send_data};

  dbf_skid #(
      .WIDTH(PKT_W)
  ) u_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(merge_valid),
      .s_ready(merge_ready),
      .s_data (merge_pkt),
      .m_valid(out_valid),
      .m_ready(m_local_tready),
      .m_data ({m_local_tuser, m_local_tdest, m_local_tlast, m_local_tdata})
  );

  // The local port is closed while the compute domain is in reset, because
  // the registers behind it clear only at the next edge.
  assign m_local_tvalid = out_valid && !rst;
  assign s_local_tready = recv_ready && !rst;

  // whole rows, no lane map
  assign m_rd_req_mode = `DBF_SPM_MODE_ROW;
  assign m_rd_req_k = {LOG_L{1'b0}};
  assign m_rd_req_c = {LOG_L{1'b0}};
  assign m_rd_req_boost = 1'b0;
  assign m_wr_req_mode = `DBF_SPM_MODE_ROW;
  assign m_wr_req_k = {LOG_L{1'b0}};
  assign m_wr_req_c = {LOG_L{1'b0}};
  assign m_wr_req_mask = {LANES{1'b1}};

endmodule
