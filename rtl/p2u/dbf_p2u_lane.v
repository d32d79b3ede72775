`include "dbf_defs.vh"

module dbf_p2u_lane (
    input wire clk,
    input wire enable,

    // operand assembly
    input wire [            2:0] load_slot,
    input wire [`DBF_WORD_W-1:0] load_word,
    input wire                   fire,

    // stage 0: centering and the first two multipliers
    input wire                   lift,
    input wire [`DBF_WORD_W-1:0] half,
    input wire [`DBF_WORD_W-1:0] full,
    input wire [`DBF_WORD_W-1:0] a_constant,
    input wire [`DBF_WORD_W-1:0] a_q,
    input wire [`DBF_WORD_W-1:0] a_q_inv_neg,
    input wire [`DBF_WORD_W-1:0] b_constant,
    input wire [`DBF_WORD_W-1:0] b_q,
    input wire [`DBF_WORD_W-1:0] b_q_inv_neg,

    // stage 8: signs of the products
    input wire [`DBF_WORD_W-1:0] a_q8,
    input wire [`DBF_WORD_W-1:0] b_q8,

    // stage 9: second digit
    input wire [`DBF_WORD_W-1:0] c_constant9,
    input wire [`DBF_WORD_W-1:0] c_q9,
    input wire [`DBF_WORD_W-1:0] c_q_inv_neg9,
    input wire [`DBF_WORD_W-1:0] radix0_9,
    input wire [`DBF_WORD_W-1:0] half0_9,
    input wire [`DBF_WORD_W-1:0] half1_9,

    // stages 17 and 18: third digit
    input wire [`DBF_WORD_W-1:0] c_q17,
    input wire [`DBF_WORD_W-1:0] radix01_18,
    input wire [`DBF_WORD_W-1:0] half2_18,

    // stage 22: centering and the power-of-two reduction
    input wire [`DBF_WORD_W-1:0] product_low22,
    input wire [`DBF_WORD_W-1:0] mask22,

    output wire [`DBF_WORD_W-1:0] result
);

  localparam WORD_W = `DBF_WORD_W;
  localparam MONT_LATENCY = `DBF_MONT_LATENCY;
  localparam LOW_LATENCY = 3;
  localparam X0_LAST = MONT_LATENCY + 1 + LOW_LATENCY;
  localparam CLO_LAST = 2 * MONT_LATENCY + 2;
  localparam SUM_LAST = 2 * MONT_LATENCY + 2 + LOW_LATENCY + 1;
  localparam NEG_LAST = SUM_LAST;

  integer s;

  // operand assembly
  reg [WORD_W-1:0] x0_reg;
  reg [WORD_W-1:0] x1_reg;
  reg [WORD_W-1:0] x2_reg;

  always @(posedge clk) begin
    if (load_slot[0]) begin
      x0_reg <= load_word;
    end
    if (load_slot[1]) begin
      x1_reg <= load_word;
    end
    if (load_slot[2]) begin
      x2_reg <= load_word;
    end
  end

  // stage 0: lift centers the word, recovery takes residue differences
  wire lift_negative = (x0_reg >= half);
  wire [WORD_W-1:0] lift_magnitude = lift_negative ? full - x0_reg : x0_reg;
  wire below1 = (x1_reg < x0_reg);
  wire below2 = (x2_reg < x0_reg);
  wire [WORD_W-1:0] difference1 = below1 ? x0_reg - x1_reg : x1_reg - x0_reg;
  wire [WORD_W-1:0] difference2 = below2 ? x0_reg - x2_reg : x2_reg - x0_reg;

  reg [WORD_W-1:0] a_operand_reg;
  reg [WORD_W-1:0] b_operand_reg;
  reg [MONT_LATENCY:0] a_sign_reg;
  reg [MONT_LATENCY:0] b_sign_reg;
  reg [WORD_W-1:0] x0_stage_reg[0:X0_LAST];

  always @(posedge clk) begin
    if (fire) begin
      a_operand_reg <= lift ? lift_magnitude : difference1;
      b_operand_reg <= difference2;
      a_sign_reg[0] <= lift ? lift_negative : below1;
      b_sign_reg[0] <= below2;
      x0_stage_reg[0] <= lift ? {WORD_W{1'b0}} : x0_reg;
    end
    if (enable) begin
      a_sign_reg[MONT_LATENCY:1] <= a_sign_reg[MONT_LATENCY-1:0];
      b_sign_reg[MONT_LATENCY:1] <= b_sign_reg[MONT_LATENCY-1:0];
      for (s = 1; s <= X0_LAST; s = s + 1) begin
        x0_stage_reg[s] <= x0_stage_reg[s-1];
      end
    end
  end

  wire [WORD_W-1:0] a_product;
  wire [WORD_W-1:0] b_product;

  dbf_mont_mul u_mul_a (
      .clk(clk),
      .enable(enable),
      .a(a_operand_reg),
      .b(a_constant),
      .q(a_q),
      .q_inv_neg(a_q_inv_neg),
      .p(a_product)
  );

  dbf_mont_mul u_mul_b (
      .clk(clk),
      .enable(enable),
      .a(b_operand_reg),
      .b(b_constant),
      .q(b_q),
      .q_inv_neg(b_q_inv_neg),
      .p(b_product)
  );

  // stage 9: signed products, zero kept as zero
  wire a_flip = a_sign_reg[MONT_LATENCY] && (a_product != {WORD_W{1'b0}});
  wire b_flip = b_sign_reg[MONT_LATENCY] && (b_product != {WORD_W{1'b0}});

  reg [WORD_W-1:0] digit1_reg;
  reg [WORD_W-1:0] partial2_reg[MONT_LATENCY+1:2*MONT_LATENCY+1];

  always @(posedge clk) begin
    if (enable) begin
      digit1_reg <= a_flip ? a_q8 - a_product : a_product;
      partial2_reg[MONT_LATENCY+1] <= b_flip ? b_q8 - b_product : b_product;
      for (s = MONT_LATENCY + 2; s <= 2 * MONT_LATENCY + 1; s = s + 1) begin
        partial2_reg[s] <= partial2_reg[s-1];
      end
    end
  end

  // third digit
  wire [WORD_W-1:0] c_product;
  wire [WORD_W-1:0] digit2;

  dbf_mont_mul u_mul_c (
      .clk(clk),
      .enable(enable),
      .a(digit1_reg),
      .b(c_constant9),
      .q(c_q9),
      .q_inv_neg(c_q_inv_neg9),
      .p(c_product)
  );

  dbf_mod_sub u_digit2 (
      .clk(clk),
      .enable(enable),
      .a(partial2_reg[2*MONT_LATENCY+1]),
      .b(c_product),
      .q(c_q17),
      .s(digit2)
  );

  // low words of x0 + p0 y1 + p0 p1 y2
  wire [WORD_W-1:0] radix0_term;
  wire [WORD_W-1:0] radix01_term;

  dbf_p2u_mul_lo u_low0 (
      .clk(clk),
      .enable(enable),
      .a(digit1_reg),
      .b(radix0_9),
      .p(radix0_term)
  );

  dbf_p2u_mul_lo u_low01 (
      .clk(clk),
      .enable(enable),
      .a(digit2),
      .b(radix01_18),
      .p(radix01_term)
  );

  // mixed-radix digits compared with those of (P - 1) / 2, top digit last
  reg [CLO_LAST:MONT_LATENCY+2] above_low_reg;
  reg [NEG_LAST:CLO_LAST+1] negative_reg;
  reg [WORD_W-1:0] sum_stage_reg[X0_LAST+1:SUM_LAST];
  reg [WORD_W-1:0] result_reg;

  always @(posedge clk) begin
    if (enable) begin
      above_low_reg[MONT_LATENCY+2] <= (digit1_reg > half1_9)
          || ((digit1_reg == half1_9) && (x0_stage_reg[MONT_LATENCY+1] > half0_9));
      above_low_reg[CLO_LAST:MONT_LATENCY+3] <= above_low_reg[CLO_LAST-1:MONT_LATENCY+2];
      negative_reg[CLO_LAST+1] <= (digit2 > half2_18)
          || ((digit2 == half2_18) && above_low_reg[CLO_LAST]);
      negative_reg[NEG_LAST:CLO_LAST+2] <= negative_reg[NEG_LAST-1:CLO_LAST+1];
      sum_stage_reg[X0_LAST+1] <= x0_stage_reg[X0_LAST] + radix0_term;
      for (s = X0_LAST + 2; s < SUM_LAST; s = s + 1) begin
        sum_stage_reg[s] <= sum_stage_reg[s-1];
      end
      sum_stage_reg[SUM_LAST] <= sum_stage_reg[SUM_LAST-1] + radix01_term;
      result_reg <= (sum_stage_reg[SUM_LAST]
          - (negative_reg[NEG_LAST] ? product_low22 : {WORD_W{1'b0}})) & mask22;
    end
  end

  assign result = result_reg;

endmodule
