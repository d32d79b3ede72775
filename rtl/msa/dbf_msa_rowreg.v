`include "dbf_defs.vh"

module dbf_msa_rowreg #(
    parameter ARRAY_ROWS = `DBF_ARRAY_ROWS_FULL,
    parameter ROWREG_DEPTH = `DBF_ROWREG_DEPTH_FULL,
    parameter WORD_ADDR_W = $clog2(ROWREG_DEPTH),
    parameter WEIGHTS_W = `DBF_WORD_W * ARRAY_ROWS
) (
    input wire clk,
    input wire rst,

    input wire                   wr_en,
    input wire [WORD_ADDR_W-1:0] wr_addr,
    input wire [  WEIGHTS_W-1:0] wr_data,

    input  wire [ ARRAY_ROWS-1:0] rd_en,
    input  wire [WORD_ADDR_W-1:0] rd_addr,
    output wire [  WEIGHTS_W-1:0] rd_data
);

  localparam WORD_W = `DBF_WORD_W;

  // blocks of two macros keep the select inside each RAM wrapper at 32 loads
  localparam BLOCK_DEPTH = 256;
  localparam BLOCK_ADDR_W = 8;
  localparam BLOCKS = ROWREG_DEPTH / BLOCK_DEPTH;
  localparam BLOCK_SEL_W = (BLOCKS > 1) ? $clog2(BLOCKS) : 1;

  // each leaf register set drives the 32 macros of 16 blocks
  localparam LEAF_BLOCKS = (BLOCKS > 16) ? 16 : BLOCKS;
  localparam LEAVES = BLOCKS / LEAF_BLOCKS;

  genvar row;
  genvar leaf;
  genvar block;
  genvar bit_index;

  generate
    for (row = 0; row < ARRAY_ROWS; row = row + 1) begin : g_row
      wire [BLOCKS*WORD_W-1:0] block_words;

      for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf
        reg leaf_rd_en_reg;
        reg leaf_wr_en_reg;
        reg [WORD_ADDR_W-1:0] leaf_rd_addr_reg;
        reg [WORD_ADDR_W-1:0] leaf_wr_addr_reg;
        reg [WORD_W-1:0] leaf_wr_data_reg;

        // leaf copies are kept, since merging them would rebuild the fan-out
        (* keep *)
        always @(posedge clk) begin
          if (rst) begin
            leaf_rd_en_reg <= 1'b0;
            leaf_wr_en_reg <= 1'b0;
          end else begin
            leaf_rd_en_reg <= rd_en[row];
            leaf_wr_en_reg <= wr_en;
          end
        end

        (* keep *)
        always @(posedge clk) begin
          leaf_rd_addr_reg <= rd_addr;
          leaf_wr_addr_reg <= wr_addr;
          leaf_wr_data_reg <= wr_data[row*WORD_W+:WORD_W];
        end

        // the registers are retained, so the first edge of the power-up
        // reset must not write from a leaf enable that has not been reset
        wire leaf_wr_en = leaf_wr_en_reg && !rst;

        for (block = 0; block < LEAF_BLOCKS; block = block + 1) begin : g_block
          localparam integer INDEX = leaf * LEAF_BLOCKS + block;
          localparam [BLOCK_SEL_W-1:0] SELECT = INDEX[BLOCK_SEL_W-1:0];

          wire rd_hit;
          wire wr_hit;
          wire [WORD_W-1:0] block_data;
          reg read_reg;

          if (BLOCKS > 1) begin : g_select
            assign rd_hit = (leaf_rd_addr_reg[WORD_ADDR_W-1:BLOCK_ADDR_W] == SELECT);
            assign wr_hit = (leaf_wr_addr_reg[WORD_ADDR_W-1:BLOCK_ADDR_W] == SELECT);
          end else begin : g_single
            assign rd_hit = 1'b1;
            assign wr_hit = 1'b1;
          end

          always @(posedge clk) begin
            if (rst) begin
              read_reg <= 1'b0;
            end else begin
              read_reg <= leaf_rd_en_reg && rd_hit;
            end
          end

          dbf_ram_1r1w #(
              .WIDTH(WORD_W),
              .DEPTH(BLOCK_DEPTH)
          ) u_ram (
              .clk(clk),
              .sleep(1'b0),
              .rd_en(leaf_rd_en_reg && rd_hit),
              .rd_addr(leaf_rd_addr_reg[BLOCK_ADDR_W-1:0]),
              .rd_data(block_data),
              .wr_en(leaf_wr_en && wr_hit),
              .wr_addr(leaf_wr_addr_reg[BLOCK_ADDR_W-1:0]),
              .wr_data(leaf_wr_data_reg)
          );

          assign block_words[INDEX*WORD_W+:WORD_W] = read_reg ? block_data : {WORD_W{1'b0}};
        end
      end

      // only the block that was read contributes
      for (bit_index = 0; bit_index < WORD_W; bit_index = bit_index + 1) begin : g_bit
        wire [BLOCKS-1:0] column;

        for (block = 0; block < BLOCKS; block = block + 1) begin : g_block
          assign column[block] = block_words[block*WORD_W+bit_index];
        end

        assign rd_data[row*WORD_W+bit_index] = |column;
      end
    end
  endgenerate

endmodule
