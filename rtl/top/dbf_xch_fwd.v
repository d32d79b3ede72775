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

    input wire local_open,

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

    // receive number and kept clear-to-send
    input  wire                           recv_number_step,
    output wire [`DBF_XCH_RECV_NUM_W-1:0] recv_number,
    input  wire [      `DBF_XCH_ID_W-1:0] cts_peer,
    input  wire [         `DBF_TAG_W-1:0] cts_tag,
    output wire                           cts_hit,
    output wire [`DBF_XCH_RECV_NUM_W-1:0] cts_number,
    input  wire                           cts_take,

    output wire local_pending,
    output reg  dropped_beat
);

  localparam BEAT_W = `DBF_XCH_DATA_W + 1 + 2 * `DBF_XCH_ID_W + `DBF_XCH_USER_W;

  localparam PEERS = 1 << `DBF_XCH_ID_W;
  localparam NUM_W = `DBF_XCH_RECV_NUM_W;

  // The slices run on gated clocks, each open while its slice holds a beat,
  // is offered one, or has not yet raised its ready after reset, so an idle
  // ring clocks none of their registers.
  wire              in_clk;
  wire              in_valid;
  wire              in_ready;
  wire [BEAT_W-1:0] in_beat;
  wire              in_enable = rst || !s_xch_tready || s_xch_tvalid || in_valid;

  dbf_clock_gate u_in_gate (
      .clk_in     (clk),
      .enable     (in_enable),
      .test_enable(1'b0),
      .clk_out    (in_clk)
  );

  // ring input slice
  dbf_skid #(
      .WIDTH(BEAT_W)
  ) u_in (
      .clk    (in_clk),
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
  wire in_is_data = in_tuser[`DBF_XU_KIND] == `DBF_XK_DATA;
  wire in_is_cts = in_tuser[`DBF_XU_KIND] == `DBF_XK_CTS;
  wire local_ready;
  wire local_taken;
  wire cts_write;

  generate
    if (LOCAL_PRESENT != 0) begin : g_local
      wire local_clk;
      wire skid_ready;
      wire skid_valid;
      wire local_offer = in_valid && in_is_local && in_is_data && local_open;
      wire local_enable = rst || !skid_ready || local_offer || skid_valid;

      dbf_clock_gate u_local_gate (
          .clk_in     (clk),
          .enable     (local_enable),
          .test_enable(1'b0),
          .clk_out    (local_clk)
      );

      // While the compute side is closed, data beats for this cluster and the
      // beats still held here are discarded, so the ring never waits on it.
      dbf_skid #(
          .WIDTH(`DBF_XCH_DATA_W + 1 + `DBF_XCH_ID_W + `DBF_XCH_USER_W)
      ) u_local (
          .clk    (local_clk),
          .rst    (rst),
          .s_valid(local_offer),
          .s_ready(skid_ready),
          .s_data ({in_tuser, in_tid, in_last, in_data}),
          .m_valid(skid_valid),
          .m_ready(m_local_tready || !local_open),
          .m_data ({m_local_tuser, m_local_tid, m_local_tlast, m_local_tdata})
      );

      assign m_local_tvalid = skid_valid && local_open;
      assign local_ready = !(in_is_data && local_open) || skid_ready;
      assign local_taken = in_is_cts || (in_is_data && local_open);
      assign cts_write = in_valid && in_is_local && in_is_cts;
    end else begin : g_no_local
      // without an exchange unit, packets for this cluster are absorbed
      assign local_ready = 1'b1;
      assign local_taken = 1'b0;
      assign cts_write = 1'b0;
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
      dropped_beat <= in_valid && in_is_local && local_ready && !local_taken;
    end
  end

  assign local_pending = in_valid && in_is_local;

  // kept clear-to-send, one per source, and the receive number
  reg     [           PEERS-1:0] cts_valid_reg;
  reg     [PEERS*`DBF_TAG_W-1:0] cts_tag_reg;
  reg     [     PEERS*NUM_W-1:0] cts_number_reg;
  reg     [           NUM_W-1:0] recv_number_reg;
  integer                        peer;

  always @(posedge clk) begin
    if (rst) begin
      cts_valid_reg   <= {PEERS{1'b0}};
      recv_number_reg <= {NUM_W{1'b0}};
    end else begin
      for (peer = 0; peer < PEERS; peer = peer + 1) begin
        // an arriving clear-to-send wins over a take of the same entry
        if (cts_write && in_tid == peer[`DBF_XCH_ID_W-1:0]) begin
          cts_valid_reg[peer] <= 1'b1;
        end else if (cts_take && local_open && cts_peer == peer[`DBF_XCH_ID_W-1:0]) begin
          cts_valid_reg[peer] <= 1'b0;
        end
      end
      if (recv_number_step && local_open) begin
        recv_number_reg <= recv_number_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (peer = 0; peer < PEERS; peer = peer + 1) begin
      if (cts_write && in_tid == peer[`DBF_XCH_ID_W-1:0]) begin
        cts_tag_reg[peer*`DBF_TAG_W+:`DBF_TAG_W] <= in_tuser[`DBF_XU_XTAG];
        cts_number_reg[peer*NUM_W+:NUM_W] <= in_tuser[`DBF_XU_RECV_NUM];
      end
    end
  end

  assign cts_hit = cts_valid_reg[cts_peer] && cts_tag_reg[cts_peer*`DBF_TAG_W+:`DBF_TAG_W] == cts_tag;
  assign cts_number = cts_number_reg[cts_peer*NUM_W+:NUM_W];
  assign recv_number = recv_number_reg;

  // Output arbitration is beat by beat, forwarded traffic first. Holding the
  // output for a whole packet deadlocks the ring once every hop waits on a
  // local packet whose next hop is full of forwarded beats.
  wire out_ready;
  reg  local_packet_reg;

  // A local packet cut by a compute-domain reset is closed with one zero beat
  // that repeats its TDEST and TUSER with the cut bit set. Without the bit, a
  // packet cut just before its last beat would reach the receiver as a whole row.
  localparam [`DBF_XCH_USER_W-1:0] CUT_MASK = {{(`DBF_XCH_USER_W - 1) {1'b0}}, 1'b1} << `DBF_XU_CUT;

  reg [`DBF_XCH_ID_W-1:0] local_dest_reg;
  reg [`DBF_XCH_USER_W-1:0] local_user_reg;
  wire local_close = !local_open && local_packet_reg;
  wire local_valid = local_open ? s_local_tvalid : local_close;
  wire local_last = local_open ? s_local_tlast : 1'b1;
  wire [`DBF_XCH_DATA_W-1:0] local_data = local_open ? s_local_tdata : {`DBF_XCH_DATA_W{1'b0}};
  wire [`DBF_XCH_ID_W-1:0] local_dest = local_open ? s_local_tdest : local_dest_reg;
  wire [`DBF_XCH_USER_W-1:0] local_user = local_open ? s_local_tuser : local_user_reg | CUT_MASK;

  wire fwd_request = in_valid && !in_is_local;
  wire out_valid = fwd_request || local_valid;
  wire [BEAT_W-1:0] out_beat = fwd_request ? in_beat
      : {local_user, local_dest, cluster_id, local_last, local_data};
  wire local_sent = !fwd_request && local_valid && out_ready;

  assign in_ready = in_is_local ? local_ready : out_ready;
  assign s_local_tready = !fwd_request && out_ready && local_open;

  always @(posedge clk) begin
    if (rst) begin
      local_packet_reg <= 1'b0;
    end else if (local_sent) begin
      local_packet_reg <= !local_last;
    end
  end

  always @(posedge clk) begin
    if (s_local_tvalid && s_local_tready) begin
      local_dest_reg <= s_local_tdest;
      local_user_reg <= s_local_tuser;
    end
  end

  // ring output slice
  wire out_clk;
  wire out_enable = rst || !out_ready || out_valid || m_xch_tvalid;

  dbf_clock_gate u_out_gate (
      .clk_in     (clk),
      .enable     (out_enable),
      .test_enable(1'b0),
      .clk_out    (out_clk)
  );

  dbf_skid #(
      .WIDTH(BEAT_W)
  ) u_out (
      .clk    (out_clk),
      .rst    (rst),
      .s_valid(out_valid),
      .s_ready(out_ready),
      .s_data (out_beat),
      .m_valid(m_xch_tvalid),
      .m_ready(m_xch_tready),
      .m_data ({m_xch_tuser, m_xch_tdest, m_xch_tid, m_xch_tlast, m_xch_tdata})
  );

endmodule
