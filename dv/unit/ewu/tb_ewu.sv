`include "dbf_defs.vh"
`include "tb_unit_ports.svh"

module tb_ewu #(
    parameter int LANES = 16,
    parameter int BANK_DEPTH = 256,
    parameter int SEED = 1,
    parameter int RANDOM_INSTRUCTIONS = 400
);

  import tb_unit_pkg::*;

  localparam int LOG_L = $clog2(LANES);
  localparam int BUFFERS = 8 * BANK_DEPTH / LANES;
  localparam int ROWS_PER_BUFFER = LANES / 8;
  localparam int LOGN_MAX = 2 * LOG_L;
  localparam int LOGN_MIN = LOGN_MAX - 3;
  localparam int UNLOADED = MODULI - 1;

  typedef word_t row_t[LANES];

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst;

  tb_unit_if #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_unit (
      .clk(clk),
      .rst(rst)
  );

  // unit clock, stopped like the cluster's gate once nothing is in flight
  bit   gate_when_idle = 0;
  logic unit_clock_enable;
  logic unit_clk;

  dbf_clock_gate u_gate (
      .clk_in(clk),
      .enable(unit_clock_enable),
      .test_enable(1'b0),
      .clk_out(unit_clk)
  );

  dbf_ewu #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_dut (
      .clk(unit_clk),
      .rst(rst),
      `TB_UNIT_ISSUE_PORTS(u_unit),
      .s_issue_chain_in(u_unit.s_issue_chain_in),
      .s_issue_chain_out(u_unit.s_issue_chain_out),
      `TB_UNIT_SPM_PORTS(u_unit),
      `TB_UNIT_CHAIN_PORTS(u_unit),
      .lookup_index(u_unit.lookup_index),
      .lookup_q(u_unit.lookup_q),
      .lookup_mu(u_unit.lookup_mu),
      .lookup_loaded(u_unit.lookup_loaded)
  );

  // reference arithmetic, independent of the lane datapath
  function automatic word_t mod_mul(word_t x, word_t y, word_t q);
    return word_t'((64'(x) * 64'(y)) % 64'(q));
  endfunction

  function automatic word_t mod_add(word_t x, word_t y, word_t q);
    return word_t'((64'(x) + 64'(y)) % 64'(q));
  endfunction

  function automatic word_t mod_sub(word_t x, word_t y, word_t q);
    return word_t'((64'(x) + 64'(q) - 64'(y) % 64'(q)) % 64'(q));
  endfunction

  // modulus table
  word_t modulus[MODULI];

  always @(posedge clk) begin
    u_unit.lookup_q <= modulus[u_unit.lookup_index];
    u_unit.lookup_mu <= barrett_mu(modulus[u_unit.lookup_index]);
    u_unit.lookup_loaded <= (u_unit.lookup_index != UNLOADED);
  end

  // scratchpad: reads and writes granted at random
  word_t expected_mem[BANK_DEPTH][LANES];
  int first_read_cycle = -1;
  int last_read_cycle = 0;
  int cycle = 0;

  tb_unit_spm #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_spm (
      .unit(u_unit)
  );

  tb_unit_driver u_driver (.unit(u_unit));

  tb_unit_chain #(.LANES(LANES)) u_chain (.unit(u_unit));

  // read grants withheld in bursts, as by a client ranked ahead of the unit
  int read_hold_percent = 0;
  int read_hold_max = 40;
  int read_hold_left = 0;
  int writes_beside_held_read = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (u_unit.m_rd_req_valid && u_unit.m_rd_req_ready) begin
      check(u_unit.m_rd_req_mode == 1'b0 && u_unit.m_rd_req_k == '0 && u_unit.m_rd_req_c == '0,
            "read not a row access");
      if (first_read_cycle < 0) first_read_cycle = cycle;
      last_read_cycle = cycle;
    end
    if (u_unit.m_wr_req_valid && u_unit.m_wr_req_ready && u_unit.m_rd_req_valid && !u_unit.m_rd_req_ready)
      writes_beside_held_read++;
    u_spm.clock_edge();
    if (read_hold_left > 0) begin
      read_hold_left--;
      u_unit.m_rd_req_ready <= 1'b0;
    end else if (read_hold_percent > 0 && $urandom_range(1, 100) <= read_hold_percent) begin
      read_hold_left = $urandom_range(1, read_hold_max);
    end
  end

  // in-flight bookkeeping
  typedef struct {
    int slot;
    int first[5];
    int span[5];
    bit used[5];
    int writes_left;
    bit error;
  } flight_t;

  flight_t flights[$];
  int owner[int];

  function automatic int find_flight(int slot);
    foreach (flights[i]) if (flights[i].slot == slot) return i;
    return -1;
  endfunction

  int writes_seen = 0;
  int writes_expected = 0;

  always @(posedge clk) begin
    if (!rst && u_unit.m_wr_req_valid && u_unit.m_wr_req_ready) begin
      int index;
      writes_seen++;
      check(u_unit.m_wr_req_mask == '1 && u_unit.m_wr_req_mode == 1'b0,
            "write not a whole row access");
      if (!owner.exists(u_unit.m_wr_req_row)) begin
        check(0, $sformatf(
              "write to row %0d that no instruction in flight owns", u_unit.m_wr_req_row));
      end else begin
        index = find_flight(owner[u_unit.m_wr_req_row]);
        if (index >= 0) flights[index].writes_left--;
        for (int b = 0; b < LANES; b++) begin
          check(u_unit.m_wr_req_data[32*b+:32] == expected_mem[u_unit.m_wr_req_row][b], $sformatf(
                "row %0d lane %0d: seen %0d expected %0d",
                u_unit.m_wr_req_row,
                b,
                u_unit.m_wr_req_data[32*b+:32],
                expected_mem[u_unit.m_wr_req_row][b]
                ));
        end
        u_spm.store(u_unit.m_wr_req_row, 1'b0, '0, '0, '1, u_unit.m_wr_req_data);
      end
    end
  end

  // chained rows in and out
  always @(posedge clk) u_chain.in_edge();

  always @(posedge clk) u_chain.out_edge();

  // done reports
  always @(posedge clk) begin
    bit taken;
    u_driver.done_ready_edge();
    u_driver.done_edge(taken);
    if (taken) begin
      automatic int slot = u_driver.last_report.slot;
      automatic int index = find_flight(u_unit.m_done_slot);
      check(!u_chain.holds(slot), $sformatf(
            "slot %0d reported before its last chained row left", slot));
      if (index >= 0) begin
        check(flights[index].writes_left == 0, "done before the last write was granted");
        for (int s = 0; s < 5; s++) begin
          if (flights[index].used[s] && (s == 2 || s == 4)) begin
            for (int r = 0; r < flights[index].span[s] * ROWS_PER_BUFFER; r++)
            owner.delete(flights[index].first[s] * ROWS_PER_BUFFER + r);
          end
        end
        flights.delete(index);
      end
    end
  end

  // instruction generation
  typedef struct {
    bit [7:0] opcode;
    int logn;
    int mod_index;
    int drop_index;
    word_t imm;
    bit acc;
    bit chain_in;
    bit chain_out;
    int csel;
    int buffer[5];
    bit reads[5];
    bit writes[5];
  } instr_t;

  localparam int SLOT_A = 0;
  localparam int SLOT_B = 1;
  localparam int SLOT_D0 = 2;
  localparam int SLOT_C = 3;
  localparam int SLOT_D1 = 4;

  int chain_percent = 15;
  int error_percent = 10;

  function automatic bit overlaps(int first0, int span0, int first1, int span1);
    return (first0 < first1 + span1) && (first1 < first0 + span0);
  endfunction

  function automatic bit conflicts(instr_t instr);
    int span = 1 << (instr.logn - LOGN_MIN);
    foreach (flights[f]) begin
      for (int s = 0; s < 5; s++) begin
        if (!(instr.reads[s] || instr.writes[s])) continue;
        for (int t = 0; t < 5; t++) begin
          if (flights[f].used[t] && overlaps(
                  instr.buffer[s], span, flights[f].first[t], flights[f].span[t]
              ))
            return 1;
        end
      end
    end
    return 0;
  endfunction

  function automatic int random_buffer(int span);
    return $urandom_range(0, (BUFFERS - span) / span) * span;
  endfunction

  // This generator is inlined at every call, so every loop around a call carries
  // unroll_disable. An unrolled loop would copy the generator once per pass and
  // leave the C++ compiler one function of several hundred thousand lines.
  function automatic instr_t random_instr(bit allow_chain);
    instr_t instr;
    int span;
    case ($urandom_range(
        0, 6
    ))
      0: instr.opcode = `DBF_OP_ADD;
      1: instr.opcode = `DBF_OP_SUB;
      2: instr.opcode = `DBF_OP_MUL;
      3: instr.opcode = `DBF_OP_MAC;
      4: instr.opcode = `DBF_OP_SMUL;
      5: instr.opcode = `DBF_OP_RESCALE;
      default: instr.opcode = `DBF_OP_KSIP;
    endcase
    instr.logn = $urandom_range(LOGN_MIN, LOGN_MAX);
    instr.mod_index = $urandom_range(0, UNLOADED - 1);
    instr.drop_index = $urandom_range(0, UNLOADED - 1);
    instr.acc = $urandom_range(0, 1);
    instr.imm = $urandom() % modulus[instr.mod_index];
    if ((instr.opcode == `DBF_OP_SMUL || instr.opcode == `DBF_OP_RESCALE) && $urandom_range(
            1, 100
        ) <= error_percent)
      instr.imm = modulus[instr.mod_index] + $urandom_range(0, 1000);
    for (int s = 0; s < 5; s++) begin
      instr.reads[s]  = 0;
      instr.writes[s] = 0;
    end
    instr.reads[SLOT_A]   = 1;
    instr.writes[SLOT_D0] = 1;
    case (instr.opcode)
      `DBF_OP_SMUL: ;
      `DBF_OP_MAC: begin
        instr.reads[SLOT_B] = 1;
        instr.reads[SLOT_C] = 1;
      end
      `DBF_OP_KSIP: begin
        instr.reads[SLOT_B]   = 1;
        instr.reads[SLOT_C]   = 1;
        instr.writes[SLOT_D1] = 1;
        instr.reads[SLOT_D0]  = instr.acc;
        instr.reads[SLOT_D1]  = instr.acc;
      end
      default: instr.reads[SLOT_B] = 1;
    endcase

    instr.chain_in = 0;
    instr.chain_out = 0;
    instr.csel = 0;
    if (allow_chain && $urandom_range(1, 100) <= chain_percent) begin
      instr.chain_in = 1;
      case (instr.opcode)
        `DBF_OP_SMUL: instr.csel = 0;
        `DBF_OP_MAC, `DBF_OP_KSIP: instr.csel = $urandom_range(0, 2);
        default: instr.csel = $urandom_range(0, 1);
      endcase
    end else if (allow_chain && instr.opcode !=
        `DBF_OP_KSIP
        && $urandom_range(
            1, 100
        ) <= chain_percent) begin
      instr.chain_out = 1;
    end

    // sources apart or equal to a destination, destinations apart
    span = 1 << (instr.logn - LOGN_MIN);
    for (int s = 0; s < 5; s++) instr.buffer[s] = random_buffer(span);
    if (instr.writes[SLOT_D1]) begin
      while (instr.buffer[SLOT_D1] == instr.buffer[SLOT_D0])
      instr.buffer[SLOT_D1] = random_buffer(span);
    end
    foreach (instr.buffer[s]) begin
      if (s == SLOT_D0 || s == SLOT_D1) continue;
      if (instr.opcode == `DBF_OP_RESCALE && s == SLOT_B) begin
        while (instr.buffer[s] == instr.buffer[SLOT_D0]) instr.buffer[s] = random_buffer(span);
        continue;
      end
      if (instr.buffer[s] == instr.buffer[SLOT_D0] && !instr.writes[SLOT_D1]) continue;
      if ($urandom_range(0, 7) == 0) begin
        instr.buffer[s] = instr.buffer[SLOT_D0];
      end else begin
        while (instr.buffer[s] == instr.buffer[SLOT_D0]
               || (instr.writes[SLOT_D1] && instr.buffer[s] == instr.buffer[SLOT_D1]))
        instr.buffer[s] = random_buffer(span);
      end
    end
    return instr;
  endfunction

  function automatic logic [`DBF_INSTR_W-1:0] encode(instr_t instr);
    logic [`DBF_INSTR_W-1:0] bits = '0;
    bits[`DBF_F_OPCODE] = instr.opcode;
    bits[`DBF_F_CHAIN] = instr.chain_out;
    bits[`DBF_F_ACC] = (instr.opcode == `DBF_OP_KSIP) ? instr.acc : 1'b0;
    bits[`DBF_F_CSEL] = instr.chain_in ? 2'(instr.csel) : 2'd0;
    bits[`DBF_F_TAG] = 16'($urandom());
    bits[`DBF_F_LOGN] = 5'(instr.logn);
    bits[`DBF_F_MOD] = 6'(instr.mod_index);
    bits[`DBF_F_SRC0] = 16'(instr.buffer[SLOT_A]);
    bits[`DBF_F_SRC1] = 16'(instr.buffer[SLOT_B]);
    bits[`DBF_F_SRC2] = 16'(instr.buffer[SLOT_C]);
    bits[`DBF_F_DST0] = 16'(instr.buffer[SLOT_D0]);
    bits[`DBF_F_DST1] = 16'(instr.buffer[SLOT_D1]);
    bits[`DBF_F_IMM] = instr.imm;
    bits[`DBF_F_AUX] = 32'(instr.drop_index);
    return bits;
  endfunction

  // what the random phases reached
  int opcode_count[int];
  int chain_in_count = 0;
  int chain_out_count = 0;
  int error_count = 0;
  int rescale_negative = 0;
  int corner_percent = 0;
  int corner_words = 0;
  bit largest_products = 0;
  int largest_words = 0;

  // extreme words: zero, one, the top of the range and both sides of (p - 1) / 2
  function automatic word_t operand_word(word_t bound, bit centered);
    if (largest_products) begin
      largest_words++;
      return centered ? 32'd0 : bound - 32'd1;
    end
    if ($urandom_range(1, 100) > corner_percent) return $urandom() % bound;
    corner_words++;
    case ($urandom_range(
        0, 5
    ))
      0: return 32'd0;
      1: return 32'd1;
      2: return bound - 32'd1;
      3: return bound - 32'd2;
      4: return (bound - 32'd1) / 2;
      default: return (bound + 32'd1) / 2;
    endcase
  endfunction

  function automatic word_t slot_bound(instr_t instr, int slot, word_t p, word_t q);
    return (instr.opcode == `DBF_OP_RESCALE && slot == SLOT_B) ? p : q;
  endfunction

  // fill the sources, compute the expected rows and note the destinations
  task automatic prepare(input instr_t instr, input int slot, output int status);
    int rows = 1 << (instr.logn - LOG_L);
    word_t q = modulus[instr.mod_index];
    word_t p = modulus[instr.drop_index];
    bit rescale = (instr.opcode == `DBF_OP_RESCALE);
    bit unloaded = (instr.mod_index == UNLOADED);
    bit error = unloaded
        || ((instr.opcode == `DBF_OP_SMUL || instr.opcode == `DBF_OP_RESCALE) && instr.imm >= q);
    int chain_slot = (instr.csel == 2) ? SLOT_C : instr.csel;
    flight_t flight;

    if (!opcode_count.exists(instr.opcode)) opcode_count[instr.opcode] = 0;
    opcode_count[instr.opcode]++;
    chain_in_count += instr.chain_in;
    chain_out_count += instr.chain_out;
    error_count += error;
    flight.slot = slot;
    flight.error = error;
    flight.writes_left = 0;
    for (int s = 0; s < 5; s++) begin
      flight.used[s]  = instr.reads[s] || instr.writes[s];
      flight.first[s] = instr.buffer[s];
      flight.span[s]  = 1 << (instr.logn - LOGN_MIN);
    end

    for (int r = 0; r < rows; r++) begin
      row_t operand [5];
      row_t result0;
      row_t result1;
      bit   filled  [5];
      for (int s = 0; s < 5; s++) filled[s] = 0;
      for (int s = 0; s < 5; s++) begin
        int row = instr.buffer[s] * ROWS_PER_BUFFER + r;
        word_t bound = slot_bound(instr, s, p, q);
        if (!instr.reads[s]) continue;
        if (instr.chain_in && s == chain_slot) begin
          row_t chain_row;
          for (int b = 0; b < LANES; b++)
          chain_row[b] = operand_word(bound, rescale && s == SLOT_B);
          u_chain.add_input(chain_row, r == rows - 1);
          operand[s] = chain_row;
        end else if (!filled[s]) begin
          // sources sharing a buffer get words below every bound of theirs
          for (int t = s + 1; t < 5; t++) begin
            if (instr.reads[t] && !(instr.chain_in && t == chain_slot)
                && instr.buffer[t] == instr.buffer[s]) begin
              if (slot_bound(instr, t, p, q) < bound) bound = slot_bound(instr, t, p, q);
              filled[t] = 1;
            end
          end
          for (int b = 0; b < LANES; b++) begin
            u_spm.mem[row][b] = operand_word(bound, rescale && s == SLOT_B);
            expected_mem[row][b] = u_spm.mem[row][b];
          end
        end
      end
      for (int s = 0; s < 5; s++) begin
        int row = instr.buffer[s] * ROWS_PER_BUFFER + r;
        if (instr.reads[s] && !(instr.chain_in && s == chain_slot))
          for (int b = 0; b < LANES; b++) operand[s][b] = u_spm.mem[row][b];
      end

      for (int b = 0; b < LANES; b++) begin
        word_t a = operand[SLOT_A][b];
        word_t bb = operand[SLOT_B][b];
        word_t c = operand[SLOT_C][b];
        case (instr.opcode)
          `DBF_OP_ADD:  result0[b] = mod_add(a, bb, q);
          `DBF_OP_SUB:  result0[b] = mod_sub(a, bb, q);
          `DBF_OP_MUL:  result0[b] = mod_mul(a, bb, q);
          `DBF_OP_MAC:  result0[b] = mod_add(c, mod_mul(a, bb, q), q);
          `DBF_OP_SMUL: result0[b] = mod_mul(a, instr.imm, q);
          `DBF_OP_RESCALE: begin
            word_t centered = (bb <= (p - 1) / 2) ? word_t'(bb % q) : mod_sub(0, (p - bb) % q, q);
            if (bb > (p - 1) / 2) rescale_negative++;
            result0[b] = mod_mul(mod_sub(a, centered, q), instr.imm, q);
          end
          default: begin
            result0[b] = mod_mul(a, bb, q);
            result1[b] = mod_mul(a, c, q);
            if (instr.acc) begin
              result0[b] = mod_add(result0[b], operand[SLOT_D0][b], q);
              result1[b] = mod_add(result1[b], operand[SLOT_D1][b], q);
            end
          end
        endcase
      end

      if (instr.chain_out) begin
        u_chain.add_output(result0, r == rows - 1, !error, slot);
      end else if (!error) begin
        for (int s = 0; s < 5; s++) begin
          int row = instr.buffer[s] * ROWS_PER_BUFFER + r;
          if (!instr.writes[s]) continue;
          expected_mem[row] = (s == SLOT_D0) ? result0 : result1;
          owner[row] = slot;
          flight.writes_left++;
          writes_expected++;
        end
      end
    end
    flights.push_back(flight);
    status = unloaded ? `DBF_ST_MOD_NOT_LOADED : error ? `DBF_ST_ILLEGAL_FIELD : `DBF_ST_OK;
  endtask

  // issue driver: offers an instruction once nothing in flight shares its buffers
  instr_t pending[$];
  bit pending_chain_allowed = 1;

  always @(posedge clk) begin
    bit taken;
    bit free;
    u_driver.issue_edge(taken, free);
    if (free && pending.size() != 0 && !conflicts(pending[0])) begin
      instr_t instr;
      int status;
      instr = pending.pop_front();
      prepare(instr, u_driver.next_slot, status);
      u_driver.offer(encode(instr), status, instr.chain_in, instr.chain_out);
    end
  end

  always @(negedge clk) unit_clock_enable <= rst || !gate_when_idle || u_driver.busy();

  task automatic wait_idle(input int limit);
    int waited = 0;
    while ((pending.size() != 0 || u_driver.busy() || u_chain.busy()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, "unit did not drain");
    if (waited >= limit) $fatal(1, "ewu test stopped: unit did not drain");
  endtask

  task automatic set_pressure(int percent);
    u_spm.read_grant_percent = percent;
    u_spm.write_grant_percent = percent;
    u_chain.valid_percent = percent;
    u_chain.ready_percent = percent;
    u_driver.done_ready_percent = percent;
  endtask

  // back-to-back stream of one kind at full grant rate, reads per cycle measured
  task automatic measure(input bit [7:0] opcode, input bit acc, input string name,
                         input real target_rows_per_cycle);
    int  reads_before;
    int  dones_before;
    int  count = 12;
    int  logn = LOGN_MAX - 1;
    int  span = 1 << (logn - LOGN_MIN);
    int  per_row = (opcode == `DBF_OP_KSIP) ? (acc ? 5 : 3) : 2;
    int  groups = (BUFFERS / (5 * span) < 8) ? BUFFERS / (5 * span) : 8;
    real busy;
    set_pressure(100);
    error_percent = 0;
    wait_idle(100000);
    reads_before = u_spm.read_grants;
    first_read_cycle = -1;
    /*verilator unroll_disable*/
    for (int n = 0; n < count; n++) begin
      instr_t instr;
      do
      instr = random_instr(0);
      while (instr.opcode != opcode || (opcode == `DBF_OP_KSIP && instr.acc != acc));
      instr.logn = logn;
      // five limbs per instruction, rotated so neighbours never share one
      for (int s = 0; s < 5; s++) instr.buffer[s] = ((n % groups) * 5 + s) * span;
      pending.push_back(instr);
    end
    wait_idle(100000);
    busy = real'(u_spm.read_grants - reads_before) / real'(last_read_cycle - first_read_cycle + 1);
    $display(
        "FIGURE ewu %s reads per cycle, back to back: measured %0.3f, target 1.000", name,
        real'(u_spm.read_grants - reads_before) / real'(last_read_cycle - first_read_cycle + 1));
    $display("FIGURE ewu %s rows per cycle: measured %0.3f, target %0.3f", name, busy / per_row,
             target_rows_per_cycle);
    check(busy > 0.97, $sformatf("%s stream left the read port idle", name));
  endtask

  task automatic random_phase(input int count, input int pressure);
    set_pressure(pressure);
    error_percent = 10;
    /*verilator unroll_disable*/
    for (int n = 0; n < count; n++) pending.push_back(random_instr(1));
    wait_idle(400000);
  endtask

  // moduli at both ends of the range, extreme words and IMM of 0, 1 and q - 1
  task automatic corner_phase(input int count);
    int ends[3] = '{2, 3, 6};
    set_pressure(70);
    error_percent  = 0;
    corner_percent = 60;
    /*verilator unroll_disable*/
    for (int n = 0; n < count; n++) begin
      instr_t instr;
      instr = random_instr(1);
      instr.mod_index = ends[n%3];
      instr.drop_index = ends[(n/3)%3];
      case ($urandom_range(
          0, 2
      ))
        0: instr.imm = 32'd0;
        1: instr.imm = 32'd1;
        default: instr.imm = modulus[instr.mod_index] - 32'd1;
      endcase
      pending.push_back(instr);
    end
    wait_idle(400000);
    corner_percent = 0;
  endtask

  // every word at the top of its range and IMM = q - 1, which gives each
  // operation its largest product, up to (2q - 2)(q - 1) for RESCALE with q = p
  task automatic largest_phase(input int count);
    int ends[3] = '{2, 3, 6};
    set_pressure(70);
    error_percent = 0;
    largest_products = 1;
    /*verilator unroll_disable*/
    for (int n = 0; n < count; n++) begin
      instr_t instr;
      instr = random_instr(1);
      instr.mod_index = ends[n%3];
      instr.drop_index = (n % 2 == 0) ? instr.mod_index : ends[(n/3)%3];
      instr.imm = modulus[instr.mod_index] - 32'd1;
      pending.push_back(instr);
    end
    wait_idle(400000);
    largest_products = 0;
  endtask

  // a chained instruction whose last row waits at the chain output while the unit has nothing
  // else to do
  task automatic chain_hold_phase();
    instr_t instr;
    set_pressure(100);
    wait_idle(100000);
    do instr = random_instr(0); while (instr.opcode == `DBF_OP_KSIP);
    instr.logn = LOGN_MIN;
    instr.chain_out = 1;
    gate_when_idle = 1;
    pending.push_back(instr);
    u_chain.hold_last(1 << (instr.logn - LOG_L), 200, 10000);
    wait_idle(10000);
    gate_when_idle = 0;
  endtask

  // distinct buffers, then one source moved onto one destination
  function automatic instr_t alias_instr(bit [7:0] opcode, bit acc, int source, int destination);
    instr_t instr;
    int span;
    do
    instr = random_instr(0);
    while (instr.opcode != opcode || (opcode == `DBF_OP_KSIP && instr.acc != acc));
    span = 1 << (instr.logn - LOGN_MIN);
    for (int s = 0; s < 5; s++) begin
      bit taken;
      do begin
        instr.buffer[s] = random_buffer(span);
        taken = 0;
        for (int t = 0; t < s; t++) taken |= (instr.buffer[t] == instr.buffer[s]);
      end while (taken);
    end
    if (source >= 0) instr.buffer[source] = instr.buffer[destination];
    return instr;
  endfunction

  // Sources equal to a destination of their own instruction, while read grants
  // are withheld for up to 40 cycles. A burst longer than the lanes lets a row's
  // write reach the scratchpad ahead of a late read of the same row.
  task automatic alias_phase(input int count);
    bit [7:0] opcodes[6] = '{
        `DBF_OP_ADD,
        `DBF_OP_SUB,
        `DBF_OP_MUL,
        `DBF_OP_MAC,
        `DBF_OP_RESCALE,
        `DBF_OP_KSIP
    };
    set_pressure(70);
    error_percent = 0;
    read_hold_percent = 8;

    // every source on every destination
    /*verilator unroll_disable*/
    foreach (opcodes[o]) begin
      /*verilator unroll_disable*/
      for (int acc = 0; acc < 2; acc++) begin
        instr_t shape;
        if (acc == 1 && opcodes[o] != `DBF_OP_KSIP) continue;
        shape = alias_instr(opcodes[o], acc[0], -1, 0);
        /*verilator unroll_disable*/
        for (int source = 0; source < 5; source++) begin
          if (source == SLOT_D0 || source == SLOT_D1 || !shape.reads[source]) continue;
          /*verilator unroll_disable*/
          for (int destination = 0; destination < 5; destination++) begin
            if (!shape.writes[destination]) continue;
            /*verilator unroll_disable*/
            for (int n = 0; n < 3; n++)
            pending.push_back(alias_instr(opcodes[o], acc[0], source, destination));
          end
        end
      end
    end

    // several sources at once
    /*verilator unroll_disable*/
    for (int n = 0; n < count; n++) begin
      instr_t instr;
      instr = alias_instr(opcodes[$urandom_range(0, 5)], $urandom_range(0, 1), -1, 0);
      for (int s = 0; s < 5; s++) begin
        if (s == SLOT_D0 || s == SLOT_D1 || !instr.reads[s]) continue;
        if ($urandom_range(0, 1) == 0) continue;
        instr.buffer[s] = (instr.writes[SLOT_D1] && $urandom_range(0, 1) == 1) ?
            instr.buffer[SLOT_D1] : instr.buffer[SLOT_D0];
      end
      pending.push_back(instr);
    end
    wait_idle(400000);
    read_hold_percent = 0;
  endtask

  // KSIP with SRC2 on DST0 while a client ranked ahead takes the read port for
  // up to 63 cycles at a time, one short of the arbiter's age limit, and every
  // write is granted at once. Each size and ACC value gets its own instructions.
  task automatic busy_read_phase(input int per_shape);
    int beside_before = writes_beside_held_read;
    set_pressure(100);
    error_percent = 0;
    read_hold_percent = 25;
    read_hold_max = 63;
    /*verilator unroll_disable*/
    for (int logn = LOGN_MIN; logn <= LOGN_MAX; logn++) begin
      /*verilator unroll_disable*/
      for (int acc = 0; acc < 2; acc++) begin
        /*verilator unroll_disable*/
        for (int n = 0; n < per_shape; n++) begin
          instr_t instr;
          do instr = alias_instr(`DBF_OP_KSIP, acc[0], SLOT_C, SLOT_D0); while (instr.logn != logn);
          pending.push_back(instr);
        end
      end
    end
    wait_idle(400000);
    check(writes_beside_held_read > beside_before, "no write was granted while a read of the unit was held back");
    $display("ewu L=%0d busy read port: %0d writes granted beside a held read", LANES,
             writes_beside_held_read - beside_before);
    read_hold_percent = 0;
    read_hold_max = 40;
  endtask

  task automatic clear_books();
    pending.delete();
    flights.delete();
    owner.delete();
    u_driver.clear();
    u_chain.clear();
  endtask

  initial begin
    int seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    fill_moduli(modulus, '{32'h7ff0_0000, 32'h0001_0001, 32'h0001_0001},
                '{32'h7fff_fffd, 32'h0003_ffff, 32'h7fff_fffd}, 1'b0);
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;

    if ($test$plusargs("busy_read_only")) begin
      busy_read_phase(4);
      check(writes_seen == writes_expected, $sformatf(
            "%0d writes seen, %0d expected", writes_seen, writes_expected));
      $display("ewu L=%0d busy read port: %0d checks, %0d errors, %0d instructions done", LANES,
               checks, errors, u_driver.dones);
      if (errors != 0 || checks == 0) $fatal(1, "ewu test failed");
      $finish;
    end

    if ($test$plusargs("alias_only")) begin
      alias_phase(RANDOM_INSTRUCTIONS / 8);
      check(writes_seen == writes_expected, $sformatf(
            "%0d writes seen, %0d expected", writes_seen, writes_expected));
      $display("ewu L=%0d aliased operands: %0d checks, %0d errors, %0d instructions done", LANES,
               checks, errors, u_driver.dones);
      if (errors != 0 || checks == 0) $fatal(1, "ewu test failed");
      $finish;
    end

    random_phase(RANDOM_INSTRUCTIONS / 2, 70);
    random_phase(RANDOM_INSTRUCTIONS / 4, 35);
    random_phase(RANDOM_INSTRUCTIONS / 4, 100);
    corner_phase(RANDOM_INSTRUCTIONS / 4);
    largest_phase(RANDOM_INSTRUCTIONS / 8);

    // reset in mid-traffic, then an instruction in the first cycle after it
    set_pressure(70);
    /*verilator unroll_disable*/
    for (int n = 0; n < 12; n++) pending.push_back(random_instr(1));
    repeat (60) @(posedge clk);
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    clear_books();
    writes_expected = writes_seen;
    pending.push_back(random_instr(0));
    rst <= 1'b0;
    @(posedge clk);
    wait_idle(100000);
    /*verilator unroll_disable*/
    for (int n = 0; n < 20; n++) pending.push_back(random_instr(1));
    wait_idle(400000);

    // chained KSIP whose slot frees before its last beat, then a chained SMUL
    set_pressure(70);
    /*verilator unroll_disable*/
    for (int n = 0; n < 8; n++) begin
      instr_t instr;
      do instr = random_instr(0); while (instr.opcode != `DBF_OP_KSIP);
      instr.chain_in = 1;
      instr.csel = n % 3;
      pending.push_back(instr);
      do instr = random_instr(0); while (instr.opcode != `DBF_OP_SMUL);
      instr.chain_in = 1;
      instr.csel = 0;
      pending.push_back(instr);
    end
    wait_idle(100000);

    // a chained KSIP on SRC2 writes no row before its first chained row, since
    // its DST0 may be the buffer that the producer is still reading
    set_pressure(100);
    u_chain.valid_percent = 0;
    /*verilator unroll_disable*/
    for (int n = 0; n < 2; n++) begin
      instr_t instr;
      int writes_before;
      writes_before = writes_seen;
      do instr = random_instr(0); while (instr.opcode != `DBF_OP_KSIP || instr.acc != n);
      instr.chain_in = 1;
      instr.csel = 2;
      instr.buffer[SLOT_A] = instr.buffer[SLOT_D0];
      pending.push_back(instr);
      repeat (200) @(posedge clk);
      check(writes_seen == writes_before, "chained KSIP wrote before its first chained row");
      u_chain.valid_percent = 100;
      wait_idle(100000);
      u_chain.valid_percent = 0;
    end
    set_pressure(70);

    chain_hold_phase();

    // a modulus that is not loaded, which decode normally catches first
    /*verilator unroll_disable*/
    for (int n = 0; n < 6; n++) begin
      instr_t instr;
      instr = random_instr(1);
      instr.mod_index = UNLOADED;
      pending.push_back(instr);
    end
    wait_idle(100000);

    alias_phase(RANDOM_INSTRUCTIONS / 8);
    busy_read_phase(2);

    measure(`DBF_OP_ADD, 1'b0, "ADD", 0.5);
    measure(`DBF_OP_KSIP, 1'b1, "KSIP accumulate", 0.2);
    measure(`DBF_OP_KSIP, 1'b0, "KSIP", 1.0 / 3.0);

    repeat (20) @(posedge clk);
    foreach (opcode_count[op]) $display("opcode %02h: %0d instructions", op, opcode_count[op]);
    $display("chained in %0d, chained out %0d, failed %0d", chain_in_count, chain_out_count,
             error_count);
    check(opcode_count.num() == 7, "an opcode was never issued");
    check(chain_in_count > 0 && chain_out_count > 0 && error_count > 0,
          "chaining or the immediate check was never reached");
    check(rescale_negative > 0, "no rescale word above (p - 1) / 2");
    check(corner_words > 0, "no extreme operand word was drawn");
    check(largest_words > 0, "no largest product was formed");
    check(writes_seen == writes_expected, $sformatf(
          "%0d writes seen, %0d expected", writes_seen, writes_expected));
    $display("ewu L=%0d: %0d checks, %0d errors, %0d instructions done", LANES, checks, errors,
             u_driver.dones);
    if (errors != 0 || checks == 0) $fatal(1, "ewu test failed");
    $finish;
  end

  initial begin
    repeat (2000000) @(posedge clk);
    $fatal(1, "ewu test timed out");
  end

endmodule
