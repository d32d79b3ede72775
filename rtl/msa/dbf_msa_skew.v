`include "dbf_defs.vh"

module dbf_msa_skew #(
    parameter COLS   = 16,
    parameter BASE   = 0,
    parameter DESKEW = 0,
    parameter PTR_W  = 8,
    parameter LINE_W = DESKEW ? COLS - 1 : BASE + COLS - 1,
    parameter DATA_W = `DBF_WORD_W * COLS
) (
    input  wire              clk,
    input  wire [ PTR_W-1:0] time_ptr,
    input  wire [LINE_W-1:0] valid_line,
    input  wire [DATA_W-1:0] in_data,
    output wire [DATA_W-1:0] out_data
);

  localparam WORD_W = `DBF_WORD_W;
  localparam PAIR_W = 2 * WORD_W;

  // columns go in pairs so that each shared delay line is 64 bits wide
  genvar pair;
  generate
    for (pair = 0; pair < COLS / 2; pair = pair + 1) begin : g_pair
      localparam EVEN = 2 * pair;
      localparam ODD = 2 * pair + 1;
      localparam SHARED = DESKEW ? COLS - 2 - EVEN : BASE + EVEN;
      localparam LINE_START = DESKEW ? ODD : 0;
      localparam SHARED_LINE_W = (SHARED > 0) ? SHARED : 1;

      wire [PAIR_W-1:0] pair_in;
      wire [PAIR_W-1:0] pair_out;
      wire [SHARED_LINE_W-1:0] shared_line;
      reg [WORD_W-1:0] extra_reg;

      if (SHARED > 0) begin : g_line
        assign shared_line = valid_line[LINE_START+:SHARED];
      end else begin : g_no_line
        assign shared_line = 1'b0;
      end

      dbf_msa_delay #(
          .WIDTH(PAIR_W),
          .DELAY(SHARED),
          .PTR_W(PTR_W)
      ) u_delay (
          .clk(clk),
          .time_ptr(time_ptr),
          .valid_line(shared_line),
          .in_data(pair_in),
          .out_data(pair_out)
      );

      if (DESKEW) begin : g_deskew
        // the even column waits one cycle for its odd neighbour
        always @(posedge clk) begin
          if (valid_line[EVEN]) begin
            extra_reg <= in_data[EVEN*WORD_W+:WORD_W];
          end
        end

        assign pair_in = {in_data[ODD*WORD_W+:WORD_W], extra_reg};
        assign out_data[EVEN*WORD_W+:WORD_W] = pair_out[WORD_W-1:0];
        assign out_data[ODD*WORD_W+:WORD_W] = pair_out[PAIR_W-1:WORD_W];
      end else begin : g_skew
        // the odd column takes one cycle more than its even neighbour
        always @(posedge clk) begin
          if (valid_line[BASE+EVEN]) begin
            extra_reg <= pair_out[PAIR_W-1:WORD_W];
          end
        end

        assign pair_in = in_data[EVEN*WORD_W+:PAIR_W];
        assign out_data[EVEN*WORD_W+:WORD_W] = pair_out[WORD_W-1:0];
        assign out_data[ODD*WORD_W+:WORD_W] = extra_reg;
      end
    end
  endgenerate

endmodule
