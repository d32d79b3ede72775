`include "dbf_defs.vh"

module dbf_barrett_mul_add (
    input  wire                   clk,
    input  wire                   enable,
    input  wire [`DBF_WORD_W-1:0] a,
    input  wire [`DBF_WORD_W-1:0] b,
    input  wire [`DBF_WORD_W-1:0] c,
    input  wire [`DBF_WORD_W-1:0] q,
    input  wire [`DBF_WORD_W-1:0] mu,
    output wire [`DBF_WORD_W-1:0] p
);

  localparam WORD_W = `DBF_WORD_W;
  localparam HALF_W = WORD_W / 2;
  localparam PROD_W = 2 * HALF_W;
  localparam SUM_W = PROD_W + 2;
  localparam Q_W = WORD_W - 1;
  localparam SHIFT_W = 4;
  localparam QUOTIENT_IN_W = WORD_W + 1;
  localparam TOP_W = WORD_W + 2;
  localparam HIGH_W = WORD_W + 3;
  localparam REM_W = WORD_W + 1;
  localparam CROSS_W = HALF_W + 1;

  integer i;

  // leading one of q, counted from bit 16
  // q lies in (2^16, 2^31), so bits 17 to 30 map to 1 to 14 by their low bits.
  reg [SHIFT_W-1:0] shift_next;

  always @(*) begin
    shift_next = {SHIFT_W{1'b0}};
    for (i = HALF_W + 1; i < Q_W; i = i + 1) begin
      if (q[i]) begin
        shift_next = i[SHIFT_W-1:0];
      end
    end
  end

  // stage 1: partial products of t = a b + c
  // each half of c is added into one partial product, which stays below 2^32
  reg [PROD_W-1:0] ab00_reg;
  reg [PROD_W-1:0] ab01_reg;
  reg [PROD_W-1:0] ab10_reg;
  reg [PROD_W-1:0] ab11_reg;
  reg [Q_W-1:0] q1_reg;
  reg [WORD_W-1:0] mu1_reg;
  reg [SHIFT_W-1:0] shift1_reg;

  always @(posedge clk) begin
    if (enable) begin
      ab00_reg   <= a[HALF_W-1:0] * b[HALF_W-1:0] + {{HALF_W{1'b0}}, c[HALF_W-1:0]};
      ab01_reg   <= a[HALF_W-1:0] * b[WORD_W-1:HALF_W];
      ab10_reg   <= a[WORD_W-1:HALF_W] * b[HALF_W-1:0] + {{HALF_W{1'b0}}, c[WORD_W-1:HALF_W]};
      ab11_reg   <= a[WORD_W-1:HALF_W] * b[WORD_W-1:HALF_W];
      q1_reg     <= q[Q_W-1:0];
      mu1_reg    <= mu;
      shift1_reg <= shift_next;
    end
  end

  // stage 2: middle column of t
  reg [ SUM_W-1:0] ab_mid_reg;
  reg [HALF_W-1:0] ab_low_reg;
  reg [PROD_W-1:0] ab_high_reg;
  reg [   Q_W-1:0] q2_reg;
  reg [WORD_W-1:0] mu2_reg;
  reg [SHIFT_W-1:0] shift2_reg;

  always @(posedge clk) begin
    if (enable) begin
      ab_mid_reg <= {{HALF_W + 2{1'b0}}, ab00_reg[PROD_W-1:HALF_W]}
                    + {2'b00, ab01_reg}
                    + {2'b00, ab10_reg};
      ab_low_reg <= ab00_reg[HALF_W-1:0];
      ab_high_reg <= ab11_reg;
      q2_reg <= q1_reg;
      mu2_reg <= mu1_reg;
      shift2_reg <= shift1_reg;
    end
  end

  // stage 3: high word of t, then t >> (n - 1) for q of n bits
  // t < q 2^32, so the shifted word is below 2^33 and the high word below 2^31.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] t_high = ab_high_reg + {{HALF_W - 2{1'b0}}, ab_mid_reg[SUM_W-1:HALF_W]};
  wire [2*PROD_W-HALF_W-1:0] t_upper = {t_high, ab_mid_reg[HALF_W-1:0]};
  wire [2*PROD_W-HALF_W-1:0] t_shifted = t_upper >> shift2_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [QUOTIENT_IN_W-1:0] t1_reg;
  reg [REM_W-1:0] t_low3_reg;
  reg [Q_W-1:0] q3_reg;
  reg [WORD_W-1:0] mu3_reg;

  always @(posedge clk) begin
    if (enable) begin
      t1_reg <= t_shifted[QUOTIENT_IN_W-1:0];
      t_low3_reg <= {t_high[0], ab_mid_reg[HALF_W-1:0], ab_low_reg};
      q3_reg <= q2_reg;
      mu3_reg <= mu2_reg;
    end
  end

  // stage 4: partial products of t1 (2^32 + mu)
  // The low by low product is left out. It is below 2^32, so the estimate
  // falls short by under half a unit, and r still stays below 3q.
  reg [PROD_W-1:0] tm01_reg;
  reg [PROD_W-1:0] tm10_reg;
  reg [PROD_W-1:0] tm11_reg;
  reg [TOP_W-1:0] top_reg;
  reg [REM_W-1:0] t_low4_reg;
  reg [Q_W-1:0] q4_reg;

  always @(posedge clk) begin
    if (enable) begin
      tm01_reg <= t1_reg[HALF_W-1:0] * mu3_reg[WORD_W-1:HALF_W];
      tm10_reg <= t1_reg[WORD_W-1:HALF_W] * mu3_reg[HALF_W-1:0];
      tm11_reg <= t1_reg[WORD_W-1:HALF_W] * mu3_reg[WORD_W-1:HALF_W];
      top_reg <= {1'b0, t1_reg} + {2'b00, (t1_reg[WORD_W] ? mu3_reg : {WORD_W{1'b0}})};
      t_low4_reg <= t_low3_reg;
      q4_reg <= q3_reg;
    end
  end

  // stage 5: middle column and high sum of the estimate
  // with no low by low product, the low half of the middle column carries
  // nothing upward, so only its upper bits are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CROSS_W+HALF_W-1:0] tm_mid = {1'b0, tm01_reg} + {1'b0, tm10_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [CROSS_W-1:0] tm_mid_reg;
  reg [HIGH_W-1:0] tm_high_reg;
  reg [REM_W-1:0] t_low5_reg;
  reg [Q_W-1:0] q5_reg;

  always @(posedge clk) begin
    if (enable) begin
      tm_mid_reg <= tm_mid[CROSS_W+HALF_W-1:HALF_W];
      tm_high_reg <= {{HIGH_W - PROD_W{1'b0}}, tm11_reg} + {1'b0, top_reg};
      t_low5_reg <= t_low4_reg;
      q5_reg <= q4_reg;
    end
  end

  // stage 6: quotient estimate, never above floor(t / q)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HIGH_W-1:0] estimate = tm_high_reg + {{HIGH_W - CROSS_W{1'b0}}, tm_mid_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [WORD_W-1:0] quotient_reg;
  reg [REM_W-1:0] t_low6_reg;
  reg [Q_W-1:0] q6_reg;

  always @(posedge clk) begin
    if (enable) begin
      quotient_reg <= estimate[WORD_W:1];
      t_low6_reg <= t_low5_reg;
      q6_reg <= q5_reg;
    end
  end

  // stage 7: low 33 bits of quotient q
  // only bit 0 of the high by high product reaches bit 32
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] qq01 = quotient_reg[HALF_W-1:0] * {1'b0, q6_reg[Q_W-1:HALF_W]};
  wire [PROD_W-1:0] qq10 = quotient_reg[WORD_W-1:HALF_W] * q6_reg[HALF_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  reg [PROD_W-1:0] qq00_reg;
  reg [CROSS_W-1:0] qq01_reg;
  reg [CROSS_W-1:0] qq10_reg;
  reg qq11_reg;
  reg [REM_W-1:0] t_low7_reg;
  reg [Q_W-1:0] q7_reg;

  always @(posedge clk) begin
    if (enable) begin
      qq00_reg <= quotient_reg[HALF_W-1:0] * q6_reg[HALF_W-1:0];
      qq01_reg <= qq01[CROSS_W-1:0];
      qq10_reg <= qq10[CROSS_W-1:0];
      qq11_reg <= quotient_reg[HALF_W] & q6_reg[HALF_W];
      t_low7_reg <= t_low6_reg;
      q7_reg <= q6_reg;
    end
  end

  // stage 8: low part of t - quotient q, mod 2^33
  reg [REM_W-1:0] partial_reg;
  reg [CROSS_W-1:0] qq_mid_reg;
  reg [Q_W-1:0] q8_reg;

  always @(posedge clk) begin
    if (enable) begin
      partial_reg <= t_low7_reg - {qq11_reg, qq00_reg};
      qq_mid_reg <= qq01_reg + qq10_reg;
      q8_reg <= q7_reg;
    end
  end

  // stage 9: r = t - quotient q, in [0, 3q)
  reg [REM_W-1:0] r_reg;
  reg [  Q_W-1:0] q9_reg;

  always @(posedge clk) begin
    if (enable) begin
      r_reg  <= partial_reg - {qq_mid_reg, {HALF_W{1'b0}}};
      q9_reg <= q8_reg;
    end
  end

  // stage 10: subtract q or 2q
  wire [REM_W:0] r_minus_q = {1'b0, r_reg} - {3'b000, q9_reg};
  wire [REM_W:0] r_minus_2q = {1'b0, r_reg} - {2'b00, q9_reg, 1'b0};
  reg [WORD_W-1:0] p_reg;

  always @(posedge clk) begin
    if (enable) begin
      if (!r_minus_2q[REM_W]) begin
        p_reg <= r_minus_2q[WORD_W-1:0];
      end else if (!r_minus_q[REM_W]) begin
        p_reg <= r_minus_q[WORD_W-1:0];
      end else begin
        p_reg <= r_reg[WORD_W-1:0];
      end
    end
  end

  assign p = p_reg;

endmodule
