`include "dbf_defs.vh"

module dbf_tb_top #(
    parameter int LANES = `DBF_LANES_FULL,
    parameter int BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter int ARRAY_ROWS = `DBF_ARRAY_ROWS_FULL,
    parameter int ARRAY_COLS = `DBF_ARRAY_COLS_FULL,
    parameter int ROWREG_DEPTH = `DBF_ROWREG_DEPTH_FULL,
    parameter int NUM_MODULI = `DBF_NUM_MODULI_FULL,
    parameter int WINDOW_DEPTH = `DBF_WINDOW_DEPTH_FULL
);

  import dbf_tb_pkg::*;
  import dbf_tb_env_pkg::*;

  localparam int LOG_L = $clog2(LANES);
  localparam int LOGN_MAX = 2 * LOG_L;
  localparam int LOGN_MIN = LOGN_MAX - 3;

  logic clk = 1'b0;
  logic rst_cluster[NUM_CLUSTERS];
  longint unsigned cycle;

  always #1250 clk = !clk;
  always @(posedge clk) cycle++;

  // exchange links, indexed by the sending cluster
  logic                       link_out_valid[NUM_CLUSTERS];
  logic                       link_out_ready[NUM_CLUSTERS];
  logic [`DBF_XCH_DATA_W-1:0] link_out_data [NUM_CLUSTERS];
  logic                       link_out_last [NUM_CLUSTERS];
  logic [  `DBF_XCH_ID_W-1:0] link_out_id   [NUM_CLUSTERS];
  logic [  `DBF_XCH_ID_W-1:0] link_out_dest [NUM_CLUSTERS];
  logic [`DBF_XCH_USER_W-1:0] link_out_user [NUM_CLUSTERS];
  logic                       link_in_valid [NUM_CLUSTERS];
  logic                       link_in_ready [NUM_CLUSTERS];
  logic [`DBF_XCH_DATA_W-1:0] link_in_data  [NUM_CLUSTERS];
  logic                       link_in_last  [NUM_CLUSTERS];
  logic [  `DBF_XCH_ID_W-1:0] link_in_id    [NUM_CLUSTERS];
  logic [  `DBF_XCH_ID_W-1:0] link_in_dest  [NUM_CLUSTERS];
  logic [`DBF_XCH_USER_W-1:0] link_in_user  [NUM_CLUSTERS];
  logic                       ring_rst;

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    dbf_tb_axil_if u_axil (.clk(clk));

    logic                       m0_awvalid, m0_awready, m0_wvalid, m0_wready, m0_wlast;
    logic                       m0_bvalid, m0_bready, m0_arvalid, m0_arready;
    logic                       m0_rvalid, m0_rready, m0_rlast, m0_awlock, m0_arlock;
    logic [  `DBF_AXI_ID_W-1:0] m0_awid, m0_bid, m0_arid, m0_rid;
    logic [    `DBF_ADDR_W-1:0] m0_awaddr, m0_araddr;
    logic [ `DBF_AXI_LEN_W-1:0] m0_awlen, m0_arlen;
    logic [                2:0] m0_awsize, m0_arsize, m0_awprot, m0_arprot;
    logic [                1:0] m0_awburst, m0_arburst, m0_bresp, m0_rresp;
    logic [                3:0] m0_awcache, m0_arcache;
    logic [`DBF_AXI_DATA_W-1:0] m0_wdata, m0_rdata;
    logic [`DBF_AXI_STRB_W-1:0] m0_wstrb;
    logic                       m1_awvalid, m1_awready, m1_wvalid, m1_wready, m1_wlast;
    logic                       m1_bvalid, m1_bready, m1_arvalid, m1_arready;
    logic                       m1_rvalid, m1_rready, m1_rlast, m1_awlock, m1_arlock;
    logic [  `DBF_AXI_ID_W-1:0] m1_awid, m1_bid, m1_arid, m1_rid;
    logic [    `DBF_ADDR_W-1:0] m1_awaddr, m1_araddr;
    logic [ `DBF_AXI_LEN_W-1:0] m1_awlen, m1_arlen;
    logic [                2:0] m1_awsize, m1_arsize, m1_awprot, m1_arprot;
    logic [                1:0] m1_awburst, m1_arburst, m1_bresp, m1_rresp;
    logic [                3:0] m1_awcache, m1_arcache;
    logic [`DBF_AXI_DATA_W-1:0] m1_wdata, m1_rdata;
    logic [`DBF_AXI_STRB_W-1:0] m1_wstrb;
    logic qreqn, qacceptn, qdeny, qactive;
    logic pwr_iso_req, pwr_ret_req, pwr_down_req, pwr_down_ack;

    assign u_axil.rst = rst_cluster[c];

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
        .rst(rst_cluster[c]),
        .cluster_id(2'(c)),
        .s_axil_awvalid(u_axil.awvalid),
        .s_axil_awready(u_axil.awready),
        .s_axil_awaddr(u_axil.awaddr),
        .s_axil_awprot(u_axil.awprot),
        .s_axil_wvalid(u_axil.wvalid),
        .s_axil_wready(u_axil.wready),
        .s_axil_wdata(u_axil.wdata),
        .s_axil_wstrb(u_axil.wstrb),
        .s_axil_bvalid(u_axil.bvalid),
        .s_axil_bready(u_axil.bready),
        .s_axil_bresp(u_axil.bresp),
        .s_axil_arvalid(u_axil.arvalid),
        .s_axil_arready(u_axil.arready),
        .s_axil_araddr(u_axil.araddr),
        .s_axil_arprot(u_axil.arprot),
        .s_axil_rvalid(u_axil.rvalid),
        .s_axil_rready(u_axil.rready),
        .s_axil_rdata(u_axil.rdata),
        .s_axil_rresp(u_axil.rresp),
        .m0_axi_awvalid(m0_awvalid),
        .m0_axi_awready(m0_awready),
        .m0_axi_awid(m0_awid),
        .m0_axi_awaddr(m0_awaddr),
        .m0_axi_awlen(m0_awlen),
        .m0_axi_awsize(m0_awsize),
        .m0_axi_awburst(m0_awburst),
        .m0_axi_awlock(m0_awlock),
        .m0_axi_awcache(m0_awcache),
        .m0_axi_awprot(m0_awprot),
        .m0_axi_wvalid(m0_wvalid),
        .m0_axi_wready(m0_wready),
        .m0_axi_wdata(m0_wdata),
        .m0_axi_wstrb(m0_wstrb),
        .m0_axi_wlast(m0_wlast),
        .m0_axi_bvalid(m0_bvalid),
        .m0_axi_bready(m0_bready),
        .m0_axi_bid(m0_bid),
        .m0_axi_bresp(m0_bresp),
        .m0_axi_arvalid(m0_arvalid),
        .m0_axi_arready(m0_arready),
        .m0_axi_arid(m0_arid),
        .m0_axi_araddr(m0_araddr),
        .m0_axi_arlen(m0_arlen),
        .m0_axi_arsize(m0_arsize),
        .m0_axi_arburst(m0_arburst),
        .m0_axi_arlock(m0_arlock),
        .m0_axi_arcache(m0_arcache),
        .m0_axi_arprot(m0_arprot),
        .m0_axi_rvalid(m0_rvalid),
        .m0_axi_rready(m0_rready),
        .m0_axi_rid(m0_rid),
        .m0_axi_rdata(m0_rdata),
        .m0_axi_rresp(m0_rresp),
        .m0_axi_rlast(m0_rlast),
        .m1_axi_awvalid(m1_awvalid),
        .m1_axi_awready(m1_awready),
        .m1_axi_awid(m1_awid),
        .m1_axi_awaddr(m1_awaddr),
        .m1_axi_awlen(m1_awlen),
        .m1_axi_awsize(m1_awsize),
        .m1_axi_awburst(m1_awburst),
        .m1_axi_awlock(m1_awlock),
        .m1_axi_awcache(m1_awcache),
        .m1_axi_awprot(m1_awprot),
        .m1_axi_wvalid(m1_wvalid),
        .m1_axi_wready(m1_wready),
        .m1_axi_wdata(m1_wdata),
        .m1_axi_wstrb(m1_wstrb),
        .m1_axi_wlast(m1_wlast),
        .m1_axi_bvalid(m1_bvalid),
        .m1_axi_bready(m1_bready),
        .m1_axi_bid(m1_bid),
        .m1_axi_bresp(m1_bresp),
        .m1_axi_arvalid(m1_arvalid),
        .m1_axi_arready(m1_arready),
        .m1_axi_arid(m1_arid),
        .m1_axi_araddr(m1_araddr),
        .m1_axi_arlen(m1_arlen),
        .m1_axi_arsize(m1_arsize),
        .m1_axi_arburst(m1_arburst),
        .m1_axi_arlock(m1_arlock),
        .m1_axi_arcache(m1_arcache),
        .m1_axi_arprot(m1_arprot),
        .m1_axi_rvalid(m1_rvalid),
        .m1_axi_rready(m1_rready),
        .m1_axi_rid(m1_rid),
        .m1_axi_rdata(m1_rdata),
        .m1_axi_rresp(m1_rresp),
        .m1_axi_rlast(m1_rlast),
        .s_xch_tvalid(link_in_valid[c]),
        .s_xch_tready(link_in_ready[c]),
        .s_xch_tdata(link_in_data[c]),
        .s_xch_tlast(link_in_last[c]),
        .s_xch_tid(link_in_id[c]),
        .s_xch_tdest(link_in_dest[c]),
        .s_xch_tuser(link_in_user[c]),
        .m_xch_tvalid(link_out_valid[c]),
        .m_xch_tready(link_out_ready[c]),
        .m_xch_tdata(link_out_data[c]),
        .m_xch_tlast(link_out_last[c]),
        .m_xch_tid(link_out_id[c]),
        .m_xch_tdest(link_out_dest[c]),
        .m_xch_tuser(link_out_user[c]),
        .irq(u_axil.irq),
        .qreqn(qreqn),
        .qacceptn(qacceptn),
        .qdeny(qdeny),
        .qactive(qactive),
        .pwr_iso_req(pwr_iso_req),
        .pwr_ret_req(pwr_ret_req),
        .pwr_down_req(pwr_down_req),
        .pwr_down_ack(pwr_down_ack)
    );

    dbf_tb_hbm_port #(
        .PORT(2 * c)
    ) u_hbm0 (
        .clk(clk),
        .rst(rst_cluster[c]),
        .awvalid(m0_awvalid),
        .awready(m0_awready),
        .awid(m0_awid),
        .awaddr(m0_awaddr),
        .awlen(m0_awlen),
        .wvalid(m0_wvalid),
        .wready(m0_wready),
        .wdata(m0_wdata),
        .wstrb(m0_wstrb),
        .wlast(m0_wlast),
        .bvalid(m0_bvalid),
        .bready(m0_bready),
        .bid(m0_bid),
        .bresp(m0_bresp),
        .arvalid(m0_arvalid),
        .arready(m0_arready),
        .arid(m0_arid),
        .araddr(m0_araddr),
        .arlen(m0_arlen),
        .rvalid(m0_rvalid),
        .rready(m0_rready),
        .rid(m0_rid),
        .rdata(m0_rdata),
        .rresp(m0_rresp),
        .rlast(m0_rlast)
    );

    dbf_tb_hbm_port #(
        .PORT(2 * c + 1)
    ) u_hbm1 (
        .clk(clk),
        .rst(rst_cluster[c]),
        .awvalid(m1_awvalid),
        .awready(m1_awready),
        .awid(m1_awid),
        .awaddr(m1_awaddr),
        .awlen(m1_awlen),
        .wvalid(m1_wvalid),
        .wready(m1_wready),
        .wdata(m1_wdata),
        .wstrb(m1_wstrb),
        .wlast(m1_wlast),
        .bvalid(m1_bvalid),
        .bready(m1_bready),
        .bid(m1_bid),
        .bresp(m1_bresp),
        .arvalid(m1_arvalid),
        .arready(m1_arready),
        .arid(m1_arid),
        .araddr(m1_araddr),
        .arlen(m1_arlen),
        .rvalid(m1_rvalid),
        .rready(m1_rready),
        .rid(m1_rid),
        .rdata(m1_rdata),
        .rresp(m1_rresp),
        .rlast(m1_rlast)
    );

    dbf_tb_power u_power (
        .clk(clk),
        .rst(rst_cluster[c]),
        .qreqn(qreqn),
        .qacceptn(qacceptn),
        .qdeny(qdeny),
        .qactive(qactive),
        .pwr_iso_req(pwr_iso_req),
        .pwr_ret_req(pwr_ret_req),
        .pwr_down_req(pwr_down_req),
        .pwr_down_ack(pwr_down_ack)
    );

    // cluster c sends to cluster c + 1; the link from cluster 1 stands for clusters 2 and 3
    dbf_tb_xch_node #(
        .NODE(c),
        .ABSORB(c == NUM_CLUSTERS - 1 ? 4'b1100 : 4'b0000)
    ) u_link (
        .clk(clk),
        .rst(ring_rst),
        .s_tvalid(link_out_valid[c]),
        .s_tready(link_out_ready[c]),
        .s_tdata(link_out_data[c]),
        .s_tlast(link_out_last[c]),
        .s_tid(link_out_id[c]),
        .s_tdest(link_out_dest[c]),
        .s_tuser(link_out_user[c]),
        .m_tvalid(link_in_valid[(c+1)%NUM_CLUSTERS]),
        .m_tready(link_in_ready[(c+1)%NUM_CLUSTERS]),
        .m_tdata(link_in_data[(c+1)%NUM_CLUSTERS]),
        .m_tlast(link_in_last[(c+1)%NUM_CLUSTERS]),
        .m_tid(link_in_id[(c+1)%NUM_CLUSTERS]),
        .m_tdest(link_in_dest[(c+1)%NUM_CLUSTERS]),
        .m_tuser(link_in_user[(c+1)%NUM_CLUSTERS])
    );
  end

  dbf_host host[NUM_CLUSTERS];

  // resets
  task automatic reset_cluster(int c, int cycles = 20);
    rst_cluster[c] <= 1'b1;
    repeat (cycles) @(posedge clk);
    rst_cluster[c] <= 1'b0;
  endtask

  task automatic soft_reset(int c);
    bit [31:0] value;
    host[c].write_reg(`DBF_R_CTRL, 32'h0000_000e);
    do host[c].read_reg(`DBF_R_STATUS, value); while (value[1]);
  endtask

  `include "dbf_tb_tests.svh"
  `include "dbf_tb_tests_poison.svh"
  `include "dbf_tb_tests_lanefix.svh"

  real wall_start;

  // periodic progress with +progress=CYCLES
  initial begin
    int unsigned progress_cycles = 0;
    void'($value$plusargs("progress=%d", progress_cycles));
    if (progress_cycles != 0) begin
      forever begin
        repeat (progress_cycles) @(posedge clk);
        progress($sformatf("cycle %0d, %0d checks passed, %0d failed, %0.0f s", cycle, checks_passed, checks_failed,
                           dbf_tb_wall_seconds() - wall_start));
      end
    end
  end

  initial begin
    string test_name;
    int unsigned timeout_cycles = 20000000;
    // a rising edge on every reset before the first clock edge, because a reset that starts
    // high from its random initial value never triggers the synchronizers' asynchronous assert
    for (int c = 0; c < NUM_CLUSTERS; c++) rst_cluster[c] = 1'b0;
    ring_rst = 1'b0;
    #1;
    for (int c = 0; c < NUM_CLUSTERS; c++) rst_cluster[c] = 1'b1;
    ring_rst = 1'b1;
    g_cluster[0].u_axil.idle();
    g_cluster[1].u_axil.idle();
    wall_start = dbf_tb_wall_seconds();
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test= given");
    void'($value$plusargs("timeout=%d", timeout_cycles));
    verbose = $test$plusargs("verbose");
    host[0] = new(0, g_cluster[0].u_axil, LANES, BANK_DEPTH, ARRAY_ROWS, ARRAY_COLS, ROWREG_DEPTH, NUM_MODULI);
    host[1] = new(1, g_cluster[1].u_axil, LANES, BANK_DEPTH, ARRAY_ROWS, ARRAY_COLS, ROWREG_DEPTH, NUM_MODULI);
    repeat (20) @(posedge clk);
    ring_rst <= 1'b0;
    for (int c = 0; c < NUM_CLUSTERS; c++) rst_cluster[c] <= 1'b0;
    repeat (4) @(posedge clk);
    $display("test %s: %0d lanes, bank depth %0d", test_name, LANES, BANK_DEPTH);
    fork
      begin
        if (test_name == "ksip_poison")
          fork
            test_ksip_poison(0);
            test_ksip_poison(1);
          join
        else if (lane_test_known(test_name)) run_lane_test(test_name);
        else run_test(test_name);
      end
      begin
        repeat (timeout_cycles) @(posedge clk);
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          host[c].report();
          host[c].dump_pending();
        end
        g_cluster[0].u_hbm0.report();
        g_cluster[0].u_hbm1.report();
        g_cluster[1].u_hbm0.report();
        g_cluster[1].u_hbm1.report();
        $fatal(1, "test %s timed out after %0d cycles", test_name, timeout_cycles);
      end
    join_any
    disable fork;
    repeat (10) @(posedge clk);
    $display("memory traffic: cluster 0 %0d/%0d and %0d/%0d beats read/written, cluster 1 %0d/%0d and %0d/%0d",
             g_cluster[0].u_hbm0.read_beats, g_cluster[0].u_hbm0.write_beats, g_cluster[0].u_hbm1.read_beats,
             g_cluster[0].u_hbm1.write_beats, g_cluster[1].u_hbm0.read_beats, g_cluster[1].u_hbm0.write_beats,
             g_cluster[1].u_hbm1.read_beats, g_cluster[1].u_hbm1.write_beats);
    $display("test %s: %0d checks passed, %0d failed, %0d cycles", test_name, checks_passed, checks_failed,
             cycle);
    $display("simulation speed: %0d cycles in %0.1f s of wall time, %0.1f cycles a second", cycle,
             dbf_tb_wall_seconds() - wall_start, real'(cycle) / (dbf_tb_wall_seconds() - wall_start));
    if (checks_failed != 0 || checks_passed == 0) $fatal(1, "test %s FAILED", test_name);
    $display("test %s PASSED", test_name);
    $finish;
  end

endmodule
