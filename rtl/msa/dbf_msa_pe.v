`include "dbf_defs.vh"

module dbf_msa_pe (
    input wire clk,
    input wire rst,

    // step from the left, passed right
    input  wire                   step_valid_in,
    input  wire                   step_first_in,
    input  wire                   step_last_in,
    input  wire [`DBF_WORD_W-1:0] weight_in,
    output wire                   step_valid_out,
    output wire                   step_first_out,
    output wire                   step_last_out,
    output wire [`DBF_WORD_W-1:0] weight_out,

    // column operand from above, passed down
    input  wire [`DBF_WORD_W-1:0] operand_in,
    output wire [`DBF_WORD_W-1:0] operand_out,

    // drain chain down the group column
    input  wire                              drain_start,
    input  wire                              drain_in,
    output wire                              drain_out,
    output wire                              tile_done,
    input  wire [           `DBF_WORD_W-1:0] sum_low_in,
    input  wire [`DBF_ACC_W-`DBF_WORD_W-1:0] sum_high_in,
    output wire [           `DBF_WORD_W-1:0] sum_low_out,
    output wire [`DBF_ACC_W-`DBF_WORD_W-1:0] sum_high_out
);

  localparam WORD_W = `DBF_WORD_W;
  localparam HALF_W = WORD_W / 2;
  localparam SUM_HIGH_W = `DBF_ACC_W - WORD_W;
  localparam CARRY_W = 2;

  // operand stage
  reg valid0_reg;
  reg first0_reg;
  reg last0_reg;
  reg [WORD_W-1:0] weight_reg;
  reg [WORD_W-1:0] operand_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid0_reg <= 1'b0;
      first0_reg <= 1'b0;
      last0_reg  <= 1'b0;
    end else begin
      valid0_reg <= step_valid_in;
      first0_reg <= step_valid_in && step_first_in;
      last0_reg  <= step_valid_in && step_last_in;
    end
  end

  always @(posedge clk) begin
    if (step_valid_in) begin
      weight_reg  <= weight_in;
      operand_reg <= operand_in;
    end
  end

  // stage 1: partial products, low halves unsigned and high halves signed
  wire [HALF_W-1:0] weight_low = weight_reg[HALF_W-1:0];
  wire signed [HALF_W-1:0] weight_high = weight_reg[WORD_W-1:HALF_W];
  wire [HALF_W-1:0] operand_low = operand_reg[HALF_W-1:0];
  wire signed [HALF_W-1:0] operand_high = operand_reg[WORD_W-1:HALF_W];

  // the cross products stay below 2^31 in magnitude, so their sign bit
  // is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [WORD_W:0] cross_low_high = $signed({1'b0, weight_low}) * operand_high;
  wire signed [WORD_W:0] cross_high_low = weight_high * $signed({1'b0, operand_low});
  /* verilator lint_on UNUSEDSIGNAL */

  reg valid1_reg;
  reg first1_reg;
  reg last1_reg;
  reg [WORD_W-1:0] pp_low_low_reg;
  reg [WORD_W-1:0] pp_low_high_reg;
  reg [WORD_W-1:0] pp_high_low_reg;
  reg [WORD_W-1:0] pp_high_high_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid1_reg <= 1'b0;
      first1_reg <= 1'b0;
      last1_reg  <= 1'b0;
    end else begin
      valid1_reg <= valid0_reg;
      first1_reg <= first0_reg;
      last1_reg  <= last0_reg;
    end
  end

  always @(posedge clk) begin
    if (valid0_reg) begin
      pp_low_low_reg   <= weight_low * operand_low;
      pp_low_high_reg  <= cross_low_high[WORD_W-1:0];
      pp_high_low_reg  <= cross_high_low[WORD_W-1:0];
      pp_high_high_reg <= weight_high * operand_high;
    end
  end

  // stage 2: low word of the sum, high word of the product
  reg valid2_reg;
  reg first2_reg;
  reg last2_reg;
  reg [WORD_W-1:0] sum_low_reg;
  reg [CARRY_W-1:0] carry_reg;
  reg [WORD_W-1:0] product_high_reg;
  reg last3_reg;
  reg [SUM_HIGH_W-1:0] sum_high_reg;

  wire [WORD_W+CARRY_W-1:0] low_sum =
      {{CARRY_W{1'b0}}, (first1_reg ? {WORD_W{1'b0}} : sum_low_reg)}
      + {{CARRY_W{1'b0}}, pp_low_low_reg}
      + {{CARRY_W{1'b0}}, pp_low_high_reg[HALF_W-1:0], {HALF_W{1'b0}}}
      + {{CARRY_W{1'b0}}, pp_high_low_reg[HALF_W-1:0], {HALF_W{1'b0}}};

  wire [WORD_W-1:0] product_high =
      pp_high_high_reg
      + {{HALF_W{pp_low_high_reg[WORD_W-1]}}, pp_low_high_reg[WORD_W-1:HALF_W]}
      + {{HALF_W{pp_high_low_reg[WORD_W-1]}}, pp_high_low_reg[WORD_W-1:HALF_W]};

  always @(posedge clk) begin
    if (rst) begin
      valid2_reg <= 1'b0;
      first2_reg <= 1'b0;
      last2_reg  <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg;
      first2_reg <= first1_reg;
      last2_reg  <= last1_reg;
    end
  end

  always @(posedge clk) begin
    if (valid1_reg) begin
      sum_low_reg <= low_sum[WORD_W-1:0];
      carry_reg <= low_sum[WORD_W+CARRY_W-1:WORD_W];
      product_high_reg <= product_high;
    end
  end

  // stage 3: high part of the sum
  wire [SUM_HIGH_W-1:0] high_sum =
      (first2_reg ? {SUM_HIGH_W{1'b0}} : sum_high_reg)
      + {{SUM_HIGH_W - WORD_W{product_high_reg[WORD_W-1]}}, product_high_reg}
      + {{SUM_HIGH_W - CARRY_W{1'b0}}, carry_reg};

  always @(posedge clk) begin
    if (rst) begin
      last3_reg <= 1'b0;
    end else begin
      last3_reg <= last2_reg;
    end
  end

  always @(posedge clk) begin
    if (valid2_reg) begin
      sum_high_reg <= high_sum;
    end
  end

  // drain slot: takes the finished sum a half at a time, then shifts down
  // with the low half one cycle ahead of the high half
  reg drain_reg;
  reg drain_high_reg;
  reg [WORD_W-1:0] drain_low_sum_reg;
  reg [SUM_HIGH_W-1:0] drain_high_sum_reg;

  wire drain_low = drain_start || drain_reg;

  always @(posedge clk) begin
    if (rst) begin
      drain_reg <= 1'b0;
      drain_high_reg <= 1'b0;
    end else begin
      drain_reg <= drain_in;
      drain_high_reg <= drain_low;
    end
  end

  always @(posedge clk) begin
    if (last2_reg) begin
      drain_low_sum_reg <= sum_low_reg;
    end else if (drain_low) begin
      drain_low_sum_reg <= sum_low_in;
    end
    if (last3_reg) begin
      drain_high_sum_reg <= sum_high_reg;
    end else if (drain_high_reg) begin
      drain_high_sum_reg <= sum_high_in;
    end
  end

  assign step_valid_out = valid0_reg;
  assign step_first_out = first0_reg;
  assign step_last_out = last0_reg;
  assign weight_out = weight_reg;
  assign operand_out = operand_reg;
  assign drain_out = drain_low;
  assign tile_done = last3_reg;
  assign sum_low_out = drain_low_sum_reg;
  assign sum_high_out = drain_high_sum_reg;

endmodule
