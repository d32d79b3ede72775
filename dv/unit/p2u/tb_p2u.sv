`include "dbf_defs.vh"
`include "tb_unit_ports.svh"

module tb_p2u #(
    parameter int LANES = 16,
    parameter int BANK_DEPTH = 256,
    parameter int RANDOM_INSTRUCTIONS = 120,
    parameter int WATCHDOG_CYCLES = 3000000
);

  import tb_unit_pkg::*;

  localparam int LOG_L = $clog2(LANES);
  localparam int BUFFERS = 8 * BANK_DEPTH / LANES;
  localparam int ROWS_PER_BUFFER = LANES / 8;
  localparam int LOGN_MAX = 2 * LOG_L;
  localparam int LOGN_MIN = LOGN_MAX - 3;
  localparam int UNLOADED = MODULI - 1;
  localparam int IN_PLACE_MOD = MODULI - 7;

  typedef word_t row_t[LANES];

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: p2u test did not finish within %0d cycles", WATCHDOG_CYCLES);
  end

  tb_unit_if #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_unit (
      .clk(clk),
      .rst(rst)
  );

  // unit clock, stopped like the cluster's gate once nothing is in flight
  bit gate_when_idle = 0;
  logic unit_clock_enable;
  logic unit_clk;

  dbf_clock_gate u_gate (
      .clk_in(clk),
      .enable(unit_clock_enable),
      .test_enable(1'b0),
      .clk_out(unit_clk)
  );

  dbf_p2u #(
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
      `TB_UNIT_LOOKUP_PORTS(u_unit)
  );

  // reference arithmetic on 64- and 128-bit integers
  function automatic longint unsigned pow_mod(longint unsigned base, longint unsigned exponent,
                                              longint unsigned p);
    longint unsigned result = 1;
    base = base % p;
    while (exponent != 0) begin
      if (exponent[0]) result = (result * base) % p;
      base = (base * base) % p;
      exponent = exponent >> 1;
    end
    return result;
  endfunction

  function automatic int scratch_count(int beta, int logn);
    int m = 1;
    while (31 * m <= 2 * beta + logn + 1) m++;
    return (m > 3) ? 3 : m;
  endfunction

  // x from its residues by the CRT sum, centered, then reduced to beta bits
  function automatic word_t recover_ref(word_t residue[3], word_t p[3], int m, int beta);
    logic [127:0] product = 1;
    logic [127:0] sum = 0;
    logic [127:0] x;
    logic [127:0] centered;
    for (int i = 0; i < m; i++) product = product * 128'(p[i]);
    for (int i = 0; i < m; i++) begin
      logic [127:0] others = product / 128'(p[i]);
      longint unsigned inverse = pow_mod(longint'(others % 128'(p[i])), longint'(p[i] - 2),
                                         longint'(p[i]));
      sum = (sum + 128'(residue[i]) * others % product * 128'(inverse)) % product;
    end
    x = sum;
    centered = (2 * x > product) ? x - product : x;
    return word_t'(centered & ((128'd1 << beta) - 1));
  endfunction

  function automatic word_t lift_ref(word_t a, word_t p, int beta);
    longint c = (longint'(a) < (longint'(1) << (beta - 1))) ? longint'(a)
        : longint'(a) - (longint'(1) << beta);
    return word_t'(((c % longint'(p)) + longint'(p)) % longint'(p));
  endfunction

  // modulus table of primes
  word_t modulus[MODULI];

  always @(posedge clk) begin
    u_unit.lookup_q <= modulus[u_unit.lookup_index];
    u_unit.lookup_q_inv_neg <= inverse_neg(modulus[u_unit.lookup_index]);
    u_unit.lookup_r2 <= montgomery_r2(modulus[u_unit.lookup_index]);
    u_unit.lookup_loaded <= (u_unit.lookup_index != UNLOADED);
  end

  // scratchpad
  word_t expected_mem[BANK_DEPTH][LANES];
  int cycle = 0;
  int first_read_cycle = -1;

  tb_unit_spm #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_spm (
      .unit(u_unit)
  );

  tb_unit_driver u_driver (.unit(u_unit));

  tb_unit_chain #(
      .LANES(LANES)
  ) u_chain (
      .unit(u_unit)
  );

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (u_unit.m_rd_req_valid && first_read_cycle < 0) first_read_cycle = cycle;
    if (u_unit.m_rd_req_valid && u_unit.m_rd_req_ready) begin
      check(u_unit.m_rd_req_mode == 1'b0 && u_unit.m_rd_req_k == '0 && u_unit.m_rd_req_c == '0
            && !u_unit.m_rd_req_boost, "read not a plain row access");
    end
    u_spm.clock_edge();
  end

  // in-flight bookkeeping
  typedef struct {
    int slot;
    int status;
    int first_row[4];
    int rows[4];
    int writes;
    int writes_expected;
    string what;
  } flight_t;

  flight_t flights[$];
  int owner[int];
  int writes_seen = 0;
  int writes_expected = 0;
  int first_write_cycle = -1;
  int last_write_cycle = 0;

  function automatic int find_flight(int slot);
    foreach (flights[i]) if (flights[i].slot == slot) return i;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst && u_unit.m_wr_req_valid && u_unit.m_wr_req_ready) begin
      writes_seen++;
      if (first_write_cycle < 0) first_write_cycle = cycle;
      last_write_cycle = cycle;
      check(u_unit.m_wr_req_mask == '1 && u_unit.m_wr_req_mode == 1'b0,
            "write not a whole row access");
      if (!owner.exists(u_unit.m_wr_req_row) || owner[u_unit.m_wr_req_row] < 0) begin
        check(0, $sformatf("write to row %0d, which no destination in flight owns",
                           u_unit.m_wr_req_row));
      end else begin
        int index;
        index = find_flight(owner[u_unit.m_wr_req_row]);
        if (index >= 0) flights[index].writes++;
        u_spm.store(u_unit.m_wr_req_row, 1'b0, '0, '0, '1, u_unit.m_wr_req_data);
      end
    end
  end

  // chained rows in and out
  always @(posedge clk) u_chain.in_edge();

  always @(posedge clk) u_chain.out_edge();

  // done reports, with every destination row compared at the report
  always @(posedge clk) begin
    bit taken;
    u_driver.done_ready_edge();
    u_driver.done_edge(taken);
    if (taken) begin
      flight_t flight;
      int wrong[4];
      wrong = '{default: 0};
      flight = flights.pop_front();
      check(!u_chain.holds(flight.slot), $sformatf(
            "slot %0d reported before its last chained row left", flight.slot));
      check(flight.writes == flight.writes_expected, $sformatf(
            "slot %0d: %0d row writes before its report, expected %0d",
            flight.slot, flight.writes, flight.writes_expected));
      for (int s = 0; s < 4; s++) begin
        for (int r = 0; r < flight.rows[s]; r++) begin
          int row;
          row = flight.first_row[s] + r;
          if (owner.exists(row) && owner[row] == flight.slot) begin
            for (int b = 0; b < LANES; b++) begin
              if (u_spm.mem[row][b] != expected_mem[row][b]) wrong[s]++;
              check(u_spm.mem[row][b] == expected_mem[row][b], $sformatf(
                    "slot %0d row %0d lane %0d: seen %0d expected %0d",
                    flight.slot, row, b, u_spm.mem[row][b], expected_mem[row][b]));
            end
          end
          owner.delete(row);
        end
      end
      if (wrong.sum() != 0)
        $display("slot %0d, %s: %0d, %0d and %0d words wrong in limbs 0 to 2", flight.slot,
                 flight.what, wrong[0], wrong[1], wrong[2]);
    end
  end

  // instructions
  typedef struct {
    bit [7:0] opcode;
    int logn;
    int mod_index;
    int beta;
    int src;
    int dst;
    bit chain_in;
    bit chain_out;
    bit keep_source;
    bit wide_source;
  } instr_t;

  function automatic int span_of(int logn);
    return 1 << (logn - LOGN_MIN);
  endfunction

  function automatic int m_of(instr_t instr);
    return scratch_count(instr.beta, instr.logn);
  endfunction

  function automatic int source_limbs(instr_t instr);
    if (instr.opcode == `DBF_OP_P2RECOVER) return instr.chain_in ? 0 : m_of(instr);
    return 1;
  endfunction

  function automatic int dest_limbs(instr_t instr);
    if (instr.opcode == `DBF_OP_P2LIFT) return instr.chain_out ? 0 : m_of(instr);
    return 1;
  endfunction

  function automatic bit overlaps(int first0, int span0, int first1, int span1);
    return (first0 < first1 + span1) && (first1 < first0 + span0);
  endfunction

  function automatic bit conflicts(instr_t instr);
    int span = span_of(instr.logn) * ROWS_PER_BUFFER;
    int src_rows = source_limbs(instr) * span;
    int dst_rows = dest_limbs(instr) * span;
    foreach (flights[f]) begin
      for (int s = 0; s < 4; s++) begin
        if (flights[f].rows[s] == 0) continue;
        if (overlaps(instr.src * ROWS_PER_BUFFER, src_rows, flights[f].first_row[s],
                     flights[f].rows[s])
            || overlaps(instr.dst * ROWS_PER_BUFFER, dst_rows, flights[f].first_row[s],
                        flights[f].rows[s]))
          return 1;
      end
    end
    return 0;
  endfunction

  // source and destination regions apart, each limb set aligned to its size
  function automatic void place(ref instr_t instr);
    int span = span_of(instr.logn);
    int sources = (source_limbs(instr) == 0) ? 1 : source_limbs(instr);
    int dests = (dest_limbs(instr) == 0) ? 1 : dest_limbs(instr);
    int half = BUFFERS / 2;
    instr.src = $urandom_range(0, (half - sources * span) / span) * span;
    instr.dst = half + $urandom_range(0, (half - dests * span) / span) * span;
    if ($urandom_range(0, 1)) begin
      instr.src += half;
      instr.dst -= half;
    end
  endfunction

  // the destination over one source limb, or a lift source over one destination limb
  function automatic void place_in_place(ref instr_t instr, input int limb);
    int span = span_of(instr.logn);
    int base = $urandom_range(0, (BUFFERS - 3 * span) / span) * span;
    if (instr.opcode == `DBF_OP_P2LIFT) begin
      instr.dst = base;
      instr.src = base + limb * span;
    end else begin
      instr.src = base;
      instr.dst = base + limb * span;
    end
  endfunction

  function automatic instr_t random_instr(bit allow_chain);
    instr_t instr;
    instr.opcode = $urandom_range(0, 1) ? `DBF_OP_P2LIFT : `DBF_OP_P2RECOVER;
    instr.logn = $urandom_range(LOGN_MIN, LOGN_MAX);
    case ($urandom_range(0, 5))
      0: instr.beta = 0;
      1: instr.beta = 1;
      2: instr.beta = 30;
      3: instr.beta = 31;
      default: instr.beta = $urandom_range(0, 31);
    endcase
    instr.chain_in = 0;
    instr.chain_out = 0;
    instr.keep_source = 0;
    instr.wide_source = allow_chain && ($urandom_range(0, 3) == 0);
    if (allow_chain && $urandom_range(0, 4) == 0) begin
      instr.beta = $urandom_range(1, (29 - instr.logn) / 2);
      if (instr.opcode == `DBF_OP_P2LIFT) instr.chain_out = 1;
      else instr.chain_in = 1;
    end
    instr.mod_index = $urandom_range(0, UNLOADED - 3);
    place(instr);
    return instr;
  endfunction

  function automatic logic [`DBF_INSTR_W-1:0] encode(instr_t instr);
    logic [`DBF_INSTR_W-1:0] bits = '0;
    bits[`DBF_F_OPCODE] = instr.opcode;
    bits[`DBF_F_CHAIN] = instr.chain_out;
    bits[`DBF_F_TAG] = 16'($urandom());
    bits[`DBF_F_LOGN] = 5'(instr.logn);
    bits[`DBF_F_MOD] = 6'(instr.mod_index);
    bits[`DBF_F_SRC0] = 16'(instr.src);
    bits[`DBF_F_DST0] = 16'(instr.dst);
    bits[`DBF_F_IMM] = {$urandom(), 6'(instr.beta)};
    bits[`DBF_F_DST1] = 16'($urandom());
    bits[`DBF_F_SRC1] = 16'($urandom());
    bits[`DBF_F_ADDR] = {$urandom(), $urandom()};
    bits[`DBF_F_AUX] = $urandom();
    return bits;
  endfunction

  function automatic int expected_status(instr_t instr);
    int m = m_of(instr);
    if (instr.opcode != `DBF_OP_P2LIFT && instr.opcode != `DBF_OP_P2RECOVER)
      return `DBF_ST_ILLEGAL_OPCODE;
    for (int i = 0; i < m; i++)
      if ((instr.mod_index + i) % MODULI == UNLOADED) return `DBF_ST_MOD_NOT_LOADED;
    if (instr.beta > 31) return `DBF_ST_BETA_RANGE;
    if ((instr.chain_in || instr.chain_out) && (m != 1 || instr.beta == 0)) return `DBF_ST_CHAIN;
    return `DBF_ST_OK;
  endfunction

  // what the phases reached
  int lift_count[4];
  int recover_count[4];
  int beta_seen[32];
  int negative_words = 0;
  int chained_count = 0;
  int error_count = 0;
  int roundtrips = 0;
  int in_place_count[2][4];
  int wide_words = 0;
  word_t roundtrip_source[int][LANES];

  task automatic prepare(instr_t instr, int slot);
    flight_t flight;
    int status = expected_status(instr);
    int m = m_of(instr);
    int rows = 1 << (instr.logn - LOG_L);
    int beta = instr.beta;
    bit lift = (instr.opcode == `DBF_OP_P2LIFT);
    bit runs = (status == `DBF_ST_OK) && (beta != 0);
    word_t p[3];
    word_t limit = (beta >= 32 || beta == 0) ? 32'hffff_ffff : (32'd1 << beta);

    for (int i = 0; i < 3; i++) p[i] = modulus[(instr.mod_index + i) % MODULI];
    flight.slot = slot;
    flight.what = $sformatf("opcode 0x%02x at 2^%0d, beta %0d, buffer %0d to %0d", instr.opcode,
                            instr.logn, beta, instr.src, instr.dst);
    flight.status = status;
    flight.writes = 0;
    flight.writes_expected = 0;
    for (int s = 0; s < 4; s++) begin
      flight.first_row[s] = 0;
      flight.rows[s] = 0;
    end
    if (status != `DBF_ST_OK) error_count++;
    if (instr.chain_in || instr.chain_out) chained_count++;
    if (runs && beta < 32) beta_seen[beta]++;
    if (runs && lift) lift_count[m]++;
    if (runs && !lift) recover_count[m]++;

    // destinations start with noise, kept by failed and beta = 0 instructions
    for (int d = 0; d < dest_limbs(instr); d++) begin
      flight.first_row[d] = (instr.dst + d * span_of(instr.logn)) * ROWS_PER_BUFFER;
      flight.rows[d] = rows;
      for (int r = 0; r < rows; r++) begin
        int row = flight.first_row[d] + r;
        for (int b = 0; b < LANES; b++) begin
          u_spm.mem[row][b] = $urandom();
          expected_mem[row][b] = u_spm.mem[row][b];
        end
        owner[row] = slot;
      end
    end
    flight.first_row[3] = instr.src * ROWS_PER_BUFFER;
    flight.rows[3] = source_limbs(instr) * rows;

    // another opcode reads nothing
    if (instr.opcode != `DBF_OP_P2LIFT && instr.opcode != `DBF_OP_P2RECOVER) rows = 0;
    for (int r = 0; r < rows; r++) begin
      row_t result[3];
      row_t chained;
      for (int b = 0; b < LANES; b++) begin
        word_t residue[3];
        word_t a;
        if (lift) begin
          int row = instr.src * ROWS_PER_BUFFER + r;
          // a wide source word is taken mod 2^beta
          if (!instr.keep_source)
            u_spm.mem[row][b] = instr.wide_source ? $urandom() : $urandom() % limit;
          a = u_spm.mem[row][b] & (limit - 1);
          if (runs && u_spm.mem[row][b] != a) wide_words++;
          if (beta > 0 && beta < 32 && a >= (32'd1 << (beta - 1))) negative_words++;
          if (instr.keep_source) roundtrip_source[r][b] = a;
          for (int i = 0; i < m; i++) result[i][b] = (runs ? lift_ref(a, p[i], beta) : 0);
        end else begin
          for (int i = 0; i < 3; i++) begin
            int row = (instr.src + i * span_of(instr.logn)) * ROWS_PER_BUFFER + r;
            if (i >= m) begin
              residue[i] = 0;
            end else if (instr.chain_in) begin
              residue[i] = $urandom() % p[i];
            end else begin
              if (!instr.keep_source) u_spm.mem[row][b] = $urandom() % p[i];
              residue[i] = u_spm.mem[row][b];
            end
          end
          chained[b] = residue[0];
          result[0][b] = runs ? recover_ref(residue, p, m, beta) : 0;
          if (instr.keep_source) begin
            check(result[0][b] == roundtrip_source[r][b], $sformatf(
                  "reference: lift then recover of %0d gives %0d", roundtrip_source[r][b],
                  result[0][b]));
            result[0][b] = roundtrip_source[r][b];
          end
        end
      end

      if (instr.chain_in) u_chain.add_input(chained, r == rows - 1);
      if (instr.chain_out) begin
        u_chain.add_output(result[0], r == rows - 1, runs, slot);
      end else if (runs) begin
        for (int d = 0; d < dest_limbs(instr); d++) begin
          expected_mem[flight.first_row[d]+r] = result[d];
          flight.writes_expected++;
          writes_expected++;
        end
      end
    end
    flights.push_back(flight);
  endtask

  // issue driver: offers an instruction once nothing in flight shares its rows
  instr_t pending[$];
  int last_issue_cycle = 0;

  always @(posedge clk) begin
    bit taken;
    bit free;
    u_driver.issue_edge(taken, free);
    if (taken) last_issue_cycle = cycle;
    if (free && pending.size() != 0 && !conflicts(pending[0])) begin
      instr_t instr;
      instr = pending.pop_front();
      prepare(instr, u_driver.next_slot);
      u_driver.offer(encode(instr), expected_status(instr), instr.chain_in, instr.chain_out);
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
  endtask

  task automatic set_pressure(int percent);
    u_spm.read_grant_percent = percent;
    u_spm.write_grant_percent = percent;
    u_chain.valid_percent = percent;
    u_chain.ready_percent = percent;
    u_driver.done_ready_percent = percent;
  endtask

  // beta = 0, 1, 30 and 31 at every size, lifted and recovered
  task automatic directed_phase();
    int betas[4] = '{0, 1, 30, 31};
    set_pressure(80);
    for (int logn = LOGN_MIN; logn <= LOGN_MAX; logn++) begin
      foreach (betas[j]) begin
        for (int op = 0; op < 2; op++) begin
          instr_t instr = random_instr(0);
          instr.opcode = op ? `DBF_OP_P2RECOVER : `DBF_OP_P2LIFT;
          instr.logn = logn;
          instr.beta = betas[j];
          place(instr);
          pending.push_back(instr);
        end
      end
    end
    wait_idle(1000000);
  endtask

  // Lifts with the source under each destination limb and recoveries with the
  // destination over each source limb, on three primes between 2^30 and 2^31.
  // At the full size a limb is longer than the lane pipeline, so a write can
  // reach a source row before its last read.
  task automatic in_place_phase(input int pressure);
    int betas[2] = '{15, 31};
    int errors_before = errors;
    set_pressure(pressure);
    for (int logn = LOGN_MIN; logn <= LOGN_MAX; logn++) begin
      foreach (betas[j]) begin
        for (int op = 0; op < 2; op++) begin
          instr_t instr = random_instr(0);
          instr.opcode = op ? `DBF_OP_P2RECOVER : `DBF_OP_P2LIFT;
          instr.logn = logn;
          instr.beta = betas[j];
          instr.mod_index = IN_PLACE_MOD;
          for (int limb = 0; limb < m_of(instr); limb++) begin
            place_in_place(instr, limb);
            pending.push_back(instr);
            in_place_count[op][m_of(instr)]++;
          end
        end
      end
    end
    wait_idle(2000000);
    $display("in place at %0d%% grants: %0d errors", pressure, errors - errors_before);
  endtask

  task automatic check_in_place_count();
    for (int op = 0; op < 2; op++)
      for (int m = 2; m <= 3; m++)
        check(in_place_count[op][m] > 0, $sformatf("no in-place %s with m = %0d",
                                                   op ? "recovery" : "lift", m));
  endtask

  // a lift and the recovery of its limbs, which must return the input
  task automatic roundtrip(int beta, int logn);
    instr_t lift = random_instr(0);
    instr_t back;
    lift.opcode = `DBF_OP_P2LIFT;
    lift.logn = logn;
    lift.beta = beta;
    place(lift);
    lift.keep_source = 0;
    pending.push_back(lift);
    wait_idle(200000);
    back = lift;
    back.opcode = `DBF_OP_P2RECOVER;
    back.src = lift.dst;
    back.dst = lift.src;
    back.keep_source = 1;
    for (int r = 0; r < (1 << (logn - LOG_L)); r++)
      for (int b = 0; b < LANES; b++)
        roundtrip_source[r][b] = u_spm.mem[lift.src*ROWS_PER_BUFFER+r][b];
    pending.push_back(back);
    wait_idle(200000);
    roundtrips++;
  endtask

  task automatic error_phase();
    set_pressure(70);
    for (int n = 0; n < 16; n++) begin
      instr_t instr = random_instr(n % 4 == 3);
      case (n % 4)
        0: instr.mod_index = UNLOADED - $urandom_range(0, m_of(instr) - 1);
        1: instr.beta = $urandom_range(32, 63);
        2: instr.opcode = `DBF_OP_AUTO;
        default: begin
          instr.beta = 31;
          instr.chain_in = (instr.opcode == `DBF_OP_P2RECOVER);
          instr.chain_out = (instr.opcode == `DBF_OP_P2LIFT);
        end
      endcase
      place(instr);
      pending.push_back(instr);
      pending.push_back(random_instr(1));
    end
    wait_idle(1000000);
  endtask

  // a chained lift whose last row waits at the chain output while the unit has nothing else to do
  task automatic chain_hold_phase();
    instr_t instr;
    set_pressure(100);
    wait_idle(100000);
    instr = random_instr(0);
    instr.opcode = `DBF_OP_P2LIFT;
    instr.logn = LOGN_MIN;
    instr.beta = (29 - LOGN_MIN) / 2;
    instr.chain_out = 1;
    place(instr);
    gate_when_idle = 1;
    pending.push_back(instr);
    u_chain.hold_last(1 << (instr.logn - LOG_L), 200, 10000);
    wait_idle(10000);
    gate_when_idle = 0;
  endtask

  task automatic clear_books();
    pending.delete();
    flights.delete();
    owner.delete();
    u_driver.clear();
    u_chain.clear();
  endtask

  // back-to-back lifts at full grant rate, then the cost of a fresh recovery set-up
  task automatic measure();
    int writes_before;
    real rate;
    int setup_cycles;
    instr_t instr;
    set_pressure(100);
    wait_idle(100000);
    writes_before = writes_seen;
    first_write_cycle = -1;
    for (int n = 0; n < 8; n++) begin
      instr = random_instr(0);
      instr.opcode = `DBF_OP_P2LIFT;
      instr.logn = LOGN_MAX;
      instr.beta = 20;
      instr.mod_index = 4;
      instr.src = (n % 4) * (BUFFERS / 4);
      instr.dst = instr.src + span_of(LOGN_MAX);
      pending.push_back(instr);
    end
    wait_idle(200000);
    rate = real'((writes_seen - writes_before) * LANES)
        / real'(last_write_cycle - first_write_cycle + 1);
    $display("FIGURE p2u lift words written per cycle, %0d lanes: measured %0.1f, target %0d",
             LANES, rate, LANES);

    // a different set first, so the measured one misses the constant cache
    instr = random_instr(0);
    instr.opcode = `DBF_OP_P2RECOVER;
    instr.logn = LOGN_MAX;
    instr.beta = 31;
    instr.mod_index = 20;
    place(instr);
    pending.push_back(instr);
    wait_idle(200000);
    instr.mod_index = 40;
    first_read_cycle = -1;
    pending.push_back(instr);
    wait_idle(200000);
    setup_cycles = first_read_cycle - last_issue_cycle;
    $display("FIGURE p2u cycles from issue to first read, recovery onto three new primes: %0d",
             setup_cycles);
    check(setup_cycles > 100 && setup_cycles < 600, "recovery set-up time out of its bounds");

    first_read_cycle = -1;
    pending.push_back(instr);
    wait_idle(200000);
    setup_cycles = first_read_cycle - last_issue_cycle;
    $display("FIGURE p2u cycles from issue to first read, same primes again: %0d", setup_cycles);
  endtask

  initial begin
    fill_moduli(modulus, '{32'h7f00_0000, 32'h0001_0001, 32'h0001_0001},
                '{32'h7fff_fff0, 32'h0010_0000, 32'h7fff_fff0}, 1'b1);
    rst = 1'b1;
    u_unit.s_issue_instr = '0;
    u_unit.s_issue_slot = '0;
    u_unit.s_issue_chain_in = 1'b0;
    u_unit.s_issue_chain_out = 1'b0;
    u_unit.s_chain_data = '0;
    u_unit.s_chain_last = 1'b0;
    for (int i = 0; i < 3; i++)
      modulus[IN_PLACE_MOD+i] = random_prime(32'h4000_0001, 32'h7fff_ffff);
    repeat (4) @(posedge clk);
    rst <= 1'b0;

    in_place_phase(100);
    in_place_phase(35);
    if ($test$plusargs("in_place_only")) begin
      check_in_place_count();
      $display("p2u L=%0d in place: %0d checks, %0d errors, %0d instructions done", LANES,
               checks, errors, u_driver.dones);
      if (errors != 0 || checks == 0) $fatal(1, "p2u test failed");
      $finish;
    end
    directed_phase();
    for (int logn = LOGN_MIN; logn <= LOGN_MAX; logn++) begin
      roundtrip(1, logn);
      roundtrip(13, logn);
      roundtrip(31, logn);
    end
    set_pressure(70);
    for (int n = 0; n < RANDOM_INSTRUCTIONS; n++) pending.push_back(random_instr(1));
    wait_idle(2000000);
    set_pressure(35);
    for (int n = 0; n < RANDOM_INSTRUCTIONS / 2; n++) pending.push_back(random_instr(1));
    wait_idle(2000000);
    error_phase();
    chain_hold_phase();

    // reset in mid-lift, then an instruction in the first cycle after it
    set_pressure(70);
    begin
      instr_t instr;
      instr = random_instr(0);
      instr.opcode = `DBF_OP_P2LIFT;
      instr.logn = LOGN_MAX;
      instr.beta = 31;
      place(instr);
      pending.push_back(instr);
    end
    begin
      int writes_at_start;
      writes_at_start = writes_seen;
      while (writes_seen == writes_at_start) @(posedge clk);
    end
    check(flights.size() != 0, "reset did not meet a lift in flight");
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    clear_books();
    writes_expected = writes_seen;
    begin
      instr_t instr;
      instr = random_instr(0);
      u_driver.hold_offer = 1;
      prepare(instr, u_driver.next_slot);
      rst <= 1'b0;
      u_driver.offer(encode(instr), expected_status(instr), 1'b0, 1'b0);
    end
    @(posedge clk);
    u_driver.hold_offer = 0;
    check(u_unit.s_issue_valid && !rst, "no instruction offered in the first cycle after reset");
    wait_idle(200000);
    for (int n = 0; n < 10; n++) pending.push_back(random_instr(1));
    wait_idle(1000000);

    measure();

    repeat (20) @(posedge clk);
    $display("lift m=1/2/3: %0d/%0d/%0d, recover m=1/2/3: %0d/%0d/%0d", lift_count[1],
             lift_count[2], lift_count[3], recover_count[1], recover_count[2], recover_count[3]);
    $display("chained %0d (rows in %0d, out %0d), failed %0d, round trips %0d, negative words %0d",
             chained_count, u_chain.in_taken, u_chain.out_seen, error_count, roundtrips,
             negative_words);
    $display("lift source words at or above 2^beta: %0d", wide_words);
    for (int m = 1; m <= 3; m++) begin
      check(lift_count[m] > 0 && recover_count[m] > 0, $sformatf("m = %0d never ran", m));
    end
    check_in_place_count();
    check(beta_seen[1] > 0 && beta_seen[30] > 0 && beta_seen[31] > 0, "a corner beta never ran");
    check(u_chain.in_taken > 0 && u_chain.out_seen > 0, "no chained rows moved");
    check(wide_words > 0, "no lift source word at or above 2^beta");
    check(error_count >= 16, "the failing instructions were not all issued");
    check(writes_seen == writes_expected, $sformatf(
          "%0d writes seen, %0d expected", writes_seen, writes_expected));
    $display("p2u L=%0d: %0d checks, %0d errors, %0d instructions done", LANES, checks, errors,
             u_driver.dones);
    if (errors != 0 || checks == 0) $fatal(1, "p2u test failed");
    $finish;
  end

endmodule
