`include "dbf_defs.vh"

module dbf_mont_mul_add (
    input  wire                   clk,
    input  wire                   enable,
    input  wire [`DBF_WORD_W-1:0] a,
    input  wire [`DBF_WORD_W-1:0] b,
    input  wire [`DBF_WORD_W-1:0] c,
    input  wire [`DBF_WORD_W-1:0] q,
    input  wire [`DBF_WORD_W-1:0] q_inv_neg,
    output wire [`DBF_WORD_W-1:0] p
);

  localparam WORD_W = `DBF_WORD_W;
  localparam HALF_W = WORD_W / 2;
  localparam PROD_W = 2 * HALF_W;
  localparam SUM_W = PROD_W + 2;

  // stage 1: partial products of a b + c
  // each half of c is added into one partial product, which stays below 2^32
  reg [PROD_W-1:0] ab00_reg;
  reg [PROD_W-1:0] ab01_reg;
  reg [PROD_W-1:0] ab10_reg;
  reg [PROD_W-1:0] ab11_reg;
  reg [WORD_W-1:0] q1_reg;
  reg [WORD_W-1:0] q_inv1_reg;

  always @(posedge clk) begin
    if (enable) begin
      ab00_reg   <= a[HALF_W-1:0] * b[HALF_W-1:0] + {{HALF_W{1'b0}}, c[HALF_W-1:0]};
      ab01_reg   <= a[HALF_W-1:0] * b[WORD_W-1:HALF_W];
      ab10_reg   <= a[WORD_W-1:HALF_W] * b[HALF_W-1:0] + {{HALF_W{1'b0}}, c[WORD_W-1:HALF_W]};
      ab11_reg   <= a[WORD_W-1:HALF_W] * b[WORD_W-1:HALF_W];
      q1_reg     <= q;
      q_inv1_reg <= q_inv_neg;
    end
  end

  // stage 2: middle column of a b + c
  reg [ SUM_W-1:0] ab_mid_reg;
  reg [HALF_W-1:0] ab_low_reg;
  reg [PROD_W-1:0] ab_high_reg;
  reg [WORD_W-1:0] q2_reg;
  reg [WORD_W-1:0] q_inv2_reg;

  always @(posedge clk) begin
    if (enable) begin
      ab_mid_reg <= {{HALF_W + 2{1'b0}}, ab00_reg[PROD_W-1:HALF_W]}
                    + {2'b00, ab01_reg}
                    + {2'b00, ab10_reg};
      ab_low_reg <= ab00_reg[HALF_W-1:0];
      ab_high_reg <= ab11_reg;
      q2_reg <= q1_reg;
      q_inv2_reg <= q_inv1_reg;
    end
  end

  // stage 3: partial products of m, upper half of a b + c
  wire [HALF_W-1:0] t_low0 = ab_low_reg;
  wire [HALF_W-1:0] t_low1 = ab_mid_reg[HALF_W-1:0];
  wire [HALF_W-1:0] m_cross0 = t_low0 * q_inv2_reg[WORD_W-1:HALF_W];
  wire [HALF_W-1:0] m_cross1 = t_low1 * q_inv2_reg[HALF_W-1:0];

  reg [PROD_W-1:0] m00_reg;
  reg [HALF_W-1:0] m_cross0_reg;
  reg [HALF_W-1:0] m_cross1_reg;
  reg [WORD_W-1:0] t_high3_reg;
  reg t_nonzero3_reg;
  reg [WORD_W-1:0] q3_reg;

  always @(posedge clk) begin
    if (enable) begin
      m00_reg <= t_low0 * q_inv2_reg[HALF_W-1:0];
      m_cross0_reg <= m_cross0;
      m_cross1_reg <= m_cross1;
      t_high3_reg <= ab_high_reg + {{HALF_W - 2{1'b0}}, ab_mid_reg[SUM_W-1:HALF_W]};
      t_nonzero3_reg <= |{t_low1, t_low0};
      q3_reg <= q2_reg;
    end
  end

  // stage 4: m = t q_inv_neg mod 2^32
  reg [WORD_W-1:0] m_reg;
  reg [WORD_W-1:0] t_high4_reg;
  reg t_nonzero4_reg;
  reg [WORD_W-1:0] q4_reg;

  always @(posedge clk) begin
    if (enable) begin
      m_reg[HALF_W-1:0] <= m00_reg[HALF_W-1:0];
      m_reg[WORD_W-1:HALF_W] <= m00_reg[PROD_W-1:HALF_W] + m_cross0_reg + m_cross1_reg;
      t_high4_reg <= t_high3_reg;
      t_nonzero4_reg <= t_nonzero3_reg;
      q4_reg <= q3_reg;
    end
  end

  // stage 5: partial products of m q
  // the low halves of mq00 and of the middle column only cancel the low
  // word of t, so they are left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PROD_W-1:0] mq00_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PROD_W-1:0] mq01_reg;
  reg [PROD_W-1:0] mq10_reg;
  reg [PROD_W-1:0] mq11_reg;
  reg [WORD_W-1:0] t_high5_reg;
  reg t_nonzero5_reg;
  reg [WORD_W-1:0] q5_reg;

  always @(posedge clk) begin
    if (enable) begin
      mq00_reg <= m_reg[HALF_W-1:0] * q4_reg[HALF_W-1:0];
      mq01_reg <= m_reg[HALF_W-1:0] * q4_reg[WORD_W-1:HALF_W];
      mq10_reg <= m_reg[WORD_W-1:HALF_W] * q4_reg[HALF_W-1:0];
      mq11_reg <= m_reg[WORD_W-1:HALF_W] * q4_reg[WORD_W-1:HALF_W];
      t_high5_reg <= t_high4_reg;
      t_nonzero5_reg <= t_nonzero4_reg;
      q5_reg <= q4_reg;
    end
  end

  // stage 6: middle column of m q, high words summed
  // the low word of t + m q is zero by construction, so its carry out is
  // exactly one whenever the low word of t is non-zero.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ SUM_W-1:0] mq_mid_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [WORD_W-1:0] high_sum_reg;
  reg [WORD_W-1:0] q6_reg;

  always @(posedge clk) begin
    if (enable) begin
      mq_mid_reg <= {{HALF_W + 2{1'b0}}, mq00_reg[PROD_W-1:HALF_W]}
                    + {2'b00, mq01_reg}
                    + {2'b00, mq10_reg};
      high_sum_reg <= t_high5_reg + mq11_reg + {{WORD_W - 1{1'b0}}, t_nonzero5_reg};
      q6_reg <= q5_reg;
    end
  end

  // stage 7: (t + m q) / 2^32, below 2q
  reg [WORD_W-1:0] r_reg;
  reg [WORD_W-1:0] q7_reg;

  always @(posedge clk) begin
    if (enable) begin
      r_reg  <= high_sum_reg + {{HALF_W - 2{1'b0}}, mq_mid_reg[SUM_W-1:HALF_W]};
      q7_reg <= q6_reg;
    end
  end

  // stage 8: final subtraction
  wire [  WORD_W:0] r_minus_q = {1'b0, r_reg} - {1'b0, q7_reg};
  reg  [WORD_W-1:0] p_reg;

  always @(posedge clk) begin
    if (enable) begin
      p_reg <= r_minus_q[WORD_W] ? r_reg : r_minus_q[WORD_W-1:0];
    end
  end

  assign p = p_reg;

endmodule
