`include "dbf_defs.vh"

module dbf_cp_window_formal #(
    parameter int WINDOW_DEPTH = 4,
    parameter int RANGE_W = 3,
    parameter logic [8:0] UNITS_PRESENT = 9'b000001111
) (
    input logic clk,
    input logic rst,

    input logic                         in_valid,
    input logic [     `DBF_INSTR_W-1:0] in_instr,
    input logic [                  1:0] in_ring,
    input logic [`DBF_RING_INDEX_W-1:0] in_index,
    input logic [                  2:0] in_seq,
    input logic                         in_consumer,
    input logic                         in_producer,
    input logic [      `DBF_UNIT_W-1:0] in_unit,
    input logic [    `DBF_STATUS_W-1:0] in_status,
    input logic                         in_absent,
    input logic                         in_fence,
    input logic                         in_modload,
    input logic                         in_poisonable,
    input logic [       10*RANGE_W-1:0] in_ranges,

    input logic [`DBF_NUM_RINGS-1:0] ring_halted,
    input logic [               1:0] cpl_room,

    input logic                       mark_valid,
    input logic [    `DBF_SLOT_W-1:0] mark_slot,
    input logic                       mark_pair_valid,
    input logic [    `DBF_SLOT_W-1:0] mark_pair_slot,
    input logic [   WINDOW_DEPTH-1:0] queue_pop,
    input logic                       done_valid,
    input logic [    `DBF_SLOT_W-1:0] done_slot,
    input logic [  `DBF_STATUS_W-1:0] done_status,
    input logic [                1:0] poison_valid,
    input logic [  2*`DBF_SLOT_W-1:0] poison_slot,
    input logic [2*`DBF_STATUS_W-1:0] poison_status
);

  localparam int W = WINDOW_DEPTH;
  localparam int U = `DBF_NUM_UNITS;
  localparam int SLOT_W = `DBF_SLOT_W;
  localparam int UNIT_W = `DBF_UNIT_W;
  localparam int RANGES_W = 10 * RANGE_W;
  localparam int PARTNER_W = SLOT_W + UNIT_W;

  // pair assembly
  logic                         ent_valid;
  logic                         ent_pair;
  logic [                  1:0] ent_ring;
  logic                         ent_head_advance;
  logic [`DBF_RING_INDEX_W-1:0] ent_head_next;
  logic [     `DBF_INSTR_W-1:0] ent_a_instr;
  logic [`DBF_RING_INDEX_W-1:0] ent_a_index;
  logic [                 31:0] ent_a_seq;
  logic [      `DBF_UNIT_W-1:0] ent_a_unit;
  logic [    `DBF_STATUS_W-1:0] ent_a_status;
  logic                         ent_a_fence;
  logic                         ent_a_modload;
  logic                         ent_a_poisonable;
  logic [         RANGES_W-1:0] ent_a_ranges;
  logic [     `DBF_INSTR_W-1:0] ent_b_instr;
  logic [`DBF_RING_INDEX_W-1:0] ent_b_index;
  logic [                 31:0] ent_b_seq;
  logic [      `DBF_UNIT_W-1:0] ent_b_unit;
  logic [    `DBF_STATUS_W-1:0] ent_b_status;
  logic [         RANGES_W-1:0] ent_b_ranges;
  logic                         pair_busy;

  dbf_cp_pair #(
      .RANGE_W(RANGE_W)
  ) u_pair (
      .clk             (clk),
      .rst             (rst),
      .in_valid        (in_valid),
      .in_instr        (in_instr),
      .in_ring         (in_ring),
      .in_index        (in_index),
      .in_seq          (32'(in_seq)),
      .in_consumer     (in_consumer),
      .in_producer     (in_producer),
      .in_unit         (in_unit),
      .in_status       (in_status),
      .in_absent       (in_absent),
      .in_fence        (in_fence),
      .in_modload      (in_modload),
      .in_poisonable   (in_poisonable),
      .in_ranges       (in_ranges),
      .ent_valid       (ent_valid),
      .ent_pair        (ent_pair),
      .ent_ring        (ent_ring),
      .ent_head_advance(ent_head_advance),
      .ent_head_next   (ent_head_next),
      .ent_a_instr     (ent_a_instr),
      .ent_a_index     (ent_a_index),
      .ent_a_seq       (ent_a_seq),
      .ent_a_unit      (ent_a_unit),
      .ent_a_status    (ent_a_status),
      .ent_a_fence     (ent_a_fence),
      .ent_a_modload   (ent_a_modload),
      .ent_a_poisonable(ent_a_poisonable),
      .ent_a_ranges    (ent_a_ranges),
      .ent_b_instr     (ent_b_instr),
      .ent_b_index     (ent_b_index),
      .ent_b_seq       (ent_b_seq),
      .ent_b_unit      (ent_b_unit),
      .ent_b_status    (ent_b_status),
      .ent_b_ranges    (ent_b_ranges),
      .busy            (pair_busy)
  );

  // window and scoreboard
  logic                         enter_valid;
  logic [                  1:0] enter_ring;
  logic [                  1:0] enter_count;
  logic                         enter_head_valid;
  logic [`DBF_RING_INDEX_W-1:0] enter_head_next;
  logic                         halt_valid;
  logic [                  1:0] halt_ring;
  logic [    `DBF_STATUS_W-1:0] halt_status;
  logic [`DBF_RING_INDEX_W-1:0] halt_index;
  logic                         modload_left;
  logic [                U-1:0] queue_push;
  logic [         U*SLOT_W-1:0] queue_push_slot;
  logic [      U*PARTNER_W-1:0] queue_push_partner;
  logic                         ram_a_write;
  logic [           SLOT_W-1:0] ram_a_slot;
  logic [     `DBF_INSTR_W-1:0] ram_a_instr;
  logic                         ram_b_write;
  logic [           SLOT_W-1:0] ram_b_slot;
  logic [     `DBF_INSTR_W-1:0] ram_b_instr;
  logic [                W-1:0] slot_ready;
  logic [                W-1:0] slot_finished;
  logic [                W-1:0] slot_pair;
  logic [                W-1:0] slot_producer;
  logic [         W*SLOT_W-1:0] slot_partner;
  logic [         W*UNIT_W-1:0] slot_unit;
  logic [              W*2-1:0] slot_ring;
  logic [     W*10*RANGE_W-1:0] slot_ranges;
  logic [   `DBF_NUM_RINGS-1:0] ring_block;
  logic                         update_valid;
  logic                         update_set;
  logic [        4*RANGE_W-1:0] update_ranges;
  logic                         rec_valid;
  logic [       `DBF_TAG_W-1:0] rec_tag;
  logic [                  1:0] rec_ring;
  logic [    `DBF_STATUS_W-1:0] rec_status;
  logic [`DBF_RING_INDEX_W-1:0] rec_index;
  logic [        `DBF_OP_W-1:0] rec_opcode;
  logic [                 31:0] rec_seq;
  logic [                  6:0] window_count;
  logic [   `DBF_NUM_RINGS-1:0] window_rings;

  dbf_cp_window #(
      .WINDOW_DEPTH(W),
      .RANGE_W     (RANGE_W)
  ) u_window (
      .clk               (clk),
      .rst               (rst),
      .ent_valid         (ent_valid),
      .ent_pair          (ent_pair),
      .ent_ring          (ent_ring),
      .ent_head_advance  (ent_head_advance),
      .ent_head_next     (ent_head_next),
      .ent_a_instr       (ent_a_instr),
      .ent_a_index       (ent_a_index),
      .ent_a_seq         (ent_a_seq),
      .ent_a_unit        (ent_a_unit),
      .ent_a_status      (ent_a_status),
      .ent_a_fence       (ent_a_fence),
      .ent_a_modload     (ent_a_modload),
      .ent_a_poisonable  (ent_a_poisonable),
      .ent_a_ranges      (ent_a_ranges),
      .ent_b_instr       (ent_b_instr),
      .ent_b_index       (ent_b_index),
      .ent_b_seq         (ent_b_seq),
      .ent_b_unit        (ent_b_unit),
      .ent_b_status      (ent_b_status),
      .ent_b_ranges      (ent_b_ranges),
      .ring_halted       (ring_halted),
      .enter_valid       (enter_valid),
      .enter_ring        (enter_ring),
      .enter_count       (enter_count),
      .enter_head_valid  (enter_head_valid),
      .enter_head_next   (enter_head_next),
      .halt_valid        (halt_valid),
      .halt_ring         (halt_ring),
      .halt_status       (halt_status),
      .halt_index        (halt_index),
      .modload_left      (modload_left),
      .queue_push        (queue_push),
      .queue_push_slot   (queue_push_slot),
      .queue_push_partner(queue_push_partner),
      .queue_pop         (queue_pop),
      .ram_a_write       (ram_a_write),
      .ram_a_slot        (ram_a_slot),
      .ram_a_instr       (ram_a_instr),
      .ram_b_write       (ram_b_write),
      .ram_b_slot        (ram_b_slot),
      .ram_b_instr       (ram_b_instr),
      .slot_ready        (slot_ready),
      .slot_finished     (slot_finished),
      .slot_pair         (slot_pair),
      .slot_producer     (slot_producer),
      .slot_partner      (slot_partner),
      .slot_unit         (slot_unit),
      .slot_ring         (slot_ring),
      .slot_ranges       (slot_ranges),
      .ring_block        (ring_block),
      .mark_valid        (mark_valid),
      .mark_slot         (mark_slot),
      .mark_pair_valid   (mark_pair_valid),
      .mark_pair_slot    (mark_pair_slot),
      .done_valid        (done_valid),
      .done_slot         (done_slot),
      .done_status       (done_status),
      .poison_valid      (poison_valid),
      .poison_slot       (poison_slot),
      .poison_status     (poison_status),
      .update_valid      (update_valid),
      .update_set        (update_set),
      .update_ranges     (update_ranges),
      .cpl_room          (cpl_room),
      .rec_valid         (rec_valid),
      .rec_tag           (rec_tag),
      .rec_ring          (rec_ring),
      .rec_status        (rec_status),
      .rec_index         (rec_index),
      .rec_opcode        (rec_opcode),
      .rec_seq           (rec_seq),
      .window_count      (window_count),
      .ring_in_window    (window_rings)
  );

  function automatic logic overlap(
      input logic [RANGE_W-1:0] a_start, input logic [RANGE_W-1:0] a_end,
      input logic [RANGE_W-1:0] b_start, input logic [RANGE_W-1:0] b_end);
    return (a_start < b_end) && (b_start < a_end);
  endfunction

  // ranges are SRC0 to SRC2 then DST0 and DST1, each as start and end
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

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (rst);

  // decode side of the pair input
  logic held_reg;
  logic [1:0] held_ring_reg;
  logic [UNIT_W-1:0] held_unit_reg;
  logic [2:0] pending_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      held_reg <= 1'b0;
      pending_reg <= '0;
    end else begin
      if (in_valid && in_producer) held_reg <= 1'b1;
      else if (in_valid && in_consumer) held_reg <= 1'b0;
      pending_reg <= pending_reg + 3'(in_valid) - 3'(ram_a_write) - 3'(ram_b_write);
    end
    if (in_valid && in_producer) begin
      held_ring_reg <= in_ring;
      held_unit_reg <= in_unit;
    end
  end

  // the fetch reserves a slot for every instruction it passes on
  always_comb begin
    if (in_valid) begin
      assume (window_count + 7'(pending_reg) < 7'(W));
      assume (!(in_producer && in_consumer));
      assume (!in_producer || !held_reg);
      assume (!in_consumer || (held_reg && in_ring == held_ring_reg && in_unit != held_unit_reg));
      assume (in_unit < 4'(U));
      assume (in_absent == !UNITS_PRESENT[in_unit]);
      assume (in_unit != `DBF_UNIT_CP || in_status != `DBF_ST_OK || in_fence);
      assume (!in_fence || in_unit == `DBF_UNIT_CP);
      assume (!in_modload || in_unit == `DBF_UNIT_MEM);
      assume (!(in_producer || in_consumer) || (in_unit != `DBF_UNIT_CP && !in_fence && !in_modload));
    end
  end

  // shadow window
  logic [W-1:0] sh_valid;
  logic [W-1:0] sh_run;
  logic [W-1:0] sh_wait_all;
  logic [W-1:0] sh_barrier;
  logic [W-1:0] sh_pair;
  logic [W-1:0] sh_producer;
  logic [W-1:0] sh_consumer;
  logic [W-1:0] sh_queued;
  logic [W-1:0] sh_marked;
  logic [W-1:0] sh_done;
  logic [W-1:0] sh_poisoned;
  logic [W-1:0] sh_cancelled;
  logic [W-1:0][W-1:0] sh_older;
  logic [W-1:0][SLOT_W-1:0] sh_partner;
  logic [W-1:0][UNIT_W-1:0] sh_unit;
  logic [W-1:0][1:0] sh_ring;
  logic [W-1:0][31:0] sh_seq;
  logic [W-1:0][RANGES_W-1:0] sh_ranges;

  // entry
  wire entry_cancel = ring_halted[ent_ring] || (halt_valid && halt_ring == ent_ring);
  wire a_runs = !entry_cancel && ent_a_status ==
  `DBF_ST_OK
  && (!ent_pair || ent_b_status == `DBF_ST_OK);
  wire [W-1:0] a_bit = ram_a_write ? W'(1) << ram_a_slot : '0;
  wire [W-1:0] b_bit = ram_b_write ? W'(1) << ram_b_slot : '0;
  wire [W-1:0] entry_bit = a_bit | b_bit;

  // leave
  wire [SLOT_W-1:0] leave_slot = u_window.leave_slot_reg;
  wire [W-1:0] leave_bit = rec_valid ? W'(1) << leave_slot : '0;

  // select, queue pops, poison and unit reports
  wire [W-1:0] mark_bit = (mark_valid ? W'(1) << mark_slot : '0)
      | (mark_pair_valid ? W'(1) << mark_pair_slot : '0);
  wire [W-1:0] poison_bit = (poison_valid[0] ? W'(1) << poison_slot[SLOT_W-1:0] : '0)
      | (poison_valid[1] ? W'(1) << poison_slot[2*SLOT_W-1:SLOT_W] : '0);
  wire [W-1:0] done_bit = done_valid ? W'(1) << done_slot : '0;
  logic [W-1:0] push_bit;

  always_comb begin
    push_bit = '0;
    for (int u = 0; u < U; u++) begin
      if (queue_push[u]) push_bit |= W'(1) << queue_push_slot[u*SLOT_W+:SLOT_W];
    end
  end

  // younger unmarked slots of a failing ring are cancelled as it leaves
  logic [W-1:0] cancel_bit;

  always_comb begin
    for (int t = 0; t < W; t++) begin
      cancel_bit[t] = halt_valid && sh_valid[t] && !sh_marked[t] && sh_ring[t] == halt_ring
          && sh_older[t][leave_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      sh_valid <= '0;
      sh_queued <= '0;
      sh_marked <= '0;
      sh_done <= '0;
      sh_poisoned <= '0;
      sh_cancelled <= '0;
    end else begin
      sh_valid <= (sh_valid & ~leave_bit) | entry_bit;
      sh_queued <= ((sh_queued & ~queue_pop) | push_bit);
      sh_marked <= (sh_marked | mark_bit) & ~entry_bit & ~leave_bit;
      sh_done <= (sh_done | done_bit) & ~entry_bit & ~leave_bit;
      sh_poisoned <= (sh_poisoned | poison_bit) & ~entry_bit & ~leave_bit;
      sh_cancelled <= (sh_cancelled | cancel_bit) & ~entry_bit & ~leave_bit;
    end
    for (int t = 0; t < W; t++) begin
      sh_older[t] <= sh_older[t] & ~leave_bit;
      if (rec_valid && sh_pair[leave_slot] && sh_partner[leave_slot] == SLOT_W'(t))
        sh_pair[t] <= 1'b0;
      if (a_bit[t]) begin
        sh_older[t] <= sh_valid & ~leave_bit;
        sh_run[t] <= a_runs;
        sh_wait_all[t] <= ent_a_fence || ent_a_modload;
        sh_barrier[t] <= a_runs && (ent_a_fence || ent_a_modload);
        sh_pair[t] <= ent_pair;
        sh_producer[t] <= ent_pair;
        sh_consumer[t] <= 1'b0;
        sh_partner[t] <= ram_b_slot;
        sh_unit[t] <= ent_a_unit;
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
        sh_producer[t] <= 1'b0;
        sh_consumer[t] <= 1'b1;
        sh_partner[t] <= ram_a_slot;
        sh_unit[t] <= ent_b_unit;
        sh_ring[t] <= ent_ring;
        sh_seq[t] <= ent_b_seq;
        sh_ranges[t] <= ent_b_ranges;
      end
    end
  end

  // issue side: it selects only ready heads of its queues, pops only what it
  // selects or what has finished, and hears from units only about slots it sent
  wire [SLOT_W-1:0] mark_partner = slot_partner[mark_slot*SLOT_W+:SLOT_W];

  always_comb begin
    if (!rst) begin
      if (mark_valid) begin
        assume (mark_slot < SLOT_W'(W));
        assume (sh_queued[mark_slot] && slot_ready[mark_slot]);
        assume (!ring_block[slot_ring[mark_slot*2+:2]]);
        assume (mark_pair_valid == slot_pair[mark_slot]);
        if (slot_pair[mark_slot]) begin
          assume (slot_producer[mark_slot]);
          assume (mark_pair_slot == mark_partner && mark_partner < SLOT_W'(W));
          assume (sh_queued[mark_partner] && slot_ready[mark_partner]);
        end
      end else begin
        assume (!mark_pair_valid);
      end
      for (int t = 0; t < W; t++) begin
        if (queue_pop[t]) assume (sh_queued[t] && (mark_bit[t] || slot_finished[t]));
        if (mark_bit[t]) assume (queue_pop[t]);
      end
      if (done_valid) begin
        assume (done_slot < SLOT_W'(W));
        assume (sh_valid[done_slot] && sh_marked[done_slot]);
        assume (!sh_done[done_slot] && !sh_poisoned[done_slot]);
        assume (done_status != `DBF_ST_CANCELLED);
      end
      if (poison_valid[0]) begin
        assume (poison_slot[SLOT_W-1:0] < SLOT_W'(W));
        assume (sh_valid[poison_slot[SLOT_W-1:0]] && sh_marked[poison_slot[SLOT_W-1:0]]);
        assume (poison_valid[1] == sh_pair[poison_slot[SLOT_W-1:0]]);
        assume (poison_status[`DBF_STATUS_W-1:0] ==
        `DBF_ST_POISONED
        || (poison_valid[1] && poison_status[`DBF_STATUS_W-1:0] == `DBF_ST_CHAIN_PARTNER));
        assume (!poison_valid[1] || poison_status[2*`DBF_STATUS_W-1:`DBF_STATUS_W] ==
        `DBF_ST_POISONED
        || (poison_status[2*`DBF_STATUS_W-1:`DBF_STATUS_W] ==
        `DBF_ST_CHAIN_PARTNER
        && poison_status[`DBF_STATUS_W-1:0] == `DBF_ST_POISONED));
        if (poison_valid[1]) begin
          assume (poison_slot[2*SLOT_W-1:SLOT_W] == sh_partner[poison_slot[SLOT_W-1:0]]);
        end
      end else begin
        assume (!poison_valid[1]);
      end
      assume ((poison_bit & (sh_done | sh_poisoned | done_bit)) == '0);
      assume ((done_bit & sh_done) == '0);
    end
  end

  // entry only into free slots
  always_comb begin
    if (!rst) begin
      assert (window_count == 7'($countones(sh_valid)));
      if (ram_a_write) begin
        assert (ram_a_slot < SLOT_W'(W));
        assert (!sh_valid[ram_a_slot]);
      end
      if (ram_b_write) begin
        assert (ram_b_slot < SLOT_W'(W));
        assert (!sh_valid[ram_b_slot]);
        assert (ram_a_write && ram_b_slot != ram_a_slot);
      end
      assert (push_bit == (entry_bit & (a_runs ? '1 : '0) & ~(ent_a_unit == `DBF_UNIT_CP ? a_bit : '0)));
    end
  end

  // each running slot goes to the queue of its own unit with its partner,
  // and a finish holds until the slot leaves
  logic [W-1:0] finished_held;

  always_ff @(posedge clk) finished_held <= u_window.finished_reg & sh_valid & ~leave_bit;

  always_comb begin
    if (!rst) begin
      for (int g = 0; g < U; g++) begin
        if (queue_push[g]) begin
          assert (g != 0 && UNITS_PRESENT[g]);
          if (ram_b_write && ent_b_unit == UNIT_W'(g)) begin
            assert (queue_push_slot[g*SLOT_W+:SLOT_W] == ram_b_slot);
            assert (queue_push_partner[g*PARTNER_W+:PARTNER_W] == {ent_a_unit, ram_a_slot});
          end else begin
            assert (ram_a_write && ent_a_unit == UNIT_W'(g));
            assert (queue_push_slot[g*SLOT_W+:SLOT_W] == ram_a_slot);
            if (ram_b_write) begin
              assert (queue_push_partner[g*PARTNER_W+:PARTNER_W] == {ent_b_unit, ram_b_slot});
            end
          end
        end
      end
      for (int t = 0; t < W; t++) begin
        if (finished_held[t] && sh_valid[t]) assert (u_window.finished_reg[t]);
      end
    end
  end

  // leave once, after finishing and leaving its queue, with its own record
  always_comb begin
    if (!rst && rec_valid) begin
      assert (leave_slot < SLOT_W'(W));
      assert (sh_valid[leave_slot] && !sh_queued[leave_slot]);
      assert (rec_seq == sh_seq[leave_slot]);
      assert (!sh_marked[leave_slot] || sh_done[leave_slot] || sh_poisoned[leave_slot]);
      if (sh_pair[leave_slot]) begin
        assert (!sh_marked[sh_partner[leave_slot]] || sh_done[sh_partner[leave_slot]]
            || sh_poisoned[sh_partner[leave_slot]]);
      end
    end
  end

  // a slot is ready only when it may issue
  for (genvar s = 0; s < W; s++) begin : g_slot
    logic [W-1:0] blocker;

    always_comb begin
      for (int t = 0; t < W; t++) begin
        blocker[t] = sh_valid[t] && sh_older[s][t] && !(sh_pair[s] && sh_partner[s] == SLOT_W'(t))
            && (sh_barrier[t] || sh_wait_all[s]
                || (sh_run[t] && conflict(sh_ranges[s], sh_ranges[t])));
      end
    end

    always_comb begin
      if (!rst) begin
        if (slot_ready[s]) begin
          assert (sh_valid[s] && sh_run[s]);
          assert (!sh_marked[s] && !sh_cancelled[s]);
          assert (slot_unit[s*UNIT_W+:UNIT_W] == sh_unit[s]);
          assert (slot_ring[s*2+:2] == sh_ring[s]);
          assert (slot_pair[s] == sh_pair[s] && slot_producer[s] == sh_producer[s]);
          assert (!slot_pair[s] || slot_partner[s*SLOT_W+:SLOT_W] == sh_partner[s]);
        end
        if (mark_bit[s]) assert (!cancel_bit[s]);
      end

      // The proof is by induction, so the window state behind each rule is
      // tied to the shadow as well.
      if (!rst) begin
        if (slot_ready[s]) assert (blocker == '0);
        assert (u_window.valid_reg[s] == sh_valid[s]);
        if (u_window.ready_reg[s]) begin
          assert (u_window.dep_reg[s] == '0);
          assert (u_window.valid_reg[s] && !u_window.issued_reg[s] && !u_window.finished_reg[s]);
        end
        if (sh_valid[s]) begin
          assert (!sh_older[s][s] && (sh_older[s] & ~sh_valid) == '0);
          for (int t = 0; t < W; t++) if (sh_older[s][t]) assert (!sh_older[t][s]);
          if (sh_pair[s]) begin
            assert (sh_partner[s] < SLOT_W'(W) && sh_partner[s] != SLOT_W'(s));
            assert (sh_valid[sh_partner[s]] && sh_pair[sh_partner[s]]);
            assert (sh_partner[sh_partner[s]] == SLOT_W'(s));
            assert (sh_run[sh_partner[s]] == sh_run[s]);
            assert (sh_producer[sh_partner[s]] != sh_producer[s]);
            assert (sh_older[s][sh_partner[s]] == !sh_producer[s]);
            assert (sh_marked[sh_partner[s]] == sh_marked[s]);
            assert (sh_ring[sh_partner[s]] == sh_ring[s]);
            if (!sh_marked[s])
              assert (u_window.finished_reg[sh_partner[s]] == u_window.finished_reg[s]);
            if (!sh_producer[s]) begin
              assert (sh_older[s] == (sh_older[sh_partner[s]] | (W'(1) << sh_partner[s])));
            end
            if (u_window.status_reg[s] == `DBF_ST_OK) begin
              assert (u_window.status_reg[sh_partner[s]] != `DBF_ST_CANCELLED);
            end
            assert (sh_poisoned[sh_partner[s]] == sh_poisoned[s]);
          end
          assert (u_window.older_reg[s] == sh_older[s]);
          assert (u_window.queued_reg[s] == sh_queued[s]);
          if (sh_queued[s]) assert (sh_run[s] && sh_unit[s] != `DBF_UNIT_CP && !sh_marked[s]);
          if (sh_marked[s]) assert (u_window.issued_reg[s]);
          if (sh_marked[s]) assert (u_window.status_reg[s] != `DBF_ST_CANCELLED);
          if (!u_window.finished_reg[s]) assert (u_window.status_reg[s] == `DBF_ST_OK);
          if (u_window.finished_reg[s] && !sh_marked[s]) begin
            assert (u_window.status_reg[s] != `DBF_ST_OK || u_window.fence_reg[s]);
          end
          if (u_window.issued_reg[s])
            assert (sh_marked[s] || (u_window.fence_reg[s] && u_window.finished_reg[s]));
          if (sh_marked[s]) assert (u_window.finished_reg[s] == (sh_done[s] || sh_poisoned[s]));
          if (sh_done[s] || sh_poisoned[s]) assert (sh_marked[s]);
          if (sh_marked[s]) assert (sh_run[s] && sh_unit[s] != `DBF_UNIT_CP);
          if (sh_cancelled[s]) assert (u_window.finished_reg[s] && !sh_marked[s]);
          assert ((u_window.dep_reg[s] & ~sh_valid) == '0);
          assert (u_window.barrier_reg[s] == sh_barrier[s]);
          assert ((u_window.fence_reg[s] || u_window.modload_reg[s]) == sh_wait_all[s]);
          assert (u_window.pair_reg[s] == sh_pair[s]);
          assert (u_window.producer_reg[s] == sh_producer[s]);
          assert (u_window.consumer_reg[s] == sh_consumer[s]);
          assert (!u_window.fence_reg[s] || (sh_unit[s] == `DBF_UNIT_CP && !sh_pair[s]));
          if (sh_consumer[s])
            assert (u_window.u_record_b.mem[s][31:0] == sh_seq[s]);
            else assert (u_window.u_record_a.mem[s][31:0] == sh_seq[s]);
          assert (u_window.unit_reg[s] == sh_unit[s] && u_window.ring_reg[s] == sh_ring[s]);
          assert (!sh_pair[s] || u_window.partner_reg[s] == sh_partner[s]);
          if (sh_run[s]) begin
            assert (u_window.ranges_reg[s] == sh_ranges[s]);
            assert ((blocker & ~u_window.dep_reg[s]) == '0);
          end else begin
            assert (u_window.finished_reg[s]);
          end
        end
        if (s == 0) begin
          if (u_pair.hold_valid_reg) begin
            assert (held_unit_reg == u_pair.p_unit && held_unit_reg != `DBF_UNIT_CP);
            assert (held_unit_reg < UNIT_W'(U) && !u_pair.p_fence && !u_pair.p_modload);
            assert (u_pair.p_absent == !UNITS_PRESENT[held_unit_reg]);
          end
          if (ent_valid) begin
            assert (ent_a_unit < UNIT_W'(U));
            if (ent_a_status == `DBF_ST_OK) assert (UNITS_PRESENT[ent_a_unit]);
            if (ent_pair && ent_b_status == `DBF_ST_OK) assert (UNITS_PRESENT[ent_b_unit]);
            if (ent_pair) begin
              assert (ent_b_unit < UNIT_W'(U) && ent_b_unit != ent_a_unit);
              assert (ent_a_unit != `DBF_UNIT_CP && ent_b_unit != `DBF_UNIT_CP);
              assert (!ent_a_fence && !ent_a_modload);
            end
          end
          assert (!rec_valid || (leave_slot < SLOT_W'(W) && sh_valid[leave_slot]));
          if (rec_valid) begin
            assert (!halt_valid || ring_block[halt_ring]);
            assert (u_window.finished_reg[leave_slot] && !sh_queued[leave_slot]);
            assert (!sh_pair[leave_slot] || u_window.finished_reg[sh_partner[leave_slot]]);
          end
          assert (u_window.count_reg == 7'($countones(sh_valid)));
          assert (((sh_queued | sh_marked | sh_done | sh_poisoned | sh_cancelled) & ~sh_valid) == '0);
          assert ((u_window.queued_reg & ~sh_valid) == '0);
          assert (pending_reg == 3'(u_pair.hold_valid_reg)
              + (u_pair.ent_valid_reg ? (u_pair.ent_pair_reg ? 3'd2 : 3'd1) : 3'd0));
          assert (held_reg == u_pair.hold_valid_reg);
          if (sh_valid != '1) begin
            assert (u_window.free_low_reg < SLOT_W'(W) && !sh_valid[u_window.free_low_reg]);
            assert (u_window.free_high_reg < SLOT_W'(W) && !sh_valid[u_window.free_high_reg]);
            assert ((sh_valid & ((W'(1) << u_window.free_low_reg) - 1'b1)) == ((W'(1) << u_window.free_low_reg) - 1'b1));
          end
          if ($countones(sh_valid) <= W - 2)
            assert (u_window.free_low_reg != u_window.free_high_reg);
        end
      end
    end
  end

  // A slot that may leave does so within WINDOW_DEPTH + 1 cycles while the
  // completion queue has room for two records.
  logic [W-1:0] may_leave;
  logic [W-1:0][3:0] leave_wait;
  wire [SLOT_W-1:0] leave_pointer = (u_window.leave_rr_reg < SLOT_W'(W)) ? u_window.leave_rr_reg : '0;

  always_comb begin
    for (int t = 0; t < W; t++) begin
      may_leave[t] = sh_valid[t] && u_window.finished_reg[t] && !sh_queued[t]
          && (!sh_pair[t] || u_window.finished_reg[sh_partner[t]]);
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < W; t++) begin
      if (rst || !may_leave[t] || cpl_room != 2'd2 || leave_bit[t]) leave_wait[t] <= '0;
      else if (leave_wait[t] != 4'hf) leave_wait[t] <= leave_wait[t] + 1'b1;
    end
  end

  for (genvar s = 0; s < W; s++) begin : g_leave
    wire [SLOT_W-1:0] distance = (SLOT_W'(s) >= leave_pointer) ? SLOT_W'(s) - leave_pointer
        : SLOT_W'(s) + SLOT_W'(W) - leave_pointer;

    always_comb begin
      if (!rst) begin
        assert (leave_wait[s] <= 4'(W + 1));
        if (leave_wait[s] != '0 && !leave_bit[s]) assert (4'(distance) + leave_wait[s] <= 4'(W));
      end
    end
  end

endmodule
