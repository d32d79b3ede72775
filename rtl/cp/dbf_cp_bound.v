module dbf_cp_bound (
    input  wire        clk,
    input  wire [15:0] k,
    input  wire [31:0] a_max,
    input  wire [31:0] b_max,
    output wire        over
);

  // k times a_max
  reg [31:0] ka_low_reg;
  reg [31:0] ka_high_reg;
  reg [31:0] b_stage1_reg;

  always @(posedge clk) begin
    ka_low_reg   <= k * a_max[15:0];
    ka_high_reg  <= k * a_max[31:16];
    b_stage1_reg <= b_max;
  end

  reg [47:0] ka_reg;
  reg [31:0] b_stage2_reg;

  always @(posedge clk) begin
    ka_reg <= {16'd0, ka_low_reg} + {ka_high_reg, 16'd0};
    b_stage2_reg <= b_stage1_reg;
  end

  // partial products of the 48 x 32 product
  reg [31:0] part_reg[0:5];
  integer i;

  always @(posedge clk) begin
    for (i = 0; i < 3; i = i + 1) begin
      part_reg[2*i]   <= ka_reg[16*i+:16] * b_stage2_reg[15:0];
      part_reg[2*i+1] <= ka_reg[16*i+:16] * b_stage2_reg[31:16];
    end
  end

  reg [63:0] sum_low_reg;
  reg [63:0] sum_high_reg;

  always @(posedge clk) begin
    sum_low_reg  <= {32'd0, part_reg[0]} + {16'd0, part_reg[2], 16'd0} + {part_reg[4], 32'd0};
    sum_high_reg <= {32'd0, part_reg[1]} + {16'd0, part_reg[3], 16'd0} + {part_reg[5], 32'd0};
  end

  // only the bits at and above 2^71 decide the bound
  /* verilator lint_off UNUSEDSIGNAL */
  wire [79:0] product = {16'd0, sum_low_reg} + {sum_high_reg, 16'd0};
  /* verilator lint_on UNUSEDSIGNAL */

  reg over_reg;

  always @(posedge clk) begin
    over_reg <= (product[79:71] != 9'd0);
  end

  assign over = over_reg;

endmodule
