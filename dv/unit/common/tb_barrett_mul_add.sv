`include "dbf_defs.vh"

module tb_barrett_mul_add;

  localparam int LATENCY = `DBF_BARRETT_LATENCY;
  localparam int OPERANDS_PER_MODULUS = 4000;

  logic clk = 1'b0;
  logic enable;
  logic [31:0] a;
  logic [31:0] b;
  logic [31:0] c;
  logic [31:0] q;
  logic [31:0] mu;
  logic [31:0] p;

  always #5 clk = ~clk;

  dbf_barrett_mul_add u_dut (
      .clk(clk),
      .enable(enable),
      .a(a),
      .b(b),
      .c(c),
      .q(q),
      .mu(mu),
      .p(p)
  );

  // reference arithmetic
  function automatic logic [31:0] barrett_mu(input logic [31:0] modulus);
    int bits = $clog2(64'(modulus) + 64'd1);
    return 32'((64'd1 << (bits + 32)) / 64'(modulus));
  endfunction

  function automatic logic [31:0] reference(input logic [31:0] x, input logic [31:0] y,
                                            input logic [31:0] z, input logic [31:0] modulus);
    return 32'((64'(x) * 64'(y) + 64'(z)) % 64'(modulus));
  endfunction

  // expected pipeline, advanced on enabled edges only
  logic [31:0] expected_pipe[LATENCY];
  bit valid_pipe[LATENCY];
  logic [31:0] held_p;
  int checks = 0;
  int errors = 0;

  task automatic clock_edge();
    @(posedge clk);
    if (enable) begin
      for (int i = LATENCY - 1; i > 0; i--) begin
        expected_pipe[i] = expected_pipe[i-1];
        valid_pipe[i] = valid_pipe[i-1];
      end
      expected_pipe[0] = reference(a, b, c, q);
      valid_pipe[0] = 1'b1;
    end
    #1;
    if (enable && valid_pipe[LATENCY-1]) begin
      checks++;
      if (p !== expected_pipe[LATENCY-1]) begin
        errors++;
        if (errors < 10)
          $display("mismatch: p %0d expected %0d q %0d", p, expected_pipe[LATENCY-1], q);
      end
    end else if (!enable && valid_pipe[LATENCY-1]) begin
      checks++;
      if (p !== held_p) begin
        errors++;
        $display("output moved while enable was low");
      end
    end
    held_p = p;
  endtask

  task automatic run_modulus(input logic [31:0] modulus, input int count);
    int issued = 0;
    q = modulus;
    mu = barrett_mu(modulus);
    while (issued < count) begin
      enable = ($urandom_range(0, 3) != 0);
      case ($urandom_range(
          0, 9
      ))
        0: a = 32'hffff_ffff;
        1: a = 32'd0;
        2: a = modulus - 1;
        default: a = $urandom();
      endcase
      case ($urandom_range(
          0, 9
      ))
        0: b = modulus - 1;
        1: b = 32'd0;
        default: b = $urandom() % modulus;
      endcase
      case ($urandom_range(
          0, 9
      ))
        0: c = modulus - 1;
        1: c = 32'd0;
        default: c = $urandom() % modulus;
      endcase
      if (enable) issued++;
      clock_edge();
    end
  endtask

  initial begin
    logic [31:0] moduli[$];
    void'($urandom(32'h5eed_0002));
    enable = 1'b0;
    a = '0;
    b = '0;
    c = '0;
    q = 32'd65537;
    mu = barrett_mu(q);
    for (int i = 0; i < LATENCY; i++) valid_pipe[i] = 1'b0;
    moduli = '{32'd786433, 32'd1179649, 32'd65537, 32'h7fff_ffff, 32'h7fff_fffd, 32'h0001_0003,
               32'h0001_ffff, 32'h0002_0001, 32'h4000_0001};
    for (int i = 0; i < 8; i++)
    moduli.push_back(32'h8000_0000 - 32'(2 * $urandom_range(0, 4095) + 1));
    for (int i = 0; i < 8; i++)
    moduli.push_back(32'h0002_0000 + 32'(2 * $urandom_range(0, 8191)) - 32'd8191);
    repeat (3) @(posedge clk);

    // operands from successive moduli overlap in the pipe
    foreach (moduli[i]) run_modulus(moduli[i], OPERANDS_PER_MODULUS);

    // a new modulus on every operand
    repeat (OPERANDS_PER_MODULUS) run_modulus(moduli[$urandom_range(0, moduli.size()-1)], 1);
    enable = 1'b1;
    repeat (LATENCY) clock_edge();

    $display("barrett_mul_add: %0d checks, %0d errors", checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "barrett_mul_add test failed");
    $finish;
  end

endmodule
