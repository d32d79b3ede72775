  // KSIP with SRC2 on DST0 just behind work that reads the scratchpad in every cycle and ranks
  // ahead of the element-wise unit: a split MATMUL, or transforms of other limbs
  task automatic test_ksip_busy(int c);
    int k = 74;
    int m = 12;
    int sizes[2] = '{LOGN_MAX, LOGN_MIN};
    int wide = buffers_of(LOGN_MAX);
    int product_dst = buffers_of_rows(k);
    int first = (product_dst + buffers_of_rows(m) + wide - 1) / wide * wide;
    longint unsigned amax = 32'h7fff_ffff;
    longint unsigned bmax = bmax_below_bound(k, amax);
    int weight[];
    bit present;
    host[c].setup(.ring_size_log2(6));
    require_unit(c, `DBF_UNIT_MSA, "array", present);
    if (!present) return;
    load_moduli(c, 0, 0, 1);
    check(first + 10 * wide <= host[c].num_buffers(), $sformatf("cluster %0d busy-read limbs fit", c));

    // the weights stay in the row register file, so the staging rows can be reused
    random_weights(weight, k, m, bmax);
    stage_weights(c, 0, weight, k, m, 1, 0);
    host[c].doorbell(0);
    host[c].wait_quiet();
    host[c].replay();
    load_rows(c, 0, 0, k, data_bound(amax));
    host[c].doorbell(0);
    host[c].wait_quiet();
    host[c].replay();

    foreach (sizes[s]) begin
      int logn = sizes[s];
      int span = buffers_of(logn);
      int a = first;
      int b = first + wide;
      int shared = first + 2 * wide;
      int d = first + 3 * wide;
      int other = first + 4 * wide;
      for (int acc = 0; acc < 2; acc++) begin
        for (int lead = 0; lead < 2; lead++) begin
          int checked[$];
          int logns[$];
          int ring = (2 * acc + lead) % 4;
          longint unsigned addr;
          string what = $sformatf("KSIP ACC %0d with SRC2 on DST0 at 2^%0d behind %s", acc, logn,
                                  lead == 0 ? "a split MATMUL" : "transforms");
          load_random(c, ring, a, logn, 0, 0);
          load_random(c, ring, b, logn, 0, 0);
          load_random(c, ring, shared, logn, 0, 0);
          load_random(c, ring, d, logn, 0, 0);
          for (int t = 0; t < 3; t++) load_random(c, ring, other + t * span, logn, 0, 0);
          host[c].doorbell(ring);
          host[c].wait_quiet();
          host[c].replay();

          if (lead == 0) begin
            host[c].post(ring, array_instr(`DBF_OP_MATMUL, .src0(0), .dst0(product_dst), .k(k), .m(m), .amax(amax),
                                           .bmax(bmax), .split(1)));
          end else begin
            for (int t = 0; t < 3; t++)
              host[c].post(ring, make_instr(t % 2 ? `DBF_OP_INTT : `DBF_OP_NTT, .logn(logn),
                                            .src0(other + t * span), .dst0(other + (3 + t) * span)));
          end
          host[c].post(ring, make_instr(`DBF_OP_KSIP, .logn(logn), .src0(a), .src1(b), .src2(shared), .dst0(shared),
                                        .dst1(d), .acc(acc)));
          addr = alloc(c, host[c].limb_bytes(logn), 1024);
          host[c].post(ring, make_instr(`DBF_OP_STORE, .logn(logn), .src0(d), .addr(addr)));
          host[c].doorbell(ring);
          checked = '{a, b, shared, d};
          logns = '{logn, logn, logn, logn};
          if (lead == 1) begin
            for (int t = 0; t < 3; t++) begin
              checked.push_back(other + (3 + t) * span);
              logns.push_back(logn);
            end
          end
          finish_phase(c, checked, logns, what);
          if (lead == 0) host[c].compare_rows(product_dst * host[c].rows_per_buffer(), m, what);
        end
      end
    end
    expect_all_ok(c);
  endtask

  // closures of a clock gate between two cycles, from its enabled-cycle stamps
  function automatic int gate_closures(int c, string gate, longint unsigned first, longint unsigned last);
    int count = 0;
    longint unsigned previous = 0;
    bit seen = 0;
    if (!gate_stamps[c].exists(gate)) return 0;
    foreach (gate_stamps[c][gate][i]) begin
      longint unsigned stamp = gate_stamps[c][gate][i];
      if (stamp < first || stamp > last) continue;
      if (seen && stamp > previous + 1) count++;
      previous = stamp;
      seen = 1;
    end
    return count;
  endfunction

  // closures of a gate that began while another gate was enabled
  function automatic int gate_closures_beside(int c, string gate, string other, longint unsigned first,
                                              longint unsigned last);
    longint unsigned starts[$];
    longint unsigned previous = 0;
    bit seen = 0;
    int count = 0;
    int next = 0;
    if (!gate_stamps[c].exists(gate) || !gate_stamps[c].exists(other)) return 0;
    foreach (gate_stamps[c][gate][i]) begin
      longint unsigned stamp = gate_stamps[c][gate][i];
      if (stamp < first || stamp > last) continue;
      if (seen && stamp > previous + 1) starts.push_back(previous + 1);
      previous = stamp;
      seen = 1;
    end
    foreach (gate_stamps[c][other][i]) begin
      longint unsigned stamp = gate_stamps[c][other][i];
      while (next < starts.size() && starts[next] < stamp) next++;
      if (next == starts.size()) break;
      if (starts[next] == stamp) count++;
    end
    return count;
  endfunction

  // waits for the records of a ring's instructions, named by their post order
  task automatic wait_posted(int c, int ring, int orders[$], int unsigned limit_cycles, string what);
    longint unsigned start = cycle;
    forever begin
      bit waiting = 0;
      host[c].collect();
      foreach (host[c].pending[ring][i]) begin
        foreach (orders[k]) if (host[c].pending[ring][i].order == orders[k]) waiting = 1;
      end
      if (!waiting) break;
      if (cycle - start > limit_cycles) begin
        check(0, $sformatf("cluster %0d %s finishes within %0d cycles", c, what, limit_cycles));
        host[c].report();
        host[c].dump_pending();
        $fatal(1, "cluster %0d hung", c);
      end
      repeat (32) @(posedge clk);
    end
  endtask

  // one chained pair of the gated test: 0 P2LIFT into NTT, 1 transform into P2RECOVER,
  // 2 KEYEXP into SMUL, 3 ADD into a transform
  task automatic post_gated_pair(int c, int ring, int kind, int seed_buffer, int modulus = -1, int logn = 0);
    int wide = buffers_of(LOGN_MAX);
    int a;
    int d;
    int beta = 1 + $urandom() % 10;
    bit [7:0] transform = $urandom() % 2 ? `DBF_OP_INTT : `DBF_OP_NTT;
    instr_t producer;
    instr_t consumer;
    if (modulus < 0) modulus = $urandom() % 2;
    if (logn == 0) logn = LOGN_MIN + $urandom() % 4;
    a = (7 * modulus + $urandom() % 4) * wide;
    d = (7 * modulus + 3 + $urandom() % 4) * wide;
    case (kind)
      0: begin
        producer = make_instr(`DBF_OP_P2LIFT, .logn(logn), .modulus(modulus), .src0(a), .dst0(d), .imm(beta),
                              .chain(1));
        consumer = make_instr(`DBF_OP_NTT, .logn(logn), .modulus(modulus), .src0(d), .dst0(d));
      end
      1: begin
        producer = make_instr(transform, .logn(logn), .modulus(modulus), .src0(a), .dst0(d), .chain(1));
        consumer = make_instr(`DBF_OP_P2RECOVER, .logn(logn), .modulus(modulus), .src0(d), .dst0(d), .imm(beta));
      end
      2: begin
        producer = make_instr(`DBF_OP_KEYEXP, .logn(logn), .modulus(modulus), .src0(seed_buffer), .dst0(d),
                              .imm($urandom()), .chain(1));
        consumer = make_instr(`DBF_OP_SMUL, .logn(logn), .modulus(modulus), .src0(d), .dst0(d),
                              .imm($urandom() % group_q[c][modulus]));
      end
      default: begin
        producer = make_instr(`DBF_OP_ADD, .logn(logn), .modulus(modulus), .src0(a), .src1(d), .dst0(a), .chain(1));
        consumer = make_instr(transform, .logn(logn), .modulus(modulus), .src0(a), .dst0(d));
      end
    endcase
    host[c].post(ring, producer);
    host[c].post(ring, consumer);
  endtask

  // Chained P2LIFT into NTT from two rings beside the other chained paths, with the unit
  // clock gates enabled. The pairs go in rounds, each ending its power-of-two work with a
  // P2LIFT pair just behind an ADD chained into a transform, so the NTT can still be taking
  // older rows when the lift is done. Only other chained pairs follow, and the next round
  // waits for the records of that pair, so the power-of-two gate can close while the lift's
  // last rows wait at the stream switch.
  task automatic test_chain_gated(int c, int pairs);
    int limbs = 16;
    int wide = buffers_of(LOGN_MAX);
    int seed_buffer = (limbs - 1) * wide;
    int counts[4] = '{0, 0, 0, 0};
    int posted = 0;
    int rounds = 0;
    longint unsigned first;
    longint unsigned last;
    int closures;
    int beside;
    bit present;
    bit [31:0] value;
    hbm_read_ready_pct = 50;
    hbm_write_ready_pct = 50;
    hbm_valid_pct = 60;
    host[c].setup(.ring_size_log2(6));
    require_unit(c, `DBF_UNIT_KXU, "key-expansion", present);
    if (!present) return;
    require_unit(c, `DBF_UNIT_P2U, "power-of-two", present);
    if (!present) return;
    host[c].read_reg(`DBF_R_CTRL, value);
    check(value[3], $sformatf("cluster %0d CTRL.GATE_ENABLE is set (0x%08x)", c, value));
    load_moduli(c, 0, 0, 2);

    // limbs 0 to 6 hold residues mod entry 0, limbs 7 to 13 mod entry 1, limb 15 the seed
    for (int i = 0; i < limbs; i++) load_random(c, i % 2, i * wide, LOGN_MAX, i / 7 == 1 ? 1 : 0, 0);
    for (int r = 0; r < 2; r++) host[c].doorbell(r);
    host[c].wait_quiet();
    host[c].replay();

    gate_record[c] = 1;
    first = cycle;
    while (posted < pairs) begin
      int lead = 1 + $urandom() % 3;
      int trail = 1 + $urandom() % 3;
      int lift_ring = $urandom() % 2;
      int lift_modulus = $urandom() % 2;
      int lift[$];

      // lead pairs, the last an ADD into a transform of the largest size
      if (lead > pairs - posted - 1) lead = pairs - posted - 1;
      for (int i = 0; i < lead; i++) begin
        int pick = $urandom() % 100;
        int kind = pick < 20 ? 0 : pick < 45 ? 1 : pick < 65 ? 2 : 3;
        if (i == lead - 1) post_gated_pair(c, $urandom() % 2, 3, seed_buffer, lift_modulus ^ 1, LOGN_MAX);
        else post_gated_pair(c, $urandom() % 2, kind, seed_buffer);
        counts[i == lead - 1 ? 3 : kind]++;
        posted++;
      end

      // the lift takes limbs of the other modulus, so it never waits for that ADD to retire
      post_gated_pair(c, lift_ring, 0, seed_buffer, lift_modulus);
      lift = '{host[c].post_order - 2, host[c].post_order - 1};
      counts[0]++;
      posted++;

      // other chained paths only, until the next round
      for (int i = 0; i < trail && posted < pairs; i++) begin
        int kind = $urandom() % 100 < 40 ? 2 : 3;
        post_gated_pair(c, $urandom() % 2, kind, seed_buffer);
        counts[kind]++;
        posted++;
      end

      for (int r = 0; r < 2; r++) host[c].doorbell(r);
      wait_posted(c, lift_ring, lift, 40000, $sformatf("round %0d P2LIFT-to-NTT pair", rounds));
      rounds++;
    end
    for (int r = 0; r < 2; r++) begin
      host[c].post(r, make_instr(`DBF_OP_FENCE));
      host[c].doorbell(r);
    end
    host[c].wait_quiet(.limit_cycles(400000));
    last = cycle;
    gate_record[c] = 0;
    host[c].replay();
    for (int i = 0; i < limbs; i++)
      host[c].compare_buffer(i * wide, LOGN_MAX, $sformatf("gated chains limb %0d", i));
    host[c].compare_memory("gated chains");
    expect_all_ok(c);

    closures = gate_closures(c, unit_gate(`DBF_UNIT_P2U), first, last);
    beside = gate_closures_beside(c, unit_gate(`DBF_UNIT_P2U), unit_gate(`DBF_UNIT_EWU), first, last);
    $display("cluster %0d gated chains: %0d rounds, %0d P2LIFT-to-NTT, %0d transform-to-P2RECOVER, %0d KEYEXP-to-SMUL, %0d ADD-to-transform pairs, power-of-two gate closed %0d times in %0d cycles, %0d of them with the element-wise gate open",
             c, rounds, counts[0], counts[1], counts[2], counts[3], closures, last - first, beside);
    check(counts[0] != 0, $sformatf("cluster %0d ran chained P2LIFT pairs", c));
    check(closures != 0, $sformatf("cluster %0d power-of-two clock gate closed between pairs", c));
    check(beside != 0, $sformatf("cluster %0d power-of-two clock gate closed beside element-wise work", c));
    hbm_read_ready_pct = 70;
    hbm_write_ready_pct = 70;
    hbm_valid_pct = 80;
  endtask

  function automatic bit lane_test_known(string name);
    return name == "ksip_busy" || name == "chain_gated";
  endfunction

  task automatic lane_test(string name, int c);
    case (name)
      "ksip_busy": test_ksip_busy(c);
      "chain_gated": test_chain_gated(c, 120);
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

  task automatic run_lane_test(string name);
    fork
      lane_test(name, 0);
      lane_test(name, 1);
    join
  endtask
