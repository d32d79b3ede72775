`include "dbf_defs.vh"

module tb_xch_link #(
    parameter bit NODE = 0,
    parameter int NODE_ID = 2
) (
    input  logic                       clk,
    input  logic                       rst,
    input  logic                       s_tvalid,
    output logic                       s_tready,
    input  logic [`DBF_XCH_DATA_W-1:0] s_tdata,
    input  logic                       s_tlast,
    input  logic [  `DBF_XCH_ID_W-1:0] s_tid,
    input  logic [  `DBF_XCH_ID_W-1:0] s_tdest,
    input  logic [`DBF_XCH_USER_W-1:0] s_tuser,
    output logic                       m_tvalid,
    input  logic                       m_tready,
    output logic [`DBF_XCH_DATA_W-1:0] m_tdata,
    output logic                       m_tlast,
    output logic [  `DBF_XCH_ID_W-1:0] m_tid,
    output logic [  `DBF_XCH_ID_W-1:0] m_tdest,
    output logic [`DBF_XCH_USER_W-1:0] m_tuser
);

  typedef struct packed {
    logic [`DBF_XCH_DATA_W-1:0] data;
    logic last;
    logic [`DBF_XCH_ID_W-1:0] id;
    logic [`DBF_XCH_ID_W-1:0] dest;
    logic [`DBF_XCH_USER_W-1:0] user;
  } beat_t;

  beat_t out_q[$];
  beat_t sent[$];
  int unsigned ready_pct = 100;
  int unsigned valid_pct = 100;
  int unsigned inject_pct = 0;
  bit hold_ready = 0;
  longint unsigned injected_packets;
  longint unsigned returned_packets;
  longint unsigned absorbed_beats;
  int errors;

  function automatic beat_t make_beat(logic last);
    beat_t beat;
    for (int w = 0; w < `DBF_XCH_DATA_W / 32; w++) beat.data[32*w+:32] = $urandom();
    beat.last = last;
    beat.id   = NODE_ID[`DBF_XCH_ID_W-1:0];
    beat.dest = NODE_ID[`DBF_XCH_ID_W-1:0];
    beat.user = {$urandom()} & 32'h03ff_fffc;
    return beat;
  endfunction

  // packets of a burst still to inject, one whenever the queue runs low, so
  // that the burst leaves back to back without filling the ring
  int burst_packets;

  function automatic void inject_burst(int packets);
    burst_packets += packets;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      s_tready <= 1'b0;
      m_tvalid <= 1'b0;
      out_q.delete();
      sent.delete();
    end else begin
      // a third cluster takes back its own packets and drops the ones sent to it,
      // so a RECV that names it as source waits on a silent peer
      if (s_tvalid && s_tready) begin
        beat_t beat;
        beat = '{s_tdata, s_tlast, s_tid, s_tdest, s_tuser};
        if (NODE && s_tdest == NODE_ID[`DBF_XCH_ID_W-1:0] && s_tid != NODE_ID[`DBF_XCH_ID_W-1:0]) begin
          absorbed_beats++;
        end else if (NODE && s_tdest == NODE_ID[`DBF_XCH_ID_W-1:0]) begin
          if (sent.size() == 0 || sent[0] != beat) begin
            errors++;
            $error("ring node: returned beat differs from the one injected");
          end
          if (sent.size() != 0) void'(sent.pop_front());
          if (s_tlast) returned_packets++;
        end else begin
          out_q.push_back(beat);
        end
      end
      s_tready <= out_q.size() < 8 && ($urandom() % 100) < ready_pct && !hold_ready;

      // beats of other sources' packets may come between those of a new packet
      if (NODE && out_q.size() < 4 && (burst_packets != 0 || ($urandom() % 100) < inject_pct)) begin
        int beats;
        beats = burst_packets != 0 ? 3 : 1 + $urandom() % 3;
        if (burst_packets != 0) burst_packets--;
        for (int b = 0; b < beats; b++) begin
          beat_t beat;
          beat = make_beat(b == beats - 1);
          out_q.push_back(beat);
          sent.push_back(beat);
        end
        injected_packets++;
      end

      if (m_tvalid && m_tready) begin
        m_tvalid <= 1'b0;
        void'(out_q.pop_front());
      end
      if (!(m_tvalid && !m_tready) && out_q.size() != 0 && ($urandom() % 100) < valid_pct) begin
        beat_t beat;
        beat = out_q[0];
        m_tvalid <= 1'b1;
        m_tdata <= beat.data;
        m_tlast <= beat.last;
        m_tid <= beat.id;
        m_tdest <= beat.dest;
        m_tuser <= beat.user;
      end
    end
  end

endmodule
