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

  // Nothing is accepted in reset, and nothing is offered once a clock edge of
  // the reset has been seen. At the top level the first edges of rst can be
  // gated off, so the check waits for a reset edge and does not trust the
  // initial value of $past.
  bit reset_seen = 1'b0;

  always @(posedge clk) if (rst) reset_seen <= 1'b1;

  assert property (@(posedge clk) rst |-> !s_fetch_rsp_ready && s_done_ready == 9'd0);
  assert property (@(posedge clk) reset_seen && $past(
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
    parameter int DEPTH  = 64,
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
    parameter int WINDOW_DEPTH = 64,
    parameter logic [8:0] UNITS_PRESENT = 9'h1ff
) (
    input logic                      clk,
    input logic                      rst,
    input logic [               8:0] queue_push,
    input logic [  WINDOW_DEPTH-1:0] slot_pair,
    input logic [WINDOW_DEPTH*6-1:0] slot_partner,
    input logic [WINDOW_DEPTH*4-1:0] slot_unit,
    input logic [               8:0] head_valid,
    input logic [               5:0] head             [9],
    input logic [               5:0] head_partner     [9],
    input logic [               3:0] head_partner_unit[9],
    input logic [  WINDOW_DEPTH-1:0] slot_ready,
    input logic [WINDOW_DEPTH*2-1:0] slot_ring,
    input logic [               3:0] ring_block,
    input logic                      ram_a_write,
    input logic [               5:0] ram_a_slot,
    input logic                      ram_b_write,
    input logic [               5:0] ram_b_slot,
    input logic                      mark_valid,
    input logic [               5:0] mark_slot,
    input logic                      mark_pair_valid,
    input logic [               5:0] mark_pair_slot,
    input logic [               1:0] poison_valid,
    input logic [              11:0] poison_slot,
    input logic [               8:0] m_issue_valid,
    input logic [               8:0] m_issue_ready,
    input logic [              53:0] m_issue_slot,
    input logic [  WINDOW_DEPTH-1:0] slot_producer,
    input logic [               8:0] unit_clock_ready,
    input logic [               8:0] chain_out_room,
    input logic [               8:0] chain_in_room,
    input logic [               8:0] queued,
    input logic [               8:0] half,
    input logic [               3:0] partner_of       [9],
    input logic [              53:0] queue_push_slot,
    input logic [  WINDOW_DEPTH-1:0] queue_pop,
    input logic [  WINDOW_DEPTH-1:0] slot_finished,
    input logic [              15:0] poison_status,
    input logic                      done_valid,
    input logic [               5:0] done_slot,
    input logic [               7:0] done_status,
    input logic [               8:0] s_done_valid,
    input logic [               8:0] s_done_ready,
    input logic [              53:0] s_done_slot,
    input logic [              71:0] s_done_status,
    input logic [            2303:0] m_issue_instr,
    input logic [               8:0] m_issue_chain_in,
    input logic [               8:0] m_issue_chain_out,
    input logic [             255:0] ram_a_instr,
    input logic [             255:0] ram_b_instr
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

  // slots chosen, poisoned and sent since they entered
  localparam int W = WINDOW_DEPTH;
  logic [W-1:0] marked;
  logic [W-1:0] poisoned;
  logic [W-1:0] sent;
  logic [W-1:0] send_now;
  bit reset_seen = 1'b0;

  wire [W-1:0] entry_bit = (ram_a_write ? W'(1) << ram_a_slot : '0)
      | (ram_b_write ? W'(1) << ram_b_slot : '0);
  wire [W-1:0] mark_bit = (mark_valid ? W'(1) << mark_slot : '0)
      | (mark_pair_valid ? W'(1) << mark_pair_slot : '0);
  wire [W-1:0] poison_bit = (poison_valid[0] ? W'(1) << poison_slot[5:0] : '0)
      | (poison_valid[1] ? W'(1) << poison_slot[11:6] : '0);

  always_comb begin
    send_now = '0;
    for (int u = 0; u < 9; u++) begin
      if (m_issue_valid[u] && m_issue_ready[u]) send_now |= W'(1) << m_issue_slot[u*6+:6];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
      marked <= '0;
      poisoned <= '0;
      sent <= '0;
    end else begin
      marked <= (marked | mark_bit) & ~entry_bit;
      poisoned <= (poisoned | poison_bit) & ~entry_bit;
      sent <= (sent | send_now) & ~entry_bit;
    end
  end

  // a choice is a ready slot of an unblocked ring, and a pair is chosen whole
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      mark_valid |-> slot_ready[mark_slot] && !ring_block[slot_ring[mark_slot*2+:2]])
  else $error("dbf_cp_issue %m: slot %0d chosen while not ready", mark_slot);
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      mark_valid |-> mark_pair_valid == slot_pair[mark_slot]
      && (!mark_pair_valid || (mark_pair_slot == slot_partner[mark_slot*6+:6]
      && slot_ready[mark_pair_slot])))
  else $error("dbf_cp_issue %m: pair of slot %0d chosen apart", mark_slot);

  // each slot goes to its unit once, after its choice, never after poison,
  // and a pair's halves go together
  for (genvar u = 0; u < 9; u++) begin : g_send
    wire [5:0] slot = m_issue_slot[u*6+:6];

    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_issue_valid[u] && m_issue_ready[u] |-> marked[slot] && !sent[slot] && !poisoned[slot])
    else $error("dbf_cp_issue %m: slot %0d sent to unit %0d twice or unchosen", slot, u);
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_issue_valid[u] && m_issue_ready[u] && slot_pair[slot]
        |-> send_now[slot_partner[slot*6+:6]])
    else $error("dbf_cp_issue %m: slot %0d sent without its pair partner", slot);
  end

  // slots in the unit queues, and the instruction and report of each slot
  logic [W-1:0] queued_slots;
  logic [W-1:0] push_bit;
  logic [W-1:0] reported;
  logic [255:0] instr_copy[W];
  logic taken_valid;
  logic [5:0] taken_slot;
  logic [7:0] taken_status;

  always_comb begin
    push_bit = '0;
    for (int u = 0; u < 9; u++) begin
      if (queue_push[u]) push_bit |= W'(1) << queue_push_slot[u*6+:6];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      queued_slots <= '0;
      reported <= '0;
      taken_valid <= 1'b0;
    end else begin
      queued_slots <= (queued_slots & ~queue_pop) | push_bit;
      reported <= (reported | (done_valid ? W'(1) << done_slot : '0)) & ~entry_bit;
      taken_valid <= |(s_done_valid & s_done_ready);
    end
    for (int u = 0; u < 9; u++) begin
      if (s_done_valid[u] && s_done_ready[u]) begin
        taken_slot   <= s_done_slot[u*6+:6];
        taken_status <= s_done_status[u*8+:8];
      end
    end
    if (ram_a_write) instr_copy[ram_a_slot] <= ram_a_instr;
    if (ram_b_write) instr_copy[ram_b_slot] <= ram_b_instr;
  end

  // choices come from the queues, and pops only take what is chosen or finished
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      mark_valid |-> queued_slots[mark_slot]
      && (!mark_pair_valid || (slot_producer[mark_slot] && queued_slots[mark_pair_slot])))
  else $error("dbf_cp_issue %m: slot %0d chosen outside its queue", mark_slot);
  for (genvar t = 0; t < W; t++) begin : g_pop
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        queue_pop[t] |-> queued_slots[t] && (mark_bit[t] || slot_finished[t]))
    else $error("dbf_cp_issue %m: slot %0d popped unchosen and unfinished", t);
    assert property (@(posedge clk) disable iff (rst || !reset_seen) mark_bit[t] |-> queue_pop[t])
    else $error("dbf_cp_issue %m: slot %0d chosen but kept", t);
  end

  // poison falls on a chosen slot before it is sent, and on both halves
  wire [5:0] poison_first = poison_slot[5:0];
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      poison_valid[0] |-> marked[poison_first] && !sent[poison_first]
      && poison_valid[1] == slot_pair[poison_first]
      && (!poison_valid[1] || poison_slot[11:6] == slot_partner[poison_first*6+:6])
      && (poison_status[7:0] ==
  `DBF_ST_POISONED
  || (poison_valid[1] && poison_status[7:0] == `DBF_ST_CHAIN_PARTNER)) &&
      (!poison_valid[1] || poison_status[15:8] ==
  `DBF_ST_POISONED
  || (poison_status[15:8] == `DBF_ST_CHAIN_PARTNER && poison_status[7:0] == `DBF_ST_POISONED)))
  else $error("dbf_cp_issue %m: poison of slot %0d out of turn", poison_first);
  assert property (@(posedge clk) disable iff (rst || !reset_seen) poison_valid[1] |-> poison_valid[0])
  else $error("dbf_cp_issue %m: poison of a consumer alone");

  // each report taken from a unit is passed on once, as it came
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      done_valid == taken_valid
      && (!done_valid || (done_slot == taken_slot && done_status == taken_status)))
  else $error("dbf_cp_issue %m: unit report changed or lost");
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      done_valid |-> sent[done_slot] && !reported[done_slot])
  else $error("dbf_cp_issue %m: report of slot %0d not sent or repeated", done_slot);

  // a unit gets its slots in the order they entered its queue
  longint unsigned push_count;
  longint unsigned ticket[W];

  always_ff @(posedge clk) begin
    if (rst) push_count <= 0;
    else if (queue_push != 9'd0) push_count <= push_count + 1;
    for (int t = 0; t < W; t++) begin
      if (push_bit[t]) ticket[t] <= push_count;
    end
  end

  function automatic logic older_waiting(input int u, input int slot);
    for (int t = 0; t < W; t++) begin
      if (t != slot && int'(slot_unit[t*4+:4]) == u && ticket[t] < ticket[slot]
          && (queued_slots[t] || (marked[t] && !sent[t] && !poisoned[t]))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // a slot goes to its own unit with its own instruction and chain flags
  for (genvar u = 1; u < 9; u++) begin : g_own
    wire [5:0] slot = m_issue_slot[u*6+:6];

    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_issue_valid[u] && m_issue_ready[u] |-> !older_waiting(
        u, int'(slot)
    ))
    else $error("dbf_cp_issue %m: unit %0d got slot %0d ahead of an older one", u, slot);

    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_issue_valid[u] && m_issue_ready[u] |-> slot_unit[slot*4+:4] == 4'(u)
        && m_issue_instr[u*256+:256] == instr_copy[slot]
        && m_issue_chain_out[u] == (slot_pair[slot] && slot_producer[slot])
        && m_issue_chain_in[u] == (slot_pair[slot] && !slot_producer[slot]))
    else $error("dbf_cp_issue %m: unit %0d got slot %0d with another slot's fields", u, slot);
  end

  // A queue head with clear hazards is chosen after at most PRESENT + 2
  // cycles, and a chosen slot reaches its unit at most 3 cycles after its
  // choice is registered, while the units it needs stay ready. A unit is
  // ready when its clock runs, it takes an issue and the pair half at the
  // head of its issue queue, if any, may go too. A unit report waits at most
  // PRESENT - 1 cycles.
  localparam int PRESENT = $countones(UNITS_PRESENT[8:1]);
  localparam int CHOOSE_LIMIT = PRESENT + 2;
  localparam int SEND_LIMIT = 3;
  localparam int REPORT_LIMIT = PRESENT - 1;

  logic [8:0] unit_go;
  logic [8:0] head_may_go;
  logic [8:0][4:0] choose_wait;
  logic [W-1:0][2:0] send_wait;
  logic [8:0][3:0] report_wait;

  always_comb begin
    for (int u = 0; u < 9; u++) begin
      unit_go[u] = unit_clock_ready[u] && m_issue_ready[u]
          && (!queued[u] || !half[u] || m_issue_ready[partner_of[u]]);
    end
    for (int u = 0; u < 9; u++) begin
      head_may_go[u] = head_valid[u] && slot_ready[head[u]]
          && !ring_block[slot_ring[head[u]*2+:2]] && unit_go[u];
      if (slot_pair[head[u]]) begin
        head_may_go[u] = head_may_go[u] && slot_producer[head[u]]
            && head_valid[head_partner_unit[u]] && head[head_partner_unit[u]] == head_partner[u]
            && slot_ready[head_partner[u]] && unit_go[head_partner_unit[u]]
            && chain_out_room[u] && chain_in_room[head_partner_unit[u]];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int u = 0; u < 9; u++) begin
      if (rst || !head_may_go[u] || (mark_valid && mark_slot == head[u])) choose_wait[u] <= '0;
      else if (choose_wait[u] != '1) choose_wait[u] <= choose_wait[u] + 1'b1;
    end
    for (int t = 0; t < W; t++) begin
      if (rst || !marked[t] || sent[t] || poisoned[t] || poison_bit[t] || send_now[t]
          || !unit_go[slot_unit[t*4+:4]]
          || (slot_pair[t] && !unit_go[slot_unit[slot_partner[t*6+:6]*4+:4]])) begin
        send_wait[t] <= '0;
      end else if (send_wait[t] != '1) send_wait[t] <= send_wait[t] + 1'b1;
    end
    for (int u = 0; u < 9; u++) begin
      if (rst || !s_done_valid[u] || s_done_ready[u]) report_wait[u] <= '0;
      else if (report_wait[u] != '1) report_wait[u] <= report_wait[u] + 1'b1;
    end
  end

  for (genvar u = 1; u < 9; u++) begin : g_choose
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        choose_wait[u] <= 5'(CHOOSE_LIMIT))
    else $error("dbf_cp_issue %m: unit %0d head waited %0d cycles to be chosen", u, choose_wait[u]);
  end

  for (genvar u = 1; u < 9; u++) begin : g_report
    if (UNITS_PRESENT[u]) begin : g_present
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          report_wait[u] <= 4'(REPORT_LIMIT))
      else $error("dbf_cp_issue %m: unit %0d report waited %0d cycles", u, report_wait[u]);
    end
  end

  for (genvar t = 0; t < W; t++) begin : g_wait
    assert property (@(posedge clk) disable iff (rst || !reset_seen) send_wait[t] <= 3'(SEND_LIMIT))
    else $error("dbf_cp_issue %m: slot %0d waited %0d cycles to be sent", t, send_wait[t]);
  end

endmodule

bind dbf_cp_issue dbf_cp_issue_sva #(
    .WINDOW_DEPTH (WINDOW_DEPTH),
    .UNITS_PRESENT(UNITS_PRESENT)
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
    .head_partner_unit(head_partner_unit),
    .slot_ready(slot_ready),
    .slot_ring(slot_ring),
    .ring_block(ring_block),
    .ram_a_write(ram_a_write),
    .ram_a_slot(ram_a_slot),
    .ram_b_write(ram_b_write),
    .ram_b_slot(ram_b_slot),
    .mark_valid(mark_valid),
    .mark_slot(mark_slot),
    .mark_pair_valid(mark_pair_valid),
    .mark_pair_slot(mark_pair_slot),
    .poison_valid(poison_valid),
    .poison_slot(poison_slot),
    .m_issue_valid(m_issue_valid),
    .m_issue_ready(m_issue_ready),
    .m_issue_slot(m_issue_slot),
    .slot_producer(slot_producer),
    .unit_clock_ready(unit_clock_ready),
    .chain_out_room(chain_out_room),
    .chain_in_room(chain_in_room),
    .queued(queued),
    .half(half),
    .partner_of(partner_of),
    .queue_push_slot(queue_push_slot),
    .queue_pop(queue_pop),
    .slot_finished(slot_finished),
    .poison_status(poison_status),
    .done_valid(done_valid),
    .done_slot(done_slot),
    .done_status(done_status),
    .s_done_valid(s_done_valid),
    .s_done_ready(s_done_ready),
    .s_done_slot(s_done_slot),
    .s_done_status(s_done_status),
    .m_issue_instr(m_issue_instr),
    .m_issue_chain_in(m_issue_chain_in),
    .m_issue_chain_out(m_issue_chain_out),
    .ram_a_instr(ram_a_instr),
    .ram_b_instr(ram_b_instr)
);

module dbf_cp_window_sva #(
    parameter int WINDOW_DEPTH = 64,
    parameter int RANGE_W = 11
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      ram_a_write,
    input logic [               5:0] ram_a_slot,
    input logic                      ram_b_write,
    input logic [               5:0] ram_b_slot,
    input logic                      ent_pair,
    input logic [               1:0] ent_ring,
    input logic [               7:0] ent_a_status,
    input logic [               7:0] ent_b_status,
    input logic                      ent_a_fence,
    input logic                      ent_a_modload,
    input logic [    10*RANGE_W-1:0] ent_a_ranges,
    input logic [    10*RANGE_W-1:0] ent_b_ranges,
    input logic [              31:0] ent_a_seq,
    input logic [              31:0] ent_b_seq,
    input logic [               3:0] ring_halted,
    input logic                      halt_valid,
    input logic [               1:0] halt_ring,
    input logic                      rec_valid,
    input logic [              31:0] rec_seq,
    input logic [               5:0] leave_slot,
    input logic                      mark_valid,
    input logic [               5:0] mark_slot,
    input logic                      mark_pair_valid,
    input logic [               5:0] mark_pair_slot,
    input logic                      done_valid,
    input logic [               5:0] done_slot,
    input logic [               1:0] poison_valid,
    input logic [              11:0] poison_slot,
    input logic [               6:0] window_count,
    input logic [  WINDOW_DEPTH-1:0] slot_finished,
    input logic [  WINDOW_DEPTH-1:0] slot_pair,
    input logic [WINDOW_DEPTH*6-1:0] slot_partner,
    input logic [  WINDOW_DEPTH-1:0] queued,
    input logic [               1:0] cpl_room,
    input logic [               8:0] queue_push,
    input logic [              53:0] queue_push_slot,
    input logic [              89:0] queue_push_partner,
    input logic [               3:0] ent_a_unit,
    input logic [               3:0] ent_b_unit
);

  localparam int W = WINDOW_DEPTH;
  localparam int RANGES_W = 10 * RANGE_W;

  // shadow window
  logic [W-1:0] sh_valid;
  logic [W-1:0] sh_run;
  logic [W-1:0] sh_wait_all;
  logic [W-1:0] sh_barrier;
  logic [W-1:0] sh_pair;
  logic [W-1:0] sh_marked;
  logic [W-1:0] sh_done;
  logic [W-1:0] sh_poisoned;
  logic [W-1:0] sh_cancelled;
  logic [W-1:0] sh_older[W];
  logic [5:0] sh_partner[W];
  logic [1:0] sh_ring[W];
  logic [31:0] sh_seq[W];
  logic [RANGES_W-1:0] sh_ranges[W];
  bit reset_seen = 1'b0;

  function automatic logic overlap(
      input logic [RANGE_W-1:0] a_start, input logic [RANGE_W-1:0] a_end,
      input logic [RANGE_W-1:0] b_start, input logic [RANGE_W-1:0] b_end);
    return (a_start < b_end) && (b_start < a_end);
  endfunction

  // ranges are SRC0 to SRC2 then DST0 and DST1
  function automatic logic conflict(input logic [RANGES_W-1:0] younger,
                                    input logic [RANGES_W-1:0] older);
    logic hit = 1'b0;
    for (int m = 0; m < 5; m++) begin
      for (int n = 0; n < 5; n++) begin
        if ((m >= 3 || n >= 3) && overlap(
                younger[2*m*RANGE_W+:RANGE_W],
                younger[(2*m+1)*RANGE_W+:RANGE_W],
                older[2*n*RANGE_W+:RANGE_W],
                older[(2*n+1)*RANGE_W+:RANGE_W]
            )) begin
          hit = 1'b1;
        end
      end
    end
    return hit;
  endfunction

  // slots the chosen one must wait for
  function automatic logic blocked(input int s);
    logic hit = 1'b0;
    for (int t = 0; t < W; t++) begin
      if (sh_valid[t] && sh_older[s][t] && !(sh_pair[s] && int'(sh_partner[s]) == t)
          && (sh_barrier[t] || sh_wait_all[s]
              || (sh_run[t] && conflict(
              sh_ranges[s], sh_ranges[t]
          )))) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  wire entry_cancel = ring_halted[ent_ring] || (halt_valid && halt_ring == ent_ring);
  wire a_runs = !entry_cancel && ent_a_status == 8'h00 && (!ent_pair || ent_b_status == 8'h00);
  wire [W-1:0] a_bit = ram_a_write ? W'(1) << ram_a_slot : '0;
  wire [W-1:0] b_bit = ram_b_write ? W'(1) << ram_b_slot : '0;
  wire [W-1:0] entry_bit = a_bit | b_bit;
  wire [W-1:0] leave_bit = rec_valid ? W'(1) << leave_slot : '0;
  wire [W-1:0] mark_bit = (mark_valid ? W'(1) << mark_slot : '0)
      | (mark_pair_valid ? W'(1) << mark_pair_slot : '0);
  wire [W-1:0] poison_bit = (poison_valid[0] ? W'(1) << poison_slot[5:0] : '0)
      | (poison_valid[1] ? W'(1) << poison_slot[11:6] : '0);
  wire [W-1:0] done_bit = done_valid ? W'(1) << done_slot : '0;
  logic [W-1:0] cancel_bit;

  always_comb begin
    for (int t = 0; t < W; t++) begin
      cancel_bit[t] = halt_valid && sh_valid[t] && !sh_marked[t] && sh_ring[t] == halt_ring
          && sh_older[t][leave_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
      sh_valid <= '0;
      sh_marked <= '0;
      sh_done <= '0;
      sh_poisoned <= '0;
      sh_cancelled <= '0;
    end else begin
      sh_valid <= (sh_valid & ~leave_bit) | entry_bit;
      sh_marked <= (sh_marked | mark_bit) & ~entry_bit & ~leave_bit;
      sh_done <= (sh_done | done_bit) & ~entry_bit & ~leave_bit;
      sh_poisoned <= (sh_poisoned | poison_bit) & ~entry_bit & ~leave_bit;
      sh_cancelled <= (sh_cancelled | cancel_bit) & ~entry_bit & ~leave_bit;
    end
    for (int t = 0; t < W; t++) begin
      sh_older[t] <= sh_older[t] & ~leave_bit;
      if (rec_valid && sh_pair[leave_slot] && int'(sh_partner[leave_slot]) == t) sh_pair[t] <= 1'b0;
      if (a_bit[t]) begin
        sh_older[t] <= sh_valid & ~leave_bit;
        sh_run[t] <= a_runs;
        sh_wait_all[t] <= ent_a_fence || ent_a_modload;
        sh_barrier[t] <= a_runs && (ent_a_fence || ent_a_modload);
        sh_pair[t] <= ent_pair;
        sh_partner[t] <= ram_b_slot;
        sh_ring[t] <= ent_ring;
        sh_seq[t] <= ent_a_seq;
        sh_ranges[t] <= ent_a_ranges;
      end
      if (b_bit[t]) begin
        sh_older[t] <= (sh_valid & ~leave_bit) | a_bit;
        sh_run[t] <= a_runs;
        sh_wait_all[t] <= 1'b0;
        sh_barrier[t] <= 1'b0;
        sh_pair[t] <= 1'b1;
        sh_partner[t] <= ram_a_slot;
        sh_ring[t] <= ent_ring;
        sh_seq[t] <= ent_b_seq;
        sh_ranges[t] <= ent_b_ranges;
      end
    end
  end

  // entry only into free slots
  assert property (@(posedge clk) disable iff (rst || !reset_seen) window_count == 7'($countones(
      sh_valid
  )))
  else $error("dbf_cp_window %m: window count differs from the slots held");
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      ram_a_write |-> !sh_valid[ram_a_slot])
  else $error("dbf_cp_window %m: entry into a held slot %0d", ram_a_slot);
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      ram_b_write |-> ram_a_write && ram_b_slot != ram_a_slot && !sh_valid[ram_b_slot])
  else $error("dbf_cp_window %m: pair entry into a held slot %0d", ram_b_slot);

  // leave once, finished, with the record of that slot
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      rec_valid |-> sh_valid[leave_slot] && rec_seq == sh_seq[leave_slot])
  else $error("dbf_cp_window %m: record of slot %0d left twice or with another SEQ", leave_slot);
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      rec_valid |-> !sh_marked[leave_slot] || sh_done[leave_slot] || sh_poisoned[leave_slot])
  else $error("dbf_cp_window %m: slot %0d left before its unit reported", leave_slot);

  // a chosen slot runs, is chosen once, is not cancelled and waits for no older slot
  for (genvar h = 0; h < 2; h++) begin : g_mark
    wire chosen = (h == 0) ? mark_valid : mark_pair_valid;
    wire [5:0] slot = (h == 0) ? mark_slot : mark_pair_slot;

    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        chosen |-> sh_valid[slot] && sh_run[slot] && !sh_marked[slot])
    else $error("dbf_cp_window %m: slot %0d chosen twice or without running", slot);
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        chosen |-> !sh_cancelled[slot] && !cancel_bit[slot])
    else $error("dbf_cp_window %m: cancelled slot %0d chosen", slot);
    assert property (@(posedge clk) disable iff (rst || !reset_seen) chosen |-> !blocked(slot))
    else $error("dbf_cp_window %m: slot %0d chosen before an older conflicting slot left", slot);
  end

  // a slot that may leave does so within W + 1 cycles while the completion
  // queue has room for two records
  for (genvar s = 0; s < W; s++) begin : g_leave
    wire may_leave = sh_valid[s] && slot_finished[s] && !queued[s]
        && (!slot_pair[s] || slot_finished[slot_partner[s*6+:6]]);
    int leave_wait;

    always_ff @(posedge clk) begin
      if (rst || !may_leave || cpl_room != 2'd2 || leave_bit[s]) leave_wait <= 0;
      else leave_wait <= leave_wait + 1;
    end

    assert property (@(posedge clk) disable iff (rst || !reset_seen) leave_wait <= W + 1)
    else $error("dbf_cp_window %m: slot %0d waits %0d cycles to leave", s, leave_wait);
  end

  // each running slot goes to the queue of its own unit with its partner,
  // and a finish holds until the slot leaves
  logic [W-1:0] finished_held;

  always_ff @(posedge clk) finished_held <= slot_finished & sh_valid & ~leave_bit;

  for (genvar u = 1; u < 9; u++) begin : g_push
    a_push_own_unit :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        queue_push[u] |-> (ram_b_write && ent_b_unit == 4'(u))
        ? queue_push_slot[u*6+:6] == ram_b_slot && queue_push_partner[u*10+:10] == {ent_a_unit, ram_a_slot}
        : ram_a_write && ent_a_unit == 4'(u) && queue_push_slot[u*6+:6] == ram_a_slot
        && (!ram_b_write || queue_push_partner[u*10+:10] == {ent_b_unit, ram_b_slot}))
    else $error("dbf_cp_window %m: unit %0d queue got a slot of another unit", u);
  end
  a_no_push_cp :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !queue_push[0])
  else $error("dbf_cp_window %m: push to the command processor queue");
  a_finish_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      (finished_held & sh_valid & ~slot_finished) == '0)
  else $error("dbf_cp_window %m: a finished slot lost its finish");


endmodule

bind dbf_cp_window dbf_cp_window_sva #(
    .WINDOW_DEPTH(WINDOW_DEPTH),
    .RANGE_W     (RANGE_W)
) u_window_sva (
    .clk               (clk),
    .rst               (rst),
    .ram_a_write       (ram_a_write),
    .ram_a_slot        (ram_a_slot),
    .ram_b_write       (ram_b_write),
    .ram_b_slot        (ram_b_slot),
    .ent_pair          (ent_pair),
    .ent_ring          (ent_ring),
    .ent_a_status      (ent_a_status),
    .ent_b_status      (ent_b_status),
    .ent_a_fence       (ent_a_fence),
    .ent_a_modload     (ent_a_modload),
    .ent_a_ranges      (ent_a_ranges),
    .ent_b_ranges      (ent_b_ranges),
    .ent_a_seq         (ent_a_seq),
    .ent_b_seq         (ent_b_seq),
    .ring_halted       (ring_halted),
    .halt_valid        (halt_valid),
    .halt_ring         (halt_ring),
    .rec_valid         (rec_valid),
    .rec_seq           (rec_seq),
    .leave_slot        (leave_slot_reg),
    .mark_valid        (mark_valid),
    .mark_slot         (mark_slot),
    .mark_pair_valid   (mark_pair_valid),
    .mark_pair_slot    (mark_pair_slot),
    .done_valid        (done_valid),
    .done_slot         (done_slot),
    .poison_valid      (poison_valid),
    .poison_slot       (poison_slot),
    .window_count      (window_count),
    .slot_finished     (slot_finished),
    .slot_pair         (slot_pair),
    .slot_partner      (slot_partner),
    .queued            (queued_reg),
    .cpl_room          (cpl_room),
    .queue_push        (queue_push),
    .queue_push_slot   (queue_push_slot),
    .queue_push_partner(queue_push_partner),
    .ent_a_unit        (ent_a_unit),
    .ent_b_unit        (ent_b_unit)
);
