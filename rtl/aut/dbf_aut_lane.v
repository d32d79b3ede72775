`include "dbf_defs.vh"

module dbf_aut_lane (
    input  wire                   clk,
    input  wire                   enable,
    input  wire                   negate,
    input  wire [`DBF_WORD_W-1:0] q,
    input  wire [`DBF_WORD_W-1:0] word,
    output wire [`DBF_WORD_W-1:0] result
);

  localparam WORD_W = `DBF_WORD_W;

  // zero stays zero, so the result never equals q
  wire word_zero = (word == {WORD_W{1'b0}});
  wire [WORD_W-1:0] negated = q - word;

  reg [WORD_W-1:0] result_reg;

  always @(posedge clk) begin
    if (enable) begin
      result_reg <= (negate && !word_zero) ? negated : word;
    end
  end

  assign result = result_reg;

endmodule
