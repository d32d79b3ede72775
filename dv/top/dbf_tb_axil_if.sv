interface dbf_tb_axil_if (
  input logic clk
);
  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        irq;
  logic        rst;

  int unsigned timeout_cycles = 100000;

  task automatic idle();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    arvalid <= 1'b0;
    rready  <= 1'b0;
    awprot  <= 3'b000;
    arprot  <= 3'b000;
  endtask

  // address and data are offered together and may be taken in either order
  task automatic write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb = 4'hf,
                       output bit [1:0] resp);
    bit aw_done = 0;
    bit w_done = 0;
    int unsigned waited = 0;
    awvalid <= 1'b1;
    awaddr  <= addr;
    wvalid  <= 1'b1;
    wdata   <= data;
    wstrb   <= strb;
    bready  <= 1'b1;
    do begin
      @(posedge clk);
      if (awvalid && awready) begin
        aw_done = 1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1;
        wvalid <= 1'b0;
      end
      if (++waited > timeout_cycles) $fatal(1, "register write 0x%03x timed out", addr);
    end while (!(aw_done && w_done));
    while (!(bvalid && bready)) begin
      @(posedge clk);
      if (++waited > timeout_cycles) $fatal(1, "register write 0x%03x response timed out", addr);
    end
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic read(input bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int unsigned waited = 0;
    arvalid <= 1'b1;
    araddr  <= addr;
    rready  <= 1'b1;
    do begin
      @(posedge clk);
      if (++waited > timeout_cycles) $fatal(1, "register read 0x%03x timed out", addr);
    end while (!(arvalid && arready));
    arvalid <= 1'b0;
    while (!(rvalid && rready)) begin
      @(posedge clk);
      if (++waited > timeout_cycles) $fatal(1, "register read 0x%03x response timed out", addr);
    end
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

endinterface
