  typedef struct {
    int buffer;
    int logn;
    int modulus;
  } slot_t;

  function automatic int unsigned inverse_mod(int unsigned value, int unsigned q);
    return 32'(mod_pow(64'(value % q), 64'(q - 2), 64'(q)));
  endfunction

  function automatic int sources_read(bit [7:0] opcode);
    case (opcode)
      `DBF_OP_MAC, `DBF_OP_KSIP: return 3;
      `DBF_OP_ADD, `DBF_OP_SUB, `DBF_OP_MUL, `DBF_OP_RESCALE: return 2;
      default: return 1;
    endcase
  endfunction

  function automatic int source_field(instr_t instr, int csel);
    case (csel)
      0: return int'(instr[`DBF_F_SRC0]);
      1: return int'(instr[`DBF_F_SRC1]);
      default: return int'(instr[`DBF_F_SRC2]);
    endcase
  endfunction

  function automatic int pick_slot(slot_t slots[$], int logn, int modulus);
    int picks[$];
    foreach (slots[s]) if (slots[s].logn == logn && slots[s].modulus == modulus) picks.push_back(slots[s].buffer);
    return picks[$urandom()%picks.size()];
  endfunction

  // an element-wise instruction on slots of one group; RESCALE divides by a slot of another modulus
  function automatic instr_t random_ewise(int c, slot_t slots[$], bit [7:0] opcode, int logn, int modulus,
                                          int moduli);
    int unsigned q = group_q[c][modulus];
    int a = pick_slot(slots, logn, modulus);
    int b = pick_slot(slots, logn, modulus);
    int s2 = pick_slot(slots, logn, modulus);
    int d = pick_slot(slots, logn, modulus);
    int e;
    do e = pick_slot(slots, logn, modulus); while (e == d);
    case (opcode)
      `DBF_OP_SMUL:
      return make_instr(opcode, .logn(logn), .modulus(modulus), .src0(a), .dst0(d), .imm($urandom() % q));
      `DBF_OP_RESCALE: begin
        int dropped = (modulus + 1 + $urandom() % (moduli - 1)) % moduli;
        return make_instr(opcode, .logn(logn), .modulus(modulus), .src0(a), .src1(pick_slot(slots, logn, dropped)),
                          .dst0(d), .imm(inverse_mod(group_q[c][dropped], q)), .aux(dropped));
      end
      `DBF_OP_KSIP:
      return make_instr(opcode, .logn(logn), .modulus(modulus), .src0(a), .src1(b), .src2(s2), .dst0(d), .dst1(e),
                        .acc($urandom() % 2));
      default: return make_instr(opcode, .logn(logn), .modulus(modulus), .src0(a), .src1(b), .src2(s2), .dst0(d));
    endcase
  endfunction

  // drain, then skip every failed instruction (both halves of a failed pair) until no ring is halted
  task automatic settle_halted(int c, inout int failures);
    bit halted;
    do begin
      halted = 0;
      host[c].wait_quiet();
      host[c].replay();
      for (int r = 0; r < 4; r++) begin
        bit [31:0] value;
        int index;
        int after;
        host[c].read_reg(host[c].ring_reg(r, `DBF_RR_STATUS), value);
        if (!value[0]) continue;
        halted = 1;
        failures++;
        index = int'(value[31:16]);
        after = index + (host[c].ring_copy[r][index][`DBF_F_CHAIN] ? 2 : 1);
        host[c].write_reg(`DBF_R_IRQ_STATUS, 32'h2);
        host[c].resume(r, after & ((1 << host[c].ring_log2[r]) - 1));
      end
    end while (halted);
  endtask

  function automatic bit slot_poisoned(int c, slot_t slot);
    for (int b = 0; b < buffers_of(slot.logn); b++)
      if (dbf_model_poisoned(host[c].model, slot.buffer + b) != 0) return 1;
    return 0;
  endfunction

  // loads, stores, transforms, element-wise operations and every kind of chained pair, with load and store errors
  task automatic test_random_chains(int c, int count);
    int moduli = 3;
    int phase_length = 20;
    int groups = 4 * moduli;
    int next = 0;
    int seed_buffer;
    int failures = 0;
    int pairs[5] = '{0, 0, 0, 0, 0};
    int reloads = 0;
    int phase = 0;
    slot_t slots[$];
    longint unsigned good_images[int][$];
    longint unsigned bad_images[int];
    longint unsigned bad_store;
    bit [7:0] ewise_ops[7] = '{`DBF_OP_ADD, `DBF_OP_SUB, `DBF_OP_MUL, `DBF_OP_MAC, `DBF_OP_SMUL, `DBF_OP_RESCALE,
                               `DBF_OP_KSIP};
    bit present;
    hbm_read_ready_pct = 50;
    hbm_write_ready_pct = 50;
    hbm_valid_pct = 60;
    host[c].setup(.ring_size_log2(6));
    require_unit(c, `DBF_UNIT_KXU, "key-expansion", present);
    if (!present) return;
    require_unit(c, `DBF_UNIT_P2U, "power-of-two", present);
    if (!present) return;
    load_moduli(c, 0, 0, moduli);

    // three slots per group for two moduli and two for the third, largest limbs first
    for (int logn = LOGN_MAX; logn >= LOGN_MIN; logn--) begin
      for (int m = 0; m < moduli; m++) begin
        for (int k = 0; k < (m < 2 ? 3 : 2); k++) begin
          slot_t slot;
          slot.buffer = next;
          slot.logn = logn;
          slot.modulus = m;
          slots.push_back(slot);
          next += buffers_of(logn);
        end
      end
    end
    seed_buffer = next;
    check(seed_buffer < host[c].num_buffers(), $sformatf("cluster %0d random chain slots fit", c));

    // two good images per group and one whose last line answers SLVERR
    for (int g = 0; g < groups; g++) begin
      int logn = LOGN_MIN + g / moduli;
      int unsigned q = group_q[c][g%moduli];
      int unsigned words[];
      for (int k = 0; k < 2; k++) good_images[g].push_back(host[c].random_limb(logn, q, words));
      bad_images[g] = host[c].random_limb(logn, q, words);
      host[c].add_error_region(bad_images[g] + host[c].limb_bytes(logn) - 64, 64, 2'b10);
    end
    bad_store = alloc(c, host[c].limb_bytes(LOGN_MAX), 1024);
    host[c].add_error_region(bad_store, host[c].limb_bytes(LOGN_MAX), 2'b11);

    load_random(c, 0, seed_buffer, LOGN_MIN, 0, 0);
    foreach (slots[s]) begin
      int g = (slots[s].logn - LOGN_MIN) * moduli + slots[s].modulus;
      host[c].post(s % 4, make_instr(`DBF_OP_LOAD, .logn(slots[s].logn), .dst0(slots[s].buffer),
                                     .addr(good_images[g][s%2])));
    end
    for (int r = 0; r < 4; r++) host[c].doorbell(r);
    host[c].wait_quiet();
    host[c].replay();

    for (int i = 0; i < count; i++) begin
      int ring = $urandom() % 4;
      int logn = LOGN_MIN + $urandom() % 4;
      int modulus = $urandom() % moduli;
      int group = (logn - LOGN_MIN) * moduli + modulus;
      int kind = $urandom() % 100;
      int a = pick_slot(slots, logn, modulus);
      int d = pick_slot(slots, logn, modulus);
      int beta = 1 + $urandom() % ((29 - logn) / 2);
      bit [7:0] transform = $urandom() % 2 ? `DBF_OP_INTT : `DBF_OP_NTT;
      instr_t producer;
      instr_t consumer;
      int csel;
      if (kind < 10) begin
        host[c].post(ring, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(d), .addr(good_images[group][$urandom()%2])));
      end else if (kind < 13) begin
        host[c].post(ring, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(d), .addr(bad_images[group])));
      end else if (kind < 20) begin
        host[c].post(ring, make_instr(`DBF_OP_STORE, .logn(logn), .src0(a),
                                      .addr(alloc(c, host[c].limb_bytes(logn), 1024))));
      end else if (kind < 22) begin
        host[c].post(ring, make_instr(`DBF_OP_STORE, .logn(logn), .src0(a), .addr(bad_store)));
      end else if (kind < 32) begin
        host[c].post(ring, make_instr(transform, .logn(logn), .modulus(modulus), .src0(a), .dst0(d)));
      end else if (kind < 46) begin
        host[c].post(ring, random_ewise(c, slots, ewise_ops[$urandom()%7], logn, modulus, moduli));

      // NTT or INTT into an element-wise consumer
      end else if (kind < 58) begin
        int source_modulus = modulus;
        consumer = random_ewise(c, slots, ewise_ops[$urandom()%7], logn, modulus, moduli);
        csel = $urandom() % sources_read(consumer[`DBF_F_OPCODE]);
        if (consumer[`DBF_F_OPCODE] == `DBF_OP_RESCALE && csel == 1) source_modulus = int'(consumer[`DBF_F_AUX]);
        consumer[`DBF_F_CSEL] = 2'(csel);
        producer = make_instr(transform, .logn(logn), .modulus(source_modulus),
                              .src0(pick_slot(slots, logn, source_modulus)), .dst0(source_field(consumer, csel)),
                              .chain(1));
        pairs[0]++;

      // element-wise producer into NTT or INTT
      end else if (kind < 70) begin
        producer = random_ewise(c, slots, ewise_ops[$urandom()%6], logn, modulus, moduli);
        producer[`DBF_F_CHAIN] = 1'b1;
        consumer = make_instr(transform, .logn(logn), .modulus(modulus), .src0(int'(producer[`DBF_F_DST0])),
                              .dst0(d));
        pairs[1]++;

      // KEYEXP into an element-wise consumer other than RESCALE
      end else if (kind < 80) begin
        bit [7:0] opcode;
        do opcode = ewise_ops[$urandom()%7]; while (opcode == `DBF_OP_RESCALE);
        consumer = random_ewise(c, slots, opcode, logn, modulus, moduli);
        csel = $urandom() % sources_read(opcode);
        consumer[`DBF_F_CSEL] = 2'(csel);
        producer = make_instr(`DBF_OP_KEYEXP, .logn(logn), .modulus(modulus), .src0(seed_buffer),
                              .dst0(source_field(consumer, csel)), .imm($urandom()), .chain(1));
        pairs[2]++;

      // P2LIFT into NTT on one scratch prime
      end else if (kind < 90) begin
        int lifted = pick_slot(slots, logn, modulus);
        producer = make_instr(`DBF_OP_P2LIFT, .logn(logn), .modulus(modulus), .src0(a), .dst0(lifted), .imm(beta),
                              .chain(1));
        consumer = make_instr(`DBF_OP_NTT, .logn(logn), .modulus(modulus), .src0(lifted), .dst0(d));
        pairs[3]++;

      // NTT or INTT into P2RECOVER on one scratch prime
      end else begin
        int transformed = pick_slot(slots, logn, modulus);
        producer = make_instr(transform, .logn(logn), .modulus(modulus), .src0(a), .dst0(transformed), .chain(1));
        consumer = make_instr(`DBF_OP_P2RECOVER, .logn(logn), .modulus(modulus), .src0(transformed), .dst0(d),
                              .imm(beta));
        pairs[4]++;
      end
      if (kind >= 46) begin
        host[c].post(ring, producer);
        host[c].post(ring, consumer);
      end
      if ($urandom() % 3 == 0) host[c].doorbell(ring);

      // end of a phase: skip failures, reload poisoned slots, compare every slot and the memory
      if (i % phase_length == phase_length - 1 || i == count - 1) begin
        for (int r = 0; r < 4; r++) host[c].doorbell(r);
        settle_halted(c, failures);
        foreach (slots[s]) begin
          if (!slot_poisoned(c, slots[s])) continue;
          host[c].post(0, make_instr(`DBF_OP_LOAD, .logn(slots[s].logn), .dst0(slots[s].buffer),
                                     .addr(good_images[(slots[s].logn-LOGN_MIN)*moduli+slots[s].modulus][0])));
          reloads++;
        end
        host[c].doorbell(0);
        settle_halted(c, failures);
        foreach (slots[s])
          host[c].compare_buffer(slots[s].buffer, slots[s].logn, $sformatf("random chains phase %0d slot %0d", phase,
                                                                          s));
        host[c].compare_memory($sformatf("random chains phase %0d", phase));
        phase++;
      end
    end
    $display("cluster %0d random chains: %0d NTT-to-element-wise, %0d element-wise-to-NTT, %0d KEYEXP, %0d P2LIFT, %0d P2RECOVER pairs, %0d halts skipped, %0d reloads",
             c, pairs[0], pairs[1], pairs[2], pairs[3], pairs[4], failures, reloads);
    check(failures != 0, $sformatf("cluster %0d random chains saw injected errors", c));
    host[c].clear_error_regions();
    hbm_read_ready_pct = 70;
    hbm_write_ready_pct = 70;
    hbm_valid_pct = 80;
  endtask

  // chained pairs in both directions, in place and out of place, beside a stream of loads and stores
  task automatic test_chain_contention(int c);
    int sizes[2] = '{LOGN_MAX, LOGN_MIN};
    host[c].setup(.ring_size_log2(6));
    load_moduli(c, 0, 0, 2);
    hbm_read_ready_pct = 100;
    hbm_write_ready_pct = 100;
    hbm_valid_pct = 100;
    foreach (sizes[s]) begin
      int logn = sizes[s];
      int span = buffers_of(logn);
      int checked[$];
      int logns[$];
      for (int i = 0; i < 16; i++) load_random(c, i % 4, i * span, logn, i < 8 ? 0 : 1, 0);
      for (int r = 0; r < 4; r++) host[c].doorbell(r);
      host[c].wait_quiet();
      host[c].replay();

      for (int round = 0; round < 3; round++) begin
        longint unsigned addr;

        // loads into limbs 8 to 11 and stores of limbs 12 to 15
        for (int i = 0; i < 4; i++) begin
          load_random(c, 0, (8 + i) * span, logn, 1, 0);
          host[c].post(3, make_instr(`DBF_OP_STORE, .logn(logn), .src0((12 + i) * span),
                                     .addr(alloc(c, host[c].limb_bytes(logn), 1024))));
        end

        // out of place over limbs 0 to 4
        host[c].post(1, make_instr(`DBF_OP_NTT, .logn(logn), .src0(0), .dst0(0), .chain(1)));
        host[c].post(1, make_instr(`DBF_OP_MUL, .logn(logn), .src0(0), .src1(span), .dst0(2 * span), .csel(0)));
        host[c].post(1, make_instr(`DBF_OP_INTT, .logn(logn), .src0(2 * span), .dst0(span), .chain(1)));
        host[c].post(1, make_instr(`DBF_OP_ADD, .logn(logn), .src0(0), .src1(span), .dst0(3 * span), .csel(1)));
        host[c].post(1, make_instr(`DBF_OP_SMUL, .logn(logn), .src0(3 * span), .dst0(3 * span),
                                   .imm($urandom() % group_q[c][0]), .chain(1)));
        host[c].post(1, make_instr(`DBF_OP_NTT, .logn(logn), .src0(3 * span), .dst0(span)));
        host[c].post(1, make_instr(`DBF_OP_MAC, .logn(logn), .src0(0), .src1(span), .src2(2 * span), .dst0(4 * span),
                                   .chain(1)));
        host[c].post(1, make_instr(`DBF_OP_INTT, .logn(logn), .src0(4 * span), .dst0(3 * span)));
        host[c].post(1, make_instr(`DBF_OP_INTT, .logn(logn), .src0(3 * span), .dst0(3 * span), .chain(1)));
        host[c].post(1, make_instr(`DBF_OP_KSIP, .logn(logn), .src0(0), .src1(span), .src2(3 * span),
                                   .dst0(2 * span), .dst1(4 * span), .csel(2)));
        host[c].post(1, make_instr(`DBF_OP_SUB, .logn(logn), .src0(4 * span), .src1(2 * span), .dst0(4 * span),
                                   .chain(1)));
        host[c].post(1, make_instr(`DBF_OP_INTT, .logn(logn), .src0(4 * span), .dst0(0)));

        // in place over limbs 5 to 7
        host[c].post(2, make_instr(`DBF_OP_NTT, .logn(logn), .src0(5 * span), .dst0(5 * span), .chain(1)));
        host[c].post(2, make_instr(`DBF_OP_MUL, .logn(logn), .src0(5 * span), .src1(6 * span), .dst0(5 * span),
                                   .csel(0)));
        host[c].post(2, make_instr(`DBF_OP_SUB, .logn(logn), .src0(6 * span), .src1(7 * span), .dst0(6 * span),
                                   .chain(1)));
        host[c].post(2, make_instr(`DBF_OP_INTT, .logn(logn), .src0(6 * span), .dst0(6 * span)));
        host[c].post(2, make_instr(`DBF_OP_SMUL, .logn(logn), .src0(7 * span), .dst0(7 * span),
                                   .imm($urandom() % group_q[c][0]), .chain(1)));
        host[c].post(2, make_instr(`DBF_OP_INTT, .logn(logn), .src0(7 * span), .dst0(7 * span)));
        host[c].post(2, make_instr(`DBF_OP_INTT, .logn(logn), .src0(5 * span), .dst0(5 * span), .chain(1)));
        host[c].post(2, make_instr(`DBF_OP_ADD, .logn(logn), .src0(6 * span), .src1(5 * span), .dst0(5 * span),
                                   .csel(1)));
        host[c].post(2, make_instr(`DBF_OP_NTT, .logn(logn), .src0(6 * span), .dst0(6 * span), .chain(1)));
        host[c].post(2, make_instr(`DBF_OP_KSIP, .logn(logn), .src0(6 * span), .src1(5 * span), .src2(7 * span),
                                   .dst0(6 * span), .dst1(7 * span), .acc(1), .csel(0)));
        host[c].post(2, make_instr(`DBF_OP_MAC, .logn(logn), .src0(5 * span), .src1(6 * span), .src2(7 * span),
                                   .dst0(7 * span), .chain(1)));
        host[c].post(2, make_instr(`DBF_OP_NTT, .logn(logn), .src0(7 * span), .dst0(7 * span)));
        for (int r = 0; r < 4; r++) host[c].doorbell(r);
        host[c].wait_quiet();
        host[c].replay();
      end
      for (int i = 0; i < 16; i++) begin
        checked.push_back(i * span);
        logns.push_back(logn);
      end
      finish_phase(c, checked, logns, $sformatf("chains under memory traffic at 2^%0d", logn));
    end
    expect_all_ok(c);
    hbm_read_ready_pct = 70;
    hbm_write_ready_pct = 70;
    hbm_valid_pct = 80;
  endtask

  // hybrid key switching: per limb and digit one KSIP with the uniform key half from KEYEXP
  task automatic test_keyswitch(int c);
    int limbs = 4;
    int sizes[2] = '{LOGN_MAX, LOGN_MIN};
    int digit_counts[2] = '{3, 5};
    int seed_buffer = host[c].num_buffers() - 1;
    bit present;
    host[c].setup(.ring_size_log2(6));
    require_unit(c, `DBF_UNIT_KXU, "key-expansion", present);
    if (!present) return;
    load_moduli(c, 0, 0, limbs);
    load_random(c, 0, seed_buffer, LOGN_MIN, 0);
    host[c].wait_quiet();
    host[c].replay();
    hbm_read_ready_pct = 35;
    hbm_write_ready_pct = 35;
    hbm_valid_pct = 45;

    foreach (sizes[s]) begin
      int logn = sizes[s];
      int span = buffers_of(logn);
      int digits = digit_counts[s];
      for (int first = 0; first < limbs; first += 2) begin
        int checked[$];
        int logns[$];
        for (int k = 0; k < 2; k++) begin
          int limb = first + k;
          int ring = k;
          int base = 6 * k * span;
          int streamed = (12 + k) * span;
          int keyexp_csel = limb % 2 ? `DBF_CSEL_SRC1 : `DBF_CSEL_SRC2;
          longint unsigned addr;

          // digit and loaded key half alternate between two buffers each
          for (int j = 0; j < digits; j++) begin
            int digit_buffer = base + (2 + j % 2) * span;
            int key_buffer = base + (4 + j % 2) * span;
            load_random(c, ring, digit_buffer, logn, limb, 0);
            load_random(c, ring, key_buffer, logn, limb, 0);
            host[c].post(ring, make_instr(`DBF_OP_KEYEXP, .logn(logn), .modulus(limb), .src0(seed_buffer),
                                          .dst0(streamed), .imm(keyexp_imm(16'h4b53, j, limb)), .chain(1)));
            host[c].post(ring, make_instr(`DBF_OP_KSIP, .logn(logn), .modulus(limb), .src0(digit_buffer),
                                          .src1(keyexp_csel == `DBF_CSEL_SRC1 ? streamed : key_buffer),
                                          .src2(keyexp_csel == `DBF_CSEL_SRC2 ? streamed : key_buffer),
                                          .dst0(base), .dst1(base + span), .acc(j != 0), .csel(keyexp_csel)));
            host[c].doorbell(ring);
          end
          store_limb(c, ring, base, logn, addr);
          store_limb(c, ring, base + span, logn, addr);
          checked.push_back(base);
          checked.push_back(base + span);
          logns.push_back(logn);
          logns.push_back(logn);
        end
        finish_phase(c, checked, logns, $sformatf("key switch over %0d digits at 2^%0d, limbs %0d and %0d", digits,
                                                 logn, first, first + 1));
      end
    end
    expect_all_ok(c);
    hbm_read_ready_pct = 70;
    hbm_write_ready_pct = 70;
    hbm_valid_pct = 80;
  endtask

  // rescale of both polynomials of a ciphertext in evaluation form, dropping its last limb
  task automatic test_rescale(int c);
    int sizes[2] = '{LOGN_MAX, LOGN_MIN};
    int limb_counts[2] = '{5, 8};
    host[c].setup(.ring_size_log2(6));
    load_moduli(c, 0, 0, 8);
    hbm_read_ready_pct = 50;
    hbm_write_ready_pct = 50;
    hbm_valid_pct = 60;
    foreach (sizes[s]) begin
      int logn = sizes[s];
      int span = buffers_of(logn);
      int limbs = limb_counts[s];
      int last = limbs - 1;
      int checked[$];
      int logns[$];
      for (int p = 0; p < 2; p++) begin
        for (int i = 0; i < limbs; i++) load_random(c, p, (p * limbs + i) * span, logn, i, 0);
        host[c].doorbell(p);
      end

      // the first polynomial streams INTT into RESCALE, the second RESCALE into NTT
      for (int p = 0; p < 2; p++) begin
        int dropped = (p * limbs + last) * span;
        host[c].post(p, make_instr(`DBF_OP_INTT, .logn(logn), .modulus(last), .src0(dropped), .dst0(dropped)));
        for (int i = 0; i < last; i++) begin
          int limb = (p * limbs + i) * span;
          int unsigned factor = inverse_mod(group_q[c][last], group_q[c][i]);
          host[c].post(p, make_instr(`DBF_OP_INTT, .logn(logn), .modulus(i), .src0(limb), .dst0(limb),
                                     .chain(p == 0)));
          host[c].post(p, make_instr(`DBF_OP_RESCALE, .logn(logn), .modulus(i), .src0(limb), .src1(dropped),
                                     .dst0(limb), .imm(factor), .aux(last), .chain(p == 1)));
          host[c].post(p, make_instr(`DBF_OP_NTT, .logn(logn), .modulus(i), .src0(limb), .dst0(limb)));
        end
        host[c].doorbell(p);
      end
      for (int i = 0; i < 2 * limbs; i++) begin
        checked.push_back(i * span);
        logns.push_back(logn);
      end
      finish_phase(c, checked, logns, $sformatf("rescale of %0d limbs at 2^%0d", limbs, logn));

      // the rescaled limbs leave through memory
      for (int p = 0; p < 2; p++) begin
        for (int i = 0; i < last; i++) begin
          longint unsigned addr;
          store_limb(c, 2 + p, (p * limbs + i) * span, logn, addr);
        end
      end
      finish_phase(c, '{}, '{}, $sformatf("rescaled limbs stored at 2^%0d", logn));
    end
    expect_all_ok(c);
    hbm_read_ready_pct = 70;
    hbm_write_ready_pct = 70;
    hbm_valid_pct = 80;
  endtask
