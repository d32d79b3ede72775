`include "dbf_defs.vh"

module tb_dbf_tcu #(
    parameter int NUM_MODULI = 64
);

  localparam int INDEX_RANGE = 64;
  localparam int LOOKUPS = 4;
  localparam int MOD_W = `DBF_MOD_INDEX_W;
  localparam int SEED = 20261;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst;
  logic retained_rst;

  logic s_mod_valid;
  logic s_mod_ready;
  logic [MOD_W-1:0] s_mod_index;
  logic [31:0] s_mod_q;
  logic [31:0] s_mod_root;
  logic [31:0] s_mod_root_inv;
  logic m_mod_done;
  logic [7:0] m_mod_status;
  logic m_ntt_mod_valid;
  logic m_ntt_mod_ready;
  logic [MOD_W-1:0] m_ntt_mod_index;
  logic [31:0] m_ntt_mod_q;
  logic [31:0] m_ntt_mod_q_inv_neg;
  logic [31:0] m_ntt_mod_r2;
  logic [31:0] m_ntt_mod_root;
  logic [31:0] m_ntt_mod_root_inv;
  logic [4:0] m_ntt_mod_valuation;
  logic [NUM_MODULI-1:0] mod_loaded;
  logic [5*NUM_MODULI-1:0] mod_valuation;
  logic [MOD_W*LOOKUPS-1:0] lookup_index;
  logic [32*LOOKUPS-1:0] lookup_q;
  logic [32*LOOKUPS-1:0] lookup_q_inv_neg;
  logic [32*LOOKUPS-1:0] lookup_r2;
  logic [32*LOOKUPS-1:0] lookup_mu;
  logic [LOOKUPS-1:0] lookup_loaded;

  dbf_tcu #(
      .NUM_MODULI (NUM_MODULI),
      .NUM_LOOKUPS(LOOKUPS)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .retained_rst       (retained_rst),
      .s_mod_valid        (s_mod_valid),
      .s_mod_ready        (s_mod_ready),
      .s_mod_index        (s_mod_index),
      .s_mod_q            (s_mod_q),
      .s_mod_root         (s_mod_root),
      .s_mod_root_inv     (s_mod_root_inv),
      .m_mod_done         (m_mod_done),
      .m_mod_status       (m_mod_status),
      .m_ntt_mod_valid    (m_ntt_mod_valid),
      .m_ntt_mod_ready    (m_ntt_mod_ready),
      .m_ntt_mod_index    (m_ntt_mod_index),
      .m_ntt_mod_q        (m_ntt_mod_q),
      .m_ntt_mod_q_inv_neg(m_ntt_mod_q_inv_neg),
      .m_ntt_mod_r2       (m_ntt_mod_r2),
      .m_ntt_mod_root     (m_ntt_mod_root),
      .m_ntt_mod_root_inv (m_ntt_mod_root_inv),
      .m_ntt_mod_valuation(m_ntt_mod_valuation),
      .mod_loaded         (mod_loaded),
      .mod_valuation      (mod_valuation),
      .lookup_index       (lookup_index),
      .lookup_q           (lookup_q),
      .lookup_q_inv_neg   (lookup_q_inv_neg),
      .lookup_r2          (lookup_r2),
      .lookup_mu          (lookup_mu),
      .lookup_loaded      (lookup_loaded)
  );

  int checks = 0;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) $fatal(1, "check failed at %0t: %s", $time, what);
  endtask

  // reference arithmetic

  function automatic bit is_prime(longint unsigned n);
    if (n < 2) return 0;
    if (n % 2 == 0) return n == 2;
    for (longint unsigned d = 3; d * d <= n; d += 2) begin
      if (n % d == 0) return 0;
    end
    return 1;
  endfunction

  // extended Euclid on (q, 2^32), a different method from the design's
  function automatic logic [31:0] ref_q_inv_neg(longint unsigned q);
    longint r0 = 64'h1_0000_0000;
    longint r1 = longint'(q);
    longint s0 = 0;
    longint s1 = 1;
    longint quotient;
    longint t;
    while (r1 != 0) begin
      quotient = r0 / r1;
      t = r0 - quotient * r1;
      r0 = r1;
      r1 = t;
      t = s0 - quotient * s1;
      s0 = s1;
      s1 = t;
    end
    // s0 is q^-1 modulo 2^32
    return 32'(-s0);
  endfunction

  function automatic logic [31:0] ref_r2(longint unsigned q);
    longint unsigned r = 64'h1_0000_0000 % q;
    return 32'((r * r) % q);
  endfunction

  // floor(2^(n + 32) / q) for q of n bits, bit 32 dropped
  function automatic logic [31:0] ref_mu(longint unsigned q);
    int bits = 0;
    while ((q >> bits) != 0) bits++;
    return 32'((64'd1 << (bits + 32)) / q);
  endfunction

  function automatic logic [4:0] ref_valuation(longint unsigned q);
    longint unsigned x = q - 1;
    int v = 0;
    while (x % 2 == 0) begin
      x = x / 2;
      v++;
    end
    return 5'(v);
  endfunction

  function automatic bit ref_legal(longint unsigned q, longint unsigned root,
                                   longint unsigned root_inv);
    return (q % 2 == 1) && (q > 64'h1_0000) && (q < 64'h8000_0000) && (root < q) && (root_inv < q);
  endfunction

  // table model
  typedef struct {
    bit loaded;
    logic [31:0] q;
    logic [31:0] q_inv_neg;
    logic [31:0] r2;
    logic [31:0] mu;
    logic [4:0] valuation;
  } entry_t;

  typedef struct {
    logic [MOD_W-1:0] index;
    logic [31:0] q;
    logic [31:0] root;
    logic [31:0] root_inv;
  } record_t;

  entry_t model[INDEX_RANGE];
  record_t sent[$];
  record_t to_send[$];
  bit pushed;
  int loads_ok = 0;
  int loads_bad = 0;
  int pushes = 0;

  // lookup expectations, one cycle behind
  logic [MOD_W-1:0] lookup_sent[LOOKUPS];
  entry_t lookup_expected[LOOKUPS];
  bit lookup_armed;

  bit ntt_hold_long;

  task automatic clear_model();
    for (int i = 0; i < INDEX_RANGE; i++) begin
      model[i].loaded = 0;
    end
  endtask

  function automatic record_t make_record(int index, longint unsigned q);
    record_t record;
    record.index = MOD_W'(index);
    record.q = 32'(q);
    record.root = 32'($urandom() % q);
    record.root_inv = 32'($urandom() % q);
    return record;
  endfunction

  // monitor and scoreboard, on the values each edge takes
  always @(posedge clk) begin
    if (rst) begin
      check(!s_mod_ready, "s_mod_ready low in reset");
      lookup_armed = 0;
      sent.delete();
      pushed = 0;
      if (retained_rst) clear_model();
    end else begin
      // lookups presented in the previous cycle
      if (lookup_armed) begin
        for (int p = 0; p < LOOKUPS; p++) begin
          check(lookup_loaded[p] == lookup_expected[p].loaded, $sformatf(
                "lookup %0d loaded flag of index %0d", p, lookup_sent[p]));
          if (lookup_expected[p].loaded) begin
            check(lookup_q[p*32+:32] == lookup_expected[p].q, $sformatf(
                  "lookup %0d q of index %0d", p, lookup_sent[p]));
            check(lookup_q_inv_neg[p*32+:32] == lookup_expected[p].q_inv_neg, $sformatf(
                  "lookup %0d q_inv_neg of index %0d", p, lookup_sent[p]));
            check(lookup_r2[p*32+:32] == lookup_expected[p].r2, $sformatf(
                  "lookup %0d r2 of index %0d", p, lookup_sent[p]));
            check(lookup_mu[p*32+:32] == lookup_expected[p].mu, $sformatf(
                  "lookup %0d mu of index %0d", p, lookup_sent[p]));
          end
        end
      end

      // entry pushed to the NTT
      if (m_ntt_mod_valid && m_ntt_mod_ready) begin
        record_t record;
        check(sent.size() > 0 && !pushed, "push with no record outstanding");
        record = sent[0];
        check(ref_legal(record.q, record.root, record.root_inv) && int'(record.index) < NUM_MODULI,
              "push of an illegal record");
        check(m_ntt_mod_index == record.index, "pushed index");
        check(m_ntt_mod_q == record.q, "pushed q");
        check(m_ntt_mod_root == record.root, "pushed root");
        check(m_ntt_mod_root_inv == record.root_inv, "pushed root_inv");
        check(m_ntt_mod_q_inv_neg == ref_q_inv_neg(record.q), $sformatf(
              "pushed q_inv_neg of %0d: %h", record.q, m_ntt_mod_q_inv_neg));
        check(m_ntt_mod_r2 == ref_r2(record.q), $sformatf(
              "pushed r2 of %0d: %h", record.q, m_ntt_mod_r2));
        check(m_ntt_mod_valuation == ref_valuation(record.q), $sformatf(
              "pushed valuation of %0d: %0d", record.q, m_ntt_mod_valuation));
        pushed = 1;
        pushes++;
      end

      // completion
      if (m_mod_done) begin
        record_t record;
        bit legal;
        check(sent.size() > 0, "done with no record outstanding");
        record = sent.pop_front();
        legal = ref_legal(record.q, record.root, record.root_inv) &&
            int'(record.index) < NUM_MODULI;
        check(m_mod_status == (legal ? `DBF_ST_OK : `DBF_ST_ILLEGAL_FIELD), $sformatf(
              "status %h for q %0d root %0d root_inv %0d",
              m_mod_status,
              record.q,
              record.root,
              record.root_inv
              ));
        check(pushed == legal, "done before the push or push of a failed record");
        if (legal) begin
          model[record.index].loaded = 1;
          model[record.index].q = record.q;
          model[record.index].q_inv_neg = ref_q_inv_neg(record.q);
          model[record.index].r2 = ref_r2(record.q);
          model[record.index].mu = ref_mu(record.q);
          model[record.index].valuation = ref_valuation(record.q);
          loads_ok++;
        end else begin
          loads_bad++;
        end
        pushed = 0;
      end

      // record accepted in this cycle
      if (s_mod_valid && s_mod_ready) begin
        record_t record;
        record.index = s_mod_index;
        record.q = s_mod_q;
        record.root = s_mod_root;
        record.root_inv = s_mod_root_inv;
        check(sent.size() == 0, "second record accepted before the first finished");
        sent.push_back(record);
      end

      // decode view of the table
      for (int i = 0; i < NUM_MODULI; i++) begin
        check(mod_loaded[i] == model[i].loaded, $sformatf("mod_loaded[%0d]", i));
        if (model[i].loaded) begin
          check(mod_valuation[i*5+:5] == model[i].valuation, $sformatf("mod_valuation[%0d]", i));
        end
      end

      // expectations for the lookups of this cycle
      for (int p = 0; p < LOOKUPS; p++) begin
        lookup_sent[p] = lookup_index[p*MOD_W+:MOD_W];
        lookup_expected[p] = model[lookup_sent[p]];
      end
      lookup_armed = 1;
    end
  end

  // lookups and NTT backpressure, with long stalls now and then
  always @(negedge clk) begin
    if (!rst) begin
      // ports hold their index half of the time, as a unit working on one limb does
      for (int p = 0; p < LOOKUPS; p++) begin
        if ($urandom_range(0, 1) == 0) begin
          lookup_index[p*MOD_W+:MOD_W] = MOD_W'($urandom_range(0, INDEX_RANGE - 1));
        end
      end
      if ($urandom_range(0, 200) == 0) ntt_hold_long = !ntt_hold_long;
      m_ntt_mod_ready = ntt_hold_long ? 1'b0 : 1'($urandom_range(0, 1));
    end
  end

  // record driver
  task automatic send(record_t record);
    repeat ($urandom_range(0, 4)) @(negedge clk);
    s_mod_valid = 1'b1;
    s_mod_index = record.index;
    s_mod_q = record.q;
    s_mod_root = record.root;
    s_mod_root_inv = record.root_inv;
    do @(posedge clk); while (!s_mod_ready);
    @(negedge clk);
    s_mod_valid = 1'b0;
    s_mod_q = 32'($urandom());
    s_mod_root = 32'($urandom());
    s_mod_root_inv = 32'($urandom());
  endtask

  task automatic wait_idle();
    int guard = 0;
    while (sent.size() != 0 || s_mod_valid) begin
      @(negedge clk);
      guard++;
      if (guard > 20000) $fatal(1, "load did not finish");
    end
  endtask

  task automatic send_all();
    while (to_send.size() > 0) begin
      send(to_send.pop_front());
      wait_idle();
    end
  endtask

  function automatic longint unsigned random_ntt_prime();
    longint unsigned q;
    int k;
    do begin
      k = $urandom_range(12, 24);
      q = (longint'($urandom_range(1, (1 << (31 - k)) - 1)) << k) + 1;
    end while (!(q > 64'h1_0000 && q < 64'h8000_0000 && is_prime(
        q
    )));
    return q;
  endfunction

  function automatic longint unsigned random_prime();
    longint unsigned q;
    do begin
      q = longint'($urandom_range(32'h0001_0001, 32'h7fff_ffff)) | 1;
    end while (!is_prime(
        q
    ));
    return q;
  endfunction

  function automatic longint unsigned random_odd();
    return longint'($urandom_range(32'h0001_0001, 32'h7fff_ffff)) | 1;
  endfunction

  task automatic reset_cycles(bit retained, int cycles);
    @(negedge clk);
    rst = 1'b1;
    retained_rst = retained;
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
    retained_rst = 1'b0;
  endtask

  // a compute reset whose first edge meets the state that power left behind
  task automatic power_up_reset(int index);
    @(negedge clk);
    rst = 1'b1;
    retained_rst = 1'b0;
    dut.state_reg = 3'd4;
    dut.index_reg = MOD_W'(index);
    dut.q_reg = $urandom();
    dut.root_reg = $urandom();
    dut.root_inv_reg = $urandom();
    dut.ntt_valid_reg = 1'($urandom());
    repeat (16) @(negedge clk);
    rst = 1'b0;
  endtask

  // every index read back through every lookup port
  task automatic sweep_lookups();
    repeat (4 * NUM_MODULI) @(negedge clk);
  endtask

  record_t record;
  int saved_checks;

  initial begin
    void'($urandom(SEED));
    rst = 1'b1;
    retained_rst = 1'b1;
    s_mod_valid = 1'b0;
    s_mod_index = '0;
    s_mod_q = '0;
    s_mod_root = '0;
    s_mod_root_inv = '0;
    m_ntt_mod_ready = 1'b0;
    lookup_index = '0;
    ntt_hold_long = 0;
    clear_model();
    repeat (5) @(negedge clk);

    // a record offered in the first cycle after reset
    rst = 1'b0;
    retained_rst = 1'b0;
    s_mod_valid = 1'b1;
    record = make_record(3, 786433);
    s_mod_index = record.index;
    s_mod_q = record.q;
    s_mod_root = record.root;
    s_mod_root_inv = record.root_inv;
    @(posedge clk);
    check(s_mod_ready, "record accepted in the first cycle after reset");
    @(negedge clk);
    s_mod_valid = 1'b0;
    wait_idle();
    check(model[3].loaded, "first record loaded");

    // corner moduli
    to_send.push_back(make_record(0, 786433));
    to_send.push_back(make_record(1, 1179649));
    to_send.push_back(make_record(2, 65537));
    to_send.push_back(make_record(4, 64'h7fff_ffff));
    to_send.push_back(make_record(5, 64'h1_0001));
    to_send.push_back(make_record(6, 64'h7fff_fffd));
    send_all();
    check(model[2].valuation == 5'd16, "valuation of 65537 is 16");
    check(model[0].valuation == 5'd18, "valuation of 786433 is 18");
    check(model[1].valuation == 5'd17, "valuation of 1179649 is 17");
    check(model[4].valuation == 5'd1, "valuation of 2^31 - 1 is 1");

    // bad records leave the entry as it was
    record   = make_record(0, 786433);
    record.q = 32'd786434;
    to_send.push_back(record);
    to_send.push_back(make_record(1, 65535));
    to_send.push_back(make_record(2, 32'h0000_ffff));
    to_send.push_back(make_record(4, 1));
    record = make_record(5, 64'h8000_0001);
    to_send.push_back(record);
    record.q = 32'hffff_ffff;
    to_send.push_back(record);
    record = make_record(6, 786433);
    record.root = 32'd786433;
    to_send.push_back(record);
    record = make_record(6, 786433);
    record.root_inv = 32'd786433;
    to_send.push_back(record);
    record = make_record(6, 786433);
    record.root = 32'hffff_ffff;
    to_send.push_back(record);
    record   = make_record(6, 786433);
    record.q = 32'h0001_0000;
    to_send.push_back(record);
    send_all();
    check(loads_bad == 10, "ten bad records rejected");
    sweep_lookups();

    // random NTT primes, primes and odd moduli over every index
    for (int i = 0; i < NUM_MODULI; i++) to_send.push_back(make_record(i, random_ntt_prime()));
    for (int i = 0; i < 40; i++) begin
      to_send.push_back(make_record($urandom_range(0, NUM_MODULI - 1), random_prime()));
    end
    for (int i = 0; i < 40; i++) begin
      to_send.push_back(make_record($urandom_range(0, NUM_MODULI - 1), random_odd()));
    end
    for (int i = 0; i < 20; i++) begin
      record = make_record($urandom_range(0, NUM_MODULI - 1), random_odd());
      case ($urandom_range(
          0, 3
      ))
        0: record.q = record.q & ~32'd1;
        1: record.root = record.q + $urandom_range(0, 1000);
        2: record.root_inv = record.q + $urandom_range(0, 1000);
        default: record.q = 32'($urandom_range(0, 32'hffff)) | 32'h8000_0000;
      endcase
      to_send.push_back(record);
    end
    // indices beyond a smaller table
    if (NUM_MODULI < INDEX_RANGE) begin
      for (int i = 0; i < 8; i++) begin
        to_send.push_back(make_record($urandom_range(NUM_MODULI, INDEX_RANGE - 1), 786433));
      end
      to_send.push_back(make_record(INDEX_RANGE - 1, 65537));
    end
    send_all();
    sweep_lookups();

    // compute reset in mid-load keeps the table
    record = make_record(7, random_ntt_prime());
    fork
      send(record);
    join
    repeat (20) @(negedge clk);
    check(sent.size() == 1, "load in flight before the compute reset");
    reset_cycles(0, 3);
    check(model[7].loaded, "entry 7 kept through the compute reset");
    // a record offered in the first cycle after the compute reset
    record = make_record(8, 1179649);
    s_mod_valid = 1'b1;
    s_mod_index = record.index;
    s_mod_q = record.q;
    s_mod_root = record.root;
    s_mod_root_inv = record.root_inv;
    @(posedge clk);
    check(s_mod_ready, "record accepted in the first cycle after the compute reset");
    @(negedge clk);
    s_mod_valid = 1'b0;
    wait_idle();
    sweep_lookups();

    // retained reset unloads every entry
    reset_cycles(1, 2);
    repeat (2) @(negedge clk);
    check(mod_loaded == '0, "table unloaded by the retained reset");
    sweep_lookups();
    to_send.push_back(make_record(9, 65537));
    send_all();
    sweep_lookups();

    // Power-up resets. The load sequence comes back in its store state with
    // any index and data, once at a loaded entry and once at one never loaded,
    // and the table must not change.
    to_send.push_back(make_record(3, random_ntt_prime()));
    send_all();
    sweep_lookups();
    power_up_reset(3);
    check(model[3].loaded && !model[10].loaded, "entries before the second power-up");
    sweep_lookups();
    power_up_reset(10);
    sweep_lookups();
    check(mod_loaded[3] && !mod_loaded[10], "power-up resets leave the table as it was");

    check(pushes == loads_ok, "one push per good load");
    if (checks == 0) $fatal(1, "no checks ran");
    $display("PASS tb_dbf_tcu: %0d checks, %0d loads, %0d rejected", checks, loads_ok, loads_bad);
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "timeout");
  end

endmodule
