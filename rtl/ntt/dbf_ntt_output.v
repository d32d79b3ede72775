`include "dbf_defs.vh"

module dbf_ntt_output #(
    parameter LANES = 256,
    parameter LOG_L = $clog2(LANES)
) (
    input  wire                         pass2,
    input  wire                         inverse,
    input  wire [                  1:0] size,
    input  wire [            LOG_L-1:0] beat,
    input  wire [`DBF_WORD_W*LANES-1:0] lanes,
    output wire [`DBF_WORD_W*LANES-1:0] row_data,
    output wire [`DBF_WORD_W*LANES-1:0] frame_data
);

  localparam WORD_W = `DBF_WORD_W;
  localparam ROW_SHIFT = LOG_L - 3;

  function integer reverse(input integer value, input integer bits);
    integer i;
    begin
      reverse = 0;
      for (i = 0; i < bits; i = i + 1) begin
        reverse = (reverse << 1) | ((value >> i) & 1);
      end
    end
  endfunction

  // outputs leave the butterflies in bit-reversed order; the inverse pass one
  // keeps its group index unreversed in the low bits
  wire [WORD_W*LANES-1:0] ordered;

  genvar x;
  generate
    for (x = 0; x < LANES; x = x + 1) begin : g_lane
      localparam integer BITREV = reverse(x, LOG_L);
      localparam integer R0 = ROW_SHIFT;
      localparam integer SRC0 = (reverse(x & ((1 << R0) - 1), R0) << (LOG_L - R0)) | (x >> R0);
      localparam integer SRC1 = (reverse(
          x & ((1 << (R0 + 1)) - 1), R0 + 1
      ) << (LOG_L - R0 - 1)) | (x >> (R0 + 1));
      localparam integer SRC2 = (reverse(
          x & ((1 << (R0 + 2)) - 1), R0 + 2
      ) << (LOG_L - R0 - 2)) | (x >> (R0 + 2));
      reg [WORD_W-1:0] word;

      always @(*) begin
        if (pass2 || !inverse) begin
          word = lanes[WORD_W*BITREV+:WORD_W];
        end else begin
          case (size)
            2'd0: word = lanes[WORD_W*SRC0+:WORD_W];
            2'd1: word = lanes[WORD_W*SRC1+:WORD_W];
            2'd2: word = lanes[WORD_W*SRC2+:WORD_W];
            default: word = lanes[WORD_W*BITREV+:WORD_W];
          endcase
        end
      end

      assign ordered[WORD_W*x+:WORD_W] = word;
    end
  endgenerate

  // pass one output j of row n2 goes to frame bank (j + n2) mod L
  dbf_ntt_rotate #(
      .LANES      (LANES),
      .TOWARD_HIGH(1)
  ) u_rotate (
      .amount  (beat),
      .data_in (ordered),
      .data_out(frame_data)
  );

  assign row_data = ordered;

endmodule
