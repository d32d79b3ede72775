`include "dbf_defs.vh"

module tb_xch_side #(
    parameter int LANES = 16,
    parameter int BANK_DEPTH = 256,
    parameter int ID = 0
) (
    input logic clk,
    input logic rst,
    input logic compute_rst,

    input  logic                     issue_valid,
    output logic                     issue_ready,
    input  logic [ `DBF_INSTR_W-1:0] issue_instr,
    input  logic [  `DBF_SLOT_W-1:0] issue_slot,
    output logic                     done_valid,
    input  logic                     done_ready,
    output logic [  `DBF_SLOT_W-1:0] done_slot,
    output logic [`DBF_STATUS_W-1:0] done_status,
    input  logic [             31:0] timeout,

    input  logic                       s_xch_tvalid,
    output logic                       s_xch_tready,
    input  logic [`DBF_XCH_DATA_W-1:0] s_xch_tdata,
    input  logic                       s_xch_tlast,
    input  logic [  `DBF_XCH_ID_W-1:0] s_xch_tid,
    input  logic [  `DBF_XCH_ID_W-1:0] s_xch_tdest,
    input  logic [`DBF_XCH_USER_W-1:0] s_xch_tuser,
    output logic                       m_xch_tvalid,
    input  logic                       m_xch_tready,
    output logic [`DBF_XCH_DATA_W-1:0] m_xch_tdata,
    output logic                       m_xch_tlast,
    output logic [  `DBF_XCH_ID_W-1:0] m_xch_tid,
    output logic [  `DBF_XCH_ID_W-1:0] m_xch_tdest,
    output logic [`DBF_XCH_USER_W-1:0] m_xch_tuser
);

  localparam int LOG_L = $clog2(LANES);
  localparam int ROW_W = $clog2(BANK_DEPTH);
  localparam int DATA_W = 32 * LANES;

  logic                           rd_req_valid;
  logic                           rd_req_ready;
  logic [              ROW_W-1:0] rd_req_row;
  logic                           rd_req_mode;
  logic [              LOG_L-1:0] rd_req_k;
  logic [              LOG_L-1:0] rd_req_c;
  logic                           rd_req_boost;
  logic                           rd_rsp_valid;
  logic [             DATA_W-1:0] rd_rsp_data;
  logic                           wr_req_valid;
  logic                           wr_req_ready;
  logic [              ROW_W-1:0] wr_req_row;
  logic                           wr_req_mode;
  logic [              LOG_L-1:0] wr_req_k;
  logic [              LOG_L-1:0] wr_req_c;
  logic [              LANES-1:0] wr_req_mask;
  logic [             DATA_W-1:0] wr_req_data;

  logic                           unit_tvalid;
  logic                           unit_tready;
  logic [    `DBF_XCH_DATA_W-1:0] unit_tdata;
  logic                           unit_tlast;
  logic [      `DBF_XCH_ID_W-1:0] unit_tdest;
  logic [    `DBF_XCH_USER_W-1:0] unit_tuser;
  logic                           local_tvalid;
  logic                           local_tready;
  logic [    `DBF_XCH_DATA_W-1:0] local_tdata;
  logic                           local_tlast;
  logic [      `DBF_XCH_ID_W-1:0] local_tid;
  logic [    `DBF_XCH_USER_W-1:0] local_tuser;
  logic                           recv_number_step;
  logic [`DBF_XCH_RECV_NUM_W-1:0] recv_number;
  logic [      `DBF_XCH_ID_W-1:0] cts_peer;
  logic [         `DBF_TAG_W-1:0] cts_tag;
  logic                           cts_hit;
  logic [`DBF_XCH_RECV_NUM_W-1:0] cts_number;
  logic                           cts_take;
  logic                           local_pending;
  logic                           dropped_beat;

  // unit clock gate and local_open, as the cluster drives them
  localparam int GATE_HOLD = 8;

  logic unit_clk;
  logic unit_issue_ready;
  logic unit_done_valid;
  logic gate_enable_reg;
  logic gate_ready_reg;
  int   idle_cycles;
  int   held;
  int   idle_next;

  always_comb begin
    if (issue_valid || held != 0) idle_next = 0;
    else if (idle_cycles != GATE_HOLD) idle_next = idle_cycles + 1;
    else idle_next = GATE_HOLD;
  end

  always @(posedge clk) begin
    if (rst) begin
      gate_enable_reg <= 1'b1;
      gate_ready_reg  <= 1'b0;
      idle_cycles     <= 0;
      held            <= 0;
    end else begin
      gate_enable_reg <= compute_rst || idle_next != GATE_HOLD;
      gate_ready_reg  <= (compute_rst || idle_next != GATE_HOLD) && gate_enable_reg;
      idle_cycles     <= idle_next;
      if (compute_rst) held <= 0;
      else held <= held + int'(issue_valid && issue_ready) - int'(done_valid && done_ready);
    end
  end

  dbf_clock_gate u_gate (
      .clk_in     (clk),
      .enable     (gate_enable_reg),
      .test_enable(1'b0),
      .clk_out    (unit_clk)
  );

  wire local_open = gate_ready_reg && !compute_rst;

  assign issue_ready = unit_issue_ready && gate_ready_reg;
  assign done_valid  = unit_done_valid && gate_ready_reg;

  dbf_xch #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_xch (
      .clk             (unit_clk),
      .rst             (compute_rst),
      .s_issue_valid   (issue_valid && gate_ready_reg),
      .s_issue_ready   (unit_issue_ready),
      .s_issue_instr   (issue_instr),
      .s_issue_slot    (issue_slot),
      .m_done_valid    (unit_done_valid),
      .m_done_ready    (done_ready && gate_ready_reg),
      .m_done_slot     (done_slot),
      .m_done_status   (done_status),
      .cfg_xch_timeout (timeout),
      .m_rd_req_valid  (rd_req_valid),
      .m_rd_req_ready  (rd_req_ready),
      .m_rd_req_row    (rd_req_row),
      .m_rd_req_mode   (rd_req_mode),
      .m_rd_req_k      (rd_req_k),
      .m_rd_req_c      (rd_req_c),
      .m_rd_req_boost  (rd_req_boost),
      .s_rd_rsp_valid  (rd_rsp_valid),
      .s_rd_rsp_data   (rd_rsp_data),
      .m_wr_req_valid  (wr_req_valid),
      .m_wr_req_ready  (wr_req_ready),
      .m_wr_req_row    (wr_req_row),
      .m_wr_req_mode   (wr_req_mode),
      .m_wr_req_k      (wr_req_k),
      .m_wr_req_c      (wr_req_c),
      .m_wr_req_mask   (wr_req_mask),
      .m_wr_req_data   (wr_req_data),
      .m_local_tvalid  (unit_tvalid),
      .m_local_tready  (unit_tready),
      .m_local_tdata   (unit_tdata),
      .m_local_tlast   (unit_tlast),
      .m_local_tdest   (unit_tdest),
      .m_local_tuser   (unit_tuser),
      .s_local_tvalid  (local_tvalid),
      .s_local_tready  (local_tready),
      .s_local_tdata   (local_tdata),
      .s_local_tlast   (local_tlast),
      .s_local_tid     (local_tid),
      .s_local_tuser   (local_tuser),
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
      .cluster_id      (ID[`DBF_XCH_ID_W-1:0]),
      .s_xch_tvalid    (s_xch_tvalid),
      .s_xch_tready    (s_xch_tready),
      .s_xch_tdata     (s_xch_tdata),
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
      .m_local_tvalid  (local_tvalid),
      .m_local_tready  (local_tready),
      .m_local_tdata   (local_tdata),
      .m_local_tlast   (local_tlast),
      .m_local_tid     (local_tid),
      .m_local_tuser   (local_tuser),
      .s_local_tvalid  (unit_tvalid),
      .s_local_tready  (unit_tready),
      .s_local_tdata   (unit_tdata),
      .s_local_tlast   (unit_tlast),
      .s_local_tdest   (unit_tdest),
      .s_local_tuser   (unit_tuser),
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

  tb_xch_spm #(
      .LANES(LANES),
      .ROW_W(ROW_W)
  ) u_spm (
      .clk         (clk),
      .rst         (compute_rst),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req_row  (rd_req_row),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_data (rd_rsp_data),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req_row  (wr_req_row),
      .wr_req_data (wr_req_data)
  );

  // handshakes of both local links, checked against the compute reset
  dbf_axis_sva u_unit_out_sva (
      .clk            (clk),
      .rst            (compute_rst),
      .tvalid         (unit_tvalid && unit_tready),
      .tready         (1'b1),
      .tdata          (unit_tdata),
      .tlast          (unit_tlast),
      .tid            (ID[`DBF_XCH_ID_W-1:0]),
      .tdest          (unit_tdest),
      .tuser          (unit_tuser),
      .sink_in_reset  (1'b0),
      .source_in_reset(compute_rst)
  );

  dbf_axis_sva u_unit_in_sva (
      .clk            (clk),
      .rst            (compute_rst),
      .tvalid         (local_tvalid && local_tready),
      .tready         (1'b1),
      .tdata          (local_tdata),
      .tlast          (local_tlast),
      .tid            (local_tid),
      .tdest          (ID[`DBF_XCH_ID_W-1:0]),
      .tuser          (local_tuser),
      .sink_in_reset  (1'b0),
      .source_in_reset(compute_rst)
  );

  dbf_axis_sva u_unit_out_hold_sva (
      .clk            (clk),
      .rst            (compute_rst),
      .tvalid         (unit_tvalid),
      .tready         (unit_tready),
      .tdata          (unit_tdata),
      .tlast          (unit_tlast),
      .tid            (ID[`DBF_XCH_ID_W-1:0]),
      .tdest          (unit_tdest),
      .tuser          (unit_tuser),
      .sink_in_reset  (1'b0),
      .source_in_reset(1'b0)
  );

  dbf_axis_sva u_ring_out_sva (
      .clk            (clk),
      .rst            (rst),
      .tvalid         (m_xch_tvalid),
      .tready         (m_xch_tready),
      .tdata          (m_xch_tdata),
      .tlast          (m_xch_tlast),
      .tid            (m_xch_tid),
      .tdest          (m_xch_tdest),
      .tuser          (m_xch_tuser),
      .sink_in_reset  (1'b0),
      .source_in_reset(1'b0)
  );

endmodule
