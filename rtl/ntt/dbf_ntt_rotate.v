`include "dbf_defs.vh"

module dbf_ntt_rotate #(
    parameter LANES = 256,
    parameter LOG_L = $clog2(LANES),
    parameter TOWARD_HIGH = 0
) (
    input  wire [            LOG_L-1:0] amount,
    input  wire [`DBF_WORD_W*LANES-1:0] data_in,
    output wire [`DBF_WORD_W*LANES-1:0] data_out
);

  localparam WORD_W = `DBF_WORD_W;
  localparam WIDTH = WORD_W * LANES;

  // word p of the result is word p + amount (toward low) or p - amount (toward high)
  wire [WIDTH-1:0] level[0:LOG_L];

  assign level[0] = data_in;

  genvar i;
  generate
    for (i = 0; i < LOG_L; i = i + 1) begin : g_level
      localparam integer SHIFT = WORD_W * (1 << i);
      wire [WIDTH-1:0] rotated;
      if (TOWARD_HIGH != 0) begin : g_high
        assign rotated = {level[i][WIDTH-SHIFT-1:0], level[i][WIDTH-1:WIDTH-SHIFT]};
      end else begin : g_low
        assign rotated = {level[i][SHIFT-1:0], level[i][WIDTH-1:SHIFT]};
      end
      assign level[i+1] = amount[i] ? rotated : level[i];
    end
  endgenerate

  assign data_out = level[LOG_L];

endmodule
