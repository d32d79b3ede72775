`include "dbf_defs.vh"

module dbf_msa_reducer (
    input wire clk,
    input wire rst,

    // sum t, low word in the cycle of sum_valid, high part one cycle later
    input wire                              sum_valid,
    input wire [           `DBF_WORD_W-1:0] sum_low,
    input wire [`DBF_ACC_W-`DBF_WORD_W-1:0] sum_high,

    // modulus of the row, each in the cycle its stage needs it
    input wire [`DBF_WORD_W-1:0] q_inv_neg_stage0,
    input wire [`DBF_WORD_W-1:0] q_stage2,
    input wire [`DBF_WORD_W-1:0] q_inv_neg_stage5,
    input wire [`DBF_WORD_W-1:0] q_stage7,
    input wire [`DBF_WORD_W-1:0] q_stage10,

    // t 2^-64 mod q
    output wire                   residue_valid,
    output wire [`DBF_WORD_W-1:0] residue
);

  localparam WORD_W = `DBF_WORD_W;
  localparam HALF_W = WORD_W / 2;
  localparam PROD_W = 2 * HALF_W;
  localparam MID_W = PROD_W + 2;
  localparam HIGH_W = `DBF_ACC_W - WORD_W;
  localparam T1_W = HIGH_W + 1;
  localparam T1_HIGH_W = T1_W - WORD_W;
  localparam T2_W = WORD_W + 2;
  localparam STAGES = 11;

  reg [STAGES-1:0] valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], sum_valid};
    end
  end

  // first step: m1 = t q' mod 2^32, partial products
  reg [PROD_W-1:0] m1_low_reg;
  reg [HALF_W-1:0] m1_cross0_reg;
  reg [HALF_W-1:0] m1_cross1_reg;
  reg t_nonzero1_reg;

  wire [HALF_W-1:0] m1_cross0 = sum_low[HALF_W-1:0] * q_inv_neg_stage0[WORD_W-1:HALF_W];
  wire [HALF_W-1:0] m1_cross1 = sum_low[WORD_W-1:HALF_W] * q_inv_neg_stage0[HALF_W-1:0];

  always @(posedge clk) begin
    if (sum_valid) begin
      m1_low_reg <= sum_low[HALF_W-1:0] * q_inv_neg_stage0[HALF_W-1:0];
      m1_cross0_reg <= m1_cross0;
      m1_cross1_reg <= m1_cross1;
      t_nonzero1_reg <= |sum_low;
    end
  end

  // m1, and the high part of t joins
  reg [WORD_W-1:0] m1_reg;
  reg [HIGH_W-1:0] t_high2_reg;
  reg t_nonzero2_reg;

  always @(posedge clk) begin
    if (valid_reg[0]) begin
      m1_reg[HALF_W-1:0] <= m1_low_reg[HALF_W-1:0];
      m1_reg[WORD_W-1:HALF_W] <= m1_low_reg[PROD_W-1:HALF_W] + m1_cross0_reg + m1_cross1_reg;
      t_high2_reg <= sum_high;
      t_nonzero2_reg <= t_nonzero1_reg;
    end
  end

  // m1 q partial products
  // the low half of mq00 only cancels the low word of t, so it is unused
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PROD_W-1:0] mq00_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PROD_W-1:0] mq01_reg;
  reg [PROD_W-1:0] mq10_reg;
  reg [PROD_W-1:0] mq11_reg;
  reg [HIGH_W-1:0] t_high3_reg;
  reg t_nonzero3_reg;

  always @(posedge clk) begin
    if (valid_reg[1]) begin
      mq00_reg <= m1_reg[HALF_W-1:0] * q_stage2[HALF_W-1:0];
      mq01_reg <= m1_reg[HALF_W-1:0] * q_stage2[WORD_W-1:HALF_W];
      mq10_reg <= m1_reg[WORD_W-1:HALF_W] * q_stage2[HALF_W-1:0];
      mq11_reg <= m1_reg[WORD_W-1:HALF_W] * q_stage2[WORD_W-1:HALF_W];
      t_high3_reg <= t_high2_reg;
      t_nonzero3_reg <= t_nonzero2_reg;
    end
  end

  // middle column of m1 q, high words of t and m1 q summed
  // the low word of t + m1 q is zero by construction, so it carries one
  // into the high word exactly when the low word of t is non-zero.
  wire [MID_W-1:0] mq_mid = {{HALF_W + 2{1'b0}}, mq00_reg[PROD_W-1:HALF_W]}
                            + {2'b00, mq01_reg} + {2'b00, mq10_reg};

  /* verilator lint_off UNUSEDSIGNAL */
  reg [MID_W-1:0] mq_mid_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [T1_W-1:0] high_sum4_reg;

  always @(posedge clk) begin
    if (valid_reg[2]) begin
      mq_mid_reg <= mq_mid;
      high_sum4_reg <= {t_high3_reg[HIGH_W-1], t_high3_reg}
                       + {{T1_W - PROD_W{1'b0}}, mq11_reg}
                       + {{T1_W - 1{1'b0}}, t_nonzero3_reg};
    end
  end

  // t1 = (t + m1 q) / 2^32
  reg [T1_W-1:0] t1_reg;

  always @(posedge clk) begin
    if (valid_reg[3]) begin
      t1_reg <= high_sum4_reg + {{T1_W - (MID_W - HALF_W) {1'b0}}, mq_mid_reg[MID_W-1:HALF_W]};
    end
  end

  // second step: m2 = t1 q' mod 2^32, partial products
  reg [PROD_W-1:0] m2_low_reg;
  reg [HALF_W-1:0] m2_cross0_reg;
  reg [HALF_W-1:0] m2_cross1_reg;
  reg [T1_HIGH_W-1:0] t1_high6_reg;
  reg t1_nonzero6_reg;

  wire [HALF_W-1:0] m2_cross0 = t1_reg[HALF_W-1:0] * q_inv_neg_stage5[WORD_W-1:HALF_W];
  wire [HALF_W-1:0] m2_cross1 = t1_reg[WORD_W-1:HALF_W] * q_inv_neg_stage5[HALF_W-1:0];

  always @(posedge clk) begin
    if (valid_reg[4]) begin
      m2_low_reg <= t1_reg[HALF_W-1:0] * q_inv_neg_stage5[HALF_W-1:0];
      m2_cross0_reg <= m2_cross0;
      m2_cross1_reg <= m2_cross1;
      t1_high6_reg <= t1_reg[T1_W-1:WORD_W];
      t1_nonzero6_reg <= |t1_reg[WORD_W-1:0];
    end
  end

  // m2
  reg [WORD_W-1:0] m2_reg;
  reg [T1_HIGH_W-1:0] t1_high7_reg;
  reg t1_nonzero7_reg;

  always @(posedge clk) begin
    if (valid_reg[5]) begin
      m2_reg[HALF_W-1:0] <= m2_low_reg[HALF_W-1:0];
      m2_reg[WORD_W-1:HALF_W] <= m2_low_reg[PROD_W-1:HALF_W] + m2_cross0_reg + m2_cross1_reg;
      t1_high7_reg <= t1_high6_reg;
      t1_nonzero7_reg <= t1_nonzero6_reg;
    end
  end

  // m2 q partial products
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PROD_W-1:0] nq00_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PROD_W-1:0] nq01_reg;
  reg [PROD_W-1:0] nq10_reg;
  reg [PROD_W-1:0] nq11_reg;
  reg [T1_HIGH_W-1:0] t1_high8_reg;
  reg t1_nonzero8_reg;

  always @(posedge clk) begin
    if (valid_reg[6]) begin
      nq00_reg <= m2_reg[HALF_W-1:0] * q_stage7[HALF_W-1:0];
      nq01_reg <= m2_reg[HALF_W-1:0] * q_stage7[WORD_W-1:HALF_W];
      nq10_reg <= m2_reg[WORD_W-1:HALF_W] * q_stage7[HALF_W-1:0];
      nq11_reg <= m2_reg[WORD_W-1:HALF_W] * q_stage7[WORD_W-1:HALF_W];
      t1_high8_reg <= t1_high7_reg;
      t1_nonzero8_reg <= t1_nonzero7_reg;
    end
  end

  // middle column of m2 q, high words summed
  wire [MID_W-1:0] nq_mid = {{HALF_W + 2{1'b0}}, nq00_reg[PROD_W-1:HALF_W]}
                            + {2'b00, nq01_reg} + {2'b00, nq10_reg};

  /* verilator lint_off UNUSEDSIGNAL */
  reg [MID_W-1:0] nq_mid_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [T2_W-1:0] high_sum9_reg;

  always @(posedge clk) begin
    if (valid_reg[7]) begin
      nq_mid_reg <= nq_mid;
      high_sum9_reg <= {{T2_W - T1_HIGH_W{t1_high8_reg[T1_HIGH_W-1]}}, t1_high8_reg}
                       + {{T2_W - PROD_W{1'b0}}, nq11_reg}
                       + {{T2_W - 1{1'b0}}, t1_nonzero8_reg};
    end
  end

  // t2 = (t1 + m2 q) / 2^32, in (-q, 2q)
  reg [T2_W-1:0] t2_reg;

  always @(posedge clk) begin
    if (valid_reg[8]) begin
      t2_reg <= high_sum9_reg + {{T2_W - (MID_W - HALF_W) {1'b0}}, nq_mid_reg[MID_W-1:HALF_W]};
    end
  end

  // map into [0, q)
  /* verilator lint_off UNUSEDSIGNAL */
  // a negative t2 plus q lies in [0, q), so its upper bits are zero
  wire [T2_W-1:0] t2_plus_q = t2_reg + {{T2_W - WORD_W{1'b0}}, q_stage10};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [T2_W-1:0] t2_minus_q = t2_reg - {{T2_W - WORD_W{1'b0}}, q_stage10};
  wire t2_negative = t2_reg[T2_W-1];
  wire t2_below_q = t2_minus_q[T2_W-1];

  reg [WORD_W-1:0] residue_reg;

  always @(posedge clk) begin
    if (valid_reg[9]) begin
      if (t2_negative) begin
        residue_reg <= t2_plus_q[WORD_W-1:0];
      end else if (t2_below_q) begin
        residue_reg <= t2_reg[WORD_W-1:0];
      end else begin
        residue_reg <= t2_minus_q[WORD_W-1:0];
      end
    end
  end

  assign residue_valid = valid_reg[10];
  assign residue = residue_reg;

endmodule
