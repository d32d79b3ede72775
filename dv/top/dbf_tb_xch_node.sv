`include "dbf_defs.vh"

module dbf_tb_xch_node #(
    parameter int NODE = 0,
    parameter bit [3:0] ABSORB = 4'b0000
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

  import dbf_tb_pkg::*;

  xch_beat_t through[$];
  xch_beat_t injected[$];
  xch_beat_t absorbed[$];
  int unsigned ready_pct = 80;
  int source;
  longint unsigned forwarded_beats;

  function automatic void inject(xch_beat_t beat);
    injected.push_back(beat);
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      s_tready <= 1'b0;
      m_tvalid <= 1'b0;
      through.delete();
      source = 0;
    end else begin
      if (s_tvalid && s_tready) begin
        xch_beat_t beat;
        beat.data = s_tdata;
        beat.last = s_tlast;
        beat.id = s_tid;
        beat.dest = s_tdest;
        beat.user = s_tuser;
        if (ABSORB[s_tdest]) absorbed.push_back(beat);
        else through.push_back(beat);
      end
      s_tready <= through.size() < 4 && ($urandom() % 100) < ready_pct;

      // whole packets only, forwarded traffic ahead of injected
      if (m_tvalid && m_tready) begin
        bit last;
        m_tvalid <= 1'b0;
        if (source == 2) begin
          last = injected[0].last;
          injected.pop_front();
        end else begin
          last = through[0].last;
          through.pop_front();
          forwarded_beats++;
        end
        if (last) source = 0;
      end
      if (!(m_tvalid && !m_tready)) begin
        xch_beat_t beat;
        bit offer;
        offer = 0;
        if (source == 0) begin
          if (through.size() != 0) source = 1;
          else if (injected.size() != 0) source = 2;
        end
        if (source == 1 && through.size() != 0) begin
          offer = 1;
          beat = through[0];
        end else if (source == 2 && injected.size() != 0) begin
          offer = 1;
          beat = injected[0];
        end
        if (offer) begin
          m_tvalid <= 1'b1;
          m_tdata <= beat.data;
          m_tlast <= beat.last;
          m_tid <= beat.id;
          m_tdest <= beat.dest;
          m_tuser <= beat.user;
        end
      end
    end
  end

endmodule
