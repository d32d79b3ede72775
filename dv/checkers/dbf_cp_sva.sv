module dbf_cp_sva #(
    parameter int WINDOW_DEPTH = 64,
    parameter logic [8:0] UNITS_PRESENT = 9'h1ff
) (
    input logic          clk,
    input logic          rst,
    input logic          m_fetch_req_valid,
    input logic          m_fetch_req_ready,
    input logic [  63:0] m_fetch_req_addr,
    input logic [   3:0] m_fetch_req_beats,
    input logic          s_fetch_rsp_ready,
    input logic          m_cpl_req_valid,
    input logic          m_cpl_req_ready,
    input logic [  63:0] m_cpl_req_addr,
    input logic [ 127:0] m_cpl_req_data,
    input logic [   8:0] m_issue_valid,
    input logic [   8:0] m_issue_ready,
    input logic [2303:0] m_issue_instr,
    input logic [  53:0] m_issue_slot,
    input logic [   8:0] m_issue_chain_in,
    input logic [   8:0] m_issue_chain_out,
    input logic [   8:0] s_done_valid,
    input logic [   8:0] s_done_ready,
    input logic          chain_route_valid,
    input logic [   3:0] chain_route_producer,
    input logic [   3:0] chain_route_consumer,
    input logic [   6:0] window_count,
    input logic          cp_idle
);

  // request handshakes
  assert property (@(posedge clk) disable iff (rst)
      m_fetch_req_valid && !m_fetch_req_ready |=> m_fetch_req_valid
      && $stable(
      m_fetch_req_addr
  ) && $stable(
      m_fetch_req_beats
  ));
  assert property (@(posedge clk) disable iff (rst)
      m_fetch_req_valid |-> m_fetch_req_beats >= 4'd1 && m_fetch_req_beats <= 4'd8);
  assert property (@(posedge clk) disable iff (rst)
      m_cpl_req_valid && !m_cpl_req_ready |=> m_cpl_req_valid
      && $stable(
      m_cpl_req_addr
  ) && $stable(
      m_cpl_req_data
  ));

  // issue ports; a pair half may withdraw its offer until the other half's unit is ready
  for (genvar u = 0; u < 9; u++) begin : g_unit
    assert property (@(posedge clk) disable iff (rst)
        m_issue_valid[u] && !m_issue_ready[u] && !m_issue_chain_in[u] && !m_issue_chain_out[u]
        |=> m_issue_valid[u] && $stable(
        m_issue_instr[u*256+:256]
    ) && $stable(
        m_issue_slot[u*6+:6]
    ));
    assert property (@(posedge clk) disable iff (rst) m_issue_valid[u] |-> UNITS_PRESENT[u]);
    assert property (@(posedge clk) disable iff (rst)
        m_issue_valid[u] |-> !(m_issue_chain_in[u] && m_issue_chain_out[u]));
  end

  // a producer and its consumer transfer in the same cycle
  assert property (@(posedge clk) disable iff (rst)
      (|(m_issue_valid & m_issue_ready & m_issue_chain_out))
      == (|(m_issue_valid & m_issue_ready & m_issue_chain_in)));

  // done ports take at most one report a cycle
  assert property (@(posedge clk) disable iff (rst) $onehot0(s_done_ready));
  assert property (@(posedge clk) disable iff (rst) (s_done_ready & ~s_done_valid) == 9'd0);

  // chain routes join two present units
  assert property (@(posedge clk) disable iff (rst)
      chain_route_valid |-> UNITS_PRESENT[chain_route_producer]
      && UNITS_PRESENT[chain_route_consumer] && chain_route_producer != chain_route_consumer);

  // occupancy
  assert property (@(posedge clk) disable iff (rst) window_count <= 7'(WINDOW_DEPTH));
  assert property (@(posedge clk) disable iff (rst) cp_idle |-> window_count == 7'd0);

  // nothing is accepted in reset, and nothing is offered once reset has been seen
  assert property (@(posedge clk) rst |-> !s_fetch_rsp_ready && s_done_ready == 9'd0);
  assert property (@(posedge clk) $past(
      rst
  ) && rst |-> !m_fetch_req_valid && !m_cpl_req_valid && m_issue_valid == 9'd0);

endmodule

bind dbf_cp dbf_cp_sva #(
    .WINDOW_DEPTH (WINDOW_DEPTH),
    .UNITS_PRESENT(UNITS_PRESENT)
) u_cp_sva (
    .clk(clk),
    .rst(rst),
    .m_fetch_req_valid(m_fetch_req_valid),
    .m_fetch_req_ready(m_fetch_req_ready),
    .m_fetch_req_addr(m_fetch_req_addr),
    .m_fetch_req_beats(m_fetch_req_beats),
    .s_fetch_rsp_ready(s_fetch_rsp_ready),
    .m_cpl_req_valid(m_cpl_req_valid),
    .m_cpl_req_ready(m_cpl_req_ready),
    .m_cpl_req_addr(m_cpl_req_addr),
    .m_cpl_req_data(m_cpl_req_data),
    .m_issue_valid(m_issue_valid),
    .m_issue_ready(m_issue_ready),
    .m_issue_instr(m_issue_instr),
    .m_issue_slot(m_issue_slot),
    .m_issue_chain_in(m_issue_chain_in),
    .m_issue_chain_out(m_issue_chain_out),
    .s_done_valid(s_done_valid),
    .s_done_ready(s_done_ready),
    .chain_route_valid(chain_route_valid),
    .chain_route_producer(chain_route_producer),
    .chain_route_consumer(chain_route_consumer),
    .window_count(window_count),
    .cp_idle(cp_idle)
);

module dbf_cp_queue_sva #(
    parameter int DEPTH = 64,
    parameter int SLOT_W = 6
) (
    input logic              clk,
    input logic              rst,
    input logic              push,
    input logic [SLOT_W-1:0] push_slot,
    input logic              head_valid,
    input logic [SLOT_W-1:0] head_slot,
    input logic              pop
);

  // reference queue
  logic [SLOT_W-1:0] shadow[$];
  bit reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) begin
      shadow.delete();
      reset_seen <= 1'b1;
    end else begin
      if (pop && shadow.size() != 0) begin
        void'(shadow.pop_front());
      end
      if (push) begin
        shadow.push_back(push_slot);
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst || !reset_seen) pop |-> head_valid)
  else $error("dbf_cp_queue %m: pop of an empty queue");
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      head_valid == (shadow.size() != 0))
  else $error("dbf_cp_queue %m: head valid differs from the slots held");
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      head_valid |-> head_slot == shadow[0])
  else $error("dbf_cp_queue %m: slot lost, repeated or out of order");
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      shadow.size() + int'(push) - int'(pop) <= DEPTH)
  else $error("dbf_cp_queue %m: more slots than the window holds");

endmodule

bind dbf_cp_queue dbf_cp_queue_sva #(
    .DEPTH (DEPTH),
    .SLOT_W(SLOT_W)
) u_queue_sva (
    .clk(clk),
    .rst(rst),
    .push(push),
    .push_slot(push_slot),
    .head_valid(head_valid),
    .head_slot(head_slot),
    .pop(pop)
);

module dbf_cp_issue_sva #(
    parameter int WINDOW_DEPTH = 64
) (
    input logic                      clk,
    input logic                      rst,
    input logic [               8:0] queue_push,
    input logic [  WINDOW_DEPTH-1:0] slot_pair,
    input logic [WINDOW_DEPTH*6-1:0] slot_partner,
    input logic [WINDOW_DEPTH*4-1:0] slot_unit,
    input logic [               8:0] head_valid,
    input logic [               5:0] head              [9],
    input logic [               5:0] head_partner      [9],
    input logic [               3:0] head_partner_unit [9]
);

  // only the two halves of a pair are pushed in one cycle
  assert property (@(posedge clk) disable iff (rst) $countones(queue_push) <= 2)
  else $error("dbf_cp_issue %m: more than two queue pushes in a cycle");

  // the partner taken from the pushes is the one the window holds
  for (genvar u = 1; u < 9; u++) begin : g_unit
    assert property (@(posedge clk) disable iff (rst)
        head_valid[u] && slot_pair[head[u]] |->
        slot_partner[head[u]*6+:6] == head_partner[u]
        && slot_unit[head_partner[u]*4+:4] == head_partner_unit[u])
    else $error("dbf_cp_issue %m: unit %0d head has the wrong pair partner", u);
  end

endmodule

bind dbf_cp_issue dbf_cp_issue_sva #(
    .WINDOW_DEPTH(WINDOW_DEPTH)
) u_issue_sva (
    .clk(clk),
    .rst(rst),
    .queue_push(queue_push),
    .slot_pair(slot_pair),
    .slot_partner(slot_partner),
    .slot_unit(slot_unit),
    .head_valid(head_valid),
    .head(head),
    .head_partner(head_partner),
    .head_partner_unit(head_partner_unit)
);
