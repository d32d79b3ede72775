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

  wire [  WORD_W:0] sum = {1'b0, a} + {1'b0, b};
  wire [WORD_W+1:0] sum_minus_q = {1'b0, sum} - {2'b00, q};
  reg  [WORD_W-1:0] s_reg;

  always @(posedge clk) begin
    if (enable) begin
      s_reg <= sum_minus_q[WORD_W+1] ? sum[WORD_W-1:0] : sum_minus_q[WORD_W-1:0];
    end
  end

  assign s = s_reg;

endmodule
