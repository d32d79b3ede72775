module dbf_qchannel_sva (
    input logic clk,
    input logic rst,
    input logic qreqn,
    input logic qacceptn,
    input logic qdeny,
    input logic qactive,
    input logic pwr_iso_req,
    input logic pwr_ret_req,
    input logic pwr_down_req,
    input logic pwr_down_ack,
    input logic axi_busy
);

  // Q-channel handshake
  a_accept_deny_exclusive :
  assert property (@(posedge clk) disable iff (rst) !(!qacceptn && qdeny));
  a_accept_falls_on_request :
  assert property (@(posedge clk) disable iff (rst) $fell(qacceptn) |-> !qreqn);
  a_accept_rises_on_exit :
  assert property (@(posedge clk) disable iff (rst) $rose(qacceptn) |-> qreqn);
  a_deny_rises_on_request :
  assert property (@(posedge clk) disable iff (rst) $rose(qdeny) |-> !qreqn);
  a_deny_falls_on_exit :
  assert property (@(posedge clk) disable iff (rst) $fell(qdeny) |-> qreqn);
  a_request_held :
  assert property (@(posedge clk) disable iff (rst) $rose(qreqn) |-> $past(!qacceptn || qdeny));

  // power switch order: isolation, retention, power-off, and back in reverse
  a_iso_after_accept :
  assert property (@(posedge clk) disable iff (rst) $rose(pwr_iso_req) |-> !qacceptn);
  a_ret_needs_iso :
  assert property (@(posedge clk) disable iff (rst) pwr_ret_req |-> pwr_iso_req);
  a_down_needs_ret :
  assert property (@(posedge clk) disable iff (rst) pwr_down_req |-> pwr_ret_req && pwr_iso_req);
  a_ret_drops_after_power :
  assert property (@(posedge clk) disable iff (rst) $fell(pwr_ret_req) |-> !pwr_down_ack && !pwr_down_req);
  a_iso_drops_after_power :
  assert property (@(posedge clk) disable iff (rst) $fell(pwr_iso_req) |-> !pwr_down_ack);
  a_accept_rises_after_iso :
  assert property (@(posedge clk) disable iff (rst) $rose(qacceptn) |-> !pwr_iso_req && !pwr_down_ack);
  a_powered_only_accepted :
  assert property (@(posedge clk) disable iff (rst) pwr_iso_req |-> !qacceptn);

  // a quiesced cluster has no memory traffic
  a_quiesced_no_axi :
  assert property (@(posedge clk) disable iff (rst) !qacceptn |-> !axi_busy);

  c_accept :
  cover property (@(posedge clk) disable iff (rst) $fell(qacceptn));
  c_deny :
  cover property (@(posedge clk) disable iff (rst) $rose(qdeny));
  c_power_off :
  cover property (@(posedge clk) disable iff (rst) $rose(pwr_down_ack));

endmodule
