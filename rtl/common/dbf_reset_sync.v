module dbf_reset_sync (
    input  wire clk,
    input  wire rst_in,
    output wire rst_out
);

  reg [1:0] stage_reg;

  // these are the only flops with an asynchronous set, because assertion
  // must not wait for a clock edge
  // release is retimed through both stages
  always @(posedge clk or posedge rst_in) begin
    if (rst_in) begin
      stage_reg <= 2'b11;
    end else begin
      stage_reg <= {stage_reg[0], 1'b0};
    end
  end

  assign rst_out = stage_reg[1];

endmodule
