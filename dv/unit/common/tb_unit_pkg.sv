package tb_unit_pkg;

  typedef bit [31:0] word_t;

  localparam int MODULI = 64;

  // check counts
  int checks = 0;
  int errors = 0;

  function automatic void check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 20) $display("[%0t] %s", $time, what);
    end
  endfunction

  // modulus table
  function automatic word_t random_odd(word_t low, word_t high);
    return (word_t'($urandom_range(low, high)) | 32'd1);
  endfunction

  function automatic bit is_prime(word_t n);
    if (n < 2 || n[0] == 1'b0) return (n == 2);
    for (word_t d = 3; d * d <= n; d += 2) if (n % d == 0) return 0;
    return 1;
  endfunction

  function automatic word_t random_prime(word_t low, word_t high);
    word_t candidate;
    do candidate = word_t'($urandom_range(low, high)) | 32'd1; while (!is_prime(candidate));
    return candidate;
  endfunction

  // the corner moduli, then odd numbers or primes drawn from the three ranges in turn
  function automatic void fill_moduli(output word_t modulus[MODULI], input word_t low[3],
                                      input word_t high[3], input bit prime);
    modulus[0] = 32'd786433;
    modulus[1] = 32'd1179649;
    modulus[2] = 32'd65537;
    modulus[3] = 32'h7fff_ffff;
    for (int i = 4; i < MODULI; i++) begin
      if (prime) modulus[i] = random_prime(low[i%3], high[i%3]);
      else modulus[i] = random_odd(low[i%3], high[i%3]);
    end
  endfunction

  function automatic word_t inverse_neg(word_t q);
    word_t inverse = q;
    repeat (5) inverse = inverse * (32'd2 - q * inverse);
    return -inverse;
  endfunction

  function automatic word_t montgomery_r2(word_t q);
    return word_t'(((64'd1 << 32) % 64'(q)) * ((64'd1 << 32) % 64'(q)) % 64'(q));
  endfunction

  // floor(2^(n + 32) / q) for q of n bits, without its bit 32
  function automatic word_t barrett_mu(word_t q);
    int bits = $clog2(64'(q) + 64'd1);
    return word_t'((64'd1 << (bits + 32)) / 64'(q));
  endfunction

  // multiplier operands: all ones, zero, q - 1 or any word
  function automatic word_t edge_operand(word_t q);
    case ($urandom_range(
        0, 9
    ))
      0: return 32'hffff_ffff;
      1: return 32'd0;
      2: return q - 1;
      default: return $urandom();
    endcase
  endfunction

  // multiplier residues: q - 1, zero or any residue
  function automatic word_t edge_residue(word_t q);
    case ($urandom_range(
        0, 9
    ))
      0: return q - 1;
      1: return 32'd0;
      default: return $urandom() % q;
    endcase
  endfunction

  // eight moduli just below 2^31 and eight around 2^17
  function automatic void add_random_moduli(ref logic [31:0] moduli[$]);
    for (int i = 0; i < 8; i++)
    moduli.push_back(32'h8000_0000 - 32'(2 * $urandom_range(0, 4095) + 1));
    for (int i = 0; i < 8; i++)
    moduli.push_back(32'h0002_0000 + 32'(2 * $urandom_range(0, 8191)) - 32'd8191);
  endfunction

  // expected results of a datapath that advances on enabled edges only
  class expected_pipe #(
      int LATENCY = 1
  );
    logic [31:0] expected[LATENCY];
    bit valid[LATENCY];
    logic [31:0] held;
    int checks = 0;
    int errors = 0;

    function void advance(bit enable, logic [31:0] result);
      if (!enable) return;
      for (int i = LATENCY - 1; i > 0; i--) begin
        expected[i] = expected[i-1];
        valid[i] = valid[i-1];
      end
      expected[0] = result;
      valid[0] = 1'b1;
    endfunction

    function void compare(bit enable, logic [31:0] p, logic [31:0] q);
      if (enable && valid[LATENCY-1]) begin
        checks++;
        if (p !== expected[LATENCY-1]) begin
          errors++;
          if (errors < 10)
            $display("mismatch: p %0d expected %0d q %0d", p, expected[LATENCY-1], q);
        end
      end else if (!enable && valid[LATENCY-1]) begin
        checks++;
        if (p !== held) begin
          errors++;
          $display("output moved while enable was low");
        end
      end
      held = p;
    endfunction
  endclass

endpackage
