`include "dbf_defs.vh"

module dbf_mod_add (
    input  wire                   clk,
    input  wire                   enable,
    input  wire [`DBF_WORD_W-1:0] a,
    input  wire [`DBF_WORD_W-1:0] b,
    input  wire [`DBF_WORD_W-1:0] q,
    output wire [`DBF_WORD_W-1:0] s
);

  localparam WORD_W = `DBF_WORD_W;
  localparam WIDE_W = WORD_W + 2;

  wire [WIDE_W-1:0] a_wide = {2'b00, a};
  wire [WIDE_W-1:0] b_wide = {2'b00, b};
  wire [WIDE_W-1:0] q_not = ~{2'b00, q};

  // a + b and a + b - q side by side, the second through a carry-save row
  wire [WORD_W-1:0] sum = a + b;
  wire [WIDE_W-1:0] save_sum = a_wide ^ b_wide ^ q_not;
  wire [WIDE_W-1:0] save_carry = {
    (a_wide[WIDE_W-2:0] & b_wide[WIDE_W-2:0])
                                  | (a_wide[WIDE_W-2:0] & q_not[WIDE_W-2:0])
                                  | (b_wide[WIDE_W-2:0] & q_not[WIDE_W-2:0]),
    1'b1
  };
  wire [WIDE_W-1:0] reduced = save_sum + save_carry;

  reg [WORD_W-1:0] s_reg;

  always @(posedge clk) begin
    if (enable) begin
      s_reg <= reduced[WIDE_W-1] ? sum : reduced[WORD_W-1:0];
    end
  end

  assign s = s_reg;

endmodule
