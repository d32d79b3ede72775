`include "dbf_defs.vh"

module dbf_cp_issue_formal #(
    parameter int WINDOW_DEPTH = 4,
    parameter int RANGE_W = 3,
    parameter logic [8:0] UNITS_PRESENT = 9'b000000111,
    parameter bit CHECK_BOUND = 1
) (
    input logic clk,
    input logic rst,

    input logic                    enter_a,
    input logic [ `DBF_SLOT_W-1:0] enter_a_slot,
    input logic [ `DBF_UNIT_W-1:0] enter_a_unit,
    input logic [`DBF_INSTR_W-1:0] enter_a_instr,
    input logic                    enter_b,
    input logic [ `DBF_SLOT_W-1:0] enter_b_slot,
    input logic [ `DBF_UNIT_W-1:0] enter_b_unit,
    input logic [`DBF_INSTR_W-1:0] enter_b_instr,
    input logic [             1:0] enter_ring,
    input logic                    enter_runs,
    input logic                    leave_valid,
    input logic [ `DBF_SLOT_W-1:0] leave_slot,

    input logic [            WINDOW_DEPTH-1:0] slot_ready,
    input logic [            WINDOW_DEPTH-1:0] slot_finished,
    input logic [            WINDOW_DEPTH-1:0] slot_pair,
    input logic [            WINDOW_DEPTH-1:0] slot_producer,
    input logic [WINDOW_DEPTH*`DBF_SLOT_W-1:0] slot_partner,
    input logic [WINDOW_DEPTH*`DBF_UNIT_W-1:0] slot_unit,
    input logic [          WINDOW_DEPTH*2-1:0] slot_ring,
    input logic [ WINDOW_DEPTH*10*RANGE_W-1:0] slot_ranges,
    input logic [          `DBF_NUM_RINGS-1:0] ring_block,
    input logic [                         9:0] check_hit,

    input logic [              `DBF_NUM_UNITS-1:0] m_issue_ready,
    input logic [              `DBF_NUM_UNITS-1:0] s_done_valid,
    input logic [  `DBF_NUM_UNITS*`DBF_SLOT_W-1:0] s_done_slot,
    input logic [`DBF_NUM_UNITS*`DBF_STATUS_W-1:0] s_done_status,
    input logic [              `DBF_NUM_UNITS-1:0] chain_out_room,
    input logic [              `DBF_NUM_UNITS-1:0] chain_in_room,
    input logic [              `DBF_NUM_UNITS-1:0] unit_clock_ready
);

  localparam int W = WINDOW_DEPTH;
  localparam int U = `DBF_NUM_UNITS;
  localparam int SLOT_W = `DBF_SLOT_W;
  localparam int UNIT_W = `DBF_UNIT_W;
  localparam int STATUS_W = `DBF_STATUS_W;
  localparam int PARTNER_W = SLOT_W + UNIT_W;

  // window side of the issue stage
  logic [U-1:0] queue_push;
  logic [U*SLOT_W-1:0] queue_push_slot;
  logic [U*PARTNER_W-1:0] queue_push_partner;

  always_comb begin
    for (int g = 0; g < U; g++) begin
      queue_push[g] = g != 0 && enter_runs
          && ((enter_a && enter_a_unit == UNIT_W'(g)) || (enter_b && enter_b_unit == UNIT_W'(g)));
      queue_push_slot[g*SLOT_W+:SLOT_W] = (enter_b && enter_b_unit == UNIT_W'(g))
          ? enter_b_slot : enter_a_slot;
      queue_push_partner[g*PARTNER_W+:PARTNER_W] = (enter_b && enter_b_unit == UNIT_W'(g))
          ? {enter_a_unit, enter_a_slot} : {enter_b_unit, enter_b_slot};
    end
  end

  logic [W-1:0] queue_pop;
  logic mark_valid;
  logic [SLOT_W-1:0] mark_slot;
  logic mark_pair_valid;
  logic [SLOT_W-1:0] mark_pair_slot;
  logic [20*RANGE_W-1:0] check_ranges;
  logic [1:0] poison_valid;
  logic [2*SLOT_W-1:0] poison_slot;
  logic [2*STATUS_W-1:0] poison_status;
  logic done_valid;
  logic [SLOT_W-1:0] done_slot;
  logic [STATUS_W-1:0] done_status;
  logic [U-1:0] m_issue_valid;
  logic [U*`DBF_INSTR_W-1:0] m_issue_instr;
  logic [U*SLOT_W-1:0] m_issue_slot;
  logic [U-1:0] m_issue_chain_in;
  logic [U-1:0] m_issue_chain_out;
  logic [U-1:0] s_done_ready;
  logic chain_route_valid;
  logic [UNIT_W-1:0] chain_route_producer;
  logic [UNIT_W-1:0] chain_route_consumer;
  logic [U-1:0] unit_lookahead;
  logic [U-1:0] unit_busy;
  logic issue_idle;

  dbf_cp_issue #(
      .WINDOW_DEPTH (W),
      .RANGE_W      (RANGE_W),
      .UNITS_PRESENT(UNITS_PRESENT)
  ) u_issue (
      .clk                 (clk),
      .rst                 (rst),
      .queue_push          (queue_push),
      .queue_push_slot     (queue_push_slot),
      .queue_push_partner  (queue_push_partner),
      .queue_pop           (queue_pop),
      .ram_a_write         (enter_a),
      .ram_a_slot          (enter_a_slot),
      .ram_a_instr         (enter_a_instr),
      .ram_b_write         (enter_b),
      .ram_b_slot          (enter_b_slot),
      .ram_b_instr         (enter_b_instr),
      .slot_ready          (slot_ready),
      .slot_finished       (slot_finished),
      .slot_pair           (slot_pair),
      .slot_producer       (slot_producer),
      .slot_partner        (slot_partner),
      .slot_unit           (slot_unit),
      .slot_ring           (slot_ring),
      .slot_ranges         (slot_ranges),
      .ring_block          (ring_block),
      .mark_valid          (mark_valid),
      .mark_slot           (mark_slot),
      .mark_pair_valid     (mark_pair_valid),
      .mark_pair_slot      (mark_pair_slot),
      .check_ranges        (check_ranges),
      .check_hit           (check_hit),
      .poison_valid        (poison_valid),
      .poison_slot         (poison_slot),
      .poison_status       (poison_status),
      .done_valid          (done_valid),
      .done_slot           (done_slot),
      .done_status         (done_status),
      .m_issue_valid       (m_issue_valid),
      .m_issue_ready       (m_issue_ready),
      .m_issue_instr       (m_issue_instr),
      .m_issue_slot        (m_issue_slot),
      .m_issue_chain_in    (m_issue_chain_in),
      .m_issue_chain_out   (m_issue_chain_out),
      .s_done_valid        (s_done_valid),
      .s_done_ready        (s_done_ready),
      .s_done_slot         (s_done_slot),
      .s_done_status       (s_done_status),
      .chain_route_valid   (chain_route_valid),
      .chain_route_producer(chain_route_producer),
      .chain_route_consumer(chain_route_consumer),
      .chain_out_room      (chain_out_room),
      .chain_in_room       (chain_in_room),
      .unit_clock_ready    (unit_clock_ready),
      .unit_lookahead      (unit_lookahead),
      .unit_busy           (unit_busy),
      .issue_idle          (issue_idle)
  );

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (rst);

  // shadow of the window slots and of what became of each
  logic [W-1:0] sh_valid;
  logic [W-1:0] sh_run;
  logic [W-1:0] sh_pair;
  logic [W-1:0] sh_producer;
  logic [W-1:0] sh_consumer;
  logic [W-1:0] sh_queued;
  logic [W-1:0] sh_marked;
  logic [W-1:0] sh_poisoned;
  logic [W-1:0] sh_sent;
  logic [W-1:0] sh_done;
  logic [W-1:0] sh_reported;
  logic [W-1:0][SLOT_W-1:0] sh_partner;
  logic [W-1:0][UNIT_W-1:0] sh_unit;
  logic [W-1:0][1:0] sh_ring;
  logic [W-1:0][1:0] sh_tag;
  logic [W-1:0] sh_acc;
  logic [W-1:0][STATUS_W-1:0] sh_status;
  logic [W-1:0][W-1:0] sh_older;

  wire [W-1:0] a_bit = enter_a ? W'(1) << enter_a_slot : '0;
  wire [W-1:0] b_bit = enter_b ? W'(1) << enter_b_slot : '0;
  wire [W-1:0] entry_bit = a_bit | b_bit;
  wire [W-1:0] leave_bit = leave_valid ? W'(1) << leave_slot : '0;
  wire [W-1:0] mark_bit = (mark_valid ? W'(1) << mark_slot : '0)
      | (mark_pair_valid ? W'(1) << mark_pair_slot : '0);
  wire [W-1:0] poison_bit = (poison_valid[0] ? W'(1) << poison_slot[SLOT_W-1:0] : '0)
      | (poison_valid[1] ? W'(1) << poison_slot[2*SLOT_W-1:SLOT_W] : '0);
  wire [W-1:0] report_bit = done_valid ? W'(1) << done_slot : '0;
  logic [W-1:0] push_bit;
  logic [W-1:0] send_bit;
  logic [W-1:0] unit_done_bit;

  always_comb begin
    push_bit = '0;
    send_bit = '0;
    unit_done_bit = '0;
    for (int g = 0; g < U; g++) begin
      if (queue_push[g]) push_bit |= W'(1) << queue_push_slot[g*SLOT_W+:SLOT_W];
      if (m_issue_valid[g] && m_issue_ready[g]) send_bit |= W'(1) << m_issue_slot[g*SLOT_W+:SLOT_W];
      if (s_done_valid[g] && s_done_ready[g])
        unit_done_bit |= W'(1) << s_done_slot[g*SLOT_W+:SLOT_W];
    end
  end

  // last report taken from a unit, to compare with the one passed on
  logic taken_valid;
  logic [SLOT_W-1:0] taken_slot;
  logic [STATUS_W-1:0] taken_status;

  always_ff @(posedge clk) begin
    taken_valid <= 1'b0;
    for (int g = 0; g < U; g++) begin
      if (s_done_valid[g] && s_done_ready[g]) begin
        taken_valid  <= 1'b1;
        taken_slot   <= s_done_slot[g*SLOT_W+:SLOT_W];
        taken_status <= s_done_status[g*STATUS_W+:STATUS_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sh_valid <= '0;
      sh_queued <= '0;
      sh_marked <= '0;
      sh_poisoned <= '0;
      sh_sent <= '0;
      sh_done <= '0;
      sh_reported <= '0;
    end else begin
      sh_valid <= (sh_valid & ~leave_bit) | entry_bit;
      sh_queued <= (sh_queued & ~queue_pop) | push_bit;
      sh_marked <= (sh_marked | mark_bit) & ~entry_bit & ~leave_bit;
      sh_poisoned <= (sh_poisoned | poison_bit) & ~entry_bit & ~leave_bit;
      sh_sent <= (sh_sent | send_bit) & ~entry_bit & ~leave_bit;
      sh_done <= (sh_done | unit_done_bit) & ~entry_bit & ~leave_bit;
      sh_reported <= (sh_reported | report_bit) & ~entry_bit & ~leave_bit;
    end
    for (int t = 0; t < W; t++) begin
      if (leave_valid && sh_pair[leave_slot] && sh_partner[leave_slot] == SLOT_W'(t)) begin
        sh_pair[t] <= 1'b0;
      end
      sh_older[t] <= sh_older[t] & ~leave_bit;
      if (a_bit[t]) sh_older[t] <= sh_valid & ~leave_bit;
      if (b_bit[t]) sh_older[t] <= (sh_valid & ~leave_bit) | a_bit;
      if (a_bit[t]) begin
        sh_run[t] <= enter_runs;
        sh_pair[t] <= enter_b;
        sh_producer[t] <= enter_b;
        sh_consumer[t] <= 1'b0;
        sh_partner[t] <= enter_b_slot;
        sh_unit[t] <= enter_a_unit;
        sh_ring[t] <= enter_ring;
        sh_tag[t] <= enter_a_instr[1:0];
        sh_acc[t] <= enter_a_instr[`DBF_F_ACC];
      end
      if (b_bit[t]) begin
        sh_run[t] <= enter_runs;
        sh_pair[t] <= 1'b1;
        sh_producer[t] <= 1'b0;
        sh_consumer[t] <= 1'b1;
        sh_partner[t] <= enter_a_slot;
        sh_unit[t] <= enter_b_unit;
        sh_ring[t] <= enter_ring;
        sh_tag[t] <= enter_b_instr[1:0];
        sh_acc[t] <= enter_b_instr[`DBF_F_ACC];
      end
      if (unit_done_bit[t]) begin
        for (int g = 0; g < U; g++) begin
          if (s_done_valid[g] && s_done_ready[g] && s_done_slot[g*SLOT_W+:SLOT_W] == SLOT_W'(t)) begin
            sh_status[t] <= s_done_status[g*STATUS_W+:STATUS_W];
          end
        end
      end
    end
  end

  logic [W-1:0] finished_held;

  always_ff @(posedge clk) finished_held <= slot_finished & sh_valid & ~leave_bit;

  // The window is left out. Its outputs follow the rules that the window
  // proof shows: entry into free slots, one push per running slot into the
  // queue of its unit, slot fields that match the entry while the slot is
  // held, ready only for a held, running, unchosen and unfinished slot, the
  // finish of a chosen slot on its report or poison, a finish that holds
  // until the slot leaves, the halves of an unchosen pair finishing
  // together, and a leave only once finished and out of its queue.
  always_comb begin
    if (enter_a) begin
      assume (enter_a_slot < SLOT_W'(W) && !sh_valid[enter_a_slot]);
      assume (enter_a_unit < UNIT_W'(U));
      assume (!enter_runs || UNITS_PRESENT[enter_a_unit]);
    end
    if (enter_b) begin
      assume (enter_a && enter_b_slot < SLOT_W'(W) && !sh_valid[enter_b_slot]);
      assume (enter_b_slot != enter_a_slot);
      assume (enter_b_unit < UNIT_W'(U) && enter_b_unit != enter_a_unit);
      assume (enter_a_unit != `DBF_UNIT_CP && enter_b_unit != `DBF_UNIT_CP);
      assume (!enter_runs || UNITS_PRESENT[enter_b_unit]);
    end
    if (leave_valid) begin
      assume (leave_slot < SLOT_W'(W) && sh_valid[leave_slot] && !sh_queued[leave_slot]);
      assume (slot_finished[leave_slot]);
      assume (!sh_pair[leave_slot] || slot_finished[sh_partner[leave_slot]]);
    end
    for (int t = 0; t < W; t++) begin
      if (sh_valid[t]) begin
        if (finished_held[t]) assume (slot_finished[t]);
        assume (slot_pair[t] == sh_pair[t] && slot_producer[t] == sh_producer[t]);
        assume (slot_unit[t*UNIT_W+:UNIT_W] == sh_unit[t]);
        assume (slot_ring[t*2+:2] == sh_ring[t]);
        if (sh_pair[t]) assume (slot_partner[t*SLOT_W+:SLOT_W] == sh_partner[t]);
        if (!sh_run[t]) assume (slot_finished[t]);
        if (sh_marked[t]) assume (slot_finished[t] == (sh_reported[t] || sh_poisoned[t]));
        if (!sh_marked[t] && sh_pair[t]) begin
          assume (slot_finished[sh_partner[t]] == slot_finished[t]);
        end
      end
      if (slot_ready[t]) begin
        assume (sh_valid[t] && sh_run[t] && !sh_marked[t] && !slot_finished[t]);
      end
    end
  end

  // units report only what they were sent, once, and never as cancelled
  always_comb begin
    for (int g = 0; g < U; g++) begin
      if (s_done_valid[g]) begin
        assume (s_done_slot[g*SLOT_W+:SLOT_W] < SLOT_W'(W));
        assume (sh_sent[s_done_slot[g*SLOT_W+:SLOT_W]] && !sh_done[s_done_slot[g*SLOT_W+:SLOT_W]]);
        assume (sh_unit[s_done_slot[g*SLOT_W+:SLOT_W]] == UNIT_W'(g));
        assume (s_done_status[g*STATUS_W+:STATUS_W] != `DBF_ST_CANCELLED);
      end
    end
  end

  // choice and pops, as the window proof takes them
  wire [SLOT_W-1:0] mark_partner = slot_partner[mark_slot*SLOT_W+:SLOT_W];

  always_comb begin
    if (!rst) begin
      if (mark_valid) begin
        assert (mark_slot < SLOT_W'(W));
        assert (sh_queued[mark_slot] && slot_ready[mark_slot]);
        assert (!ring_block[slot_ring[mark_slot*2+:2]]);
        assert (mark_pair_valid == slot_pair[mark_slot]);
        if (slot_pair[mark_slot]) begin
          assert (slot_producer[mark_slot]);
          assert (mark_pair_slot == mark_partner && mark_partner < SLOT_W'(W));
          assert (sh_queued[mark_partner] && slot_ready[mark_partner]);
        end
      end else begin
        assert (!mark_pair_valid);
      end
      for (int t = 0; t < W; t++) begin
        if (queue_pop[t]) assert (sh_queued[t] && (mark_bit[t] || slot_finished[t]));
        if (mark_bit[t]) assert (queue_pop[t]);
      end
    end
  end

  // poison falls only on a chosen slot before it is sent, and on both halves
  wire [  SLOT_W-1:0] poison_first = poison_slot[SLOT_W-1:0];
  wire [STATUS_W-1:0] poison_first_status = poison_status[STATUS_W-1:0];
  wire [STATUS_W-1:0] poison_second_status = poison_status[2*STATUS_W-1:STATUS_W];

  always_comb begin
    if (!rst) begin
      if (poison_valid[0]) begin
        assert (poison_first < SLOT_W'(W));
        assert (sh_valid[poison_first] && sh_marked[poison_first] && !sh_sent[poison_first]);
        assert (poison_valid[1] == sh_pair[poison_first]);
        assert (poison_first_status ==
        `DBF_ST_POISONED
        || (poison_valid[1] && poison_first_status == `DBF_ST_CHAIN_PARTNER));
        if (poison_valid[1]) begin
          assert (poison_slot[2*SLOT_W-1:SLOT_W] == sh_partner[poison_first]);
          assert (poison_second_status ==
          `DBF_ST_POISONED
          || (poison_second_status ==
          `DBF_ST_CHAIN_PARTNER
          && poison_first_status == `DBF_ST_POISONED));
        end
      end else begin
        assert (!poison_valid[1]);
      end
      assert ((poison_bit & (sh_reported | sh_poisoned | report_bit)) == '0);
    end
  end

  // A slot at the poison check fails when a range it reads is poisoned. The
  // ranges are SRC0 to SRC2, then DST0 and DST1, and the destinations are
  // read only by an instruction with ACC set.
  wire first_reads_poison = check_hit[2:0] != 3'd0
      || (sh_acc[u_issue.s2_slot_reg] && check_hit[4:3] != 2'd0);
  wire second_reads_poison = u_issue.s2_pair_reg && (check_hit[7:5] != 3'd0
      || (sh_acc[u_issue.s2_slot2_reg] && check_hit[9:8] != 2'd0));

  always_comb begin
    if (!rst) begin
      assert (poison_valid[0] == (u_issue.s2_valid_reg && (first_reads_poison || second_reads_poison)));
      if (poison_valid[0]) begin
        assert (poison_first == u_issue.s2_slot_reg);
        assert ((poison_first_status == `DBF_ST_POISONED) == first_reads_poison);
        if (poison_valid[1]) assert ((poison_second_status == `DBF_ST_POISONED) == second_reads_poison);
      end
    end
  end

  // reports pass on the unit's own slot and status, once
  always_comb begin
    if (!rst) begin
      assert (done_valid == taken_valid);
      if (done_valid) begin
        assert (done_slot == taken_slot && done_status == taken_status);
        assert (done_slot < SLOT_W'(W));
        assert (sh_valid[done_slot] && sh_marked[done_slot] && sh_done[done_slot]);
        assert (!sh_reported[done_slot] && !sh_poisoned[done_slot]);
        assert (done_status == sh_status[done_slot] && done_status != `DBF_ST_CANCELLED);
      end
    end
  end

  // each chosen slot goes to its own unit once, never after poison, with its
  // own instruction and after every older slot of its unit, and the halves
  // of a pair go together
  for (genvar g = 0; g < U; g++) begin : g_send
    wire [SLOT_W-1:0] slot = m_issue_slot[g*SLOT_W+:SLOT_W];
    logic [W-1:0] same_unit;

    always_comb begin
      for (int t = 0; t < W; t++) same_unit[t] = sh_unit[t] == UNIT_W'(g);
    end

    always_comb begin
      if (!rst && m_issue_valid[g] && m_issue_ready[g] && slot < SLOT_W'(W)) begin
        assert (((sh_queued | (sh_marked & ~sh_sent & ~sh_poisoned)) & same_unit & sh_older[slot])
            == '0);
      end
    end

    always_comb begin
      if (!rst && m_issue_valid[g] && m_issue_ready[g]) begin
        assert (UNITS_PRESENT[g] && g != 0);
        assert (slot < SLOT_W'(W));
        assert (sh_valid[slot] && sh_marked[slot] && !sh_sent[slot] && !sh_poisoned[slot]);
        assert (sh_unit[slot] == UNIT_W'(g));
        assert (m_issue_instr[g*`DBF_INSTR_W+:2] == sh_tag[slot]);
        assert (m_issue_chain_out[g] == (sh_pair[slot] && sh_producer[slot]));
        assert (m_issue_chain_in[g] == (sh_pair[slot] && !sh_producer[slot]));
        if (sh_pair[slot]) assert (send_bit[sh_partner[slot]]);
      end
    end
  end

  // The proof is by induction, so the queues, the select pipeline, the
  // instruction copies and the issue queues are tied to the shadow too.
  localparam int ISSUE_W = `DBF_INSTR_W + SLOT_W + UNIT_W + 2;

  function automatic logic [1:0] position(input logic [1:0] base, input int offset);
    return base + 2'(offset);
  endfunction

  logic [U-1:0][W-1:0] unit_slots;
  logic [U-1:0][2:0] in_flight_count;
  wire [1:0][1:0][SLOT_W-1:0] stage_slot = {
    u_issue.s2_slot2_reg, u_issue.s2_slot_reg, u_issue.s1_slot2_reg, u_issue.s1_slot_reg
  };

  always_comb begin
    for (int g = 0; g < U; g++) begin
      for (int t = 0; t < W; t++) unit_slots[g][t] = sh_unit[t] == UNIT_W'(g);
      in_flight_count[g] = 3'(u_issue.s1_valid_reg && (u_issue.s1_unit_reg == UNIT_W'(g)
          || (u_issue.s1_pair_reg && u_issue.s1_unit2_reg == UNIT_W'(g))))
          + 3'(u_issue.s2_valid_reg && (u_issue.s2_unit_reg == UNIT_W'(g)
          || (u_issue.s2_pair_reg && u_issue.s2_unit2_reg == UNIT_W'(g))));
    end
  end

  always_comb begin
    if (!rst) begin
      for (int t = 0; t < W; t++) begin
        if (sh_queued[t] || sh_marked[t] || sh_poisoned[t] || sh_sent[t] || sh_done[t]
            || sh_reported[t]) begin
          assert (sh_valid[t]);
        end
        if (sh_queued[t] || sh_marked[t]) begin
          assert (sh_run[t] && sh_unit[t] != `DBF_UNIT_CP && sh_unit[t] < UNIT_W'(U));
          assert (UNITS_PRESENT[sh_unit[t]]);
        end
        if (sh_queued[t]) assert (!sh_marked[t]);
        if (sh_poisoned[t]) assert (sh_marked[t] && !sh_sent[t]);
        if (sh_sent[t]) assert (sh_marked[t]);
        if (sh_done[t]) assert (sh_sent[t]);
        if (sh_reported[t]) assert (sh_done[t]);
        if (sh_valid[t]) begin
          assert (!(sh_producer[t] && sh_consumer[t]));
          if (sh_consumer[t] || sh_producer[t]) assert (sh_pair[t] || finished_held[t]);
          if (sh_marked[t] && !sh_reported[t] && !sh_poisoned[t]) assert (!finished_held[t]);
          if (sh_consumer[t]) begin
            assert (u_issue.u_instr_b.mem[t][1:0] == sh_tag[t]);
            assert (u_issue.u_instr_b.mem[t][`DBF_F_ACC] == sh_acc[t]);
          end else begin
            assert (u_issue.u_instr_a.mem[t][1:0] == sh_tag[t]);
            assert (u_issue.u_instr_a.mem[t][`DBF_F_ACC] == sh_acc[t]);
          end
        end
        if (sh_valid[t]) begin
          assert (!sh_older[t][t] && (sh_older[t] & ~sh_valid) == '0);
          for (int q = 0; q < W; q++) begin
            if (q != t && sh_valid[q]) assert (sh_older[t][q] != sh_older[q][t]);
            if (sh_marked[t] && !sh_sent[t] && !sh_poisoned[t] && sh_queued[q]
                && sh_unit[q] == sh_unit[t]) begin
              assert (sh_older[q][t]);
            end
          end
        end
        if (sh_valid[t] && sh_pair[t]) begin
          assert (sh_partner[t] < SLOT_W'(W) && sh_partner[t] != SLOT_W'(t));
          assert (sh_valid[sh_partner[t]] && sh_pair[sh_partner[t]]);
          assert (sh_partner[sh_partner[t]] == SLOT_W'(t));
          assert (sh_producer[t] != sh_producer[sh_partner[t]]);
          assert (sh_producer[t] == !sh_consumer[t]);
          assert (sh_unit[t] != sh_unit[sh_partner[t]]);
          assert (sh_run[t] == sh_run[sh_partner[t]] && sh_ring[t] == sh_ring[sh_partner[t]]);
          assert (sh_marked[t] == sh_marked[sh_partner[t]]);
          assert (sh_sent[t] == sh_sent[sh_partner[t]]);
          assert (sh_poisoned[t] == sh_poisoned[sh_partner[t]]);
          if (sh_run[t]) begin
            assert (sh_unit[t] != `DBF_UNIT_CP && sh_unit[t] < UNIT_W'(U));
            assert (UNITS_PRESENT[sh_unit[t]]);
            if (!sh_marked[t] && sh_queued[t] != sh_queued[sh_partner[t]]) begin
              assert (finished_held[t] && finished_held[sh_partner[t]]);
            end
          end
        end
      end

      // select pipeline
      if (u_issue.s1_valid_reg) begin
        assert (u_issue.s1_slot_reg < SLOT_W'(W));
        assert (sh_marked[u_issue.s1_slot_reg] && !sh_sent[u_issue.s1_slot_reg]);
        assert (!sh_poisoned[u_issue.s1_slot_reg]);
        assert (sh_unit[u_issue.s1_slot_reg] == u_issue.s1_unit_reg);
        assert (u_issue.s1_pair_reg == sh_pair[u_issue.s1_slot_reg]);
        if (u_issue.s1_pair_reg) begin
          assert (sh_producer[u_issue.s1_slot_reg]);
          assert (u_issue.s1_slot2_reg == sh_partner[u_issue.s1_slot_reg]);
          assert (u_issue.s1_unit2_reg == sh_unit[u_issue.s1_slot2_reg]);
        end
      end
      if (u_issue.s2_valid_reg) begin
        assert (u_issue.s2_slot_reg < SLOT_W'(W));
        assert (sh_marked[u_issue.s2_slot_reg] && !sh_sent[u_issue.s2_slot_reg]);
        assert (!sh_poisoned[u_issue.s2_slot_reg]);
        assert (sh_unit[u_issue.s2_slot_reg] == u_issue.s2_unit_reg);
        assert (u_issue.s2_pair_reg == sh_pair[u_issue.s2_slot_reg]);
        assert (u_issue.u_instr_a.rd_data_reg[1:0] == sh_tag[u_issue.s2_slot_reg]);
        assert (u_issue.u_instr_a.rd_data_reg[`DBF_F_ACC] == sh_acc[u_issue.s2_slot_reg]);
        if (u_issue.s2_pair_reg) begin
          assert (sh_producer[u_issue.s2_slot_reg]);
          assert (u_issue.s2_slot2_reg == sh_partner[u_issue.s2_slot_reg]);
          assert (u_issue.s2_unit2_reg == sh_unit[u_issue.s2_slot2_reg]);
          assert (u_issue.u_instr_b.rd_data_reg[1:0] == sh_tag[u_issue.s2_slot2_reg]);
          assert (u_issue.u_instr_b.rd_data_reg[`DBF_F_ACC] == sh_acc[u_issue.s2_slot2_reg]);
        end
      end
      if (u_issue.s1_valid_reg && u_issue.s2_valid_reg) begin
        assert (u_issue.s1_slot_reg != u_issue.s2_slot_reg);
        assert (!u_issue.s2_pair_reg || u_issue.s1_slot_reg != u_issue.s2_slot2_reg);
        for (int x = 0; x < 2; x++) begin
          for (int y = 0; y < 2; y++) begin
            if ((x == 0 || u_issue.s1_pair_reg) && (y == 0 || u_issue.s2_pair_reg)
                && sh_unit[stage_slot[0][x]] == sh_unit[stage_slot[1][y]]) begin
              assert (sh_older[stage_slot[0][x]][stage_slot[1][y]]);
            end
          end
        end
      end

      // reports
      assert (u_issue.done_valid_reg == taken_valid);
      assert (u_issue.done_rr_reg < 4'(U));
      assert (u_issue.done_rr_reg == 4'd0 || UNITS_PRESENT[u_issue.done_rr_reg-4'd1]);
      if (taken_valid) begin
        assert (taken_slot < SLOT_W'(W) && sh_done[taken_slot] && !sh_reported[taken_slot]);
      end
    end
  end

  for (genvar g = 1; g < U; g++) begin : g_held
    if (UNITS_PRESENT[g]) begin : g_present
      wire [2:0] count = u_issue.g_unit[g].g_present.u_queue.count_reg;
      wire [1:0] rd = u_issue.g_unit[g].g_present.u_queue.rd_ptr_reg;
      wire [1:0] wr = u_issue.g_unit[g].g_present.u_queue.wr_ptr_reg;
      wire head_valid = u_issue.g_unit[g].g_present.u_queue.head_valid_reg;
      wire [SLOT_W-1:0] head = u_issue.g_unit[g].g_present.u_queue.head_slot_reg;
      wire [PARTNER_W-1:0] head_partner = u_issue.g_unit[g].g_present.u_queue.head_partner_reg;
      wire [2:0] issue_count = u_issue.g_issue[g].g_present.u_issue.count_reg;
      wire [1:0] issue_rd = u_issue.g_issue[g].g_present.u_issue.rd_ptr_reg;
      wire [1:0] issue_wr = u_issue.g_issue[g].g_present.u_issue.wr_ptr_reg;
      logic [3:0][SLOT_W-1:0] stored;
      logic [3:0][ISSUE_W-1:0] waiting;

      always_comb begin
        for (int i = 0; i < 4; i++) begin
          stored[i]  = u_issue.g_unit[g].g_present.u_queue.mem[position(rd, i)];
          waiting[i] = u_issue.g_issue[g].g_present.u_issue.mem[position(issue_rd, i)];
        end
      end

      always_comb begin
        if (!rst) begin
          // unit queue
          assert (count <= 3'd4 && wr == position(rd, int'(count)));
          if (count != 3'd0) assert (head_valid);
          assert ($countones(sh_queued & unit_slots[g]) == int'(head_valid) + int'(count));
          if (head_valid) begin
            assert (head < SLOT_W'(W) && sh_queued[head] && sh_unit[head] == UNIT_W'(g));
            if (sh_pair[head]) begin
              assert (head_partner == {sh_unit[sh_partner[head]], sh_partner[head]});
            end
          end
          for (int i = 0; i < 4; i++) begin
            if (i < int'(count)) begin
              assert (stored[i] < SLOT_W'(W) && sh_queued[stored[i]]);
              assert (sh_unit[stored[i]] == UNIT_W'(g) && stored[i] != head);
              assert (sh_older[stored[i]][head]);
              for (int j = 0; j < i; j++) begin
                assert (stored[j] != stored[i] && sh_older[stored[i]][stored[j]]);
              end
            end
          end

          // issue queue
          assert (issue_count <= 3'd4 && issue_wr == position(issue_rd, int'(issue_count)));
          assert ($countones(
              sh_marked & ~sh_sent & ~sh_poisoned & unit_slots[g]
          ) == int'(issue_count) + int'(in_flight_count[g]));
          if (u_issue.s1_valid_reg && u_issue.s1_pair_reg
              && (u_issue.s1_unit_reg == UNIT_W'(g) || u_issue.s1_unit2_reg == UNIT_W'(g))) begin
            assert (issue_count == 3'd0 && in_flight_count[g] == 3'd1);
          end
          if (u_issue.s2_valid_reg && u_issue.s2_pair_reg
              && (u_issue.s2_unit_reg == UNIT_W'(g) || u_issue.s2_unit2_reg == UNIT_W'(g))) begin
            assert (issue_count == 3'd0);
          end
          for (int i = 0; i < 4; i++) begin
            if (i < int'(issue_count)) begin
              assert (waiting[i][2+UNIT_W+:SLOT_W] < SLOT_W'(W));
              assert (sh_marked[waiting[i][2+UNIT_W+:SLOT_W]]);
              assert (!sh_sent[waiting[i][2+UNIT_W+:SLOT_W]]);
              assert (!sh_poisoned[waiting[i][2+UNIT_W+:SLOT_W]]);
              assert (sh_unit[waiting[i][2+UNIT_W+:SLOT_W]] == UNIT_W'(g));
              assert (waiting[i][2+UNIT_W+SLOT_W+:2] == sh_tag[waiting[i][2+UNIT_W+:SLOT_W]]);
              assert (waiting[i][1] == (sh_pair[waiting[i][2+UNIT_W+:SLOT_W]]
                  && sh_producer[waiting[i][2+UNIT_W+:SLOT_W]]));
              assert (waiting[i][0] == (sh_pair[waiting[i][2+UNIT_W+:SLOT_W]]
                  && !sh_producer[waiting[i][2+UNIT_W+:SLOT_W]]));
              if (sh_pair[waiting[i][2+UNIT_W+:SLOT_W]]) begin
                assert (i == 0);
                assert (waiting[i][2+:UNIT_W] == sh_unit[sh_partner[waiting[i][2+UNIT_W+:SLOT_W]]]);
              end
              if (u_issue.s1_valid_reg) begin
                assert (waiting[i][2+UNIT_W+:SLOT_W] != u_issue.s1_slot_reg);
              end
              if (u_issue.s2_valid_reg) begin
                assert (waiting[i][2+UNIT_W+:SLOT_W] != u_issue.s2_slot_reg);
              end
              for (int j = 0; j < i; j++) begin
                assert (waiting[j][2+UNIT_W+:SLOT_W] != waiting[i][2+UNIT_W+:SLOT_W]);
                assert (sh_older[waiting[i][2+UNIT_W+:SLOT_W]][waiting[j][2+UNIT_W+:SLOT_W]]);
              end
              for (int x = 0; x < 4; x++) begin
                if (((x < 2) ? u_issue.s1_valid_reg : u_issue.s2_valid_reg)
                    && (x == 0 || x == 2 || (x == 1 ? u_issue.s1_pair_reg : u_issue.s2_pair_reg))
                    && sh_unit[stage_slot[x/2][x%2]] == UNIT_W'(g)) begin
                  assert (sh_older[stage_slot[x/2][x%2]][waiting[i][2+UNIT_W+:SLOT_W]]);
                end
              end
            end
          end
        end
      end
    end
  end

  // a pair half waits only at the head of its issue queue, with its partner
  // at the head of the other
  for (genvar g = 1; g < U; g++) begin : g_half
    if (UNITS_PRESENT[g]) begin : g_present
      always_comb begin
        if (!rst && u_issue.queued[g] && u_issue.half[g]) begin
          assert (UNITS_PRESENT[u_issue.partner_of[g]] && u_issue.partner_of[g] != 4'd0);
          assert (u_issue.queued[u_issue.partner_of[g]]);
          assert (u_issue.half[u_issue.partner_of[g]]);
          assert (u_issue.m_issue_slot[u_issue.partner_of[g]*SLOT_W+:SLOT_W]
              == sh_partner[u_issue.m_issue_slot[g*SLOT_W+:SLOT_W]]);
        end
      end
    end
  end

  // A queue head that may go waits at most CHOOSE_LIMIT cycles for its
  // choice, and a chosen slot at most SEND_LIMIT cycles after the choice is
  // registered, while the units it needs stay ready. A unit report waits at
  // most REPORT_LIMIT cycles. A unit is ready when
  // its clock runs, it takes an issue, and the pair half at the head of its
  // issue queue, if any, may go too.
  logic [U-1:0] unit_go;
  logic [U-1:0] head_may_go;

  always_comb begin
    for (int g = 0; g < U; g++) begin
      unit_go[g] = unit_clock_ready[g] && m_issue_ready[g]
          && (!u_issue.queued[g] || !u_issue.half[g] || m_issue_ready[u_issue.partner_of[g]]);
    end
    for (int g = 0; g < U; g++) begin
      head_may_go[g] = u_issue.head_valid[g] && slot_ready[u_issue.head[g]]
          && !ring_block[slot_ring[u_issue.head[g]*2+:2]] && unit_go[g];
      if (slot_pair[u_issue.head[g]]) begin
        head_may_go[g] = head_may_go[g] && slot_producer[u_issue.head[g]]
            && u_issue.head_valid[u_issue.head_partner_unit[g]]
            && u_issue.head[u_issue.head_partner_unit[g]] == u_issue.head_partner[g]
            && slot_ready[u_issue.head_partner[g]] && unit_go[u_issue.head_partner_unit[g]]
            && chain_out_room[g] && chain_in_room[u_issue.head_partner_unit[g]];
      end
    end
  end

  localparam int CHOOSE_LIMIT = $countones(UNITS_PRESENT[8:1]) + 2;
  localparam int SEND_LIMIT = 3;
  localparam int REPORT_LIMIT = $countones(UNITS_PRESENT[8:1]) - 1;

  logic [U-1:0][3:0] choose_wait;
  logic [W-1:0][3:0] send_wait;
  logic [U-1:0][3:0] report_wait;

  always_ff @(posedge clk) begin
    for (int g = 0; g < U; g++) begin
      if (rst || !head_may_go[g] || (mark_valid && mark_slot == u_issue.head[g]))
        choose_wait[g] <= '0;
      else if (choose_wait[g] != 4'hf) choose_wait[g] <= choose_wait[g] + 1'b1;
    end
    for (int t = 0; t < W; t++) begin
      if (rst || !sh_marked[t] || sh_sent[t] || sh_poisoned[t] || poison_bit[t] || send_bit[t]
          || !unit_go[sh_unit[t]] || (sh_pair[t] && !unit_go[sh_unit[sh_partner[t]]])) begin
        send_wait[t] <= '0;
      end else if (send_wait[t] != 4'hf) send_wait[t] <= send_wait[t] + 1'b1;
    end
    for (int g = 0; g < U; g++) begin
      if (rst || !s_done_valid[g] || s_done_ready[g]) report_wait[g] <= '0;
      else if (report_wait[g] != 4'hf) report_wait[g] <= report_wait[g] + 1'b1;
    end
  end

  always_comb begin
    if (!rst && CHECK_BOUND) begin
      for (int g = 0; g < U; g++) assert (choose_wait[g] <= 4'(CHOOSE_LIMIT));
      for (int t = 0; t < W; t++) assert (send_wait[t] <= 4'(SEND_LIMIT));
      for (int g = 1; g < U; g++) begin
        if (UNITS_PRESENT[g]) assert (report_wait[g] <= 4'(REPORT_LIMIT));
      end
    end
  end

  // A waiting head lets nothing new into its units, so their issue queues
  // and select stages drain one entry a cycle. A chosen slot moves up one
  // place a cycle.
  for (genvar g = 1; g < U; g++) begin : g_drain
    if (UNITS_PRESENT[g]) begin : g_present
      wire [UNIT_W-1:0] other = u_issue.head_partner_unit[g];
      wire [2:0] issue_count = u_issue.g_issue[g].g_present.u_issue.count_reg;
      wire [1:0] issue_rd = u_issue.g_issue[g].g_present.u_issue.rd_ptr_reg;
      wire [3:0] committed = 4'(issue_count) + 4'(in_flight_count[g]);
      wire [3:0] other_committed = 4'(u_issue.issue_count[other]) + 4'(in_flight_count[other]);
      wire pair_head = slot_pair[u_issue.head[g]];

      always_comb begin
        if (!rst && CHECK_BOUND) begin
          if (choose_wait[g] != 4'd0) begin
            assert (committed + choose_wait[g] <= 4'd4 || committed == 4'd0);
            assert (!(u_issue.s1_valid_reg && (u_issue.s1_unit_reg == UNIT_W'(g)
                || (u_issue.s1_pair_reg && u_issue.s1_unit2_reg == UNIT_W'(g)))));
            if (pair_head) begin
              assert (other_committed + choose_wait[g] <= 4'd4 || other_committed == 4'd0);
              assert (!(u_issue.s1_valid_reg && (u_issue.s1_unit_reg == other
                  || (u_issue.s1_pair_reg && u_issue.s1_unit2_reg == other))));
            end
          end
          if (choose_wait[g] >= 4'd2) begin
            assert (!(u_issue.s2_valid_reg && (u_issue.s2_unit_reg == UNIT_W'(g)
                || (u_issue.s2_pair_reg && u_issue.s2_unit2_reg == UNIT_W'(g)))));
            if (pair_head) begin
              assert (!(u_issue.s2_valid_reg && (u_issue.s2_unit_reg == other
                  || (u_issue.s2_pair_reg && u_issue.s2_unit2_reg == other))));
            end
          end
          if (u_issue.s1_valid_reg && u_issue.s1_unit_reg == UNIT_W'(g)) begin
            assert (send_wait[u_issue.s1_slot_reg] == 4'd0);
            if (u_issue.s1_pair_reg) assert (send_wait[u_issue.s1_slot2_reg] == 4'd0);
          end
          if (u_issue.s2_valid_reg && u_issue.s2_unit_reg == UNIT_W'(g)) begin
            assert (4'(issue_count) + send_wait[u_issue.s2_slot_reg] <= 4'd3);
            if (u_issue.s2_pair_reg) assert (send_wait[u_issue.s2_slot2_reg] <= 4'd1);
          end
          for (int i = 0; i < 4; i++) begin
            if (i < int'(issue_count)) begin
              assert (send_wait[u_issue.g_issue[g].g_present.u_issue.mem[position(issue_rd, i)][
                                2+UNIT_W+:SLOT_W]] + 4'(i) <= 4'd3);
            end
          end
        end
      end
    end
  end

endmodule
