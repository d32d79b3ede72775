`include "dbf_defs.vh"

module tb_spm;

  parameter int LANES = 16;
  parameter int BANK_DEPTH = 256;
  parameter int RANDOM_CYCLES = 20000;
  parameter int ROW_SPAN = 32;
  parameter int SEED = 1;

  localparam int LOG_L = $clog2(LANES);
  localparam int ROW_W = $clog2(BANK_DEPTH);
  localparam int CLIENTS = `DBF_SPM_CLIENTS;
  localparam int WORD_W = `DBF_WORD_W;
  localparam int DATA_W = WORD_W * LANES;
  localparam int LATENCY = `DBF_SPM_RD_LATENCY;
  localparam int AGE_LIMIT = `DBF_SPM_AGE_LIMIT;
  localparam int IDLE_CYCLES = `DBF_SLEEP_IDLE_CYCLES;
  localparam int WAKE_CYCLES = `DBF_WAKE_CYCLES;

  typedef struct {
    int unsigned row;
    bit mode;
    int unsigned k;
    int unsigned c;
    bit boost;
    logic [LANES-1:0] mask;
    logic [DATA_W-1:0] data;
    int start;
    int tag;
  } req_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    int due;
    int tag;
  } expect_t;

  typedef struct {
    int cycle;
    int tag;
  } grant_t;

  // dut ports
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic sleep_enable = 1'b0;
  logic [CLIENTS-1:0] rd_valid = '0;
  logic [CLIENTS-1:0] rd_ready;
  logic [CLIENTS*ROW_W-1:0] rd_row = '0;
  logic [CLIENTS-1:0] rd_mode = '0;
  logic [CLIENTS*LOG_L-1:0] rd_k = '0;
  logic [CLIENTS*LOG_L-1:0] rd_c = '0;
  logic [CLIENTS-1:0] rd_boost = '0;
  logic [CLIENTS-1:0] rsp_valid;
  logic [CLIENTS*DATA_W-1:0] rsp_data;
  logic [CLIENTS-1:0] wr_valid = '0;
  logic [CLIENTS-1:0] wr_ready;
  logic [CLIENTS*ROW_W-1:0] wr_row = '0;
  logic [CLIENTS-1:0] wr_mode = '0;
  logic [CLIENTS*LOG_L-1:0] wr_k = '0;
  logic [CLIENTS*LOG_L-1:0] wr_c = '0;
  logic [CLIENTS*LANES-1:0] wr_mask = '0;
  logic [CLIENTS*DATA_W-1:0] wr_data = '0;
  logic [CLIENTS-1:0] wake = '0;
  logic [LANES-1:0] bank_asleep;

  always #5 clk = ~clk;

  dbf_spm #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .sleep_enable  (sleep_enable),
      .s_rd_req_valid(rd_valid),
      .s_rd_req_ready(rd_ready),
      .s_rd_req_row  (rd_row),
      .s_rd_req_mode (rd_mode),
      .s_rd_req_k    (rd_k),
      .s_rd_req_c    (rd_c),
      .s_rd_req_boost(rd_boost),
      .m_rd_rsp_valid(rsp_valid),
      .m_rd_rsp_data (rsp_data),
      .s_wr_req_valid(wr_valid),
      .s_wr_req_ready(wr_ready),
      .s_wr_req_row  (wr_row),
      .s_wr_req_mode (wr_mode),
      .s_wr_req_k    (wr_k),
      .s_wr_req_c    (wr_c),
      .s_wr_req_mask (wr_mask),
      .s_wr_req_data (wr_data),
      .s_wake        (wake),
      .bank_asleep   (bank_asleep)
  );

  // reference memory, bank by row
  logic [WORD_W-1:0] model[LANES][BANK_DEPTH];

  // test state
  int cycle = 0;
  int checks = 0;
  int errors = 0;
  int read_checks = 0;
  int arb_checks = 0;
  int next_tag = 1;
  bit arb_check_on = 1'b0;
  bit random_on = 1'b0;
  int rd_rate = 0;
  int wr_rate = 0;
  int wake_rate = 0;
  int affine_rate = 0;
  int boost_rate = 0;
  int row_span = ROW_SPAN;
  int last_claim = 0;
  int worst_aged_wait = 0;
  int starved_wait = 0;

  req_t rd_queue[CLIENTS][$];
  req_t wr_queue[CLIENTS][$];
  req_t rd_current[CLIENTS];
  req_t wr_current[CLIENTS];
  expect_t rsp_expect[CLIENTS][$];
  grant_t rd_log[CLIENTS][$];
  grant_t wr_log[CLIENTS][$];
  int rd_age[CLIENTS];
  int wr_age[CLIENTS];

  // deterministic generator
  int unsigned rng_state = 32'h9e3779b9 ^ SEED;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return rand32() % limit;
  endfunction

  function automatic logic [DATA_W-1:0] rand_data();
    logic [DATA_W-1:0] value;
    for (int b = 0; b < LANES; b++) value[b*WORD_W+:WORD_W] = rand32();
    return value;
  endfunction

  function automatic int unsigned lane_map(int unsigned k, int unsigned c, int unsigned b);
    return (k * b + c) % LANES;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // requests
  function automatic req_t make_read(int unsigned row, bit mode, int unsigned k, int unsigned c,
                                     bit boost, int start);
    req_t r;
    r.row = row;
    r.mode = mode;
    r.k = k;
    r.c = c;
    r.boost = boost;
    r.mask = '0;
    r.data = '0;
    r.start = start;
    r.tag = next_tag++;
    return r;
  endfunction

  function automatic req_t make_write(int unsigned row, bit mode, int unsigned k, int unsigned c,
                                      logic [LANES-1:0] mask, int start);
    req_t r;
    r.row = row;
    r.mode = mode;
    r.k = k;
    r.c = c;
    r.boost = 1'b0;
    r.mask = mask;
    r.data = rand_data();
    r.start = start;
    r.tag = next_tag++;
    return r;
  endfunction

  function automatic logic [LANES-1:0] rand_mask();
    int unsigned kind = rand_below(10);
    int unsigned width;
    int unsigned base;
    logic [LANES-1:0] mask;
    if (kind < 4) return '1;
    if (kind < 6) begin
      for (int b = 0; b < LANES; b++) mask[b] = 1'(rand32());
      return mask;
    end
    if (kind < 9) begin
      width = (LANES >= 16) ? LANES / (1 << rand_below(3) + 1) : LANES / 2;
      base  = rand_below(LANES / width) * width;
      mask  = '0;
      for (int b = 0; b < LANES; b++) mask[b] = (b >= base && b < base + width);
      return mask;
    end
    return '0;
  endfunction

  function automatic req_t random_read();
    bit mode = (rand_below(100) < affine_rate);
    return make_read(
        rand_below(
            row_span
        ),
        mode,
        mode ? (rand_below(
            LANES / 2
        ) * 2 + 1) : 0,
        mode ? rand_below(
            LANES
        ) : 0,
        rand_below(
            100
        ) < boost_rate,
        0
    );
  endfunction

  function automatic req_t random_write();
    bit mode = (rand_below(100) < affine_rate);
    return make_write(
        rand_below(
            row_span
        ),
        mode,
        mode ? (rand_below(
            LANES / 2
        ) * 2 + 1) : 0,
        mode ? rand_below(
            LANES
        ) : 0,
        rand_mask(),
        0
    );
  endfunction

  // what a granted read returns, taken before the writes of its own cycle
  function automatic logic [DATA_W-1:0] expected_read(req_t r);
    logic [DATA_W-1:0] value;
    int unsigned k = r.mode ? r.k : 1;
    int unsigned c = r.mode ? r.c : 0;
    for (int b = 0; b < LANES; b++) value[b*WORD_W+:WORD_W] = model[lane_map(k, c, b)][r.row];
    return value;
  endfunction

  // recent writes, so that the ones a reset drops can be taken back
  typedef struct {
    int bank;
    int row;
    logic [WORD_W-1:0] old;
    int cycle;
  } undo_t;

  undo_t undo_log[$];

  function automatic void apply_write(req_t r);
    int unsigned k = r.mode ? r.k : 1;
    int unsigned c = r.mode ? r.c : 0;
    int bank;
    for (int b = 0; b < LANES; b++) begin
      if (r.mask[b]) begin
        bank = lane_map(k, c, b);
        undo_log.push_back('{bank, r.row, model[bank][r.row], cycle});
        model[bank][r.row] = r.data[b*WORD_W+:WORD_W];
      end
    end
    while (undo_log.size() != 0 && undo_log[0].cycle < cycle - 8) void'(undo_log.pop_front());
  endfunction

  function automatic logic [LANES-1:0] write_banks(req_t r);
    return r.mode ? '1 : r.mask;
  endfunction

  // arbitration reference, every bank awake
  function automatic void check_arbitration();
    logic [CLIENTS-1:0] rd_expect = '0;
    logic [CLIENTS-1:0] wr_expect = '0;
    logic [LANES-1:0] used = '0;
    int best = -1;
    int best_key = -1;
    int key;
    for (int c = 0; c < CLIENTS; c++) begin
      if (!rd_valid[c]) continue;
      key = (rd_age[c] >= AGE_LIMIT ? 2 : 0) + (rd_current[c].boost ? 1 : 0);
      if (key > best_key) begin
        best = c;
        best_key = key;
      end
    end
    if (best >= 0) rd_expect[best] = 1'b1;
    for (int pass = 0; pass < 2; pass++) begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (!wr_valid[c] || ((wr_age[c] >= AGE_LIMIT) != (pass == 0))) continue;
        if ((write_banks(wr_current[c]) & used) == '0) begin
          wr_expect[c] = 1'b1;
          used |= write_banks(wr_current[c]);
        end
      end
    end
    arb_checks++;
    check(rd_ready == rd_expect, $sformatf("read grants %b, expected %b", rd_ready, rd_expect));
    check(wr_ready == wr_expect, $sformatf("write grants %b, expected %b", wr_ready, wr_expect));
  endfunction

  // client models and scoreboard
  expect_t popped;
  req_t next_req;
  bit rd_busy;
  bit wr_busy;
  bit rst_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      check(rd_ready == '0 && wr_ready == '0, "grant in reset");
      if (rst_seen) check(rsp_valid == '0, "read response in reset");
      rst_seen = 1'b1;
      for (int c = 0; c < CLIENTS; c++) begin
        rd_age[c] = 0;
        wr_age[c] = 0;
      end
    end else begin
      rst_seen = 1'b0;

      // grants
      for (int c = 0; c < CLIENTS; c++) begin
        if (rd_ready[c] && !rd_valid[c]) fail($sformatf("read grant to idle client %0d", c));
        if (wr_ready[c] && !wr_valid[c]) fail($sformatf("write grant to idle client %0d", c));
      end
      if (arb_check_on) check_arbitration();
      if (|rd_ready || |wr_ready) last_claim = cycle;

      // reads granted in this cycle see the memory before this cycle's writes
      for (int c = 0; c < CLIENTS; c++) begin
        if (rd_valid[c] && rd_ready[c]) begin
          popped.data = expected_read(rd_current[c]);
          popped.due  = cycle + LATENCY;
          popped.tag  = rd_current[c].tag;
          rsp_expect[c].push_back(popped);
          rd_log[c].push_back('{cycle, rd_current[c].tag});
          if (rd_age[c] >= AGE_LIMIT && cycle - rd_current[c].start > worst_aged_wait)
            worst_aged_wait = cycle - rd_current[c].start;
        end
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (wr_valid[c] && wr_ready[c]) begin
          apply_write(wr_current[c]);
          wr_log[c].push_back('{cycle, wr_current[c].tag});
        end
      end

      // responses at exactly the fixed latency
      for (int c = 0; c < CLIENTS; c++) begin
        if (rsp_valid[c]) begin
          if (rsp_expect[c].size() == 0) begin
            fail($sformatf("client %0d: response without a read", c));
          end else begin
            popped = rsp_expect[c].pop_front();
            check(popped.due == cycle, $sformatf(
                  "client %0d: response for read %0d at cycle %0d, due %0d",
                  c,
                  popped.tag,
                  cycle,
                  popped.due
                  ));
            check(rsp_data[c*DATA_W+:DATA_W] == popped.data, $sformatf(
                  "client %0d: read %0d data mismatch", c, popped.tag));
            read_checks++;
          end
        end else if (rsp_expect[c].size() != 0 && rsp_expect[c][0].due <= cycle) begin
          fail($sformatf("client %0d: response for read %0d missing", c, rsp_expect[c][0].tag));
          void'(rsp_expect[c].pop_front());
        end
      end

      // ages as the arbiter counts them
      for (int c = 0; c < CLIENTS; c++) begin
        if (!rd_valid[c] || rd_ready[c]) rd_age[c] = 0;
        else if (rd_age[c] < AGE_LIMIT) rd_age[c]++;
        if (!wr_valid[c] || wr_ready[c]) wr_age[c] = 0;
        else if (wr_age[c] < AGE_LIMIT) wr_age[c]++;
      end

      // next requests
      for (int c = 0; c < CLIENTS; c++) begin
        rd_busy = rd_valid[c] && !rd_ready[c];
        wr_busy = wr_valid[c] && !wr_ready[c];
        if (random_on && rd_queue[c].size() == 0 && rand_below(100) < rd_rate)
          rd_queue[c].push_back(random_read());
        if (random_on && wr_queue[c].size() == 0 && rand_below(100) < wr_rate)
          wr_queue[c].push_back(random_write());
        if (!rd_busy) begin
          if (rd_queue[c].size() != 0 && rd_queue[c][0].start <= cycle + 1) begin
            next_req = rd_queue[c].pop_front();
            if (next_req.start == 0) next_req.start = cycle + 1;
            rd_current[c] = next_req;
            rd_valid[c] <= 1'b1;
            rd_row[c*ROW_W+:ROW_W] <= ROW_W'(next_req.row);
            rd_mode[c] <= next_req.mode;
            rd_k[c*LOG_L+:LOG_L] <= LOG_L'(next_req.k);
            rd_c[c*LOG_L+:LOG_L] <= LOG_L'(next_req.c);
            rd_boost[c] <= next_req.boost;
          end else begin
            rd_valid[c] <= 1'b0;
          end
        end
        if (!wr_busy) begin
          if (wr_queue[c].size() != 0 && wr_queue[c][0].start <= cycle + 1) begin
            next_req = wr_queue[c].pop_front();
            if (next_req.start == 0) next_req.start = cycle + 1;
            wr_current[c] = next_req;
            wr_valid[c] <= 1'b1;
            wr_row[c*ROW_W+:ROW_W] <= ROW_W'(next_req.row);
            wr_mode[c] <= next_req.mode;
            wr_k[c*LOG_L+:LOG_L] <= LOG_L'(next_req.k);
            wr_c[c*LOG_L+:LOG_L] <= LOG_L'(next_req.c);
            wr_mask[c*LANES+:LANES] <= next_req.mask;
            wr_data[c*DATA_W+:DATA_W] <= next_req.data;
          end else begin
            wr_valid[c] <= 1'b0;
          end
        end
        if (random_on) wake[c] <= (rand_below(1000) < wake_rate);
      end
    end
    cycle++;
  end

  // backdoor fill and final comparison of every bank
  event compare_now;
  int   compare_words = 0;

  // row r of a bank is word r mod TILE_GROUP_DEPTH of its tile group r / TILE_GROUP_DEPTH
  localparam int TILE_GROUP_DEPTH = (BANK_DEPTH < `DBF_SPM_TILE_GROUP_DEPTH) ? BANK_DEPTH :
      `DBF_SPM_TILE_GROUP_DEPTH;
  localparam int TILE_GROUPS = BANK_DEPTH / TILE_GROUP_DEPTH;

  for (genvar b = 0; b < LANES; b++) begin : g_backdoor
    for (genvar t = 0; t < TILE_GROUPS; t++) begin : g_tile
      logic [WORD_W-1:0] value;

      initial begin
        for (int w = 0; w < TILE_GROUP_DEPTH; w++) begin
          automatic int r = t * TILE_GROUP_DEPTH + w;
          value = WORD_W'((b * 7919 + r * 104729) ^ (SEED * 2654435761));
          dut.g_bank[b].u_bank.g_tile[t].u_ram.mem[w] = value;
          model[b][r] = value;
        end
      end

      always @(compare_now) begin
        for (int w = 0; w < TILE_GROUP_DEPTH; w++) begin
          automatic int r = t * TILE_GROUP_DEPTH + w;
          compare_words++;
          if (dut.g_bank[b].u_bank.g_tile[t].u_ram.mem[w] !== model[b][r])
            fail($sformatf(
                 "bank %0d row %0d holds %h, model %h",
                 b,
                 r,
                 dut.g_bank[b].u_bank.g_tile[t].u_ram.mem[w],
                 model[b][r]
                 ));
        end
      end
    end
  end

  // helpers for the directed sequences
  // sequences act just after an edge, when cycle and every register hold
  // the values of the cycle that has begun
  task automatic wait_cycles(int n);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  function automatic bit queues_empty();
    for (int c = 0; c < CLIENTS; c++) begin
      if (rd_queue[c].size() != 0 || wr_queue[c].size() != 0) return 1'b0;
      if (rd_valid[c] || wr_valid[c] || rsp_expect[c].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain();
    int guard = 0;
    while (!queues_empty()) begin
      wait_cycles(1);
      guard++;
      if (guard > 100000) begin
        fail("traffic did not drain");
        break;
      end
    end
    wait_cycles(2);
  endtask

  function automatic int grant_cycle(grant_t log[$], int tag);
    foreach (log[i]) if (log[i].tag == tag) return log[i].cycle;
    return -1;
  endfunction

  // every odd k and every c, with whole and masked rows
  task automatic test_affine_maps();
    int maps = 0;
    int t0;
    int unsigned row;
    for (int k = 1; k < LANES; k += 2) begin
      t0 = cycle + 2;
      for (int c = 0; c < LANES; c++) begin
        row = (maps * 2) % BANK_DEPTH;
        wr_queue[`DBF_CLIENT_AUT].push_back(make_write(row, 1'b1, k, c, '1, t0));
        rd_queue[`DBF_CLIENT_AUT].push_back(make_read(row, 1'b1, k, c, 1'b0, t0));
        rd_queue[`DBF_CLIENT_AUT].push_back(make_read(row, 1'b0, 0, 0, 1'b0, t0));
        row = (row + 1) % BANK_DEPTH;
        wr_queue[`DBF_CLIENT_AUT].push_back(make_write(row, 1'b1, k, c, rand_mask(), t0));
        rd_queue[`DBF_CLIENT_AUT].push_back(make_read(row, 1'b0, 0, 0, 1'b0, t0));
        maps++;
      end
      drain();
    end
    $display("affine maps: %0d", maps);
  endtask

  // a write and a read of one row in the same or following cycles
  task automatic test_visibility();
    for (int gap = 0; gap < 4; gap++) begin
      for (int affine = 0; affine < 2; affine++) begin
        int t = cycle + 4;
        int unsigned row = 40 + gap;
        req_t w = make_write(row, affine[0], affine[0] ? 3 : 0, affine[0] ? 5 : 0, '1, t);
        req_t r = make_read(row, 1'b0, 0, 0, 1'b0, t + gap);
        wr_queue[`DBF_CLIENT_MEM].push_back(w);
        rd_queue[`DBF_CLIENT_NTT].push_back(r);
        drain();
        check(grant_cycle(wr_log[`DBF_CLIENT_MEM], w.tag) == t,
              "visibility write not granted at once");
        check(grant_cycle(rd_log[`DBF_CLIENT_NTT], r.tag) == t + gap,
              "visibility read not granted at once");
      end
    end
  endtask

  // rank order, disjoint masks and boost
  task automatic test_priority();
    int t = cycle + 4;
    int tags[CLIENTS];
    for (int c = CLIENTS - 1; c >= 0; c--) begin
      req_t r = make_read(c, 1'b0, 0, 0, 1'b0, t);
      tags[c] = r.tag;
      rd_queue[c].push_back(r);
    end
    drain();
    for (int c = 0; c < CLIENTS; c++)
      check(grant_cycle(rd_log[c], tags[c]) == t + c, $sformatf("read rank %0d out of order", c));

    t = cycle + 4;
    for (int c = 0; c < CLIENTS; c++) begin
      req_t w = make_write(60, 1'b0, 0, 0, '1, t);
      tags[c] = w.tag;
      wr_queue[c].push_back(w);
    end
    drain();
    for (int c = 0; c < CLIENTS; c++)
      check(grant_cycle(wr_log[c], tags[c]) == t + c, $sformatf("write rank %0d out of order", c));

    // disjoint lane masks are granted together
    t = cycle + 4;
    for (int c = 0; c < CLIENTS; c++) begin
      logic [LANES-1:0] mask = '0;
      for (int b = 0; b < LANES; b++) mask[b] = ((b % CLIENTS) == c);
      begin
        req_t w = make_write(61 + c, 1'b0, 0, 0, mask, t);
        tags[c] = w.tag;
        wr_queue[c].push_back(w);
      end
    end
    drain();
    for (int c = 0; c < CLIENTS; c++)
      check(grant_cycle(wr_log[c], tags[c]) == t, $sformatf("disjoint write %0d delayed", c));

    // an affine write claims every bank
    t = cycle + 4;
    begin
      req_t a = make_write(70, 1'b1, 3, 1, 1, t);
      req_t m = make_write(71, 1'b0, 0, 0, 2, t);
      wr_queue[`DBF_CLIENT_NTT].push_back(a);
      wr_queue[`DBF_CLIENT_MEM].push_back(m);
      drain();
      check(grant_cycle(wr_log[`DBF_CLIENT_NTT], a.tag) == t, "affine write delayed");
      check(grant_cycle(wr_log[`DBF_CLIENT_MEM], m.tag) == t + 1, "write beside affine write");
    end

    // boosted reads first
    t = cycle + 4;
    for (int c = 0; c < CLIENTS; c++) begin
      req_t r = make_read(c, 1'b0, 0, 0, c >= CLIENTS - 2, t);
      tags[c] = r.tag;
      rd_queue[c].push_back(r);
    end
    drain();
    check(grant_cycle(rd_log[CLIENTS-2], tags[CLIENTS-2]) == t, "boosted read not first");
    check(grant_cycle(rd_log[CLIENTS-1], tags[CLIENTS-1]) == t + 1, "second boosted read");
    for (int c = 0; c < CLIENTS - 2; c++)
      check(grant_cycle(rd_log[c], tags[c]) == t + 2 + c, "unboosted read after boost");
  endtask

  // a low-rank request under constant traffic from the top rank
  task automatic test_aging();
    for (int dir = 0; dir < 2; dir++) begin
      int   t = cycle + 4;
      req_t late;
      int   waited;
      for (int n = 0; n < 3 * AGE_LIMIT; n++) begin
        if (dir == 0) rd_queue[`DBF_CLIENT_NTT].push_back(make_read(n % 8, 1'b0, 0, 0, 1'b0, t));
        else wr_queue[`DBF_CLIENT_NTT].push_back(make_write(n % 8, 1'b0, 0, 0, '1, t));
      end
      if (dir == 0) begin
        late = make_read(9, 1'b0, 0, 0, 1'b0, t + 5);
        rd_queue[`DBF_CLIENT_MEM].push_back(late);
      end else begin
        late = make_write(9, 1'b0, 0, 0, '1, t + 5);
        wr_queue[`DBF_CLIENT_MEM].push_back(late);
      end
      drain();
      waited = (dir == 0) ? grant_cycle(rd_log[`DBF_CLIENT_MEM], late.tag) - (t + 5) :
          grant_cycle(wr_log[`DBF_CLIENT_MEM], late.tag) - (t + 5);
      check(waited == AGE_LIMIT, $sformatf("aged request waited %0d cycles", waited));
      if (waited > starved_wait) starved_wait = waited;
    end
  endtask

  // idle banks fall asleep and wake for requests and pulses
  task automatic test_sleep();
    int t;
    req_t r;
    logic [LANES-1:0] mask;
    // a cycle with sleep disabled counts as a claim
    sleep_enable = 1'b1;
    t = (last_claim > cycle - 1) ? last_claim : cycle - 1;
    while (cycle < t + IDLE_CYCLES) wait_cycles(1);
    check(bank_asleep == '0, "bank asleep before its idle time");
    wait_cycles(1);
    check(bank_asleep == '1, "bank awake after its idle time");

    // a read meets sleeping banks and waits out the wake time
    t = cycle + 3;
    r = make_read(5, 1'b1, 3, 7, 1'b0, t);
    rd_queue[`DBF_CLIENT_EWU].push_back(r);
    drain();
    check(grant_cycle(rd_log[`DBF_CLIENT_EWU], r.tag) == t + WAKE_CYCLES, "read wake time");

    // a masked write wakes only its own banks
    t = last_claim;
    while (cycle <= t + IDLE_CYCLES) wait_cycles(1);
    check(bank_asleep == '1, "banks asleep again");
    mask = '0;
    mask[1] = 1'b1;
    mask[LANES-2] = 1'b1;
    t = cycle + 3;
    begin
      req_t w = make_write(6, 1'b0, 0, 0, mask, t);
      wr_queue[`DBF_CLIENT_KXU].push_back(w);
      drain();
      check(grant_cycle(wr_log[`DBF_CLIENT_KXU], w.tag) == t + WAKE_CYCLES, "write wake time");
      check(bank_asleep == ~mask, "write woke other banks");
    end

    // a wake pulse ahead of use hides the wake time
    wait_cycles(1);
    wake[`DBF_CLIENT_P2U] = 1'b1;
    wait_cycles(1);
    wake[`DBF_CLIENT_P2U] = 1'b0;
    t = cycle + WAKE_CYCLES - 1;
    r = make_read(7, 1'b0, 0, 0, 1'b0, t);
    rd_queue[`DBF_CLIENT_P2U].push_back(r);
    drain();
    check(grant_cycle(rd_log[`DBF_CLIENT_P2U], r.tag) == t, "read after wake pulse waited");

    // clearing the enable wakes every bank
    t = last_claim;
    while (cycle <= t + IDLE_CYCLES) wait_cycles(1);
    check(bank_asleep == '1, "banks asleep before disable");
    sleep_enable = 1'b0;
    wait_cycles(WAKE_CYCLES + 2);
    check(bank_asleep == '0, "banks asleep with sleep disabled");
  endtask

  // a grant in the last idle cycle keeps its banks awake through its access
  task automatic test_sleep_limit();
    int   t;
    req_t r;
    req_t held;
    req_t w;
    logic [LANES-1:0] mask;
    sleep_enable = 1'b1;

    // a read granted as every bank ends its idle time
    t = ((last_claim > cycle - 1) ? last_claim : cycle - 1) + IDLE_CYCLES;
    r = make_read(9, 1'b1, 3, 1, 1'b0, t);
    rd_queue[`DBF_CLIENT_AUT].push_back(r);

    // the banks are not ready in the next cycle, although the read keeps them awake
    held = make_read(10, 1'b0, 0, 0, 1'b0, t + 1);
    rd_queue[`DBF_CLIENT_NTT].push_back(held);
    while (cycle <= t + LATENCY) begin
      if (cycle > t) check(bank_asleep == '0, "bank asleep under a read granted at its idle limit");
      wait_cycles(1);
    end
    drain();
    check(grant_cycle(rd_log[`DBF_CLIENT_AUT], r.tag) == t, "read at the idle limit delayed");
    check(grant_cycle(rd_log[`DBF_CLIENT_NTT], held.tag) == t + 2,
          "read after the idle limit not held for exactly one cycle");

    // a masked write granted there, with the other banks falling asleep beside it
    t = last_claim + IDLE_CYCLES;
    mask = '0;
    mask[0] = 1'b1;
    mask[LANES/2+1] = 1'b1;
    w = make_write(9, 1'b0, 0, 0, mask, t);
    wr_queue[`DBF_CLIENT_MEM].push_back(w);
    while (cycle <= t + LATENCY) begin
      if (cycle > t) check(bank_asleep == ~mask, "write at the idle limit let its banks sleep");
      wait_cycles(1);
    end
    check(grant_cycle(wr_log[`DBF_CLIENT_MEM], w.tag) == t, "write at the idle limit delayed");

    // the written words are read back once the other banks have woken
    r = make_read(9, 1'b0, 0, 0, 1'b0, cycle + 1);
    rd_queue[`DBF_CLIENT_AUT].push_back(r);
    drain();
    sleep_enable = 1'b0;
  endtask

  // reset under traffic, with requests held through it
  task automatic test_reset(int traffic_cycles);
    int   released;
    int   reset_cycle;
    int   dropped;
    req_t r;
    req_t w;
    rd_rate   = 70;
    wr_rate   = 70;
    random_on = 1'b1;
    wait_cycles(traffic_cycles);
    random_on = 1'b0;
    wake = '0;
    rst = 1'b1;
    reset_cycle = cycle;
    for (int c = 0; c < CLIENTS; c++) begin
      rd_queue[c].delete();
      wr_queue[c].delete();
      rsp_expect[c].delete();
    end
    wait_cycles(LATENCY + 2);
    check(bank_asleep == '0, "bank asleep in reset");
    // writes granted in the three cycles before the reset never reach a bank
    dropped = 0;
    while (undo_log.size() != 0 && undo_log[$].cycle >= reset_cycle - 3) begin
      model[undo_log[$].bank][undo_log[$].row] = undo_log[$].old;
      void'(undo_log.pop_back());
      dropped++;
    end
    check(dropped > 0, "reset met no write in flight");
    ->compare_now;
    wait_cycles(1);

    // requests presented with the release are granted at once
    released = cycle;
    r = make_read(3, 1'b1, 5, 9, 1'b0, released);
    w = make_write(3, 1'b0, 0, 0, '1, released);
    for (int c = 0; c < CLIENTS; c++) begin
      rd_valid[c] = 1'b0;
      wr_valid[c] = 1'b0;
    end
    rd_current[`DBF_CLIENT_MEM] = r;
    rd_valid[`DBF_CLIENT_MEM] = 1'b1;
    rd_row[`DBF_CLIENT_MEM*ROW_W+:ROW_W] = ROW_W'(r.row);
    rd_mode[`DBF_CLIENT_MEM] = r.mode;
    rd_k[`DBF_CLIENT_MEM*LOG_L+:LOG_L] = LOG_L'(r.k);
    rd_c[`DBF_CLIENT_MEM*LOG_L+:LOG_L] = LOG_L'(r.c);
    rd_boost[`DBF_CLIENT_MEM] = 1'b0;
    wr_current[`DBF_CLIENT_EWU] = w;
    wr_valid[`DBF_CLIENT_EWU] = 1'b1;
    wr_row[`DBF_CLIENT_EWU*ROW_W+:ROW_W] = ROW_W'(w.row);
    wr_mode[`DBF_CLIENT_EWU] = w.mode;
    wr_k[`DBF_CLIENT_EWU*LOG_L+:LOG_L] = LOG_L'(w.k);
    wr_c[`DBF_CLIENT_EWU*LOG_L+:LOG_L] = LOG_L'(w.c);
    wr_mask[`DBF_CLIENT_EWU*LANES+:LANES] = w.mask;
    wr_data[`DBF_CLIENT_EWU*DATA_W+:DATA_W] = w.data;
    rst = 1'b0;
    drain();
    check(grant_cycle(rd_log[`DBF_CLIENT_MEM], r.tag) == released, "read after reset delayed");
    check(grant_cycle(wr_log[`DBF_CLIENT_EWU], w.tag) == released, "write after reset delayed");
  endtask

  // a row read from a client, driven in the cycle the reset ends
  task automatic present_read(int client, req_t r);
    rd_current[client] = r;
    rd_valid[client] = 1'b1;
    rd_row[client*ROW_W+:ROW_W] = ROW_W'(r.row);
    rd_mode[client] = r.mode;
    rd_k[client*LOG_L+:LOG_L] = LOG_L'(r.k);
    rd_c[client*LOG_L+:LOG_L] = LOG_L'(r.c);
    rd_boost[client] = r.boost;
  endtask

  // ages start from zero after a reset
  task automatic test_reset_ages();
    int   released;
    int   waited;
    req_t first;
    req_t late;
    rst = 1'b1;
    wait_cycles(4);

    released = cycle;
    first = make_read(0, 1'b0, 0, 0, 1'b0, released);
    late = make_read(9, 1'b0, 0, 0, 1'b0, released);
    present_read(`DBF_CLIENT_NTT, first);
    present_read(`DBF_CLIENT_MEM, late);
    for (int n = 1; n < 2 * AGE_LIMIT; n++)
      rd_queue[`DBF_CLIENT_NTT].push_back(make_read(n % 8, 1'b0, 0, 0, 1'b0, released));
    rst = 1'b0;
    drain();

    check(grant_cycle(rd_log[`DBF_CLIENT_NTT], first.tag) == released,
          "rank 0 not first after reset");
    waited = grant_cycle(rd_log[`DBF_CLIENT_MEM], late.tag) - released;
    check(waited == AGE_LIMIT, $sformatf("read held from reset waited %0d cycles", waited));
  endtask

  // every bank awake after a reset until its idle time has passed
  task automatic test_reset_sleep();
    int   released;
    int   early_sleep;
    req_t w;
    req_t v;
    logic [LANES-1:0] mask;
    sleep_enable = 1'b1;
    rst = 1'b1;
    wait_cycles(4);
    released = cycle;
    rst = 1'b0;

    // masked writes in the first cycles, none of them waiting for a wake
    mask = '0;
    mask[2] = 1'b1;
    w = make_write(12, 1'b0, 0, 0, mask, released + 1);
    wr_queue[`DBF_CLIENT_MSA].push_back(w);
    mask = '0;
    mask[5] = 1'b1;
    v = make_write(13, 1'b0, 0, 0, mask, released + 2);
    wr_queue[`DBF_CLIENT_XCH].push_back(v);
    mask[2] = 1'b1;

    // the last reset cycle counts as a claim
    early_sleep = -1;
    while (cycle < released + IDLE_CYCLES) begin
      if (bank_asleep != '0 && early_sleep < 0) early_sleep = cycle - released;
      wait_cycles(1);
    end
    check(early_sleep < 0, $sformatf("bank asleep %0d cycles after reset", early_sleep));
    check(bank_asleep == ~mask, "unclaimed banks awake after their idle time");
    check(grant_cycle(wr_log[`DBF_CLIENT_MSA], w.tag) == released + 1,
          "write after reset waited for a wake");
    check(grant_cycle(wr_log[`DBF_CLIENT_XCH], v.tag) == released + 2,
          "second write after reset waited for a wake");

    sleep_enable = 1'b0;
    wait_cycles(WAKE_CYCLES + 2);
    check(bank_asleep == '0, "banks asleep with sleep disabled");
  endtask

  task automatic run_random(int cycles, bit with_sleep);
    int stop = cycle + cycles;
    random_on = 1'b1;
    arb_check_on = !with_sleep;
    sleep_enable = with_sleep;
    while (cycle < stop) wait_cycles(1);
    random_on = 1'b0;
    arb_check_on = 1'b0;
    wake = '0;
    drain();
    sleep_enable = 1'b0;
  endtask

  initial begin
    for (int c = 0; c < CLIENTS; c++) begin
      rd_age[c] = 0;
      wr_age[c] = 0;
    end
    wait_cycles(8);
    rst = 1'b0;
    wait_cycles(3);

    test_affine_maps();
    test_visibility();
    test_priority();
    test_aging();
    test_sleep();
    wait_cycles(WAKE_CYCLES + 2);
    test_sleep_limit();
    wait_cycles(WAKE_CYCLES + 2);
    test_reset_ages();
    test_reset_sleep();

    // random traffic from every client
    rd_rate = 60;
    wr_rate = 50;
    affine_rate = 30;
    boost_rate = 10;
    wake_rate = 0;
    run_random(RANDOM_CYCLES, 1'b0);

    // heavy reads so that aging acts
    rd_rate = 100;
    wr_rate = 100;
    run_random(RANDOM_CYCLES / 4, 1'b0);

    // light traffic with sleep and wake pulses
    rd_rate   = 1;
    wr_rate   = 1;
    wake_rate = 2;
    run_random(RANDOM_CYCLES / 2, 1'b1);

    test_reset(RANDOM_CYCLES / 20);
    rd_rate   = 60;
    wr_rate   = 50;
    wake_rate = 0;
    run_random(RANDOM_CYCLES / 4, 1'b0);

    ->compare_now;
    wait_cycles(2);
    check(compare_words == 2 * LANES * BANK_DEPTH, "backdoor comparison incomplete");
    check(read_checks > 0 && arb_checks > 0, "no reads checked");

    $display("FIGURE spm low-rank wait under top-rank traffic: measured %0d cycles, target %0d",
             starved_wait, AGE_LIMIT + 1);
    $display("longest aged read wait in random traffic: %0d cycles", worst_aged_wait);
    $display("checks %0d, reads compared %0d, arbitration cycles %0d, errors %0d", checks,
             read_checks, arb_checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "tb_spm failed");
    $finish;
  end

endmodule
