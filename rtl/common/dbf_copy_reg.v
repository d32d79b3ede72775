module dbf_copy_reg #(
    parameter             WIDTH       = 1,
    parameter             COPIES      = 1,
    parameter             RESET       = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire                    clk,
    /* verilator lint_off UNUSEDSIGNAL */
    // copies without reset leave rst unused
    input  wire                    rst,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       WIDTH-1:0] d,
    output wire [COPIES*WIDTH-1:0] q
);

  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      // The register and its process are both kept. A kept net alone still
      // lets synthesis merge the identical flops behind it into one.
      (* keep *) reg [WIDTH-1:0] copy_reg;

      if (RESET != 0) begin : g_reset
        (* keep *)
        always @(posedge clk) begin
          if (rst) begin
            copy_reg <= RESET_VALUE;
          end else begin
            copy_reg <= d;
          end
        end
      end else begin : g_data
        (* keep *)
        always @(posedge clk) begin
          copy_reg <= d;
        end
      end

      assign q[copy*WIDTH+:WIDTH] = copy_reg;
    end
  endgenerate

endmodule
