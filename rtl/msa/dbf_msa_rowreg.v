`include "dbf_defs.vh"

module dbf_msa_rowreg #(
    parameter ARRAY_ROWS = `DBF_ARRAY_ROWS_FULL,
    parameter ROWREG_DEPTH = `DBF_ROWREG_DEPTH_FULL,
    parameter WORD_ADDR_W = $clog2(ROWREG_DEPTH),
    parameter WEIGHTS_W = `DBF_WORD_W * ARRAY_ROWS
) (
    input wire clk,

    input wire                   wr_en,
    input wire [WORD_ADDR_W-1:0] wr_addr,
    input wire [  WEIGHTS_W-1:0] wr_data,

    input  wire [ ARRAY_ROWS-1:0] rd_en,
    input  wire [WORD_ADDR_W-1:0] rd_addr,
    output wire [  WEIGHTS_W-1:0] rd_data
);

  localparam WORD_W = `DBF_WORD_W;

  genvar row;
  generate
    for (row = 0; row < ARRAY_ROWS; row = row + 1) begin : g_row
      dbf_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(ROWREG_DEPTH)
      ) u_ram (
          .clk(clk),
          .sleep(1'b0),
          .rd_en(rd_en[row]),
          .rd_addr(rd_addr),
          .rd_data(rd_data[row*WORD_W+:WORD_W]),
          .wr_en(wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data[row*WORD_W+:WORD_W])
      );
    end
  endgenerate

endmodule
