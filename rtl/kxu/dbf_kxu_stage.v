module dbf_kxu_stage #(
    parameter ROUNDS = 4
) (
    input  wire          clk,
    input  wire          enable,
    input  wire [   4:0] round_base,
    input  wire [1599:0] state_in,
    output wire [1599:0] state_out
);

  function automatic [63:0] round_constant;
    input [4:0] round;
    begin
      case (round)
        5'd0: round_constant = 64'h0000000000000001;
        5'd1: round_constant = 64'h0000000000008082;
        5'd2: round_constant = 64'h800000000000808a;
        5'd3: round_constant = 64'h8000000080008000;
        5'd4: round_constant = 64'h000000000000808b;
        5'd5: round_constant = 64'h0000000080000001;
        5'd6: round_constant = 64'h8000000080008081;
        5'd7: round_constant = 64'h8000000000008009;
        5'd8: round_constant = 64'h000000000000008a;
        5'd9: round_constant = 64'h0000000000000088;
        5'd10: round_constant = 64'h0000000080008009;
        5'd11: round_constant = 64'h000000008000000a;
        5'd12: round_constant = 64'h000000008000808b;
        5'd13: round_constant = 64'h800000000000008b;
        5'd14: round_constant = 64'h8000000000008089;
        5'd15: round_constant = 64'h8000000000008003;
        5'd16: round_constant = 64'h8000000000008002;
        5'd17: round_constant = 64'h8000000000000080;
        5'd18: round_constant = 64'h000000000000800a;
        5'd19: round_constant = 64'h800000008000000a;
        5'd20: round_constant = 64'h8000000080008081;
        5'd21: round_constant = 64'h8000000000008080;
        5'd22: round_constant = 64'h0000000080000001;
        default: round_constant = 64'h8000000080008008;
      endcase
    end
  endfunction

  reg [1599:0] state_reg;

  // each round reads its input through its own procedural block, because
  // with continuous assignments verilator merges the rounds into one
  // expression tree and emits tens of megabytes of c++
  genvar round;
  generate
    for (round = 0; round < ROUNDS; round = round + 1) begin : g_round
      localparam [4:0] STEP = round;
      reg [1599:0] round_input;
      wire [1599:0] round_result;

      if (round == 0) begin : g_first
        always @(*) begin
          round_input = state_in;
        end
      end else begin : g_next
        always @(*) begin
          round_input = g_round[round-1].round_result;
        end
      end

      dbf_kxu_round u_round (
          .state_in      (round_input),
          .round_constant(round_constant(round_base + STEP)),
          .state_out     (round_result)
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (enable) begin
      state_reg <= g_round[ROUNDS-1].round_result;
    end
  end

  assign state_out = state_reg;

endmodule
