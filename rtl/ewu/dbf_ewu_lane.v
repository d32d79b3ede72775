`include "dbf_defs.vh"

module dbf_ewu_lane (
    input  wire                   clk,
    input  wire                   enable,
    input  wire [            4:0] load_scratch,
    input  wire [`DBF_WORD_W-1:0] scratch_word,
    input  wire [            4:0] load_chain,
    input  wire [`DBF_WORD_W-1:0] chain_word,
    input  wire                   fire,
    input  wire                   x_select,
    input  wire                   sum_subtract,
    input  wire [            1:0] y_select,
    input  wire [            1:0] z_select,
    input  wire [`DBF_WORD_W-1:0] constant,
    input  wire [`DBF_WORD_W-1:0] offset_low,
    input  wire [`DBF_WORD_W-1:0] offset_high,
    input  wire [`DBF_WORD_W-1:0] drop_half,
    input  wire [`DBF_WORD_W-1:0] product_q,
    input  wire [`DBF_WORD_W-1:0] product_mu,
    output wire [`DBF_WORD_W-1:0] result
);

  localparam WORD_W = `DBF_WORD_W;

  localparam SLOT_A = 0;
  localparam SLOT_B = 1;
  localparam SLOT_D0 = 2;
  localparam SLOT_C = 3;
  localparam SLOT_D1 = 4;

  localparam X_A = 1'b0;

  localparam [1:0] Y_B = 2'd0;
  localparam [1:0] Y_C = 2'd1;
  localparam [1:0] Y_CONSTANT = 2'd2;

  localparam [1:0] Z_ZERO = 2'd0;
  localparam [1:0] Z_C = 2'd1;
  localparam [1:0] Z_D0 = 2'd2;
  localparam [1:0] Z_D1 = 2'd3;

  // operand assembly
  reg [WORD_W-1:0] operand_a_reg;
  reg [WORD_W-1:0] operand_b_reg;
  reg [WORD_W-1:0] operand_c_reg;
  reg [WORD_W-1:0] operand_d0_reg;
  reg [WORD_W-1:0] operand_d1_reg;

  always @(posedge clk) begin
    if (load_scratch[SLOT_A]) begin
      operand_a_reg <= scratch_word;
    end else if (load_chain[SLOT_A]) begin
      operand_a_reg <= chain_word;
    end
    if (load_scratch[SLOT_B]) begin
      operand_b_reg <= scratch_word;
    end else if (load_chain[SLOT_B]) begin
      operand_b_reg <= chain_word;
    end
    if (load_scratch[SLOT_C]) begin
      operand_c_reg <= scratch_word;
    end else if (load_chain[SLOT_C]) begin
      operand_c_reg <= chain_word;
    end
    if (load_scratch[SLOT_D0]) begin
      operand_d0_reg <= scratch_word;
    end
    if (load_scratch[SLOT_D1]) begin
      operand_d1_reg <= scratch_word;
    end
  end

  // front sum a + offset +/- b
  // the sum is formed for both offsets while b is compared, and its true
  // value always lies in [0, 2^32), so the adders may wrap.
  wire [WORD_W-1:0] b_term = sum_subtract ? ~operand_b_reg : operand_b_reg;
  wire [WORD_W-1:0] carry_in = {{WORD_W - 1{1'b0}}, sum_subtract};
  wire [WORD_W-1:0] sum_low = operand_a_reg + offset_low + b_term + carry_in;
  wire [WORD_W-1:0] sum_high = operand_a_reg + offset_high + b_term + carry_in;
  wire above_half = (operand_b_reg > drop_half);

  reg [WORD_W-1:0] product_x_next;
  reg [WORD_W-1:0] product_y_next;
  reg [WORD_W-1:0] product_z_next;

  always @(*) begin
    case (x_select)
      X_A: product_x_next = operand_a_reg;
      default: product_x_next = above_half ? sum_high : sum_low;
    endcase
    case (y_select)
      Y_B: product_y_next = operand_b_reg;
      Y_C: product_y_next = operand_c_reg;
      Y_CONSTANT: product_y_next = constant;
      default: product_y_next = constant;
    endcase
    product_z_next = {WORD_W{1'b0}};
    case (z_select)
      Z_ZERO: product_z_next = {WORD_W{1'b0}};
      Z_C: product_z_next = operand_c_reg;
      Z_D0: product_z_next = operand_d0_reg;
      Z_D1: product_z_next = operand_d1_reg;
    endcase
  end

  // product inputs, held between rows
  reg [WORD_W-1:0] product_x_reg;
  reg [WORD_W-1:0] product_y_reg;
  reg [WORD_W-1:0] product_z_reg;

  always @(posedge clk) begin
    if (fire) begin
      product_x_reg <= product_x_next;
      product_y_reg <= product_y_next;
      product_z_reg <= product_z_next;
    end
  end

  // (x y + z) mod q
  dbf_barrett_mul_add u_product (
      .clk(clk),
      .enable(enable),
      .a(product_x_reg),
      .b(product_y_reg),
      .c(product_z_reg),
      .q(product_q),
      .mu(product_mu),
      .p(result)
  );

endmodule
