  // a test of an optional unit fails while the build leaves the unit out
  task automatic require_unit(int c, int unit_index, string unit_name, output bit present);
    bit [31:0] value;
    host[c].read_reg(`DBF_R_UNIT_ENABLED, value);
    present = value[unit_index];
    check(present, $sformatf("cluster %0d has the %s unit (UNITS 0x%03x)", c, unit_name, value));
  endtask

  function automatic instr_t auto_instr(int logn, int modulus, bit form, int unsigned k, int src, int dst);
    instr_t instr = make_instr(`DBF_OP_AUTO, .logn(logn), .modulus(modulus), .src0(src), .dst0(dst), .imm(k));
    instr[`DBF_F_FORM] = form;
    return instr;
  endfunction

  // one limb read through the backdoor, in scratchpad order
  task automatic peek_limb(int c, int buffer, int logn, ref bit [31:0] words[]);
    int first = buffer * host[c].rows_per_buffer();
    int rows = host[c].rows_of(logn);
    words = new[rows * LANES];
    peek_row_first[c] = first;
    peek_row_count[c] = rows;
    peek_words[c].delete();
    ->peek_request[c];
    #0;
    @(posedge clk);
    foreach (words[i]) words[i] = peek_words[c][first*LANES+i];
  endtask

  task automatic test_auto(int c);
    int sizes[2] = '{LOGN_MIN, LOGN_MAX};
    bit present;
    host[c].setup();
    require_unit(c, `DBF_UNIT_AUT, "automorphism", present);
    if (!present) return;
    load_moduli(c, 0, 0, 2);

    // fixed and random k in both forms at both ends of the size range
    foreach (sizes[s]) begin
      int logn = sizes[s];
      int span = buffers_of(logn);
      int unsigned n = 1 << logn;
      int unsigned ks[$] = '{1, 3, 5, 2 * n - 1};
      int checked[$];
      int logns[$];
      int next = 2 * span;
      for (int i = 0; i < 3; i++) ks.push_back(2 * ($urandom() % n) + 1);
      load_random(c, 0, 0, logn, 0, 0);
      load_random(c, 0, span, logn, 1);
      foreach (ks[i]) begin
        for (int form = 0; form < 2; form++) begin
          int modulus = (i + form) % 2;
          host[c].post((i + form) % 4, auto_instr(logn, modulus, form[0], ks[i], modulus * span, next));
          checked.push_back(next);
          logns.push_back(logn);
          next += span;
        end
      end
      for (int r = 0; r < 4; r++) host[c].doorbell(r);
      finish_phase(c, checked, logns, $sformatf("auto 2^%0d", logn));
    end
    expect_all_ok(c);

    // decode rejects
    begin
      int logn = LOGN_MAX;
      int span = buffers_of(logn);
      expect_failure(c, 1, auto_instr(logn, 0, 0, 4, 0, 2 * span), `DBF_ST_ILLEGAL_FIELD, "AUTO with even k");
      expect_failure(c, 1, auto_instr(logn, 0, 1, 2 << logn, 0, 2 * span), `DBF_ST_ILLEGAL_FIELD,
                     "AUTO with k of 2N");
      expect_failure(c, 2, auto_instr(logn, 0, 0, 5, 0, 0), `DBF_ST_OVERLAP, "AUTO in place");
      expect_failure(c, 3, auto_instr(logn, 1, 1, 3, span, span + span / 2), `DBF_ST_OVERLAP,
                     "AUTO with a partly overlapping destination");
    end

    // NTT(AUTO form 0 (a)) equals AUTO form 1 (NTT(a))
    for (int s = 0; s < 2; s++) begin
      int logn = sizes[s];
      int span = buffers_of(logn);
      int unsigned k = 2 * ($urandom() % (1 << logn)) + 1;
      bit [31:0] left[];
      bit [31:0] right[];
      int differ = 0;
      load_random(c, 0, 0, logn, 0);
      host[c].post(1, make_instr(`DBF_OP_NTT, .logn(logn), .src0(0), .dst0(span)));
      host[c].post(1, auto_instr(logn, 0, 1, k, span, 2 * span));
      host[c].post(2, auto_instr(logn, 0, 0, k, 0, 3 * span));
      host[c].post(2, make_instr(`DBF_OP_NTT, .logn(logn), .src0(3 * span), .dst0(4 * span)));
      host[c].doorbell(1);
      host[c].doorbell(2);
      finish_phase(c, '{span, 2 * span, 3 * span, 4 * span}, '{logn, logn, logn, logn},
                   $sformatf("auto commute 2^%0d k %0d", logn, k));
      peek_limb(c, 2 * span, logn, left);
      peek_limb(c, 4 * span, logn, right);
      foreach (left[i]) if (left[i] != right[i]) differ++;
      check(differ == 0, $sformatf("cluster %0d NTT(AUTO0(a)) equals AUTO1(NTT(a)) at 2^%0d, k %0d (%0d words differ)",
                                   c, logn, k, differ));
    end
    expect_all_ok(c, 4'b0110);
  endtask
