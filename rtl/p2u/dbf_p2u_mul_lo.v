`include "dbf_defs.vh"

module dbf_p2u_mul_lo (
    input  wire                   clk,
    input  wire                   enable,
    input  wire [`DBF_WORD_W-1:0] a,
    input  wire [`DBF_WORD_W-1:0] b,
    output wire [`DBF_WORD_W-1:0] p
);

  localparam WORD_W = `DBF_WORD_W;
  localparam HALF_W = WORD_W / 2;

  // only the low word is kept, so the high by high partial product and the
  // upper halves of the cross products are never formed
  reg [WORD_W-1:0] low_low_reg;
  reg [HALF_W-1:0] low_high_reg;
  reg [HALF_W-1:0] high_low_reg;
  reg [WORD_W-1:0] low_low_pass_reg;
  reg [HALF_W-1:0] cross_reg;
  reg [WORD_W-1:0] p_reg;

  wire [HALF_W-1:0] low_high = a[HALF_W-1:0] * b[WORD_W-1:HALF_W];
  wire [HALF_W-1:0] high_low = a[WORD_W-1:HALF_W] * b[HALF_W-1:0];

  always @(posedge clk) begin
    if (enable) begin
      low_low_reg <= a[HALF_W-1:0] * b[HALF_W-1:0];
      low_high_reg <= low_high;
      high_low_reg <= high_low;
      low_low_pass_reg <= low_low_reg;
      cross_reg <= low_high_reg + high_low_reg;
      p_reg <= {low_low_pass_reg[WORD_W-1:HALF_W] + cross_reg, low_low_pass_reg[HALF_W-1:0]};
    end
  end

  assign p = p_reg;

endmodule
