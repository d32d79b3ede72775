  // a chained RESCALE whose q and dropped p differ widely in size, streamed into NTT
  task automatic test_chain_rescale(int c);
    int unsigned small_q = 32'd14889473;
    int unsigned large_q;
    int sizes[2] = '{LOGN_MAX, LOGN_MIN};
    host[c].setup(.ring_size_log2(6));
    load_given_modulus(c, 0, 0, small_q);
    do large_q = random_prime(root_log2()); while (large_q < 32'h6000_0000);
    load_given_modulus(c, 0, 1, large_q);

    foreach (sizes[s]) begin
      int logn = sizes[s];
      int span = buffers_of(logn);
      int checked[$];
      int logns[$];

      // each modulus in turn is q, the other the dropped p
      for (int m = 0; m < 2; m++) begin
        int base = 8 * m * span;
        int unsigned factor = inverse_mod(group_q[c][1-m], group_q[c][m]);
        load_random(c, m, base, logn, m, 0);
        load_random(c, m, base + span, logn, 1 - m, 0);
        for (int k = 0; k < 3; k++) begin
          host[c].post(m, make_instr(`DBF_OP_RESCALE, .logn(logn), .modulus(m), .src0(base), .src1(base + span),
                                     .dst0(base + (2 + k) * span), .imm(factor), .aux(1 - m), .chain(1)));
          host[c].post(m, make_instr(k == 1 ? `DBF_OP_INTT : `DBF_OP_NTT, .logn(logn), .modulus(m),
                                     .src0(base + (2 + k) * span), .dst0(base + (2 + k) * span)));
          checked.push_back(base + (2 + k) * span);
          logns.push_back(logn);
        end
        host[c].doorbell(m);
      end
      finish_phase(c, checked, logns, $sformatf("chained rescale at 2^%0d", logn));
    end
    expect_all_ok(c);
  endtask

  // x = INTT(x) chained into KSIP with ACC on SRC2, in place, while older transforms hold the NTT
  task automatic test_chain_inplace_ksip(int c);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    int x = 0;
    int y = span;
    int busy = 2 * span;
    host[c].setup(.ring_size_log2(6));
    load_moduli(c, 0, 0, 1);

    for (int round = 0; round < 4; round++) begin
      int ring = round % 4;
      load_random(c, ring, x, logn, 0, 0);
      load_random(c, ring, y, logn, 0, 0);
      load_random(c, ring, busy, logn, 0, 0);
      for (int k = 0; k < round; k++)
        host[c].post(ring, make_instr(k % 2 ? `DBF_OP_INTT : `DBF_OP_NTT, .logn(logn), .src0(busy), .dst0(busy)));
      host[c].post(ring, make_instr(`DBF_OP_INTT, .logn(logn), .src0(x), .dst0(x), .chain(1)));
      host[c].post(ring, make_instr(`DBF_OP_KSIP, .logn(logn), .src0(x), .src1(x), .src2(x), .dst0(x), .dst1(y),
                                    .acc(1), .csel(`DBF_CSEL_SRC2)));
      host[c].doorbell(ring);
      finish_phase(c, '{x, y, busy}, '{logn, logn, logn}, $sformatf("in-place INTT into KSIP, round %0d", round));
    end
    expect_all_ok(c);
  endtask
