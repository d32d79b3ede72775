`include "dbf_defs.vh"

module dbf_ntt_input #(
    parameter LANES = 256,
    parameter LOG_L = $clog2(LANES)
) (
    input  wire                         pass2,
    input  wire                         inverse,
    input  wire [                  1:0] size,
    input  wire [            LOG_L-1:0] beat,
    input  wire [`DBF_WORD_W*LANES-1:0] row_data,
    input  wire [`DBF_WORD_W*LANES-1:0] frame_data,
    output wire [`DBF_WORD_W*LANES-1:0] lanes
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

  // frame words arrive in bank order, lane p takes bank (p + beat) mod L
  wire [WORD_W*LANES-1:0] rotated;

  dbf_ntt_rotate #(
      .LANES      (LANES),
      .TOWARD_HIGH(0)
  ) u_rotate (
      .amount  (beat),
      .data_in (frame_data),
      .data_out(rotated)
  );

  // forward pass two places group m at the bit-reversed group position
  genvar p;
  generate
    for (p = 0; p < LANES; p = p + 1) begin : g_lane
      localparam integer R0 = ROW_SHIFT;
      localparam integer SRC0 = (reverse(p >> R0, LOG_L - R0) << R0) | (p & ((1 << R0) - 1));
      localparam integer SRC1 = (reverse(
          p >> (R0 + 1), LOG_L - R0 - 1
      ) << (R0 + 1)) | (p & ((1 << (R0 + 1)) - 1));
      localparam integer SRC2 = (reverse(
          p >> (R0 + 2), LOG_L - R0 - 2
      ) << (R0 + 2)) | (p & ((1 << (R0 + 2)) - 1));
      localparam integer SRC3 = p;
      reg [WORD_W-1:0] grouped;

      always @(*) begin
        case (size)
          2'd0: grouped = rotated[WORD_W*SRC0+:WORD_W];
          2'd1: grouped = rotated[WORD_W*SRC1+:WORD_W];
          2'd2: grouped = rotated[WORD_W*SRC2+:WORD_W];
          default: grouped = rotated[WORD_W*SRC3+:WORD_W];
        endcase
      end

      assign lanes[WORD_W*p+:WORD_W] = !pass2 ? row_data[WORD_W*p+:WORD_W]
                                     : inverse ? rotated[WORD_W*p+:WORD_W] : grouped;
    end
  endgenerate

endmodule
