  // array geometry of the build
  function automatic int array_groups(bit split);
    return split ? ARRAY_ROWS / 2 : ARRAY_ROWS;
  endfunction

  function automatic int rowreg_words(int k, int m, bit split);
    return (m + array_groups(split) - 1) / array_groups(split) * k;
  endfunction

  function automatic int weight_rows(int k, int m, bit split);
    int group = LANES / ARRAY_ROWS;
    return (rowreg_words(k, m, split) + group - 1) / group;
  endfunction

  function automatic longint unsigned bounds_of(longint unsigned amax, longint unsigned bmax);
    return {bmax[31:0], amax[31:0]};
  endfunction

  // the largest Bmax with K Amax Bmax below 2^71, capped at 2^31
  function automatic longint unsigned bmax_below_bound(int k, longint unsigned amax, bit capped = 1);
    bit [127:0] limit = (128'd1 << 71) - 1;
    bit [127:0] bmax = limit / (128'(k) * 128'(amax));
    if (capped && bmax > 128'h8000_0000) bmax = 128'h8000_0000;
    return 64'(bmax);
  endfunction

  function automatic instr_t array_instr(bit [7:0] opcode, int logn = 0, int modulus = 0, int src0 = 0,
                                         int dst0 = 0, int k = 0, int m = 0, longint unsigned amax = 0,
                                         longint unsigned bmax = 0, bit split = 0);
    instr_t instr = make_instr(opcode, .logn(logn), .modulus(modulus), .src0(src0), .dst0(dst0),
                               .imm(32'(k) | 32'(m) << 16), .addr(bounds_of(amax, bmax)));
    instr[`DBF_F_SPLIT] = split;
    return instr;
  endfunction

  function automatic int signed_below(longint unsigned bound);
    longint unsigned width = 2 * bound + 1;
    longint unsigned draw = {$urandom(), $urandom()};
    return int'(longint'(draw % width) - longint'(bound));
  endfunction

  // weights w[i][j] as signed words with at least one at each bound
  function automatic void random_weights(ref int weight[], input int k, input int m, input longint unsigned bmax);
    weight = new[k * m];
    foreach (weight[i]) weight[i] = signed_below(bmax);
    weight[0] = int'(bmax);
    weight[k*m-1] = -int'(bmax);
  endfunction

  // places the weights in memory as row register file rows, copies them to the staging buffer and
  // fills the file, in two ROWLOADs at different AUX offsets where the rows allow it
  task automatic stage_weights(int c, int ring, int weight[], int k, int m, bit split, int staging,
                               bit two_parts = 1);
    int group = LANES / ARRAY_ROWS;
    int rows = weight_rows(k, m, split);
    int groups = array_groups(split);
    int per_buffer = host[c].rows_per_buffer();
    int first_rows;
    bit [31:0] file[][];
    longint unsigned addr = alloc(c, 64'd1024 * rows, 1024);
    file = new[ARRAY_ROWS];
    foreach (file[a]) begin
      file[a] = new[rows * group];
      foreach (file[a][t]) file[a][t] = $urandom();
    end
    for (int i = 0; i < m; i++)
      for (int j = 0; j < k; j++) file[i%groups][(i/groups)*k+j] = weight[i*k+j];
    for (int r = 0; r < rows; r++) begin
      int unsigned words[] = new[LANES];
      foreach (words[b]) words[b] = file[b/group][r*group+b%group];
      host[c].mem_write_words(addr + 1024 * r, words);
    end
    host[c].post(ring, make_instr(`DBF_OP_LOAD2D, .dst0(staging), .addr(addr), .imm(rows), .aux(1024)));
    first_rows = rows / 2 / per_buffer * per_buffer;
    if (two_parts && first_rows != 0) begin
      host[c].post(ring, make_instr(`DBF_OP_ROWLOAD, .src0(staging), .imm(first_rows), .aux(0)));
      host[c].post(ring, make_instr(`DBF_OP_ROWLOAD, .src0(staging + first_rows / per_buffer),
                                    .imm(rows - first_rows), .aux(first_rows * group)));
    end else begin
      host[c].post(ring, make_instr(`DBF_OP_ROWLOAD, .src0(staging), .imm(rows), .aux(0)));
    end
  endtask

  // K scratchpad rows of words below bound, loaded with one LOAD2D
  task automatic load_rows(int c, int ring, int buffer, int rows, longint unsigned bound);
    longint unsigned addr = alloc(c, 64'd1024 * rows, 1024);
    for (int r = 0; r < rows; r++) begin
      int unsigned words[] = new[LANES];
      foreach (words[b]) words[b] = 32'({$urandom(), $urandom()} % bound);
      if (r == 0) words[0] = 32'(bound - 1);
      host[c].mem_write_words(addr + 1024 * r, words);
    end
    host[c].post(ring, make_instr(`DBF_OP_LOAD2D, .dst0(buffer), .addr(addr), .imm(rows), .aux(1024)));
  endtask

  task automatic load_bounded(int c, int ring, int buffer, int logn, longint unsigned bound);
    int unsigned words[];
    longint unsigned addr = host[c].random_limb(logn, 32'(bound), words);
    host[c].post(ring, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(buffer), .addr(addr)));
  endtask

  // scratchpad words stay below 2^31 whatever Amax declares
  function automatic longint unsigned data_bound(longint unsigned amax);
    return amax >= 64'h7fff_ffff ? 64'h8000_0000 : amax + 1;
  endfunction

  function automatic int buffers_of_rows(int rows);
    return (rows + LANES / 8 - 1) / (LANES / 8);
  endfunction

  // one ROWLOAD and BCONV case, staged in the source buffers before they are loaded
  task automatic array_bconv_case(int c, int ring, int k, int m, int logn, bit split, longint unsigned amax,
                                  longint unsigned bmax);
    int span = buffers_of(logn);
    int weight[];
    int checked[$];
    int sizes[$];
    string what = $sformatf("BCONV K %0d M %0d 2^%0d split %0d", k, m, logn, split);
    random_weights(weight, k, m, bmax);
    stage_weights(c, ring, weight, k, m, split, 0);
    for (int j = 0; j < k; j++) load_bounded(c, ring, j * span, logn, data_bound(amax));
    host[c].post(ring, array_instr(`DBF_OP_BCONV, .logn(logn), .src0(0), .dst0(k * span), .k(k), .m(m),
                                   .amax(amax), .bmax(bmax), .split(split)));
    host[c].doorbell(ring);
    for (int i = 0; i < m; i++) begin
      checked.push_back((k + i) * span);
      sizes.push_back(logn);
    end
    finish_phase(c, checked, sizes, what);
  endtask

  task automatic array_matmul_case(int c, int ring, int k, int m, bit split, longint unsigned amax,
                                   longint unsigned bmax, int modulus = 0, int logn = 0);
    int destination = buffers_of_rows(k);
    int weight[];
    string what = $sformatf("MATMUL K %0d M %0d split %0d LOGN %0d", k, m, split, logn);
    random_weights(weight, k, m, bmax);
    stage_weights(c, ring, weight, k, m, split, 0);
    load_rows(c, ring, 0, k, data_bound(amax));
    host[c].post(ring, array_instr(`DBF_OP_MATMUL, .logn(logn), .modulus(modulus), .src0(0), .dst0(destination),
                                   .k(k), .m(m), .amax(amax), .bmax(bmax), .split(split)));
    host[c].doorbell(ring);
    host[c].wait_quiet();
    host[c].replay();
    host[c].compare_rows(destination * host[c].rows_per_buffer(), m, what);
  endtask

  // BCONV over the K range in both modes, then MATMUL at the K the build can hold
  task automatic test_array(int c);
    int bconv_k[5] = '{1, 7, 8, 12, 15};
    int rows = host[c].num_buffers() * host[c].rows_per_buffer();
    int matmul_k[$];
    int done_k[$];
    host[c].setup();
    load_moduli(c, 0, 0, 2 * ARRAY_ROWS + 5);
    foreach (bconv_k[i]) begin
      for (int split = 0; split < 2; split++) begin
        // the largest size at which the K inputs and M outputs fit
        int logn = LOGN_MAX;
        int m = 2 * array_groups(split) + 1 + i;
        while (logn > LOGN_MIN && (bconv_k[i] + m) * buffers_of(logn) > host[c].num_buffers()) logn--;
        while ((bconv_k[i] + m) * buffers_of(logn) > host[c].num_buffers()) m--;
        array_bconv_case(c, (i + split) % 4, bconv_k[i], m, logn, split[0], 32'h7fff_ffff,
                         split ? 64'h8000_0000 : 64'(1 + $urandom() % 32'h7fff_ffff));
      end
    end

    // the reduced row space holds no more than 256 rows, so K = 256 and 4,608 are scaled to the
    // largest K whose sources and results fit
    matmul_k = '{64, 256, 4608};
    foreach (matmul_k[i]) begin
      for (int split = 0; split < 2; split++) begin
        int k = matmul_k[i];
        int m;
        if (k + array_groups(split) > rows) k = (rows - 2 * host[c].rows_per_buffer()) / 8 * 8;
        if (k > ROWREG_DEPTH) k = ROWREG_DEPTH;
        m = ROWREG_DEPTH / k * array_groups(split);
        if (m > 2 * array_groups(split) + 3) m = 2 * array_groups(split) + 3;
        while (m > 1 && rowreg_words(k, m, split) > ROWREG_DEPTH) m--;
        while (m > 1 && buffers_of_rows(k) * host[c].rows_per_buffer() + m > rows) m--;
        if (split == 0 && k inside {done_k}) break;
        if (split == 0) done_k.push_back(k);
        if (k != matmul_k[i] && c == 0 && split == 0)
          $display("MATMUL K %0d scaled to %0d for a row space of %0d rows", matmul_k[i], k, rows);
        // MATMUL ignores LOGN, so each case runs with LOGN 0 and with a size in the range
        array_matmul_case(c, (i + split) % 4, k, m, split[0], 32'h7fff_ffff, bmax_below_bound(k, 32'h7fff_ffff));
        array_matmul_case(c, (i + split + 1) % 4, k, m, split[0], 32'h7fff_ffff, bmax_below_bound(k, 32'h7fff_ffff),
                          .logn(LOGN_MAX));
      end
    end
    expect_all_ok(c);
  endtask

  // the largest MATMUL K of the build whose sources and M results fit the row space
  function automatic int largest_matmul_k(int m);
    int rows = host[0].num_buffers() * host[0].rows_per_buffer();
    int k = 4608;
    if (k + m > rows) k = (rows - 2 * host[0].rows_per_buffer()) / 8 * 8;
    return k;
  endfunction

  // decode and issue errors of the array instructions, each halting its ring and resumed after it
  task automatic test_array_errors(int c);
    int logn = LOGN_MIN;
    int span = buffers_of(logn);
    int rows = host[c].num_buffers() * host[c].rows_per_buffer();
    int per_buffer = host[c].rows_per_buffer();
    int group = LANES / ARRAY_ROWS;
    int k = largest_matmul_k(ARRAY_ROWS);
    int too_many = (ROWREG_DEPTH / 64 + 1) * ARRAY_ROWS;
    longint unsigned amax = 64'hffff_ffff;
    longint unsigned bmax = bmax_below_bound(k, amax, 0);
    int unsigned words[];
    longint unsigned bad_image;
    bit [31:0] value;
    int fail_index;
    int poisoned = 40 * span;
    int loaded = ARRAY_ROWS;
    host[c].setup();
    load_moduli(c, 0, 0, loaded);

    // K Amax Bmax one below 2^71 runs, and at 2^71 fails
    if (c == 0) $display("overflow bound at K %0d: Amax 0x%0x, Bmax 0x%0x", k, amax, bmax);
    for (int logn_field = 0; logn_field <= LOGN_MAX; logn_field += LOGN_MAX) begin
      array_matmul_case(c, logn_field == 0 ? 0 : 3, k, ARRAY_ROWS, 0, amax, bmax, .logn(logn_field));
      expect_failure(c, 1, array_instr(`DBF_OP_MATMUL, .logn(logn_field), .src0(0), .dst0(buffers_of_rows(k)), .k(k),
                                       .m(ARRAY_ROWS), .amax(amax), .bmax(bmax + 1)), `DBF_ST_OVERFLOW_BOUND,
                     $sformatf("MATMUL at the bound with LOGN %0d", logn_field));
    end

    // K outside its range, and more weights than the row register file holds
    expect_failure(c, 1, array_instr(`DBF_OP_BCONV, .logn(logn), .src0(0), .dst0(20 * span), .k(0), .m(1),
                                     .amax(1), .bmax(1)), `DBF_ST_K_RANGE, "BCONV K of 0");
    expect_failure(c, 1, array_instr(`DBF_OP_BCONV, .logn(logn), .src0(0), .dst0(20 * span), .k(16), .m(1),
                                     .amax(1), .bmax(1)), `DBF_ST_K_RANGE, "BCONV K of 16");
    expect_failure(c, 1, array_instr(`DBF_OP_MATMUL, .src0(0), .dst0(buffers_of_rows(63)), .k(63), .m(1),
                                     .amax(1), .bmax(1)), `DBF_ST_K_RANGE, "MATMUL K of 63");
    // the reduced row space ends before 4,609 source rows, and range checks come first
    expect_failure(c, 1, array_instr(`DBF_OP_MATMUL, .src0(0), .dst0(0), .k(4609), .m(1), .amax(1), .bmax(1)),
                   4609 + 1 > rows ? `DBF_ST_BUFFER_RANGE : `DBF_ST_K_RANGE, "MATMUL K of 4,609");
    expect_failure(c, 1, array_instr(`DBF_OP_MATMUL, .src0(0), .dst0(buffers_of_rows(64)), .k(64), .m(too_many),
                                     .amax(1), .bmax(1)), `DBF_ST_K_RANGE, "MATMUL weights beyond the file");

    // results over their sources
    expect_failure(c, 1, array_instr(`DBF_OP_BCONV, .logn(logn), .src0(0), .dst0(3 * span), .k(4), .m(2),
                                     .amax(1), .bmax(1)), `DBF_ST_OVERLAP, "BCONV result over its last source");
    expect_failure(c, 1, array_instr(`DBF_OP_BCONV, .logn(logn + 1), .src0(2 * span), .dst0(0), .k(2), .m(2),
                                     .amax(1), .bmax(1)), `DBF_ST_OVERLAP, "BCONV result under its first source");
    expect_failure(c, 1, array_instr(`DBF_OP_MATMUL, .src0(0), .dst0(buffers_of_rows(64) - 1), .k(64), .m(4),
                                     .amax(1), .bmax(1)), `DBF_ST_OVERLAP, "MATMUL result over its sources");

    // fields and moduli
    expect_failure(c, 1, array_instr(`DBF_OP_BCONV, .logn(logn), .src0(0), .dst0(20 * span), .k(2), .m(0),
                                     .amax(1), .bmax(1)), `DBF_ST_ILLEGAL_FIELD, "BCONV M of 0");
    expect_failure(c, 1, array_instr(`DBF_OP_MATMUL, .src0(0), .dst0(40 * span), .k(64), .m(0),
                                     .amax(1), .bmax(1)), `DBF_ST_ILLEGAL_FIELD, "MATMUL M of 0");
    expect_failure(c, 1, array_instr(`DBF_OP_BCONV, .logn(logn), .modulus(60), .src0(0), .dst0(20 * span), .k(2),
                                     .m(5), .amax(1), .bmax(1)), `DBF_ST_ILLEGAL_FIELD, "BCONV moduli past the table");
    expect_failure(c, 1, array_instr(`DBF_OP_BCONV, .logn(logn), .modulus(loaded - 1), .src0(0), .dst0(20 * span),
                                     .k(2), .m(2), .amax(1), .bmax(1)), `DBF_ST_MOD_NOT_LOADED, "BCONV modulus not loaded");
    expect_failure(c, 1, array_instr(`DBF_OP_MATMUL, .modulus(loaded), .src0(0), .dst0(40 * span), .k(64), .m(2),
                                     .amax(1), .bmax(1)), `DBF_ST_MOD_NOT_LOADED, "MATMUL modulus not loaded");
    expect_failure(c, 1, array_instr(`DBF_OP_BCONV, .logn(LOGN_MAX + 1), .src0(0), .dst0(20 * span), .k(1), .m(1),
                                     .amax(1), .bmax(1)), `DBF_ST_LOGN_RANGE, "BCONV log2 N above the range");
    expect_failure(c, 1, make_instr(`DBF_OP_ROWLOAD, .src0(0), .imm(0)), `DBF_ST_ILLEGAL_FIELD, "ROWLOAD of no rows");
    expect_failure(c, 1, make_instr(`DBF_OP_ROWLOAD, .src0(0), .imm(1), .aux(ROWREG_DEPTH - group + 1)),
                   `DBF_ST_ILLEGAL_FIELD, "ROWLOAD past the file");
    expect_failure(c, 1, make_instr(`DBF_OP_ROWLOAD, .src0(host[c].num_buffers() - 1), .imm(per_buffer + 1)),
                   `DBF_ST_BUFFER_RANGE, "ROWLOAD past the row space");

    // SLVERR on a load poisons the buffer, and every array reader of it fails
    bad_image = host[c].random_limb(logn, 32'h8000_0000, words);
    host[c].add_error_region(bad_image, 64'd4 << logn, 2'b10);
    fail_index = host[c].ring_tail[2];
    host[c].submit(2, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(poisoned), .addr(bad_image)));
    host[c].wait_quiet();
    host[c].replay();
    host[c].read_reg(host[c].ring_reg(2, `DBF_RR_STATUS), value);
    check(value[0] && value[15:8] == `DBF_ST_AXI_SLVERR,
          $sformatf("cluster %0d SLVERR on the load halts ring 2 (0x%08x)", c, value));
    host[c].write_reg(`DBF_R_IRQ_STATUS, 32'h2);
    expect_failure(c, 3, array_instr(`DBF_OP_BCONV, .logn(logn), .src0(poisoned - span), .dst0(60 * span), .k(2),
                                     .m(1), .amax(1), .bmax(1)), `DBF_ST_POISONED, "BCONV of a poisoned limb");
    expect_failure(c, 3, make_instr(`DBF_OP_ROWLOAD, .src0(poisoned), .imm(1)), `DBF_ST_POISONED,
                   "ROWLOAD of a poisoned buffer");
    expect_failure(c, 3, array_instr(`DBF_OP_MATMUL, .src0(poisoned - buffers_of_rows(64) + 1), .dst0(80 * span),
                                     .k(64), .m(1), .amax(1), .bmax(1)), `DBF_ST_POISONED,
                   "MATMUL of a poisoned row");

    // the load runs again without the error and clears the poison
    host[c].clear_error_regions();
    host[c].resume(2, fail_index);
    host[c].wait_quiet();
    host[c].replay();
    check(dbf_model_poisoned(host[c].model, poisoned) == 0, "model clears the poison after the load");
    array_bconv_case(c, 0, 3, ARRAY_ROWS / 2 + 1, LOGN_MAX, 1, 32'h7fff_ffff, 64'h8000_0000);
    expect_all_ok(c);
  endtask

  // ring for the next instruction of the ordering program: ring 0 alone, or rings 1 to 3 in turn
  int order_count[NUM_CLUSTERS];

  function automatic int order_ring(int c, bit spread);
    order_count[c]++;
    return spread ? 1 + order_count[c] % 3 : 0;
  endfunction

  // array instructions between transforms and element-wise work on the same limbs, so that every
  // array instruction meets a RAW, WAR or WAW hazard with its neighbours
  task automatic array_order_program(int c, bit spread);
    int logn = LOGN_MAX - 1;
    int span = buffers_of(logn);
    int limb_rows = host[c].rows_of(logn);
    int x[4] = '{0, span, 2 * span, 3 * span};
    int y[3] = '{4 * span, 5 * span, 6 * span};
    int z = 7 * span;
    int e = 8 * span;
    int staging = 9 * span;
    int k = 64;
    int a_limbs = (k + limb_rows - 1) / limb_rows;
    int a = 10 * span;
    int b = a + a_limbs * span;
    int m = limb_rows;
    int weight[];
    int checked[$];
    int sizes[$];
    longint unsigned store_addr = alloc(c, 64'd4 << logn, 1024);
    longint unsigned bound = 32'h7fff_ffff;

    // BCONV of a transformed limb over an older ADD result, then overwrites of its sources
    random_weights(weight, 3, 2, bound);
    stage_weights(c, order_ring(c, spread), weight, 3, 2, 0, staging, 0);
    host[c].post(order_ring(c, spread), make_instr(`DBF_OP_ADD, .logn(logn), .modulus(0), .src0(x[2]),
                                                   .src1(x[3]), .dst0(y[0])));
    host[c].post(order_ring(c, spread), make_instr(`DBF_OP_NTT, .logn(logn), .modulus(0), .src0(x[0]),
                                                   .dst0(x[0])));
    host[c].post(order_ring(c, spread), array_instr(`DBF_OP_BCONV, .logn(logn), .modulus(0), .src0(x[0]),
                                                    .dst0(y[0]), .k(3), .m(2), .amax(bound), .bmax(bound)));
    host[c].post(order_ring(c, spread), make_instr(`DBF_OP_MUL, .logn(logn), .modulus(0), .src0(x[1]),
                                                   .src1(x[3]), .dst0(x[1])));
    host[c].post(order_ring(c, spread), make_instr(`DBF_OP_SMUL, .logn(logn), .modulus(1), .src0(y[1]), .dst0(z),
                                                   .imm(5)));
    host[c].post(order_ring(c, spread), make_instr(`DBF_OP_INTT, .logn(logn), .modulus(0), .src0(y[0]),
                                                   .dst0(y[0])));

    // MATMUL over rows that element-wise results fill, read by an INTT, then overwritten
    // x[0] and x[1] now hold residues mod q0, which may exceed q2, so the subtractions
    // run mod q0 to keep every operand below the modulus as the units assume
    for (int i = 0; i < a_limbs; i++)
      host[c].post(order_ring(c, spread), make_instr(`DBF_OP_SUB, .logn(logn), .modulus(0), .src0(x[2]),
                                                     .src1(x[(i+3)%4]), .dst0(a + i * span)));
    random_weights(weight, k, m, bound);
    stage_weights(c, order_ring(c, spread), weight, k, m, 0, b + span);
    host[c].post(order_ring(c, spread), array_instr(`DBF_OP_MATMUL, .logn(logn), .modulus(2), .src0(a), .dst0(b),
                                                    .k(k), .m(m), .amax(bound), .bmax(bound)));
    host[c].post(order_ring(c, spread), make_instr(`DBF_OP_INTT, .logn(logn), .modulus(2), .src0(b), .dst0(e)));
    host[c].post(order_ring(c, spread), make_instr(`DBF_OP_NTT, .logn(logn), .modulus(2), .src0(x[2]),
                                                   .dst0(a)));

    // weights from an element-wise result, whose buffer is overwritten right after the ROWLOAD
    host[c].post(order_ring(c, spread), make_instr(`DBF_OP_MUL, .logn(logn), .modulus(3), .src0(x[2]),
                                                   .src1(x[3]), .dst0(staging)));
    host[c].post(order_ring(c, spread), make_instr(`DBF_OP_ROWLOAD, .src0(staging), .imm(1)));
    host[c].post(order_ring(c, spread), make_instr(`DBF_OP_SUB, .logn(logn), .modulus(3), .src0(x[3]),
                                                   .src1(x[2]), .dst0(staging)));
    host[c].post(order_ring(c, spread), array_instr(`DBF_OP_BCONV, .logn(logn), .modulus(3), .src0(x[1]),
                                                    .dst0(y[2]), .k(3), .m(1), .amax(bound), .bmax(bound)));
    host[c].post(order_ring(c, spread), make_instr(`DBF_OP_STORE, .logn(logn), .src0(y[2]), .addr(store_addr)));
    for (int r = 0; r < 4; r++) host[c].doorbell(r);

    foreach (x[i]) checked.push_back(x[i]);
    foreach (y[i]) checked.push_back(y[i]);
    checked.push_back(z);
    checked.push_back(e);
    checked.push_back(staging);
    for (int i = 0; i < a_limbs + 1; i++) checked.push_back(a + i * span);
    foreach (checked[i]) sizes.push_back(logn);
    finish_phase(c, checked, sizes, spread ? "array order over three rings" : "array order in one ring");
  endtask

  task automatic test_array_order(int c);
    int logn = LOGN_MAX - 1;
    int smallest = 0;
    host[c].setup();
    load_moduli(c, 0, 0, 4);
    // the sources serve every modulus of the program, so they lie below the smallest
    for (int i = 1; i < 4; i++) if (group_q[c][i] < group_q[c][smallest]) smallest = i;
    for (int i = 0; i < 4; i++) load_random(c, 0, i * buffers_of(logn), logn, smallest, 0);
    host[c].doorbell(0);
    array_order_program(c, 0);
    array_order_program(c, 1);
    expect_all_ok(c);
  endtask

  function automatic int log2_of(longint unsigned value);
    int result = 0;
    while ((64'd1 << (result + 1)) <= value) result++;
    return result;
  endfunction

  function automatic real mac_utilization(longint unsigned macs, longint unsigned cycles);
    return 100.0 * real'(macs) / (real'(ARRAY_ROWS) * real'(ARRAY_COLS) * real'(cycles));
  endfunction

  task automatic reset_array_span(int c);
    array_first_issue[c] = 0;
    array_last_done[c] = 0;
    array_issued[c] = 0;
    array_done[c] = 0;
    array_spans[c].delete();
    mem_spans[c].delete();
  endtask

  task automatic post_matmul_load(int c, int base, longint unsigned image, int loads, int load_logn);
    int per_buffer = host[c].rows_per_buffer();
    for (int l = 0; l < loads; l++)
      host[c].post(0, make_instr(`DBF_OP_LOAD, .logn(load_logn), .dst0(base + l * (1 << load_logn) / LANES / per_buffer),
                                 .addr(image + (64'd4 << load_logn) * l)));
  endtask

  task automatic post_matmul_store(int c, int base, longint unsigned result, int stores, int store_logn);
    int per_buffer = host[c].rows_per_buffer();
    for (int s = 0; s < stores; s++)
      host[c].post(0, make_instr(`DBF_OP_STORE, .logn(store_logn), .src0(base + s * (1 << store_logn) / LANES / per_buffer),
                                 .addr(result + (64'd4 << store_logn) * s)));
  endtask

  // stall report of a product stream, one line per product and a sum per memory opcode
  task automatic report_matmul_spans(int c);
    longint unsigned previous_done = 0;
    longint unsigned load_cycles = 0;
    longint unsigned store_cycles = 0;
    int load_count = 0;
    int store_count = 0;
    foreach (array_spans[c][i]) begin
      longint unsigned gap = i == 0 ? 0 : array_spans[c][i].issued > previous_done ?
                                          array_spans[c][i].issued - previous_done : 0;
      progress($sformatf("cluster %0d product %0d: issued at %0d, done at %0d, %0d cycles, issued %0d cycles after the last done",
                         c, i, array_spans[c][i].issued, array_spans[c][i].done,
                         array_spans[c][i].done - array_spans[c][i].issued, gap));
      previous_done = array_spans[c][i].done;
    end
    foreach (mem_spans[c][i]) begin
      if (mem_spans[c][i].opcode == `DBF_OP_LOAD) begin
        load_cycles += mem_spans[c][i].done - mem_spans[c][i].issued;
        load_count++;
      end else if (mem_spans[c][i].opcode == `DBF_OP_STORE) begin
        store_cycles += mem_spans[c][i].done - mem_spans[c][i].issued;
        store_count++;
      end
      progress($sformatf("cluster %0d memory instruction %0d (opcode 0x%02x): issued at %0d, done at %0d", c, i,
                         mem_spans[c][i].opcode, mem_spans[c][i].issued, mem_spans[c][i].done));
    end
    if (load_count != 0 && store_count != 0)
      progress($sformatf("cluster %0d: %0d LOADs of %0d cycles and %0d STOREs of %0d cycles on average, issue to done",
                         c, load_count, load_cycles / load_count, store_count, store_cycles / store_count));
  endtask

  // C = A B with A of M x K in the row register file and B of K x (blocks L) streamed from memory one
  // block of L columns at a time, over a ring of buffer sets. Each block's LOAD is posted ahead of the
  // STORE of an earlier block, because the memory unit generates bursts in issue order and a STORE
  // can start only when its product is done.
  task automatic test_matmul_util(int c);
    int k = LANES == 256 ? 256 : 64;
    int m = 8 * ARRAY_ROWS;
    int blocks = 8;
    int images;
    int per_buffer = host[c].rows_per_buffer();
    int load_logn = log2_of(64'(k) * LANES) > LOGN_MAX ? LOGN_MAX : log2_of(64'(k) * LANES);
    int store_logn = log2_of(64'(m) * LANES) > LOGN_MAX ? LOGN_MAX : log2_of(64'(m) * LANES);
    int loads = (k * LANES) >> load_logn;
    int stores = (m * LANES) >> store_logn;
    int source_buffers = k / per_buffer;
    int set_buffers = (k + m) / per_buffer;
    int fit = host[c].num_buffers() / set_buffers;
    int sets = fit < 4 ? fit : 4;
    int ahead;
    int weight[];
    longint unsigned image[];
    longint unsigned result[];
    longint unsigned cycles;
    longint unsigned macs;
    real utilization;
    string shape;
    void'($value$plusargs("blocks=%d", blocks));
    void'($value$plusargs("sets=%d", sets));
    check(sets >= 2 && sets <= fit, $sformatf("%0d buffer sets requested, 2 to %0d fit", sets, fit));
    if (sets < 2) sets = 2;
    if (sets > fit) sets = fit;

    // The LOAD of block b + ahead + 1 is posted with the product of block b and goes into the set that
    // the product of block b - 1 has finished reading, so no LOAD waits for the product just posted.
    ahead = sets - 2;
    images = blocks < 8 ? blocks : 8;
    shape = $sformatf("%0d x %0d by %0d x %0d matrix product", m, k, k, blocks * LANES);
    host[c].setup(.cpl_size_log2(12), .ring_size_log2(12));
    load_moduli(c, 0, 0, 1);

    // weights once, then B blocks laid out block after block so that each LOAD is one limb image
    random_weights(weight, k, m, 64'h8000_0000);
    stage_weights(c, 0, weight, k, m, 0, 0, 0);
    image = new[images];
    foreach (image[i]) begin
      int unsigned words[];
      image[i] = alloc(c, 64'd4 * k * LANES, 1024);
      for (int l = 0; l < loads; l++) begin
        words = new[1 << load_logn];
        foreach (words[w]) words[w] = $urandom() & 32'h7fff_ffff;
        host[c].mem_write_words(image[i] + (64'd4 << load_logn) * l, words);
      end
    end
    result = new[blocks];
    foreach (result[i]) result[i] = alloc(c, 64'd4 * m * LANES, 1024);
    host[c].doorbell(0);
    host[c].wait_quiet();
    host[c].replay();
    progress($sformatf("cluster %0d %s: weights and %0d B images staged", c, shape, images));

    // pipelined stream
    reset_array_span(c);
    for (int block = 0; block <= ahead && block < blocks; block++)
      post_matmul_load(c, (block % sets) * set_buffers, image[block%images], loads, load_logn);
    for (int block = 0; block < blocks; block++) begin
      int base = (block % sets) * set_buffers;
      int next = block + ahead + 1;
      host[c].post(0, array_instr(`DBF_OP_MATMUL, .logn(load_logn), .src0(base), .dst0(base + source_buffers), .k(k),
                                  .m(m), .amax(32'h7fff_ffff), .bmax(64'h8000_0000)));
      if (next < blocks) post_matmul_load(c, (next % sets) * set_buffers, image[next%images], loads, load_logn);
      post_matmul_store(c, base + source_buffers, result[block], stores, store_logn);
      host[c].doorbell(0);
    end
    progress($sformatf("cluster %0d %s: %0d blocks posted over %0d buffer sets, LOADs %0d blocks ahead", c, shape,
                       blocks, sets, ahead + 1));
    host[c].wait_quiet(.limit_cycles(blocks * 100000));
    cycles = array_last_done[c] - array_first_issue[c];
    macs = 64'(blocks) * m * k * LANES;
    report_matmul_spans(c);
    progress($sformatf("cluster %0d %s: stream drained, checking against the model", c, shape));
    check(array_done[c] == blocks, $sformatf("cluster %0d MATMUL stream finished %0d of %0d products", c,
                                              array_done[c], blocks));
    host[c].replay();
    host[c].compare_memory(shape);
    expect_all_ok(c);
    utilization = mac_utilization(macs, cycles);
    if (c == 0) begin
      $display("%s: %0d MACs in %0d cycles over %0d buffer sets", shape, macs, cycles, sets);
      if (LANES == 256) figure({"MAC utilization, ", shape}, utilization, 85.0, "%");
      else figure({"MAC utilization at the reduced size, ", shape}, utilization, 85.0, "%");
    end
    if (LANES == 256)
      check(utilization >= 85.0, $sformatf("cluster %0d MATMUL utilization %0.1f%% reaches 85%%", c, utilization));
  endtask

  // back-to-back base conversions from 12 to 24 limbs in split mode at the largest size that fits,
  // sharing their inputs and weights
  task automatic test_bconv_util(int c);
    int k = 12;
    int m = 24;
    int logn = LOGN_MAX;
    int span;
    int conversions;
    int weight[];
    int checked[$];
    int sizes[$];
    longint unsigned cycles;
    longint unsigned macs;
    real utilization;
    string shape;
    while ((k + m) * buffers_of(logn) > host[c].num_buffers()) logn--;
    span = buffers_of(logn);
    conversions = (host[c].num_buffers() / span - k) / m;
    if (conversions > 4) conversions = 4;
    shape = $sformatf("base conversion from %0d to %0d limbs at 2^%0d in split mode", k, m, logn);
    host[c].setup();
    load_moduli(c, 0, 0, m);
    random_weights(weight, k, m, 64'h8000_0000);
    stage_weights(c, 0, weight, k, m, 1, 0, 0);
    for (int j = 0; j < k; j++) load_bounded(c, 0, j * span, logn, 64'h8000_0000);
    host[c].doorbell(0);
    host[c].wait_quiet();
    host[c].replay();
    progress($sformatf("cluster %0d %s: weights and %0d source limbs staged", c, shape, k));

    reset_array_span(c);
    for (int i = 0; i < conversions; i++)
      host[c].post(0, array_instr(`DBF_OP_BCONV, .logn(logn), .src0(0), .dst0((k + i * m) * span), .k(k), .m(m),
                                  .amax(32'h7fff_ffff), .bmax(64'h8000_0000), .split(1)));
    host[c].doorbell(0);
    host[c].wait_quiet();
    cycles = array_last_done[c] - array_first_issue[c];
    macs = 64'(conversions) * m * k * (64'd1 << logn);
    progress($sformatf("cluster %0d %s: stream drained, checking against the model", c, shape));
    check(array_done[c] == conversions, $sformatf("cluster %0d BCONV stream finished %0d of %0d conversions", c,
                                                   array_done[c], conversions));
    host[c].replay();
    for (int i = 0; i < conversions * m; i++) begin
      checked.push_back((k + i) * span);
      sizes.push_back(logn);
    end
    foreach (checked[i]) host[c].compare_buffer(checked[i], sizes[i], $sformatf("%s buffer %0d", shape, checked[i]));
    expect_all_ok(c);
    utilization = mac_utilization(macs, cycles);
    if (c == 0) begin
      $display("%s: %0d conversions, %0d MACs in %0d cycles", shape, conversions, macs, cycles);
      if (LANES == 256) figure({"MAC utilization, ", shape}, utilization, 70.0, "%");
      else figure({"MAC utilization at the reduced size, ", shape}, utilization, 70.0, "%");
    end
    if (LANES == 256)
      check(utilization >= 70.0, $sformatf("cluster %0d BCONV utilization %0.1f%% reaches 70%%", c, utilization));
  endtask
