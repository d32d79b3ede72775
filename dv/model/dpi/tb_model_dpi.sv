module tb_model_dpi;
  import dbf_model_pkg::*;

  localparam int LANES = 16;
  localparam bit [4:0] LOGN = 5;
  localparam int ROWS = (1 << LOGN) / LANES;
  localparam longint unsigned Q = 64'd786433;
  localparam longint unsigned GENERATOR = 64'd10;
  localparam int ROOT_ORDER_LOG = 9;

  localparam bit [7:0] OP_MODLOAD = 8'h08;
  localparam bit [7:0] OP_LOAD = 8'h02;
  localparam bit [7:0] OP_STORE = 8'h03;
  localparam bit [7:0] OP_NTT = 8'h10;
  localparam bit [7:0] OP_ADD = 8'h20;
  localparam bit [7:0] OP_MUL = 8'h22;
  localparam bit [7:0] OP_RECV = 8'h71;

  chandle model;
  int checks;
  int errors;

  function automatic longint unsigned pow_mod(longint unsigned base, longint unsigned exponent);
    longint unsigned result = 1;
    base = base % Q;
    while (exponent != 0) begin
      if (exponent[0]) result = result * base % Q;
      base = base * base % Q;
      exponent = exponent >> 1;
    end
    return result;
  endfunction

  function automatic bit [255:0] instr(bit [7:0] opcode, bit chain, bit [4:0] logn,
                                       bit [5:0] modulus, bit [15:0] dst0, bit [15:0] src0,
                                       bit [15:0] src1, longint unsigned addr, int imm, int aux);
    bit [255:0] word = '0;
    word[7:0] = opcode;
    word[8] = chain;
    word[36:32] = logn;
    word[45:40] = modulus;
    word[63:48] = dst0;
    word[95:80] = src0;
    word[111:96] = src1;
    word[191:128] = addr;
    word[223:192] = imm;
    word[255:224] = aux;
    return word;
  endfunction

  task automatic expect_equal(longint unsigned got, longint unsigned want, string what);
    checks++;
    if (got != want) begin
      errors++;
      $display("MISMATCH %s: got %0d want %0d", what, got, want);
    end
  endtask

  task automatic run(bit [255:0] word, int want_count, bit [15:0] want_status, string what);
    bit [15:0] status;
    int count;
    count = dbf_dpi_exec(model, word, 0, status);
    expect_equal(count, want_count, {what, " count"});
    if (want_count > 0) expect_equal(status[7:0], want_status[7:0], {what, " status"});
    if (want_count > 1) expect_equal(status[15:8], want_status[15:8], {what, " second status"});
  endtask

  // coefficient n sits in row n mod R at lane n div R
  function automatic int row_of(int buffer, int n);
    return buffer * (LANES / 8) + n % ROWS;
  endfunction

  function automatic int lane_of(int n);
    return n / ROWS;
  endfunction

  initial begin
    longint unsigned root;
    longint unsigned root_inv;
    longint unsigned psi;
    longint unsigned a[1 << LOGN];
    longint unsigned b[1 << LOGN];
    longint unsigned evaluation[1 << LOGN];
    bit [511:0] beat;
    bit [511:0] back;
    int unsigned limb[1 << LOGN];
    byte unsigned message[3];
    byte unsigned digest[32];
    bit [255:0] shake_abc;
    bit [255:0] shake_empty;

    checks = 0;
    errors = 0;
    model = dbf_dpi_new(LANES, 256, 4, 16, 512, 64);

    // modulus record
    root = pow_mod(GENERATOR, (Q - 1) >> ROOT_ORDER_LOG);
    root_inv = pow_mod(root, Q - 2);
    expect_equal(root * root_inv % Q, 1, "root inverse");
    beat = '0;
    beat[31:0] = Q[31:0];
    beat[63:32] = root[31:0];
    beat[95:64] = root_inv[31:0];
    dbf_dpi_mem_write_beat(model, 64'h1000, beat, '1);
    run(instr(OP_MODLOAD, 0, 0, 2, 0, 0, 0, 64'h1000, 0, 0), 1, 16'h0000, "MODLOAD");
    expect_equal(dbf_dpi_mod_q(model, 2), Q, "table entry");

    // transform of X
    for (int row = 0; row < 2 * ROWS; row++)
      for (int lane = 0; lane < LANES; lane++) dbf_dpi_spm_write(model, row, lane, 0);
    dbf_dpi_spm_write(model, row_of(0, 1), lane_of(1), 1);
    run(instr(OP_NTT, 0, LOGN, 2, 1, 0, 0, 0, 0, 0), 1, 16'h0000, "NTT");
    psi = pow_mod(root, 64'd1 << (ROOT_ORDER_LOG - LOGN - 1));
    for (int e = 0; e < (1 << LOGN); e++) begin
      evaluation[e] = pow_mod(psi, 2 * e + 1);
      expect_equal(dbf_dpi_spm_read(model, row_of(1, e), lane_of(e)), evaluation[e], "NTT of X");
    end

    // element-wise add through LOAD from memory beats
    for (int n = 0; n < (1 << LOGN); n++) begin
      a[n] = (n * 7919 + 13) % Q;
      b[n] = Q - 1 - n;
    end
    for (int image = 0; image < 2; image++) begin
      for (int half = 0; half < (1 << LOGN) * 4 / 64; half++) begin
        beat = '0;
        for (int i = 0; i < 16; i++) begin
          int position;
          int lane;
          int row;
          position = half * 16 + i;
          lane = position % LANES;
          row = position / LANES;
          beat[32*i+:32] = image == 0 ? a[lane*ROWS+row][31:0] : b[lane*ROWS+row][31:0];
        end
        dbf_dpi_mem_write_beat(model, 64'h10000 + 64'h400 * image + 64 * half, beat, '1);
      end
    end
    run(instr(OP_LOAD, 0, LOGN, 0, 2, 0, 0, 64'h10000, 0, 0), 1, 16'h0000, "LOAD a");
    run(instr(OP_LOAD, 0, LOGN, 0, 3, 0, 0, 64'h10400, 0, 0), 1, 16'h0000, "LOAD b");
    run(instr(OP_ADD, 0, LOGN, 2, 4, 2, 3, 0, 0, 0), 1, 16'h0000, "ADD");
    for (int n = 0; n < (1 << LOGN); n++)
      expect_equal(dbf_dpi_spm_read(model, row_of(4, n), lane_of(n)), (a[n] + b[n]) % Q, "ADD");
    run(instr(OP_STORE, 0, LOGN, 0, 0, 4, 0, 64'h20000, 0, 0), 1, 16'h0000, "STORE");
    dbf_dpi_mem_read_beat(model, 64'h20000, back);
    for (int lane = 0; lane < LANES; lane++)
      expect_equal(back[32*lane+:32], (a[lane*ROWS] + b[lane*ROWS]) % Q, "STORE image row 0");

    // chained NTT into MUL
    run(instr(OP_NTT, 1, LOGN, 2, 0, 0, 0, 0, 0, 0), 0, 16'h0000, "chained producer");
    run(instr(OP_MUL, 0, LOGN, 2, 5, 0, 3, 0, 0, 0), 2, 16'h0000, "chained consumer");
    for (int e = 0; e < (1 << LOGN); e++)
      expect_equal(dbf_dpi_spm_read(model, row_of(5, e), lane_of(e)), evaluation[e] * b[e] % Q,
                   "NTT into MUL");

    // decode and exchange statuses
    run(instr(8'h00, 0, 0, 0, 0, 0, 0, 0, 0, 0), 1, 16'h0002, "opcode 0");
    run(instr(OP_ADD, 0, LOGN, 2, 128, 0, 0, 0, 0, 0), 1, 16'h0004, "buffer range");
    run(instr(OP_RECV, 0, LOGN, 0, 6, 0, 0, 0, 5, 1), 1, 16'h000f, "RECV without data");
    expect_equal(dbf_dpi_poisoned(model, 6), 1, "failed RECV poisons");
    for (int n = 0; n < (1 << LOGN); n++) limb[n] = n * 3 + 1;
    dbf_dpi_xch_supply(model, 1, 5, limb);
    run(instr(OP_RECV, 0, LOGN, 0, 6, 0, 0, 0, 5, 1), 1, 16'h0000, "RECV");
    expect_equal(dbf_dpi_poisoned(model, 6), 0, "RECV clears poison");
    for (int position = 0; position < (1 << LOGN); position++)
      expect_equal(dbf_dpi_spm_read(model, 6 * 2 + position / LANES, position % LANES),
                   limb[position], "received word");

    // SHAKE128 examples of FIPS 202
    shake_empty = 256'h7f9c2ba4e88f827d616045507605853ed73b8093f6efbc88eb1a6eacfa66ef26;
    shake_abc = 256'h5881092dd818bf5cf8a3ddb793fbcba74097d5c526a6d35f97b83351940f2cc8;
    message[0] = 8'h61;
    message[1] = 8'h62;
    message[2] = 8'h63;
    dbf_dpi_shake128(message, 3, digest);
    for (int i = 0; i < 32; i++) expect_equal(digest[i], shake_abc[255-8*i-:8], "SHAKE128 abc");
    dbf_dpi_shake128(message, 0, digest);
    for (int i = 0; i < 32; i++) expect_equal(digest[i], shake_empty[255-8*i-:8], "SHAKE128 empty");

    dbf_dpi_free(model);
    $display("%0d checks, %0d mismatches", checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "model DPI smoke test failed");
    $finish;
  end

endmodule
