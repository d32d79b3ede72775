`include "dbf_defs.vh"

module dbf_chain_route_sva (
    input logic                      clk,
    input logic                      rst,
    input logic                      chain_route_valid,
    input logic [   `DBF_UNIT_W-1:0] chain_route_producer,
    input logic [   `DBF_UNIT_W-1:0] chain_route_consumer,
    input logic [`DBF_NUM_UNITS-1:0] chain_out_room,
    input logic [`DBF_NUM_UNITS-1:0] chain_in_room,
    input logic                      route_overflow
);

  // the command processor sends a route only while both of its queues have room
  a_route_room :
  assert property (@(posedge clk) disable iff (rst)
      chain_route_valid |-> chain_out_room[chain_route_producer] && chain_in_room[chain_route_consumer])
  else $error("dbf_stream_switch %m: route sent to a full queue");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) !route_overflow)
  else $error("dbf_stream_switch %m: route queues overflowed");

endmodule
