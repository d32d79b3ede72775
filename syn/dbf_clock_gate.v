module dbf_clock_gate (
    clk_in,
    enable,
    test_enable,
    clk_out
);

  input clk_in;
  input enable;
  input test_enable;
  output clk_out;

  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk_in),
      .ENA (enable),
      .SE  (test_enable),
      .GCLK(clk_out)
  );

endmodule
