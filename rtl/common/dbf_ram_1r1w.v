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

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_reg;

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

endmodule
