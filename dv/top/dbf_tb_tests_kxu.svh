  function automatic int unsigned keyexp_imm(int key, int digit, int limb);
    return 32'(key & 16'hffff) | (32'(digit & 8'hff) << 16) | (32'(limb & 8'hff) << 24);
  endfunction

  // first words of one row against hashlib's SHAKE128, from the file the make target writes
  task automatic keyexp_known_row(int c, int modulus, int seed_buffer, int dst);
    string path = "build/top_keyexp_shake.txt";
    int fd;
    int unsigned q;
    int unsigned key;
    int unsigned digit;
    int unsigned limb;
    int unsigned row;
    int unsigned seed[8];
    int unsigned expected[8];
    int unsigned words[];
    longint unsigned addr;
    int logn = LOGN_MAX;
    int differ = 0;
    int model_differ = 0;
    void'($value$plusargs("shake=%s", path));
    fd = $fopen(path, "r");
    check(fd != 0, $sformatf("cluster %0d reads the SHAKE128 reference %s", c, path));
    if (fd == 0) return;
    void'($fscanf(fd, "%h %h %h %h %h", q, key, digit, limb, row));
    foreach (seed[i]) void'($fscanf(fd, "%h", seed[i]));
    foreach (expected[i]) void'($fscanf(fd, "%h", expected[i]));
    $fclose(fd);
    check(row < host[c].rows_of(logn), $sformatf("cluster %0d reference row %0d lies in a limb of 2^%0d", c, row, logn));

    load_given_modulus(c, 0, modulus, q);
    addr = host[c].random_limb(LOGN_MIN, q, words);
    foreach (seed[i]) words[i] = seed[i];
    host[c].mem_write_words(addr, words);
    host[c].submit(0, make_instr(`DBF_OP_LOAD, .logn(LOGN_MIN), .dst0(seed_buffer), .addr(addr)));
    host[c].submit(1, make_instr(`DBF_OP_KEYEXP, .logn(logn), .modulus(modulus), .src0(seed_buffer), .dst0(dst),
                                 .imm(keyexp_imm(key, digit, limb))));
    finish_phase(c, '{dst}, '{logn}, "keyexp reference row");

    peek_row_first[c] = dst * host[c].rows_per_buffer() + row;
    peek_row_count[c] = 1;
    peek_words[c].delete();
    ->peek_request[c];
    #0;
    @(posedge clk);
    foreach (expected[i]) begin
      int scratch_row = dst * host[c].rows_per_buffer() + row;
      if (peek_words[c][scratch_row*LANES+i] != expected[i]) begin
        $display("cluster %0d keyexp row %0d lane %0d: seen 0x%08x, hashlib 0x%08x", c, row, i,
                 peek_words[c][scratch_row*LANES+i], expected[i]);
        differ++;
      end
      if (dbf_model_spm_read(host[c].model, scratch_row, i) != expected[i]) model_differ++;
    end
    check(differ == 0, $sformatf("cluster %0d KEYEXP row %0d matches hashlib SHAKE128 (%0d of 8 words differ)", c,
                                 row, differ));
    check(model_differ == 0, $sformatf("cluster %0d model KEYEXP row %0d matches hashlib SHAKE128 (%0d differ)", c,
                                       row, model_differ));
  endtask

  task automatic test_keyexp(int c);
    int unsigned edge_q[3] = '{32'd65537, 32'h7fff_ffff, 32'h4000_0003};
    int sizes[2] = '{LOGN_MIN, LOGN_MAX};
    int seeds = 2;
    bit present;
    host[c].setup();
    require_unit(c, `DBF_UNIT_KXU, "key-expansion", present);
    if (!present) return;
    foreach (edge_q[i]) load_given_modulus(c, 0, i, edge_q[i]);
    load_moduli(c, 0, 3, 1);

    // seeds sit in the first rows of two small limbs
    for (int s = 0; s < seeds; s++) load_random(c, 0, s, LOGN_MIN, 3);
    host[c].wait_quiet();
    host[c].replay();

    // several keys, digits, limbs and moduli at both ends of the size range
    foreach (sizes[s]) begin
      int logn = sizes[s];
      int span = buffers_of(logn);
      int checked[$];
      int logns[$];
      for (int i = 0; i < 8; i++) begin
        int dst = (2 + i) * span;
        int unsigned imm = keyexp_imm($urandom(), $urandom() % 4, $urandom() % 40);
        if (i == 1) imm = keyexp_imm(0, 0, 0);
        if (i == 2) imm = keyexp_imm(16'hffff, 8'hff, 8'hff);
        host[c].post(i % 4, make_instr(`DBF_OP_KEYEXP, .logn(logn), .modulus(i % 4), .src0(i % seeds), .dst0(dst),
                                       .imm(imm)));
        checked.push_back(dst);
        logns.push_back(logn);
      end
      for (int r = 0; r < 4; r++) host[c].doorbell(r);
      finish_phase(c, checked, logns, $sformatf("keyexp 2^%0d", logn));
    end
    expect_all_ok(c);

    keyexp_known_row(c, 4, 0, buffers_of(LOGN_MAX));

    // chained into KSIP, one key half from the unit and the other loaded from memory
    hbm_read_ready_pct = 40;
    hbm_write_ready_pct = 40;
    hbm_valid_pct = 50;
    foreach (sizes[s]) begin
      int logn = sizes[s];
      int span = buffers_of(logn);
      int digit = 2 * span;
      int loaded_half = 3 * span;
      int out0 = 4 * span;
      int out1 = 5 * span;
      int ring = s;
      for (int limb = 0; limb < 4; limb++) begin
        int modulus = limb < 2 ? 3 : 2;
        load_random(c, ring, digit, logn, modulus, 0);
        load_random(c, ring, loaded_half, logn, modulus, 0);
        host[c].post(ring, make_instr(`DBF_OP_KEYEXP, .logn(logn), .modulus(modulus), .src0(limb % seeds),
                                      .dst0(6 * span), .imm(keyexp_imm(7, limb, limb)), .chain(1)));
        host[c].post(ring, make_instr(`DBF_OP_KSIP, .logn(logn), .modulus(modulus), .src0(digit), .src2(loaded_half),
                                      .dst0(out0), .dst1(out1), .acc(limb % 2), .csel(`DBF_CSEL_SRC1)));
        host[c].doorbell(ring);
        if (limb % 2 == 1)
          finish_phase(c, '{out0, out1}, '{logn, logn}, $sformatf("keyexp into KSIP 2^%0d, limbs %0d and %0d", logn,
                                                                 limb - 1, limb));
      end
    end
    hbm_read_ready_pct = 70;
    hbm_write_ready_pct = 70;
    hbm_valid_pct = 80;
    expect_all_ok(c);
  endtask

  // back-to-back KEYEXPs at the largest size to the scratchpad, one stream per modulus
  task automatic test_kxu_rate(int c);
    int unsigned rate_q[4] = '{32'd65537, 32'h7fff_ffff, 32'h4000_0003, 32'd1908874355};
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    int count = 8;
    bit present;
    void'($value$plusargs("keyexps=%d", count));
    host[c].setup();
    require_unit(c, `DBF_UNIT_KXU, "key-expansion", present);
    if (!present) return;
    // KEYEXP reads only q, and 1,908,874,355 is not prime, so no root is searched for
    foreach (rate_q[i]) begin
      modulus_t entry = '{q: rate_q[i], root: 1, root_inv: 1};
      host[c].load_modulus(0, i, entry);
      group_q[c][i] = rate_q[i];
    end
    load_random(c, 0, 0, LOGN_MIN, 0);
    host[c].wait_quiet();
    host[c].replay();

    foreach (rate_q[i]) begin
      int checked[$];
      int logns[$];
      longint unsigned cycles;
      longint unsigned words;
      real rate;
      string what = $sformatf("%0d KEYEXPs of 2^%0d for q = %0d", count, logn, rate_q[i]);
      kxu_first_issue[c] = 0;
      kxu_last_done[c] = 0;
      kxu_issued[c] = 0;
      kxu_done[c] = 0;
      for (int j = 0; j < count; j++) begin
        int dst = (1 + j) * span;
        host[c].post(0, make_instr(`DBF_OP_KEYEXP, .logn(logn), .modulus(i), .src0(0), .dst0(dst),
                                   .imm(keyexp_imm(c + 2 * i, j, i))));
        checked.push_back(dst);
        logns.push_back(logn);
      end
      host[c].doorbell(0);
      finish_phase(c, checked, logns, what);
      check(kxu_issued[c] == count && kxu_done[c] == count,
            $sformatf("cluster %0d %s: %0d issued and %0d done", c, what, kxu_issued[c], kxu_done[c]));
      cycles = kxu_last_done[c] - kxu_first_issue[c];
      words = 64'(count) << logn;
      rate = real'(words) / real'(cycles);
      if (c == 0) begin
        $display("%s: %0d words in %0d cycles", what, words, cycles);
        if (LANES == 256) figure($sformatf("key-expansion rate, q = %0d", rate_q[i]), rate, 32.0, " words a cycle");
        else figure($sformatf("key-expansion rate at the reduced size, q = %0d", rate_q[i]), rate, 32.0,
                    " words a cycle");
      end
      if (LANES == 256)
        check(rate >= 32.0, $sformatf("cluster %0d %s: %0.2f words a cycle reaches 32", c, what, rate));
    end
    expect_all_ok(c);
  endtask
