// The platform's models of these cells are built on UDP tables, which the
// two-state simulator cannot read. Icarus uses the platform's own models.

module ICGx1_ASAP7_75t_R (
    GCLK,
    ENA,
    SE,
    CLK
);

  output GCLK;
  input ENA;
  input SE;
  input CLK;

  reg enable_latch;

  always @(CLK or ENA or SE) begin
    if (!CLK) begin
      enable_latch = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_latch;

endmodule

module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);

  output reg Q;
  input D;
  input CLK;

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule

module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);

  output reg QN;
  input D;
  input RESETN;
  input SETN;
  input CLK;

  // set wins over reset, as in the platform's table
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= !D;
    end
  end

endmodule
