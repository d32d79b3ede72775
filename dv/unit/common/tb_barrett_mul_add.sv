`include "dbf_defs.vh"

module tb_barrett_mul_add;

  import tb_unit_pkg::*;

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
  function automatic logic [31:0] reference(input logic [31:0] x, input logic [31:0] y,
                                            input logic [31:0] z, input logic [31:0] modulus);
    return 32'((64'(x) * 64'(y) + 64'(z)) % 64'(modulus));
  endfunction

  expected_pipe #(LATENCY) expected = new();

  task automatic clock_edge();
    @(posedge clk);
    expected.advance(enable, reference(a, b, c, q));
    #1;
    expected.compare(enable, p, q);
  endtask

  task automatic run_modulus(input logic [31:0] modulus, input int count);
    int issued = 0;
    q = modulus;
    mu = barrett_mu(modulus);
    while (issued < count) begin
      enable = ($urandom_range(0, 3) != 0);
      a = edge_operand(modulus);
      b = edge_residue(modulus);
      c = edge_residue(modulus);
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
    moduli = '{32'd786433, 32'd1179649, 32'd65537, 32'h7fff_ffff, 32'h7fff_fffd, 32'h0001_0003,
               32'h0001_ffff, 32'h0002_0001, 32'h4000_0001};
    add_random_moduli(moduli);
    repeat (3) @(posedge clk);

    // operands from successive moduli overlap in the pipe
    foreach (moduli[i]) run_modulus(moduli[i], OPERANDS_PER_MODULUS);

    // a new modulus on every operand
    repeat (OPERANDS_PER_MODULUS) run_modulus(moduli[$urandom_range(0, moduli.size()-1)], 1);
    enable = 1'b1;
    repeat (LATENCY) clock_edge();

    $display("barrett_mul_add: %0d checks, %0d errors", expected.checks, expected.errors);
    if (expected.errors != 0 || expected.checks == 0) $fatal(1, "barrett_mul_add test failed");
    $finish;
  end

endmodule
