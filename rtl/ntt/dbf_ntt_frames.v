`include "dbf_defs.vh"

module dbf_ntt_frames #(
    parameter LANES = 256,
    parameter LOG_L = $clog2(LANES),
    parameter FRAME_ROWS = 3 * LANES,
    parameter FRAME_W = $clog2(FRAME_ROWS)
) (
    input  wire                         clk,
    input  wire                         rd_en,
    input  wire [          FRAME_W-1:0] rd_base,
    input  wire [            LOG_L-1:0] rd_beat,
    input  wire                         rd_uniform,
    input  wire [                  1:0] rd_size,
    output wire [`DBF_WORD_W*LANES-1:0] rd_data,
    input  wire                         wr_en,
    input  wire [          FRAME_W-1:0] wr_base,
    input  wire [            LOG_L-1:0] wr_beat,
    input  wire                         wr_uniform,
    input  wire [                  1:0] wr_size,
    input  wire [`DBF_WORD_W*LANES-1:0] wr_data
);

  localparam WORD_W = `DBF_WORD_W;
  localparam ROW_SHIFT = LOG_L - 3;

  localparam integer FRAME_LIMIT_VALUE = FRAME_ROWS;
  localparam [FRAME_W-1:0] FRAME_LIMIT = FRAME_LIMIT_VALUE[FRAME_W-1:0];

  // rows of each bank: the beat itself, or (bank - beat) mod R; R = L wraps to a zero
  // count and so gives the full mask
  wire [LOG_L-1:0] rd_rows = {{LOG_L - 1{1'b0}}, 1'b1} << ROW_SHIFT << rd_size;
  wire [LOG_L-1:0] wr_rows = {{LOG_L - 1{1'b0}}, 1'b1} << ROW_SHIFT << wr_size;
  wire [LOG_L-1:0] rd_mask = rd_rows - 1'b1;
  wire [LOG_L-1:0] wr_mask = wr_rows - 1'b1;

  genvar b;
  generate
    for (b = 0; b < LANES; b = b + 1) begin : g_bank
      wire [  LOG_L-1:0] bank = b;
      wire [  LOG_L-1:0] rd_offset = rd_uniform ? rd_beat : ((bank - rd_beat) & rd_mask);
      wire [  LOG_L-1:0] wr_offset = wr_uniform ? wr_beat : ((bank - wr_beat) & wr_mask);
      wire [  FRAME_W:0] rd_sum = {1'b0, rd_base} + {{FRAME_W - LOG_L + 1{1'b0}}, rd_offset};
      wire [  FRAME_W:0] wr_sum = {1'b0, wr_base} + {{FRAME_W - LOG_L + 1{1'b0}}, wr_offset};
      wire [FRAME_W-1:0] rd_wrap = rd_sum[FRAME_W-1:0] - FRAME_LIMIT;
      wire [FRAME_W-1:0] wr_wrap = wr_sum[FRAME_W-1:0] - FRAME_LIMIT;
      wire [FRAME_W-1:0] rd_row = (rd_sum >= {1'b0, FRAME_LIMIT}) ? rd_wrap : rd_sum[FRAME_W-1:0];
      wire [FRAME_W-1:0] wr_row = (wr_sum >= {1'b0, FRAME_LIMIT}) ? wr_wrap : wr_sum[FRAME_W-1:0];

      dbf_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(FRAME_ROWS)
      ) u_bank (
          .clk    (clk),
          .sleep  (1'b0),
          .rd_en  (rd_en),
          .rd_addr(rd_row),
          .rd_data(rd_data[WORD_W*b+:WORD_W]),
          .wr_en  (wr_en),
          .wr_addr(wr_row),
          .wr_data(wr_data[WORD_W*b+:WORD_W])
      );
    end
  endgenerate

endmodule
