module dbf_tcu_mul_lo (
    input  wire        clk,
    input  wire        rst,
    input  wire        in_valid,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output wire        out_valid,
    output wire [31:0] p
);

  localparam LATENCY = 3;

  reg  [LATENCY-1:0] valid_reg;
  reg  [       31:0] low_low_reg;
  reg  [       15:0] low_high_reg;
  reg  [       15:0] high_low_reg;
  reg  [       31:0] low_low_pass_reg;
  reg  [       15:0] cross_reg;
  reg  [       31:0] p_reg;

  // only the low word of the product is kept, so the high by high partial
  // product and the upper halves of the cross products are never formed
  wire [       15:0] low_high = a[15:0] * b[31:16];
  wire [       15:0] high_low = a[31:16] * b[15:0];

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], in_valid};
    end
  end

  // partial products
  always @(posedge clk) begin
    low_low_reg  <= a[15:0] * b[15:0];
    low_high_reg <= low_high;
    high_low_reg <= high_low;
  end

  // cross sum
  always @(posedge clk) begin
    low_low_pass_reg <= low_low_reg;
    cross_reg        <= low_high_reg + high_low_reg;
  end

  // upper half
  always @(posedge clk) begin
    p_reg <= {low_low_pass_reg[31:16] + cross_reg, low_low_pass_reg[15:0]};
  end

  assign out_valid = valid_reg[LATENCY-1];
  assign p = p_reg;

endmodule
