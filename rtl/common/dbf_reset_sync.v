module dbf_reset_sync #(
    parameter COPIES = 1
) (
    input  wire              clk,
    input  wire              rst_in,
    input  wire [COPIES-1:0] hold_next,
    output wire [COPIES-1:0] rst_out
);

  reg first_reg;

  // the first stage and its copies are the only flops with an asynchronous
  // set, because assertion must not wait for a clock edge
  always @(posedge clk or posedge rst_in) begin
    if (rst_in) begin
      first_reg <= 1'b1;
    end else begin
      first_reg <= 1'b0;
    end
  end

  // The second stage is repeated once for every block that takes the reset,
  // so that no gate after the synchronizer carries the fan-out of all of them.
  // A copy also loads its hold input, the next state of a reset raised in the
  // clock domain, so that reset needs no register stage of its own.
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      (* keep *) reg last_reg;

      (* keep *)
      always @(posedge clk or posedge rst_in) begin
        if (rst_in) begin
          last_reg <= 1'b1;
        end else begin
          last_reg <= first_reg || hold_next[copy];
        end
      end

      assign rst_out[copy] = last_reg;
    end
  endgenerate

endmodule
