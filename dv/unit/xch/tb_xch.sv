`include "dbf_defs.vh"

module tb_xch #(
    parameter int LANES = 16,
    parameter int BANK_DEPTH = 256,
    parameter int SEED = 1,
    parameter int RANDOM_TRANSFERS = 40
);

  import tb_unit_pkg::*;

  localparam int LOG_L = $clog2(LANES);
  localparam int DATA_W = 32 * LANES;
  localparam int BUFFERS = 8 * BANK_DEPTH / LANES;
  localparam int ROWS_PER_BUFFER = LANES / 8;
  localparam int LOGN_MAX = 2 * LOG_L;
  localparam int LOGN_MIN = LOGN_MAX - 3;
  localparam int BEATS = DATA_W / `DBF_XCH_DATA_W;
  localparam int SOFT_RESET_CYCLES = 16;
  localparam int LONG_TIMEOUT = 20000 * BEATS;
  localparam int SHORT_TIMEOUT = 300;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst;
  logic [1:0] soft_rst;
  logic [1:0] compute_rst;

  assign compute_rst = {rst || soft_rst[1], rst || soft_rst[0]};

  logic [1:0][31:0] timeout;

  // issue and completion of each side, with the compute reset of that side
  tb_unit_if #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_port0 (
      .clk(clk),
      .rst(compute_rst[0])
  );

  tb_unit_if #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_port1 (
      .clk(clk),
      .rst(compute_rst[1])
  );

  tb_unit_driver u_driver0 (.unit(u_port0));
  tb_unit_driver u_driver1 (.unit(u_port1));

  // ring: side 0, link, side 1, third cluster, side 0
  typedef struct packed {
    logic valid;
    logic [`DBF_XCH_DATA_W-1:0] data;
    logic last;
    logic [`DBF_XCH_ID_W-1:0] id;
    logic [`DBF_XCH_ID_W-1:0] dest;
    logic [`DBF_XCH_USER_W-1:0] user;
  } hop_t;

  hop_t [1:0] side_out;
  logic [1:0] side_out_ready;
  hop_t [1:0] side_in;
  logic [1:0] side_in_ready;

  // side 0's ring input
  hop_t node_out;
  logic node_out_ready;
  hop_t placed = '0;
  hop_t placed_beats[$];
  longint placed_at = -1;
  longint unsigned edge_count = 0;

  tb_xch_side #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH),
      .ID        (0)
  ) u_side0 (
      .clk         (clk),
      .rst         (rst),
      .compute_rst (compute_rst[0]),
      .issue_valid (u_port0.s_issue_valid),
      .issue_ready (u_port0.s_issue_ready),
      .issue_instr (u_port0.s_issue_instr),
      .issue_slot  (u_port0.s_issue_slot),
      .done_valid  (u_port0.m_done_valid),
      .done_ready  (u_port0.m_done_ready),
      .done_slot   (u_port0.m_done_slot),
      .done_status (u_port0.m_done_status),
      .timeout     (timeout[0]),
      .s_xch_tvalid(side_in[0].valid),
      .s_xch_tready(side_in_ready[0]),
      .s_xch_tdata (side_in[0].data),
      .s_xch_tlast (side_in[0].last),
      .s_xch_tid   (side_in[0].id),
      .s_xch_tdest (side_in[0].dest),
      .s_xch_tuser (side_in[0].user),
      .m_xch_tvalid(side_out[0].valid),
      .m_xch_tready(side_out_ready[0]),
      .m_xch_tdata (side_out[0].data),
      .m_xch_tlast (side_out[0].last),
      .m_xch_tid   (side_out[0].id),
      .m_xch_tdest (side_out[0].dest),
      .m_xch_tuser (side_out[0].user)
  );

  tb_xch_side #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH),
      .ID        (1)
  ) u_side1 (
      .clk         (clk),
      .rst         (rst),
      .compute_rst (compute_rst[1]),
      .issue_valid (u_port1.s_issue_valid),
      .issue_ready (u_port1.s_issue_ready),
      .issue_instr (u_port1.s_issue_instr),
      .issue_slot  (u_port1.s_issue_slot),
      .done_valid  (u_port1.m_done_valid),
      .done_ready  (u_port1.m_done_ready),
      .done_slot   (u_port1.m_done_slot),
      .done_status (u_port1.m_done_status),
      .timeout     (timeout[1]),
      .s_xch_tvalid(side_in[1].valid),
      .s_xch_tready(side_in_ready[1]),
      .s_xch_tdata (side_in[1].data),
      .s_xch_tlast (side_in[1].last),
      .s_xch_tid   (side_in[1].id),
      .s_xch_tdest (side_in[1].dest),
      .s_xch_tuser (side_in[1].user),
      .m_xch_tvalid(side_out[1].valid),
      .m_xch_tready(side_out_ready[1]),
      .m_xch_tdata (side_out[1].data),
      .m_xch_tlast (side_out[1].last),
      .m_xch_tid   (side_out[1].id),
      .m_xch_tdest (side_out[1].dest),
      .m_xch_tuser (side_out[1].user)
  );

  tb_xch_link #(
      .NODE(0)
  ) u_link (
      .clk     (clk),
      .rst     (rst),
      .s_tvalid(side_out[0].valid),
      .s_tready(side_out_ready[0]),
      .s_tdata (side_out[0].data),
      .s_tlast (side_out[0].last),
      .s_tid   (side_out[0].id),
      .s_tdest (side_out[0].dest),
      .s_tuser (side_out[0].user),
      .m_tvalid(side_in[1].valid),
      .m_tready(side_in_ready[1]),
      .m_tdata (side_in[1].data),
      .m_tlast (side_in[1].last),
      .m_tid   (side_in[1].id),
      .m_tdest (side_in[1].dest),
      .m_tuser (side_in[1].user)
  );

  tb_xch_link #(
      .NODE   (1),
      .NODE_ID(2)
  ) u_node (
      .clk     (clk),
      .rst     (rst),
      .s_tvalid(side_out[1].valid),
      .s_tready(side_out_ready[1]),
      .s_tdata (side_out[1].data),
      .s_tlast (side_out[1].last),
      .s_tid   (side_out[1].id),
      .s_tdest (side_out[1].dest),
      .s_tuser (side_out[1].user),
      .m_tvalid(node_out.valid),
      .m_tready(node_out_ready),
      .m_tdata (node_out.data),
      .m_tlast (node_out.last),
      .m_tid   (node_out.id),
      .m_tdest (node_out.dest),
      .m_tuser (node_out.user)
  );

  // Beats placed on side 0's ring input at a chosen edge take the place of the
  // third cluster's output, which holds meanwhile.
  assign side_in[0] = placed.valid ? placed : node_out;
  assign node_out_ready = side_in_ready[0] && !placed.valid;

  always @(negedge clk) begin
    if (placed_beats.size() != 0 && longint'(edge_count) >= placed_at) placed <= placed_beats[0];
    else placed <= '0;
  end

  // scratchpads
  function automatic int first_row(int buffer);
    return buffer * ROWS_PER_BUFFER;
  endfunction

  function automatic int limb_rows(int logn);
    return (1 << logn) / LANES;
  endfunction

  function automatic logic [DATA_W-1:0] peek(int side, int row);
    return side == 0 ? u_side0.u_spm.peek(row) : u_side1.u_spm.peek(row);
  endfunction

  function automatic void poke(int side, int row, logic [DATA_W-1:0] data);
    if (side == 0) u_side0.u_spm.mem[row] = data;
    else u_side1.u_spm.mem[row] = data;
  endfunction

  function automatic int writes_in(int side, int buffer, int logn);
    return side == 0 ? u_side0.u_spm.writes_in(first_row(buffer), limb_rows(logn)) :
        u_side1.u_spm.writes_in(first_row(buffer), limb_rows(logn));
  endfunction

  function automatic void fill_limb(int side, int buffer, int logn);
    for (int r = 0; r < limb_rows(logn); r++) begin
      logic [DATA_W-1:0] row;
      for (int w = 0; w < LANES; w++) row[32*w+:32] = $urandom();
      poke(side, first_row(buffer) + r, row);
    end
  endfunction

  function automatic void check_limb(int from, int src, int to, int dst, int logn, string what);
    int bad = 0;
    for (int r = 0; r < limb_rows(logn); r++) begin
      if (peek(to, first_row(dst) + r) !== peek(from, first_row(src) + r)) bad++;
    end
    check(bad == 0, $sformatf("%s: %0d of %0d rows differ", what, bad, limb_rows(logn)));
  endfunction

  // command processor stand-in
  bit done_seen[2][64];
  logic [7:0] status_of[2][64];

  task automatic done_edge(int side);
    bit taken;
    int slot;
    if (side == 0) begin
      u_driver0.done_ready_edge();
      u_driver0.done_edge(taken);
      slot = int'(u_port0.m_done_slot);
      if (taken) status_of[0][slot] = u_port0.m_done_status;
    end else begin
      u_driver1.done_ready_edge();
      u_driver1.done_edge(taken);
      slot = int'(u_port1.m_done_slot);
      if (taken) status_of[1][slot] = u_port1.m_done_status;
    end
    if (taken) done_seen[side][slot] = 1;
  endtask

  // A side can be put into its compute reset from the cycle after a chosen
  // report is taken, or after a chosen count of its data beats has reached its
  // forwarder. The test then holds and ends the reset with end_soft_reset.
  int reset_after_slot[2] = '{-1, -1};
  longint reset_at_beat[2] = '{-1, -1};
  longint unsigned data_out[2];
  longint unsigned data_out_at_through;
  bit watch_through;

  always @(posedge clk) begin
    bit taken;
    bit free;
    u_driver0.issue_edge(taken, free);
    u_driver1.issue_edge(taken, free);
    done_edge(0);
    done_edge(1);

    if (u_side0.unit_tvalid && u_side0.unit_tready
        && u_side0.unit_tuser[`DBF_XU_KIND] == `DBF_XK_DATA) begin
      data_out[0]++;
    end
    if (u_side1.unit_tvalid && u_side1.unit_tready
        && u_side1.unit_tuser[`DBF_XU_KIND] == `DBF_XK_DATA) begin
      data_out[1]++;
    end

    // side 0's data beats handed over before through traffic first left it
    if (watch_through && side_out[0].valid && side_out_ready[0] && side_out[0].id == 2'd2) begin
      data_out_at_through = data_out[0];
      watch_through = 0;
    end

    for (int s = 0; s < 2; s++) begin
      if (reset_after_slot[s] >= 0 && done_seen[s][reset_after_slot[s]]) begin
        soft_rst[s] <= 1'b1;
        reset_after_slot[s] = -1;
      end
      if (reset_at_beat[s] >= 0 && longint'(data_out[s]) == reset_at_beat[s]) begin
        soft_rst[s] <= 1'b1;
        reset_at_beat[s] = -1;
      end
    end
  end

  function automatic logic [`DBF_INSTR_W-1:0] make_instr(logic [7:0] opcode, int logn, int buffer,
                                                         int peer, int tag);
    logic [`DBF_INSTR_W-1:0] instr = '0;
    instr[`DBF_F_OPCODE] = opcode;
    instr[`DBF_F_LOGN]   = logn[`DBF_LOGN_W-1:0];
    if (opcode == `DBF_OP_SEND) instr[`DBF_F_SRC0] = buffer[15:0];
    else instr[`DBF_F_DST0] = buffer[15:0];
    instr[`DBF_F_IMM] = {16'h0, tag[15:0]};
    instr[`DBF_F_AUX] = {30'h0, peer[1:0]};
    return instr;
  endfunction

  // driven at a falling edge, taken at the first rising edge with ready
  task automatic issue(int side, logic [7:0] opcode, int logn, int buffer, int peer, int tag,
                       output int slot);
    @(negedge clk);
    offer_now(side, opcode, logn, buffer, peer, tag, slot);
  endtask

  // called at a falling edge, offered from the next rising edge
  task automatic offer_now(int side, logic [7:0] opcode, int logn, int buffer, int peer, int tag,
                           output int slot);
    if (side == 0) begin
      slot = u_driver0.next_slot;
      u_driver0.offer(make_instr(opcode, logn, buffer, peer, tag), -1, 1'b0, 1'b0);
    end else begin
      slot = u_driver1.next_slot;
      u_driver1.offer(make_instr(opcode, logn, buffer, peer, tag), -1, 1'b0, 1'b0);
    end
    done_seen[side][slot] = 0;
    do @(negedge clk); while (side == 0 ? u_port0.s_issue_valid : u_port1.s_issue_valid);
  endtask

  task automatic wait_done(int side, int slot, output logic [7:0] status);
    int cycles = 0;
    while (!done_seen[side][slot]) begin
      @(posedge clk);
      cycles++;
      if (cycles > 40 * LONG_TIMEOUT) $fatal(1, "side %0d slot %0d never finished", side, slot);
    end
    status = status_of[side][slot];
  endtask

  task automatic soft_reset(int side);
    @(posedge clk);
    soft_rst[side] <= 1'b1;
    repeat (SOFT_RESET_CYCLES) @(posedge clk);
    if (side == 0) u_driver0.clear();
    else u_driver1.clear();
    soft_rst[side] <= 1'b0;
  endtask

  task automatic end_soft_reset(int side);
    while (!soft_rst[side]) @(posedge clk);
    repeat (SOFT_RESET_CYCLES - 1) @(posedge clk);
    if (side == 0) u_driver0.clear();
    else u_driver1.clear();
    soft_rst[side] <= 1'b0;
  endtask

  // clear-to-send numbers seen leaving each side
  int cts_numbers[2][$];

  always @(posedge clk) begin
    if (!compute_rst[0] && u_side0.unit_tvalid && u_side0.unit_tready
        && u_side0.unit_tuser[`DBF_XU_KIND] == `DBF_XK_CTS) begin
      cts_numbers[0].push_back(int'(u_side0.unit_tuser[`DBF_XU_RECV_NUM]));
    end
    if (!compute_rst[1] && u_side1.unit_tvalid && u_side1.unit_tready
        && u_side1.unit_tuser[`DBF_XU_KIND] == `DBF_XK_CTS) begin
      cts_numbers[1].push_back(int'(u_side1.unit_tuser[`DBF_XU_RECV_NUM]));
    end
  end

  // data beats taken by side 1, for the rate figure
  longint unsigned cycle;
  longint unsigned first_beat;
  longint unsigned last_beat;
  longint unsigned beats_taken;

  always @(posedge clk) begin
    if (!compute_rst[1] && u_side1.local_tvalid && u_side1.local_tready
        && u_side1.local_tuser[`DBF_XU_KIND] == `DBF_XK_DATA) begin
      if (beats_taken == 0) first_beat = cycle;
      last_beat = cycle;
      beats_taken++;
    end
    cycle++;
  end

  function automatic void set_pressure(int ring_pct, int spm_pct);
    u_link.ready_pct = ring_pct;
    u_link.valid_pct = ring_pct;
    u_node.ready_pct = ring_pct;
    u_node.valid_pct = ring_pct;
    u_side0.u_spm.read_pct = spm_pct;
    u_side0.u_spm.write_pct = spm_pct;
    u_side1.u_spm.read_pct = spm_pct;
    u_side1.u_spm.write_pct = spm_pct;
  endfunction

  function automatic int random_logn();
    return LOGN_MIN + $urandom() % 4;
  endfunction

  function automatic int random_buffer(int half);
    return (half * BUFFERS / 2) + 8 * ($urandom() % (BUFFERS / 16));
  endfunction

  int transfers_ok;

  // one limb from side `from` to the other, receive or send offered first
  task automatic transfer(int from, int logn, int tag, bit recv_first, string what);
    int to = 1 - from;
    int src = random_buffer(0);
    int dst = random_buffer(1);
    int send_slot;
    int recv_slot;
    logic [7:0] send_status;
    logic [7:0] recv_status;
    fill_limb(from, src, logn);
    if (recv_first) begin
      issue(to, `DBF_OP_RECV, logn, dst, from, tag, recv_slot);
      repeat ($urandom() % 40) @(posedge clk);
      issue(from, `DBF_OP_SEND, logn, src, to, tag, send_slot);
    end else begin
      issue(from, `DBF_OP_SEND, logn, src, to, tag, send_slot);
      repeat ($urandom() % 40) @(posedge clk);
      issue(to, `DBF_OP_RECV, logn, dst, from, tag, recv_slot);
    end
    wait_done(from, send_slot, send_status);
    wait_done(to, recv_slot, recv_status);
    check(send_status == `DBF_ST_OK, $sformatf("%s: SEND status %02h", what, send_status));
    check(recv_status == `DBF_ST_OK, $sformatf("%s: RECV status %02h", what, recv_status));
    check_limb(from, src, to, dst, logn, what);
    transfers_ok++;
  endtask

  // both sides send and receive at once
  task automatic swap(int logn, int tag);
    int src[2];
    int dst[2];
    int send_slot[2];
    int recv_slot[2];
    logic [7:0] st;
    for (int s = 0; s < 2; s++) begin
      src[s] = random_buffer(0);
      dst[s] = random_buffer(1);
      fill_limb(s, src[s], logn);
    end
    fork
      begin
        issue(0, `DBF_OP_SEND, logn, src[0], 1, tag, send_slot[0]);
        issue(0, `DBF_OP_RECV, logn, dst[0], 1, tag + 1, recv_slot[0]);
      end
      begin
        issue(1, `DBF_OP_SEND, logn, src[1], 0, tag + 1, send_slot[1]);
        issue(1, `DBF_OP_RECV, logn, dst[1], 0, tag, recv_slot[1]);
      end
    join
    for (int s = 0; s < 2; s++) begin
      wait_done(s, send_slot[s], st);
      check(st == `DBF_ST_OK, $sformatf("swap: side %0d SEND status %02h", s, st));
      wait_done(s, recv_slot[s], st);
      check(st == `DBF_ST_OK, $sformatf("swap: side %0d RECV status %02h", s, st));
    end
    check_limb(0, src[0], 1, dst[1], logn, "swap 0 to 1");
    check_limb(1, src[1], 0, dst[0], logn, "swap 1 to 0");
  endtask

  task automatic wait_cts(int side, int count_before);
    while (cts_numbers[side].size() == count_before) @(posedge clk);
  endtask

  // side 0's port edges for the time-out boundaries
  longint cts_offer_edge;
  longint cts_leave_edge;
  logic [`DBF_XCH_USER_W-1:0] cts_leave_user;
  longint issue_taken_edge;
  longint placed_taken_edge;
  longint unsigned self_data_out;

  always @(posedge clk) begin
    if (u_side0.issue_valid && u_side0.issue_ready && issue_taken_edge < 0) begin
      issue_taken_edge = longint'(edge_count);
    end
    if (side_out[0].valid && side_out[0].id == 2'd0 && side_out[0].dest == 2'd2
        && side_out[0].user[`DBF_XU_KIND] == `DBF_XK_CTS) begin
      if (cts_offer_edge < 0) cts_offer_edge = longint'(edge_count);
      if (side_out_ready[0] && cts_leave_edge < 0) begin
        cts_leave_edge = longint'(edge_count);
        cts_leave_user = side_out[0].user;
      end
    end
    if (placed.valid && side_in_ready[0]) begin
      if (placed_taken_edge < 0) placed_taken_edge = longint'(edge_count);
      void'(placed_beats.pop_front());
    end
    if (side_out[0].valid && side_out_ready[0] && side_out[0].id == 2'd0
        && side_out[0].dest == 2'd0 && side_out[0].user[`DBF_XU_KIND] == `DBF_XK_DATA) begin
      self_data_out++;
    end
    edge_count <= edge_count + 1;
  end

  function automatic hop_t node_beat(logic [`DBF_XCH_DATA_W-1:0] data, bit last, logic [1:0] kind,
                                     int tag, int number, int logn);
    hop_t beat;
    beat.valid = 1'b1;
    beat.data = data;
    beat.last = last;
    beat.id = 2'd2;
    beat.dest = 2'd0;
    beat.user = '0;
    beat.user[`DBF_XU_KIND] = kind;
    beat.user[`DBF_XU_XTAG] = tag[15:0];
    beat.user[`DBF_XU_RECV_NUM] = number[7:0];
    beat.user[`DBF_XU_LOGN] = logn[4:0];
    return beat;
  endfunction

  task automatic arm_edges();
    cts_offer_edge = -1;
    cts_leave_edge = -1;
    issue_taken_edge = -1;
    placed_taken_edge = -1;
  endtask

  task automatic wait_placed();
    int cycles = 0;
    while (placed_beats.size() != 0) begin
      @(posedge clk);
      cycles++;
      if (cycles > 4 * LONG_TIMEOUT) $fatal(1, "placed beats were never taken");
    end
  endtask

  int boundary_limits[] = '{0, 1, 2, 3, 5, 100, 1000, 65539};
  int recv_latency = -1;
  int send_latency = -1;
  int boundary_tag = 2000;

  // Side 0 offers a RECV from the third cluster at edge `base`, and the limb,
  // or with `first_beat` its first beat alone, is placed on its ring input
  // `offset` edges after the clear-to-send is first offered on the ring
  // output, which is held for `hold` edges. Without `place` only the latency
  // from the offer to that first offer is measured.
  task automatic recv_boundary(int limit, int offset, int hold, bit place, bit first_beat = 0);
    int rows = limb_rows(LOGN_MIN);
    int dst = random_buffer(1);
    int tag = boundary_tag++;
    int number;
    int slot;
    int writes_before;
    int bad;
    longint base;
    longint waited;
    logic [7:0] st;
    logic [7:0] expected;
    logic [DATA_W-1:0] rows_placed[$];
    timeout[0] = limit;
    quiet(40);
    number = ((cts_numbers[0].size() == 0 ? 0 : cts_numbers[0][$]) + 1) % 256;
    writes_before = writes_in(0, dst, LOGN_MIN);
    @(negedge clk);
    base = longint'(edge_count) + 1;
    placed_beats.delete();
    if (place) begin
      for (int r = 0; r < rows; r++) begin
        logic [DATA_W-1:0] row;
        for (int w = 0; w < LANES; w++) row[32*w+:32] = $urandom();
        rows_placed.push_back(row);
        for (int b = 0; b < BEATS; b++) begin
          if (!first_beat || (r == 0 && b == 0))
            placed_beats.push_back(node_beat(
                                   row[b*`DBF_XCH_DATA_W+:`DBF_XCH_DATA_W],
                                   b == BEATS - 1,
                                   `DBF_XK_DATA,
                                   tag,
                                   number,
                                   LOGN_MIN
                                   ));
        end
      end
      placed_at = base + longint'(recv_latency) + longint'(offset);
      if (placed_at < base) $fatal(1, "a row placed %0d edges ahead of its offer", offset);
    end
    arm_edges();
    u_link.hold_ready = hold > 0;
    fork
      if (hold > 0) begin
        while (longint'(edge_count) != base + longint'(recv_latency) + longint'(hold) - 1)
        @(negedge clk);
        u_link.hold_ready = 0;
      end
    join_none
    @(negedge clk);
    offer_now(0, `DBF_OP_RECV, LOGN_MIN, dst, 2, tag, slot);
    wait_done(0, slot, st);
    wait_placed();
    u_link.hold_ready = 0;

    if (!place) begin
      recv_latency = int'(cts_offer_edge - base);
      check(st == `DBF_ST_XCH_TIMEOUT, $sformatf(
            "RECV with no row at XCH_TIMEOUT %0d: status %02h", limit, st));
      return;
    end

    // the interface rule, counted from the first offer of the clear-to-send
    waited   = placed_taken_edge - cts_offer_edge;
    expected = waited >= -3 && waited <= longint'(limit) - 3 ? `DBF_ST_OK : `DBF_ST_XCH_TIMEOUT;
    if (first_beat && expected == `DBF_ST_OK) $fatal(1, "a lone first beat inside the wait");
    check(cts_leave_edge - cts_offer_edge == longint'(hold), $sformatf(
          "clear-to-send left %0d edges after its offer, %0d intended",
          cts_leave_edge - cts_offer_edge,
          hold
          ));
    check(waited == longint'(offset), $sformatf(
          "first row placed %0d edges after the offer, %0d intended", waited, offset));
    check(int'(cts_leave_user[`DBF_XU_RECV_NUM]) == number, $sformatf(
          "clear-to-send number %0d, expected %0d", cts_leave_user[`DBF_XU_RECV_NUM], number));
    check(st == expected, $sformatf(
          "RECV at XCH_TIMEOUT %0d, first row %0d after its clear-to-send: status %02h, not %02h",
          limit,
          placed_taken_edge - cts_leave_edge,
          st,
          expected
          ));
    if (expected == `DBF_ST_OK) begin
      bad = 0;
      for (int r = 0; r < rows; r++) if (peek(0, first_row(dst) + r) !== rows_placed[r]) bad++;
      check(bad == 0, $sformatf("RECV at XCH_TIMEOUT %0d: %0d rows differ", limit, bad));
    end else begin
      check(writes_in(0, dst, LOGN_MIN) == writes_before, $sformatf(
            "RECV timed out at XCH_TIMEOUT %0d wrote its destination", limit));
    end
    $display(
        "    RECV XCH_TIMEOUT %0d: row %0d after the clear-to-send (%0d after its offer), %02h",
        limit, placed_taken_edge - cts_leave_edge, waited, st);
  endtask

  // Side 0 offers a SEND to the third cluster at edge `base`, and its
  // clear-to-send is placed on the ring input `offset` edges after the SEND is
  // taken. Without `place` only the latency from the offer to the take is
  // measured.
  task automatic send_boundary(int limit, int offset, bit place);
    int src = random_buffer(0);
    int tag = boundary_tag++;
    int slot;
    int cycles;
    longint base;
    longint waited;
    longint unsigned absorbed_before;
    logic [7:0] st;
    logic [7:0] expected;
    longint unsigned beats = longint'(limb_rows(LOGN_MIN) * BEATS);
    timeout[0] = limit;
    quiet(40);
    fill_limb(0, src, LOGN_MIN);
    @(negedge clk);
    base = longint'(edge_count) + 1;
    placed_beats.delete();
    if (place) begin
      placed_beats.push_back(node_beat('0, 1'b1, `DBF_XK_CTS, tag, tag % 256, 0));
      placed_at = base + longint'(send_latency) + longint'(offset);
      if (placed_at < base)
        $fatal(1, "a clear-to-send placed %0d edges ahead of its offer", offset);
    end
    arm_edges();
    absorbed_before = u_node.absorbed_beats;
    @(negedge clk);
    offer_now(0, `DBF_OP_SEND, LOGN_MIN, src, 2, tag, slot);
    wait_done(0, slot, st);
    wait_placed();

    if (!place) begin
      send_latency = int'(issue_taken_edge - base);
      check(st == `DBF_ST_XCH_TIMEOUT, $sformatf(
            "SEND with no clear-to-send at XCH_TIMEOUT %0d: status %02h", limit, st));
      return;
    end

    waited   = placed_taken_edge - issue_taken_edge;
    expected = waited <= longint'(limit) - 1 ? `DBF_ST_OK : `DBF_ST_XCH_TIMEOUT;
    check(waited == longint'(offset), $sformatf(
          "clear-to-send placed %0d edges after the take, %0d intended", waited, offset));
    check(st == expected, $sformatf(
          "SEND at XCH_TIMEOUT %0d, clear-to-send %0d after its take: status %02h, not %02h",
          limit,
          waited,
          st,
          expected
          ));
    $display("    SEND XCH_TIMEOUT %0d: clear-to-send %0d after the take, status %02h", limit,
             waited, st);

    // a late clear-to-send stays kept, and a SEND of its tag takes it at once
    if (expected != `DBF_ST_OK) begin
      issue(0, `DBF_OP_SEND, LOGN_MIN, src, 2, tag, slot);
      wait_done(0, slot, st);
      check(st == `DBF_ST_OK, $sformatf(
            "SEND on the clear-to-send kept at XCH_TIMEOUT %0d: status %02h", limit, st));
    end
    cycles = 0;
    while (u_node.absorbed_beats < absorbed_before + beats && cycles < 100 * int'(beats)) begin
      @(posedge clk);
      cycles++;
    end
    check(u_node.absorbed_beats == absorbed_before + beats, $sformatf(
          "SEND at XCH_TIMEOUT %0d: %0d of %0d beats reached the third cluster",
          limit,
          u_node.absorbed_beats - absorbed_before,
          beats
          ));
  endtask

  function automatic void section(string name);
    $display("[%0t] %s", $time, name);
  endfunction

  task automatic quiet(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    int seed;
    int slot;
    int slot2;
    int slot3;
    int src;
    int src2;
    int dst;
    int logn;
    int writes_before;
    longint unsigned count_before;
    int number_before;
    int cts_count;
    logic [7:0] st;
    logic [7:0] st2;

    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cycle = 0;
    beats_taken = 0;
    u_port0.s_issue_valid = 1'b0;
    u_port1.s_issue_valid = 1'b0;
    u_port0.s_issue_instr = '0;
    u_port1.s_issue_instr = '0;
    u_port0.s_issue_slot = '0;
    u_port1.s_issue_slot = '0;
    // an offer stands through a compute reset of its side until it is taken
    u_driver0.hold_offer = 1;
    u_driver1.hold_offer = 1;
    soft_rst = '0;
    timeout[0] = LONG_TIMEOUT;
    timeout[1] = LONG_TIMEOUT;
    set_pressure(100, 100);
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    section("every size, both offer orders, then random ring and scratchpad stalls");
    for (int n = LOGN_MIN; n <= LOGN_MAX; n++) begin
      beats_taken = 0;
      transfer(0, n, 16 + n, n % 2 == 1, $sformatf("size %0d, no stalls", n));
    end
    $display(
        "FIGURE xch L=%0d beats per cycle at 2^%0d without stalls: measured %0.3f, target 1.000",
        LANES, LOGN_MAX, real'(beats_taken) / real'(last_beat - first_beat + 1));
    check(beats_taken == longint'(limb_rows(LOGN_MAX) * BEATS), $sformatf(
          "%0d data beats taken for one limb of %0d", beats_taken, limb_rows(LOGN_MAX) * BEATS));
    check(real'(beats_taken) / real'(last_beat - first_beat + 1) > 0.95,
          "a transfer without stalls left the ring idle");
    set_pressure(60, 70);
    u_node.inject_pct = 30;
    for (int n = LOGN_MIN; n <= LOGN_MAX; n++) begin
      transfer(n % 2, n, 32 + n, (n / 2) % 2 == 1, $sformatf("size %0d with stalls", n));
    end
    swap(LOGN_MAX, 100);

    section("a SEND that ends behind an older RECV is reported after it");
    logn = random_logn();
    dst  = random_buffer(1);
    src  = random_buffer(0);
    fill_limb(0, src, logn);
    fill_limb(1, src, logn);
    issue(0, `DBF_OP_RECV, logn, dst, 1, 110, slot);
    issue(0, `DBF_OP_SEND, logn, src, 1, 111, slot2);
    issue(1, `DBF_OP_RECV, logn, dst, 0, 111, slot3);
    wait_done(1, slot3, st);
    quiet(50);
    check(!done_seen[0][slot2], "SEND reported ahead of an older RECV");
    issue(1, `DBF_OP_SEND, logn, src, 0, 110, slot3);
    wait_done(0, slot, st);
    wait_done(0, slot2, st2);
    check(st == `DBF_ST_OK && st2 == `DBF_ST_OK, $sformatf(
          "RECV then SEND on one side: RECV %02h, SEND %02h", st, st2));
    check_limb(1, src, 0, dst, logn, "RECV ahead of a SEND");
    check_limb(0, src, 1, dst, logn, "SEND behind a RECV");

    section("a receive that times out leaves its destination unwritten");
    timeout[1] = SHORT_TIMEOUT;
    dst = random_buffer(1);
    logn = random_logn();
    writes_before = writes_in(1, dst, logn);
    issue(1, `DBF_OP_RECV, logn, dst, 0, 200, slot);
    wait_done(1, slot, st);
    check(st == `DBF_ST_XCH_TIMEOUT, $sformatf("lone RECV status %02h", st));
    check(writes_in(1, dst, logn) == writes_before, "lone RECV wrote its destination");

    section("a send with another tag than the kept clear-to-send times out");
    timeout[0] = SHORT_TIMEOUT;
    issue(0, `DBF_OP_SEND, logn, random_buffer(0), 1, 201, slot);
    wait_done(0, slot, st);
    check(st == `DBF_ST_XCH_TIMEOUT, $sformatf("SEND without its clear-to-send status %02h", st));
    timeout[0] = LONG_TIMEOUT;

    section("stale clear-to-send: the retried receive discards the old number's rows");
    logn = random_logn();
    dst  = random_buffer(1);
    src  = random_buffer(0);
    src2 = src + BUFFERS / 4;
    fill_limb(0, src, logn);
    fill_limb(0, src2, logn);
    issue(1, `DBF_OP_RECV, logn, dst, 0, 300, slot);
    wait_done(1, slot, st);
    check(st == `DBF_ST_XCH_TIMEOUT, $sformatf("first RECV of the retry case status %02h", st));
    number_before = cts_numbers[1][$];
    writes_before = writes_in(1, dst, logn);
    timeout[1] = LONG_TIMEOUT;
    cts_count = cts_numbers[1].size();
    fork
      issue(0, `DBF_OP_SEND, logn, src, 1, 300, slot2);
      issue(1, `DBF_OP_RECV, logn, dst, 0, 300, slot);
    join
    wait_cts(1, cts_count);
    wait_done(0, slot2, st2);
    check(st2 == `DBF_ST_OK, $sformatf("SEND on the stale clear-to-send status %02h", st2));
    check(cts_numbers[1][$] == ((number_before + 1) % 256), "retried RECV kept its old number");
    quiet(200 * BEATS);
    check(writes_in(1, dst, logn) == writes_before, "rows of the stale number were written");
    check(!done_seen[1][slot], "retried RECV finished on stale rows");
    issue(0, `DBF_OP_SEND, logn, src2, 1, 300, slot2);
    wait_done(0, slot2, st2);
    wait_done(1, slot, st);
    check(st2 == `DBF_ST_OK && st == `DBF_ST_OK, $sformatf(
          "late SEND after the retry: SEND %02h, RECV %02h", st2, st));
    check_limb(0, src2, 1, dst, logn, "late SEND after the retry");

    section("a limb of another size fails the receive");
    logn = LOGN_MIN + 1;
    dst  = random_buffer(1);
    src  = random_buffer(0);
    fill_limb(0, src, logn + 1);
    writes_before = writes_in(1, dst, logn + 1);
    issue(1, `DBF_OP_RECV, logn, dst, 0, 400, slot);
    issue(0, `DBF_OP_SEND, logn + 1, src, 1, 400, slot2);
    wait_done(1, slot, st);
    wait_done(0, slot2, st2);
    check(st == `DBF_ST_XCH_PROTOCOL, $sformatf("RECV of a wrong-size limb status %02h", st));
    check(st2 == `DBF_ST_OK, $sformatf("SEND of a wrong-size limb status %02h", st2));
    check(writes_in(1, dst, logn + 1) == writes_before, "a wrong-size limb was written");

    section("receiver reset in mid-transfer, then a RECV offered in the first cycle after it");
    logn = LOGN_MAX;
    dst  = random_buffer(1);
    src  = random_buffer(0);
    fill_limb(0, src, logn);
    cts_count = cts_numbers[1].size();
    issue(1, `DBF_OP_RECV, logn, dst, 0, 500, slot);
    wait_cts(1, cts_count);
    number_before = cts_numbers[1][$];
    issue(0, `DBF_OP_SEND, logn, src, 1, 500, slot2);
    count_before = u_side1.u_spm.write_count;
    while (u_side1.u_spm.write_count < count_before + 2) @(posedge clk);
    soft_reset(1);
    cts_count = cts_numbers[1].size();
    fork
      begin
        issue(1, `DBF_OP_RECV, logn, dst, 0, 500, slot);
        wait_cts(1, cts_count);
      end
      begin
        wait_done(0, slot2, st2);
        check(st2 == `DBF_ST_OK, $sformatf("SEND into a reset receiver status %02h", st2));
      end
    join
    check(cts_numbers[1][$] != number_before, "RECV after the reset reused the cut number");
    src2 = random_buffer(0);
    fill_limb(0, src2, logn);
    issue(0, `DBF_OP_SEND, logn, src2, 1, 500, slot2);
    wait_done(0, slot2, st2);
    wait_done(1, slot, st);
    check(st2 == `DBF_ST_OK && st == `DBF_ST_OK, $sformatf(
          "transfer after the receiver reset: SEND %02h, RECV %02h", st2, st));
    check_limb(0, src2, 1, dst, logn, "transfer after the receiver reset");

    section("receiver reset in mid-transfer, RECV reissued after the cut SEND has finished");
    set_pressure(8, 100);
    dst = random_buffer(1);
    src = random_buffer(0);
    fill_limb(0, src, logn);
    issue(1, `DBF_OP_RECV, logn, dst, 0, 520, slot);
    issue(0, `DBF_OP_SEND, logn, src, 1, 520, slot2);
    count_before = u_side1.u_spm.write_count;
    while (u_side1.u_spm.write_count < count_before + 3) @(posedge clk);
    soft_reset(1);
    wait_done(0, slot2, st2);
    check(st2 == `DBF_ST_OK, $sformatf("SEND cut by the receiver reset status %02h", st2));
    quiet(300);
    src2 = random_buffer(0);
    fill_limb(0, src2, logn);
    issue(1, `DBF_OP_RECV, logn, dst, 0, 520, slot);
    issue(0, `DBF_OP_SEND, logn, src2, 1, 520, slot2);
    wait_done(0, slot2, st2);
    wait_done(1, slot, st);
    check(st2 == `DBF_ST_OK && st == `DBF_ST_OK, $sformatf(
          "RECV reissued after the cut SEND: SEND %02h, RECV %02h", st2, st));
    check_limb(0, src2, 1, dst, logn, "RECV reissued after the cut SEND");
    set_pressure(60, 70);

    section("sender reset in mid-packet, then a SEND offered in the first cycle after it");
    timeout[1] = 8 * SHORT_TIMEOUT * BEATS;
    u_node.inject_pct = 0;
    dst = random_buffer(1);
    src = random_buffer(0);
    fill_limb(0, src, logn);
    issue(1, `DBF_OP_RECV, logn, dst, 0, 600, slot);
    issue(0, `DBF_OP_SEND, logn, src, 1, 600, slot2);
    count_before = u_side1.u_spm.write_count;
    while (u_side1.u_spm.write_count < count_before + 2) @(posedge clk);
    if (BEATS > 1) begin
      while (!(u_side0.u_fwd.local_packet_reg && u_side0.u_xch.u_send.beat_reg >= 4
               && u_side0.u_xch.u_send.beat_reg <= BEATS - 4)) begin
        @(posedge clk);
      end
    end
    soft_reset(0);
    wait_done(1, slot, st);
    check(st == (BEATS > 1 ? `DBF_ST_XCH_PROTOCOL : `DBF_ST_XCH_TIMEOUT), $sformatf(
          "RECV from a sender reset in mid-packet status %02h", st));
    timeout[1] = LONG_TIMEOUT;
    u_node.inject_pct = 30;
    fork
      issue(0, `DBF_OP_SEND, logn, src, 1, 600, slot2);
      begin
        quiet(1);
        issue(1, `DBF_OP_RECV, logn, dst, 0, 600, slot);
      end
    join
    wait_done(0, slot2, st2);
    wait_done(1, slot, st);
    check(st2 == `DBF_ST_OK && st == `DBF_ST_OK, $sformatf(
          "transfer after the sender reset: SEND %02h, RECV %02h", st2, st));
    check_limb(0, src, 1, dst, logn, "transfer after the sender reset");

    section("a kept clear-to-send survives the sender's reset");
    logn = random_logn();
    dst  = random_buffer(1);
    src  = random_buffer(0);
    fill_limb(0, src, logn);
    issue(1, `DBF_OP_RECV, logn, dst, 0, 700, slot);
    while (!u_side0.u_fwd.cts_valid_reg[1]) @(posedge clk);
    soft_reset(0);
    issue(0, `DBF_OP_SEND, logn, src, 1, 700, slot2);
    wait_done(0, slot2, st2);
    wait_done(1, slot, st);
    check(st2 == `DBF_ST_OK && st == `DBF_ST_OK, $sformatf(
          "SEND on a clear-to-send kept through reset: SEND %02h, RECV %02h", st2, st));
    check_limb(0, src, 1, dst, logn, "SEND on a clear-to-send kept through reset");

    section("SEND beside a RECV, through traffic at its last beats, reset after its report");
    set_pressure(100, 100);
    u_node.inject_pct = 0;
    quiet(500);
    timeout[1] = 8 * SHORT_TIMEOUT * BEATS;
    logn = BEATS > 1 ? LOGN_MIN : LOGN_MAX;

    // the burst takes a few cycles to reach side 0, so it is queued with more beats left
    for (int left = 3; left <= 8; left++) begin
      longint unsigned total;
      longint unsigned first;
      longint unsigned held;
      total = longint'(limb_rows(logn) * BEATS);
      dst   = random_buffer(1);
      src   = random_buffer(0);
      fill_limb(0, src, logn);
      issue(1, `DBF_OP_RECV, logn, dst, 0, 800 + 2 * left, slot);
      first = data_out[0];
      issue(0, `DBF_OP_SEND, logn, src, 1, 800 + 2 * left, slot2);
      reset_after_slot[0] = slot2;
      issue(0, `DBF_OP_RECV, logn, random_buffer(1), 2, 801 + 2 * left, slot3);
      while (data_out[0] < first + total - left) @(posedge clk);
      data_out_at_through = first + total;
      watch_through = 1;
      u_node.inject_burst(16);
      end_soft_reset(0);
      watch_through = 0;
      held = first + total - data_out_at_through;
      $display("    %0d of %0d beats held back by through traffic", held, total);
      check(!done_seen[0][slot3], "the RECV from the silent cluster reported");
      check(held > 0, $sformatf("through traffic came after the last beat (%0d left)", left));
      wait_done(1, slot, st);
      check(st == `DBF_ST_OK, $sformatf(
            "RECV from a SEND reset after its report, %0d beats held: status %02h", held, st));
      check_limb(0, src, 1, dst, logn, $sformatf(
                 "limb of a SEND reset after its report, %0d beats held", held));
    end

    section("sender reset after each beat of the last row, the receive fails");
    timeout[1] = 2000;
    logn = LOGN_MIN;
    for (int cut = 0; cut < BEATS; cut++) begin
      int rows;
      int written;
      rows = limb_rows(logn);
      dst  = random_buffer(1);
      src  = random_buffer(0);
      fill_limb(0, src, logn);
      writes_before = writes_in(1, dst, logn);
      issue(1, `DBF_OP_RECV, logn, dst, 0, 900 + cut, slot);
      reset_at_beat[0] = longint'(data_out[0]) + (rows - 1) * BEATS + cut;
      issue(0, `DBF_OP_SEND, logn, src, 1, 900 + cut, slot2);
      end_soft_reset(0);
      wait_done(1, slot, st);
      written = writes_in(1, dst, logn) - writes_before;
      check(st == (cut == 0 ? `DBF_ST_XCH_TIMEOUT : `DBF_ST_XCH_PROTOCOL), $sformatf(
            "RECV of a row cut after %0d of %0d beats: status %02h", cut, BEATS, st));
      check(written == rows - 1, $sformatf(
            "row cut after %0d of %0d beats: %0d of %0d rows written", cut, BEATS, written, rows));
      check(!done_seen[0][slot2], "a SEND cut by its reset reported");
    end
    timeout[1] = LONG_TIMEOUT;
    set_pressure(60, 70);
    u_node.inject_pct = 30;

    section("random traffic");
    for (int n = 0; n < RANDOM_TRANSFERS; n++) begin
      set_pressure(30 + $urandom() % 71, 30 + $urandom() % 71);
      if ($urandom() % 4 == 0) swap(random_logn(), 1000 + 2 * n);
      else transfer($urandom() % 2, random_logn(), 1000 + 2 * n, $urandom() % 2 == 1, "random");
    end

    section("a SEND to the cluster itself finishes beside its RECV and times out alone");
    set_pressure(100, 100);
    u_node.inject_pct = 0;
    quiet(500);
    timeout[0] = LONG_TIMEOUT;
    for (int order = 0; order < 2; order++) begin
      longint unsigned out_before;
      longint unsigned beats;
      logn  = LOGN_MIN + 1 + order;
      beats = longint'(limb_rows(logn) * BEATS);
      src   = random_buffer(0);
      dst   = random_buffer(1);
      fill_limb(0, src, logn);
      out_before = self_data_out;
      if (order == 0) begin
        issue(0, `DBF_OP_RECV, logn, dst, 0, 1500 + order, slot);
        issue(0, `DBF_OP_SEND, logn, src, 0, 1500 + order, slot2);
      end else begin
        issue(0, `DBF_OP_SEND, logn, src, 0, 1500 + order, slot2);
        issue(0, `DBF_OP_RECV, logn, dst, 0, 1500 + order, slot);
      end
      wait_done(0, slot, st);
      wait_done(0, slot2, st2);
      check(st == `DBF_ST_OK && st2 == `DBF_ST_OK, $sformatf(
            "SEND to itself, %s first: RECV %02h, SEND %02h", order == 0 ? "RECV" : "SEND", st, st2
            ));
      check_limb(0, src, 0, dst, logn, "SEND to itself");
      check(self_data_out - out_before == beats, $sformatf(
            "SEND to itself put %0d of %0d beats on the ring", self_data_out - out_before, beats));
    end
    timeout[0] = SHORT_TIMEOUT;
    src = random_buffer(0);
    dst = random_buffer(1);
    logn = LOGN_MIN;
    fill_limb(0, src, logn);
    count_before  = self_data_out;
    writes_before = writes_in(0, dst, logn);
    issue(0, `DBF_OP_SEND, logn, src, 0, 1510, slot2);
    wait_done(0, slot2, st2);
    check(st2 == `DBF_ST_XCH_TIMEOUT, $sformatf("SEND to itself without a RECV: status %02h", st2));
    check(self_data_out == count_before, "SEND to itself without a RECV put rows on the ring");
    issue(0, `DBF_OP_RECV, logn, dst, 0, 1511, slot);
    wait_done(0, slot, st);
    check(st == `DBF_ST_XCH_TIMEOUT, $sformatf("RECV from itself without a SEND: status %02h", st));
    check(writes_in(0, dst, logn) == writes_before, "RECV from itself without a SEND wrote");

    section("time-out boundaries of the first row and of the clear-to-send");
    recv_boundary(0, 0, 0, 0);
    send_boundary(0, 0, 0);
    $display("    latency from the offer: clear-to-send %0d, take %0d", recv_latency, send_latency);
    foreach (boundary_limits[i]) begin
      recv_boundary(boundary_limits[i], boundary_limits[i] - 3, 0, 1);
      recv_boundary(boundary_limits[i], boundary_limits[i] - 2, 0, 1);
      send_boundary(boundary_limits[i], boundary_limits[i] - 1, 1);
      send_boundary(boundary_limits[i], boundary_limits[i], 1);
    end
    recv_boundary(20, -4, 0, 1, 1);
    recv_boundary(40, 37, 10, 1);
    recv_boundary(40, 38, 10, 1);
    timeout[0] = LONG_TIMEOUT;
    set_pressure(60, 70);

    section("the third cluster's packets all came back through both sides");
    u_node.inject_pct = 0;
    quiet(500);
    check(u_node.injected_packets > 0, "the third cluster injected nothing");
    check(u_node.returned_packets == u_node.injected_packets, $sformatf(
          "%0d of %0d forwarded packets returned", u_node.returned_packets, u_node.injected_packets
          ));
    check(u_node.errors == 0, "forwarded packets were changed");

    $display("xch L=%0d: %0d transfers, %0d forwarded packets, %0d checks, %0d errors", LANES,
             transfers_ok, u_node.returned_packets, checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "xch test failed");
    $finish;
  end

  initial begin
    repeat (4000000) @(posedge clk);
    $fatal(1, "xch test timed out");
  end

endmodule
