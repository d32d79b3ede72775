module dbf_clock_gate (
    input  wire clk_in,
    input  wire enable,
    input  wire test_enable,
    output wire clk_out
);

  reg enable_latch;

  // transparent while the clock is low, so the enable cannot glitch clk_out
  /* verilator lint_off LATCH */
  always @(*) begin
    if (!clk_in) begin
      enable_latch = enable || test_enable;
    end
  end
  /* verilator lint_on LATCH */

  assign clk_out = clk_in && enable_latch;

endmodule
