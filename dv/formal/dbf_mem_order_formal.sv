`include "dbf_defs.vh"

module dbf_mem_order_formal #(
    parameter int DEPTH = 2,
    parameter int TAG_W = 1
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   enter_valid,
    input logic                   enter_store,
    input logic [            3:0] enter_start,
    input logic [            3:0] enter_end,
    input logic [            1:0] enter_count,
    input logic [            1:0] load_desc_ready,
    input logic [            1:0] store_desc_ready,
    input logic [            1:0] load_done,
    input logic [      2*TAG_W-1:0] load_done_tag,
    input logic [            1:0] load_error,
    input logic [      2*TAG_W-1:0] load_error_tag,
    input logic [            1:0] store_done,
    input logic [      2*TAG_W-1:0] store_done_tag,
    input logic [            1:0] store_error,
    input logic [      2*TAG_W-1:0] store_error_tag,
    input logic [            3:0] error_resp,
    input logic                   done_free
);

  localparam int ADDR_W = `DBF_ADDR_W;
  localparam int ROW_W = 8;
  localparam int COUNT_W = 3;
  localparam int STEP_W = 32;
  localparam int ROW_STEP_W = 5;
  localparam int ENTRIES = 2 * DEPTH;

  // index s * DEPTH + t: stream s (0 loads, 1 stores), tag t
  logic [DEPTH-1:0] load_valid;
  logic [DEPTH-1:0] store_valid;
  logic [DEPTH*ADDR_W-1:0] load_start;
  logic [DEPTH*ADDR_W-1:0] load_end;
  logic [DEPTH*ADDR_W-1:0] store_start;
  logic [DEPTH*ADDR_W-1:0] store_end;
  logic [DEPTH-1:0] load_retire_mask;
  logic [DEPTH-1:0] store_retire_mask;
  logic [1:0] load_desc_valid;
  logic [1:0] store_desc_valid;
  logic [TAG_W-1:0] load_desc_tag;
  logic [TAG_W-1:0] store_desc_tag;
  logic load_finished;
  logic store_finished;
  logic [7:0] load_status;
  logic [7:0] store_status;
  logic load_retire;
  logic store_retire;
  logic turn;

  wire [ADDR_W-1:0] start_wide = {{(ADDR_W - 4) {1'b0}}, enter_start};
  wire [ADDR_W-1:0] end_wide = {{(ADDR_W - 4) {1'b0}}, enter_end};

  dbf_mem_stream #(
      .STORE     (0),
      .DEPTH     (DEPTH),
      .TAG_W     (TAG_W),
      .ROW_W     (ROW_W),
      .COUNT_W   (COUNT_W),
      .STEP_W    (STEP_W),
      .ROW_STEP_W(ROW_STEP_W)
  ) u_load (
      .clk                  (clk),
      .rst                  (rst),
      .s_enter_valid        (enter_valid && !enter_store),
      .s_enter_status       (8'h00),
      .s_enter_start        (start_wide),
      .s_enter_end          (end_wide),
      .s_enter_slot         ('0),
      .s_enter_mod          (1'b0),
      .s_enter_mod_index    ('0),
      .s_enter_row          ('0),
      .s_enter_count        ({1'b0, enter_count}),
      .s_enter_len          (4'd15),
      .s_enter_row_step     (5'd1),
      .s_enter_addr_step    (32'd1024),
      .m_entry_valid        (load_valid),
      .m_entry_start        (load_start),
      .m_entry_end          (load_end),
      .m_retire_mask        (load_retire_mask),
      .s_other_valid        (store_valid),
      .s_other_start        (store_start),
      .s_other_end          (store_end),
      .s_other_retire_mask  (store_retire_mask),
      .s_other_retire_status(store_status),
      .m_desc_valid         (load_desc_valid),
      .m_desc_ready         (load_desc_ready),
      .m_desc_addr          (),
      .m_desc_len           (),
      .m_desc_row           (),
      .m_desc_tag           (load_desc_tag),
      .m_mod_start          (),
      .m_mod_tag            (),
      .m_mod_addr           (),
      .m_mod_index          (),
      .s_mod_idle           (1'b0),
      .s_mod_finish         (1'b0),
      .s_mod_tag            ('0),
      .s_mod_status         (8'h00),
      .s_burst_done         (load_done),
      .s_burst_tag          (load_done_tag),
      .s_error              (load_error),
      .s_error_tag          (load_error_tag),
      .s_error_resp         (error_resp),
      .m_finished           (load_finished),
      .m_finished_slot      (),
      .m_finished_status    (load_status),
      .s_retire             (load_retire)
  );

  dbf_mem_stream #(
      .STORE     (1),
      .DEPTH     (DEPTH),
      .TAG_W     (TAG_W),
      .ROW_W     (ROW_W),
      .COUNT_W   (COUNT_W),
      .STEP_W    (STEP_W),
      .ROW_STEP_W(ROW_STEP_W)
  ) u_store (
      .clk                  (clk),
      .rst                  (rst),
      .s_enter_valid        (enter_valid && enter_store),
      .s_enter_status       (8'h00),
      .s_enter_start        (start_wide),
      .s_enter_end          (end_wide),
      .s_enter_slot         ('0),
      .s_enter_mod          (1'b0),
      .s_enter_mod_index    ('0),
      .s_enter_row          ('0),
      .s_enter_count        ({1'b0, enter_count}),
      .s_enter_len          (4'd15),
      .s_enter_row_step     (5'd1),
      .s_enter_addr_step    (32'd1024),
      .m_entry_valid        (store_valid),
      .m_entry_start        (store_start),
      .m_entry_end          (store_end),
      .m_retire_mask        (store_retire_mask),
      .s_other_valid        (load_valid),
      .s_other_start        (load_start),
      .s_other_end          (load_end),
      .s_other_retire_mask  (load_retire_mask),
      .s_other_retire_status(load_status),
      .m_desc_valid         (store_desc_valid),
      .m_desc_ready         (store_desc_ready),
      .m_desc_addr          (),
      .m_desc_len           (),
      .m_desc_row           (),
      .m_desc_tag           (store_desc_tag),
      .m_mod_start          (),
      .m_mod_tag            (),
      .m_mod_addr           (),
      .m_mod_index          (),
      .s_mod_idle           (1'b0),
      .s_mod_finish         (1'b0),
      .s_mod_tag            ('0),
      .s_mod_status         (8'h00),
      .s_burst_done         (store_done),
      .s_burst_tag          (store_done_tag),
      .s_error              (store_error),
      .s_error_tag          (store_error_tag),
      .s_error_resp         (error_resp),
      .m_finished           (store_finished),
      .m_finished_slot      (),
      .m_finished_status    (store_status),
      .s_retire             (store_retire)
  );

  // the report arbiter of the control block
  wire pick_store = store_finished && (!load_finished || turn);
  assign load_retire = done_free && load_finished && !pick_store;
  assign store_retire = done_free && pick_store;

  always_ff @(posedge clk) begin
    if (rst) turn <= 1'b0;
    else if (load_retire || store_retire) turn <= load_retire;
  end

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (rst);

  // reference state per entry
  logic [ENTRIES-1:0] held;
  logic [ENTRIES-1:0] older[ENTRIES];
  logic [3:0] range_start[ENTRIES];
  logic [3:0] range_end[ENTRIES];
  logic [2:0] owed[ENTRIES];
  logic [DEPTH-1:0] poisoned;
  logic [TAG_W-1:0] load_tail;
  logic [TAG_W-1:0] store_tail;
  logic [TAG_W-1:0] load_head;
  logic [TAG_W-1:0] store_head;

  function automatic logic overlap(int a, int b);
    return range_start[a] < range_end[b] && range_start[b] < range_end[a];
  endfunction

  // an older held entry of the listed streams overlaps entry e
  function automatic logic blocked(int e, logic loads, logic stores);
    logic hit = 1'b0;
    for (int x = 0; x < ENTRIES; x++)
      if (held[x] && older[x][e] && overlap(x, e) && ((x < DEPTH) ? loads : stores)) hit = 1'b1;
    return hit;
  endfunction

  // the table fills only while the control block has a free reservation
  always_comb
    if (enter_valid) assume ($countones({load_valid, store_valid}) < DEPTH);

  // reports only for bursts in flight, one per burst
  logic [2:0] load_owed_now [DEPTH];
  logic [2:0] store_owed_now[DEPTH];
  always_comb begin
    for (int t = 0; t < DEPTH; t++) begin
      load_owed_now[t]  = owed[t];
      store_owed_now[t] = owed[DEPTH+t];
    end
    for (int k = 0; k < 2; k++) begin
      if (load_done[k]) begin
        assume (load_owed_now[load_done_tag[k*TAG_W+:TAG_W]] != 3'd0);
        load_owed_now[load_done_tag[k*TAG_W+:TAG_W]] -= 3'd1;
      end
      if (store_done[k]) begin
        assume (store_owed_now[store_done_tag[k*TAG_W+:TAG_W]] != 3'd0);
        store_owed_now[store_done_tag[k*TAG_W+:TAG_W]] -= 3'd1;
      end
      if (load_error[k]) assume (owed[load_error_tag[k*TAG_W+:TAG_W]] != 3'd0);
      if (store_error[k]) assume (owed[DEPTH+store_error_tag[k*TAG_W+:TAG_W]] != 3'd0);
    end
  end

  wire load_burst = |(load_desc_valid & load_desc_ready);
  wire store_burst = |(store_desc_valid & store_desc_ready);
  wire load_offered = |load_desc_valid;
  wire store_offered = |store_desc_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      held <= '0;
      poisoned <= '0;
      load_tail <= '0;
      store_tail <= '0;
      load_head <= '0;
      store_head <= '0;
      for (int e = 0; e < ENTRIES; e++) owed[e] <= '0;
    end else begin
      for (int t = 0; t < DEPTH; t++) begin
        owed[t] <= load_owed_now[t] + 3'((load_burst && load_desc_tag == t) ? 1 : 0);
        owed[DEPTH+t] <= store_owed_now[t] + 3'((store_burst && store_desc_tag == t) ? 1 : 0);
      end
      if (enter_valid) begin
        automatic int e = enter_store ? DEPTH + int'(store_tail) : int'(load_tail);
        held[e] <= 1'b1;
        range_start[e] <= enter_start;
        range_end[e] <= enter_end;
        for (int x = 0; x < ENTRIES; x++) begin
          older[x][e] <= held[x] && !((x == int'(load_head) && load_retire)
              || (x == DEPTH + int'(store_head) && store_retire));
          older[e][x] <= 1'b0;
        end
        if (enter_store) store_tail <= store_tail + 1'b1;
        else begin
          load_tail <= load_tail + 1'b1;
          poisoned[load_tail] <= 1'b0;
        end
      end
      if (load_retire) begin
        held[load_head] <= 1'b0;
        load_head <= load_head + 1'b1;
      end
      if (store_retire) begin
        held[DEPTH+store_head] <= 1'b0;
        store_head <= store_head + 1'b1;
        if (store_status != 8'h00)
          for (int t = 0; t < DEPTH; t++)
            if (held[t] && older[DEPTH+store_head][t] && overlap(t, DEPTH + store_head))
              poisoned[t] <= 1'b1;
      end
    end
  end

  // order, bursts reported once, and a load behind a failed store stays idle
  always_comb begin
    if (!rst && started) begin
      if (load_offered) assert (!blocked(int'(load_desc_tag), 1'b0, 1'b1));
      if (store_offered) assert (!blocked(DEPTH + int'(store_desc_tag), 1'b1, 1'b1));
      if (load_retire) assert (owed[load_head] == 3'd0 && !blocked(int'(load_head), 1'b1, 1'b1));
      if (store_retire)
        assert (owed[DEPTH+store_head] == 3'd0 && !blocked(DEPTH + int'(store_head), 1'b1, 1'b1));
      if (load_offered) assert (!poisoned[load_desc_tag]);
      if (load_retire && poisoned[load_head]) assert (load_status != 8'h00);
    end
  end

  // table state of both streams, index 0 loads, 1 stores
  logic [DEPTH-1:0] table_valid[2];
  logic [DEPTH-1:0] table_gen_done[2];
  logic [TAG_W-1:0] table_head[2];
  logic [TAG_W-1:0] table_tail[2];
  logic [TAG_W-1:0] table_gen_ptr[2];
  logic [TAG_W-1:0] table_gen_tag[2];
  logic [TAG_W-1:0] table_desc_tag[2];
  logic table_gen_active[2];
  logic table_desc_valid[2];
  logic [COUNT_W-1:0] table_gen_left[2];
  logic [DEPTH-1:0] table_wait_own[2][DEPTH];
  logic [DEPTH-1:0] table_wait_other[2][DEPTH];
  logic [7:0] table_status[2][DEPTH];
  logic [COUNT_W-1:0] table_issued[2][DEPTH];
  logic [COUNT_W-1:0] table_done[2][DEPTH];
  logic [COUNT_W-1:0] table_count[2][DEPTH];
  logic [ADDR_W-1:0] table_start[2][DEPTH];
  logic [ADDR_W-1:0] table_end[2][DEPTH];
  logic [DEPTH-1:0] table_mod[2];

  always_comb begin
    table_valid[0] = u_load.entry_valid_reg;
    table_valid[1] = u_store.entry_valid_reg;
    table_gen_done[0] = u_load.entry_gen_done_reg;
    table_gen_done[1] = u_store.entry_gen_done_reg;
    table_head[0] = u_load.head_reg;
    table_head[1] = u_store.head_reg;
    table_tail[0] = u_load.tail_reg;
    table_tail[1] = u_store.tail_reg;
    table_gen_ptr[0] = u_load.gen_ptr_reg;
    table_gen_ptr[1] = u_store.gen_ptr_reg;
    table_gen_tag[0] = u_load.gen_tag_reg;
    table_gen_tag[1] = u_store.gen_tag_reg;
    table_desc_tag[0] = u_load.desc_tag_reg;
    table_desc_tag[1] = u_store.desc_tag_reg;
    table_gen_active[0] = u_load.gen_active_reg;
    table_gen_active[1] = u_store.gen_active_reg;
    table_desc_valid[0] = u_load.desc_valid_reg;
    table_desc_valid[1] = u_store.desc_valid_reg;
    table_gen_left[0] = u_load.gen_left_reg;
    table_gen_left[1] = u_store.gen_left_reg;
    table_mod[0] = u_load.entry_mod_reg;
    table_mod[1] = u_store.entry_mod_reg;
    for (int t = 0; t < DEPTH; t++) begin
      table_wait_own[0][t] = u_load.entry_wait_own_reg[t];
      table_wait_own[1][t] = u_store.entry_wait_own_reg[t];
      table_wait_other[0][t] = u_load.entry_wait_other_reg[t];
      table_wait_other[1][t] = u_store.entry_wait_other_reg[t];
      table_status[0][t] = u_load.entry_status_reg[t];
      table_status[1][t] = u_store.entry_status_reg[t];
      table_issued[0][t] = u_load.entry_issued_reg[t];
      table_issued[1][t] = u_store.entry_issued_reg[t];
      table_done[0][t] = u_load.entry_done_reg[t];
      table_done[1][t] = u_store.entry_done_reg[t];
      table_count[0][t] = u_load.entry_count_reg[t];
      table_count[1][t] = u_store.entry_count_reg[t];
      table_start[0][t] = u_load.entry_start_reg[t];
      table_start[1][t] = u_store.entry_start_reg[t];
      table_end[0][t] = u_load.entry_end_reg[t];
      table_end[1][t] = u_store.entry_end_reg[t];
    end
  end

  // place of a tag behind the head of its stream
  function automatic int place(int s, int t);
    logic [TAG_W-1:0] distance = TAG_W'(t) - table_head[s];
    return int'(distance);
  endfunction

  // Helper invariants for k-induction. They tie each table to the reference state: the queue
  // and generator pointers, the ranges, the wait bits against the older overlapping entries,
  // the burst counts against the reports owed, and the poisoned loads.
  always_comb begin
    if (started) begin
      assert ($countones(held) <= DEPTH);
      assert (table_head[0] == load_head && table_tail[0] == load_tail);
      assert (table_head[1] == store_head && table_tail[1] == store_tail);
      for (int s = 0; s < 2; s++) begin
        automatic int count = $countones(table_valid[s]);
        automatic int generated = $countones(table_valid[s] & table_gen_done[s]);
        automatic int gen_tag = int'(table_gen_tag[s]);
        automatic int desc_tag = int'(table_desc_tag[s]);
        assert (int'(TAG_W'(table_tail[s] - table_head[s])) == count % DEPTH);
        assert (int'(TAG_W'(table_gen_ptr[s] - table_head[s])) == generated % DEPTH);
        if (table_gen_active[s]) begin
          assert (table_valid[s][gen_tag] && !table_gen_done[s][gen_tag]);
          assert (table_gen_tag[s] == table_gen_ptr[s] && table_gen_left[s] != '0);
          assert (int'(table_issued[s][gen_tag]) + int'(table_gen_left[s])
              == int'(table_count[s][gen_tag]));
        end
        if (table_desc_valid[s]) assert (table_valid[s][desc_tag]);
        for (int t = 0; t < DEPTH; t++) begin
          automatic int e = s * DEPTH + t;
          automatic logic active = table_gen_active[s] && gen_tag == t;
          automatic logic offered = table_desc_valid[s] && desc_tag == t;
          automatic logic [DEPTH-1:0] own_expected = '0;
          automatic logic [DEPTH-1:0] other_expected = '0;
          assert (table_valid[s][t] == held[e]);
          if (!held[e]) assert (owed[e] == '0);
          if (held[e]) begin
            assert (place(s, t) < count);
            assert (table_gen_done[s][t] == (place(s, t) < generated));
            assert (table_start[s][t] == ADDR_W'(range_start[e]));
            assert (table_end[s][t] == ADDR_W'(range_end[e]));
            assert (!table_mod[s][t] && table_count[s][t] <= COUNT_W'(3));
            assert (int'(table_done[s][t]) + int'(owed[e]) + int'(offered)
                == int'(table_issued[s][t]));
            assert (table_issued[s][t] <= table_count[s][t]);
            if (!table_gen_done[s][t] && !active) assert (table_issued[s][t] == '0);
            for (int x = 0; x < DEPTH; x++) begin
              automatic int own = s * DEPTH + x;
              automatic int other = (1 - s) * DEPTH + x;
              if (held[own]) assert (older[own][e] == (place(s, x) < place(s, t)));
              own_expected[x] = s == 1 && held[own] && older[own][e] && overlap(own, e);
              other_expected[x] = held[other] && older[other][e] && overlap(other, e);
            end
            assert (table_wait_own[s][t] == own_expected);
            assert (table_wait_other[s][t] == other_expected);
            if (table_gen_done[s][t] || active)
              assert (table_wait_own[s][t] == '0 && table_wait_other[s][t] == '0);
            if (s == 0 && poisoned[t]) begin
              assert (table_status[s][t] != 8'h00);
              assert (table_issued[s][t] == '0 && !active);
            end
          end
        end
      end
    end
  end

  // reached cases for the cover task
  logic [DEPTH-1:0] released;
  logic load_overtakes;

  always_ff @(posedge clk) begin
    if (rst) released <= '0;
    else begin
      if (enter_valid && !enter_store) released[load_tail] <= 1'b0;
      if (store_retire && store_status == 8'h00)
        for (int t = 0; t < DEPTH; t++)
          if (held[t] && older[DEPTH+store_head][t] && overlap(t, DEPTH + store_head))
            released[t] <= 1'b1;
    end
  end

  always_comb begin
    load_overtakes = 1'b0;
    for (int x = 0; x < DEPTH; x++)
      if (held[DEPTH+x] && older[DEPTH+x][load_head]) load_overtakes = load_retire;
    if (!rst && started) begin
      cover (load_retire && poisoned[load_head]);
      cover (load_offered && released[load_desc_tag]);
      cover (load_overtakes);
    end
  end

endmodule
