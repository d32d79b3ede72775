`include "dbf_defs.vh"

module dbf_spm_bank #(
    parameter WIDTH = `DBF_WORD_W,
    parameter DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter ROW_W = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             sleep,
    input  wire             rd_valid,
    input  wire [ROW_W-1:0] rd_row,
    output wire [WIDTH-1:0] rd_data,
    input  wire             wr_valid,
    input  wire [ROW_W-1:0] wr_row,
    input  wire [WIDTH-1:0] wr_data
);

  localparam TILE_GROUP_DEPTH = (DEPTH < `DBF_SPM_TILE_GROUP_DEPTH) ? DEPTH :
      `DBF_SPM_TILE_GROUP_DEPTH;
  localparam TILE_GROUPS = DEPTH / TILE_GROUP_DEPTH;
  localparam ADDR_W = $clog2(TILE_GROUP_DEPTH);
  localparam SELECT_W = (TILE_GROUPS > 1) ? $clog2(TILE_GROUPS) : 1;
  localparam PADDED_W = SELECT_W + ADDR_W;

  // data bits behind each copy of the read select
  localparam SELECT_SLICE_W = (WIDTH < 8) ? WIDTH : 8;
  localparam SELECT_COPIES = WIDTH / SELECT_SLICE_W;

  // tile group and address within it
  reg [PADDED_W-1:0] rd_row_padded;
  reg [PADDED_W-1:0] wr_row_padded;

  always @(*) begin
    rd_row_padded = {PADDED_W{1'b0}};
    rd_row_padded[ROW_W-1:0] = rd_row;
    wr_row_padded = {PADDED_W{1'b0}};
    wr_row_padded[ROW_W-1:0] = wr_row;
  end

  wire [          SELECT_W-1:0] rd_select = rd_row_padded[ADDR_W+:SELECT_W];
  wire [          SELECT_W-1:0] wr_select = wr_row_padded[ADDR_W+:SELECT_W];

  // leaf registers, one set per tile group
  reg  [       TILE_GROUPS-1:0] rd_enable_reg;
  reg  [       TILE_GROUPS-1:0] wr_enable_reg;
  wire [TILE_GROUPS*ADDR_W-1:0] rd_addr;
  wire [TILE_GROUPS*ADDR_W-1:0] wr_addr;
  wire [ TILE_GROUPS*WIDTH-1:0] wr_word;
  wire [       TILE_GROUPS-1:0] tile_sleep;

  genvar t;
  generate
    for (t = 0; t < TILE_GROUPS; t = t + 1) begin : g_enable
      localparam [SELECT_W-1:0] GROUP = t;

      always @(posedge clk) begin
        if (rst) begin
          rd_enable_reg[t] <= 1'b0;
          wr_enable_reg[t] <= 1'b0;
        end else begin
          rd_enable_reg[t] <= rd_valid && (rd_select == GROUP);
          wr_enable_reg[t] <= wr_valid && (wr_select == GROUP);
        end
      end
    end
  endgenerate

  dbf_copy_reg #(
      .WIDTH (ADDR_W),
      .COPIES(TILE_GROUPS),
      .RESET (0)
  ) u_rd_addr (
      .clk(clk),
      .rst(rst),
      .d  (rd_row_padded[ADDR_W-1:0]),
      .q  (rd_addr)
  );

  dbf_copy_reg #(
      .WIDTH (ADDR_W),
      .COPIES(TILE_GROUPS),
      .RESET (0)
  ) u_wr_addr (
      .clk(clk),
      .rst(rst),
      .d  (wr_row_padded[ADDR_W-1:0]),
      .q  (wr_addr)
  );

  dbf_copy_reg #(
      .WIDTH (WIDTH),
      .COPIES(TILE_GROUPS),
      .RESET (0)
  ) u_wr_word (
      .clk(clk),
      .rst(rst),
      .d  (wr_data),
      .q  (wr_word)
  );

  // the ram sleep pins follow the bank state one cycle late, which is safe
  // because a bank stays awake for three cycles after every grant that claims
  // it, and its ports are enabled two and three cycles after the grant
  dbf_copy_reg #(
      .WIDTH (1),
      .COPIES(TILE_GROUPS)
  ) u_sleep (
      .clk(clk),
      .rst(rst),
      .d  (sleep),
      .q  (tile_sleep)
  );

  // ram enables are held off in reset, so the first edge cannot write from
  // registers that have not been reset yet
  wire [TILE_GROUPS-1:0] rd_enable = rd_enable_reg & {TILE_GROUPS{!rst}};
  wire [TILE_GROUPS-1:0] wr_enable = wr_enable_reg & {TILE_GROUPS{!rst}};
  wire [TILE_GROUPS-1:0] forward_hit;
  wire [TILE_GROUPS*WIDTH-1:0] tile_data;

  generate
    for (t = 0; t < TILE_GROUPS; t = t + 1) begin : g_tile
      dbf_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(TILE_GROUP_DEPTH)
      ) u_ram (
          .clk    (clk),
          .sleep  (tile_sleep[t]),
          .rd_en  (rd_enable[t]),
          .rd_addr(rd_addr[t*ADDR_W+:ADDR_W]),
          .rd_data(tile_data[t*WIDTH+:WIDTH]),
          .wr_en  (wr_enable[t]),
          .wr_addr(wr_addr[t*ADDR_W+:ADDR_W]),
          .wr_data(wr_word[t*WIDTH+:WIDTH])
      );

      assign forward_hit[t] = rd_enable[t] && wr_enable[t] &&
          (rd_addr[t*ADDR_W+:ADDR_W] == wr_addr[t*ADDR_W+:ADDR_W]);
    end
  endgenerate

  // a read that meets a write of its word gets the old word from the ram,
  // so the written word is forwarded
  reg                 forward_hit_reg;
  reg     [WIDTH-1:0] forward_data_reg;
  reg     [WIDTH-1:0] forward_word;
  wire    [WIDTH-1:0] read_word;
  integer             group;

  always @(*) begin
    forward_word = {WIDTH{1'b0}};
    for (group = 0; group < TILE_GROUPS; group = group + 1) begin
      if (forward_hit[group]) begin
        forward_word = forward_word | wr_word[group*WIDTH+:WIDTH];
      end
    end
  end

  // read select, one copy per slice of the word, held between reads like the
  // ram outputs
  wire [SELECT_COPIES*TILE_GROUPS-1:0] tile_select;

  dbf_copy_reg #(
      .WIDTH (TILE_GROUPS),
      .COPIES(SELECT_COPIES),
      .RESET (0)
  ) u_tile_select (
      .clk(clk),
      .rst(rst),
      .d  ((|rd_enable) ? rd_enable : tile_select[TILE_GROUPS-1:0]),
      .q  (tile_select)
  );

  genvar slice;
  generate
    for (slice = 0; slice < SELECT_COPIES; slice = slice + 1) begin : g_read_slice
      wire    [   TILE_GROUPS-1:0] select = tile_select[slice*TILE_GROUPS+:TILE_GROUPS];
      reg     [SELECT_SLICE_W-1:0] word;
      integer                      tile;

      always @(*) begin
        word = {SELECT_SLICE_W{1'b0}};
        for (tile = 0; tile < TILE_GROUPS; tile = tile + 1) begin
          if (select[tile]) begin
            word = word | tile_data[tile*WIDTH+slice*SELECT_SLICE_W+:SELECT_SLICE_W];
          end
        end
      end

      assign read_word[slice*SELECT_SLICE_W+:SELECT_SLICE_W] = word;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      forward_hit_reg <= 1'b0;
    end else begin
      forward_hit_reg <= |forward_hit;
    end
  end

  always @(posedge clk) begin
    if (|forward_hit) begin
      forward_data_reg <= forward_word;
    end
  end

  assign rd_data = forward_hit_reg ? forward_data_reg : read_word;

endmodule
