`include "dbf_defs.vh"

module dbf_cp_window #(
    parameter WINDOW_DEPTH = `DBF_WINDOW_DEPTH_FULL,
    parameter RANGE_W = 11
) (
    input wire clk,
    input wire rst,

    input wire                         ent_valid,
    input wire                         ent_pair,
    input wire [                  1:0] ent_ring,
    input wire                         ent_head_advance,
    input wire [`DBF_RING_INDEX_W-1:0] ent_head_next,
    input wire [     `DBF_INSTR_W-1:0] ent_a_instr,
    input wire [`DBF_RING_INDEX_W-1:0] ent_a_index,
    input wire [                 31:0] ent_a_seq,
    input wire [      `DBF_UNIT_W-1:0] ent_a_unit,
    input wire [    `DBF_STATUS_W-1:0] ent_a_status,
    input wire                         ent_a_fence,
    input wire                         ent_a_modload,
    input wire                         ent_a_poisonable,
    input wire [       10*RANGE_W-1:0] ent_a_ranges,
    input wire [     `DBF_INSTR_W-1:0] ent_b_instr,
    input wire [`DBF_RING_INDEX_W-1:0] ent_b_index,
    input wire [                 31:0] ent_b_seq,
    input wire [      `DBF_UNIT_W-1:0] ent_b_unit,
    input wire [    `DBF_STATUS_W-1:0] ent_b_status,
    input wire [       10*RANGE_W-1:0] ent_b_ranges,

    input wire [`DBF_NUM_RINGS-1:0] ring_halted,

    output wire                         enter_valid,
    output wire [                  1:0] enter_ring,
    output wire [                  1:0] enter_count,
    output wire                         enter_head_valid,
    output wire [`DBF_RING_INDEX_W-1:0] enter_head_next,

    output wire                         halt_valid,
    output wire [                  1:0] halt_ring,
    output wire [    `DBF_STATUS_W-1:0] halt_status,
    output wire [`DBF_RING_INDEX_W-1:0] halt_index,
    output wire                         modload_left,

    output wire [                          `DBF_NUM_UNITS-1:0] queue_push,
    output wire [              `DBF_NUM_UNITS*`DBF_SLOT_W-1:0] queue_push_slot,
    output wire [`DBF_NUM_UNITS*(`DBF_SLOT_W+`DBF_UNIT_W)-1:0] queue_push_partner,
    input  wire [                            WINDOW_DEPTH-1:0] queue_pop,

    output wire                    ram_a_write,
    output wire [ `DBF_SLOT_W-1:0] ram_a_slot,
    output wire [`DBF_INSTR_W-1:0] ram_a_instr,
    output wire                    ram_b_write,
    output wire [ `DBF_SLOT_W-1:0] ram_b_slot,
    output wire [`DBF_INSTR_W-1:0] ram_b_instr,

    output wire [            WINDOW_DEPTH-1:0] slot_ready,
    output wire [            WINDOW_DEPTH-1:0] slot_finished,
    output wire [            WINDOW_DEPTH-1:0] slot_pair,
    output wire [            WINDOW_DEPTH-1:0] slot_producer,
    output wire [WINDOW_DEPTH*`DBF_SLOT_W-1:0] slot_partner,
    output wire [WINDOW_DEPTH*`DBF_UNIT_W-1:0] slot_unit,
    output wire [          WINDOW_DEPTH*2-1:0] slot_ring,
    output wire [ WINDOW_DEPTH*10*RANGE_W-1:0] slot_ranges,
    output wire [          `DBF_NUM_RINGS-1:0] ring_block,

    input wire                   mark_valid,
    input wire [`DBF_SLOT_W-1:0] mark_slot,
    input wire                   mark_pair_valid,
    input wire [`DBF_SLOT_W-1:0] mark_pair_slot,

    input wire                       done_valid,
    input wire [    `DBF_SLOT_W-1:0] done_slot,
    input wire [  `DBF_STATUS_W-1:0] done_status,
    input wire [                1:0] poison_valid,
    input wire [  2*`DBF_SLOT_W-1:0] poison_slot,
    input wire [2*`DBF_STATUS_W-1:0] poison_status,

    output wire                 update_valid,
    output wire                 update_set,
    output wire [4*RANGE_W-1:0] update_ranges,

    input  wire [                  1:0] cpl_room,
    output wire                         rec_valid,
    output wire [       `DBF_TAG_W-1:0] rec_tag,
    output wire [                  1:0] rec_ring,
    output wire [    `DBF_STATUS_W-1:0] rec_status,
    output wire [`DBF_RING_INDEX_W-1:0] rec_index,
    output wire [        `DBF_OP_W-1:0] rec_opcode,
    output wire [                 31:0] rec_seq,

    output wire [               6:0] window_count,
    output wire [`DBF_NUM_RINGS-1:0] ring_in_window
);

  localparam W = WINDOW_DEPTH;
  localparam SLOT_W = `DBF_SLOT_W;
  localparam REC_W = `DBF_TAG_W + `DBF_RING_INDEX_W + `DBF_OP_W + 32;
  localparam RANGES_W = 10 * RANGE_W;
  localparam PARTNER_W = SLOT_W + `DBF_UNIT_W;

  integer i;
  integer j;
  integer r;

  // slot state
  reg [W-1:0] valid_reg;
  reg [W-1:0] finished_reg;
  reg [W-1:0] issued_reg;
  reg [W-1:0] queued_reg;
  reg [W-1:0] ready_reg;
  reg [W-1:0] pair_reg;
  reg [W-1:0] producer_reg;
  reg [W-1:0] consumer_reg;
  reg [W-1:0] fence_reg;
  reg [W-1:0] barrier_reg;
  reg [W-1:0] modload_reg;
  reg [W-1:0] poisonable_reg;
  reg [SLOT_W-1:0] partner_reg[0:W-1];
  reg [`DBF_UNIT_W-1:0] unit_reg[0:W-1];
  reg [1:0] ring_reg[0:W-1];
  reg [`DBF_STATUS_W-1:0] status_reg[0:W-1];
  reg [RANGES_W-1:0] ranges_reg[0:W-1];
  reg [W-1:0] dep_reg[0:W-1];
  reg [W-1:0] older_reg[0:W-1];
  reg [6:0] count_reg;
  reg [6:0] ring_count_reg[0:`DBF_NUM_RINGS-1];
  reg [`DBF_NUM_RINGS-1:0] block_reg;

  // free slots, chosen a cycle ahead
  reg [SLOT_W-1:0] free_low_reg;
  reg [SLOT_W-1:0] free_high_reg;

  // leave stage
  reg leave_valid_reg;
  reg [SLOT_W-1:0] leave_slot_reg;
  reg [SLOT_W-1:0] leave_rr_reg;

  reg [W-1:0] leave_ready_reg;
  reg [W-1:0] leave_found;
  reg [W-1:0] leave_ready;
  reg [W-1:0] leave_upper;
  reg leave_pick_valid;
  reg [SLOT_W-1:0] leave_pick;

  wire [SLOT_W-1:0] slot_a = free_low_reg;
  wire [SLOT_W-1:0] slot_b = free_high_reg;

  function overlap;
    input [RANGE_W-1:0] a_start;
    input [RANGE_W-1:0] a_end;
    input [RANGE_W-1:0] b_start;
    input [RANGE_W-1:0] b_end;
    overlap = (a_start < b_end) && (b_start < a_end);
  endfunction

  // hazards of a new entry against one held entry: ranges are src0..2, dst0..1
  function conflict;
    input [RANGES_W-1:0] fresh;
    input [RANGES_W-1:0] held;
    integer m;
    integer n;
    begin
      conflict = 1'b0;
      for (m = 0; m < 5; m = m + 1) begin
        for (n = 3; n < 5; n = n + 1) begin
          if (overlap(
                  fresh[2*m*RANGE_W+:RANGE_W],
                  fresh[(2*m+1)*RANGE_W+:RANGE_W],
                  held[2*n*RANGE_W+:RANGE_W],
                  held[(2*n+1)*RANGE_W+:RANGE_W]
              )) begin
            conflict = 1'b1;
          end
        end
      end
      for (m = 3; m < 5; m = m + 1) begin
        for (n = 0; n < 3; n = n + 1) begin
          if (overlap(
                  fresh[2*m*RANGE_W+:RANGE_W],
                  fresh[(2*m+1)*RANGE_W+:RANGE_W],
                  held[2*n*RANGE_W+:RANGE_W],
                  held[(2*n+1)*RANGE_W+:RANGE_W]
              )) begin
            conflict = 1'b1;
          end
        end
      end
    end
  endfunction

  function failing;
    input [`DBF_STATUS_W-1:0] status;
    failing = (status != `DBF_ST_OK) && (status != `DBF_ST_CANCELLED);
  endfunction

  // leave stage view
  wire [SLOT_W-1:0] leave_slot = leave_slot_reg;
  wire [SLOT_W-1:0] leave_partner = partner_reg[leave_slot];
  wire leave_pair = pair_reg[leave_slot];
  wire [`DBF_STATUS_W-1:0] leave_own = status_reg[leave_slot];
  wire [`DBF_STATUS_W-1:0] leave_partner_status = status_reg[leave_partner];
  wire [`DBF_STATUS_W-1:0] leave_status =
      (leave_pair && leave_own == `DBF_ST_OK && leave_partner_status != `DBF_ST_OK)
      ? `DBF_ST_CHAIN_PARTNER : leave_own;
  wire leave_failing = leave_valid_reg && failing(leave_status);
  wire [1:0] leave_ring = ring_reg[leave_slot];
  wire [W-1:0] leave_mask = leave_valid_reg ? ({{(W - 1) {1'b0}}, 1'b1} << leave_slot) : {W{1'b0}};
  wire [W-1:0] live = valid_reg & ~leave_mask;

  wire [REC_W-1:0] rec_a_data;
  wire [REC_W-1:0] rec_b_data;
  wire leave_consumer = consumer_reg[leave_slot];
  wire [REC_W-1:0] leave_record = leave_consumer ? rec_b_data : rec_a_data;

  // entry
  wire halt_now_a = leave_failing && leave_ring == ent_ring;
  wire cancel_entry = ring_halted[ent_ring] || halt_now_a;
  wire [`DBF_STATUS_W-1:0] a_status = (cancel_entry && ent_a_status != `DBF_ST_FETCH_ERROR)
      ? `DBF_ST_CANCELLED : ent_a_status;
  wire [`DBF_STATUS_W-1:0] b_status = cancel_entry ? `DBF_ST_CANCELLED : ent_b_status;
  wire a_ok = (a_status == `DBF_ST_OK);
  wire b_ok = (b_status == `DBF_ST_OK);
  wire enter_a = ent_valid;
  wire enter_b = ent_valid && ent_pair;
  wire [W-1:0] a_mask = enter_a ? ({{(W - 1) {1'b0}}, 1'b1} << slot_a) : {W{1'b0}};
  wire [W-1:0] b_mask = enter_b ? ({{(W - 1) {1'b0}}, 1'b1} << slot_b) : {W{1'b0}};

  reg [W-1:0] hazard_a;
  reg [W-1:0] hazard_b;
  reg [W-1:0] entry_dep;

  always @(*) begin
    for (j = 0; j < W; j = j + 1) begin
      hazard_a[j] = barrier_reg[j] || conflict(ent_a_ranges, ranges_reg[j]);
      hazard_b[j] = barrier_reg[j] || conflict(ent_b_ranges, ranges_reg[j]);
    end
    entry_dep = live & (hazard_a | (ent_pair ? hazard_b : {W{1'b0}})
        | ((ent_a_fence || ent_a_modload) ? {W{1'b1}} : {W{1'b0}}));
  end

  // finish events
  reg [W-1:0] cancel_mask;
  reg [W-1:0] fence_done;
  reg [W-1:0] done_mask;
  reg [W-1:0] poison_mask [0:1];
  reg [W-1:0] mark_mask;

  always @(*) begin
    for (i = 0; i < W; i = i + 1) begin
      cancel_mask[i] = leave_failing && valid_reg[i] && !issued_reg[i] && !finished_reg[i]
          && ring_reg[i] == leave_ring && older_reg[i][leave_slot];
    end
    fence_done = valid_reg & fence_reg & ready_reg & ~finished_reg & ~cancel_mask;
    done_mask = done_valid ? ({{(W - 1) {1'b0}}, 1'b1} << done_slot) : {W{1'b0}};
    poison_mask[0] = poison_valid[0] ? ({{(W - 1) {1'b0}}, 1'b1} << poison_slot[SLOT_W-1:0])
        : {W{1'b0}};
    poison_mask[1] = poison_valid[1] ? ({{(W - 1) {1'b0}}, 1'b1} << poison_slot[2*SLOT_W-1:SLOT_W])
        : {W{1'b0}};
    mark_mask = (mark_valid ? ({{(W - 1) {1'b0}}, 1'b1} << mark_slot) : {W{1'b0}})
        | (mark_pair_valid ? ({{(W - 1) {1'b0}}, 1'b1} << mark_pair_slot) : {W{1'b0}});
  end

  wire [W-1:0] entry_finished = (a_ok ? {W{1'b0}} : a_mask) | (b_ok ? {W{1'b0}} : b_mask)
      | ((ent_pair && !(a_ok && b_ok)) ? (a_mask | b_mask) : {W{1'b0}});
  wire [W-1:0] valid_next = (valid_reg & ~leave_mask) | a_mask | b_mask;
  wire [W-1:0] finished_next = ((finished_reg | cancel_mask | fence_done | done_mask
      | poison_mask[0] | poison_mask[1]) & ~a_mask & ~b_mask) | entry_finished;
  wire [W-1:0] issued_next = ((issued_reg | mark_mask | fence_done) & ~a_mask & ~b_mask);

  reg [W-1:0] dep_next[0:W-1];
  reg [W-1:0] ready_next;

  always @(*) begin
    for (i = 0; i < W; i = i + 1) begin
      if (a_mask[i] || b_mask[i]) begin
        dep_next[i] = (a_ok && (b_ok || !ent_pair)) ? entry_dep : {W{1'b0}};
      end else begin
        dep_next[i] = dep_reg[i] & ~leave_mask;
      end
      ready_next[i] = valid_next[i] && !finished_next[i] && !issued_next[i]
          && (dep_next[i] == {W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {W{1'b0}};
      finished_reg <= {W{1'b0}};
      issued_reg <= {W{1'b0}};
      queued_reg <= {W{1'b0}};
      ready_reg <= {W{1'b0}};
      pair_reg <= {W{1'b0}};
      for (i = 0; i < W; i = i + 1) begin
        dep_reg[i]   <= {W{1'b0}};
        older_reg[i] <= {W{1'b0}};
      end
    end else begin
      valid_reg <= valid_next;
      finished_reg <= finished_next;
      issued_reg <= issued_next;
      ready_reg <= ready_next;
      queued_reg <= (queued_reg & ~queue_pop)
          | ((a_ok && (ent_a_unit != `DBF_UNIT_CP) && (!ent_pair || b_ok)) ? a_mask : {W{1'b0}})
          | ((a_ok && b_ok) ? b_mask : {W{1'b0}});
      for (i = 0; i < W; i = i + 1) begin
        dep_reg[i] <= dep_next[i];
        if (a_mask[i]) begin
          older_reg[i] <= live;
        end else if (b_mask[i]) begin
          older_reg[i] <= live | a_mask;
        end else begin
          older_reg[i] <= older_reg[i] & ~leave_mask;
        end
      end
      if (enter_a) begin
        pair_reg[slot_a] <= ent_pair;
      end
      if (enter_b) begin
        pair_reg[slot_b] <= 1'b1;
      end
      if (leave_valid_reg && leave_pair) begin
        pair_reg[leave_partner] <= 1'b0;
      end
    end
  end

  // entry fields and finish status
  wire a_barrier = a_ok && (ent_a_fence || ent_a_modload);

  always @(posedge clk) begin
    if (enter_a) begin
      producer_reg[slot_a] <= ent_pair;
      consumer_reg[slot_a] <= 1'b0;
      fence_reg[slot_a] <= ent_a_fence;
      barrier_reg[slot_a] <= a_barrier;
      modload_reg[slot_a] <= ent_a_modload;
      poisonable_reg[slot_a] <= ent_a_poisonable;
      partner_reg[slot_a] <= slot_b;
      unit_reg[slot_a] <= ent_a_unit;
      ring_reg[slot_a] <= ent_ring;
      ranges_reg[slot_a] <= a_ok ? ent_a_ranges : {RANGES_W{1'b0}};
    end
    if (enter_b) begin
      producer_reg[slot_b] <= 1'b0;
      consumer_reg[slot_b] <= 1'b1;
      fence_reg[slot_b] <= 1'b0;
      barrier_reg[slot_b] <= 1'b0;
      modload_reg[slot_b] <= 1'b0;
      poisonable_reg[slot_b] <= 1'b0;
      partner_reg[slot_b] <= slot_a;
      unit_reg[slot_b] <= ent_b_unit;
      ring_reg[slot_b] <= ent_ring;
      ranges_reg[slot_b] <= b_ok ? ent_b_ranges : {RANGES_W{1'b0}};
    end
    for (i = 0; i < W; i = i + 1) begin
      if (a_mask[i]) begin
        status_reg[i] <= a_status;
      end else if (b_mask[i]) begin
        status_reg[i] <= b_status;
      end else if (done_mask[i]) begin
        status_reg[i] <= done_status;
      end else if (poison_mask[0][i]) begin
        status_reg[i] <= poison_status[`DBF_STATUS_W-1:0];
      end else if (poison_mask[1][i]) begin
        status_reg[i] <= poison_status[2*`DBF_STATUS_W-1:`DBF_STATUS_W];
      end else if (cancel_mask[i]) begin
        status_reg[i] <= `DBF_ST_CANCELLED;
      end else if (leave_valid_reg && leave_pair && leave_failing && i[SLOT_W-1:0] == leave_partner
                   && status_reg[i] == `DBF_ST_OK) begin
        status_reg[i] <= `DBF_ST_CHAIN_PARTNER;
      end
    end
  end

  // records
  dbf_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(W)
  ) u_record_a (
      .clk(clk),
      .sleep(1'b0),
      .rd_en(leave_pick_valid),
      .rd_addr(leave_pick),
      .rd_data(rec_a_data),
      .wr_en(enter_a),
      .wr_addr(slot_a),
      .wr_data({ent_a_instr[`DBF_F_TAG], ent_a_index, ent_a_instr[`DBF_F_OPCODE], ent_a_seq})
  );

  dbf_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(W)
  ) u_record_b (
      .clk(clk),
      .sleep(1'b0),
      .rd_en(leave_pick_valid),
      .rd_addr(leave_pick),
      .rd_data(rec_b_data),
      .wr_en(enter_b),
      .wr_addr(slot_b),
      .wr_data({ent_b_instr[`DBF_F_TAG], ent_b_index, ent_b_instr[`DBF_F_OPCODE], ent_b_seq})
  );

  // leave choice, round robin over finished slots
  // the ready bits are taken from the state of the cycle before, because the
  // partner lookup and the round robin together do not fit one cycle at 64
  // slots. A slot stays ready until it leaves, so a stale bit is only late.
  // The slot picked in a cycle is dropped from the bits in the same edge,
  // from the one-hot form of the pick, so that the wide leave mask stays out
  // of the choice.
  always @(*) begin
    for (i = 0; i < W; i = i + 1) begin
      leave_found[i] = valid_reg[i] && finished_reg[i] && !queued_reg[i]
          && (!pair_reg[i] || finished_reg[partner_reg[i]]);
    end
  end

  // the pick is formed in one-hot form, the first ready slot at or above
  // the pointer or else the first ready slot, then encoded by OR trees, so
  // that no part of it is a chain over the 64 slots
  reg [W-1:0] leave_pick_select;

  always @(*) begin
    leave_ready = leave_ready_reg;
    leave_upper = leave_ready & ({W{1'b1}} << leave_rr_reg);
    leave_pick_valid = (leave_ready != {W{1'b0}}) && (cpl_room > {1'b0, leave_valid_reg});
  end

  wire [W-1:0] leave_upper_first = leave_upper & (~leave_upper + 1'b1);
  wire [W-1:0] leave_ready_first = leave_ready & (~leave_ready + 1'b1);
  wire [W-1:0] leave_first = (leave_upper != {W{1'b0}}) ? leave_upper_first : leave_ready_first;
  wire [W-1:0] leave_taken = leave_pick_valid ? leave_first : {W{1'b0}};

  always @(*) begin
    for (j = 0; j < SLOT_W; j = j + 1) begin
      for (i = 0; i < W; i = i + 1) begin
        leave_pick_select[i] = leave_first[i] && ((i >> j) & 1) != 0;
      end
      leave_pick[j] = |leave_pick_select;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      leave_ready_reg <= {W{1'b0}};
    end else begin
      leave_ready_reg <= leave_found & ~leave_mask & ~leave_taken;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      leave_valid_reg <= 1'b0;
      leave_rr_reg <= {SLOT_W{1'b0}};
    end else begin
      leave_valid_reg <= leave_pick_valid;
      if (leave_pick_valid) begin
        leave_rr_reg <= leave_pick + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (leave_pick_valid) begin
      leave_slot_reg <= leave_pick;
    end
  end

  // free slot choice for the next entry
  reg [SLOT_W-1:0] low_next;
  reg [SLOT_W-1:0] high_next;

  always @(*) begin
    low_next  = {SLOT_W{1'b0}};
    high_next = {SLOT_W{1'b0}};
    for (i = W - 1; i >= 0; i = i - 1) begin
      if (!valid_next[i]) begin
        low_next = i[SLOT_W-1:0];
      end
    end
    for (i = 0; i < W; i = i + 1) begin
      if (!valid_next[i]) begin
        high_next = i[SLOT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      free_low_reg  <= {SLOT_W{1'b0}};
      free_high_reg <= W[SLOT_W-1:0] - 1'b1;
    end else begin
      free_low_reg  <= low_next;
      free_high_reg <= high_next;
    end
  end

  // occupancy and failing rings
  reg [`DBF_NUM_RINGS-1:0] block_next;

  always @(*) begin
    block_next = {`DBF_NUM_RINGS{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      if (valid_reg[i] && finished_reg[i] && failing(status_reg[i])) begin
        block_next[ring_reg[i]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= 7'd0;
      block_reg <= {`DBF_NUM_RINGS{1'b0}};
      for (r = 0; r < `DBF_NUM_RINGS; r = r + 1) begin
        ring_count_reg[r] <= 7'd0;
      end
    end else begin
      count_reg <= count_reg + {6'd0, enter_a} + {6'd0, enter_b} - {6'd0, leave_valid_reg};
      block_reg <= block_next;
      for (r = 0; r < `DBF_NUM_RINGS; r = r + 1) begin
        ring_count_reg[r] <= ring_count_reg[r]
            + ((ent_ring == r[1:0]) ? ({6'd0, enter_a} + {6'd0, enter_b}) : 7'd0)
            - ((leave_valid_reg && leave_ring == r[1:0]) ? 7'd1 : 7'd0);
      end
    end
  end

  // outputs
  genvar g;
  generate
    for (g = 0; g < W; g = g + 1) begin : g_slot_out
      assign slot_partner[g*SLOT_W+:SLOT_W] = partner_reg[g];
      assign slot_unit[g*`DBF_UNIT_W+:`DBF_UNIT_W] = unit_reg[g];
      assign slot_ring[g*2+:2] = ring_reg[g];
      assign slot_ranges[g*RANGES_W+:RANGES_W] = ranges_reg[g];
    end
    for (g = 0; g < `DBF_NUM_UNITS; g = g + 1) begin : g_push
      assign queue_push[g] = (g != 0) && ((a_ok && (!ent_pair || b_ok) && enter_a
          && ent_a_unit == g) || (a_ok && b_ok && enter_b && ent_b_unit == g));
      assign queue_push_slot[g*SLOT_W+:SLOT_W] = (enter_b && ent_b_unit == g) ? slot_b : slot_a;
      assign queue_push_partner[g*PARTNER_W+:PARTNER_W] = (enter_b && ent_b_unit == g)
          ? {ent_a_unit, slot_a} : {ent_b_unit, slot_b};
    end
    for (g = 0; g < `DBF_NUM_RINGS; g = g + 1) begin : g_ring_out
      assign ring_in_window[g] = (ring_count_reg[g] != 7'd0);
    end
  endgenerate

  assign slot_ready = ready_reg;
  assign slot_finished = finished_reg;
  assign slot_pair = pair_reg;
  assign slot_producer = producer_reg;
  assign ring_block = block_reg;

  assign ram_a_write = enter_a;
  assign ram_a_slot = slot_a;
  assign ram_a_instr = ent_a_instr;
  assign ram_b_write = enter_b;
  assign ram_b_slot = slot_b;
  assign ram_b_instr = ent_b_instr;

  assign enter_valid = ent_valid;
  assign enter_ring = ent_ring;
  assign enter_count = ent_pair ? 2'd2 : 2'd1;
  assign enter_head_valid = ent_valid && ent_head_advance;
  assign enter_head_next = ent_head_next;

  assign halt_valid = leave_failing;
  assign halt_ring = leave_ring;
  assign halt_status = leave_status;
  assign halt_index = leave_record[32+`DBF_OP_W+:`DBF_RING_INDEX_W];
  assign modload_left = leave_valid_reg && modload_reg[leave_slot];

  wire [ RANGES_W-1:0] leave_ranges = ranges_reg[leave_slot];
  wire [4*RANGE_W-1:0] leave_writes = leave_ranges[RANGES_W-1:6*RANGE_W];
  wire [6*RANGE_W-1:0] leave_reads_unused = leave_ranges[6*RANGE_W-1:0];
  assign update_valid = leave_valid_reg && ((leave_status == `DBF_ST_OK)
      || (leave_failing && poisonable_reg[leave_slot] && issued_reg[leave_slot]));
  assign update_set = (leave_status != `DBF_ST_OK);
  assign update_ranges = leave_writes;

  assign rec_valid = leave_valid_reg;
  assign {rec_tag, rec_index, rec_opcode, rec_seq} = leave_record;
  assign rec_ring = leave_ring;
  assign rec_status = leave_status;

  assign window_count = count_reg;

endmodule
