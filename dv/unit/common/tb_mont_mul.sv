`include "dbf_defs.vh"

module tb_mont_mul;

  import tb_unit_pkg::*;

  localparam int LATENCY = `DBF_MONT_LATENCY;
  localparam int OPERANDS_PER_MODULUS = 4000;

  logic clk = 1'b0;
  logic enable;
  logic [31:0] a;
  logic [31:0] b;
  logic [31:0] q;
  logic [31:0] q_inv_neg;
  logic [31:0] p;

  always #5 clk = ~clk;

  dbf_mont_mul u_dut (
      .clk(clk),
      .enable(enable),
      .a(a),
      .b(b),
      .q(q),
      .q_inv_neg(q_inv_neg),
      .p(p)
  );

  // reference arithmetic
  function automatic logic [31:0] mont_reference(input logic [31:0] x, input logic [31:0] y,
                                                 input logic [31:0] modulus);
    longint unsigned value = (64'(x) * 64'(y)) % 64'(modulus);
    repeat (32) begin
      if (value[0]) value = value + 64'(modulus);
      value = value >> 1;
    end
    return 32'(value);
  endfunction

  expected_pipe #(LATENCY) expected = new();

  task automatic clock_edge();
    @(posedge clk);
    expected.advance(enable, mont_reference(a, b, q));
    #1;
    expected.compare(enable, p, q);
  endtask

  task automatic run_modulus(input logic [31:0] modulus, input int count);
    int issued = 0;
    q = modulus;
    q_inv_neg = inverse_neg(modulus);
    while (issued < count) begin
      enable = ($urandom_range(0, 3) != 0);
      a = edge_operand(modulus);
      b = edge_residue(modulus);
      if (enable) issued++;
      clock_edge();
    end
  endtask

  initial begin
    logic [31:0] moduli[$];
    void'($urandom(32'h5eed_0001));
    enable = 1'b0;
    a = '0;
    b = '0;
    q = 32'd65537;
    q_inv_neg = inverse_neg(q);
    moduli = '{32'd786433, 32'd1179649, 32'd65537, 32'h7fff_ffff, 32'd3};
    add_random_moduli(moduli);
    repeat (3) @(posedge clk);

    // operands from successive moduli overlap in the pipe
    foreach (moduli[i]) run_modulus(moduli[i], OPERANDS_PER_MODULUS);

    // a new modulus on every operand
    repeat (OPERANDS_PER_MODULUS) run_modulus(moduli[$urandom_range(0, moduli.size() - 1)], 1);
    enable = 1'b1;
    repeat (LATENCY) clock_edge();

    $display("mont_mul: %0d checks, %0d errors", expected.checks, expected.errors);
    if (expected.errors != 0 || expected.checks == 0) $fatal(1, "mont_mul test failed");
    $finish;
  end

endmodule
