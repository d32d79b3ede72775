`timescale 1ps / 1ps
`include "dbf_defs.vh"

module dbf_gate_reset_tb #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter ARRAY_ROWS = `DBF_ARRAY_ROWS_FULL,
    parameter ARRAY_COLS = `DBF_ARRAY_COLS_FULL,
    parameter ROWREG_DEPTH = `DBF_ROWREG_DEPTH_FULL,
    parameter NUM_MODULI = `DBF_NUM_MODULI_FULL,
    parameter WINDOW_DEPTH = `DBF_WINDOW_DEPTH_FULL
);

  localparam RESET_CYCLES = 20;
  localparam CHECK_CYCLES = 64;
  localparam CONTROL_PORTS = 24;
  localparam NAME_W = 8 * 16;

  reg clk;
  reg rst;
  reg checking;
  event report;

  always #1250 clk = !clk;

  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire [1:0] s_axil_bresp;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire [2*`DBF_AXI_ID_W-1:0] axi_awid;
  wire [2*`DBF_ADDR_W-1:0] axi_awaddr;
  wire [2*`DBF_AXI_LEN_W-1:0] axi_awlen;
  wire [5:0] axi_awsize;
  wire [3:0] axi_awburst;
  wire [1:0] axi_awlock;
  wire [7:0] axi_awcache;
  wire [5:0] axi_awprot;
  wire [2*`DBF_AXI_DATA_W-1:0] axi_wdata;
  wire [2*`DBF_AXI_STRB_W-1:0] axi_wstrb;
  wire [1:0] axi_wlast;
  wire [2*`DBF_AXI_ID_W-1:0] axi_arid;
  wire [2*`DBF_ADDR_W-1:0] axi_araddr;
  wire [2*`DBF_AXI_LEN_W-1:0] axi_arlen;
  wire [5:0] axi_arsize;
  wire [3:0] axi_arburst;
  wire [1:0] axi_arlock;
  wire [7:0] axi_arcache;
  wire [5:0] axi_arprot;
  wire [1:0] axi_awvalid;
  wire [1:0] axi_wvalid;
  wire [1:0] axi_bready;
  wire [1:0] axi_arvalid;
  wire [1:0] axi_rready;
  wire s_xch_tready;
  wire m_xch_tvalid;
  wire [`DBF_XCH_DATA_W-1:0] m_xch_tdata;
  wire m_xch_tlast;
  wire [`DBF_XCH_ID_W-1:0] m_xch_tid;
  wire [`DBF_XCH_ID_W-1:0] m_xch_tdest;
  wire [`DBF_XCH_USER_W-1:0] m_xch_tuser;
  wire irq;
  wire qacceptn;
  wire qdeny;
  wire qactive;
  wire pwr_iso_req;
  wire pwr_ret_req;
  wire pwr_down_req;

  // idle environment, with every data input unknown
  dbf_cluster #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH),
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .ROWREG_DEPTH(ROWREG_DEPTH),
      .NUM_MODULI(NUM_MODULI),
      .WINDOW_DEPTH(WINDOW_DEPTH)
  ) u_cluster (
      .clk(clk),
      .rst(rst),
      .cluster_id(2'd0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr({`DBF_REG_ADDR_W{1'bx}}),
      .s_axil_awprot(3'bxxx),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata({32{1'bx}}),
      .s_axil_wstrb(4'bxxxx),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b1),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr({`DBF_REG_ADDR_W{1'bx}}),
      .s_axil_arprot(3'bxxx),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b1),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m0_axi_awvalid(axi_awvalid[0]),
      .m0_axi_awready(1'b1),
      .m0_axi_awid(axi_awid[0+:`DBF_AXI_ID_W]),
      .m0_axi_awaddr(axi_awaddr[0+:`DBF_ADDR_W]),
      .m0_axi_awlen(axi_awlen[0+:`DBF_AXI_LEN_W]),
      .m0_axi_awsize(axi_awsize[2:0]),
      .m0_axi_awburst(axi_awburst[1:0]),
      .m0_axi_awlock(axi_awlock[0]),
      .m0_axi_awcache(axi_awcache[3:0]),
      .m0_axi_awprot(axi_awprot[2:0]),
      .m0_axi_wvalid(axi_wvalid[0]),
      .m0_axi_wready(1'b1),
      .m0_axi_wdata(axi_wdata[0+:`DBF_AXI_DATA_W]),
      .m0_axi_wstrb(axi_wstrb[0+:`DBF_AXI_STRB_W]),
      .m0_axi_wlast(axi_wlast[0]),
      .m0_axi_bvalid(1'b0),
      .m0_axi_bready(axi_bready[0]),
      .m0_axi_bid({`DBF_AXI_ID_W{1'bx}}),
      .m0_axi_bresp(2'bxx),
      .m0_axi_arvalid(axi_arvalid[0]),
      .m0_axi_arready(1'b1),
      .m0_axi_arid(axi_arid[0+:`DBF_AXI_ID_W]),
      .m0_axi_araddr(axi_araddr[0+:`DBF_ADDR_W]),
      .m0_axi_arlen(axi_arlen[0+:`DBF_AXI_LEN_W]),
      .m0_axi_arsize(axi_arsize[2:0]),
      .m0_axi_arburst(axi_arburst[1:0]),
      .m0_axi_arlock(axi_arlock[0]),
      .m0_axi_arcache(axi_arcache[3:0]),
      .m0_axi_arprot(axi_arprot[2:0]),
      .m0_axi_rvalid(1'b0),
      .m0_axi_rready(axi_rready[0]),
      .m0_axi_rid({`DBF_AXI_ID_W{1'bx}}),
      .m0_axi_rdata({`DBF_AXI_DATA_W{1'bx}}),
      .m0_axi_rresp(2'bxx),
      .m0_axi_rlast(1'bx),
      .m1_axi_awvalid(axi_awvalid[1]),
      .m1_axi_awready(1'b1),
      .m1_axi_awid(axi_awid[`DBF_AXI_ID_W+:`DBF_AXI_ID_W]),
      .m1_axi_awaddr(axi_awaddr[`DBF_ADDR_W+:`DBF_ADDR_W]),
      .m1_axi_awlen(axi_awlen[`DBF_AXI_LEN_W+:`DBF_AXI_LEN_W]),
      .m1_axi_awsize(axi_awsize[5:3]),
      .m1_axi_awburst(axi_awburst[3:2]),
      .m1_axi_awlock(axi_awlock[1]),
      .m1_axi_awcache(axi_awcache[7:4]),
      .m1_axi_awprot(axi_awprot[5:3]),
      .m1_axi_wvalid(axi_wvalid[1]),
      .m1_axi_wready(1'b1),
      .m1_axi_wdata(axi_wdata[`DBF_AXI_DATA_W+:`DBF_AXI_DATA_W]),
      .m1_axi_wstrb(axi_wstrb[`DBF_AXI_STRB_W+:`DBF_AXI_STRB_W]),
      .m1_axi_wlast(axi_wlast[1]),
      .m1_axi_bvalid(1'b0),
      .m1_axi_bready(axi_bready[1]),
      .m1_axi_bid({`DBF_AXI_ID_W{1'bx}}),
      .m1_axi_bresp(2'bxx),
      .m1_axi_arvalid(axi_arvalid[1]),
      .m1_axi_arready(1'b1),
      .m1_axi_arid(axi_arid[`DBF_AXI_ID_W+:`DBF_AXI_ID_W]),
      .m1_axi_araddr(axi_araddr[`DBF_ADDR_W+:`DBF_ADDR_W]),
      .m1_axi_arlen(axi_arlen[`DBF_AXI_LEN_W+:`DBF_AXI_LEN_W]),
      .m1_axi_arsize(axi_arsize[5:3]),
      .m1_axi_arburst(axi_arburst[3:2]),
      .m1_axi_arlock(axi_arlock[1]),
      .m1_axi_arcache(axi_arcache[7:4]),
      .m1_axi_arprot(axi_arprot[5:3]),
      .m1_axi_rvalid(1'b0),
      .m1_axi_rready(axi_rready[1]),
      .m1_axi_rid({`DBF_AXI_ID_W{1'bx}}),
      .m1_axi_rdata({`DBF_AXI_DATA_W{1'bx}}),
      .m1_axi_rresp(2'bxx),
      .m1_axi_rlast(1'bx),
      .s_xch_tvalid(1'b0),
      .s_xch_tready(s_xch_tready),
      .s_xch_tdata({`DBF_XCH_DATA_W{1'bx}}),
      .s_xch_tlast(1'bx),
      .s_xch_tid({`DBF_XCH_ID_W{1'bx}}),
      .s_xch_tdest({`DBF_XCH_ID_W{1'bx}}),
      .s_xch_tuser({`DBF_XCH_USER_W{1'bx}}),
      .m_xch_tvalid(m_xch_tvalid),
      .m_xch_tready(1'b1),
      .m_xch_tdata(m_xch_tdata),
      .m_xch_tlast(m_xch_tlast),
      .m_xch_tid(m_xch_tid),
      .m_xch_tdest(m_xch_tdest),
      .m_xch_tuser(m_xch_tuser),
      .irq(irq),
      .qreqn(1'b1),
      .qacceptn(qacceptn),
      .qdeny(qdeny),
      .qactive(qactive),
      .pwr_iso_req(pwr_iso_req),
      .pwr_ret_req(pwr_ret_req),
      .pwr_down_req(pwr_down_req),
      .pwr_down_ack(1'b0)
  );

  // control outputs, one bit each
  wire [CONTROL_PORTS-1:0] control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready,
    s_xch_tready,
    m_xch_tvalid,
    irq,
    qacceptn,
    qdeny,
    qactive,
    pwr_iso_req,
    pwr_ret_req,
    pwr_down_req
  };

  reg [NAME_W-1:0] control_name[0:CONTROL_PORTS-1];
  integer unknown_cycles[0:CONTROL_PORTS-1];
  integer first_unknown[0:CONTROL_PORTS-1];
  integer cycle;
  integer port;
  integer failed;

  initial begin
    control_name[23] = "s_axil_awready";
    control_name[22] = "s_axil_wready";
    control_name[21] = "s_axil_bvalid";
    control_name[20] = "s_axil_arready";
    control_name[19] = "s_axil_rvalid";
    control_name[18] = "m1_axi_awvalid";
    control_name[17] = "m0_axi_awvalid";
    control_name[16] = "m1_axi_wvalid";
    control_name[15] = "m0_axi_wvalid";
    control_name[14] = "m1_axi_bready";
    control_name[13] = "m0_axi_bready";
    control_name[12] = "m1_axi_arvalid";
    control_name[11] = "m0_axi_arvalid";
    control_name[10] = "m1_axi_rready";
    control_name[9] = "m0_axi_rready";
    control_name[8] = "s_xch_tready";
    control_name[7] = "m_xch_tvalid";
    control_name[6] = "irq";
    control_name[5] = "qacceptn";
    control_name[4] = "qdeny";
    control_name[3] = "qactive";
    control_name[2] = "pwr_iso_req";
    control_name[1] = "pwr_ret_req";
    control_name[0] = "pwr_down_req";
  end

  // count unknown bits of a data output group
  function integer unknown_bits;
    input [2*`DBF_AXI_DATA_W-1:0] value;
    input integer width;
    integer bit_index;
    begin
      unknown_bits = 0;
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
          unknown_bits = unknown_bits + 1;
        end
      end
    end
  endfunction

  // A rising edge of rst after time zero starts the synchronizer's
  // asynchronous set, which an unknown start would not.
  initial begin
    clk = 1'b0;
    rst = 1'b0;
    checking = 1'b0;
    failed = 0;
    for (port = 0; port < CONTROL_PORTS; port = port + 1) begin
      unknown_cycles[port] = 0;
      first_unknown[port] = -1;
    end
    #1;
    rst = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    rst <= 1'b0;
    $display("reset released at %0t", $time);
    checking = 1'b1;

    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      for (port = 0; port < CONTROL_PORTS; port = port + 1) begin
        if (control[port] !== 1'b0 && control[port] !== 1'b1) begin
          unknown_cycles[port] = unknown_cycles[port] + 1;
          if (first_unknown[port] < 0) first_unknown[port] = cycle;
        end
      end
    end

    checking = 1'b0;
    ->report;
    #1;

    for (port = CONTROL_PORTS - 1; port >= 0; port = port - 1) begin
      if (unknown_cycles[port] == 0) begin
        $display("port %0s known in every cycle", control_name[port]);
      end else begin
        $display("port %0s unknown in %0d of %0d cycles, first in cycle %0d after reset", control_name[port],
                 unknown_cycles[port], CHECK_CYCLES, first_unknown[port]);
        failed = failed + 1;
      end
    end

    // data outputs are reported, because they may stay unknown while their valid is low
    $display("port data s_axil_bresp, rresp, rdata: %0d unknown bits", unknown_bits(
             {s_axil_bresp, s_axil_rresp, s_axil_rdata}, 36));
    $display("port data m*_axi_aw*: %0d unknown bits", unknown_bits(
             {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awlock, axi_awcache, axi_awprot},
             2 * (`DBF_AXI_ID_W + `DBF_ADDR_W + `DBF_AXI_LEN_W + 13)));
    $display("port data m*_axi_ar*: %0d unknown bits", unknown_bits(
             {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arlock, axi_arcache, axi_arprot},
             2 * (`DBF_AXI_ID_W + `DBF_ADDR_W + `DBF_AXI_LEN_W + 13)));
    $display("port data m*_axi_w*: %0d unknown bits", unknown_bits(axi_wdata, 2 * `DBF_AXI_DATA_W)
             + unknown_bits({axi_wstrb, axi_wlast}, 2 * `DBF_AXI_STRB_W + 2));
    $display("port data m_xch_t*: %0d unknown bits", unknown_bits(
             {m_xch_tdata, m_xch_tlast, m_xch_tid, m_xch_tdest, m_xch_tuser},
             `DBF_XCH_DATA_W + 1 + 2 * `DBF_XCH_ID_W + `DBF_XCH_USER_W));

    if (failed == 0) begin
      $display("reset check PASSED: %0d control outputs known in the %0d cycles after reset", CONTROL_PORTS,
               CHECK_CYCLES);
    end else begin
      $display("reset check FAILED: %0d of %0d control outputs unknown after reset", failed, CONTROL_PORTS);
    end
    $finish;
  end

endmodule
