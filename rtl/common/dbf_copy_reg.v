module dbf_copy_reg #(
    parameter             WIDTH       = 1,
    parameter             COPIES      = 1,
    parameter             RESET       = 1,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [       WIDTH-1:0] d,
    output wire [COPIES*WIDTH-1:0] q
);

  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      // kept apart so that synthesis does not merge the copies back into one
      // net. The attribute goes on the process too, because Yosys merges equal
      // flip-flops whose output wire alone is kept.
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
