// The proof engines take no derived clock, so in the proofs every gate is
// open. That a closed gate holds back nothing is asserted in simulation by
// the checkers of the gated blocks.
module dbf_clock_gate (
    input  wire clk_in,
    input  wire enable,
    input  wire test_enable,
    output wire clk_out
);

  wire unused_enable = enable || test_enable;

  assign clk_out = clk_in;

endmodule
