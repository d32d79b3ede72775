module dbf_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              sleep,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

`ifdef DBF_RAM_MACROS
  // the layout flow takes no array over 4,096 bits, so such arrays are
  // tiled from the platform's 128 x 64 two-port register-file macro.
  localparam MACRO_DEPTH = 128;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_ADDR_W = 7;
  localparam USE_MACRO = (WIDTH * DEPTH > 4096);
  localparam ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMN_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam TILE_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;
  localparam PADDED_ADDR_W = TILE_W + MACRO_ADDR_W;
`else
  localparam USE_MACRO = 0;
`endif

  // the simulation model keeps its words in mem, which testbenches reach
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

  generate
    if (USE_MACRO) begin : g_macro
`ifdef DBF_RAM_MACROS
      // pad addresses and data to whole tiles, because a bank can be
      // shallower or narrower than one macro
      reg  [COLUMN_TILES*MACRO_WIDTH-1:0] write_padded;
      reg  [           PADDED_ADDR_W-1:0] rd_addr_padded;
      reg  [           PADDED_ADDR_W-1:0] wr_addr_padded;
      wire [COLUMN_TILES*MACRO_WIDTH-1:0] tile_data      [0:ROW_TILES-1];
      wire [                  TILE_W-1:0] rd_tile;
      wire [                  TILE_W-1:0] wr_tile;
      reg  [                  TILE_W-1:0] rd_tile_reg;

      always @(*) begin
        write_padded = {COLUMN_TILES * MACRO_WIDTH{1'b0}};
        write_padded[WIDTH-1:0] = wr_data;
        rd_addr_padded = {PADDED_ADDR_W{1'b0}};
        rd_addr_padded[ADDR_W-1:0] = rd_addr;
        wr_addr_padded = {PADDED_ADDR_W{1'b0}};
        wr_addr_padded[ADDR_W-1:0] = wr_addr;
      end

      assign rd_tile = rd_addr_padded[PADDED_ADDR_W-1:MACRO_ADDR_W];
      assign wr_tile = wr_addr_padded[PADDED_ADDR_W-1:MACRO_ADDR_W];

      always @(posedge clk) begin
        if (rd_en && !sleep) begin
          rd_tile_reg <= rd_tile;
        end
      end

      genvar row_tile;
      genvar column_tile;
      for (row_tile = 0; row_tile < ROW_TILES; row_tile = row_tile + 1) begin : g_row
        for (
            column_tile = 0; column_tile < COLUMN_TILES; column_tile = column_tile + 1
        ) begin : g_column
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .ren_in(rd_en && !sleep && (rd_tile == row_tile)),
              .raddr_in(rd_addr_padded[MACRO_ADDR_W-1:0]),
              .rdata_out(tile_data[row_tile][column_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(wr_en && !sleep && (wr_tile == row_tile)),
              .waddr_in(wr_addr_padded[MACRO_ADDR_W-1:0]),
              .wdata_in(write_padded[column_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end
      end

      assign rd_data = tile_data[rd_tile_reg][WIDTH-1:0];
`endif
    end else begin : g_model
      // a sleeping array ignores both ports
      always @(posedge clk) begin
        if (rd_en && !sleep) begin
          rd_data_reg <= mem[rd_addr];
        end
        if (wr_en && !sleep) begin
          mem[wr_addr] <= wr_data;
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
