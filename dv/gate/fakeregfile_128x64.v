module fakeregfile_128x64 (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  localparam DEPTH = 128;
  localparam WIDTH = 64;
  localparam ADDR_W = 7;

  input rclk;
  input ren_in;
  input [ADDR_W-1:0] raddr_in;
  output [WIDTH-1:0] rdata_out;
  input wclk;
  input wen_in;
  input [ADDR_W-1:0] waddr_in;
  input [WIDTH-1:0] wdata_in;
  input [WIDTH-1:0] wmask_in;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // read data holds between reads, as the RAM wrapper's own model does
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_reg <= mem[raddr_in];
    end
  end

  // a read of the address being written returns the old word
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  assign rdata_out = rdata_reg;

endmodule
