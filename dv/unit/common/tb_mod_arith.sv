module tb_mod_arith;

  localparam int OPERANDS_PER_MODULUS = 3000;

  logic clk = 1'b0;
  logic enable;
  logic [31:0] a;
  logic [31:0] b;
  logic [31:0] q;
  logic [31:0] sum;
  logic [31:0] difference;

  always #5 clk = ~clk;

  dbf_mod_add u_add (
      .clk(clk),
      .enable(enable),
      .a(a),
      .b(b),
      .q(q),
      .s(sum)
  );

  dbf_mod_sub u_sub (
      .clk(clk),
      .enable(enable),
      .a(a),
      .b(b),
      .q(q),
      .s(difference)
  );

  int checks = 0;
  int errors = 0;

  task automatic check(input string what, input logic [31:0] seen, input logic [31:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      if (errors < 10) $display("%s: seen %0d expected %0d", what, seen, expected);
    end
  endtask

  task automatic run_modulus(input logic [31:0] modulus);
    logic [31:0] expected_sum = sum;
    logic [31:0] expected_difference = difference;
    q = modulus;
    for (int i = 0; i < OPERANDS_PER_MODULUS; i++) begin
      enable = ($urandom_range(0, 3) != 0);
      case ($urandom_range(
          0, 7
      ))
        0: begin
          a = modulus - 1;
          b = modulus - 1;
        end
        1: begin
          a = 0;
          b = modulus - 1;
        end
        default: begin
          a = $urandom() % modulus;
          b = $urandom() % modulus;
        end
      endcase
      if (enable) begin
        expected_sum = 32'((64'(a) + 64'(b)) % 64'(modulus));
        expected_difference = 32'((64'(a) + 64'(modulus) - 64'(b)) % 64'(modulus));
      end
      @(posedge clk);
      #1;
      if (i > 0) begin
        check("add", sum, expected_sum);
        check("sub", difference, expected_difference);
      end
    end
  endtask

  initial begin
    void'($urandom(32'h5eed_0002));
    enable = 1'b0;
    repeat (2) @(posedge clk);
    run_modulus(32'd786433);
    run_modulus(32'd65537);
    run_modulus(32'h7fff_ffff);
    repeat (4) run_modulus(32'h8000_0000 - 32'(2 * $urandom_range(0, 4095) + 1));
    $display("mod_arith: %0d checks, %0d errors", checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "mod_arith test failed");
    $finish;
  end

endmodule
