`include "dbf_defs.vh"

module dbf_cp_issue #(
    parameter WINDOW_DEPTH = `DBF_WINDOW_DEPTH_FULL,
    parameter RANGE_W = 11,
    parameter [`DBF_NUM_UNITS-1:0] UNITS_PRESENT = {`DBF_NUM_UNITS{1'b1}}
) (
    input wire clk,
    input wire rst,

    input  wire [                          `DBF_NUM_UNITS-1:0] queue_push,
    input  wire [              `DBF_NUM_UNITS*`DBF_SLOT_W-1:0] queue_push_slot,
    input  wire [`DBF_NUM_UNITS*(`DBF_SLOT_W+`DBF_UNIT_W)-1:0] queue_push_partner,
    output wire [                            WINDOW_DEPTH-1:0] queue_pop,

    input wire                    ram_a_write,
    input wire [ `DBF_SLOT_W-1:0] ram_a_slot,
    input wire [`DBF_INSTR_W-1:0] ram_a_instr,
    input wire                    ram_b_write,
    input wire [ `DBF_SLOT_W-1:0] ram_b_slot,
    input wire [`DBF_INSTR_W-1:0] ram_b_instr,

    input wire [            WINDOW_DEPTH-1:0] slot_ready,
    input wire [            WINDOW_DEPTH-1:0] slot_finished,
    input wire [            WINDOW_DEPTH-1:0] slot_pair,
    input wire [            WINDOW_DEPTH-1:0] slot_producer,
    input wire [WINDOW_DEPTH*`DBF_SLOT_W-1:0] slot_partner,
    input wire [WINDOW_DEPTH*`DBF_UNIT_W-1:0] slot_unit,
    input wire [          WINDOW_DEPTH*2-1:0] slot_ring,
    input wire [ WINDOW_DEPTH*10*RANGE_W-1:0] slot_ranges,
    input wire [          `DBF_NUM_RINGS-1:0] ring_block,

    output wire                   mark_valid,
    output wire [`DBF_SLOT_W-1:0] mark_slot,
    output wire                   mark_pair_valid,
    output wire [`DBF_SLOT_W-1:0] mark_pair_slot,

    output wire [20*RANGE_W-1:0] check_ranges,
    input  wire [           9:0] check_hit,

    output wire [                1:0] poison_valid,
    output wire [  2*`DBF_SLOT_W-1:0] poison_slot,
    output wire [2*`DBF_STATUS_W-1:0] poison_status,

    output wire                     done_valid,
    output wire [  `DBF_SLOT_W-1:0] done_slot,
    output wire [`DBF_STATUS_W-1:0] done_status,

    output wire [             `DBF_NUM_UNITS-1:0] m_issue_valid,
    input  wire [             `DBF_NUM_UNITS-1:0] m_issue_ready,
    output wire [`DBF_NUM_UNITS*`DBF_INSTR_W-1:0] m_issue_instr,
    output wire [ `DBF_NUM_UNITS*`DBF_SLOT_W-1:0] m_issue_slot,
    output wire [             `DBF_NUM_UNITS-1:0] m_issue_chain_in,
    output wire [             `DBF_NUM_UNITS-1:0] m_issue_chain_out,

    input  wire [              `DBF_NUM_UNITS-1:0] s_done_valid,
    output wire [              `DBF_NUM_UNITS-1:0] s_done_ready,
    input  wire [  `DBF_NUM_UNITS*`DBF_SLOT_W-1:0] s_done_slot,
    input  wire [`DBF_NUM_UNITS*`DBF_STATUS_W-1:0] s_done_status,

    output wire                      chain_route_valid,
    output wire [   `DBF_UNIT_W-1:0] chain_route_producer,
    output wire [   `DBF_UNIT_W-1:0] chain_route_consumer,
    input  wire [`DBF_NUM_UNITS-1:0] chain_out_room,
    input  wire [`DBF_NUM_UNITS-1:0] chain_in_room,

    input  wire [`DBF_NUM_UNITS-1:0] unit_clock_ready,
    output wire [`DBF_NUM_UNITS-1:0] unit_lookahead,
    output wire [`DBF_NUM_UNITS-1:0] unit_busy,
    output wire                      issue_idle
);

  localparam W = WINDOW_DEPTH;
  localparam U = `DBF_NUM_UNITS;
  localparam SLOT_W = `DBF_SLOT_W;
  localparam UNIT_W = `DBF_UNIT_W;
  localparam ISSUE_DEPTH = 4;
  localparam ISSUE_COUNT_W = 3;
  localparam ISSUE_W = `DBF_INSTR_W + SLOT_W + UNIT_W + 2;
  localparam BUSY_W = 7;
  localparam PARTNER_W = SLOT_W + UNIT_W;

  integer u;
  integer k;

  function automatic [UNIT_W-1:0] rotate;
    input [UNIT_W-1:0] start;
    input [UNIT_W-1:0] offset;
    reg [UNIT_W:0] sum;
    begin
      sum = {1'b0, start} + {1'b0, offset};
      rotate = (sum >= U) ? sum[UNIT_W-1:0] - U[UNIT_W-1:0] : sum[UNIT_W-1:0];
    end
  endfunction

  // per-unit queues of waiting slots in window order, with the head's pair
  // partner and the partner's unit held beside it
  wire [U-1:0] head_valid;
  wire [SLOT_W-1:0] head[0:U-1];
  wire [SLOT_W-1:0] head_partner[0:U-1];
  wire [UNIT_W-1:0] head_partner_unit[0:U-1];
  wire [U-1:0] head_pop;
  wire [U-1:0] issue_empty;

  genvar g;
  generate
    for (g = 0; g < U; g = g + 1) begin : g_unit
      if (g != 0 && UNITS_PRESENT[g]) begin : g_present
        wire [SLOT_W-1:0] next_slot;
        wire [SLOT_W-1:0] next_partner = slot_partner[next_slot*SLOT_W+:SLOT_W];
        wire [UNIT_W-1:0] next_partner_unit = slot_unit[next_partner*UNIT_W+:UNIT_W];

        dbf_cp_queue #(
            .DEPTH(W),
            .SLOT_W(SLOT_W),
            .PARTNER_W(PARTNER_W)
        ) u_queue (
            .clk(clk),
            .rst(rst),
            .push(queue_push[g]),
            .push_slot(queue_push_slot[g*SLOT_W+:SLOT_W]),
            .push_partner(queue_push_partner[g*PARTNER_W+:PARTNER_W]),
            .next_slot(next_slot),
            .next_partner({next_partner_unit, next_partner}),
            .head_valid(head_valid[g]),
            .head_slot(head[g]),
            .head_partner({head_partner_unit[g], head_partner[g]}),
            .pop(head_pop[g])
        );
      end else begin : g_absent
        // unit 0 and absent units have no queue, and their port bits are constant
        wire [SLOT_W+PARTNER_W+2:0] port_unused = {
          queue_push[g],
          queue_push_slot[g*SLOT_W+:SLOT_W],
          queue_push_partner[g*PARTNER_W+:PARTNER_W],
          m_issue_ready[g],
          head_pop[g]
        };
        assign head_valid[g] = 1'b0;
        assign head[g] = {SLOT_W{1'b0}};
        assign head_partner[g] = {SLOT_W{1'b0}};
        assign head_partner_unit[g] = {UNIT_W{1'b0}};
      end
    end
  endgenerate

  // select stage registers
  reg s1_valid_reg;
  reg s1_pair_reg;
  reg [UNIT_W-1:0] s1_unit_reg;
  reg [UNIT_W-1:0] s1_unit2_reg;
  reg [SLOT_W-1:0] s1_slot_reg;
  reg [SLOT_W-1:0] s1_slot2_reg;
  reg s2_valid_reg;
  reg s2_pair_reg;
  reg [UNIT_W-1:0] s2_unit_reg;
  reg [UNIT_W-1:0] s2_unit2_reg;
  reg [SLOT_W-1:0] s2_slot_reg;
  reg [SLOT_W-1:0] s2_slot2_reg;
  reg [10*RANGE_W-1:0] s2_spans_reg;
  reg [10*RANGE_W-1:0] s2_spans2_reg;
  reg [U-1:0] rr_mask_reg;

  // slots of a unit still between select and its issue queue
  reg [U-1:0] in_flight;
  reg [U-1:0] credit_ok;

  always @(*) begin
    for (u = 0; u < U; u = u + 1) begin
      in_flight[u] = (s1_valid_reg && (s1_unit_reg == u[UNIT_W-1:0] || (s1_pair_reg && s1_unit2_reg == u[UNIT_W-1:0])))
          || (s2_valid_reg && (s2_unit_reg == u[UNIT_W-1:0] || (s2_pair_reg && s2_unit2_reg == u[UNIT_W-1:0])));
    end
  end

  // candidates, from the registered heads
  reg [U-1:0] candidate;
  reg [U-1:0] dead;
  reg [U-1:0] head_pair;
  reg [SLOT_W-1:0] h;
  reg [SLOT_W-1:0] p;
  reg [UNIT_W-1:0] v;

  always @(*) begin
    for (u = 0; u < U; u = u + 1) begin
      h = head[u];
      p = head_partner[u];
      v = head_partner_unit[u];
      head_pair[u] = slot_pair[h];
      dead[u] = head_valid[u] && slot_finished[h];
      candidate[u] = head_valid[u] && slot_ready[h] && !ring_block[slot_ring[h*2+:2]]
          && unit_clock_ready[u] && credit_ok[u];
      if (slot_pair[h]) begin
        candidate[u] = candidate[u] && slot_producer[h] && head_valid[v] && head[v] == p
            && slot_ready[p] && unit_clock_ready[v] && issue_empty[u] && issue_empty[v]
            && !in_flight[u] && !in_flight[v] && chain_out_room[u] && chain_in_room[v];
      end
    end
  end

  // round robin, lowest candidate at or above the pointer, else lowest overall
  wire [U-1:0] upper = candidate & rr_mask_reg;
  wire [U-1:0] pool = (upper != {U{1'b0}}) ? upper : candidate;
  wire [U-1:0] select_grant = pool & (~pool + 1'b1);
  wire select_valid = (candidate != {U{1'b0}});

  reg [UNIT_W-1:0] select_unit;
  reg select_pair;
  reg [SLOT_W-1:0] select_slot;
  reg [SLOT_W-1:0] select_slot2;
  reg [UNIT_W-1:0] select_unit2;

  always @(*) begin
    select_unit  = {UNIT_W{1'b0}};
    select_pair  = 1'b0;
    select_slot  = {SLOT_W{1'b0}};
    select_slot2 = {SLOT_W{1'b0}};
    select_unit2 = {UNIT_W{1'b0}};
    for (u = 0; u < U; u = u + 1) begin
      select_unit  = select_unit | (select_grant[u] ? u[UNIT_W-1:0] : {UNIT_W{1'b0}});
      select_pair  = select_pair | (select_grant[u] && head_pair[u]);
      select_slot  = select_slot | (select_grant[u] ? head[u] : {SLOT_W{1'b0}});
      select_slot2 = select_slot2 | (select_grant[u] ? head_partner[u] : {SLOT_W{1'b0}});
      select_unit2 = select_unit2 | (select_grant[u] ? head_partner_unit[u] : {UNIT_W{1'b0}});
    end
  end

  // a chosen pair also pops its consumer
  reg [W-1:0] pop_mask;
  reg [U-1:0] pop;

  always @(*) begin
    pop_mask = {W{1'b0}};
    for (u = 0; u < U; u = u + 1) begin
      pop[u] = dead[u] || select_grant[u];
      for (k = 0; k < U; k = k + 1) begin
        if (select_grant[k] && head_pair[k] && head_partner_unit[k] == u[UNIT_W-1:0]) begin
          pop[u] = 1'b1;
        end
      end
      if (pop[u]) begin
        pop_mask = pop_mask | ({{(W - 1) {1'b0}}, 1'b1} << head[u]);
      end
    end
  end

  assign head_pop = pop;
  assign queue_pop = pop_mask;
  assign mark_valid = select_valid;
  assign mark_slot = select_slot;
  assign mark_pair_valid = select_valid && select_pair;
  assign mark_pair_slot = select_slot2;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      rr_mask_reg  <= {U{1'b1}};
    end else begin
      s1_valid_reg <= select_valid;
      s2_valid_reg <= s1_valid_reg;
      if (select_valid) begin
        rr_mask_reg <= ~(select_grant | (select_grant - 1'b1));
      end
    end
  end

  always @(posedge clk) begin
    s1_pair_reg   <= select_pair;
    s1_unit_reg   <= select_unit;
    s1_unit2_reg  <= select_unit2;
    s1_slot_reg   <= select_slot;
    s1_slot2_reg  <= select_slot2;
    s2_pair_reg   <= s1_pair_reg;
    s2_unit_reg   <= s1_unit_reg;
    s2_unit2_reg  <= s1_unit2_reg;
    s2_slot_reg   <= s1_slot_reg;
    s2_slot2_reg  <= s1_slot2_reg;
    s2_spans_reg  <= slot_ranges[s1_slot_reg*10*RANGE_W+:10*RANGE_W];
    s2_spans2_reg <= slot_ranges[s1_slot2_reg*10*RANGE_W+:10*RANGE_W];
  end

  // instructions, single or producer in copy a, consumer in copy b
  wire [`DBF_INSTR_W-1:0] instr_a;
  wire [`DBF_INSTR_W-1:0] instr_b;

  dbf_ram_1r1w #(
      .WIDTH(`DBF_INSTR_W),
      .DEPTH(W)
  ) u_instr_a (
      .clk(clk),
      .sleep(1'b0),
      .rd_en(s1_valid_reg),
      .rd_addr(s1_slot_reg),
      .rd_data(instr_a),
      .wr_en(ram_a_write),
      .wr_addr(ram_a_slot),
      .wr_data(ram_a_instr)
  );

  dbf_ram_1r1w #(
      .WIDTH(`DBF_INSTR_W),
      .DEPTH(W)
  ) u_instr_b (
      .clk(clk),
      .sleep(1'b0),
      .rd_en(s1_valid_reg && s1_pair_reg),
      .rd_addr(s1_slot2_reg),
      .rd_data(instr_b),
      .wr_en(ram_b_write),
      .wr_addr(ram_b_slot),
      .wr_data(ram_b_instr)
  );

  // poison check and push
  // Ranges are SRC0 to SRC2, then DST0 and DST1. The destinations count as
  // reads only under ACC, which decode allows on KSIP alone.
  assign check_ranges = {s2_spans2_reg, s2_spans_reg};
  wire hit_a = (check_hit[2:0] != 3'd0) || (instr_a[`DBF_F_ACC] && check_hit[4:3] != 2'd0);
  wire hit_b = s2_pair_reg
      && ((check_hit[7:5] != 3'd0) || (instr_b[`DBF_F_ACC] && check_hit[9:8] != 2'd0));
  wire poisoned = hit_a || hit_b;
  wire push_ok = s2_valid_reg && !poisoned;

  assign poison_valid = {s2_valid_reg && s2_pair_reg && poisoned, s2_valid_reg && poisoned};
  assign poison_slot = {s2_slot2_reg, s2_slot_reg};
  assign poison_status = {
    hit_b ? `DBF_ST_POISONED : `DBF_ST_CHAIN_PARTNER,
    hit_a ? `DBF_ST_POISONED : `DBF_ST_CHAIN_PARTNER
  };

  reg chain_valid_reg;
  reg [UNIT_W-1:0] chain_producer_reg;
  reg [UNIT_W-1:0] chain_consumer_reg;

  always @(posedge clk) begin
    if (rst) begin
      chain_valid_reg <= 1'b0;
    end else begin
      chain_valid_reg <= push_ok && s2_pair_reg;
    end
  end

  always @(posedge clk) begin
    chain_producer_reg <= s2_unit_reg;
    chain_consumer_reg <= s2_unit2_reg;
  end

  assign chain_route_valid = chain_valid_reg;
  assign chain_route_producer = chain_producer_reg;
  assign chain_route_consumer = chain_consumer_reg;

  // issue queues toward the units
  wire [ISSUE_COUNT_W-1:0] issue_count[0:U-1];
  wire [U-1:0] queued;
  wire [U-1:0] half;
  wire [UNIT_W-1:0] partner_of[0:U-1];
  reg [U-1:0] partner_ready;

  // the halves of a pair transfer together, so each waits for the other unit's ready
  always @(*) begin
    for (u = 0; u < U; u = u + 1) begin
      partner_ready[u] = 1'b0;
      if (partner_of[u] < U) begin
        partner_ready[u] = queued[partner_of[u]] && m_issue_ready[partner_of[u]];
      end
    end
  end

  generate
    for (g = 0; g < U; g = g + 1) begin : g_issue
      if (g != 0 && UNITS_PRESENT[g]) begin : g_present
        wire push_first = push_ok && s2_unit_reg == g;
        wire push_second = push_ok && s2_pair_reg && s2_unit2_reg == g;
        wire [ISSUE_W-1:0] push_data = push_second ? {instr_b, s2_slot2_reg, s2_unit_reg, 2'b01}
            : {instr_a, s2_slot_reg, s2_unit2_reg, s2_pair_reg, 1'b0};
        wire push_ready_unused;
        wire [ISSUE_W-1:0] issue_data;
        wire offer = queued[g] && (!half[g] || partner_ready[g]);

        dbf_fifo #(
            .WIDTH(ISSUE_W),
            .DEPTH(ISSUE_DEPTH)
        ) u_issue (
            .clk(clk),
            .rst(rst),
            .s_valid(push_first || push_second),
            .s_ready(push_ready_unused),
            .s_data(push_data),
            .m_valid(queued[g]),
            .m_ready(m_issue_ready[g] && offer),
            .m_data(issue_data),
            .count(issue_count[g])
        );

        assign m_issue_valid[g] = offer;
        assign m_issue_instr[g*`DBF_INSTR_W+:`DBF_INSTR_W] = issue_data[ISSUE_W-1-:`DBF_INSTR_W];
        assign m_issue_slot[g*SLOT_W+:SLOT_W] = issue_data[2+UNIT_W+:SLOT_W];
        assign partner_of[g] = issue_data[2+:UNIT_W];
        assign half[g] = issue_data[1] || issue_data[0];
        assign m_issue_chain_out[g] = issue_data[1];
        assign m_issue_chain_in[g] = issue_data[0];
      end else begin : g_absent
        wire pair_unused = half[g] || partner_ready[g];
        assign queued[g] = 1'b0;
        assign half[g] = 1'b0;
        assign partner_of[g] = {UNIT_W{1'b0}};
        assign m_issue_valid[g] = 1'b0;
        assign m_issue_instr[g*`DBF_INSTR_W+:`DBF_INSTR_W] = {`DBF_INSTR_W{1'b0}};
        assign m_issue_slot[g*SLOT_W+:SLOT_W] = {SLOT_W{1'b0}};
        assign m_issue_chain_out[g] = 1'b0;
        assign m_issue_chain_in[g] = 1'b0;
        assign issue_count[g] = {ISSUE_COUNT_W{1'b0}};
      end
      assign issue_empty[g] = (issue_count[g] == {ISSUE_COUNT_W{1'b0}});
    end
  endgenerate

  reg [ISSUE_COUNT_W:0] committed;

  always @(*) begin
    for (u = 0; u < U; u = u + 1) begin
      committed = {1'b0, issue_count[u]}
          + {{ISSUE_COUNT_W{1'b0}}, s1_valid_reg && (s1_unit_reg == u[UNIT_W-1:0] || (s1_pair_reg && s1_unit2_reg == u[UNIT_W-1:0]))}
          + {{ISSUE_COUNT_W{1'b0}}, s2_valid_reg && (s2_unit_reg == u[UNIT_W-1:0] || (s2_pair_reg && s2_unit2_reg == u[UNIT_W-1:0]))};
      credit_ok[u] = (committed < ISSUE_DEPTH);
    end
  end

  // done reports, one per cycle
  reg [U-1:0] grant;
  reg [3:0] done_rr_reg;
  reg done_valid_reg;
  reg [SLOT_W-1:0] done_slot_reg;
  reg [`DBF_STATUS_W-1:0] done_status_reg;
  reg [UNIT_W-1:0] done_unit_reg;
  reg [UNIT_W-1:0] grant_unit;
  wire [U-1:0] done_request = s_done_valid & UNITS_PRESENT & ~{{(U - 1) {1'b0}}, 1'b1};

  always @(*) begin
    grant = {U{1'b0}};
    grant_unit = done_rr_reg;
    for (u = U - 1; u >= 0; u = u - 1) begin
      if (done_request[rotate(done_rr_reg, u[UNIT_W-1:0])]) begin
        grant_unit = rotate(done_rr_reg, u[UNIT_W-1:0]);
      end
    end
    if (done_request != {U{1'b0}}) begin
      grant[grant_unit] = 1'b1;
    end
  end

  assign s_done_ready = rst ? {U{1'b0}} : grant;

  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg <= 1'b0;
      done_rr_reg <= 4'd0;
    end else begin
      done_valid_reg <= (done_request != {U{1'b0}});
      if (done_request != {U{1'b0}}) begin
        done_rr_reg <= (grant_unit == U - 1) ? 4'd0 : grant_unit + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    done_slot_reg   <= s_done_slot[grant_unit*SLOT_W+:SLOT_W];
    done_status_reg <= s_done_status[grant_unit*`DBF_STATUS_W+:`DBF_STATUS_W];
    done_unit_reg   <= grant_unit;
  end

  assign done_valid  = done_valid_reg;
  assign done_slot   = done_slot_reg;
  assign done_status = done_status_reg;

  // unit activity
  reg [BUSY_W-1:0] busy_reg[0:U-1];

  always @(posedge clk) begin
    if (rst) begin
      for (u = 0; u < U; u = u + 1) begin
        busy_reg[u] <= {BUSY_W{1'b0}};
      end
    end else begin
      for (u = 0; u < U; u = u + 1) begin
        busy_reg[u] <= busy_reg[u]
            + {{(BUSY_W - 1) {1'b0}}, push_ok && (s2_unit_reg == u[UNIT_W-1:0] || (s2_pair_reg && s2_unit2_reg == u[UNIT_W-1:0]))}
            - {{(BUSY_W - 1) {1'b0}}, done_valid_reg && done_unit_reg == u[UNIT_W-1:0]};
      end
    end
  end

  generate
    for (g = 0; g < U; g = g + 1) begin : g_activity
      assign unit_lookahead[g] = head_valid[g];
      assign unit_busy[g] = (busy_reg[g] != {BUSY_W{1'b0}}) || in_flight[g];
    end
  endgenerate

  assign issue_idle = !s1_valid_reg && !s2_valid_reg && !done_valid_reg && !chain_valid_reg;

endmodule
