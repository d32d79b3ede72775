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

  wire [  WORD_W:0] difference = {1'b0, a} - {1'b0, b};
  wire [WORD_W-1:0] difference_plus_q = difference[WORD_W-1:0] + q;
  reg  [WORD_W-1:0] s_reg;

  always @(posedge clk) begin
    if (enable) begin
      s_reg <= difference[WORD_W] ? difference_plus_q : difference[WORD_W-1:0];
    end
  end

  assign s = s_reg;

endmodule
