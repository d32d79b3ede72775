  // per-cluster test state
  int unsigned group_q[NUM_CLUSTERS][64];

  function automatic int root_log2();
    return LOGN_MAX + 1;
  endfunction

  function automatic int buffers_of(int logn);
    return 1 << (logn - LOGN_MIN);
  endfunction

  // loads count random moduli from index first, waits and checks them
  task automatic load_moduli(int c, int ring, int first, int count, int min_log2 = 0);
    if (min_log2 == 0) min_log2 = root_log2();
    for (int i = 0; i < count; i++) begin
      modulus_t m = make_modulus(random_prime(min_log2), root_log2());
      host[c].load_modulus(ring, first + i, m);
      group_q[c][first+i] = m.q;
    end
    // other rings may overtake the MODLOADs, so they finish before any user is written
    host[c].wait_quiet();
    host[c].replay();
  endtask

  task automatic load_given_modulus(int c, int ring, int index, int unsigned q);
    modulus_t m = make_modulus(q, root_log2());
    host[c].load_modulus(ring, index, m);
    group_q[c][index] = q;
    host[c].wait_quiet();
    host[c].replay();
  endtask

  // a limb of random words below q copied into the scratchpad
  task automatic load_random(int c, int ring, int buffer, int logn, int modulus, bit ring_doorbell = 1);
    int unsigned words[];
    longint unsigned addr = host[c].random_limb(logn, group_q[c][modulus], words);
    host[c].post(ring, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(buffer), .addr(addr)));
    if (ring_doorbell) host[c].doorbell(ring);
  endtask

  task automatic store_limb(int c, int ring, int buffer, int logn, output longint unsigned addr);
    addr = alloc(c, 64'd4 << logn, 1024);
    host[c].submit(ring, make_instr(`DBF_OP_STORE, .logn(logn), .src0(buffer), .addr(addr)));
  endtask

  // drain, replay against the model, compare the named buffers and the memory image
  task automatic finish_phase(int c, int buffers[$], int logns[$], string what, bit use_irq = 0);
    host[c].wait_quiet(.use_irq(use_irq));
    host[c].replay();
    foreach (buffers[i])
      host[c].compare_buffer(buffers[i], logns[i], $sformatf("%s buffer %0d", what, buffers[i]));
    host[c].compare_memory(what);
  endtask

  task automatic expect_all_ok(int c, int ring_mask = 4'hf);
    bit [31:0] value;
    for (int r = 0; r < 4; r++) begin
      if (!ring_mask[r]) continue;
      host[c].read_reg(host[c].ring_reg(r, `DBF_RR_STATUS), value);
      check(value[0] == 0, $sformatf("cluster %0d ring %0d not halted (status 0x%08x)", c, r, value));
    end
  endtask

  // smoke: one limb product through both transforms at the largest size
  task automatic test_smoke(int c);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    longint unsigned addr;
    bit [31:0] value;
    host[c].setup();
    load_moduli(c, 0, 0, 1);
    load_random(c, 0, 0, logn, 0);
    load_random(c, 0, span, logn, 0);
    host[c].submit(0, make_instr(`DBF_OP_NTT, .logn(logn), .modulus(0), .src0(0), .dst0(2 * span)));
    host[c].submit(0, make_instr(`DBF_OP_NTT, .logn(logn), .modulus(0), .src0(span), .dst0(3 * span)));
    host[c].submit(0, make_instr(`DBF_OP_MUL, .logn(logn), .modulus(0), .src0(2 * span), .src1(3 * span),
                                 .dst0(4 * span)));
    host[c].submit(0, make_instr(`DBF_OP_INTT, .logn(logn), .modulus(0), .src0(4 * span), .dst0(5 * span)));
    store_limb(c, 0, 5 * span, logn, addr);
    finish_phase(c, '{2 * span, 3 * span, 4 * span, 5 * span}, '{logn, logn, logn, logn}, "smoke", 1);
    check(host[c].records_total == 8, $sformatf("cluster %0d smoke wrote 8 records (%0d)", c, host[c].records_total));
    host[c].read_reg(`DBF_R_CPL_TAIL, value);
    check(value[15:0] == 16'(host[c].cpl_head), $sformatf("cluster %0d CPL_TAIL %0d follows the records", c, value));
    host[c].read_reg(`DBF_R_IRQ_STATUS, value);
    expect_all_ok(c);
  endtask

  // every element-wise operation at every size
  task automatic test_ewise(int c);
    bit [7:0] ops[] = '{`DBF_OP_ADD, `DBF_OP_SUB, `DBF_OP_MUL, `DBF_OP_MAC, `DBF_OP_SMUL, `DBF_OP_RESCALE,
                        `DBF_OP_KSIP, `DBF_OP_KSIP};
    host[c].setup();
    load_moduli(c, 0, 0, 4);
    for (int logn = LOGN_MIN; logn <= LOGN_MAX; logn++) begin
      int span = buffers_of(logn);
      int checked[$];
      int sizes[$];
      int ring = logn % 4;
      int modulus = logn % 3;
      for (int s = 0; s < 3; s++) load_random(c, ring, s * span, logn, modulus, 0);
      load_random(c, ring, 3 * span, logn, 3, 0);
      host[c].doorbell(ring);
      foreach (ops[k]) begin
        int dst = (4 + (k < 6 ? k : 6)) * span;
        instr_t instr;
        case (ops[k])
          `DBF_OP_SMUL:
          instr = make_instr(ops[k], .logn(logn), .modulus(modulus), .src0(0), .dst0(dst),
                             .imm($urandom() % group_q[c][modulus]));
          `DBF_OP_RESCALE:
          instr = make_instr(ops[k], .logn(logn), .modulus(modulus), .src0(0), .src1(3 * span), .dst0(dst),
                             .imm(1 + $urandom() % (group_q[c][modulus] - 1)), .aux(3));
          // the second KSIP accumulates onto the first one's outputs
          `DBF_OP_KSIP:
          instr = make_instr(ops[k], .logn(logn), .modulus(modulus), .src0(0), .src1(span), .src2(2 * span),
                             .dst0(dst), .dst1(dst + span), .acc(k == ops.size() - 1));
          default:
          instr = make_instr(ops[k], .logn(logn), .modulus(modulus), .src0(0), .src1(span), .src2(2 * span),
                             .dst0(dst));
        endcase
        host[c].submit(ring, instr);
        checked.push_back(instr[`DBF_F_DST0]);
        sizes.push_back(logn);
        if (ops[k] == `DBF_OP_KSIP) begin
          checked.push_back(instr[`DBF_F_DST1]);
          sizes.push_back(logn);
        end
      end
      finish_phase(c, checked, sizes, $sformatf("ewise 2^%0d", logn));
    end
    expect_all_ok(c);
  endtask

  // forward and inverse transforms, in place and out of place, at every size
  task automatic test_ntt(int c);
    host[c].setup();
    load_moduli(c, 0, 0, 3);
    for (int logn = LOGN_MIN; logn <= LOGN_MAX; logn++) begin
      int span = buffers_of(logn);
      int checked[$];
      int sizes[$];
      for (int modulus = 0; modulus < 3; modulus++) begin
        int base = modulus * 4 * span;
        int ring = (logn + modulus) % 4;
        load_random(c, ring, base, logn, modulus, 0);
        load_random(c, ring, base + span, logn, modulus, 0);
        host[c].post(ring, make_instr(`DBF_OP_NTT, .logn(logn), .modulus(modulus), .src0(base),
                                      .dst0(base + 2 * span)));
        host[c].post(ring, make_instr(`DBF_OP_INTT, .logn(logn), .modulus(modulus), .src0(base + span),
                                      .dst0(base + 3 * span)));
        host[c].post(ring, make_instr(`DBF_OP_NTT, .logn(logn), .modulus(modulus), .src0(base + span),
                                      .dst0(base + span)));
        host[c].post(ring, make_instr(`DBF_OP_INTT, .logn(logn), .modulus(modulus), .src0(base + 2 * span),
                                      .dst0(base + 2 * span)));
        host[c].doorbell(ring);
        for (int k = 1; k < 4; k++) begin
          checked.push_back(base + k * span);
          sizes.push_back(logn);
        end
        checked.push_back(base);
        sizes.push_back(logn);
      end
      finish_phase(c, checked, sizes, $sformatf("ntt 2^%0d", logn));
    end
    expect_all_ok(c);
  endtask

  // chained pairs in both directions, in place, across a fetch burst and a late consumer
  task automatic test_chain(int c);
    int logn = LOGN_MAX - (c % 2);
    int span = buffers_of(logn);
    int checked[$];
    int sizes[$];
    bit [31:0] value;
    host[c].setup(.ring_size_log2(5));
    load_moduli(c, 0, 0, 2);
    for (int s = 0; s < 4; s++) load_random(c, 0, s * span, logn, 0);
    host[c].wait_quiet();

    // NTT into MUL, replacing SRC0 and then SRC1
    host[c].post(1, make_instr(`DBF_OP_NTT, .logn(logn), .src0(0), .dst0(0), .chain(1)));
    host[c].post(1, make_instr(`DBF_OP_MUL, .logn(logn), .src0(0), .src1(span), .dst0(4 * span), .csel(0)));
    host[c].post(1, make_instr(`DBF_OP_INTT, .logn(logn), .src0(span), .dst0(0), .chain(1)));
    host[c].post(1, make_instr(`DBF_OP_ADD, .logn(logn), .src0(2 * span), .src1(0), .dst0(5 * span), .csel(1)));
    host[c].doorbell(1);

    // element-wise into a transform, in place: x = INTT(c x)
    host[c].post(2, make_instr(`DBF_OP_SMUL, .logn(logn), .src0(3 * span), .dst0(0), .imm(3), .chain(1)));
    host[c].post(2, make_instr(`DBF_OP_INTT, .logn(logn), .src0(0), .dst0(3 * span)));
    host[c].post(2, make_instr(`DBF_OP_MAC, .logn(logn), .src0(span), .src1(2 * span), .src2(span), .dst0(0),
                               .chain(1)));
    host[c].post(2, make_instr(`DBF_OP_NTT, .logn(logn), .src0(0), .dst0(6 * span)));
    host[c].doorbell(2);
    finish_phase(c, '{3 * span, 4 * span, 5 * span, 6 * span}, '{logn, logn, logn, logn}, "chain basic");

    // a pair whose producer ends a fetch burst of 16
    for (int i = 0; i < 15; i++)
      host[c].post(3, make_instr(`DBF_OP_ADD, .logn(logn), .src0(0), .src1(span), .dst0(7 * span + (i % 2) * span)));
    host[c].post(3, make_instr(`DBF_OP_NTT, .logn(logn), .src0(2 * span), .dst0(0), .chain(1)));
    host[c].post(3, make_instr(`DBF_OP_SUB, .logn(logn), .src0(0), .src1(span), .dst0(9 * span), .csel(0)));
    host[c].doorbell(3);

    // a producer before TAIL waits for its consumer
    host[c].submit(0, make_instr(`DBF_OP_SUB, .logn(logn), .src0(span), .src1(2 * span), .dst0(0), .chain(1)));
    repeat (2000) @(posedge clk);
    host[c].read_reg(`DBF_R_STATUS, value);
    host[c].submit(0, make_instr(`DBF_OP_NTT, .logn(logn), .src0(0), .dst0(10 * span)));
    finish_phase(c, '{7 * span, 8 * span, 9 * span, 10 * span}, '{logn, logn, logn, logn}, "chain split");

    // an illegal pair halts its ring with CHAIN and CHAIN_PARTNER
    host[c].submit(1, make_instr(`DBF_OP_NTT, .logn(logn), .src0(0), .dst0(11 * span), .chain(1)));
    host[c].submit(1, make_instr(`DBF_OP_NTT, .logn(logn), .src0(0), .dst0(12 * span)));
    host[c].submit(1, make_instr(`DBF_OP_ADD, .logn(logn), .src0(0), .src1(span), .dst0(13 * span)));
    host[c].wait_quiet();
    host[c].replay();
    host[c].read_reg(host[c].ring_reg(1, `DBF_RR_STATUS), value);
    check(value[0] == 1 && (value[15:8] == `DBF_ST_CHAIN || value[15:8] == `DBF_ST_CHAIN_PARTNER),
          $sformatf("cluster %0d illegal pair halts ring 1 with CHAIN or CHAIN_PARTNER (0x%08x)", c, value));
    host[c].resume(1, (host[c].ring_tail[1] - 1) & 31);
    finish_phase(c, '{13 * span}, '{logn}, "chain resume");
  endtask

  // back-to-back pairs behind a busy consumer, more of them than a route queue holds
  task automatic test_chain_backlog(int c);
    int logn = LOGN_MIN + 1;
    int span = buffers_of(logn);
    int wide = buffers_of(LOGN_MAX);
    int pairs = 12;
    int first = 5 * wide;
    int checked[$];
    int sizes[$];
    longint unsigned full_before;
    host[c].setup(.ring_size_log2(6));
    load_moduli(c, 0, 0, 1);
    for (int s = 0; s < 3; s++) load_random(c, 0, s * wide, LOGN_MAX, 0, 0);
    load_random(c, 0, first, logn, 0, 0);
    load_random(c, 0, first + span, logn, 0);
    host[c].wait_quiet();
    host[c].replay();
    full_before = route_full_cycles[c];

    // NTT into MUL while the element-wise unit finishes a long inner product
    host[c].post(1, make_instr(`DBF_OP_KSIP, .logn(LOGN_MAX), .src0(0), .src1(wide), .src2(2 * wide),
                               .dst0(3 * wide), .dst1(4 * wide)));
    checked = '{3 * wide, 4 * wide};
    sizes = '{LOGN_MAX, LOGN_MAX};
    for (int k = 0; k < pairs; k++) begin
      int dst = first + (2 + k) * span;
      host[c].post(1, make_instr(`DBF_OP_NTT, .logn(logn), .src0(first), .dst0(first), .chain(1)));
      host[c].post(1, make_instr(`DBF_OP_MUL, .logn(logn), .src0(first), .src1(first + span), .dst0(dst),
                                 .csel(0)));
      checked.push_back(dst);
      sizes.push_back(logn);
    end
    host[c].doorbell(1);
    finish_phase(c, checked, sizes, "chain backlog into the element-wise unit");

    // element-wise into INTT while the NTT works through full-size transforms
    checked.delete();
    sizes.delete();
    host[c].post(2, make_instr(`DBF_OP_NTT, .logn(LOGN_MAX), .src0(0), .dst0(0)));
    for (int k = 0; k < pairs; k++) begin
      int dst = first + (2 + pairs + k) * span;
      host[c].post(2, make_instr(`DBF_OP_SMUL, .logn(logn), .src0(first + span), .dst0(dst), .imm(k + 2),
                                 .chain(1)));
      host[c].post(2, make_instr(`DBF_OP_INTT, .logn(logn), .src0(dst), .dst0(dst)));
      checked.push_back(dst);
      sizes.push_back(logn);
    end
    host[c].doorbell(2);
    checked.push_back(0);
    sizes.push_back(LOGN_MAX);
    finish_phase(c, checked, sizes, "chain backlog into the NTT");

    check(route_full_cycles[c] > full_before,
          $sformatf("cluster %0d filled a route queue (%0d cycles full)", c, route_full_cycles[c] - full_before));
    expect_all_ok(c);
  endtask

  // random streams over limb slots that keep one size and modulus each
  task automatic test_random(int c, int count);
    int slots = host[c].num_buffers() / buffers_of(LOGN_MAX);
    int slot_logn[];
    int slot_mod[];
    int slot_written[];
    int checked[$];
    int sizes[$];
    int moduli = 2;
    longint unsigned images[int][$];
    bit [7:0] ops[] = '{`DBF_OP_ADD, `DBF_OP_SUB, `DBF_OP_MUL, `DBF_OP_MAC, `DBF_OP_SMUL, `DBF_OP_KSIP,
                        `DBF_OP_NTT, `DBF_OP_INTT, `DBF_OP_LOAD, `DBF_OP_LOAD, `DBF_OP_STORE};
    hbm_read_ready_pct = 50;
    hbm_write_ready_pct = 50;
    hbm_valid_pct = 60;
    host[c].setup(.ring_size_log2(6));
    load_moduli(c, 0, 0, moduli);
    if (slots > 24) slots = 24;
    slot_logn = new[slots];
    slot_mod = new[slots];
    slot_written = new[slots];
    foreach (slot_logn[s]) begin
      slot_logn[s] = LOGN_MIN + (s % 4);
      slot_mod[s] = (s / 4) % moduli;
      slot_written[s] = 0;
    end

    // memory images, one group per size and modulus
    for (int g = 0; g < 4 * moduli; g++) begin
      for (int k = 0; k < 2; k++) begin
        int unsigned words[];
        images[g].push_back(host[c].random_limb(LOGN_MIN + g % 4, group_q[c][g/4], words));
      end
    end
    foreach (slot_logn[s]) begin
      host[c].post(s % 4, make_instr(`DBF_OP_LOAD, .logn(slot_logn[s]), .dst0(s * buffers_of(LOGN_MAX)),
                                     .addr(images[slot_mod[s]*4+slot_logn[s]-LOGN_MIN][0])));
      slot_written[s] = 1;
    end
    for (int r = 0; r < 4; r++) host[c].doorbell(r);

    for (int i = 0; i < count; i++) begin
      int ring = $urandom() % 4;
      int group = $urandom() % 4;
      int picks[$];
      int dst;
      int a;
      int b;
      int d;
      int e;
      int logn;
      int modulus;
      bit [7:0] opcode = ops[$urandom()%ops.size()];
      group = group + 4 * ($urandom() % moduli);
      foreach (slot_logn[s]) if (slot_logn[s] == LOGN_MIN + group % 4 && slot_mod[s] == group / 4) picks.push_back(s);
      if (picks.size() < 2) continue;
      logn = LOGN_MIN + group % 4;
      modulus = group / 4;
      a = picks[$urandom()%picks.size()] * buffers_of(LOGN_MAX);
      b = picks[$urandom()%picks.size()] * buffers_of(LOGN_MAX);
      d = picks[$urandom()%picks.size()] * buffers_of(LOGN_MAX);
      do e = picks[$urandom()%picks.size()] * buffers_of(LOGN_MAX); while (e == d);
      case (opcode)
        `DBF_OP_LOAD:
        host[c].post(ring, make_instr(opcode, .logn(logn), .dst0(d), .addr(images[group][$urandom()%2])));
        `DBF_OP_STORE: begin
          longint unsigned addr = alloc(c, 64'd4 << logn, 1024);
          host[c].post(ring, make_instr(opcode, .logn(logn), .src0(a), .addr(addr)));
        end
        `DBF_OP_SMUL:
        host[c].post(ring, make_instr(opcode, .logn(logn), .modulus(modulus), .src0(a), .dst0(d),
                                      .imm($urandom() % group_q[c][modulus])));
        `DBF_OP_KSIP:
        host[c].post(ring, make_instr(opcode, .logn(logn), .modulus(modulus), .src0(a), .src1(b), .src2(a),
                                      .dst0(d), .dst1(e), .acc($urandom() % 2)));
        default:
        host[c].post(ring, make_instr(opcode, .logn(logn), .modulus(modulus), .src0(a), .src1(b), .src2(d),
                                      .dst0(d)));
      endcase
      if ($urandom() % 4 == 0) host[c].doorbell(ring);
      if (i % 64 == 63) host[c].collect();
    end
    for (int r = 0; r < 4; r++) host[c].doorbell(r);
    foreach (slot_logn[s]) begin
      checked.push_back(s * buffers_of(LOGN_MAX));
      sizes.push_back(slot_logn[s]);
    end
    finish_phase(c, checked, sizes, "random");
    expect_all_ok(c);
  endtask

  // one failing instruction on a ring, checked against the model, then resumed after it;
  // an expected code of 0xff leaves the code to the model
  task automatic expect_failure(int c, int ring, instr_t instr, bit [7:0] expected, string what);
    bit [31:0] value;
    bit [7:0] seen;
    int index = host[c].ring_tail[ring];
    host[c].submit(ring, instr);
    host[c].wait_quiet();
    seen = 8'(host[c].last_status(ring));
    host[c].replay();
    check(is_failure(seen) && (expected == 8'hff || seen == expected),
          $sformatf("cluster %0d %s fails with 0x%02x (expected 0x%02x)", c, what, seen, expected));
    host[c].read_reg(host[c].ring_reg(ring, `DBF_RR_STATUS), value);
    check(value[0] == 1 && value[15:8] == seen && value[31:16] == 16'(index),
          $sformatf("cluster %0d %s halts ring %0d with 0x%02x at %0d (RING_STATUS 0x%08x)", c, what, ring,
                    seen, index, value));
    host[c].read_reg(`DBF_R_IRQ_STATUS, value);
    check(value[1] == 1, $sformatf("cluster %0d %s raises IRQ_STATUS.ERROR", c, what));
    host[c].write_reg(`DBF_R_IRQ_STATUS, 32'h2);
    host[c].resume(ring, (index + 1) & ((1 << host[c].ring_log2[ring]) - 1));
  endtask

  // an illegal pair: both halves fail, one with CHAIN and the other with CHAIN_PARTNER
  task automatic expect_pair_failure(int c, int ring, instr_t producer, instr_t consumer, string what);
    bit [31:0] value;
    bit [7:0] first;
    bit [7:0] second;
    int index = host[c].ring_tail[ring];
    host[c].post(ring, producer);
    host[c].submit(ring, consumer);
    host[c].wait_quiet();
    foreach (host[c].results[i]) begin
      if (host[c].results[i].ring != ring) continue;
      if (int'(host[c].results[i].record[`DBF_C_INDEX]) == index) first = rec_status(host[c].results[i].record);
      else second = rec_status(host[c].results[i].record);
    end
    host[c].replay();
    check((first == `DBF_ST_CHAIN && second == `DBF_ST_CHAIN_PARTNER) ||
          (first == `DBF_ST_CHAIN_PARTNER && second == `DBF_ST_CHAIN),
          $sformatf("cluster %0d %s fails as CHAIN and CHAIN_PARTNER (0x%02x, 0x%02x)", c, what, first, second));
    host[c].read_reg(host[c].ring_reg(ring, `DBF_RR_STATUS), value);
    check(value[0] == 1, $sformatf("cluster %0d %s halts ring %0d", c, what, ring));
    host[c].write_reg(`DBF_R_IRQ_STATUS, 32'h2);
    host[c].resume(ring, (index + 2) & ((1 << host[c].ring_log2[ring]) - 1));
  endtask

  // every decode error code
  task automatic test_decode_errors(int c);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    int last_buffer = host[c].num_buffers() - span;
    instr_t instr;
    modulus_t bad;
    int unsigned shallow_q;
    host[c].setup();
    load_moduli(c, 0, 0, 2);
    load_random(c, 0, 0, logn, 0);
    load_random(c, 0, span, logn, 0);
    host[c].wait_quiet();
    host[c].replay();

    expect_failure(c, 1, make_instr(8'h00), `DBF_ST_ILLEGAL_OPCODE, "opcode 0x00");
    expect_failure(c, 1, make_instr(8'h7f), `DBF_ST_ILLEGAL_OPCODE, "opcode 0x7f");
    instr = make_instr(`DBF_OP_ADD, .logn(logn), .src0(0), .src1(span), .dst0(2 * span));
    instr[14] = 1'b1;
    expect_failure(c, 1, instr, `DBF_ST_ILLEGAL_FIELD, "reserved bit 14");
    instr = make_instr(`DBF_OP_ADD, .logn(logn), .src0(0), .src1(span), .dst0(2 * span));
    instr[38] = 1'b1;
    expect_failure(c, 1, instr, `DBF_ST_ILLEGAL_FIELD, "reserved bit 38");
    expect_failure(c, 1, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(0), .addr(alloc(c, 4096) + 512)),
                   `DBF_ST_ILLEGAL_FIELD, "misaligned LOAD");
    expect_failure(c, 1, make_instr(`DBF_OP_MODLOAD, .modulus(63), .addr(alloc(c, 64, 64) + 32)),
                   `DBF_ST_ILLEGAL_FIELD, "misaligned MODLOAD");
    bad.q = 32'd65536;
    bad.root = 0;
    bad.root_inv = 0;
    expect_failure(c, 1, make_instr(`DBF_OP_MODLOAD, .modulus(5), .addr(host[c].modulus_record(bad))),
                   `DBF_ST_ILLEGAL_FIELD, "even modulus");
    expect_failure(c, 1, make_instr(`DBF_OP_SMUL, .logn(logn), .src0(0), .dst0(2 * span), .imm(group_q[c][0])),
                   `DBF_ST_ILLEGAL_FIELD, "SMUL immediate equal to q");
    expect_failure(c, 1, make_instr(`DBF_OP_ADD, .logn(logn), .src0(last_buffer + 1), .src1(span), .dst0(2 * span)),
                   `DBF_ST_BUFFER_RANGE, "source past the row space");
    expect_failure(c, 1, make_instr(`DBF_OP_NTT, .logn(logn), .src0(0), .dst0(last_buffer + span)),
                   `DBF_ST_BUFFER_RANGE, "destination past the row space");
    expect_failure(c, 1, make_instr(`DBF_OP_NTT, .logn(LOGN_MAX + 1), .src0(0), .dst0(2 * span)),
                   `DBF_ST_LOGN_RANGE, "log2 N above the range");
    expect_failure(c, 1, make_instr(`DBF_OP_ADD, .logn(LOGN_MIN - 1), .src0(0), .src1(span), .dst0(2 * span)),
                   `DBF_ST_LOGN_RANGE, "log2 N below the range");
    expect_failure(c, 1, make_instr(`DBF_OP_MUL, .logn(logn), .modulus(9), .src0(0), .src1(span), .dst0(2 * span)),
                   `DBF_ST_MOD_NOT_LOADED, "modulus not loaded");
    expect_failure(c, 1, make_instr(`DBF_OP_RESCALE, .logn(logn), .src0(0), .src1(span), .dst0(2 * span), .imm(1),
                                    .aux(11)), `DBF_ST_MOD_NOT_LOADED, "RESCALE modulus not loaded");

    // a prime with 2N dividing q - 1 only up to the largest size less one
    do shallow_q = random_prime(LOGN_MAX); while (valuation(shallow_q) != LOGN_MAX);
    load_given_modulus(c, 0, 7, shallow_q);
    host[c].submit(0, make_instr(`DBF_OP_NTT, .logn(LOGN_MAX - 1), .modulus(7), .src0(0), .dst0(2 * span)));
    host[c].wait_quiet();
    host[c].replay();
    expect_failure(c, 1, make_instr(`DBF_OP_NTT, .logn(LOGN_MAX), .modulus(7), .src0(0), .dst0(2 * span)),
                   `DBF_ST_MOD_ROOT, "valuation one short");

    expect_failure(c, 1, make_instr(`DBF_OP_KSIP, .logn(logn), .src0(0), .src1(span), .src2(span), .dst0(2 * span),
                                    .dst1(2 * span)), `DBF_ST_OVERLAP, "KSIP destinations overlap");
    expect_failure(c, 1, make_instr(`DBF_OP_BCONV, .logn(logn), .src0(0), .dst0(4 * span), .imm(32'h0001_0000)),
                   8'hff, "BCONV K of 0");
    expect_failure(c, 1, make_instr(`DBF_OP_MATMUL, .logn(logn), .src0(0), .dst0(4 * span), .imm(32'h0001_1201),
                                    .addr(64'hffff_ffff_ffff_ffff)), 8'hff, "MATMUL K of 4,609");
    expect_failure(c, 1, make_instr(`DBF_OP_MATMUL, .logn(logn), .src0(0), .dst0(4 * span),
                                    .imm(32'h0001_1200), .addr(64'hffff_ffff_ffff_ffff)),
                   8'hff, "MATMUL bound");
    expect_failure(c, 1, make_instr(`DBF_OP_P2LIFT, .logn(logn), .src0(0), .dst0(4 * span), .imm(32)),
                   8'hff, "beta of 32");
    expect_failure(c, 1, make_instr(`DBF_OP_AUTO, .logn(logn), .src0(0), .dst0(0), .imm(5)), 8'hff,
                   "AUTO in place");
    expect_pair_failure(c, 1, make_instr(`DBF_OP_NTT, .logn(logn), .src0(0), .dst0(4 * span), .chain(1)),
                        make_instr(`DBF_OP_NTT, .logn(logn), .src0(0), .dst0(5 * span)), "NTT chained into NTT");
    expect_pair_failure(c, 1, make_instr(`DBF_OP_NTT, .logn(logn), .src0(0), .dst0(4 * span), .chain(1)),
                        make_instr(`DBF_OP_ADD, .logn(logn - 1), .src0(0), .src1(span), .dst0(5 * span)),
                        "pair with unequal sizes");
    expect_failure(c, 1, make_instr(`DBF_OP_AUTO, .logn(logn), .src0(0), .dst0(4 * span), .imm(4)),
                   `DBF_ST_ILLEGAL_FIELD, "AUTO with even k");
    // a SEND that no RECV answers ends with XCH_TIMEOUT
    host[c].write_reg(`DBF_R_XCH_TIMEOUT, 64);
    dbf_model_xch_fail(host[c].model, 1, 7, `DBF_ST_XCH_TIMEOUT);
    expect_failure(c, 1, make_instr(`DBF_OP_SEND, .logn(logn), .src0(0), .aux(1), .imm(7)),
                   `DBF_ST_XCH_TIMEOUT, "SEND without a clear-to-send");
    host[c].write_reg(`DBF_R_XCH_TIMEOUT, 32'h0010_0000);
  endtask

  // SLVERR and DECERR under traffic, cancellation, poison and restart
  task automatic test_axi_errors(int c);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    int unsigned words[];
    longint unsigned bad_image;
    longint unsigned good_image;
    longint unsigned store_addr;
    bit [31:0] value;
    int fail_index;
    host[c].setup();
    load_moduli(c, 0, 0, 1);
    load_random(c, 0, 0, logn, 0);
    load_random(c, 0, span, logn, 0);
    host[c].wait_quiet();
    host[c].replay();

    // SLVERR on the last burst of a load
    bad_image = host[c].random_limb(logn, group_q[c][0], words);
    host[c].add_error_region(bad_image + (64'd4 << logn) - 1024, 1024, 2'b10);
    fail_index = host[c].ring_tail[1];
    host[c].post(1, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(2 * span), .addr(bad_image)));
    host[c].post(1, make_instr(`DBF_OP_MUL, .logn(logn), .src0(0), .src1(span), .dst0(3 * span)));
    host[c].post(1, make_instr(`DBF_OP_NTT, .logn(logn), .src0(2 * span), .dst0(4 * span)));
    host[c].post(1, make_instr(`DBF_OP_ADD, .logn(logn), .src0(0), .src1(span), .dst0(5 * span)));
    host[c].doorbell(1);
    host[c].submit(2, make_instr(`DBF_OP_SUB, .logn(logn), .src0(0), .src1(span), .dst0(6 * span)));
    host[c].wait_quiet();
    host[c].replay();
    host[c].read_reg(host[c].ring_reg(1, `DBF_RR_STATUS), value);
    check(value[0] && value[15:8] == `DBF_ST_AXI_SLVERR && value[31:16] == 16'(fail_index),
          $sformatf("cluster %0d SLVERR halts ring 1 at %0d (0x%08x)", c, fail_index, value));
    host[c].read_reg(host[c].ring_reg(2, `DBF_RR_STATUS), value);
    check(!value[0], $sformatf("cluster %0d ring 2 goes on", c));
    check(dbf_model_poisoned(host[c].model, 2 * span) != 0, "model poisons the failed load's buffer");

    // a reader of the poisoned buffer on another ring
    host[c].submit(3, make_instr(`DBF_OP_SMUL, .logn(logn), .src0(2 * span), .dst0(7 * span), .imm(5)));
    host[c].wait_quiet();
    host[c].replay();
    host[c].read_reg(host[c].ring_reg(3, `DBF_RR_STATUS), value);
    check(value[0] && value[15:8] == `DBF_ST_POISONED, $sformatf("cluster %0d poisoned read halts ring 3 (0x%08x)", c, value));

    // restart at the failed load with the error gone, then the poisoned reader
    host[c].clear_error_regions();
    host[c].resume(1, fail_index);
    host[c].wait_quiet();
    host[c].replay();
    host[c].resume(3, (host[c].ring_tail[3] - 1) & 255);
    finish_phase(c, '{2 * span, 3 * span, 4 * span, 5 * span, 6 * span, 7 * span},
                 '{logn, logn, logn, logn, logn, logn}, "after resume");

    // DECERR on a store, younger work on the same ring still runs
    store_addr = alloc(c, 64'd4 << logn, 1024);
    host[c].add_error_region(store_addr, 1024, 2'b11);
    fail_index = host[c].ring_tail[0];
    host[c].post(0, make_instr(`DBF_OP_STORE, .logn(logn), .src0(3 * span), .addr(store_addr)));
    host[c].post(0, make_instr(`DBF_OP_NTT, .logn(logn), .src0(4 * span), .dst0(8 * span)));
    host[c].post(0, make_instr(`DBF_OP_STORE, .logn(logn), .src0(4 * span), .addr(alloc(c, 64'd4 << logn, 1024))));
    host[c].doorbell(0);
    host[c].wait_quiet();
    host[c].replay();
    host[c].read_reg(host[c].ring_reg(0, `DBF_RR_STATUS), value);
    check(value[0] && value[15:8] == `DBF_ST_AXI_DECERR && value[31:16] == 16'(fail_index),
          $sformatf("cluster %0d DECERR halts ring 0 at %0d (0x%08x)", c, fail_index, value));
    host[c].clear_error_regions();
    host[c].resume(0, (fail_index + 1) & 255);
    host[c].wait_quiet();
    host[c].replay();

    // an error on the ring memory itself
    host[c].add_error_region(host[c].ring_base[2] + 32 * host[c].ring_tail[2], 32, 2'b10);
    fail_index = host[c].ring_tail[2];
    host[c].submit(2, make_instr(`DBF_OP_ADD, .logn(logn), .src0(0), .src1(span), .dst0(9 * span)));
    host[c].wait_quiet();
    host[c].read_reg(host[c].ring_reg(2, `DBF_RR_STATUS), value);
    check(value[0] && value[15:8] == `DBF_ST_FETCH_ERROR,
          $sformatf("cluster %0d fetch SLVERR halts ring 2 (0x%08x)", c, value));
    check(host[c].has_fetch_error(2, fail_index),
          $sformatf("cluster %0d writes one FETCH_ERROR record for ring 2 index %0d", c, fail_index));
    host[c].replay();
    host[c].clear_error_regions();
    host[c].resume(2, fail_index);
    finish_phase(c, '{8 * span, 9 * span}, '{logn, logn}, "after fetch error");
  endtask

  // the corner moduli at the largest size
  task automatic test_corner_moduli(int c);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    int unsigned corner[3] = '{786433, 1179649, 65537};
    if (LOGN_MAX != 16) $fatal(1, "the corner moduli need the full-size build");
    host[c].setup();
    foreach (corner[i]) load_given_modulus(c, 0, i, corner[i]);
    for (int i = 0; i < 2; i++) begin
      load_random(c, 0, 4 * i * span, logn, i);
      host[c].submit(1, make_instr(`DBF_OP_NTT, .logn(logn), .modulus(i), .src0(4 * i * span),
                                   .dst0((4 * i + 1) * span)));
      host[c].submit(1, make_instr(`DBF_OP_INTT, .logn(logn), .modulus(i), .src0((4 * i + 1) * span),
                                   .dst0((4 * i + 2) * span)));
    end
    load_random(c, 2, 8 * span, logn - 1, 2);
    host[c].submit(2, make_instr(`DBF_OP_NTT, .logn(logn - 1), .modulus(2), .src0(8 * span), .dst0(9 * span)));
    finish_phase(c, '{span, 2 * span, 5 * span, 6 * span, 9 * span}, '{logn, logn, logn, logn, logn - 1},
                 "corner moduli");
    expect_failure(c, 3, make_instr(`DBF_OP_NTT, .logn(logn), .modulus(2), .src0(8 * span), .dst0(10 * span)),
                   `DBF_ST_MOD_ROOT, "65537 at the largest size");
  endtask

  // store then overlapping load, in one ring and across rings
  task automatic test_memory_order(int c);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    longint unsigned shared_addr;
    host[c].setup();
    load_moduli(c, 0, 0, 1);
    load_random(c, 0, 0, logn, 0);
    load_random(c, 0, span, logn, 0);
    host[c].wait_quiet();
    host[c].replay();
    hbm_write_latency = 400;
    for (int k = 0; k < 4; k++) begin
      int unsigned words[];
      shared_addr = host[c].random_limb(logn, group_q[c][0], words);
      host[c].submit(0, make_instr(`DBF_OP_STORE, .logn(logn), .src0((k % 2) * span), .addr(shared_addr)));
      host[c].submit(k % 2 == 0 ? 0 : 1, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0((2 + k) * span),
                                                   .addr(shared_addr)));
      host[c].submit(2, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0((6 + k) * span), .addr(shared_addr)));
      host[c].submit(0, make_instr(`DBF_OP_STORE, .logn(logn), .src0((1 - k % 2) * span), .addr(shared_addr)));
    end
    finish_phase(c, '{2 * span, 3 * span, 4 * span, 5 * span, 6 * span, 7 * span, 8 * span, 9 * span},
                 '{logn, logn, logn, logn, logn, logn, logn, logn}, "memory order");
    hbm_write_latency = 200;
  endtask

  // a full completion ring holds finished work in the window; a full window stops fetching
  task automatic test_full_rings(int c);
    int logn = LOGN_MIN;
    int span = buffers_of(logn);
    bit [31:0] value;
    bit [31:0] occupancy_max = 0;
    host[c].setup(.cpl_size_log2(4), .ring_size_log2(8));
    load_moduli(c, 0, 0, 1);
    load_random(c, 0, 0, logn, 0);
    host[c].wait_quiet();
    host[c].replay();
    host[c].collect_enable = 0;
    for (int i = 0; i < 120; i++)
      host[c].post(i % 4, make_instr(`DBF_OP_SMUL, .logn(logn), .src0(0), .dst0((1 + i % 40) * span), .imm(i)));
    for (int r = 0; r < 4; r++) host[c].doorbell(r);
    repeat (20000) @(posedge clk);
    host[c].read_reg(`DBF_R_CPL_TAIL, value);
    check(value[15:0] == 16'((host[c].cpl_head + 15) % 16),
          $sformatf("cluster %0d completion ring stops one short of full (tail %0d, head %0d)", c, value,
                    host[c].cpl_head));
    host[c].read_reg(`DBF_R_STATUS, value);
    check(value[14:8] == 7'(WINDOW_DEPTH), $sformatf("cluster %0d window fills to %0d (%0d)", c, WINDOW_DEPTH,
                                                   value[14:8]));
    check(!value[0], $sformatf("cluster %0d is not idle while full", c));
    host[c].collect_enable = 1;
    fork
      begin
        forever begin
          host[c].read_reg(`DBF_R_STATUS, value);
          if (value[14:8] > occupancy_max) occupancy_max = value[14:8];
          repeat (40) @(posedge clk);
        end
      end
      host[c].wait_quiet(.poll(64));
    join_any
    disable fork;
    check(occupancy_max <= WINDOW_DEPTH, $sformatf("cluster %0d window never above %0d", c, WINDOW_DEPTH));
    host[c].replay();
    host[c].compare_rows(span * host[c].rows_per_buffer(), 40 * span * host[c].rows_per_buffer(), "full rings");
  endtask

  // resets in mid-traffic, an access in the first cycle after, then clean traffic
  task automatic test_reset(int c, bit is_soft);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    longint unsigned store_addr;
    bit [31:0] value;
    bit [1:0] resp;
    host[c].setup();
    load_moduli(c, 0, 0, 2);
    for (int i = 0; i < 6; i++) load_random(c, i % 4, i * span, logn, i % 2, 1);
    for (int i = 0; i < 6; i++) begin
      host[c].submit(i % 4, make_instr(i % 2 ? `DBF_OP_INTT : `DBF_OP_NTT, .logn(logn), .modulus(i % 2),
                                       .src0(i * span), .dst0((8 + i) * span)));
      store_limb(c, (i + 1) % 4, i * span, logn, store_addr);
    end
    repeat (300 + $urandom() % 1500) @(posedge clk);
    if (is_soft) begin
      host[c].write_reg(`DBF_R_CTRL, 32'h0000_000e);
      host[c].read_reg(`DBF_R_STATUS, value);
      check(value[1] == 1, $sformatf("cluster %0d STATUS.COMPUTE_RESET during SOFT_RESET", c));
      host[c].read_reg(`DBF_R_CTRL, value);
      check(value[1] == 1, $sformatf("cluster %0d CTRL.SOFT_RESET reads 1 during the reset", c));
      // a doorbell during the reset is held until it ends
      host[c].write_reg(host[c].ring_reg(0, `DBF_RR_TAIL), 0);
      host[c].read_reg(`DBF_R_STATUS, value);
      check(value[1] == 0, $sformatf("cluster %0d doorbell write completes only after the reset", c));
    end else begin
      reset_cluster(c, 24);
      // the first access starts in the first cycle after the reset
      g_cluster_read_id(c, value, resp);
      check(value == `DBF_ID_VALUE && resp == 2'b00, $sformatf("cluster %0d first access after reset", c));
    end
    host[c].forget();
    dbf_model_reset(host[c].model, is_soft);
    host[c].mem_sync_from_hbm();
    host[c].setup();
    host[c].read_reg(`DBF_R_STATUS, value);
    check(value[1] == 0 && value[14:8] == 0, $sformatf("cluster %0d window empty after reset", c));
    load_moduli(c, 0, 0, 1);
    load_random(c, 0, 0, logn, 0);
    host[c].submit(1, make_instr(`DBF_OP_NTT, .logn(logn), .src0(0), .dst0(span)));
    store_limb(c, 2, span, logn, store_addr);
    finish_phase(c, '{span}, '{logn}, is_soft ? "after soft reset" : "after cluster reset");
  endtask

  task automatic g_cluster_read_id(int c, output bit [31:0] value, output bit [1:0] resp);
    if (c == 0) g_cluster[0].u_axil.read(`DBF_R_ID, value, resp);
    else g_cluster[1].u_axil.read(`DBF_R_ID, value, resp);
  endtask

  // Q-channel: request with reads in flight, power down and up, retention, deny
  task automatic test_qchannel(int c);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    bit accepted;
    bit [31:0] value;
    host[c].setup();
    host[c].write_reg(`DBF_R_PM_CTRL, 1);
    load_moduli(c, 0, 0, 1);
    for (int i = 0; i < 4; i++) load_random(c, i, i * span, logn, 0);
    repeat (250) @(posedge clk);
    if (c == 0) g_cluster[0].u_power.request(accepted);
    else g_cluster[1].u_power.request(accepted);
    check(accepted, $sformatf("cluster %0d accepts a request made with reads in flight", c));
    host[c].read_reg(`DBF_R_STATUS, value);
    check(value[14:8] == 0, $sformatf("cluster %0d window empty when quiesced", c));
    if (c == 0) g_cluster[0].u_power.wait_off();
    else g_cluster[1].u_power.wait_off();
    host[c].read_reg(`DBF_R_PM_STATUS, value);
    check(value[2:0] == 3, $sformatf("cluster %0d PM_STATUS reads off (%0d)", c, value[2:0]));
    repeat (500) @(posedge clk);
    if (c == 0) g_cluster[0].u_power.release_request();
    else g_cluster[1].u_power.release_request();
    host[c].collect();

    // retained scratchpad and modulus table serve new work with no reload
    for (int i = 0; i < 4; i++)
      host[c].submit(i, make_instr(`DBF_OP_NTT, .logn(logn), .src0(i * span), .dst0((4 + i) * span)));
    finish_phase(c, '{0, span, 2 * span, 3 * span, 4 * span, 5 * span, 6 * span, 7 * span},
                 '{logn, logn, logn, logn, logn, logn, logn, logn}, "after power-up");

    // deny when the drain outlasts Q_TIMEOUT
    host[c].write_reg(`DBF_R_Q_TIMEOUT, 8);
    for (int i = 0; i < 4; i++)
      host[c].submit(i, make_instr(`DBF_OP_INTT, .logn(logn), .src0((4 + i) * span), .dst0((8 + i) * span)));
    repeat (20) @(posedge clk);
    if (c == 0) g_cluster[0].u_power.request(accepted);
    else g_cluster[1].u_power.request(accepted);
    check(!accepted, $sformatf("cluster %0d denies when the drain times out", c));
    if (c == 0) g_cluster[0].u_power.release_request();
    else g_cluster[1].u_power.release_request();
    finish_phase(c, '{8 * span, 9 * span, 10 * span, 11 * span}, '{logn, logn, logn, logn}, "after deny");

    // requests are denied while Q_ENABLE is clear
    host[c].write_reg(`DBF_R_PM_CTRL, 0);
    if (c == 0) g_cluster[0].u_power.request(accepted);
    else g_cluster[1].u_power.request(accepted);
    check(!accepted, $sformatf("cluster %0d denies with Q_ENABLE clear", c));
    if (c == 0) g_cluster[0].u_power.release_request();
    else g_cluster[1].u_power.release_request();
  endtask

  // stated targets at the full size
  task automatic test_ntt_throughput(int c);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    longint unsigned cycles;
    real rate;
    host[c].setup();
    load_moduli(c, 0, 0, 3);
    for (int m = 0; m < 3; m++) load_random(c, 0, m * span, logn, m);
    host[c].wait_quiet();
    host[c].replay();
    ntt_first_issue[c] = 0;
    for (int i = 0; i < 32; i++)
      host[c].post(0, make_instr(i % 2 ? `DBF_OP_INTT : `DBF_OP_NTT, .logn(logn), .modulus(i % 3),
                                 .src0((i % 3) * span), .dst0((3 + i % 29) * span + 0)));
    host[c].doorbell(0);
    host[c].wait_quiet();
    cycles = ntt_last_done[c] - ntt_first_issue[c];
    rate = 100.0 * 32.0 * 512.0 / real'(cycles);
    if (c == 0) figure("NTT throughput, 32 limbs of 2^16, percent of one limb per 512 cycles", rate, 95.0, "%");
    check(rate >= 95.0, $sformatf("cluster %0d NTT throughput %0.1f%% reaches 95%%", c, rate));
    host[c].replay();
  endtask

  // cycles of one NTT stream, measured from first issue to last report
  task automatic ntt_stream(int c, int sizes[$], output longint unsigned cycles);
    ntt_first_issue[c] = 0;
    foreach (sizes[i])
      host[c].post(0, make_instr(`DBF_OP_NTT, .logn(sizes[i]), .modulus(i % 2), .src0((i % 2) * 8),
                                 .dst0(16 + 8 * (i % 60))));
    host[c].doorbell(0);
    host[c].wait_quiet();
    host[c].replay();
    cycles = ntt_last_done[c] - ntt_first_issue[c];
  endtask

  task automatic test_size_change(int c);
    int alternating[$];
    int sorted[$];
    longint unsigned alternating_cycles;
    longint unsigned sorted_cycles;
    real loss;
    host[c].setup();
    load_moduli(c, 0, 0, 2);
    load_random(c, 0, 0, LOGN_MAX, 0);
    load_random(c, 0, 8, LOGN_MAX, 1);
    host[c].wait_quiet();
    host[c].replay();
    for (int i = 0; i < 32; i++) alternating.push_back(i % 2 ? LOGN_MAX : LOGN_MIN);
    for (int i = 0; i < 32; i++) sorted.push_back(i < 16 ? LOGN_MIN : LOGN_MAX);
    ntt_stream(c, alternating, alternating_cycles);
    ntt_stream(c, sorted, sorted_cycles);
    loss = (real'(alternating_cycles) - real'(sorted_cycles)) / 30.0;
    if (loss < 0) loss = 0;
    if (c == 0) figure("NTT cycles lost per size change between 2^13 and 2^16", loss, 16.0, " cycles");
    check(loss <= 16.0, $sformatf("cluster %0d loses %0.1f cycles per size change", c, loss));
  endtask

  task automatic test_outstanding(int c);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    int limbs = host[c].num_buffers() / span / 2;
    longint unsigned addr;
    if (limbs > 4) limbs = 4;
    hbm_read_latency = 200;
    hbm_read_ready_pct = 100;
    hbm_write_ready_pct = 100;
    hbm_valid_pct = 100;
    host[c].setup();
    load_moduli(c, 0, 0, 1);
    for (int i = 0; i < limbs; i++) load_random(c, i % 4, i * span, logn, 0);
    host[c].wait_quiet();
    for (int i = 0; i < limbs; i++) store_limb(c, i % 4, i * span, logn, addr);
    host[c].wait_quiet();
    host[c].replay();
    host[c].compare_memory("outstanding");
    if (c == 0) begin
      figure("reads outstanding on master 0", g_cluster[0].u_hbm0.transfer_reads_max, 32);
      figure("reads outstanding on master 1", g_cluster[0].u_hbm1.transfer_reads_max, 32);
      figure("writes outstanding on master 0", g_cluster[0].u_hbm0.transfer_writes_max, 16);
      figure("writes outstanding on master 1", g_cluster[0].u_hbm1.transfer_writes_max, 16);
      check(g_cluster[0].u_hbm0.transfer_reads_max == 32, "master 0 reaches 32 reads outstanding");
      check(g_cluster[0].u_hbm1.transfer_reads_max == 32, "master 1 reaches 32 reads outstanding");
      check(g_cluster[0].u_hbm0.transfer_writes_max == 16, "master 0 reaches 16 writes outstanding");
      check(g_cluster[0].u_hbm1.transfer_writes_max == 16, "master 1 reaches 16 writes outstanding");
    end
  endtask

  // the same peak counts from many short transfers at the reduced size, where the target is not checked
  task automatic test_outstanding_reduced(int c);
    int transfers = host[c].num_buffers() / 2;
    longint unsigned addr;
    hbm_read_ready_pct = 100;
    hbm_write_ready_pct = 100;
    hbm_valid_pct = 100;
    host[c].setup();
    load_moduli(c, 0, 0, 1);
    for (int i = 0; i < transfers; i++) load_random(c, i % 4, i, LOGN_MIN, 0, 0);
    for (int r = 0; r < 4; r++) host[c].doorbell(r);
    host[c].wait_quiet();
    for (int i = 0; i < transfers; i++) begin
      addr = alloc(c, 64'd4 << LOGN_MIN, 1024);
      host[c].post(i % 4, make_instr(`DBF_OP_STORE, .logn(LOGN_MIN), .src0(i), .addr(addr)));
    end
    for (int r = 0; r < 4; r++) host[c].doorbell(r);
    host[c].wait_quiet();
    host[c].replay();
    host[c].compare_rows(0, transfers * host[c].rows_per_buffer(), "outstanding");
    host[c].compare_memory("outstanding");
    if (c == 0) begin
      figure("reads outstanding on master 0 at the reduced size", g_cluster[0].u_hbm0.transfer_reads_max, 32);
      figure("reads outstanding on master 1 at the reduced size", g_cluster[0].u_hbm1.transfer_reads_max, 32);
      figure("writes outstanding on master 0 at the reduced size", g_cluster[0].u_hbm0.transfer_writes_max, 16);
      figure("writes outstanding on master 1 at the reduced size", g_cluster[0].u_hbm1.transfer_writes_max, 16);
    end
  endtask

  // forwarding for the neighbor clusters, also through a soft reset and quiescence
  task automatic test_exchange_forwarding();
    xch_beat_t beat;
    xch_beat_t sent_beats[$];
    int sent = 0;
    int mismatches = 0;
    bit accepted;
    host[0].setup();
    host[1].setup();
    host[0].write_reg(`DBF_R_PM_CTRL, 1);
    for (int phase = 0; phase < 3; phase++) begin
      for (int p = 0; p < 8; p++) begin
        for (int k = 0; k < 3; k++) begin
          beat.data = {16{$urandom()}};
          beat.last = k == 2;
          beat.id = 2;
          beat.dest = 3;
          beat.user = 32'(p);
          g_cluster[1].u_link.inject(beat);
          sent_beats.push_back(beat);
          sent++;
        end
      end
      if (phase == 1) host[0].write_reg(`DBF_R_CTRL, 32'h0000_000e);
      if (phase == 2) host[0].write_reg(`DBF_R_PM_CTRL, 1);
      if (phase == 2) g_cluster[0].u_power.request(accepted);
      repeat (2000) @(posedge clk);
      if (phase == 2) g_cluster[0].u_power.release_request();
    end
    repeat (2000) @(posedge clk);
    check(g_cluster[1].u_link.absorbed.size() == sent,
          $sformatf("every packet from cluster 2 to 3 comes round (%0d of %0d)", g_cluster[1].u_link.absorbed.size(),
                    sent));
    foreach (g_cluster[1].u_link.absorbed[i]) begin
      if (i < sent_beats.size() && g_cluster[1].u_link.absorbed[i] != sent_beats[i]) mismatches++;
    end
    check(mismatches == 0, $sformatf("forwarded beats arrive unchanged and in order (%0d differ)", mismatches));
  endtask

  task automatic expect_reg(int c, bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    host[c].read_reg(addr, value);
    check(value == expected, $sformatf("cluster %0d %s reads 0x%08x (expected 0x%08x)", c, what, value, expected));
  endtask

  // reset values, field masks, clamps, strobes and the write rules of the register map
  task automatic test_registers(int c);
    bit [31:0] config_value;
    config_value = 32'(LOG_L) | (32'(LOGN_MAX) << 4) | (32'(WINDOW_DEPTH) << 9) | (32'(NUM_MODULI % 256) << 16) |
                   (32'($clog2(BANK_DEPTH)) << 24);
    expect_reg(c, `DBF_R_ID, `DBF_ID_VALUE, "ID");
    expect_reg(c, `DBF_R_CONFIG, config_value, "CONFIG");
    expect_reg(c, `DBF_R_CLUSTER, 32'(c), "CLUSTER");
    expect_reg(c, `DBF_R_CTRL, 32'h0000_000c, "CTRL");
    expect_reg(c, `DBF_R_STATUS, 32'h0000_0001, "STATUS");
    expect_reg(c, `DBF_R_IRQ_STATUS, 0, "IRQ_STATUS");
    expect_reg(c, `DBF_R_IRQ_ENABLE, 0, "IRQ_ENABLE");
    expect_reg(c, `DBF_R_IRQ_COALESCE, 0, "IRQ_COALESCE");
    expect_reg(c, `DBF_R_CPL_SIZE, 4, "CPL_SIZE");
    expect_reg(c, `DBF_R_CPL_TAIL, 0, "CPL_TAIL");
    expect_reg(c, `DBF_R_ERR_STATUS, 0, "ERR_STATUS");
    expect_reg(c, `DBF_R_PM_CTRL, 0, "PM_CTRL");
    expect_reg(c, `DBF_R_PM_STATUS, 0, "PM_STATUS");
    expect_reg(c, `DBF_R_Q_TIMEOUT, 32'h0001_0000, "Q_TIMEOUT");
    expect_reg(c, `DBF_R_XCH_TIMEOUT, 32'h0010_0000, "XCH_TIMEOUT");
    for (int r = 0; r < 4; r++) begin
      expect_reg(c, host[c].ring_reg(r, `DBF_RR_SIZE), 4, $sformatf("ring %0d RING_SIZE", r));
      expect_reg(c, host[c].ring_reg(r, `DBF_RR_HEAD), 0, $sformatf("ring %0d RING_HEAD", r));
      expect_reg(c, host[c].ring_reg(r, `DBF_RR_STATUS), 0, $sformatf("ring %0d RING_STATUS", r));
    end

    // field masks and clamps
    host[c].write_reg(`DBF_R_CPL_BASE_LO, 32'hffff_ffff);
    expect_reg(c, `DBF_R_CPL_BASE_LO, 32'hffff_ffc0, "CPL_BASE_LO low bits");
    host[c].write_reg(host[c].ring_reg(2, `DBF_RR_BASE_LO), 32'hffff_ffff);
    expect_reg(c, host[c].ring_reg(2, `DBF_RR_BASE_LO), 32'hffff_fe00, "RING_BASE_LO low bits");
    host[c].write_reg(`DBF_R_CPL_SIZE, 2);
    expect_reg(c, `DBF_R_CPL_SIZE, 4, "CPL_SIZE clamped up");
    host[c].write_reg(host[c].ring_reg(1, `DBF_RR_SIZE), 20);
    expect_reg(c, host[c].ring_reg(1, `DBF_RR_SIZE), 16, "RING_SIZE clamped down");
    host[c].write_reg(host[c].ring_reg(3, `DBF_RR_TAIL), 5);
    expect_reg(c, host[c].ring_reg(3, `DBF_RR_TAIL), 5, "RING_TAIL");
    host[c].write_reg(host[c].ring_reg(3, `DBF_RR_SIZE), 6);
    expect_reg(c, host[c].ring_reg(3, `DBF_RR_TAIL), 0, "RING_TAIL after a RING_SIZE write");

    // byte strobes
    host[c].write_reg(`DBF_R_Q_TIMEOUT, 32'h1122_3344, 4'b0101);
    expect_reg(c, `DBF_R_Q_TIMEOUT, 32'h0022_0044, "Q_TIMEOUT after a partial write");

    // an unlisted offset answers OKAY, reads zero and keeps nothing
    host[c].write_reg(12'h0f0, 32'hffff_ffff);
    expect_reg(c, 12'h0f0, 0, "unlisted offset");

    // W1C interrupt status and the enable mask
    host[c].write_reg(`DBF_R_IRQ_ENABLE, 32'hffff_ffff);
    expect_reg(c, `DBF_R_IRQ_ENABLE, 32'h7, "IRQ_ENABLE mask");
    host[c].write_reg(`DBF_R_IRQ_STATUS, 32'hffff_ffff);
    expect_reg(c, `DBF_R_IRQ_STATUS, 0, "IRQ_STATUS after W1C of nothing set");

    // configuration is frozen while fetching is enabled
    host[c].write_reg(`DBF_R_CTRL, 32'h0000_000d);
    host[c].write_reg(`DBF_R_CPL_BASE_HI, 32'h1234_5678);
    expect_reg(c, `DBF_R_CPL_BASE_HI, 0, "CPL_BASE_HI written while fetching");
    host[c].write_reg(`DBF_R_CTRL, 32'h0000_000c);
  endtask

  `include "dbf_tb_tests_aut.svh"
  `include "dbf_tb_tests_kxu.svh"
  `include "dbf_tb_tests_xch.svh"
  `include "dbf_tb_tests_power.svh"
  `include "dbf_tb_tests_msa.svh"
  `include "dbf_tb_tests_p2u.svh"
  `include "dbf_tb_tests_scenario.svh"
  `include "dbf_tb_tests_chainfix.svh"
  `include "dbf_tb_tests_mem.svh"
  `include "dbf_tb_tests_queued.svh"
  `include "dbf_tb_tests_late_entry.svh"

  task automatic both(string name, int c);
    case (name)
      "registers": test_registers(c);
      "smoke": test_smoke(c);
      "ewise": test_ewise(c);
      "ntt": test_ntt(c);
      "chain": test_chain(c);
      "chain_backlog": test_chain_backlog(c);
      "random1", "random2", "random3": test_random(c, 300);
      "decode_errors": test_decode_errors(c);
      "axi_errors": test_axi_errors(c);
      "corner_moduli": test_corner_moduli(c);
      "memory_order": test_memory_order(c);
      "full_rings": test_full_rings(c);
      "reset": if (c == 0) test_reset(c, 0); else test_ntt(c);
      "soft_reset": if (c == 0) test_reset(c, 1); else test_ewise(c);
      "qchannel": test_qchannel(c);
      "ntt_throughput": test_ntt_throughput(c);
      "size_change": test_size_change(c);
      "outstanding": test_outstanding(c);
      "outstanding_reduced": test_outstanding_reduced(c);
      "keyexp": test_keyexp(c);
      "kxu_rate": test_kxu_rate(c);
      "auto": test_auto(c);
      "gate_share": test_gate_share(c);
      "qchannel_drain": test_qchannel_drain(c);
      "qchannel_reset": test_qchannel_reset(c);
      "bank_sleep": test_bank_sleep(c);
      "array": test_array(c);
      "array_errors": test_array_errors(c);
      "array_order": test_array_order(c);
      "matmul_util": test_matmul_util(c);
      "bconv_util": test_bconv_util(c);
      "p2u": test_p2u(c);
      "p2u_in_place": test_p2u_in_place(c);
      "random_chains1", "random_chains2": test_random_chains(c, 200);
      "chain_contention": test_chain_contention(c);
      "keyswitch": test_keyswitch(c);
      "rescale": test_rescale(c);
      "chain_rescale": test_chain_rescale(c);
      "chain_inplace_ksip": test_chain_inplace_ksip(c);
      "mem_failed_store": test_mem_failed_store(c);
      "mem_overtake": test_mem_overtake(c);
      "mem_reset_drain": test_mem_reset_drain(c);
      "mem_load_overtakes": test_mem_load_overtakes(c);
      "mem_poisoned_load": test_mem_poisoned_load(c);
      "mem_failed_store_queued": test_mem_failed_store_queued(c);
      "mem_late_entry": test_mem_late_entry(c);
      "p2u_overlap": test_p2u_overlap(c);
      "power_retain": test_power_retain(c);
      "power_size": test_power_size(c);
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

  task automatic run_test(string name);
    if (name == "exchange") begin
      test_exchange_forwarding();
      return;
    end
    if (name == "xch_transfer" || name == "xch_transfer_late_reset") begin
      test_xch_transfer(name == "xch_transfer");
      return;
    end
    fork
      both(name, 0);
      both(name, 1);
    join
  endtask
