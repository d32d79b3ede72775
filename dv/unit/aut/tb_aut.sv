`include "dbf_defs.vh"
`include "tb_unit_ports.svh"

module tb_aut #(
    parameter int LANES = 16,
    parameter int BANK_DEPTH = 256,
    parameter int RANDOM_INSTRUCTIONS = 300,
    parameter int WATCHDOG_CYCLES = 3000000
);

  import tb_unit_pkg::*;

  localparam int LOG_L = $clog2(LANES);
  localparam int BUFFERS = 8 * BANK_DEPTH / LANES;
  localparam int ROWS_PER_BUFFER = LANES / 8;
  localparam int LOGN_MAX = 2 * LOG_L;
  localparam int LOGN_MIN = LOGN_MAX - 3;
  localparam int UNLOADED = MODULI - 1;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: aut test did not finish within %0d cycles", WATCHDOG_CYCLES);
  end

  tb_unit_if #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_unit (
      .clk(clk),
      .rst(rst)
  );

  dbf_aut #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      `TB_UNIT_ISSUE_PORTS(u_unit),
      .s_issue_chain_in(1'b0),
      .s_issue_chain_out(1'b0),
      `TB_UNIT_SPM_PORTS(u_unit),
      `TB_UNIT_LOOKUP_PORTS(u_unit)
  );

  // modulus table
  word_t modulus[MODULI];

  always @(posedge clk) begin
    u_unit.lookup_q <= modulus[u_unit.lookup_index];
    u_unit.lookup_q_inv_neg <= 32'hdead_beef;
    u_unit.lookup_r2 <= 32'hdead_beef;
    u_unit.lookup_loaded <= (u_unit.lookup_index != UNLOADED);
  end

  // scratchpad with the affine lane map of the client ports
  word_t expected_mem[BANK_DEPTH][LANES];
  int cycle = 0;

  tb_unit_spm #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_spm (
      .unit(u_unit)
  );

  tb_unit_driver u_driver (.unit(u_unit));

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (u_unit.m_rd_req_valid && u_unit.m_rd_req_ready)
      check(!u_unit.m_rd_req_boost, "boosted read");
    u_spm.clock_edge();
  end

  // in-flight bookkeeping
  typedef struct {
    int slot;
    int status;
    int dst_first;
    int src_first;
    int rows;
    int writes;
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
      check(u_unit.m_wr_req_mask == '1, "write with lanes masked");
      if (!owner.exists(u_unit.m_wr_req_row) || owner[u_unit.m_wr_req_row] < 0) begin
        check(0, $sformatf("write to row %0d, which no destination in flight owns",
                           u_unit.m_wr_req_row));
      end else begin
        int index;
        index = find_flight(owner[u_unit.m_wr_req_row]);
        if (index >= 0) flights[index].writes++;
        u_spm.store(u_unit.m_wr_req_row, u_unit.m_wr_req_mode, u_unit.m_wr_req_k,
                    u_unit.m_wr_req_c, '1, u_unit.m_wr_req_data);
      end
    end
  end

  // done reports, with the whole destination compared at the report
  always @(posedge clk) begin
    bit taken;
    u_driver.done_ready_edge();
    u_driver.done_edge(taken);
    if (taken) begin
      flight_t flight;
      flight = flights.pop_front();
      check(flight.writes == ((flight.status == `DBF_ST_OK) ? flight.rows : 0), $sformatf(
            "slot %0d: %0d row writes before its report, expected %0d",
            flight.slot, flight.writes, flight.rows));
      for (int r = 0; r < flight.rows; r++) begin
        int row;
        row = flight.dst_first * ROWS_PER_BUFFER + r;
        for (int b = 0; b < LANES; b++) begin
          check(u_spm.mem[row][b] == expected_mem[row][b], $sformatf(
                "slot %0d row %0d lane %0d: seen %0d expected %0d",
                flight.slot, r, b, u_spm.mem[row][b], expected_mem[row][b]));
        end
        owner.delete(row);
      end
      for (int r = 0; r < flight.rows; r++) owner.delete(flight.src_first * ROWS_PER_BUFFER + r);
    end
  end

  // instructions
  typedef struct {
    bit [7:0] opcode;
    int logn;
    int mod_index;
    bit form;
    word_t k;
    int src;
    int dst;
  } instr_t;

  function automatic bit overlaps(int first0, int span0, int first1, int span1);
    return (first0 < first1 + span1) && (first1 < first0 + span0);
  endfunction

  function automatic int span_of(int logn);
    if (logn < LOGN_MIN || logn > LOGN_MAX) return 1;
    return 1 << (logn - LOGN_MIN);
  endfunction

  function automatic bit conflicts(instr_t instr);
    int span = span_of(instr.logn);
    foreach (flights[f]) begin
      int other = flights[f].rows / ROWS_PER_BUFFER;
      if (other == 0) continue;
      if (overlaps(instr.src, span, flights[f].dst_first, other)
          || overlaps(instr.dst, span, flights[f].dst_first, other)
          || overlaps(instr.src, span, flights[f].src_first, other)
          || overlaps(instr.dst, span, flights[f].src_first, other))
        return 1;
    end
    return 0;
  endfunction

  function automatic int random_buffer(int span);
    return $urandom_range(0, (BUFFERS - span) / span) * span;
  endfunction

  function automatic word_t random_k(int logn);
    int two_n = 2 << logn;
    case ($urandom_range(0, 9))
      0: return 1;
      1: return 3;
      2: return 5;
      3: return two_n - 1;
      4: return two_n / 2 + 1;
      5: return two_n / 2 - 1;
      default: return word_t'($urandom_range(0, two_n - 1)) | 32'd1;
    endcase
  endfunction

  function automatic instr_t random_instr();
    instr_t instr;
    int span;
    instr.opcode = `DBF_OP_AUTO;
    instr.logn = $urandom_range(LOGN_MIN, LOGN_MAX);
    instr.mod_index = $urandom_range(0, UNLOADED - 1);
    instr.form = $urandom_range(0, 1);
    instr.k = random_k(instr.logn);
    span = span_of(instr.logn);
    instr.src = random_buffer(span);
    do instr.dst = random_buffer(span); while (instr.dst == instr.src);
    return instr;
  endfunction

  function automatic logic [`DBF_INSTR_W-1:0] encode(instr_t instr);
    logic [`DBF_INSTR_W-1:0] bits = '0;
    bits[`DBF_F_OPCODE] = instr.opcode;
    bits[`DBF_F_FORM] = instr.form;
    bits[`DBF_F_TAG] = 16'($urandom());
    bits[`DBF_F_LOGN] = 5'(instr.logn);
    bits[`DBF_F_MOD] = 6'(instr.mod_index);
    bits[`DBF_F_SRC0] = 16'(instr.src);
    bits[`DBF_F_DST0] = 16'(instr.dst);
    bits[`DBF_F_IMM] = instr.k;
    // fields AUTO does not use carry noise
    bits[`DBF_F_DST1] = 16'($urandom());
    bits[`DBF_F_SRC1] = 16'($urandom());
    bits[`DBF_F_SRC2] = 16'($urandom());
    bits[`DBF_F_ADDR] = {$urandom(), $urandom()};
    bits[`DBF_F_AUX] = $urandom();
    return bits;
  endfunction

  // reference: the formulas of the operations manual applied word by word
  int form_count[2];
  int k_special = 0;
  int negated_words = 0;
  int error_count = 0;

  function automatic int expected_status(instr_t instr);
    if (instr.opcode != `DBF_OP_AUTO) return `DBF_ST_ILLEGAL_OPCODE;
    if (instr.k[0] == 1'b0 || longint'(instr.k) >= (longint'(2) << instr.logn))
      return `DBF_ST_ILLEGAL_FIELD;
    if (instr.logn < LOGN_MIN || instr.logn > LOGN_MAX) return `DBF_ST_LOGN_RANGE;
    if (instr.mod_index == UNLOADED) return `DBF_ST_MOD_NOT_LOADED;
    return `DBF_ST_OK;
  endfunction

  task automatic prepare(instr_t instr, int slot);
    flight_t flight;
    int status = expected_status(instr);
    int n_size = 1 << instr.logn;
    int rows = (status == `DBF_ST_OK) ? n_size / LANES : 0;
    word_t q = modulus[instr.mod_index];
    word_t source[] = new[n_size];
    word_t result[] = new[n_size];

    flight.slot = slot;
    flight.status = status;
    flight.src_first = instr.src;
    flight.dst_first = instr.dst;
    flight.rows = rows;
    flight.writes = 0;
    flights.push_back(flight);
    if (status != `DBF_ST_OK) begin
      error_count++;
      return;
    end
    form_count[instr.form]++;
    if (instr.k == 1 || instr.k == 3 || instr.k == 5 || instr.k == (2 << instr.logn) - 1)
      k_special++;

    // coefficient or evaluation index n sits at row n mod R, lane n div R
    for (int n = 0; n < n_size; n++) begin
      int row = instr.src * ROWS_PER_BUFFER + n % rows;
      word_t word = $urandom() % q;
      if ($urandom_range(0, 15) == 0) word = 0;
      u_spm.mem[row][n/rows] = word;
      source[n] = word;
    end
    for (int n = 0; n < n_size; n++) begin
      if (instr.form == 1'b0) begin
        longint product = longint'(n) * longint'(instr.k);
        int t = int'(product % longint'(n_size));
        bit odd = ((product / longint'(n_size)) % 2) == 1;
        result[t] = (odd && source[n] != 0) ? q - source[n] : source[n];
        if (odd) negated_words++;
      end else begin
        longint product = longint'(n) * longint'(instr.k) + (longint'(instr.k) - 1) / 2;
        int index = int'(product % longint'(n_size));
        result[n] = source[index];
      end
    end
    for (int n = 0; n < n_size; n++) begin
      int row = instr.dst * ROWS_PER_BUFFER + n % rows;
      expected_mem[row][n/rows] = result[n];
      owner[row] = slot;
    end
    for (int r = 0; r < rows; r++) owner[instr.src*ROWS_PER_BUFFER+r] = -1;
    writes_expected += rows;
  endtask

  // issue driver: offers an instruction once nothing in flight shares its buffers
  instr_t pending[$];

  always @(posedge clk) begin
    bit taken;
    bit free;
    u_driver.issue_edge(taken, free);
    if (free && pending.size() != 0 && !conflicts(pending[0])) begin
      instr_t instr;
      instr = pending.pop_front();
      prepare(instr, u_driver.next_slot);
      u_driver.offer(encode(instr), expected_status(instr), 1'b0, 1'b0);
    end
  end

  task automatic wait_idle(input int limit);
    int waited = 0;
    while ((pending.size() != 0 || u_driver.busy()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, "unit did not drain");
  endtask

  task automatic set_pressure(int percent);
    u_spm.read_grant_percent = percent;
    u_spm.write_grant_percent = percent;
    u_driver.done_ready_percent = percent;
  endtask

  task automatic random_phase(input int count, input int pressure);
    set_pressure(pressure);
    for (int n = 0; n < count; n++) pending.push_back(random_instr());
    wait_idle(500000);
  endtask

  // every special k at every size in both forms
  task automatic directed_phase();
    set_pressure(80);
    for (int logn = LOGN_MIN; logn <= LOGN_MAX; logn++) begin
      for (int form = 0; form < 2; form++) begin
        word_t ks[4] = '{1, 3, 5, (2 << logn) - 1};
        foreach (ks[j]) begin
          instr_t instr = random_instr();
          instr.logn = logn;
          instr.form = form[0];
          instr.k = ks[j];
          instr.src = random_buffer(span_of(logn));
          do instr.dst = random_buffer(span_of(logn)); while (instr.dst == instr.src);
          pending.push_back(instr);
        end
      end
    end
    wait_idle(500000);
  endtask

  // checks the command processor makes first, caught again by the unit
  task automatic error_phase();
    set_pressure(70);
    for (int n = 0; n < 20; n++) begin
      instr_t instr = random_instr();
      case (n % 5)
        0: instr.mod_index = UNLOADED;
        1: instr.k = instr.k & ~32'd1;
        2: instr.k = (2 << instr.logn) + (instr.k | 1);
        3: instr.opcode = `DBF_OP_KEYEXP;
        default: instr.logn = (n % 2 == 0) ? LOGN_MAX + 1 : LOGN_MIN - 1;
      endcase
      pending.push_back(instr);
      pending.push_back(random_instr());
    end
    wait_idle(500000);
  endtask

  // back-to-back largest limbs at full grant rate
  task automatic measure();
    int writes_before;
    int count = 12;
    real rate;
    set_pressure(100);
    wait_idle(100000);
    writes_before = writes_seen;
    first_write_cycle = -1;
    for (int n = 0; n < count; n++) begin
      instr_t instr = random_instr();
      instr.logn = LOGN_MAX;
      instr.form = n[0];
      instr.src = (2 * (n % 4)) * span_of(LOGN_MAX);
      instr.dst = (2 * (n % 4) + 1) * span_of(LOGN_MAX);
      pending.push_back(instr);
    end
    wait_idle(100000);
    rate = real'((writes_seen - writes_before) * LANES)
        / real'(last_write_cycle - first_write_cycle + 1);
    $display("FIGURE aut words per cycle, %0d lanes, back to back: measured %0.1f, target %0d",
             LANES, rate, LANES);
    check(rate >= 0.97 * LANES, "back-to-back automorphisms left the write port idle");
  endtask

  task automatic clear_books();
    pending.delete();
    flights.delete();
    owner.delete();
    u_driver.clear();
  endtask

  initial begin
    fill_moduli(modulus, '{32'h0001_0001, 32'h0001_0001, 32'h0001_0001},
                '{32'h7fff_fffd, 32'h7fff_fffd, 32'h7fff_fffd}, 1'b0);
    rst = 1'b1;
    u_unit.s_issue_instr = '0;
    u_unit.s_issue_slot = '0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;

    directed_phase();
    random_phase(RANDOM_INSTRUCTIONS / 2, 70);
    random_phase(RANDOM_INSTRUCTIONS / 4, 30);
    random_phase(RANDOM_INSTRUCTIONS / 4, 100);
    error_phase();

    // reset in mid-operation, then an instruction in the first cycle after it
    set_pressure(70);
    for (int n = 0; n < 6; n++) pending.push_back(random_instr());
    repeat (40) @(posedge clk);
    check(flights.size() != 0, "reset did not meet an instruction in flight");
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    clear_books();
    writes_expected = writes_seen;
    begin
      instr_t instr;
      instr = random_instr();
      u_driver.hold_offer = 1;
      prepare(instr, u_driver.next_slot);
      rst <= 1'b0;
      u_driver.offer(encode(instr), expected_status(instr), 1'b0, 1'b0);
    end
    @(posedge clk);
    u_driver.hold_offer = 0;
    check(u_unit.s_issue_valid && !rst, "no instruction offered in the first cycle after reset");
    wait_idle(100000);
    random_phase(20, 70);

    measure();

    repeat (20) @(posedge clk);
    $display("coefficient form %0d, evaluation form %0d, special k %0d, failed %0d, negated words %0d",
             form_count[0], form_count[1], k_special, error_count, negated_words);
    check(form_count[0] > 0 && form_count[1] > 0, "a form was never run");
    check(negated_words > 0, "no word was negated");
    check(error_count >= 20, "the failing instructions were not all issued");
    check(writes_seen == writes_expected, $sformatf(
          "%0d writes seen, %0d expected", writes_seen, writes_expected));
    $display("aut L=%0d: %0d checks, %0d errors, %0d instructions done", LANES, checks, errors,
             u_driver.dones);
    if (errors != 0 || checks == 0) $fatal(1, "aut test failed");
    $finish;
  end

endmodule
