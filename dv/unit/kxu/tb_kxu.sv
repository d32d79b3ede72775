`include "dbf_defs.vh"
`include "tb_unit_ports.svh"

module tb_kxu #(
    parameter int LANES = 16,
    parameter int BANK_DEPTH = 256,
    parameter int RANDOM_INSTRUCTIONS = 300,
    parameter int WATCHDOG_CYCLES = 3000000
);

  import "DPI-C" function void kxu_ref_pair(
    input int seed[8],
    input int imm,
    input int q,
    input int pair,
    input int lanes,
    output int words[2*LANES]
  );

  import tb_unit_pkg::*;

  localparam int LOG_L = $clog2(LANES);
  localparam int ROWS_PER_BUFFER = LANES / 8;
  localparam int LOGN_MAX = 2 * LOG_L;
  localparam int LOGN_MIN = LOGN_MAX - 3;
  localparam int UNLOADED = MODULI - 1;
  localparam int DST_SLOTS = 8;
  localparam int SEED_BUFFERS = 32;
  localparam int SEED_FIRST_ROW = DST_SLOTS * LANES;
  localparam int MAX_OUTSTANDING = 6;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "kxu watchdog: no finish within %0d cycles", WATCHDOG_CYCLES);
  end

  tb_unit_if #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_unit (
      .clk(clk),
      .rst(rst)
  );

  dbf_kxu #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      `TB_UNIT_ISSUE_PORTS(u_unit),
      .s_issue_chain_in(1'b0),
      .s_issue_chain_out(u_unit.s_issue_chain_out),
      `TB_UNIT_SPM_PORTS(u_unit),
      .m_chain_valid(u_unit.m_chain_valid),
      .m_chain_ready(u_unit.m_chain_ready),
      .m_chain_data(u_unit.m_chain_data),
      .m_chain_last(u_unit.m_chain_last),
      `TB_UNIT_LOOKUP_PORTS(u_unit)
  );

  // modulus table
  word_t mod_q[MODULI];
  bit mod_loaded[MODULI];

  task automatic fill_moduli();
    mod_q[0] = 32'd65537;
    mod_q[1] = 32'd2147483647;
    mod_q[2] = 32'd1073741827;
    mod_q[3] = 32'd1908874355;
    for (int m = 4; m < MODULI; m++) begin
      int length = $urandom_range(31, 17);
      mod_q[m] = (word_t'(1) << (length - 1)) | word_t'($urandom_range(2 ** 30 - 1)) | 32'd1;
      mod_q[m] &= (word_t'(1) << length) - 1;
    end
    foreach (mod_loaded[m]) mod_loaded[m] = (m != UNLOADED);
  endtask

  always @(posedge clk) begin
    u_unit.lookup_q <= mod_q[u_unit.lookup_index];
    u_unit.lookup_q_inv_neg <= $urandom;
    u_unit.lookup_r2 <= $urandom;
    u_unit.lookup_loaded <= mod_loaded[u_unit.lookup_index];
  end

  // instructions and their expected rows
  class instr_c;
    int slot;
    int logn;
    int rows;
    int mod_index;
    word_t q;
    word_t imm;
    bit chain;
    bit error;
    int src_buffer;
    int dst_buffer;
    int seed[8];
    word_t expected[][];
    int writes;
    int chain_rows;
  endclass

  instr_c issue_queue[$];
  instr_c flights[$];
  instr_c chain_flights[$];
  int next_dst = 0;
  int next_seed = 0;
  int chain_rows_seen = 0;
  int chain_count = 0;
  int error_count = 0;
  int rows_written = 0;
  int first_take_cycle;
  int last_done_cycle;

  int issue_percent = 100;
  int chain_percent = 100;
  int chain_choice = 30;
  int error_choice = 5;

  function automatic instr_c make_instr(int logn, int mod_index, bit chain);
    instr_c x = new;
    x.logn = logn;
    x.rows = (1 << logn) / LANES;
    x.mod_index = mod_index;
    x.q = mod_q[mod_index];
    x.imm = $urandom;
    x.chain = chain;
    x.error = !mod_loaded[mod_index];
    foreach (x.seed[i]) x.seed[i] = $urandom;
    return x;
  endfunction

  function automatic instr_c random_instr();
    int mod_index = ($urandom_range(99) < error_choice) ? UNLOADED : $urandom_range(UNLOADED - 1);
    return make_instr($urandom_range(LOGN_MAX, LOGN_MIN), mod_index, $urandom_range(99) < chain_choice);
  endfunction

  // place the seed, pick the destination and compute the expected rows
  task automatic prepare(instr_c x);
    int seed_row;
    x.slot = u_driver.next_slot;
    x.src_buffer = (SEED_FIRST_ROW / ROWS_PER_BUFFER) + next_seed;
    next_seed = (next_seed + 1) % SEED_BUFFERS;
    x.dst_buffer = next_dst * (LANES / ROWS_PER_BUFFER);
    next_dst = (next_dst + 1) % DST_SLOTS;
    seed_row = x.src_buffer * ROWS_PER_BUFFER;
    for (int b = 0; b < LANES; b++) u_spm.mem[seed_row][b] = (b < 8) ? x.seed[b] : $urandom;
    x.expected = new[x.rows];
    if (!x.error) begin
      for (int g = 0; g < x.rows / 2; g++) begin
        int words[2*LANES];
        kxu_ref_pair(x.seed, x.imm, x.q, g, LANES, words);
        for (int half = 0; half < 2; half++) begin
          x.expected[2*g+half] = new[LANES];
          for (int b = 0; b < LANES; b++) x.expected[2*g+half][b] = words[half*LANES+b];
        end
      end
    end
  endtask

  function automatic [`DBF_INSTR_W-1:0] encode(instr_c x);
    logic [`DBF_INSTR_W-1:0] instr = '0;
    instr[`DBF_F_OPCODE] = `DBF_OP_KEYEXP;
    instr[`DBF_F_CHAIN] = x.chain;
    instr[`DBF_F_TAG] = 16'($urandom);
    instr[`DBF_F_LOGN] = 5'(x.logn);
    instr[`DBF_F_MOD] = 6'(x.mod_index);
    instr[`DBF_F_DST0] = 16'(x.dst_buffer);
    instr[`DBF_F_SRC0] = 16'(x.src_buffer);
    instr[`DBF_F_IMM] = x.imm;
    // fields the unit ignores
    instr[`DBF_F_SRC1] = 16'($urandom);
    instr[`DBF_F_AUX] = $urandom;
    return instr;
  endfunction

  // issue port, holding an offer until it is taken
  instr_c offer;

  task automatic present(instr_c x);
    offer = x;
    u_driver.offer(encode(x), x.error ? `DBF_ST_MOD_NOT_LOADED : `DBF_ST_OK, 1'b0, x.chain);
  endtask

  always @(posedge clk) begin
    bit taken;
    bit free;
    u_driver.issue_edge(taken, free);
    if (taken) begin
      if (first_take_cycle < 0) first_take_cycle = int'(cycle);
      flights.push_back(offer);
      if (offer.chain) chain_flights.push_back(offer);
      offer = null;
    end
    if (free && issue_queue.size() > 0 && flights.size() < MAX_OUTSTANDING
        && $urandom_range(99) < issue_percent) begin
      instr_c x;
      x = issue_queue.pop_front();
      prepare(x);
      present(x);
    end
  end

  // scratchpad reads with fixed latency
  tb_unit_spm #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_spm (
      .unit(u_unit)
  );

  tb_unit_driver u_driver (.unit(u_unit));

  always @(posedge clk) begin
    if (!rst && u_unit.m_rd_req_valid && u_unit.m_rd_req_ready) begin
      check(u_unit.m_rd_req_mode == `DBF_SPM_MODE_ROW && !u_unit.m_rd_req_boost,
            "seed read is not a plain row");
    end
    u_spm.clock_edge();
    u_unit.m_chain_ready <= ($urandom_range(99) < chain_percent);
    u_driver.done_ready_edge();
  end

  // writes land only on rows of a running unchained instruction
  always @(posedge clk) begin
    if (!rst && u_unit.m_wr_req_valid && u_unit.m_wr_req_ready) begin
      int owner;
      owner = -1;
      foreach (flights[i]) begin
        int first;
        first = flights[i].dst_buffer * ROWS_PER_BUFFER;
        if (owner < 0 && !flights[i].chain && !flights[i].error
            && int'(u_unit.m_wr_req_row) >= first
            && int'(u_unit.m_wr_req_row) < first + flights[i].rows
            && flights[i].writes < flights[i].rows)
          owner = i;
      end
      check(owner >= 0, $sformatf("write to row %0d belongs to no instruction",
                                  u_unit.m_wr_req_row));
      check(u_unit.m_wr_req_mode == `DBF_SPM_MODE_ROW && u_unit.m_wr_req_mask == '1,
            "write is not a whole row");
      if (owner >= 0) flights[owner].writes++;
      rows_written++;
      u_spm.store(u_unit.m_wr_req_row, 1'b0, '0, '0, '1, u_unit.m_wr_req_data);
    end
  end

  // chained rows, in limb row order with last on the final row
  always @(posedge clk) begin
    if (!rst && u_unit.m_chain_valid && u_unit.m_chain_ready) begin
      chain_rows_seen++;
      if (chain_flights.size() == 0) begin
        check(0, "chained row with no chained instruction");
      end else begin
        instr_c x;
        int r;
        x = chain_flights[0];
        r = x.chain_rows;
        check(u_unit.m_chain_last == (r == x.rows - 1),
              $sformatf("chain last wrong on row %0d", r));
        if (!x.error) begin
          for (int b = 0; b < LANES; b++) begin
            check(u_unit.m_chain_data[32*b+:32] == x.expected[r][b], $sformatf(
                  "slot %0d chained row %0d lane %0d: 0x%08x, expected 0x%08x", x.slot, r, b,
                  u_unit.m_chain_data[32*b+:32], x.expected[r][b]));
          end
        end
        x.chain_rows++;
        if (x.chain_rows == x.rows) void'(chain_flights.pop_front());
      end
    end
  end

  // done reports in issue order, then the destination
  always @(posedge clk) begin
    bit taken;
    u_driver.done_edge(taken);
    if (taken) begin
      instr_c x;
      x = flights.pop_front();
      last_done_cycle = int'(cycle);
      if (x.chain) begin
        chain_count++;
        check(x.chain_rows == x.rows, $sformatf("slot %0d done after %0d of %0d chained rows",
                                                x.slot, x.chain_rows, x.rows));
      end else begin
        check(x.writes == (x.error ? 0 : x.rows), $sformatf(
              "slot %0d wrote %0d rows", x.slot, x.writes));
      end
      if (x.error) error_count++;
      if (!x.chain && !x.error) begin
        for (int r = 0; r < x.rows; r++) begin
          int row;
          row = x.dst_buffer * ROWS_PER_BUFFER + r;
          for (int b = 0; b < LANES; b++) begin
            check(u_spm.mem[row][b] == x.expected[r][b], $sformatf(
                  "slot %0d q %0d row %0d lane %0d: 0x%08x, expected 0x%08x", x.slot, x.q, r, b,
                  u_spm.mem[row][b], x.expected[r][b]));
          end
        end
      end
    end
  end

  task automatic set_pressure(int percent);
    issue_percent = percent;
    u_spm.read_grant_percent = percent;
    u_spm.write_grant_percent = percent;
    chain_percent = percent;
    u_driver.done_ready_percent = percent;
  endtask

  task automatic wait_idle(int limit);
    int waited = 0;
    while (issue_queue.size() > 0 || u_driver.busy()) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        check(0, $sformatf("%0d instructions still outstanding", flights.size()));
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // a row compared with words from python's hashlib.shake_128
  task automatic python_check();
    string path;
    int file;
    int row;
    int count;
    int value;
    instr_c x;
    if (!$value$plusargs("vectors=%s", path)) begin
      check(0, "no +vectors file given");
      return;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      check(0, {"cannot open ", path});
      return;
    end
    x = make_instr(LOGN_MAX, 2, 1'b0);
    foreach (x.seed[i]) void'($fscanf(file, "%d", x.seed[i]));
    void'($fscanf(file, "%d", value));
    x.imm = word_t'(value);
    void'($fscanf(file, "%d", value));
    check(word_t'(value) == mod_q[2], "vector file is for another modulus");
    void'($fscanf(file, "%d", row));
    void'($fscanf(file, "%d", count));
    issue_queue.push_back(x);
    wait_idle(200000);
    for (int b = 0; b < count; b++) begin
      void'($fscanf(file, "%d", value));
      check(u_spm.mem[x.dst_buffer * ROWS_PER_BUFFER + row][b] == word_t'(value), $sformatf(
            "python row %0d lane %0d: 0x%08x, expected 0x%08x", row, b,
            u_spm.mem[x.dst_buffer * ROWS_PER_BUFFER + row][b], value));
    end
    $fclose(file);
    $display("kxu: row %0d, %0d words checked against hashlib.shake_128", row, count);
  endtask

  // words per cycle from first issue to last done report, no back-pressure
  task automatic measure(int mod_index, string name);
    int count = 8;
    real rate;
    set_pressure(100);
    wait_idle(100000);
    first_take_cycle = -1;
    for (int n = 0; n < count; n++) issue_queue.push_back(make_instr(LOGN_MAX, mod_index, n % 2));
    wait_idle(400000);
    rate = real'(count * (1 << LOGN_MAX)) / real'(last_done_cycle - first_take_cycle + 1);
    if (LANES >= 256)
      $display("FIGURE kxu words per cycle, %s q = %0d (%0d lanes): measured %0.2f, target 32.00",
               name, mod_q[mod_index], LANES, rate);
    else
      $display("FIGURE kxu words per cycle, %s q = %0d (%0d lanes): measured %0.2f", name,
               mod_q[mod_index], LANES, rate);
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    fill_moduli();
    set_pressure(100);
    u_unit.s_issue_valid = 1'b0;
    offer = null;
    first_take_cycle = -1;
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;

    python_check();

    // directed: named moduli at both ends of the size range, both outputs
    for (int m = 0; m < 4; m++) begin
      for (int logn = LOGN_MIN; logn <= LOGN_MAX; logn += 3) begin
        issue_queue.push_back(make_instr(logn, m, 1'b0));
        issue_queue.push_back(make_instr(logn, m, 1'b1));
      end
    end
    issue_queue.push_back(make_instr(LOGN_MIN, UNLOADED, 1'b0));
    issue_queue.push_back(make_instr(LOGN_MAX, UNLOADED, 1'b1));
    wait_idle(400000);

    // random instructions under back-pressure
    set_pressure(60);
    for (int n = 0; n < RANDOM_INSTRUCTIONS / 2; n++) issue_queue.push_back(random_instr());
    wait_idle(2000000);
    set_pressure(25);
    for (int n = 0; n < RANDOM_INSTRUCTIONS / 4; n++) issue_queue.push_back(random_instr());
    wait_idle(2000000);
    set_pressure(100);
    for (int n = 0; n < RANDOM_INSTRUCTIONS / 4; n++) issue_queue.push_back(random_instr());
    wait_idle(2000000);

    // reset in mid-expansion, then an instruction in the first cycle after it
    set_pressure(70);
    for (int n = 0; n < 10; n++) issue_queue.push_back(make_instr(LOGN_MAX, n % 4, n % 2));
    repeat (150) @(posedge clk);
    @(negedge clk);
    rst = 1'b1;
    u_unit.s_issue_valid = 1'b0;
    offer = null;
    issue_queue.delete();
    flights.delete();
    chain_flights.delete();
    u_driver.clear();
    repeat (3) @(posedge clk);
    begin
      instr_c x;
      x = make_instr(LOGN_MAX, 2, 1'b1);
      u_driver.hold_offer = 1;
      prepare(x);
      present(x);
      rst <= 1'b0;
    end
    @(negedge clk);
    u_driver.hold_offer = 0;
    check(u_unit.s_issue_valid && !u_unit.s_issue_ready,
          "first cycle after reset has no offer or takes it");
    wait_idle(100000);
    for (int n = 0; n < 20; n++) issue_queue.push_back(random_instr());
    wait_idle(400000);

    measure(0, "smallest");
    measure(1, "largest");
    measure(2, "just above 2^30,");
    measure(3, "lowest acceptance,");

    repeat (20) @(posedge clk);
    check(chain_count > 0 && error_count > 0, "chained or failed instructions never ran");
    check(rows_written > 0 && chain_rows_seen > 0, "no rows came out");
    $display("kxu L=%0d: %0d checks, %0d errors, %0d instructions done, %0d chained, %0d failed",
             LANES, checks, errors, u_driver.dones, chain_count, error_count);
    if (errors != 0 || checks == 0) $fatal(1, "kxu test failed");
    $finish;
  end

endmodule
