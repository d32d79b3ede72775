`include "dbf_defs.vh"

module dbf_mod_sub (
    input  wire                   clk,
    input  wire                   enable,
    input  wire [`DBF_WORD_W-1:0] a,
    input  wire [`DBF_WORD_W-1:0] b,
    input  wire [`DBF_WORD_W-1:0] q,
    output wire [`DBF_WORD_W-1:0] s
);

  localparam WORD_W = `DBF_WORD_W;
  localparam WIDE_W = WORD_W + 2;

  wire [WIDE_W-1:0] difference = {2'b00, a} - {2'b00, b};

  // a - b + q in parallel, through a carry-save row
  wire [WORD_W-1:0] b_not = ~b;
  wire [WORD_W-1:0] save_sum = a ^ b_not ^ q;
  wire [WORD_W-1:0] save_carry = {
    (a[WORD_W-2:0] & b_not[WORD_W-2:0])
                                  | (a[WORD_W-2:0] & q[WORD_W-2:0])
                                  | (b_not[WORD_W-2:0] & q[WORD_W-2:0]),
    1'b1
  };
  wire [WORD_W-1:0] corrected = save_sum + save_carry;

  reg [WORD_W-1:0] s_reg;

  always @(posedge clk) begin
    if (enable) begin
      s_reg <= difference[WIDE_W-1] ? corrected : difference[WORD_W-1:0];
    end
  end

  assign s = s_reg;

endmodule
