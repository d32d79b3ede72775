`include "dbf_defs.vh"

module dbf_ewu_lane (
    input  wire                   clk,
    input  wire                   enable,
    input  wire [            4:0] load_scratch,
    input  wire [`DBF_WORD_W-1:0] scratch_word,
    input  wire [            4:0] load_chain,
    input  wire [`DBF_WORD_W-1:0] chain_word,
    input  wire                   fire,
    input  wire [            1:0] m0_y_select,
    input  wire [            2:0] m1_x_select,
    input  wire [            1:0] m1_y_select,
    input  wire                   m1_load,
    input  wire [`DBF_WORD_W-1:0] immediate,
    input  wire [`DBF_WORD_W-1:0] immediate_neg,
    input  wire [`DBF_WORD_W-1:0] minus_one,
    input  wire [`DBF_WORD_W-1:0] drop_modulus,
    input  wire [`DBF_WORD_W-1:0] drop_half,
    input  wire [`DBF_WORD_W-1:0] l1_q,
    input  wire [`DBF_WORD_W-1:0] l1_q_inv_neg,
    input  wire [`DBF_WORD_W-1:0] l2_r2,
    input  wire [`DBF_WORD_W-1:0] l2_q,
    input  wire [`DBF_WORD_W-1:0] l2_q_inv_neg,
    input  wire [`DBF_WORD_W-1:0] final_q,
    input  wire                   final_use_m1,
    output wire [`DBF_WORD_W-1:0] result
);

  localparam WORD_W = `DBF_WORD_W;

  localparam SLOT_A = 0;
  localparam SLOT_B = 1;
  localparam SLOT_D0 = 2;
  localparam SLOT_C = 3;
  localparam SLOT_D1 = 4;

  localparam [1:0] Y0_ONE = 2'd0;
  localparam [1:0] Y0_IMM = 2'd1;
  localparam [1:0] Y0_B = 2'd2;
  localparam [1:0] Y0_C = 2'd3;

  localparam [2:0] X1_B = 3'd0;
  localparam [2:0] X1_C = 3'd1;
  localparam [2:0] X1_D0 = 3'd2;
  localparam [2:0] X1_D1 = 3'd3;
  localparam [2:0] X1_CENTERED = 3'd4;

  localparam [1:0] Y1_ONE = 2'd0;
  localparam [1:0] Y1_MINUS_ONE = 2'd1;
  localparam [1:0] Y1_IMM = 2'd2;
  localparam [1:0] Y1_CENTERED = 2'd3;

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

  // rescale centering: [b] = b - p above (p - 1) / 2
  wire above_half = (operand_b_reg > drop_half);
  wire [WORD_W-1:0] centered_magnitude = drop_modulus - operand_b_reg;

  reg [WORD_W-1:0] m0_y_next;
  reg [WORD_W-1:0] m1_x_next;
  reg [WORD_W-1:0] m1_y_next;

  always @(*) begin
    case (m0_y_select)
      Y0_ONE:  m0_y_next = {{WORD_W - 1{1'b0}}, 1'b1};
      Y0_IMM:  m0_y_next = immediate;
      Y0_B:    m0_y_next = operand_b_reg;
      Y0_C:    m0_y_next = operand_c_reg;
      default: m0_y_next = operand_b_reg;
    endcase
    case (m1_x_select)
      X1_B: m1_x_next = operand_b_reg;
      X1_C: m1_x_next = operand_c_reg;
      X1_D0: m1_x_next = operand_d0_reg;
      X1_D1: m1_x_next = operand_d1_reg;
      X1_CENTERED: m1_x_next = above_half ? centered_magnitude : operand_b_reg;
      default: m1_x_next = operand_b_reg;
    endcase
    case (m1_y_select)
      Y1_ONE: m1_y_next = {{WORD_W - 1{1'b0}}, 1'b1};
      Y1_MINUS_ONE: m1_y_next = minus_one;
      Y1_IMM: m1_y_next = immediate;
      Y1_CENTERED: m1_y_next = above_half ? immediate : immediate_neg;
      default: m1_y_next = {{WORD_W - 1{1'b0}}, 1'b1};
    endcase
  end

  // multiplier inputs, held between rows
  reg [WORD_W-1:0] m0_x_reg;
  reg [WORD_W-1:0] m0_y_reg;
  reg [WORD_W-1:0] m1_x_reg;
  reg [WORD_W-1:0] m1_y_reg;

  always @(posedge clk) begin
    if (fire) begin
      m0_x_reg <= operand_a_reg;
      m0_y_reg <= m0_y_next;
    end
    if (fire && m1_load) begin
      m1_x_reg <= m1_x_next;
      m1_y_reg <= m1_y_next;
    end
  end

  // x y 2^-32, then times 2^64 back to normal form
  wire [WORD_W-1:0] m0_product;
  wire [WORD_W-1:0] m1_product;
  wire [WORD_W-1:0] m0_normal;
  wire [WORD_W-1:0] m1_normal;

  dbf_mont_mul u_m0 (
      .clk(clk),
      .enable(enable),
      .a(m0_x_reg),
      .b(m0_y_reg),
      .q(l1_q),
      .q_inv_neg(l1_q_inv_neg),
      .p(m0_product)
  );

  dbf_mont_mul u_m1 (
      .clk(clk),
      .enable(enable),
      .a(m1_x_reg),
      .b(m1_y_reg),
      .q(l1_q),
      .q_inv_neg(l1_q_inv_neg),
      .p(m1_product)
  );

  dbf_mont_mul u_m2 (
      .clk(clk),
      .enable(enable),
      .a(m0_product),
      .b(l2_r2),
      .q(l2_q),
      .q_inv_neg(l2_q_inv_neg),
      .p(m0_normal)
  );

  dbf_mont_mul u_m3 (
      .clk(clk),
      .enable(enable),
      .a(m1_product),
      .b(l2_r2),
      .q(l2_q),
      .q_inv_neg(l2_q_inv_neg),
      .p(m1_normal)
  );

  // final sum
  wire [WORD_W-1:0] addend = final_use_m1 ? m1_normal : {WORD_W{1'b0}};

  dbf_mod_add u_sum (
      .clk(clk),
      .enable(enable),
      .a(m0_normal),
      .b(addend),
      .q(final_q),
      .s(result)
  );

endmodule
