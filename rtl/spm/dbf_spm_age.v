module dbf_spm_age #(
    parameter CLIENTS   = 8,
    parameter AGE_LIMIT = 64
) (
    input  wire               clk,
    input  wire               rst,
    input  wire [CLIENTS-1:0] req_valid,
    input  wire [CLIENTS-1:0] grant,
    output wire [CLIENTS-1:0] aged
);

  localparam AGE_W = $clog2(AGE_LIMIT + 1);

  genvar c;
  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_client
      reg  [AGE_W-1:0] age_reg;
      reg  [AGE_W-1:0] age_next;
      wire             at_limit = (age_reg == AGE_LIMIT[AGE_W-1:0]);

      always @(*) begin
        age_next = age_reg;
        if (!req_valid[c] || grant[c]) begin
          age_next = {AGE_W{1'b0}};
        end else if (!at_limit) begin
          age_next = age_reg + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          age_reg <= {AGE_W{1'b0}};
        end else begin
          age_reg <= age_next;
        end
      end

      assign aged[c] = at_limit;
    end
  endgenerate

endmodule
