function automatic instr_t mk(int op, int logn = 0, int md = 0, int dst0 = 0, int dst1 = 0,
                              int src0 = 0, int src1 = 0, int src2 = 0, longint unsigned addr = 0,
                              longint unsigned imm = 0, longint unsigned aux = 0, bit chain = 0,
                              int csel = 0, bit acc = 0);
  instr_t i = '0;
  i[7:0] = 8'(op);
  i[8] = chain;
  i[9] = acc;
  i[13:12] = 2'(csel);
  i[36:32] = 5'(logn);
  i[45:40] = 6'(md);
  i[63:48] = 16'(dst0);
  i[79:64] = 16'(dst1);
  i[95:80] = 16'(src0);
  i[111:96] = 16'(src1);
  i[127:112] = 16'(src2);
  i[191:128] = addr;
  i[223:192] = 32'(imm);
  i[255:224] = 32'(aux);
  return i;
endfunction

// random streams
function automatic int any_buffer();
  return $urandom_range(40);
endfunction

function automatic int any_logn();
  return LOGN_LO + $urandom_range(3);
endfunction

function automatic instr_t random_elementwise(int op, int logn, bit consumer_of_chain);
  int d0 = any_buffer();
  int d1 = d0 + 8 + $urandom_range(20);
  return mk(
      op,
      logn,
      $urandom_range(
          7
      ),
      d0,
      op == 'h26 ? d1 : 0,
      any_buffer(),
      any_buffer(),
      any_buffer(),
      0,
      $urandom_range(
          1000
      ),
      $urandom_range(
          7
      ),
      0,
      0,
      op == 'h26 && $urandom_range(
          1)
  );
endfunction

function automatic instr_t random_single();
  int pick = $urandom_range(99);
  int logn = any_logn();
  int ew[7] = '{'h20, 'h21, 'h22, 'h23, 'h24, 'h25, 'h26};
  instr_t i;
  if (pick < 12) i = mk('h02, logn, 0, any_buffer(), 0, 0, 0, 0, 64'h1000 * $urandom_range(99));
  else if (pick < 20)
    i = mk('h03, logn, 0, 0, 0, any_buffer(), 0, 0, 64'h1000 * $urandom_range(99));
  else if (pick < 23)
    i = mk(
        'h04,
        0,
        0,
        any_buffer(),
        0,
        0,
        0,
        0,
        64'h400 * $urandom_range(
            99
        ),
        1 + $urandom_range(
            15
        ),
        64'h400
    );
  else if (pick < 25)
    i = mk(
        'h05,
        0,
        0,
        0,
        0,
        any_buffer(),
        0,
        0,
        64'h400 * $urandom_range(
            99
        ),
        1 + $urandom_range(
            15
        ),
        64'h800
    );
  else if (pick < 27)
    i = mk('h08, 0, 8 + $urandom_range(7), 0, 0, 0, 0, 0, 64 * $urandom_range(99));
  else if (pick < 42) begin
    int src = any_buffer();
    i = mk(
        $urandom_range(
            1
        ) ? 'h10 : 'h11,
        logn,
        $urandom_range(
            9
        ),
        $urandom_range(
            1
        ) ? src : any_buffer(),
        0,
        src
    );
  end else if (pick < 67) i = random_elementwise(ew[$urandom_range(6)], logn, 0);
  else if (pick < 69) i = mk('h30, 0, 0, 0, 0, any_buffer(), 0, 0, 0, 1 + $urandom_range(15), 0);
  else if (pick < 72)
    i = mk(
        'h31,
        logn,
        $urandom_range(
            5
        ),
        50 + $urandom_range(
            20
        ),
        0,
        $urandom_range(
            20
        ),
        0,
        0,
        {
          32'(1 + $urandom_range(1000)), 32'(1 + $urandom_range(1000))
        },
        {
          16'(1 + $urandom_range(2)), 16'($urandom_range(16))
        }
    );
  else if (pick < 74)
    i = mk(
        'h32,
        logn,
        $urandom_range(
            7
        ),
        60 + $urandom_range(
            10
        ),
        0,
        0,
        0,
        0,
        {
          32'($urandom), 32'($urandom)
        },
        {
          16'(1 + $urandom_range(7)), 16'(64 + $urandom_range(64))
        }
    );
  else if (pick < 77)
    i = mk(
        'h40,
        logn,
        $urandom_range(
            7
        ),
        20 + $urandom_range(
            10
        ),
        0,
        $urandom_range(
            10
        ),
        0,
        0,
        0,
        2 * $urandom_range(
            100) + 1
    );
  else if (pick < 80)
    i = mk('h50, logn, $urandom_range(7), any_buffer(), 0, any_buffer(), 0, 0, 0, $urandom);
  else if (pick < 84)
    i = mk(
        $urandom_range(
            1
        ) ? 'h60 : 'h61,
        logn,
        $urandom_range(
            4
        ),
        any_buffer(),
        0,
        any_buffer(),
        0,
        0,
        0,
        $urandom_range(
            31)
    );
  else if (pick < 90)
    i = mk(
        $urandom_range(
            1
        ) ? 'h70 : 'h71,
        logn,
        0,
        any_buffer(),
        0,
        any_buffer(),
        0,
        0,
        0,
        $urandom_range(
            99
        ),
        $urandom_range(
            3)
    );
  else if (pick < 93) i = mk('h01);
  else i = random_elementwise(ew[$urandom_range(6)], logn, 0);
  return i;
endfunction

// one field made illegal, for a few percent of the stream
function automatic instr_t corrupt(instr_t i);
  case ($urandom_range(
      7
  ))
    0: i[7:0] = 8'h0f;
    1: i[14] = 1'b1;
    2: i[36:32] = 5'(LOGN_HI + 1);
    3: i[95:80] = 16'(NBUF - 1);
    4: i[45:40] = 6'd30;
    5: i[9] = 1'b1;
    6: i[129] = 1'b1;
    default: i[10] = 1'b1;
  endcase
  return i;
endfunction

task automatic random_pair(int r, bit errors);
  int logn = any_logn();
  int path = $urandom_range(4);
  int ew[7] = '{'h20, 'h21, 'h22, 'h23, 'h24, 'h25, 'h26};
  instr_t p;
  instr_t c;
  int p_status = 0;
  case (path)
    0: begin
      p = mk($urandom_range(1) ? 'h10 : 'h11, logn, $urandom_range(7), 0, 0, any_buffer());
      c = random_elementwise(ew[$urandom_range(6)], logn, 1);
      c[13:12] = 2'($urandom_range(source_count(f_op(c)) - 1));
    end
    1: begin
      p = random_elementwise(ew[$urandom_range(5)], logn, 0);
      c = mk($urandom_range(1) ? 'h10 : 'h11, logn, $urandom_range(7), any_buffer(), 0, 0);
    end
    2: begin
      int keyed[6] = '{'h20, 'h21, 'h22, 'h23, 'h24, 'h26};
      p = mk('h50, logn, $urandom_range(7), 0, 0, any_buffer(), 0, 0, 0, $urandom);
      c = random_elementwise(keyed[$urandom_range(5)], logn, 1);
      c[13:12] = 2'($urandom_range(source_count(f_op(c)) - 1));
    end
    3: begin
      p = mk('h60, logn, $urandom_range(4), 0, 0, any_buffer(), 0, 0, 0, 1 + $urandom_range(30));
      c = mk('h10, logn, $urandom_range(7), any_buffer(), 0, 0);
    end
    default: begin
      p = mk('h10, logn, $urandom_range(7), 0, 0, any_buffer());
      c = mk('h61, logn, $urandom_range(4), any_buffer(), 0, 0, 0, 0, 0, 1 + $urandom_range(30));
    end
  endcase
  p[8] = 1'b1;
  if ($urandom_range(99) < 15) begin
    case ($urandom_range(
        2
    ))
      0: c[36:32] = 5'(f_logn(c) == LOGN_LO ? LOGN_LO + 1 : LOGN_LO);
      1: c[8] = 1'b1;
      default: c[13:12] = 2'd3;
    endcase
  end
  if (errors && $urandom_range(99) < 5) p_status = 'h0d;
  write_ring(r, p, p_status);
  write_ring(r, c);
endtask

task automatic random_program(int r, int count, bit errors);
  for (int n = 0; n < count; n++) begin
    if ($urandom_range(99) < 12) begin
      random_pair(r, errors);
      n++;
    end else begin
      instr_t i = random_single();
      int status = 0;
      if ($urandom_range(99) < 4) i = corrupt(i);
      if (errors && f_op(i) inside {'h02, 'h04, 'h71} && $urandom_range(99) < 15)
        status = (f_op(i) == 'h71) ? 'h0f : 'h0d;
      else if (errors && unit_of(f_op(i)) > 0 && $urandom_range(99) < 2) status = 'h0e;
      write_ring(r, i, status);
    end
  end
endtask

// directed cases with the status each one must end with
int expected[int];
int first_status[int];

task automatic expect_write(int r, instr_t i, int status, int unit_status = 0);
  expected[next_tag] = status;
  write_ring(r, i, unit_status);
endtask

task automatic decode_table();
  int lo = LOGN_LO;
  int hi = LOGN_HI;
  expect_write(0, mk('h07), 'h02);
  expect_write(0, mk('h00), 'h02);
  expect_write(0, mk('h10, lo, 0, 1, 0, 2) | (256'd1 << 14), 'h03);
  expect_write(0, mk('h02, lo, 0, 1, 0, 0, 0, 0, 64'h200), 'h03);
  expect_write(0, mk('h08, 0, 9, 0, 0, 0, 0, 0, 64'h20), 'h03);
  expect_write(0, mk('h24, lo, 0, 1, 0, 2, 0, 0, 0, 5, 0, 0, 0, 1), 'h03);
  expect_write(0, mk('h04, 0, 0, 1, 0, 0, 0, 0, 64'h400, 0, 64'h400), 'h03);
  expect_write(0, mk('h40, lo, 0, 10, 0, 1, 0, 0, 0, 4), 'h03);
  expect_write(0, mk('h40, lo, 0, 10, 0, 1, 0, 0, 0, 2 << lo), 'h03);
  expect_write(0, mk('h40, lo, 0, 10, 0, 1, 0, 0, 0, (2 << lo) - 1), 'h13);
  expect_write(0, mk('h05, lo, 0, 0, 0, 1, 0, 0, 64'h400, 1, 64'h400), 'h03);
  expect_write(0, mk('h03, lo, 0, 0, 0, 1, 0, 0, 64'h400), 'h00);
  expect_write(0, mk('h10, hi, 0, 1, 0, NBUF - 4), 'h04);
  expect_write(0, mk('h10, hi + 1, 0, 1, 0, 2), 'h05);
  expect_write(0, mk('h10, lo - 1, 0, 1, 0, 2), 'h05);
  expect_write(0, mk('h10, lo, 20, 1, 0, 2), 'h06);
  expect_write(0, mk('h25, lo, 0, 1, 0, 2, 3, 0, 0, 1, 21), 'h06);
  expect_write(0, mk('h10, hi, 1, 1, 0, 2), 'h07);
  expect_write(0, mk('h10, hi - 1, 1, 9, 0, 9), 'h00);
  expect_write(0, mk('h31, lo, 0, 40, 0, 1, 0, 0, {32'd1, 32'd1}, {16'd1, 16'd0}), 'h08);
  expect_write(0, mk('h31, lo, 0, 40, 0, 1, 0, 0, {32'd1, 32'd1}, {16'd1, 16'd16}), 'h08);
  expect_write(0, mk('h32, lo, 0, 100, 0, 0, 0, 0, {32'd1, 32'd1}, {16'd1, 16'd63}), 'h08);
  expect_write(0, mk('h32, lo, 0, 0, 0, 0, 0, 0, {32'hffffffff, 32'hffffffff}, {16'd1, 16'd129}),
               'h09);
  expect_write(0, mk('h32, lo, 0, 0, 0, 0, 0, 0, {32'hffffffff, 32'hffffffff}, {16'd1, 16'd128}),
               'h0b);
  expect_write(0, mk('h32, lo, 0, 100, 0, 0, 0, 0, {32'hffffffff, 32'hffffffff}, {16'd2, 16'd128}),
               'h00);
  expect_write(0, mk('h60, lo, 0, 1, 0, 20, 0, 0, 0, 32), 'h0a);
  expect_write(0, mk('h60, lo, 0, 1, 0, 20, 0, 0, 0, 31), 'h00);
  expect_write(0, mk('h26, lo, 0, 5, 5, 1, 2, 3), 'h0b);
  expect_write(0, mk('h26, lo, 0, 5, 6, 1, 2, 3), 'h00);
  expect_write(0, mk('h31, lo, 0, 2, 0, 1, 0, 0, {32'd1, 32'd1}, {16'd2, 16'd2}), 'h0b);
  expect_write(0, mk('h01), 'h00);
  // chain rules
  expect_write(0, mk('h10, lo, 0, 0, 0, 1, 0, 0, 0, 0, 0, 1), 'h11);
  expect_write(0, mk('h03, lo, 0, 0, 0, 2, 0, 0, 64'h400), 'h12);
  expect_write(0, mk('h10, lo, 0, 0, 0, 1, 0, 0, 0, 0, 0, 1), 'h11);
  expect_write(0, mk('h20, lo + 1, 0, 3, 0, 0, 2), 'h12);
  expect_write(0, mk('h10, lo, 0, 0, 0, 1, 0, 0, 0, 0, 0, 1), 'h11);
  expect_write(0, mk('h24, lo, 0, 3, 0, 0, 0, 0, 0, 2, 0, 0, 1), 'h12);
  expect_write(0, mk('h10, lo, 0, 0, 0, 1, 0, 0, 0, 0, 0, 1), 'h11);
  expect_write(0, mk('h20, lo, 0, 3, 0, 0, 2, 0, 0, 0, 0, 1), 'h12);
  expect_write(0, mk('h60, lo, 0, 0, 0, 1, 0, 0, 0, 0, 0, 1), 'h11);
  expect_write(0, mk('h10, lo, 0, 3, 0, 0), 'h12);
  expect_write(0, mk('h10, lo, 20, 0, 0, 1, 0, 0, 0, 0, 0, 1), 'h06);
  expect_write(0, mk('h20, lo, 0, 3, 0, 0, 2), 'h12);
  expect_write(0, mk('h10, lo, 0, 0, 0, 1, 0, 0, 0, 0, 0, 1), 'h00);
  expect_write(0, mk('h22, lo, 0, 3, 0, 0, 2, 0, 0, 0, 0, 0, 1), 'h00);
endtask

// power-of-two placements at every offset around the source, at every log2 N
function automatic int beta_for(int logn, int m);
  int beta = -1;
  for (int b = 1; b <= 31; b++) begin
    if (scratch_moduli(mk('h60, logn, 0, 0, 0, 0, 0, 0, 0, b)) == m) beta = b;
  end
  return beta;
endfunction

task automatic placement_cases();
  int base = 40;
  int two = LOGN_LO + 1;
  check(beta_for(two, 3) == 31, "beta 31 takes three scratch primes at two buffers a limb");
  expect_write(0, mk('h60, two, 0, base + 1, 0, base, 0, 0, 0, 31), 'h0b);
  expect_write(0, mk('h60, two, 0, base - 1, 0, base, 0, 0, 0, 31), 'h0b);
  expect_write(0, mk('h61, two, 0, base + 1, 0, base, 0, 0, 0, 31), 'h0b);
  expect_write(0, mk('h61, two, 0, base + 3, 0, base, 0, 0, 0, 31), 'h0b);
  expect_write(0, mk('h60, two, 0, base + 10, 0, base, 0, 0, 0, 31), 'h00);
  expect_write(0, mk('h61, two, 0, base - 10, 0, base, 0, 0, 0, 31), 'h00);
  wait_quiet(0);
  for (int logn = LOGN_LO; logn <= LOGN_HI; logn++) begin
    int limb = 1 << (logn - LOGN_LO);
    for (int m = 1; m <= 3; m++) begin
      int beta = beta_for(logn, m);
      check(beta > 0, $sformatf("a beta with %0d scratch primes at log2 N %0d", m, logn));
      // offset of the single limb from the first of the m limbs, in buffers
      for (int offset = -limb; offset <= m * limb; offset++) begin
        bit meets = (offset > -limb) && (offset < m * limb);
        bit whole = (offset >= 0) && (offset % limb == 0);
        int status = (meets && !whole) ? 'h0b : 'h00;
        expect_write(1, mk('h60, logn, 0, base - offset, 0, base, 0, 0, 0, beta), status);
        expect_write(2, mk('h61, logn, 0, base + offset, 0, base, 0, 0, 0, beta), status);
      end
      wait_quiet(1);
      wait_quiet(2);
    end
  end
  // the streamed side of a chained half names no buffer
  expect_write(3, mk('h60, two, 0, base + 1, 0, base, 0, 0, 0, 1, 0, 1), 'h00);
  expect_write(3, mk('h10, two, 0, base + 8, 0, 0), 'h00);
  expect_write(3, mk('h10, two, 0, 0, 0, base, 0, 0, 0, 0, 0, 1), 'h00);
  expect_write(3, mk('h61, two, 0, base + 1, 0, base + 2, 0, 0, 0, 1), 'h00);
  wait_quiet(3);
endtask

task automatic ordering_cases();
  int lo = LOGN_LO;
  // a producer that ends a burst, and one that waits at TAIL
  for (int n = 0; n < 15; n++) expect_write(1, mk('h24, lo, 0, 60 + n, 0, 80 + n, 0, 0, 0, 3), 0);
  expect_write(1, mk('h10, lo, 0, 0, 0, 100, 0, 0, 0, 0, 0, 1), 0);
  expect_write(1, mk('h20, lo, 0, 101, 0, 0, 102), 0);
  // in place: x = INTT(c x)
  expect_write(1, mk('h24, lo + 1, 0, 0, 0, 110, 0, 0, 0, 7, 0, 1), 0);
  expect_write(1, mk('h11, lo + 1, 0, 110, 0, 0), 0);
  // a pair that waits on an older transform held back by a slow load
  expect_write(3, mk('h02, lo, 0, 40, 0, 0, 0, 0, 64'h4000), 0);
  expect_write(3, mk('h10, lo, 0, 41, 0, 40), 0);
  expect_write(3, mk('h20, lo, 0, 0, 0, 42, 43, 0, 0, 0, 0, 1), 0);
  expect_write(3, mk('h10, lo, 0, 44, 0, 0), 0);
  expect_write(3, mk('h01), 0);
  expect_write(3, mk('h10, lo, 0, 45, 0, 46), 0);
  expect_write(2, mk('h11, lo, 0, 0, 0, 50, 0, 0, 0, 0, 0, 1), 0);
  repeat (400) @(posedge clk);
  expect_write(2, mk('h23, lo, 0, 51, 0, 52, 0, 53), 0);
  // modulus loads serialize decode of what follows
  expect_write(2, mk('h10, lo, 12, 54, 0, 55), 'h06);
  expect_write(2, mk('h08, 0, 12, 0, 0, 0, 0, 0, 64'h40), 0);
  expect_write(2, mk('h10, lo, 12, 54, 0, 55), 0);
endtask

task automatic poison_cases();
  int lo = LOGN_LO;
  // a reader held back by a failing load is cancelled when the load leaves
  tag_latency[next_tag] = 300;
  expect_write(3, mk('h02, lo, 0, 126, 0, 0, 0, 0, 64'hc000), 'h0d, 'h0d);
  first_status[next_tag] = 'h01;
  expect_write(3, mk('h10, lo, 0, 127, 0, 126), 'h0c);
  wait_quiet(3);
  expect_write(0, mk('h02, lo + 1, 0, 70, 0, 0, 0, 0, 64'h8000), 'h0d, 'h0d);
  wait_quiet(0);
  expect_write(1, mk('h10, lo, 0, 80, 0, 71), 'h0c);
  wait_quiet(1);
  expect_write(1, mk('h20, lo, 0, 82, 0, 60, 71, 0, 0, 0, 0, 1), 'h0c);
  expect_write(1, mk('h10, lo, 0, 83, 0, 0), 'h12);
  wait_quiet(1);
  expect_write(2, mk('h02, lo, 0, 71, 0, 0, 0, 0, 64'h9000), 0);
  expect_write(2, mk('h10, lo, 0, 84, 0, 71), 0);
  expect_write(2, mk('h10, lo, 0, 85, 0, 70), 'h0c);
  wait_quiet(2);
  // KSIP with ACC reads its destinations, alone and as a consumer
  expect_write(0, mk('h26, lo, 0, 70, 90, 91, 92, 93, 0, 0, 0, 0, 0, 1), 'h0c);
  wait_quiet(0);
  expect_write(0, mk('h26, lo, 0, 94, 70, 91, 92, 93, 0, 0, 0, 0, 0, 1), 'h0c);
  wait_quiet(0);
  expect_write(1, mk('h10, lo, 0, 0, 0, 95, 0, 0, 0, 0, 0, 1), 'h12);
  expect_write(1, mk('h26, lo, 0, 70, 96, 0, 97, 98, 0, 0, 0, 0, 0, 1), 'h0c);
  wait_quiet(1);
  expect_write(1, mk('h11, lo, 0, 0, 0, 95, 0, 0, 0, 0, 0, 1), 'h12);
  expect_write(1, mk('h26, lo, 0, 96, 70, 97, 0, 98, 0, 0, 0, 0, 1, 1), 'h0c);
  wait_quiet(1);
  // without ACC the destinations are only written, and the poison clears
  expect_write(3, mk('h26, lo, 0, 70, 90, 91, 92, 93), 'h00);
  expect_write(3, mk('h10, lo, 0, 99, 0, 70), 'h00);
  wait_quiet(3);
endtask

// a full completion ring stops the window and recovers
task automatic full_ring_case();
  host_consume = 0;
  for (int n = 0; n < 40; n++) begin
    expect_write(n % 4, mk('h24, LOGN_LO, 0, n, 0, 90 + n % 20, 0, 0, 0, 3), 0);
  end
  repeat (3000) @(posedge clk);
  check(records.size() - consumed == 15, $sformatf(
        "%0d records outstanding in a 16-record ring", records.size() - consumed));
  check(window_count != 0, "window holds finished instructions while the ring is full");
  host_consume = 1;
  drain(100000);
endtask

// fetch errors halt a ring that resumes at the failed burst
task automatic fetch_error_case();
  fetch_error_permille = 400;
  for (int n = 0; n < 60; n++) begin
    expect_write(2, mk('h24, LOGN_LO, 0, n % 30, 0, 90 + n % 30, 0, 0, 0, 3), 0);
  end
  drain(100000);
  fetch_error_permille = 0;
  check(fetch_failed.size() > 0, "no fetch error was injected");
endtask

// a soft reset in mid-traffic drops the window without records, and a compute
// reset of a drained cluster keeps ring positions, SEQ, poison and the record ring
task automatic reset_cases(int count);
  logic [RINGS*16-1:0] heads;
  logic [15:0] tail;
  for (int r = 0; r < RINGS; r++) random_program(r, count, 1);
  repeat (1500) @(posedge clk);
  for (int n = 0; n < 2000 && window_count == 0; n++) @(posedge clk);
  check(records.size() > 0 && window_count != 0, $sformatf(
        "soft reset lands in mid-traffic: %0d records, %0d in the window",
        records.size(),
        window_count
        ));
  rst <= 1'b1;
  retained_rst <= 1'b1;
  @(posedge clk);
  forget_all();
  repeat (15) @(posedge clk);
  cfg_ring_tail <= '0;
  for (int r = 0; r < RINGS; r++) random_program(r, count, 1);
  rst <= 1'b0;
  retained_rst <= 1'b0;
  @(posedge clk);
  check(ring_head == '0 && ring_halted == '0 && cpl_tail == '0 && window_count == 0,
        "soft reset clears ring positions, halts, the record ring and the window");
  drain(400000);
  heads = ring_head;
  tail  = cpl_tail;
  rst <= 1'b1;
  repeat (16) @(posedge clk);
  rst <= 1'b0;
  @(posedge clk);
  check(ring_head == heads && cpl_tail == tail, "compute reset keeps ring and record positions");
  for (int r = 0; r < RINGS; r++) random_program(r, count / 2, 1);
  drain(400000);
endtask

// the host's view after a soft reset: empty rings, no records, tables unloaded
task automatic forget_all();
  records.delete();
  runs.delete();
  written.delete();
  tag_ring.delete();
  tag_index.delete();
  tag_status.delete();
  finals.delete();
  ring_mem.delete();
  fetch_failed.delete();
  expected.delete();
  first_status.delete();
  consumed = 0;
  cpl_written = 0;
  routes = 0;
  max_outstanding = 0;
  for (int r = 0; r < RINGS; r++) begin
    queued_instrs[r].delete();
    queued_tags[r].delete();
    written_order[r].delete();
    resume_list[r].delete();
    ring_written[r] = 0;
    oldest_open[r]  = 0;
  end
  for (int n = 0; n < NUM_MODULI; n++) begin
    loaded_model[n] = initial_loaded[n];
    valuation_model[n] = initial_valuation[n];
  end
endtask

// a fence behind a slow load releases 56 independent instructions at once, so
// the issue rate is that of the issue stage alone
task automatic issue_rate_case();
  int ops[7] = '{'h03, 'h10, 'h24, 'h30, 'h50, 'h60, 'h70};
  int first_tag;
  int count = 56;
  longint first = -1;
  longint last = -1;
  int seen = 0;
  int saved_ready = ready_percent;
  ready_percent = 100;
  tag_latency[next_tag] = 600;
  write_ring(0, mk('h02, LOGN_LO, 0, 120, 0, 0, 0, 0, 64'h4000));
  write_ring(0, mk('h01));
  first_tag = next_tag;
  for (int n = 0; n < count; n++) begin
    int op = ops[n%7];
    int b = n / 7;
    tag_latency[next_tag] = 1;
    case (op)
      'h03: write_ring(0, mk(op, LOGN_LO, 0, 0, 0, b, 0, 0, 64'h400 * n));
      'h30: write_ring(0, mk(op, 0, 0, 0, 0, 8 + b, 0, 0, 0, 1));
      'h50: write_ring(0, mk(op, LOGN_LO, 0, 16 + b, 0, 24 + b));
      'h60: write_ring(0, mk(op, LOGN_LO, 0, 32 + 3 * b, 0, 56 + b, 0, 0, 0, 1));
      'h70: write_ring(0, mk(op, LOGN_LO, 0, 0, 0, 104 + b, 0, 0, 0, n, 1));
      'h10: write_ring(0, mk(op, LOGN_LO, 0, 72 + b, 0, 80 + b));
      default: write_ring(0, mk(op, LOGN_LO, 0, 88 + b, 0, 96 + b, 0, 0, 0, 3));
    endcase
  end
  drain(100000);
  foreach (runs[n]) begin
    if (runs[n].tag >= first_tag && runs[n].tag < first_tag + count) begin
      seen++;
      if (first < 0 || runs[n].issued < first) first = runs[n].issued;
      if (runs[n].issued > last) last = runs[n].issued;
    end
  end
  check(seen == count, $sformatf("%0d of %0d released instructions issued", seen, count));
  if (last > first)
    $display(
        "FIGURE cp issue rate after a fence (instructions per cycle): measured %0.2f, target 1.00",
        real'(count - 1) / real'(last - first)
    );
  ready_percent = saved_ready;
endtask

task automatic wait_quiet(int r);
  @(posedge clk);
  while (queued_instrs[r].size() > 0 || oldest_open[r] < ring_written[r] || ring_halted[r]
         || ring_in_window[r]) begin
    @(posedge clk);
  end
endtask

task automatic reset_all();
  rst <= 1'b1;
  retained_rst <= 1'b1;
  repeat (10) @(posedge clk);
  rst <= 1'b0;
  retained_rst <= 1'b0;
  @(posedge clk);
  cfg_fetch_enable <= 1'b1;
  cfg_ring_enable  <= '1;
endtask

task automatic run_test(string test, int count);
  int errors_on = 0;
  void'($value$plusargs("errors=%d", errors_on));
  if (errors_on != 0) begin
    fetch_error_permille = 60;
    cpl_error_permille   = 20;
  end
  reset_all();
  if (test == "reset") begin
    reset_cases(count);
  end else if (test == "random") begin
    for (int r = 0; r < RINGS; r++) random_program(r, count, errors_on != 0);
    drain(400000);
  end else if (test == "placement") begin
    placement_cases();
    drain(400000);
  end else begin
    cfg_fetch_enable <= 1'b0;
    @(posedge clk);
    cfg_cpl_size <= 5'd4;
    cfg_cpl_size_write <= 1'b1;
    @(posedge clk);
    cfg_cpl_size_write <= 1'b0;
    cfg_fetch_enable   <= 1'b1;
    decode_table();
    ordering_cases();
    drain(100000);
    poison_cases();
    drain(100000);
    issue_rate_case();
    full_ring_case();
    fetch_error_case();
    placement_cases();
    drain(400000);
  end
  score();
  check_idle_spans();
  if (test == "directed" || test == "placement") begin
    foreach (expected[t]) begin
      int first = -1;
      foreach (records[k]) begin
        if (first < 0 && int'(records[k].data[15:0]) == t && records[k].data[31:24] != 8'h01)
          first = int'(records[k].data[31:24]);
      end
      check(first == expected[t], $sformatf(
            "directed tag %0d ended with %h, expected %h", t, first, expected[t]));
    end
    if (test == "directed") check(max_outstanding == 15, "completion ring filled to 15 records");
    foreach (first_status[t]) begin
      int first = -1;
      foreach (records[k]) begin
        if (first < 0 && int'(records[k].data[15:0]) == t) first = int'(records[k].data[31:24]);
      end
      check(first == first_status[t], $sformatf(
            "directed tag %0d first record %h, expected %h", t, first, first_status[t]));
    end
  end
endtask
