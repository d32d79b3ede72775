`include "dbf_defs.vh"

module dbf_axis_sva (
    input logic                       clk,
    input logic                       rst,
    input logic                       tvalid,
    input logic                       tready,
    input logic [`DBF_XCH_DATA_W-1:0] tdata,
    input logic                       tlast,
    input logic [  `DBF_XCH_ID_W-1:0] tid,
    input logic [  `DBF_XCH_ID_W-1:0] tdest,
    input logic [`DBF_XCH_USER_W-1:0] tuser,
    input logic                       sink_in_reset,
    input logic                       source_in_reset
);

  // reset seen at the previous edge; registered outputs may take one cycle to clear
  bit sink_held = 1'b0;
  bit source_held = 1'b0;
  always @(posedge clk) begin
    sink_held   <= sink_in_reset;
    source_held <= source_in_reset;
  end

  // packets of different sources may interleave, so each TID is followed alone
  bit [(1<<`DBF_XCH_ID_W)-1:0] in_packet;
  bit [`DBF_XCH_ID_W-1:0] packet_dest[1<<`DBF_XCH_ID_W];
  always @(posedge clk) begin
    if (rst) begin
      in_packet <= '0;
    end else if (tvalid && tready) begin
      in_packet[tid]   <= !tlast;
      packet_dest[tid] <= tdest;
    end
  end

  a_hold :
  assert property (@(posedge clk) disable iff (rst) tvalid && !tready |=> tvalid && $stable(
      {tdata, tlast, tid, tdest, tuser}
  ));
  a_packet_routing :
  assert property (@(posedge clk) disable iff (rst)
    tvalid && in_packet[tid] |-> tdest == packet_dest[tid]);
  a_sink_reset :
  assert property (@(posedge clk) sink_in_reset && sink_held |-> !tready);
  a_source_reset :
  assert property (@(posedge clk) source_in_reset && source_held |-> !tvalid);

  c_multi_beat :
  cover property (@(posedge clk) disable iff (rst) tvalid && tready && in_packet[tid]);
  c_stall :
  cover property (@(posedge clk) disable iff (rst) tvalid && !tready);

endmodule
