  function automatic int scratch_primes(int beta, int logn);
    int count = 1;
    while (31 * count <= 2 * beta + logn + 1) count++;
    return count;
  endfunction

  // 31-bit primes for the scratch moduli, NTT-friendly at every size of the build
  task automatic load_scratch_moduli(int c, int first, int count);
    for (int i = 0; i < count; i++) begin
      int unsigned q;
      do begin
        q = ($urandom() & 32'h7fff_ffff) | 32'h4000_0000;
        q = (q >> root_log2() << root_log2()) | 1;
      end while (!is_prime(q));
      host[c].load_modulus(0, first + i, make_modulus(q, root_log2()));
      group_q[c][first+i] = q;
    end
    host[c].wait_quiet();
    host[c].replay();
  endtask

  task automatic load_power_of_two(int c, int ring, int buffer, int logn, int beta);
    load_bounded(c, ring, buffer, logn, beta == 0 ? 64'h8000_0000 : 64'd1 << beta);
  endtask

  // lift, recovery of the lifted limbs and recovery of random residues at one beta and size
  task automatic p2u_lift_recover(int c, int ring, int logn, int beta);
    int span = buffers_of(logn);
    int m = scratch_primes(beta, logn);
    int lifted = span;
    int residues = (1 + m) * span;
    int back = (1 + 2 * m) * span;
    int recovered = (2 + 2 * m) * span;
    int checked[$];
    int sizes[$];
    load_power_of_two(c, ring, 0, logn, beta);
    for (int i = 0; i < m; i++) load_random(c, ring, residues + i * span, logn, i, 0);
    // at beta 0 nothing moves, so the destinations keep what was loaded
    if (beta == 0) begin
      load_random(c, ring, lifted, logn, 0, 0);
      load_random(c, ring, back, logn, 0, 0);
      load_random(c, ring, recovered, logn, 0, 0);
    end
    host[c].post(ring, make_instr(`DBF_OP_P2LIFT, .logn(logn), .src0(0), .dst0(lifted), .imm(beta)));
    host[c].post(ring, make_instr(`DBF_OP_P2RECOVER, .logn(logn), .src0(lifted), .dst0(back), .imm(beta)));
    host[c].post(ring, make_instr(`DBF_OP_P2RECOVER, .logn(logn), .src0(residues), .dst0(recovered), .imm(beta)));
    host[c].doorbell(ring);
    for (int i = 0; i < m; i++) checked.push_back(lifted + i * span);
    checked.push_back(back);
    checked.push_back(recovered);
    foreach (checked[i]) sizes.push_back(logn);
    finish_phase(c, checked, sizes, $sformatf("lift and recovery at beta %0d and 2^%0d", beta, logn));
  endtask

  // lifts over their own source or with the source in their last limb, then
  // recoveries over their first limb, the last one giving back the first source
  task automatic p2u_in_place(int c, int ring, int logn, int beta);
    int span = buffers_of(logn);
    int m = scratch_primes(beta, logn);
    int over = 0;
    int under = 3 * span;
    int residues = 6 * span;
    int checked[$];
    int sizes[$];
    string what = $sformatf("in place at beta %0d and 2^%0d", beta, logn);
    load_power_of_two(c, ring, over, logn, beta);
    load_power_of_two(c, ring, under + (m - 1) * span, logn, beta);
    for (int i = 0; i < m; i++) load_random(c, ring, residues + i * span, logn, i, 0);
    host[c].post(ring, make_instr(`DBF_OP_P2LIFT, .logn(logn), .src0(over), .dst0(over), .imm(beta)));
    host[c].post(ring, make_instr(`DBF_OP_P2LIFT, .logn(logn), .src0(under + (m - 1) * span), .dst0(under),
                                  .imm(beta)));
    host[c].post(ring, make_instr(`DBF_OP_P2RECOVER, .logn(logn), .src0(residues), .dst0(residues),
                                  .imm(beta)));
    host[c].doorbell(ring);
    for (int i = 0; i < m; i++) begin
      checked.push_back(over + i * span);
      checked.push_back(under + i * span);
      checked.push_back(residues + i * span);
    end
    foreach (checked[i]) sizes.push_back(logn);
    finish_phase(c, checked, sizes, what);

    host[c].post(ring, make_instr(`DBF_OP_P2RECOVER, .logn(logn), .src0(over), .dst0(over), .imm(beta)));
    host[c].doorbell(ring);
    finish_phase(c, checked, sizes, $sformatf("%s, recovered", what));
  endtask

  // the in-place cases at the smallest size on two and three scratch primes
  task automatic test_p2u_in_place(int c);
    host[c].setup();
    load_scratch_moduli(c, 0, 3);
    p2u_in_place(c, 1, LOGN_MIN, 15);
    p2u_in_place(c, 2, LOGN_MIN, 31);
    expect_all_ok(c);
  endtask

  // a product of two power-of-two limbs through lift, NTT, MUL, INTT and recovery
  task automatic p2u_product(int c, int ring, int logn, int beta);
    int span = buffers_of(logn);
    int m = scratch_primes(beta, logn);
    int a = 0;
    int b = span;
    int lifted_a = 2 * span;
    int lifted_b = (2 + m) * span;
    int product = (2 + 2 * m) * span;
    int result = (2 + 3 * m) * span;
    int checked[$];
    int sizes[$];
    load_power_of_two(c, ring, a, logn, beta);
    load_power_of_two(c, ring, b, logn, beta);
    host[c].post(ring, make_instr(`DBF_OP_P2LIFT, .logn(logn), .src0(a), .dst0(lifted_a), .imm(beta)));
    host[c].post(ring, make_instr(`DBF_OP_P2LIFT, .logn(logn), .src0(b), .dst0(lifted_b), .imm(beta)));
    for (int i = 0; i < m; i++) begin
      host[c].post(ring, make_instr(`DBF_OP_NTT, .logn(logn), .modulus(i), .src0(lifted_a + i * span),
                                    .dst0(lifted_a + i * span)));
      host[c].post(ring, make_instr(`DBF_OP_NTT, .logn(logn), .modulus(i), .src0(lifted_b + i * span),
                                    .dst0(lifted_b + i * span)));
      host[c].post(ring, make_instr(`DBF_OP_MUL, .logn(logn), .modulus(i), .src0(lifted_a + i * span),
                                    .src1(lifted_b + i * span), .dst0(product + i * span)));
      host[c].post(ring, make_instr(`DBF_OP_INTT, .logn(logn), .modulus(i), .src0(product + i * span),
                                    .dst0(product + i * span)));
    end
    host[c].post(ring, make_instr(`DBF_OP_P2RECOVER, .logn(logn), .src0(product), .dst0(result), .imm(beta)));
    host[c].doorbell(ring);
    for (int i = 0; i < 3 * m + 1; i++) begin
      checked.push_back(lifted_a + i * span);
      sizes.push_back(logn);
    end
    finish_phase(c, checked, sizes, $sformatf("power-of-two product at beta %0d and 2^%0d", beta, logn));
  endtask

  // P2LIFT into NTT and INTT into P2RECOVER while loads and stores keep the memory busy
  task automatic p2u_chains(int c, int logn, int beta);
    int span = buffers_of(logn);
    int checked[$];
    int sizes[$];
    longint unsigned addr;
    hbm_read_ready_pct = 30;
    hbm_write_ready_pct = 30;
    hbm_valid_pct = 40;
    load_power_of_two(c, 1, 0, logn, beta);
    load_power_of_two(c, 1, span, logn, beta);
    load_random(c, 1, 6 * span, logn, 0, 0);
    for (int i = 0; i < 4; i++) begin
      load_random(c, 2 + i % 2, (8 + i) * span, logn, 1, 0);
      host[c].post(2 + i % 2, make_instr(`DBF_OP_STORE, .logn(logn), .src0(6 * span),
                                         .addr(alloc(c, 64'd4 << logn, 1024))));
    end
    host[c].post(1, make_instr(`DBF_OP_P2LIFT, .logn(logn), .src0(0), .dst0(15 * span), .imm(beta), .chain(1)));
    host[c].post(1, make_instr(`DBF_OP_NTT, .logn(logn), .src0(15 * span), .dst0(2 * span), .csel(0)));
    host[c].post(1, make_instr(`DBF_OP_P2LIFT, .logn(logn), .src0(span), .dst0(15 * span), .imm(beta), .chain(1)));
    host[c].post(1, make_instr(`DBF_OP_NTT, .logn(logn), .src0(15 * span), .dst0(3 * span), .csel(0)));
    host[c].post(1, make_instr(`DBF_OP_MUL, .logn(logn), .src0(2 * span), .src1(3 * span), .dst0(4 * span)));
    host[c].post(1, make_instr(`DBF_OP_INTT, .logn(logn), .src0(4 * span), .dst0(4 * span), .chain(1)));
    host[c].post(1, make_instr(`DBF_OP_P2RECOVER, .logn(logn), .src0(4 * span), .dst0(5 * span), .imm(beta),
                               .csel(0)));
    host[c].post(1, make_instr(`DBF_OP_NTT, .logn(logn), .src0(6 * span), .dst0(6 * span), .chain(1)));
    host[c].post(1, make_instr(`DBF_OP_P2RECOVER, .logn(logn), .src0(6 * span), .dst0(7 * span), .imm(1),
                               .csel(0)));
    for (int r = 1; r < 4; r++) host[c].doorbell(r);
    for (int i = 2; i < 12; i++) begin
      checked.push_back(i * span);
      sizes.push_back(logn);
    end
    finish_phase(c, checked, sizes, $sformatf("power-of-two chains at beta %0d and 2^%0d", beta, logn));
    hbm_read_ready_pct = 70;
    hbm_write_ready_pct = 70;
    hbm_valid_pct = 80;
  endtask

  // SOFT_RESET while lifts run, a doorbell held to the first cycle after it, then clean lifts
  task automatic p2u_soft_reset(int c);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    int lifts = 16;
    int issued = p2u_issued[c];
    int done = p2u_done[c];
    int waited = 0;
    bit [31:0] value;
    for (int i = 0; i < lifts; i++)
      host[c].post(i % 4, make_instr(`DBF_OP_P2LIFT, .logn(logn), .src0((i % 2) * span),
                                     .dst0((2 + 3 * (i % 4)) * span), .imm(31)));
    for (int r = 0; r < 4; r++) host[c].doorbell(r);
    while (p2u_issued[c] == issued && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    host[c].write_reg(`DBF_R_CTRL, 32'h0000_000e);
    check(p2u_issued[c] > issued && p2u_done[c] - done < lifts,
          $sformatf("cluster %0d SOFT_RESET lands with %0d of %0d lifts finished", c, p2u_done[c] - done, lifts));
    host[c].read_reg(`DBF_R_STATUS, value);
    check(value[1] == 1, $sformatf("cluster %0d STATUS.COMPUTE_RESET during SOFT_RESET", c));
    host[c].write_reg(host[c].ring_reg(0, `DBF_RR_TAIL), 0);
    host[c].read_reg(`DBF_R_STATUS, value);
    check(value[1] == 0 && value[14:8] == 0,
          $sformatf("cluster %0d doorbell held until the reset ends, window empty (STATUS 0x%08x)", c, value));
    host[c].read_reg(host[c].ring_reg(0, `DBF_RR_HEAD), value);
    check(value[15:0] == 0, $sformatf("cluster %0d ring 0 HEAD is zero after SOFT_RESET", c));

    host[c].forget();
    dbf_model_reset(host[c].model, 1);
    host[c].mem_sync_from_hbm();
    host[c].setup();
    load_scratch_moduli(c, 0, 3);
    p2u_lift_recover(c, 1, logn, 31);
  endtask

  task automatic test_p2u(int c);
    int betas[4] = '{0, 1, 30, 31};
    int sizes[2] = '{LOGN_MIN, LOGN_MAX};
    int chain_beta = (29 - LOGN_MAX) / 2;
    int span = buffers_of(LOGN_MAX);
    host[c].setup();
    load_scratch_moduli(c, 0, 3);
    foreach (sizes[s]) foreach (betas[b]) p2u_lift_recover(c, (s + b) % 4, sizes[s], betas[b]);
    p2u_in_place(c, 1, LOGN_MIN, 15);
    p2u_in_place(c, 2, LOGN_MAX, 31);
    p2u_product(c, 1, LOGN_MIN, 31);
    p2u_product(c, 2, LOGN_MAX, 30);
    p2u_product(c, 3, LOGN_MAX, 1);

    expect_failure(c, 1, make_instr(`DBF_OP_P2LIFT, .logn(LOGN_MAX), .src0(0), .dst0(span), .imm(32)),
                   `DBF_ST_BETA_RANGE, "P2LIFT beta of 32");
    expect_failure(c, 1, make_instr(`DBF_OP_P2RECOVER, .logn(LOGN_MAX), .src0(span), .dst0(0), .imm(32)),
                   `DBF_ST_BETA_RANGE, "P2RECOVER beta of 32");
    expect_failure(c, 1, make_instr(`DBF_OP_P2LIFT, .logn(LOGN_MAX), .modulus(NUM_MODULI - 2), .src0(0),
                                    .dst0(span), .imm(31)), `DBF_ST_ILLEGAL_FIELD, "P2LIFT moduli past the table");
    expect_failure(c, 1, make_instr(`DBF_OP_P2RECOVER, .logn(LOGN_MAX), .modulus(1), .src0(span), .dst0(0),
                                    .imm(31)), `DBF_ST_MOD_NOT_LOADED, "P2RECOVER modulus not loaded");

    p2u_chains(c, LOGN_MAX, chain_beta);
    expect_pair_failure(c, 1, make_instr(`DBF_OP_P2LIFT, .logn(LOGN_MAX), .src0(0), .dst0(span), .imm(0),
                                         .chain(1)),
                        make_instr(`DBF_OP_NTT, .logn(LOGN_MAX), .src0(span), .dst0(2 * span)), "P2LIFT at beta 0 into NTT");
    expect_pair_failure(c, 1, make_instr(`DBF_OP_NTT, .logn(LOGN_MAX), .src0(0), .dst0(span), .chain(1)),
                        make_instr(`DBF_OP_P2RECOVER, .logn(LOGN_MAX), .src0(span), .dst0(2 * span), .imm(0)),
                        "NTT into P2RECOVER at beta 0");
    expect_pair_failure(c, 1, make_instr(`DBF_OP_P2LIFT, .logn(LOGN_MAX), .src0(0), .dst0(span), .imm(chain_beta + 1),
                                         .chain(1)),
                        make_instr(`DBF_OP_NTT, .logn(LOGN_MAX), .src0(span), .dst0(2 * span)),
                        "P2LIFT on two scratch primes into NTT");
    p2u_soft_reset(c);
    expect_all_ok(c);
  endtask

  // a placement that decode rejects leaves every buffer it names as it was
  task automatic p2u_rejected(int c, instr_t instr, int first, int count, int logn, string what);
    expect_failure(c, 1, instr, `DBF_ST_OVERLAP, what);
    for (int b = first; b < first + count; b += buffers_of(logn))
      host[c].compare_buffer(b, logn, $sformatf("%s, buffer %0d", what, b));
  endtask

  task automatic p2u_accepted(int c, instr_t instr, int first, int count, int logn, string what);
    int checked[$];
    int sizes[$];
    longint unsigned addr;
    host[c].post(1, instr);
    for (int b = first; b < first + count; b += buffers_of(logn)) begin
      host[c].post(1, make_instr(`DBF_OP_STORE, .logn(logn), .src0(b), .addr(alloc(c, 64'd4 << logn, 1024))));
      checked.push_back(b);
      sizes.push_back(logn);
    end
    host[c].doorbell(1);
    finish_phase(c, checked, sizes, what);
  endtask

  // destinations over a source at another offset, at a size whose limb spans two buffers
  task automatic test_p2u_overlap(int c);
    int logn = LOGN_MIN + 1;
    int span = buffers_of(logn);
    int beta = 31;
    int m = scratch_primes(beta, logn);
    int source = 8 * span;
    int lifted = 20 * span;
    host[c].setup();
    load_scratch_moduli(c, 0, 3);

    // P2LIFT rejected
    for (int b = source - 2 * span; b < source + (m + 1) * span; b += span) load_random(c, 1, b, logn, 0, 0);
    load_power_of_two(c, 1, source, logn, beta);
    host[c].doorbell(1);
    finish_phase(c, '{source}, '{logn}, "P2LIFT source");
    p2u_rejected(c, make_instr(`DBF_OP_P2LIFT, .logn(logn), .src0(source), .dst0(source + 1), .imm(beta)),
                 source - 2 * span, (m + 3) * span, logn, "P2LIFT one buffer above its source");
    p2u_rejected(c, make_instr(`DBF_OP_P2LIFT, .logn(logn), .src0(source), .dst0(source - 1), .imm(beta)),
                 source - 2 * span, (m + 3) * span, logn, "P2LIFT one buffer below its source");

    // P2LIFT accepted, the source on each destination limb and just clear of them
    for (int k = 0; k <= m; k++) begin
      int destination = k < m ? source - k * span : source + span;
      load_power_of_two(c, 1, source, logn, beta);
      p2u_accepted(c, make_instr(`DBF_OP_P2LIFT, .logn(logn), .src0(source), .dst0(destination), .imm(beta)),
                   destination, m * span, logn,
                   k < m ? $sformatf("P2LIFT with its source on limb %0d", k) : "P2LIFT beside its source");
    end

    // P2RECOVER rejected
    load_power_of_two(c, 1, source, logn, beta);
    load_random(c, 1, lifted - span, logn, 0, 0);
    load_random(c, 1, lifted + m * span, logn, 0, 0);
    host[c].post(1, make_instr(`DBF_OP_P2LIFT, .logn(logn), .src0(source), .dst0(lifted), .imm(beta)));
    host[c].doorbell(1);
    finish_phase(c, '{lifted, lifted + span, lifted + 2 * span}, '{logn, logn, logn}, "P2RECOVER sources");
    p2u_rejected(c, make_instr(`DBF_OP_P2RECOVER, .logn(logn), .src0(lifted), .dst0(lifted + 1), .imm(beta)),
                 lifted, m * span, logn, "P2RECOVER one buffer above its first source");
    p2u_rejected(c, make_instr(`DBF_OP_P2RECOVER, .logn(logn), .src0(lifted), .dst0(lifted - 1), .imm(beta)),
                 lifted - span, (m + 1) * span, logn, "P2RECOVER one buffer below its first source");

    // P2RECOVER accepted, over each source limb and just clear of them
    for (int k = 0; k <= m; k++) begin
      int destination = k < m ? lifted + k * span : lifted + m * span;
      if (k != 0) begin
        host[c].post(1, make_instr(`DBF_OP_P2LIFT, .logn(logn), .src0(source), .dst0(lifted), .imm(beta)));
        host[c].doorbell(1);
        finish_phase(c, '{lifted}, '{logn}, "P2RECOVER sources again");
      end
      p2u_accepted(c, make_instr(`DBF_OP_P2RECOVER, .logn(logn), .src0(lifted), .dst0(destination), .imm(beta)),
                   destination, span, logn,
                   k < m ? $sformatf("P2RECOVER over source limb %0d", k) : "P2RECOVER beside its sources");
    end
    host[c].compare_buffer(source, logn, "P2RECOVER source kept");
    expect_all_ok(c);
  endtask
