`include "dbf_defs.vh"

module dbf_xch_fwd #(
    parameter LOCAL_PRESENT = 0
) (
    input wire                     clk,
    input wire                     rst,
    input wire [`DBF_XCH_ID_W-1:0] cluster_id,

    input  wire                       s_xch_tvalid,
    output wire                       s_xch_tready,
    input  wire [`DBF_XCH_DATA_W-1:0] s_xch_tdata,
    input  wire                       s_xch_tlast,
    input  wire [  `DBF_XCH_ID_W-1:0] s_xch_tid,
    input  wire [  `DBF_XCH_ID_W-1:0] s_xch_tdest,
    input  wire [`DBF_XCH_USER_W-1:0] s_xch_tuser,

    output wire                       m_xch_tvalid,
    input  wire                       m_xch_tready,
    output wire [`DBF_XCH_DATA_W-1:0] m_xch_tdata,
    output wire                       m_xch_tlast,
    output wire [  `DBF_XCH_ID_W-1:0] m_xch_tid,
    output wire [  `DBF_XCH_ID_W-1:0] m_xch_tdest,
    output wire [`DBF_XCH_USER_W-1:0] m_xch_tuser,

    output wire                       m_local_tvalid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       m_local_tready,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`DBF_XCH_DATA_W-1:0] m_local_tdata,
    output wire                       m_local_tlast,
    output wire [  `DBF_XCH_ID_W-1:0] m_local_tid,
    output wire [`DBF_XCH_USER_W-1:0] m_local_tuser,

    input  wire                       s_local_tvalid,
    output wire                       s_local_tready,
    input  wire [`DBF_XCH_DATA_W-1:0] s_local_tdata,
    input  wire                       s_local_tlast,
    input  wire [  `DBF_XCH_ID_W-1:0] s_local_tdest,
    input  wire [`DBF_XCH_USER_W-1:0] s_local_tuser,

    output wire local_pending,
    output reg  dropped_beat
);

  localparam BEAT_W = `DBF_XCH_DATA_W + 1 + 2 * `DBF_XCH_ID_W + `DBF_XCH_USER_W;

  localparam [1:0] OWNER_NONE = 2'd0;
  localparam [1:0] OWNER_RING = 2'd1;
  localparam [1:0] OWNER_LOCAL = 2'd2;

  // ring input slice
  wire              in_valid;
  wire              in_ready;
  wire [BEAT_W-1:0] in_beat;

  dbf_skid #(
      .WIDTH(BEAT_W)
  ) u_in (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_xch_tvalid),
      .s_ready(s_xch_tready),
      .s_data ({s_xch_tuser, s_xch_tdest, s_xch_tid, s_xch_tlast, s_xch_tdata}),
      .m_valid(in_valid),
      .m_ready(in_ready),
      .m_data (in_beat)
  );

  // the payload fields are only read when an exchange unit is present
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DBF_XCH_DATA_W-1:0] in_data = in_beat[`DBF_XCH_DATA_W-1:0];
  wire in_last = in_beat[`DBF_XCH_DATA_W];
  wire [`DBF_XCH_ID_W-1:0] in_tid = in_beat[`DBF_XCH_DATA_W+1+:`DBF_XCH_ID_W];
  wire [`DBF_XCH_ID_W-1:0] in_tdest = in_beat[`DBF_XCH_DATA_W+1+`DBF_XCH_ID_W+:`DBF_XCH_ID_W];
  wire [`DBF_XCH_USER_W-1:0] in_tuser = in_beat[BEAT_W-1-:`DBF_XCH_USER_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire in_is_local = in_tdest == cluster_id;

  // local delivery
  wire local_ready;

  generate
    if (LOCAL_PRESENT != 0) begin : g_local
      dbf_skid #(
          .WIDTH(`DBF_XCH_DATA_W + 1 + `DBF_XCH_ID_W + `DBF_XCH_USER_W)
      ) u_local (
          .clk    (clk),
          .rst    (rst),
          .s_valid(in_valid && in_is_local),
          .s_ready(local_ready),
          .s_data ({in_tuser, in_tid, in_last, in_data}),
          .m_valid(m_local_tvalid),
          .m_ready(m_local_tready),
          .m_data ({m_local_tuser, m_local_tid, m_local_tlast, m_local_tdata})
      );
    end else begin : g_no_local
      // without an exchange unit, packets for this cluster are absorbed
      assign local_ready = 1'b1;
      assign m_local_tvalid = 1'b0;
      assign m_local_tdata = {`DBF_XCH_DATA_W{1'b0}};
      assign m_local_tlast = 1'b0;
      assign m_local_tid = {`DBF_XCH_ID_W{1'b0}};
      assign m_local_tuser = {`DBF_XCH_USER_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      dropped_beat <= 1'b0;
    end else begin
      dropped_beat <= (LOCAL_PRESENT == 0) && in_valid && in_is_local;
    end
  end

  assign local_pending = in_valid && in_is_local;

  // output arbitration at packet boundaries, forwarded traffic first
  reg [1:0] owner_reg;
  reg [1:0] owner_next;
  wire out_ready;

  wire fwd_request = in_valid && !in_is_local;
  wire grant_ring = owner_reg == OWNER_RING || (owner_reg == OWNER_NONE && fwd_request);
  wire       grant_local = owner_reg == OWNER_LOCAL
      || (owner_reg == OWNER_NONE && !fwd_request && s_local_tvalid);

  wire out_valid = (grant_ring && fwd_request) || (grant_local && s_local_tvalid);
  wire out_last = grant_ring ? in_last : s_local_tlast;
  wire [BEAT_W-1:0] out_beat = grant_ring ? in_beat
      : {s_local_tuser, s_local_tdest, cluster_id, s_local_tlast, s_local_tdata};

  assign in_ready = in_is_local ? local_ready : (grant_ring && out_ready);
  assign s_local_tready = grant_local && out_ready;

  always @(*) begin
    owner_next = owner_reg;
    if (out_valid && out_ready) begin
      owner_next = out_last ? OWNER_NONE : (grant_ring ? OWNER_RING : OWNER_LOCAL);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      owner_reg <= OWNER_NONE;
    end else begin
      owner_reg <= owner_next;
    end
  end

  // ring output slice
  dbf_skid #(
      .WIDTH(BEAT_W)
  ) u_out (
      .clk    (clk),
      .rst    (rst),
      .s_valid(out_valid),
      .s_ready(out_ready),
      .s_data (out_beat),
      .m_valid(m_xch_tvalid),
      .m_ready(m_xch_tready),
      .m_data ({m_xch_tuser, m_xch_tdest, m_xch_tid, m_xch_tlast, m_xch_tdata})
  );

endmodule
