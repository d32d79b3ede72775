`include "dbf_defs.vh"
`include "tb_unit_ports.svh"

module tb_msa #(
    parameter int LANES = 16,
    parameter int BANK_DEPTH = 256,
    parameter int ARRAY_ROWS = 4,
    parameter int ARRAY_COLS = 16,
    parameter int ROWREG_DEPTH = 512,
    parameter int SEED = 1,
    parameter int RANDOM_INSTRUCTIONS = 200,
    parameter int STREAM_INSTRUCTIONS = 8
);

  import tb_unit_pkg::*;

  localparam int LOG_L = $clog2(LANES);
  localparam int ROWS_PER_BUFFER = LANES / 8;
  localparam int LOGN_MAX = 2 * LOG_L;
  localparam int LOGN_MIN = LOGN_MAX - 3;
  localparam int GROUP_ROWS = ARRAY_ROWS / 2;
  localparam int GROUP_W = LANES / ARRAY_ROWS;
  localparam int FULL = (LANES == 256);
  localparam int WATCHDOG_CYCLES = FULL ? 400000 : 200000;

  typedef logic signed [79:0] sum_t;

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

  dbf_msa #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH),
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .ROWREG_DEPTH(ROWREG_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      `TB_UNIT_ISSUE_PORTS(u_unit),
      .s_issue_chain_in(1'b0),
      .s_issue_chain_out(1'b0),
      `TB_UNIT_SPM_PORTS(u_unit),
      `TB_UNIT_LOOKUP_PORTS(u_unit)
  );

  // reference arithmetic: the exact sum, reduced and divided by 2^64
  word_t modulus  [MODULI];
  word_t r_inverse[MODULI];

  function automatic word_t halve_times(word_t value, word_t q, int times);
    bit [32:0] x = 33'(value);
    repeat (times) x = x[0] ? (x + 33'(q)) >> 1 : x >> 1;
    return word_t'(x);
  endfunction

  function automatic word_t reduce(sum_t sum, int index);
    word_t q = modulus[index];
    sum_t  residue = sum % sum_t'(q);
    if (residue < 0) residue += sum_t'(q);
    return word_t'((64'(residue) * 64'(r_inverse[index])) % 64'(q));
  endfunction

  // modulus table, one cycle behind the index
  always @(posedge clk) begin
    u_unit.lookup_q <= modulus[u_unit.lookup_index];
    u_unit.lookup_q_inv_neg <= inverse_neg(modulus[u_unit.lookup_index]);
    u_unit.lookup_r2 <= 32'hdead_beef;
    u_unit.lookup_loaded <= 1'b1;
  end

  // scratchpad: reads and writes granted at random
  word_t expected_mem[BANK_DEPTH][LANES];
  bit [LANES-1:0] lanes_written[BANK_DEPTH];
  bit row_checked[BANK_DEPTH];
  longint cycle = 0;

  tb_unit_spm #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_spm (
      .unit(u_unit)
  );

  tb_unit_driver u_driver (.unit(u_unit));

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (u_unit.m_rd_req_valid && u_unit.m_rd_req_ready) begin
      check(
          u_unit.m_rd_req_mode == 1'b0 && u_unit.m_rd_req_k == '0 && u_unit.m_rd_req_c == '0
            && !u_unit.m_rd_req_boost,
          "read not a plain row access");
    end
    u_spm.clock_edge();
  end

  // instructions and their footprints in the row space
  typedef struct {
    bit [7:0] opcode;
    int logn;
    int k;
    int m;
    bit split;
    int mod_index;
    int src;
    int dst;
    int count;
    int word;
    bit fill;
  } instr_t;

  typedef struct {
    int slot;
    bit product;
    int read_first;
    int read_rows;
    int write_first;
    int write_rows;
    longint lanes_left;
  } flight_t;

  flight_t flights[$];
  int owner[int];

  function automatic int find_flight(int slot);
    foreach (flights[i]) if (flights[i].slot == slot) return i;
    return -1;
  endfunction

  function automatic int limb_rows(instr_t instr);
    return (instr.opcode == `DBF_OP_BCONV) ? (1 << (instr.logn - LOG_L)) : 1;
  endfunction

  function automatic int read_rows(instr_t instr);
    return (instr.opcode == `DBF_OP_ROWLOAD) ? instr.count : instr.k * limb_rows(instr);
  endfunction

  function automatic int write_rows(instr_t instr);
    return (instr.opcode == `DBF_OP_ROWLOAD) ? 0 : instr.m * limb_rows(instr);
  endfunction

  function automatic bit overlaps(int first0, int rows0, int first1, int rows1);
    return (rows0 > 0) && (rows1 > 0) && (first0 < first1 + rows1) && (first1 < first0 + rows0);
  endfunction

  // hazards as the command processor sees them, and no refill under a reader
  function automatic bit conflicts(instr_t instr);
    int read_first = instr.src * ROWS_PER_BUFFER;
    int write_first = instr.dst * ROWS_PER_BUFFER;
    foreach (flights[f]) begin
      if (overlaps(read_first, read_rows(instr), flights[f].write_first, flights[f].write_rows))
        return 1;
      if (overlaps(write_first, write_rows(instr), flights[f].write_first, flights[f].write_rows))
        return 1;
      if (overlaps(write_first, write_rows(instr), flights[f].read_first, flights[f].read_rows))
        return 1;
      if (instr.fill && overlaps(
              read_first, read_rows(instr), flights[f].read_first, flights[f].read_rows
          ))
        return 1;
    end
    return 0;
  endfunction

  // row register file as the unit must hold it
  int rowreg[ARRAY_ROWS][ROWREG_DEPTH];
  bit rowreg_known[ARRAY_ROWS][ROWREG_DEPTH];
  int weight_limit = FULL ? (1 << 27) : 32'h7fff_ffff;

  function automatic word_t random_weight();
    int magnitude = $urandom_range(0, 3) == 0 ? weight_limit : $urandom_range(0, weight_limit);
    if (!FULL && $urandom_range(0, 15) == 0) return 32'h8000_0000;
    return $urandom_range(0, 1) ? word_t'(magnitude) : word_t'(-magnitude);
  endfunction

  bit debug = 0;
  initial debug = $test$plusargs("debug");

  int products_checked = 0;
  int products_unchecked = 0;
  int split_count = 0;
  int opcode_count[int];

  task automatic prepare(instr_t instr, int slot);
    flight_t flight;
    int rows = limb_rows(instr);
    int stride = rows;
    int p = instr.split ? GROUP_ROWS : ARRAY_ROWS;
    int src_row = instr.src * ROWS_PER_BUFFER;
    int dst_row = instr.dst * ROWS_PER_BUFFER;
    bit known = 1;

    if (debug)
      $display(
          "%0d slot %0d op %h logn %0d k %0d m %0d split %0d mod %0d src %0d dst %0d count %0d word %0d",
          cycle,
          slot,
          instr.opcode,
          instr.logn,
          instr.k,
          instr.m,
          instr.split,
          instr.mod_index,
          instr.src,
          instr.dst,
          instr.count,
          instr.word
      );
    if (!opcode_count.exists(instr.opcode)) opcode_count[instr.opcode] = 0;
    opcode_count[instr.opcode]++;
    flight.slot = slot;
    flight.product = (instr.opcode != `DBF_OP_ROWLOAD);
    flight.read_first = src_row;
    flight.read_rows = read_rows(instr);
    flight.write_first = dst_row;
    flight.write_rows = write_rows(instr);
    flight.lanes_left = 0;

    if (instr.opcode == `DBF_OP_ROWLOAD) begin
      for (int i = 0; i < instr.count; i++) begin
        if (instr.fill) for (int b = 0; b < LANES; b++) u_spm.mem[src_row+i][b] = random_weight();
        for (int b = 0; b < LANES; b++) begin
          int word = instr.word + i * GROUP_W + (b % GROUP_W);
          rowreg[b/GROUP_W][word] = int'(u_spm.mem[src_row+i][b]);
          rowreg_known[b/GROUP_W][word] = 1;
        end
      end
    end else begin
      if (instr.split) split_count++;
      if (instr.fill) begin
        for (int r = 0; r < read_rows(instr); r++)
        for (int b = 0; b < LANES; b++) u_spm.mem[src_row+r][b] = $urandom() & 32'h7fff_ffff;
      end
      for (int i = 0; i < instr.m; i++)
      for (int j = 0; j < instr.k; j++) known &= rowreg_known[i%p][(i/p)*instr.k+j];
      if (known) products_checked++;
      else products_unchecked++;
      for (int i = 0; i < instr.m; i++) begin
        int index = (instr.opcode == `DBF_OP_BCONV) ? instr.mod_index + i : instr.mod_index;
        for (int r = 0; r < rows; r++) begin
          int row = dst_row + i * stride + r;
          for (int b = 0; b < LANES; b++) begin
            sum_t sum = 0;
            for (int j = 0; j < instr.k; j++)
            sum += sum_t'(rowreg[i%p][(i/p)*instr.k+j]) * sum_t'(u_spm.mem[src_row+j*stride+r][b]);
            expected_mem[row][b] = reduce(sum, index);
          end
          owner[row] = slot;
          lanes_written[row] = '0;
          row_checked[row] = known;
          flight.lanes_left += LANES;
        end
      end
    end
    flights.push_back(flight);
  endtask

  function automatic logic [`DBF_INSTR_W-1:0] encode(instr_t instr);
    logic [`DBF_INSTR_W-1:0] bits = '0;
    longint bound_b;
    bits[`DBF_F_OPCODE] = instr.opcode;
    bits[`DBF_F_SPLIT] = instr.split;
    bits[`DBF_F_TAG] = 16'($urandom());
    bits[`DBF_F_SRC0] = 16'(instr.src);
    case (instr.opcode)
      `DBF_OP_ROWLOAD: begin
        bits[`DBF_F_IMM] = 32'(instr.count);
        bits[`DBF_F_AUX] = 32'(instr.word);
      end
      default: begin
        if (instr.opcode == `DBF_OP_BCONV) bits[`DBF_F_LOGN] = 5'(instr.logn);
        bits[`DBF_F_MOD] = 6'(instr.mod_index);
        bits[`DBF_F_DST0] = 16'(instr.dst);
        bits[`DBF_F_IMM] = {16'(instr.m), 16'(instr.k)};
        bound_b = (longint'(1) << 40) / longint'(instr.k);
        bits[`DBF_F_ADDR] = {32'(bound_b > 32'hffff_ffff ? 32'hffff_ffff : bound_b), 32'h7fff_ffff};
      end
    endcase
    return bits;
  endfunction

  // completion reports
  longint last_done_cycle = 0;

  always @(posedge clk) begin
    bit taken;
    u_driver.done_ready_edge();
    u_driver.done_edge(taken);
    if (taken) begin
      automatic int index = find_flight(u_unit.m_done_slot);
      last_done_cycle = cycle;
      if (index >= 0) begin
        check(flights[index].lanes_left == 0, $sformatf(
              "slot %0d done with %0d result words unwritten",
              flights[index].slot,
              flights[index].lanes_left
              ));
        for (int r = 0; r < flights[index].write_rows; r++)
        owner.delete(flights[index].write_first + r);
        flights.delete(index);
      end
    end
  end

  // result writes
  int writes_seen = 0;
  int words_checked = 0;

  always @(posedge clk) begin
    if (!rst && u_unit.m_wr_req_valid && u_unit.m_wr_req_ready) begin
      automatic int row = int'(u_unit.m_wr_req_row);
      writes_seen++;
      check(u_unit.m_wr_req_mode == 1'b0 && u_unit.m_wr_req_k == '0 && u_unit.m_wr_req_c == '0,
            "write not a row access");
      if (!owner.exists(row)) begin
        check(0, $sformatf("write to row %0d that no instruction in flight owns", row));
      end else begin
        automatic int index = find_flight(owner[row]);
        for (int b = 0; b < LANES; b++) begin
          if (!u_unit.m_wr_req_mask[b]) continue;
          check(!lanes_written[row][b], $sformatf("row %0d lane %0d written twice", row, b));
          lanes_written[row][b] = 1'b1;
          if (index >= 0) flights[index].lanes_left--;
          if (row_checked[row]) begin
            words_checked++;
            check(u_unit.m_wr_req_data[32*b+:32] == expected_mem[row][b], $sformatf(
                  "row %0d lane %0d: seen %0d expected %0d",
                  row,
                  b,
                  u_unit.m_wr_req_data[32*b+:32],
                  expected_mem[row][b]
                  ));
          end
        end
        u_spm.store(u_unit.m_wr_req_row, 1'b0, '0, '0, u_unit.m_wr_req_mask, u_unit.m_wr_req_data);
      end
    end
  end

  // issue driver: offers an instruction once nothing in flight shares its rows
  instr_t pending[$];
  longint first_issue_cycle = -1;

  always @(posedge clk) begin
    bit taken;
    bit free;
    u_driver.issue_edge(taken, free);
    if (free && pending.size() != 0 && !conflicts(pending[0])) begin
      instr_t instr;
      instr = pending.pop_front();
      prepare(instr, u_driver.next_slot);
      if (first_issue_cycle < 0) first_issue_cycle = cycle;
      u_driver.offer(encode(instr), `DBF_ST_OK, 1'b0, 1'b0);
    end
  end

  // random instructions within the limits that decode enforces
  function automatic instr_t random_rowload(bit whole);
    instr_t instr;
    int rows_max = ROWREG_DEPTH / GROUP_W;
    instr.opcode = `DBF_OP_ROWLOAD;
    instr.split  = 0;
    instr.fill   = 1;
    instr.count  = whole ? rows_max : $urandom_range(1, rows_max);
    instr.word   = $urandom_range(0, ROWREG_DEPTH - instr.count * GROUP_W);
    if (instr.count > BANK_DEPTH / 2) instr.count = BANK_DEPTH / 2;
    instr.src = $urandom_range(0, (BANK_DEPTH - instr.count) / ROWS_PER_BUFFER);
    while ((instr.src * ROWS_PER_BUFFER) + instr.count > BANK_DEPTH) instr.src--;
    return instr;
  endfunction

  function automatic instr_t random_product(bit matmul);
    instr_t instr;
    int p;
    int rows;
    int span_in;
    int span_out;
    int buffers = BANK_DEPTH / ROWS_PER_BUFFER;
    instr.fill = 1;
    instr.split = $urandom_range(0, 1);
    p = instr.split ? GROUP_ROWS : ARRAY_ROWS;
    if (matmul) begin
      instr.opcode = `DBF_OP_MATMUL;
      instr.logn   = 0;
      do begin
        instr.k = $urandom_range(64, FULL ? 1024 : 256);
        instr.m = $urandom_range(1, FULL ? 40 : 24);
      end while (((instr.m + p - 1) / p) * instr.k > ROWREG_DEPTH ||
                 instr.k + instr.m + 2 * ROWS_PER_BUFFER > BANK_DEPTH);
      instr.mod_index = $urandom_range(0, MODULI - 1);
      rows = 1;
    end else begin
      instr.opcode = `DBF_OP_BCONV;
      do begin
        instr.logn = $urandom_range(LOGN_MIN, FULL ? LOGN_MIN + 1 : LOGN_MAX);
        rows = 1 << (instr.logn - LOG_L);
        instr.k = $urandom_range(1, 15);
        instr.m = $urandom_range(1, 2 * ARRAY_ROWS + 3);
      end while ((instr.k + instr.m) * rows > BANK_DEPTH ||
                 ((instr.m + p - 1) / p) * instr.k > ROWREG_DEPTH);
      instr.mod_index = $urandom_range(0, MODULI - instr.m);
    end
    span_in  = (instr.k * rows + ROWS_PER_BUFFER - 1) / ROWS_PER_BUFFER;
    span_out = (instr.m * rows + ROWS_PER_BUFFER - 1) / ROWS_PER_BUFFER;
    do begin
      instr.src = $urandom_range(0, buffers - span_in);
      instr.dst = $urandom_range(0, buffers - span_out);
      if (!matmul) begin
        instr.src -= instr.src % (rows / ROWS_PER_BUFFER > 0 ? rows / ROWS_PER_BUFFER : 1);
        instr.dst -= instr.dst % (rows / ROWS_PER_BUFFER > 0 ? rows / ROWS_PER_BUFFER : 1);
      end
    end while (overlaps(
        instr.src, span_in, instr.dst, span_out
    ));
    return instr;
  endfunction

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

  task automatic load_all_weights();
    instr_t instr;
    int rows_max = ROWREG_DEPTH / GROUP_W;
    int chunk = (rows_max > BANK_DEPTH / 2) ? BANK_DEPTH / 2 : rows_max;
    for (int first = 0; first < rows_max; first += chunk) begin
      instr = random_rowload(0);
      instr.count = chunk;
      instr.word = first * GROUP_W;
      instr.src = 0;
      pending.push_back(instr);
    end
  endtask

  task automatic random_phase(input int count, input int pressure);
    set_pressure(pressure);
    for (int n = 0; n < count; n++) begin
      case ($urandom_range(
          0, 5
      ))
        0: pending.push_back(random_rowload(0));
        1, 2: pending.push_back(random_product(1));
        default: pending.push_back(random_product(0));
      endcase
    end
    wait_idle(WATCHDOG_CYCLES);
  endtask

  // utilization of a back-to-back product stream with every grant given
  task automatic measure(input string name, input instr_t product, input int count,
                         input int dst_slots, input real target);
    longint macs;
    real utilization;
    int rows = limb_rows(product);
    int words_per_row = ((product.m + (product.split ? GROUP_ROWS : ARRAY_ROWS) - 1)
        / (product.split ? GROUP_ROWS : ARRAY_ROWS)) * product.k;
    instr_t load;
    set_pressure(100);
    wait_idle(WATCHDOG_CYCLES);
    load = random_rowload(0);
    load.count = (words_per_row + GROUP_W - 1) / GROUP_W;
    load.word = 0;
    load.src = 0;
    pending.push_back(load);
    wait_idle(WATCHDOG_CYCLES);
    first_issue_cycle = -1;
    for (int n = 0; n < count; n++) begin
      instr_t instr = product;
      instr.fill = (n == 0);
      instr.dst = product.dst + (n % dst_slots) * ((product.m * rows + ROWS_PER_BUFFER - 1)
          / ROWS_PER_BUFFER);
      pending.push_back(instr);
    end
    wait_idle(WATCHDOG_CYCLES);
    macs = longint'(count) * product.m * product.k * rows * LANES;
    utilization = real'(macs) / (real'(ARRAY_ROWS * ARRAY_COLS) * real'(last_done_cycle
        - first_issue_cycle + 1));
    if (FULL && target > 0.0)
      $display(
          "FIGURE msa %0dx%0d %s: %0d cycles, MAC utilization %0.3f, target %0.2f",
          ARRAY_ROWS,
          ARRAY_COLS,
          name,
          last_done_cycle - first_issue_cycle + 1,
          utilization,
          target
      );
    else
      $display(
          "FIGURE msa %0dx%0d %s: %0d cycles, MAC utilization %0.3f, no target",
          ARRAY_ROWS,
          ARRAY_COLS,
          name,
          last_done_cycle - first_issue_cycle + 1,
          utilization
      );
    if (FULL && target > 0.0) check(utilization >= target, $sformatf("%s below its target", name));
  endtask

  task automatic clear_books();
    pending.delete();
    flights.delete();
    owner.delete();
    u_driver.clear();
    foreach (rowreg_known[a, w]) rowreg_known[a][w] = 0;
  endtask

  initial begin
    int seed = SEED;
    instr_t product;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    fill_moduli(modulus, '{32'h7ff0_0000, 32'h0001_0001, 32'h0001_0001},
                '{32'h7fff_fffd, 32'h0003_ffff, 32'h7fff_fffd}, 1'b0);
    for (int i = 0; i < MODULI; i++) r_inverse[i] = halve_times(32'd1, modulus[i], 64);
    foreach (rowreg_known[a, w]) rowreg_known[a][w] = 0;
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;

    // whole file, then random traffic under three grant rates
    set_pressure(70);
    load_all_weights();
    wait_idle(WATCHDOG_CYCLES);
    random_phase(RANDOM_INSTRUCTIONS / 2, 70);
    random_phase(RANDOM_INSTRUCTIONS / 4, 30);
    random_phase(RANDOM_INSTRUCTIONS / 4, 100);

    // reset in mid-tile, then a row load in the first cycle after it
    set_pressure(70);
    for (int n = 0; n < 6; n++) pending.push_back(random_product(n % 2));
    repeat (150) @(posedge clk);
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    clear_books();
    load_all_weights();
    rst <= 1'b0;
    @(posedge clk);
    wait_idle(WATCHDOG_CYCLES);
    random_phase(RANDOM_INSTRUCTIONS / 4, 70);

    // small K back to back, where the drain time sets the pace
    set_pressure(100);
    for (int n = 0; n < 12; n++) begin
      do product = random_product(0); while (product.k > GROUP_ROWS);
      pending.push_back(product);
    end
    wait_idle(WATCHDOG_CYCLES);

    // the stated streams, scaled to this size where the row space is short
    product.opcode = `DBF_OP_MATMUL;
    product.logn = 0;
    product.split = 0;
    product.mod_index = 5;
    product.k = FULL ? 256 : 64;
    product.m = FULL ? 128 : 32;
    product.src = 0;
    product.dst = (product.k + ROWS_PER_BUFFER - 1) / ROWS_PER_BUFFER;
    measure(FULL ? "MATMUL K=256 M=128" : "MATMUL K=64 M=32", product, STREAM_INSTRUCTIONS,
            FULL ? STREAM_INSTRUCTIONS : 4, 0.85);

    product.opcode = `DBF_OP_BCONV;
    product.logn = LOGN_MAX;
    product.split = 1;
    product.mod_index = 8;
    product.k = FULL ? 12 : 6;
    product.m = FULL ? 24 : 8;
    product.src = 0;
    product.dst = product.k * (1 << (LOGN_MAX - LOG_L)) / ROWS_PER_BUFFER;
    measure(FULL ? "BCONV 12 to 24 limbs split" : "BCONV 6 to 8 limbs split", product, 1, 1, 0.70);
    product.split = 0;
    measure(FULL ? "BCONV 12 to 24 limbs" : "BCONV 6 to 8 limbs", product, 1, 1, 0.0);

    repeat (20) @(posedge clk);
    foreach (opcode_count[op]) $display("opcode %02h: %0d instructions", op, opcode_count[op]);
    $display("split %0d, products checked %0d, unchecked after reset %0d", split_count,
             products_checked, products_unchecked);
    check(opcode_count.num() == 3, "an opcode was never issued");
    check(split_count > 0 && products_checked > 0, "split mode or a checked product never ran");
    check(words_checked > 0, "no result word was compared");
    $display("msa %0dx%0d L=%0d: %0d checks, %0d errors, %0d instructions done", ARRAY_ROWS,
             ARRAY_COLS, LANES, checks, errors, u_driver.dones);
    if (errors != 0 || checks == 0) $fatal(1, "msa test failed");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES * 20) @(posedge clk);
    $fatal(1, "msa test timed out");
  end

endmodule
