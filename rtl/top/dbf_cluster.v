`include "dbf_defs.vh"

module dbf_cluster #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter ARRAY_ROWS = `DBF_ARRAY_ROWS_FULL,
    parameter ARRAY_COLS = `DBF_ARRAY_COLS_FULL,
    parameter ROWREG_DEPTH = `DBF_ROWREG_DEPTH_FULL,
    parameter NUM_MODULI = `DBF_NUM_MODULI_FULL,
    parameter WINDOW_DEPTH = `DBF_WINDOW_DEPTH_FULL
) (
    input wire                     clk,
    input wire                     rst,
    input wire [`DBF_XCH_ID_W-1:0] cluster_id,

    // register port
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [`DBF_REG_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                2:0] s_axil_awprot,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    input  wire [               31:0] s_axil_wdata,
    input  wire [                3:0] s_axil_wstrb,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    output wire [                1:0] s_axil_bresp,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    input  wire [`DBF_REG_ADDR_W-1:0] s_axil_araddr,
    input  wire [                2:0] s_axil_arprot,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,
    output wire [               31:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,

    // memory master 0
    output wire                       m0_axi_awvalid,
    input  wire                       m0_axi_awready,
    output wire [  `DBF_AXI_ID_W-1:0] m0_axi_awid,
    output wire [    `DBF_ADDR_W-1:0] m0_axi_awaddr,
    output wire [ `DBF_AXI_LEN_W-1:0] m0_axi_awlen,
    output wire [                2:0] m0_axi_awsize,
    output wire [                1:0] m0_axi_awburst,
    output wire                       m0_axi_awlock,
    output wire [                3:0] m0_axi_awcache,
    output wire [                2:0] m0_axi_awprot,
    output wire                       m0_axi_wvalid,
    input  wire                       m0_axi_wready,
    output wire [`DBF_AXI_DATA_W-1:0] m0_axi_wdata,
    output wire [`DBF_AXI_STRB_W-1:0] m0_axi_wstrb,
    output wire                       m0_axi_wlast,
    input  wire                       m0_axi_bvalid,
    output wire                       m0_axi_bready,
    input  wire [  `DBF_AXI_ID_W-1:0] m0_axi_bid,
    input  wire [                1:0] m0_axi_bresp,
    output wire                       m0_axi_arvalid,
    input  wire                       m0_axi_arready,
    output wire [  `DBF_AXI_ID_W-1:0] m0_axi_arid,
    output wire [    `DBF_ADDR_W-1:0] m0_axi_araddr,
    output wire [ `DBF_AXI_LEN_W-1:0] m0_axi_arlen,
    output wire [                2:0] m0_axi_arsize,
    output wire [                1:0] m0_axi_arburst,
    output wire                       m0_axi_arlock,
    output wire [                3:0] m0_axi_arcache,
    output wire [                2:0] m0_axi_arprot,
    input  wire                       m0_axi_rvalid,
    output wire                       m0_axi_rready,
    input  wire [  `DBF_AXI_ID_W-1:0] m0_axi_rid,
    input  wire [`DBF_AXI_DATA_W-1:0] m0_axi_rdata,
    input  wire [                1:0] m0_axi_rresp,
    input  wire                       m0_axi_rlast,

    // memory master 1
    output wire                       m1_axi_awvalid,
    input  wire                       m1_axi_awready,
    output wire [  `DBF_AXI_ID_W-1:0] m1_axi_awid,
    output wire [    `DBF_ADDR_W-1:0] m1_axi_awaddr,
    output wire [ `DBF_AXI_LEN_W-1:0] m1_axi_awlen,
    output wire [                2:0] m1_axi_awsize,
    output wire [                1:0] m1_axi_awburst,
    output wire                       m1_axi_awlock,
    output wire [                3:0] m1_axi_awcache,
    output wire [                2:0] m1_axi_awprot,
    output wire                       m1_axi_wvalid,
    input  wire                       m1_axi_wready,
    output wire [`DBF_AXI_DATA_W-1:0] m1_axi_wdata,
    output wire [`DBF_AXI_STRB_W-1:0] m1_axi_wstrb,
    output wire                       m1_axi_wlast,
    input  wire                       m1_axi_bvalid,
    output wire                       m1_axi_bready,
    input  wire [  `DBF_AXI_ID_W-1:0] m1_axi_bid,
    input  wire [                1:0] m1_axi_bresp,
    output wire                       m1_axi_arvalid,
    input  wire                       m1_axi_arready,
    output wire [  `DBF_AXI_ID_W-1:0] m1_axi_arid,
    output wire [    `DBF_ADDR_W-1:0] m1_axi_araddr,
    output wire [ `DBF_AXI_LEN_W-1:0] m1_axi_arlen,
    output wire [                2:0] m1_axi_arsize,
    output wire [                1:0] m1_axi_arburst,
    output wire                       m1_axi_arlock,
    output wire [                3:0] m1_axi_arcache,
    output wire [                2:0] m1_axi_arprot,
    input  wire                       m1_axi_rvalid,
    output wire                       m1_axi_rready,
    input  wire [  `DBF_AXI_ID_W-1:0] m1_axi_rid,
    input  wire [`DBF_AXI_DATA_W-1:0] m1_axi_rdata,
    input  wire [                1:0] m1_axi_rresp,
    input  wire                       m1_axi_rlast,

    // exchange ring
    input  wire                       s_xch_tvalid,
    output wire                       s_xch_tready,
    input  wire [`DBF_XCH_DATA_W-1:0] s_xch_tdata,
    input  wire                       s_xch_tlast,
    input  wire [  `DBF_XCH_ID_W-1:0] s_xch_tid,
    input  wire [  `DBF_XCH_ID_W-1:0] s_xch_tdest,
    input  wire [`DBF_XCH_USER_W-1:0] s_xch_tuser,
    output wire                       m_xch_tvalid,
    input  wire                       m_xch_tready,
    output wire [`DBF_XCH_DATA_W-1:0] m_xch_tdata,
    output wire                       m_xch_tlast,
    output wire [  `DBF_XCH_ID_W-1:0] m_xch_tid,
    output wire [  `DBF_XCH_ID_W-1:0] m_xch_tdest,
    output wire [`DBF_XCH_USER_W-1:0] m_xch_tuser,

    // interrupt, quiescence and power switch
    output wire irq,
    input  wire qreqn,
    output wire qacceptn,
    output wire qdeny,
    output wire qactive,
    output wire pwr_iso_req,
    output wire pwr_ret_req,
    output wire pwr_down_req,
    input  wire pwr_down_ack
);

  localparam LOG_L = $clog2(LANES);
  localparam ROW_W = $clog2(BANK_DEPTH);
  localparam DATA_W = 32 * LANES;
  localparam NUM_UNITS = `DBF_NUM_UNITS;
  localparam CLIENTS = `DBF_SPM_CLIENTS;
  localparam LOOKUPS = 5;
  localparam MOD_W = `DBF_MOD_INDEX_W;
  localparam integer FIRST_GATED_UNIT = {{(32 - `DBF_UNIT_W) {1'b0}}, `DBF_UNIT_NTT};

  // units built in this release
  localparam [NUM_UNITS-1:0] UNITS_PRESENT =
      (1 << `DBF_UNIT_CP) |
      (1 << `DBF_UNIT_MEM) |
      (1 << `DBF_UNIT_NTT) |
      (1 << `DBF_UNIT_EWU) |
      (1 << `DBF_UNIT_MSA) |
      (1 << `DBF_UNIT_AUT) |
      (1 << `DBF_UNIT_KXU) |
      (1 << `DBF_UNIT_P2U) |
      (1 << `DBF_UNIT_XCH);

  // resets
  wire rst_sync;
  wire compute_rst;
  wire retained_rst;

  dbf_reset_sync u_reset_sync (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_sync)
  );

  // port handshakes held off while the cluster reset is asserted, because the
  // synchronizer asserts at once but the flops behind it clear one edge later
  wire pmr_s_axil_awready;
  wire pmr_s_axil_wready;
  wire pmr_s_axil_bvalid;
  wire pmr_s_axil_arready;
  wire pmr_s_axil_rvalid;
  wire shim0_awvalid;
  wire shim0_wvalid;
  wire shim0_arvalid;
  wire shim0_bready;
  wire shim0_rready;
  wire shim1_awvalid;
  wire shim1_wvalid;
  wire shim1_arvalid;
  wire shim1_bready;
  wire shim1_rready;
  wire fwd_s_xch_tready;
  wire fwd_m_xch_tvalid;

  assign s_axil_awready = pmr_s_axil_awready && !rst_sync;
  assign s_axil_wready  = pmr_s_axil_wready && !rst_sync;
  assign s_axil_bvalid  = pmr_s_axil_bvalid && !rst_sync;
  assign s_axil_arready = pmr_s_axil_arready && !rst_sync;
  assign s_axil_rvalid  = pmr_s_axil_rvalid && !rst_sync;
  assign m0_axi_awvalid = shim0_awvalid && !rst_sync;
  assign m0_axi_wvalid  = shim0_wvalid && !rst_sync;
  assign m0_axi_arvalid = shim0_arvalid && !rst_sync;
  assign m0_axi_bready  = shim0_bready && !rst_sync;
  assign m0_axi_rready  = shim0_rready && !rst_sync;
  assign m1_axi_awvalid = shim1_awvalid && !rst_sync;
  assign m1_axi_wvalid  = shim1_wvalid && !rst_sync;
  assign m1_axi_arvalid = shim1_arvalid && !rst_sync;
  assign m1_axi_bready  = shim1_bready && !rst_sync;
  assign m1_axi_rready  = shim1_rready && !rst_sync;
  assign s_xch_tready   = fwd_s_xch_tready && !rst_sync;
  assign m_xch_tvalid   = fwd_m_xch_tvalid && !rst_sync;

  // register file to command processor
  wire                                        cfg_fetch_enable;
  wire [      `DBF_NUM_RINGS*`DBF_ADDR_W-1:0] cfg_ring_base;
  wire [                `DBF_NUM_RINGS*5-1:0] cfg_ring_size;
  wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] cfg_ring_tail;
  wire [                  `DBF_NUM_RINGS-1:0] cfg_ring_enable;
  wire [                  `DBF_NUM_RINGS-1:0] cfg_ring_size_write;
  wire [                  `DBF_NUM_RINGS-1:0] ring_resume_valid;
  wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] ring_resume_index;
  wire [                     `DBF_ADDR_W-1:0] cfg_cpl_base;
  wire [                                 4:0] cfg_cpl_size;
  wire [               `DBF_RING_INDEX_W-1:0] cfg_cpl_head;
  wire                                        cfg_cpl_size_write;
  wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] ring_head;
  wire [                  `DBF_NUM_RINGS-1:0] ring_halted;
  wire [    `DBF_NUM_RINGS*`DBF_STATUS_W-1:0] ring_fail_status;
  wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] ring_fail_index;
  wire [                  `DBF_NUM_RINGS-1:0] ring_in_window;
  wire [               `DBF_RING_INDEX_W-1:0] cpl_tail;
  wire                                        evt_cpl_written;
  wire                                        evt_ring_halt;
  wire                                        evt_cpl_error;
  wire [                                 1:0] evt_cpl_error_resp;
  wire [                     `DBF_ADDR_W-1:0] evt_cpl_error_addr;
  wire                                        cp_idle;
  wire [                                 6:0] window_count;
  wire [                       NUM_UNITS-1:0] unit_lookahead;
  wire [                       NUM_UNITS-1:0] unit_busy;
  wire [                       NUM_UNITS-1:0] unit_clock_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // the command processor and memory unit run on the compute clock
  wire [                       NUM_UNITS-1:0] unit_clock_enable;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                        cluster_clock_enable;
  wire                                        sleep_enable;
  wire [                                 1:0] shim_clear;
  wire [                                 1:0] shim_idle;
  wire                                        xch_pending;
  wire [                                31:0] cfg_xch_timeout;

  dbf_pmr #(
      .LANES        (LANES),
      .BANK_DEPTH   (BANK_DEPTH),
      .NUM_MODULI   (NUM_MODULI),
      .WINDOW_DEPTH (WINDOW_DEPTH),
      .UNITS_PRESENT(UNITS_PRESENT)
  ) u_pmr (
      .clk                 (clk),
      .rst                 (rst_sync),
      .cluster_id          (cluster_id),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (pmr_s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (pmr_s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (pmr_s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (pmr_s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_rvalid       (pmr_s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .irq                 (irq),
      .qreqn               (qreqn),
      .qacceptn            (qacceptn),
      .qdeny               (qdeny),
      .qactive             (qactive),
      .pwr_iso_req         (pwr_iso_req),
      .pwr_ret_req         (pwr_ret_req),
      .pwr_down_req        (pwr_down_req),
      .pwr_down_ack        (pwr_down_ack),
      .cfg_fetch_enable    (cfg_fetch_enable),
      .cfg_ring_base       (cfg_ring_base),
      .cfg_ring_size       (cfg_ring_size),
      .cfg_ring_tail       (cfg_ring_tail),
      .cfg_ring_enable     (cfg_ring_enable),
      .cfg_ring_size_write (cfg_ring_size_write),
      .ring_resume_valid   (ring_resume_valid),
      .ring_resume_index   (ring_resume_index),
      .cfg_cpl_base        (cfg_cpl_base),
      .cfg_cpl_size        (cfg_cpl_size),
      .cfg_cpl_head        (cfg_cpl_head),
      .cfg_cpl_size_write  (cfg_cpl_size_write),
      .ring_head           (ring_head),
      .ring_halted         (ring_halted),
      .ring_fail_status    (ring_fail_status),
      .ring_fail_index     (ring_fail_index),
      .ring_in_window      (ring_in_window),
      .cpl_tail            (cpl_tail),
      .evt_cpl_written     (evt_cpl_written),
      .evt_ring_halt       (evt_ring_halt),
      .evt_cpl_error       (evt_cpl_error),
      .evt_cpl_error_resp  (evt_cpl_error_resp),
      .evt_cpl_error_addr  (evt_cpl_error_addr),
      .cp_idle             (cp_idle),
      .window_count        (window_count),
      .unit_lookahead      (unit_lookahead),
      .unit_busy           (unit_busy),
      .unit_clock_ready    (unit_clock_ready),
      .unit_clock_enable   (unit_clock_enable),
      .cluster_clock_enable(cluster_clock_enable),
      .sleep_enable        (sleep_enable),
      .compute_rst         (compute_rst),
      .retained_rst        (retained_rst),
      .shim_clear          (shim_clear),
      .axi_idle            (shim_idle),
      .xch_pending         (xch_pending),
      .cfg_xch_timeout     (cfg_xch_timeout)
  );

  // clock gates
  wire clk_compute;
  wire [NUM_UNITS-1:FIRST_GATED_UNIT] unit_clk;

  dbf_clock_gate u_cluster_gate (
      .clk_in     (clk),
      .enable     (cluster_clock_enable),
      .test_enable(1'b0),
      .clk_out    (clk_compute)
  );

  genvar u;
  generate
    for (u = FIRST_GATED_UNIT; u < NUM_UNITS; u = u + 1) begin : g_unit_gate
      dbf_clock_gate u_gate (
          .clk_in     (clk_compute),
          .enable     (unit_clock_enable[u]),
          .test_enable(1'b0),
          .clk_out    (unit_clk[u])
      );
    end
  endgenerate

  wire                               clk_ntt = unit_clk[`DBF_UNIT_NTT];
  wire                               clk_ewu = unit_clk[`DBF_UNIT_EWU];
  wire                               clk_msa = unit_clk[`DBF_UNIT_MSA];
  wire                               clk_kxu = unit_clk[`DBF_UNIT_KXU];
  wire                               clk_aut = unit_clk[`DBF_UNIT_AUT];
  wire                               clk_p2u = unit_clk[`DBF_UNIT_P2U];
  wire                               clk_xch = unit_clk[`DBF_UNIT_XCH];

  // issue and done buses, by unit number
  /* verilator lint_off UNUSEDSIGNAL */
  // slot 0 is the command processor itself, and only chained units read the chain flags
  wire [              NUM_UNITS-1:0] issue_valid;
  wire [ NUM_UNITS*`DBF_INSTR_W-1:0] issue_instr;
  wire [  NUM_UNITS*`DBF_SLOT_W-1:0] issue_slot;
  wire [              NUM_UNITS-1:0] issue_chain_in;
  wire [              NUM_UNITS-1:0] issue_chain_out;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [              NUM_UNITS-1:0] issue_ready;
  wire [              NUM_UNITS-1:0] done_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // slot 0 is the command processor itself
  wire [              NUM_UNITS-1:0] done_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  NUM_UNITS*`DBF_SLOT_W-1:0] done_slot;
  wire [NUM_UNITS*`DBF_STATUS_W-1:0] done_status;

  wire                               chain_route_valid;
  wire [            `DBF_UNIT_W-1:0] chain_route_producer;
  wire [            `DBF_UNIT_W-1:0] chain_route_consumer;
  wire [              NUM_UNITS-1:0] chain_out_room;
  wire [              NUM_UNITS-1:0] chain_in_room;

  // units absent from this build never take an instruction
  generate
    for (u = 0; u < NUM_UNITS; u = u + 1) begin : g_absent
      if (!UNITS_PRESENT[u] || u == `DBF_UNIT_CP) begin : g_tie
        assign issue_ready[u] = 1'b0;
        assign done_valid[u] = 1'b0;
        assign done_slot[u*`DBF_SLOT_W+:`DBF_SLOT_W] = {`DBF_SLOT_W{1'b0}};
        assign done_status[u*`DBF_STATUS_W+:`DBF_STATUS_W] = `DBF_ST_OK;
      end
    end
  endgenerate

  // command processor to memory unit
  wire                       fetch_req_valid;
  wire                       fetch_req_ready;
  wire [    `DBF_ADDR_W-1:0] fetch_req_addr;
  wire [                3:0] fetch_req_beats;
  wire                       fetch_rsp_valid;
  wire                       fetch_rsp_ready;
  wire [`DBF_AXI_DATA_W-1:0] fetch_rsp_data;
  wire                       fetch_rsp_last;
  wire [                1:0] fetch_rsp_resp;
  wire                       cpl_req_valid;
  wire                       cpl_req_ready;
  wire [    `DBF_ADDR_W-1:0] cpl_req_addr;
  wire [     `DBF_CPL_W-1:0] cpl_req_data;
  wire                       cpl_rsp_valid;
  wire [                1:0] cpl_rsp_resp;

  // modulus table
  wire [     NUM_MODULI-1:0] mod_loaded;
  wire [   5*NUM_MODULI-1:0] mod_valuation;

  dbf_cp #(
      .WINDOW_DEPTH (WINDOW_DEPTH),
      .LANES        (LANES),
      .BANK_DEPTH   (BANK_DEPTH),
      .NUM_MODULI   (NUM_MODULI),
      .ARRAY_ROWS   (ARRAY_ROWS),
      .ROWREG_DEPTH (ROWREG_DEPTH),
      .UNITS_PRESENT(UNITS_PRESENT)
  ) u_cp (
      .clk                 (clk_compute),
      .rst                 (compute_rst),
      .retained_rst        (retained_rst),
      .cfg_fetch_enable    (cfg_fetch_enable),
      .cfg_ring_base       (cfg_ring_base),
      .cfg_ring_size       (cfg_ring_size),
      .cfg_ring_tail       (cfg_ring_tail),
      .cfg_ring_enable     (cfg_ring_enable),
      .cfg_ring_size_write (cfg_ring_size_write),
      .ring_resume_valid   (ring_resume_valid),
      .ring_resume_index   (ring_resume_index),
      .cfg_cpl_base        (cfg_cpl_base),
      .cfg_cpl_size        (cfg_cpl_size),
      .cfg_cpl_head        (cfg_cpl_head),
      .cfg_cpl_size_write  (cfg_cpl_size_write),
      .ring_head           (ring_head),
      .ring_halted         (ring_halted),
      .ring_fail_status    (ring_fail_status),
      .ring_fail_index     (ring_fail_index),
      .ring_in_window      (ring_in_window),
      .cpl_tail            (cpl_tail),
      .evt_cpl_written     (evt_cpl_written),
      .evt_ring_halt       (evt_ring_halt),
      .evt_cpl_error       (evt_cpl_error),
      .evt_cpl_error_resp  (evt_cpl_error_resp),
      .evt_cpl_error_addr  (evt_cpl_error_addr),
      .cp_idle             (cp_idle),
      .window_count        (window_count),
      .unit_lookahead      (unit_lookahead),
      .unit_busy           (unit_busy),
      .unit_clock_ready    (unit_clock_ready),
      .m_fetch_req_valid   (fetch_req_valid),
      .m_fetch_req_ready   (fetch_req_ready),
      .m_fetch_req_addr    (fetch_req_addr),
      .m_fetch_req_beats   (fetch_req_beats),
      .s_fetch_rsp_valid   (fetch_rsp_valid),
      .s_fetch_rsp_ready   (fetch_rsp_ready),
      .s_fetch_rsp_data    (fetch_rsp_data),
      .s_fetch_rsp_last    (fetch_rsp_last),
      .s_fetch_rsp_resp    (fetch_rsp_resp),
      .m_cpl_req_valid     (cpl_req_valid),
      .m_cpl_req_ready     (cpl_req_ready),
      .m_cpl_req_addr      (cpl_req_addr),
      .m_cpl_req_data      (cpl_req_data),
      .s_cpl_rsp_valid     (cpl_rsp_valid),
      .s_cpl_rsp_resp      (cpl_rsp_resp),
      .m_issue_valid       (issue_valid),
      .m_issue_ready       (issue_ready),
      .m_issue_instr       (issue_instr),
      .m_issue_slot        (issue_slot),
      .m_issue_chain_in    (issue_chain_in),
      .m_issue_chain_out   (issue_chain_out),
      .s_done_valid        (done_valid),
      .s_done_ready        (done_ready),
      .s_done_slot         (done_slot),
      .s_done_status       (done_status),
      .chain_route_valid   (chain_route_valid),
      .chain_route_producer(chain_route_producer),
      .chain_route_consumer(chain_route_consumer),
      .chain_out_room      (chain_out_room),
      .chain_in_room       (chain_in_room),
      .mod_loaded          (mod_loaded),
      .mod_valuation       (mod_valuation)
  );

  // scratchpad client buses, by client rank
  wire [       CLIENTS-1:0] rd_req_valid;
  wire [       CLIENTS-1:0] rd_req_ready;
  wire [ CLIENTS*ROW_W-1:0] rd_req_row;
  wire [       CLIENTS-1:0] rd_req_mode;
  wire [ CLIENTS*LOG_L-1:0] rd_req_k;
  wire [ CLIENTS*LOG_L-1:0] rd_req_c;
  wire [       CLIENTS-1:0] rd_req_boost;
  wire [       CLIENTS-1:0] rd_rsp_valid;
  wire [CLIENTS*DATA_W-1:0] rd_rsp_data;
  wire [       CLIENTS-1:0] wr_req_valid;
  wire [       CLIENTS-1:0] wr_req_ready;
  wire [ CLIENTS*ROW_W-1:0] wr_req_row;
  wire [       CLIENTS-1:0] wr_req_mode;
  wire [ CLIENTS*LOG_L-1:0] wr_req_k;
  wire [ CLIENTS*LOG_L-1:0] wr_req_c;
  wire [ CLIENTS*LANES-1:0] wr_req_mask;
  wire [CLIENTS*DATA_W-1:0] wr_req_data;
  wire [       CLIENTS-1:0] wake;
  reg  [       CLIENTS-1:0] wake_ahead;

  // A unit raises its own wake a cycle or two after it takes an instruction,
  // which can be after its first request. The banks therefore also wake while
  // the unit has an instruction waiting in the window, at least three cycles
  // before issue.
  always @(*) begin
    wake_ahead = {CLIENTS{1'b0}};
    wake_ahead[`DBF_CLIENT_NTT] = unit_lookahead[`DBF_UNIT_NTT];
    wake_ahead[`DBF_CLIENT_MSA] = unit_lookahead[`DBF_UNIT_MSA];
    wake_ahead[`DBF_CLIENT_EWU] = unit_lookahead[`DBF_UNIT_EWU];
    wake_ahead[`DBF_CLIENT_AUT] = unit_lookahead[`DBF_UNIT_AUT];
    wake_ahead[`DBF_CLIENT_P2U] = unit_lookahead[`DBF_UNIT_P2U];
    wake_ahead[`DBF_CLIENT_XCH] = unit_lookahead[`DBF_UNIT_XCH];
    wake_ahead[`DBF_CLIENT_KXU] = unit_lookahead[`DBF_UNIT_KXU];
    wake_ahead[`DBF_CLIENT_MEM] = unit_lookahead[`DBF_UNIT_MEM];
  end

  dbf_spm #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_spm (
      .clk           (clk_compute),
      .rst           (compute_rst),
      .sleep_enable  (sleep_enable),
      .s_rd_req_valid(rd_req_valid),
      .s_rd_req_ready(rd_req_ready),
      .s_rd_req_row  (rd_req_row),
      .s_rd_req_mode (rd_req_mode),
      .s_rd_req_k    (rd_req_k),
      .s_rd_req_c    (rd_req_c),
      .s_rd_req_boost(rd_req_boost),
      .m_rd_rsp_valid(rd_rsp_valid),
      .m_rd_rsp_data (rd_rsp_data),
      .s_wr_req_valid(wr_req_valid),
      .s_wr_req_ready(wr_req_ready),
      .s_wr_req_row  (wr_req_row),
      .s_wr_req_mode (wr_req_mode),
      .s_wr_req_k    (wr_req_k),
      .s_wr_req_c    (wr_req_c),
      .s_wr_req_mask (wr_req_mask),
      .s_wr_req_data (wr_req_data),
      .s_wake        (wake | wake_ahead),
      .bank_asleep   ()
  );

  // modulus table
  wire                           mod_valid;
  wire                           mod_ready;
  wire [              MOD_W-1:0] mod_index;
  wire [        `DBF_WORD_W-1:0] mod_q;
  wire [        `DBF_WORD_W-1:0] mod_root;
  wire [        `DBF_WORD_W-1:0] mod_root_inv;
  wire                           mod_done;
  wire [      `DBF_STATUS_W-1:0] mod_status;
  wire                           ntt_mod_valid;
  wire                           ntt_mod_ready;
  wire [              MOD_W-1:0] ntt_mod_index;
  wire [        `DBF_WORD_W-1:0] ntt_mod_q;
  wire [        `DBF_WORD_W-1:0] ntt_mod_q_inv_neg;
  wire [        `DBF_WORD_W-1:0] ntt_mod_r2;
  wire [        `DBF_WORD_W-1:0] ntt_mod_root;
  wire [        `DBF_WORD_W-1:0] ntt_mod_root_inv;
  wire [                    4:0] ntt_mod_valuation;
  wire [      LOOKUPS*MOD_W-1:0] lookup_index;
  wire [LOOKUPS*`DBF_WORD_W-1:0] lookup_q;
  // the element-wise unit on port 0 takes the Barrett constant and no
  // Montgomery constants, and the other ports the reverse
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOOKUPS*`DBF_WORD_W-1:0] lookup_q_inv_neg;
  wire [LOOKUPS*`DBF_WORD_W-1:0] lookup_r2;
  wire [LOOKUPS*`DBF_WORD_W-1:0] lookup_mu;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [            LOOKUPS-1:0] lookup_loaded;

  // The NTT's ready counts only while its gate is open, so an entry pushed to
  // a gated NTT waits instead of being lost. The register file keeps the NTT
  // gate open while the memory unit runs a MODLOAD.
  dbf_tcu #(
      .NUM_MODULI (NUM_MODULI),
      .NUM_LOOKUPS(LOOKUPS)
  ) u_tcu (
      .clk                (clk_compute),
      .rst                (compute_rst),
      .retained_rst       (retained_rst),
      .s_mod_valid        (mod_valid),
      .s_mod_ready        (mod_ready),
      .s_mod_index        (mod_index),
      .s_mod_q            (mod_q),
      .s_mod_root         (mod_root),
      .s_mod_root_inv     (mod_root_inv),
      .m_mod_done         (mod_done),
      .m_mod_status       (mod_status),
      .m_ntt_mod_valid    (ntt_mod_valid),
      .m_ntt_mod_ready    (ntt_mod_ready && unit_clock_ready[`DBF_UNIT_NTT]),
      .m_ntt_mod_index    (ntt_mod_index),
      .m_ntt_mod_q        (ntt_mod_q),
      .m_ntt_mod_q_inv_neg(ntt_mod_q_inv_neg),
      .m_ntt_mod_r2       (ntt_mod_r2),
      .m_ntt_mod_root     (ntt_mod_root),
      .m_ntt_mod_root_inv (ntt_mod_root_inv),
      .m_ntt_mod_valuation(ntt_mod_valuation),
      .mod_loaded         (mod_loaded),
      .mod_valuation      (mod_valuation),
      .lookup_index       (lookup_index),
      .lookup_q           (lookup_q),
      .lookup_q_inv_neg   (lookup_q_inv_neg),
      .lookup_r2          (lookup_r2),
      .lookup_mu          (lookup_mu),
      .lookup_loaded      (lookup_loaded)
  );

  // memory unit and its port shims
  wire                       mem0_awvalid;
  wire                       mem0_awready;
  wire [  `DBF_AXI_ID_W-1:0] mem0_awid;
  wire [    `DBF_ADDR_W-1:0] mem0_awaddr;
  wire [ `DBF_AXI_LEN_W-1:0] mem0_awlen;
  wire                       mem0_wvalid;
  wire                       mem0_wready;
  wire [`DBF_AXI_DATA_W-1:0] mem0_wdata;
  wire [`DBF_AXI_STRB_W-1:0] mem0_wstrb;
  wire                       mem0_wlast;
  wire                       mem0_bvalid;
  wire                       mem0_bready;
  wire [  `DBF_AXI_ID_W-1:0] mem0_bid;
  wire [                1:0] mem0_bresp;
  wire                       mem0_arvalid;
  wire                       mem0_arready;
  wire [  `DBF_AXI_ID_W-1:0] mem0_arid;
  wire [    `DBF_ADDR_W-1:0] mem0_araddr;
  wire [ `DBF_AXI_LEN_W-1:0] mem0_arlen;
  wire                       mem0_rvalid;
  wire                       mem0_rready;
  wire [  `DBF_AXI_ID_W-1:0] mem0_rid;
  wire [`DBF_AXI_DATA_W-1:0] mem0_rdata;
  wire [                1:0] mem0_rresp;
  wire                       mem0_rlast;
  wire                       mem1_awvalid;
  wire                       mem1_awready;
  wire [  `DBF_AXI_ID_W-1:0] mem1_awid;
  wire [    `DBF_ADDR_W-1:0] mem1_awaddr;
  wire [ `DBF_AXI_LEN_W-1:0] mem1_awlen;
  wire                       mem1_wvalid;
  wire                       mem1_wready;
  wire [`DBF_AXI_DATA_W-1:0] mem1_wdata;
  wire [`DBF_AXI_STRB_W-1:0] mem1_wstrb;
  wire                       mem1_wlast;
  wire                       mem1_bvalid;
  wire                       mem1_bready;
  wire [  `DBF_AXI_ID_W-1:0] mem1_bid;
  wire [                1:0] mem1_bresp;
  wire                       mem1_arvalid;
  wire                       mem1_arready;
  wire [  `DBF_AXI_ID_W-1:0] mem1_arid;
  wire [    `DBF_ADDR_W-1:0] mem1_araddr;
  wire [ `DBF_AXI_LEN_W-1:0] mem1_arlen;
  wire                       mem1_rvalid;
  wire                       mem1_rready;
  wire [  `DBF_AXI_ID_W-1:0] mem1_rid;
  wire [`DBF_AXI_DATA_W-1:0] mem1_rdata;
  wire [                1:0] mem1_rresp;
  wire                       mem1_rlast;

  dbf_mem #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_mem (
      .clk              (clk_compute),
      .rst              (compute_rst),
      .s_issue_valid    (issue_valid[`DBF_UNIT_MEM]),
      .s_issue_ready    (issue_ready[`DBF_UNIT_MEM]),
      .s_issue_instr    (issue_instr[`DBF_UNIT_MEM*`DBF_INSTR_W+:`DBF_INSTR_W]),
      .s_issue_slot     (issue_slot[`DBF_UNIT_MEM*`DBF_SLOT_W+:`DBF_SLOT_W]),
      .s_issue_chain_in (issue_chain_in[`DBF_UNIT_MEM]),
      .s_issue_chain_out(issue_chain_out[`DBF_UNIT_MEM]),
      .m_done_valid     (done_valid[`DBF_UNIT_MEM]),
      .m_done_ready     (done_ready[`DBF_UNIT_MEM]),
      .m_done_slot      (done_slot[`DBF_UNIT_MEM*`DBF_SLOT_W+:`DBF_SLOT_W]),
      .m_done_status    (done_status[`DBF_UNIT_MEM*`DBF_STATUS_W+:`DBF_STATUS_W]),
      .m_rd_req_valid   (rd_req_valid[`DBF_CLIENT_MEM]),
      .m_rd_req_ready   (rd_req_ready[`DBF_CLIENT_MEM]),
      .m_rd_req_row     (rd_req_row[`DBF_CLIENT_MEM*ROW_W+:ROW_W]),
      .m_rd_req_mode    (rd_req_mode[`DBF_CLIENT_MEM]),
      .m_rd_req_k       (rd_req_k[`DBF_CLIENT_MEM*LOG_L+:LOG_L]),
      .m_rd_req_c       (rd_req_c[`DBF_CLIENT_MEM*LOG_L+:LOG_L]),
      .m_rd_req_boost   (rd_req_boost[`DBF_CLIENT_MEM]),
      .s_rd_rsp_valid   (rd_rsp_valid[`DBF_CLIENT_MEM]),
      .s_rd_rsp_data    (rd_rsp_data[`DBF_CLIENT_MEM*DATA_W+:DATA_W]),
      .m_wr_req_valid   (wr_req_valid[`DBF_CLIENT_MEM]),
      .m_wr_req_ready   (wr_req_ready[`DBF_CLIENT_MEM]),
      .m_wr_req_row     (wr_req_row[`DBF_CLIENT_MEM*ROW_W+:ROW_W]),
      .m_wr_req_mode    (wr_req_mode[`DBF_CLIENT_MEM]),
      .m_wr_req_k       (wr_req_k[`DBF_CLIENT_MEM*LOG_L+:LOG_L]),
      .m_wr_req_c       (wr_req_c[`DBF_CLIENT_MEM*LOG_L+:LOG_L]),
      .m_wr_req_mask    (wr_req_mask[`DBF_CLIENT_MEM*LANES+:LANES]),
      .m_wr_req_data    (wr_req_data[`DBF_CLIENT_MEM*DATA_W+:DATA_W]),
      .m_wake           (wake[`DBF_CLIENT_MEM]),
      .s_fetch_req_valid(fetch_req_valid),
      .s_fetch_req_ready(fetch_req_ready),
      .s_fetch_req_addr (fetch_req_addr),
      .s_fetch_req_beats(fetch_req_beats),
      .m_fetch_rsp_valid(fetch_rsp_valid),
      .m_fetch_rsp_ready(fetch_rsp_ready),
      .m_fetch_rsp_data (fetch_rsp_data),
      .m_fetch_rsp_last (fetch_rsp_last),
      .m_fetch_rsp_resp (fetch_rsp_resp),
      .s_cpl_req_valid  (cpl_req_valid),
      .s_cpl_req_ready  (cpl_req_ready),
      .s_cpl_req_addr   (cpl_req_addr),
      .s_cpl_req_data   (cpl_req_data),
      .m_cpl_rsp_valid  (cpl_rsp_valid),
      .m_cpl_rsp_resp   (cpl_rsp_resp),
      .m_mod_valid      (mod_valid),
      .m_mod_ready      (mod_ready),
      .m_mod_index      (mod_index),
      .m_mod_q          (mod_q),
      .m_mod_root       (mod_root),
      .m_mod_root_inv   (mod_root_inv),
      .s_mod_done       (mod_done),
      .s_mod_status     (mod_status),
      .m0_axi_awvalid   (mem0_awvalid),
      .m0_axi_awready   (mem0_awready),
      .m0_axi_awid      (mem0_awid),
      .m0_axi_awaddr    (mem0_awaddr),
      .m0_axi_awlen     (mem0_awlen),
      .m0_axi_wvalid    (mem0_wvalid),
      .m0_axi_wready    (mem0_wready),
      .m0_axi_wdata     (mem0_wdata),
      .m0_axi_wstrb     (mem0_wstrb),
      .m0_axi_wlast     (mem0_wlast),
      .m0_axi_bvalid    (mem0_bvalid),
      .m0_axi_bready    (mem0_bready),
      .m0_axi_bid       (mem0_bid),
      .m0_axi_bresp     (mem0_bresp),
      .m0_axi_arvalid   (mem0_arvalid),
      .m0_axi_arready   (mem0_arready),
      .m0_axi_arid      (mem0_arid),
      .m0_axi_araddr    (mem0_araddr),
      .m0_axi_arlen     (mem0_arlen),
      .m0_axi_rvalid    (mem0_rvalid),
      .m0_axi_rready    (mem0_rready),
      .m0_axi_rid       (mem0_rid),
      .m0_axi_rdata     (mem0_rdata),
      .m0_axi_rresp     (mem0_rresp),
      .m0_axi_rlast     (mem0_rlast),
      .m1_axi_awvalid   (mem1_awvalid),
      .m1_axi_awready   (mem1_awready),
      .m1_axi_awid      (mem1_awid),
      .m1_axi_awaddr    (mem1_awaddr),
      .m1_axi_awlen     (mem1_awlen),
      .m1_axi_wvalid    (mem1_wvalid),
      .m1_axi_wready    (mem1_wready),
      .m1_axi_wdata     (mem1_wdata),
      .m1_axi_wstrb     (mem1_wstrb),
      .m1_axi_wlast     (mem1_wlast),
      .m1_axi_bvalid    (mem1_bvalid),
      .m1_axi_bready    (mem1_bready),
      .m1_axi_bid       (mem1_bid),
      .m1_axi_bresp     (mem1_bresp),
      .m1_axi_arvalid   (mem1_arvalid),
      .m1_axi_arready   (mem1_arready),
      .m1_axi_arid      (mem1_arid),
      .m1_axi_araddr    (mem1_araddr),
      .m1_axi_arlen     (mem1_arlen),
      .m1_axi_rvalid    (mem1_rvalid),
      .m1_axi_rready    (mem1_rready),
      .m1_axi_rid       (mem1_rid),
      .m1_axi_rdata     (mem1_rdata),
      .m1_axi_rresp     (mem1_rresp),
      .m1_axi_rlast     (mem1_rlast)
  );

  dbf_mem_shim u_shim0 (
      .clk          (clk),
      .rst          (rst_sync),
      .compute_rst  (compute_rst),
      .s_axi_awvalid(mem0_awvalid),
      .s_axi_awready(mem0_awready),
      .s_axi_awid   (mem0_awid),
      .s_axi_awaddr (mem0_awaddr),
      .s_axi_awlen  (mem0_awlen),
      .s_axi_wvalid (mem0_wvalid),
      .s_axi_wready (mem0_wready),
      .s_axi_wdata  (mem0_wdata),
      .s_axi_wstrb  (mem0_wstrb),
      .s_axi_wlast  (mem0_wlast),
      .s_axi_bvalid (mem0_bvalid),
      .s_axi_bready (mem0_bready),
      .s_axi_bid    (mem0_bid),
      .s_axi_bresp  (mem0_bresp),
      .s_axi_arvalid(mem0_arvalid),
      .s_axi_arready(mem0_arready),
      .s_axi_arid   (mem0_arid),
      .s_axi_araddr (mem0_araddr),
      .s_axi_arlen  (mem0_arlen),
      .s_axi_rvalid (mem0_rvalid),
      .s_axi_rready (mem0_rready),
      .s_axi_rid    (mem0_rid),
      .s_axi_rdata  (mem0_rdata),
      .s_axi_rresp  (mem0_rresp),
      .s_axi_rlast  (mem0_rlast),
      .m_axi_awvalid(shim0_awvalid),
      .m_axi_awready(m0_axi_awready),
      .m_axi_awid   (m0_axi_awid),
      .m_axi_awaddr (m0_axi_awaddr),
      .m_axi_awlen  (m0_axi_awlen),
      .m_axi_wvalid (shim0_wvalid),
      .m_axi_wready (m0_axi_wready),
      .m_axi_wdata  (m0_axi_wdata),
      .m_axi_wstrb  (m0_axi_wstrb),
      .m_axi_wlast  (m0_axi_wlast),
      .m_axi_bvalid (m0_axi_bvalid),
      .m_axi_bready (shim0_bready),
      .m_axi_bid    (m0_axi_bid),
      .m_axi_bresp  (m0_axi_bresp),
      .m_axi_arvalid(shim0_arvalid),
      .m_axi_arready(m0_axi_arready),
      .m_axi_arid   (m0_axi_arid),
      .m_axi_araddr (m0_axi_araddr),
      .m_axi_arlen  (m0_axi_arlen),
      .m_axi_rvalid (m0_axi_rvalid),
      .m_axi_rready (shim0_rready),
      .m_axi_rid    (m0_axi_rid),
      .m_axi_rdata  (m0_axi_rdata),
      .m_axi_rresp  (m0_axi_rresp),
      .m_axi_rlast  (m0_axi_rlast),
      .clear        (shim_clear[0]),
      .idle         (shim_idle[0])
  );

  dbf_mem_shim u_shim1 (
      .clk          (clk),
      .rst          (rst_sync),
      .compute_rst  (compute_rst),
      .s_axi_awvalid(mem1_awvalid),
      .s_axi_awready(mem1_awready),
      .s_axi_awid   (mem1_awid),
      .s_axi_awaddr (mem1_awaddr),
      .s_axi_awlen  (mem1_awlen),
      .s_axi_wvalid (mem1_wvalid),
      .s_axi_wready (mem1_wready),
      .s_axi_wdata  (mem1_wdata),
      .s_axi_wstrb  (mem1_wstrb),
      .s_axi_wlast  (mem1_wlast),
      .s_axi_bvalid (mem1_bvalid),
      .s_axi_bready (mem1_bready),
      .s_axi_bid    (mem1_bid),
      .s_axi_bresp  (mem1_bresp),
      .s_axi_arvalid(mem1_arvalid),
      .s_axi_arready(mem1_arready),
      .s_axi_arid   (mem1_arid),
      .s_axi_araddr (mem1_araddr),
      .s_axi_arlen  (mem1_arlen),
      .s_axi_rvalid (mem1_rvalid),
      .s_axi_rready (mem1_rready),
      .s_axi_rid    (mem1_rid),
      .s_axi_rdata  (mem1_rdata),
      .s_axi_rresp  (mem1_rresp),
      .s_axi_rlast  (mem1_rlast),
      .m_axi_awvalid(shim1_awvalid),
      .m_axi_awready(m1_axi_awready),
      .m_axi_awid   (m1_axi_awid),
      .m_axi_awaddr (m1_axi_awaddr),
      .m_axi_awlen  (m1_axi_awlen),
      .m_axi_wvalid (shim1_wvalid),
      .m_axi_wready (m1_axi_wready),
      .m_axi_wdata  (m1_axi_wdata),
      .m_axi_wstrb  (m1_axi_wstrb),
      .m_axi_wlast  (m1_axi_wlast),
      .m_axi_bvalid (m1_axi_bvalid),
      .m_axi_bready (shim1_bready),
      .m_axi_bid    (m1_axi_bid),
      .m_axi_bresp  (m1_axi_bresp),
      .m_axi_arvalid(shim1_arvalid),
      .m_axi_arready(m1_axi_arready),
      .m_axi_arid   (m1_axi_arid),
      .m_axi_araddr (m1_axi_araddr),
      .m_axi_arlen  (m1_axi_arlen),
      .m_axi_rvalid (m1_axi_rvalid),
      .m_axi_rready (shim1_rready),
      .m_axi_rid    (m1_axi_rid),
      .m_axi_rdata  (m1_axi_rdata),
      .m_axi_rresp  (m1_axi_rresp),
      .m_axi_rlast  (m1_axi_rlast),
      .clear        (shim_clear[1]),
      .idle         (shim_idle[1])
  );

  // fixed burst attributes
  assign m0_axi_awsize  = 3'd6;
  assign m0_axi_awburst = 2'b01;
  assign m0_axi_awlock  = 1'b0;
  assign m0_axi_awcache = 4'b0011;
  assign m0_axi_awprot  = 3'b000;
  assign m0_axi_arsize  = 3'd6;
  assign m0_axi_arburst = 2'b01;
  assign m0_axi_arlock  = 1'b0;
  assign m0_axi_arcache = 4'b0011;
  assign m0_axi_arprot  = 3'b000;
  assign m1_axi_awsize  = 3'd6;
  assign m1_axi_awburst = 2'b01;
  assign m1_axi_awlock  = 1'b0;
  assign m1_axi_awcache = 4'b0011;
  assign m1_axi_awprot  = 3'b000;
  assign m1_axi_arsize  = 3'd6;
  assign m1_axi_arburst = 2'b01;
  assign m1_axi_arlock  = 1'b0;
  assign m1_axi_arcache = 4'b0011;
  assign m1_axi_arprot  = 3'b000;

  // chain streams: producers NTT, EWU, KXU, P2U and consumers EWU, NTT, P2U
  wire [         3:0] prod_valid;
  wire [         3:0] prod_ready;
  wire [4*DATA_W-1:0] prod_data;
  wire [         3:0] prod_last;
  wire [         2:0] cons_valid;
  wire [         2:0] cons_ready;
  wire [3*DATA_W-1:0] cons_data;
  wire [         2:0] cons_last;
  /* verilator lint_off UNUSEDSIGNAL */
  // read only by the bound checker, which asserts that it never rises
  wire                route_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  dbf_stream_switch #(
      .LANES(LANES)
  ) u_switch (
      .clk                 (clk_compute),
      .rst                 (compute_rst),
      .chain_route_valid   (chain_route_valid),
      .chain_route_producer(chain_route_producer),
      .chain_route_consumer(chain_route_consumer),
      .chain_out_room      (chain_out_room),
      .chain_in_room       (chain_in_room),
      .s_chain_valid       (prod_valid),
      .s_chain_ready       (prod_ready),
      .s_chain_data        (prod_data),
      .s_chain_last        (prod_last),
      .m_chain_valid       (cons_valid),
      .m_chain_ready       (cons_ready),
      .m_chain_data        (cons_data),
      .m_chain_last        (cons_last),
      .route_overflow      (route_overflow)
  );

  // NTT unit
  dbf_ntt #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH),
      .NUM_MODULI(NUM_MODULI)
  ) u_ntt (
      .clk                (clk_ntt),
      .rst                (compute_rst),
      .retained_rst       (retained_rst),
      .s_issue_valid      (issue_valid[`DBF_UNIT_NTT]),
      .s_issue_ready      (issue_ready[`DBF_UNIT_NTT]),
      .s_issue_instr      (issue_instr[`DBF_UNIT_NTT*`DBF_INSTR_W+:`DBF_INSTR_W]),
      .s_issue_slot       (issue_slot[`DBF_UNIT_NTT*`DBF_SLOT_W+:`DBF_SLOT_W]),
      .s_issue_chain_in   (issue_chain_in[`DBF_UNIT_NTT]),
      .s_issue_chain_out  (issue_chain_out[`DBF_UNIT_NTT]),
      .m_done_valid       (done_valid[`DBF_UNIT_NTT]),
      .m_done_ready       (done_ready[`DBF_UNIT_NTT]),
      .m_done_slot        (done_slot[`DBF_UNIT_NTT*`DBF_SLOT_W+:`DBF_SLOT_W]),
      .m_done_status      (done_status[`DBF_UNIT_NTT*`DBF_STATUS_W+:`DBF_STATUS_W]),
      .m_rd_req_valid     (rd_req_valid[`DBF_CLIENT_NTT]),
      .m_rd_req_ready     (rd_req_ready[`DBF_CLIENT_NTT]),
      .m_rd_req_row       (rd_req_row[`DBF_CLIENT_NTT*ROW_W+:ROW_W]),
      .m_rd_req_mode      (rd_req_mode[`DBF_CLIENT_NTT]),
      .m_rd_req_k         (rd_req_k[`DBF_CLIENT_NTT*LOG_L+:LOG_L]),
      .m_rd_req_c         (rd_req_c[`DBF_CLIENT_NTT*LOG_L+:LOG_L]),
      .m_rd_req_boost     (rd_req_boost[`DBF_CLIENT_NTT]),
      .s_rd_rsp_valid     (rd_rsp_valid[`DBF_CLIENT_NTT]),
      .s_rd_rsp_data      (rd_rsp_data[`DBF_CLIENT_NTT*DATA_W+:DATA_W]),
      .m_wr_req_valid     (wr_req_valid[`DBF_CLIENT_NTT]),
      .m_wr_req_ready     (wr_req_ready[`DBF_CLIENT_NTT]),
      .m_wr_req_row       (wr_req_row[`DBF_CLIENT_NTT*ROW_W+:ROW_W]),
      .m_wr_req_mode      (wr_req_mode[`DBF_CLIENT_NTT]),
      .m_wr_req_k         (wr_req_k[`DBF_CLIENT_NTT*LOG_L+:LOG_L]),
      .m_wr_req_c         (wr_req_c[`DBF_CLIENT_NTT*LOG_L+:LOG_L]),
      .m_wr_req_mask      (wr_req_mask[`DBF_CLIENT_NTT*LANES+:LANES]),
      .m_wr_req_data      (wr_req_data[`DBF_CLIENT_NTT*DATA_W+:DATA_W]),
      .m_wake             (wake[`DBF_CLIENT_NTT]),
      .s_chain_valid      (cons_valid[1]),
      .s_chain_ready      (cons_ready[1]),
      .s_chain_data       (cons_data[1*DATA_W+:DATA_W]),
      .s_chain_last       (cons_last[1]),
      .m_chain_valid      (prod_valid[0]),
      .m_chain_ready      (prod_ready[0]),
      .m_chain_data       (prod_data[0*DATA_W+:DATA_W]),
      .m_chain_last       (prod_last[0]),
      .s_ntt_mod_valid    (ntt_mod_valid),
      .s_ntt_mod_ready    (ntt_mod_ready),
      .s_ntt_mod_index    (ntt_mod_index),
      .s_ntt_mod_q        (ntt_mod_q),
      .s_ntt_mod_q_inv_neg(ntt_mod_q_inv_neg),
      .s_ntt_mod_r2       (ntt_mod_r2),
      .s_ntt_mod_root     (ntt_mod_root),
      .s_ntt_mod_root_inv (ntt_mod_root_inv),
      .s_ntt_mod_valuation(ntt_mod_valuation)
  );

  // element-wise unit
  dbf_ewu #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_ewu (
      .clk              (clk_ewu),
      .rst              (compute_rst),
      .s_issue_valid    (issue_valid[`DBF_UNIT_EWU]),
      .s_issue_ready    (issue_ready[`DBF_UNIT_EWU]),
      .s_issue_instr    (issue_instr[`DBF_UNIT_EWU*`DBF_INSTR_W+:`DBF_INSTR_W]),
      .s_issue_slot     (issue_slot[`DBF_UNIT_EWU*`DBF_SLOT_W+:`DBF_SLOT_W]),
      .s_issue_chain_in (issue_chain_in[`DBF_UNIT_EWU]),
      .s_issue_chain_out(issue_chain_out[`DBF_UNIT_EWU]),
      .m_done_valid     (done_valid[`DBF_UNIT_EWU]),
      .m_done_ready     (done_ready[`DBF_UNIT_EWU]),
      .m_done_slot      (done_slot[`DBF_UNIT_EWU*`DBF_SLOT_W+:`DBF_SLOT_W]),
      .m_done_status    (done_status[`DBF_UNIT_EWU*`DBF_STATUS_W+:`DBF_STATUS_W]),
      .m_rd_req_valid   (rd_req_valid[`DBF_CLIENT_EWU]),
      .m_rd_req_ready   (rd_req_ready[`DBF_CLIENT_EWU]),
      .m_rd_req_row     (rd_req_row[`DBF_CLIENT_EWU*ROW_W+:ROW_W]),
      .m_rd_req_mode    (rd_req_mode[`DBF_CLIENT_EWU]),
      .m_rd_req_k       (rd_req_k[`DBF_CLIENT_EWU*LOG_L+:LOG_L]),
      .m_rd_req_c       (rd_req_c[`DBF_CLIENT_EWU*LOG_L+:LOG_L]),
      .m_rd_req_boost   (rd_req_boost[`DBF_CLIENT_EWU]),
      .s_rd_rsp_valid   (rd_rsp_valid[`DBF_CLIENT_EWU]),
      .s_rd_rsp_data    (rd_rsp_data[`DBF_CLIENT_EWU*DATA_W+:DATA_W]),
      .m_wr_req_valid   (wr_req_valid[`DBF_CLIENT_EWU]),
      .m_wr_req_ready   (wr_req_ready[`DBF_CLIENT_EWU]),
      .m_wr_req_row     (wr_req_row[`DBF_CLIENT_EWU*ROW_W+:ROW_W]),
      .m_wr_req_mode    (wr_req_mode[`DBF_CLIENT_EWU]),
      .m_wr_req_k       (wr_req_k[`DBF_CLIENT_EWU*LOG_L+:LOG_L]),
      .m_wr_req_c       (wr_req_c[`DBF_CLIENT_EWU*LOG_L+:LOG_L]),
      .m_wr_req_mask    (wr_req_mask[`DBF_CLIENT_EWU*LANES+:LANES]),
      .m_wr_req_data    (wr_req_data[`DBF_CLIENT_EWU*DATA_W+:DATA_W]),
      .m_wake           (wake[`DBF_CLIENT_EWU]),
      .s_chain_valid    (cons_valid[0]),
      .s_chain_ready    (cons_ready[0]),
      .s_chain_data     (cons_data[0*DATA_W+:DATA_W]),
      .s_chain_last     (cons_last[0]),
      .m_chain_valid    (prod_valid[1]),
      .m_chain_ready    (prod_ready[1]),
      .m_chain_data     (prod_data[1*DATA_W+:DATA_W]),
      .m_chain_last     (prod_last[1]),
      .lookup_index     (lookup_index[0+:MOD_W]),
      .lookup_q         (lookup_q[0+:`DBF_WORD_W]),
      .lookup_mu        (lookup_mu[0+:`DBF_WORD_W]),
      .lookup_loaded    (lookup_loaded[0])
  );

  // modular systolic array
  dbf_msa #(
      .LANES       (LANES),
      .BANK_DEPTH  (BANK_DEPTH),
      .ARRAY_ROWS  (ARRAY_ROWS),
      .ARRAY_COLS  (ARRAY_COLS),
      .ROWREG_DEPTH(ROWREG_DEPTH)
  ) u_msa (
      .clk              (clk_msa),
      .rst              (compute_rst),
      .s_issue_valid    (issue_valid[`DBF_UNIT_MSA]),
      .s_issue_ready    (issue_ready[`DBF_UNIT_MSA]),
      .s_issue_instr    (issue_instr[`DBF_UNIT_MSA*`DBF_INSTR_W+:`DBF_INSTR_W]),
      .s_issue_slot     (issue_slot[`DBF_UNIT_MSA*`DBF_SLOT_W+:`DBF_SLOT_W]),
      .s_issue_chain_in (issue_chain_in[`DBF_UNIT_MSA]),
      .s_issue_chain_out(issue_chain_out[`DBF_UNIT_MSA]),
      .m_done_valid     (done_valid[`DBF_UNIT_MSA]),
      .m_done_ready     (done_ready[`DBF_UNIT_MSA]),
      .m_done_slot      (done_slot[`DBF_UNIT_MSA*`DBF_SLOT_W+:`DBF_SLOT_W]),
      .m_done_status    (done_status[`DBF_UNIT_MSA*`DBF_STATUS_W+:`DBF_STATUS_W]),
      .m_rd_req_valid   (rd_req_valid[`DBF_CLIENT_MSA]),
      .m_rd_req_ready   (rd_req_ready[`DBF_CLIENT_MSA]),
      .m_rd_req_row     (rd_req_row[`DBF_CLIENT_MSA*ROW_W+:ROW_W]),
      .m_rd_req_mode    (rd_req_mode[`DBF_CLIENT_MSA]),
      .m_rd_req_k       (rd_req_k[`DBF_CLIENT_MSA*LOG_L+:LOG_L]),
      .m_rd_req_c       (rd_req_c[`DBF_CLIENT_MSA*LOG_L+:LOG_L]),
      .m_rd_req_boost   (rd_req_boost[`DBF_CLIENT_MSA]),
      .s_rd_rsp_valid   (rd_rsp_valid[`DBF_CLIENT_MSA]),
      .s_rd_rsp_data    (rd_rsp_data[`DBF_CLIENT_MSA*DATA_W+:DATA_W]),
      .m_wr_req_valid   (wr_req_valid[`DBF_CLIENT_MSA]),
      .m_wr_req_ready   (wr_req_ready[`DBF_CLIENT_MSA]),
      .m_wr_req_row     (wr_req_row[`DBF_CLIENT_MSA*ROW_W+:ROW_W]),
      .m_wr_req_mode    (wr_req_mode[`DBF_CLIENT_MSA]),
      .m_wr_req_k       (wr_req_k[`DBF_CLIENT_MSA*LOG_L+:LOG_L]),
      .m_wr_req_c       (wr_req_c[`DBF_CLIENT_MSA*LOG_L+:LOG_L]),
      .m_wr_req_mask    (wr_req_mask[`DBF_CLIENT_MSA*LANES+:LANES]),
      .m_wr_req_data    (wr_req_data[`DBF_CLIENT_MSA*DATA_W+:DATA_W]),
      .m_wake           (wake[`DBF_CLIENT_MSA]),
      .lookup_index     (lookup_index[1*MOD_W+:MOD_W]),
      .lookup_q         (lookup_q[1*`DBF_WORD_W+:`DBF_WORD_W]),
      .lookup_q_inv_neg (lookup_q_inv_neg[1*`DBF_WORD_W+:`DBF_WORD_W]),
      .lookup_r2        (lookup_r2[1*`DBF_WORD_W+:`DBF_WORD_W]),
      .lookup_loaded    (lookup_loaded[1])
  );

  // key-expansion unit
  dbf_kxu #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_kxu (
      .clk              (clk_kxu),
      .rst              (compute_rst),
      .s_issue_valid    (issue_valid[`DBF_UNIT_KXU]),
      .s_issue_ready    (issue_ready[`DBF_UNIT_KXU]),
      .s_issue_instr    (issue_instr[`DBF_UNIT_KXU*`DBF_INSTR_W+:`DBF_INSTR_W]),
      .s_issue_slot     (issue_slot[`DBF_UNIT_KXU*`DBF_SLOT_W+:`DBF_SLOT_W]),
      .s_issue_chain_in (issue_chain_in[`DBF_UNIT_KXU]),
      .s_issue_chain_out(issue_chain_out[`DBF_UNIT_KXU]),
      .m_done_valid     (done_valid[`DBF_UNIT_KXU]),
      .m_done_ready     (done_ready[`DBF_UNIT_KXU]),
      .m_done_slot      (done_slot[`DBF_UNIT_KXU*`DBF_SLOT_W+:`DBF_SLOT_W]),
      .m_done_status    (done_status[`DBF_UNIT_KXU*`DBF_STATUS_W+:`DBF_STATUS_W]),
      .m_rd_req_valid   (rd_req_valid[`DBF_CLIENT_KXU]),
      .m_rd_req_ready   (rd_req_ready[`DBF_CLIENT_KXU]),
      .m_rd_req_row     (rd_req_row[`DBF_CLIENT_KXU*ROW_W+:ROW_W]),
      .m_rd_req_mode    (rd_req_mode[`DBF_CLIENT_KXU]),
      .m_rd_req_k       (rd_req_k[`DBF_CLIENT_KXU*LOG_L+:LOG_L]),
      .m_rd_req_c       (rd_req_c[`DBF_CLIENT_KXU*LOG_L+:LOG_L]),
      .m_rd_req_boost   (rd_req_boost[`DBF_CLIENT_KXU]),
      .s_rd_rsp_valid   (rd_rsp_valid[`DBF_CLIENT_KXU]),
      .s_rd_rsp_data    (rd_rsp_data[`DBF_CLIENT_KXU*DATA_W+:DATA_W]),
      .m_wr_req_valid   (wr_req_valid[`DBF_CLIENT_KXU]),
      .m_wr_req_ready   (wr_req_ready[`DBF_CLIENT_KXU]),
      .m_wr_req_row     (wr_req_row[`DBF_CLIENT_KXU*ROW_W+:ROW_W]),
      .m_wr_req_mode    (wr_req_mode[`DBF_CLIENT_KXU]),
      .m_wr_req_k       (wr_req_k[`DBF_CLIENT_KXU*LOG_L+:LOG_L]),
      .m_wr_req_c       (wr_req_c[`DBF_CLIENT_KXU*LOG_L+:LOG_L]),
      .m_wr_req_mask    (wr_req_mask[`DBF_CLIENT_KXU*LANES+:LANES]),
      .m_wr_req_data    (wr_req_data[`DBF_CLIENT_KXU*DATA_W+:DATA_W]),
      .m_wake           (wake[`DBF_CLIENT_KXU]),
      .m_chain_valid    (prod_valid[2]),
      .m_chain_ready    (prod_ready[2]),
      .m_chain_data     (prod_data[2*DATA_W+:DATA_W]),
      .m_chain_last     (prod_last[2]),
      .lookup_index     (lookup_index[3*MOD_W+:MOD_W]),
      .lookup_q         (lookup_q[3*`DBF_WORD_W+:`DBF_WORD_W]),
      .lookup_q_inv_neg (lookup_q_inv_neg[3*`DBF_WORD_W+:`DBF_WORD_W]),
      .lookup_r2        (lookup_r2[3*`DBF_WORD_W+:`DBF_WORD_W]),
      .lookup_loaded    (lookup_loaded[3])
  );

  // automorphism unit
  dbf_aut #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_aut (
      .clk              (clk_aut),
      .rst              (compute_rst),
      .s_issue_valid    (issue_valid[`DBF_UNIT_AUT]),
      .s_issue_ready    (issue_ready[`DBF_UNIT_AUT]),
      .s_issue_instr    (issue_instr[`DBF_UNIT_AUT*`DBF_INSTR_W+:`DBF_INSTR_W]),
      .s_issue_slot     (issue_slot[`DBF_UNIT_AUT*`DBF_SLOT_W+:`DBF_SLOT_W]),
      .s_issue_chain_in (issue_chain_in[`DBF_UNIT_AUT]),
      .s_issue_chain_out(issue_chain_out[`DBF_UNIT_AUT]),
      .m_done_valid     (done_valid[`DBF_UNIT_AUT]),
      .m_done_ready     (done_ready[`DBF_UNIT_AUT]),
      .m_done_slot      (done_slot[`DBF_UNIT_AUT*`DBF_SLOT_W+:`DBF_SLOT_W]),
      .m_done_status    (done_status[`DBF_UNIT_AUT*`DBF_STATUS_W+:`DBF_STATUS_W]),
      .m_rd_req_valid   (rd_req_valid[`DBF_CLIENT_AUT]),
      .m_rd_req_ready   (rd_req_ready[`DBF_CLIENT_AUT]),
      .m_rd_req_row     (rd_req_row[`DBF_CLIENT_AUT*ROW_W+:ROW_W]),
      .m_rd_req_mode    (rd_req_mode[`DBF_CLIENT_AUT]),
      .m_rd_req_k       (rd_req_k[`DBF_CLIENT_AUT*LOG_L+:LOG_L]),
      .m_rd_req_c       (rd_req_c[`DBF_CLIENT_AUT*LOG_L+:LOG_L]),
      .m_rd_req_boost   (rd_req_boost[`DBF_CLIENT_AUT]),
      .s_rd_rsp_valid   (rd_rsp_valid[`DBF_CLIENT_AUT]),
      .s_rd_rsp_data    (rd_rsp_data[`DBF_CLIENT_AUT*DATA_W+:DATA_W]),
      .m_wr_req_valid   (wr_req_valid[`DBF_CLIENT_AUT]),
      .m_wr_req_ready   (wr_req_ready[`DBF_CLIENT_AUT]),
      .m_wr_req_row     (wr_req_row[`DBF_CLIENT_AUT*ROW_W+:ROW_W]),
      .m_wr_req_mode    (wr_req_mode[`DBF_CLIENT_AUT]),
      .m_wr_req_k       (wr_req_k[`DBF_CLIENT_AUT*LOG_L+:LOG_L]),
      .m_wr_req_c       (wr_req_c[`DBF_CLIENT_AUT*LOG_L+:LOG_L]),
      .m_wr_req_mask    (wr_req_mask[`DBF_CLIENT_AUT*LANES+:LANES]),
      .m_wr_req_data    (wr_req_data[`DBF_CLIENT_AUT*DATA_W+:DATA_W]),
      .m_wake           (wake[`DBF_CLIENT_AUT]),
      .lookup_index     (lookup_index[4*MOD_W+:MOD_W]),
      .lookup_q         (lookup_q[4*`DBF_WORD_W+:`DBF_WORD_W]),
      .lookup_q_inv_neg (lookup_q_inv_neg[4*`DBF_WORD_W+:`DBF_WORD_W]),
      .lookup_r2        (lookup_r2[4*`DBF_WORD_W+:`DBF_WORD_W]),
      .lookup_loaded    (lookup_loaded[4])
  );

  // power-of-two limb unit
  dbf_p2u #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_p2u (
      .clk              (clk_p2u),
      .rst              (compute_rst),
      .s_issue_valid    (issue_valid[`DBF_UNIT_P2U]),
      .s_issue_ready    (issue_ready[`DBF_UNIT_P2U]),
      .s_issue_instr    (issue_instr[`DBF_UNIT_P2U*`DBF_INSTR_W+:`DBF_INSTR_W]),
      .s_issue_slot     (issue_slot[`DBF_UNIT_P2U*`DBF_SLOT_W+:`DBF_SLOT_W]),
      .s_issue_chain_in (issue_chain_in[`DBF_UNIT_P2U]),
      .s_issue_chain_out(issue_chain_out[`DBF_UNIT_P2U]),
      .m_done_valid     (done_valid[`DBF_UNIT_P2U]),
      .m_done_ready     (done_ready[`DBF_UNIT_P2U]),
      .m_done_slot      (done_slot[`DBF_UNIT_P2U*`DBF_SLOT_W+:`DBF_SLOT_W]),
      .m_done_status    (done_status[`DBF_UNIT_P2U*`DBF_STATUS_W+:`DBF_STATUS_W]),
      .m_rd_req_valid   (rd_req_valid[`DBF_CLIENT_P2U]),
      .m_rd_req_ready   (rd_req_ready[`DBF_CLIENT_P2U]),
      .m_rd_req_row     (rd_req_row[`DBF_CLIENT_P2U*ROW_W+:ROW_W]),
      .m_rd_req_mode    (rd_req_mode[`DBF_CLIENT_P2U]),
      .m_rd_req_k       (rd_req_k[`DBF_CLIENT_P2U*LOG_L+:LOG_L]),
      .m_rd_req_c       (rd_req_c[`DBF_CLIENT_P2U*LOG_L+:LOG_L]),
      .m_rd_req_boost   (rd_req_boost[`DBF_CLIENT_P2U]),
      .s_rd_rsp_valid   (rd_rsp_valid[`DBF_CLIENT_P2U]),
      .s_rd_rsp_data    (rd_rsp_data[`DBF_CLIENT_P2U*DATA_W+:DATA_W]),
      .m_wr_req_valid   (wr_req_valid[`DBF_CLIENT_P2U]),
      .m_wr_req_ready   (wr_req_ready[`DBF_CLIENT_P2U]),
      .m_wr_req_row     (wr_req_row[`DBF_CLIENT_P2U*ROW_W+:ROW_W]),
      .m_wr_req_mode    (wr_req_mode[`DBF_CLIENT_P2U]),
      .m_wr_req_k       (wr_req_k[`DBF_CLIENT_P2U*LOG_L+:LOG_L]),
      .m_wr_req_c       (wr_req_c[`DBF_CLIENT_P2U*LOG_L+:LOG_L]),
      .m_wr_req_mask    (wr_req_mask[`DBF_CLIENT_P2U*LANES+:LANES]),
      .m_wr_req_data    (wr_req_data[`DBF_CLIENT_P2U*DATA_W+:DATA_W]),
      .m_wake           (wake[`DBF_CLIENT_P2U]),
      .s_chain_valid    (cons_valid[2]),
      .s_chain_ready    (cons_ready[2]),
      .s_chain_data     (cons_data[2*DATA_W+:DATA_W]),
      .s_chain_last     (cons_last[2]),
      .m_chain_valid    (prod_valid[3]),
      .m_chain_ready    (prod_ready[3]),
      .m_chain_data     (prod_data[3*DATA_W+:DATA_W]),
      .m_chain_last     (prod_last[3]),
      .lookup_index     (lookup_index[2*MOD_W+:MOD_W]),
      .lookup_q         (lookup_q[2*`DBF_WORD_W+:`DBF_WORD_W]),
      .lookup_q_inv_neg (lookup_q_inv_neg[2*`DBF_WORD_W+:`DBF_WORD_W]),
      .lookup_r2        (lookup_r2[2*`DBF_WORD_W+:`DBF_WORD_W]),
      .lookup_loaded    (lookup_loaded[2])
  );

  // exchange unit
  wire                           xch_out_tvalid;
  wire                           xch_out_tready;
  wire [    `DBF_XCH_DATA_W-1:0] xch_out_tdata;
  wire                           xch_out_tlast;
  wire [      `DBF_XCH_ID_W-1:0] xch_out_tdest;
  wire [    `DBF_XCH_USER_W-1:0] xch_out_tuser;
  wire                           xch_in_tvalid;
  wire                           xch_in_tready;
  wire [    `DBF_XCH_DATA_W-1:0] xch_in_tdata;
  wire                           xch_in_tlast;
  wire [      `DBF_XCH_ID_W-1:0] xch_in_tid;
  wire [    `DBF_XCH_USER_W-1:0] xch_in_tuser;
  wire                           xch_recv_number_step;
  wire [`DBF_XCH_RECV_NUM_W-1:0] xch_recv_number;
  wire [      `DBF_XCH_ID_W-1:0] xch_cts_peer;
  wire [         `DBF_TAG_W-1:0] xch_cts_tag;
  wire                           xch_cts_hit;
  wire [`DBF_XCH_RECV_NUM_W-1:0] xch_cts_number;
  wire                           xch_cts_take;

  dbf_xch #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_xch (
      .clk             (clk_xch),
      .rst             (compute_rst),
      .s_issue_valid   (issue_valid[`DBF_UNIT_XCH]),
      .s_issue_ready   (issue_ready[`DBF_UNIT_XCH]),
      .s_issue_instr   (issue_instr[`DBF_UNIT_XCH*`DBF_INSTR_W+:`DBF_INSTR_W]),
      .s_issue_slot    (issue_slot[`DBF_UNIT_XCH*`DBF_SLOT_W+:`DBF_SLOT_W]),
      .m_done_valid    (done_valid[`DBF_UNIT_XCH]),
      .m_done_ready    (done_ready[`DBF_UNIT_XCH]),
      .m_done_slot     (done_slot[`DBF_UNIT_XCH*`DBF_SLOT_W+:`DBF_SLOT_W]),
      .m_done_status   (done_status[`DBF_UNIT_XCH*`DBF_STATUS_W+:`DBF_STATUS_W]),
      .cfg_xch_timeout (cfg_xch_timeout),
      .m_rd_req_valid  (rd_req_valid[`DBF_CLIENT_XCH]),
      .m_rd_req_ready  (rd_req_ready[`DBF_CLIENT_XCH]),
      .m_rd_req_row    (rd_req_row[`DBF_CLIENT_XCH*ROW_W+:ROW_W]),
      .m_rd_req_mode   (rd_req_mode[`DBF_CLIENT_XCH]),
      .m_rd_req_k      (rd_req_k[`DBF_CLIENT_XCH*LOG_L+:LOG_L]),
      .m_rd_req_c      (rd_req_c[`DBF_CLIENT_XCH*LOG_L+:LOG_L]),
      .m_rd_req_boost  (rd_req_boost[`DBF_CLIENT_XCH]),
      .s_rd_rsp_valid  (rd_rsp_valid[`DBF_CLIENT_XCH]),
      .s_rd_rsp_data   (rd_rsp_data[`DBF_CLIENT_XCH*DATA_W+:DATA_W]),
      .m_wr_req_valid  (wr_req_valid[`DBF_CLIENT_XCH]),
      .m_wr_req_ready  (wr_req_ready[`DBF_CLIENT_XCH]),
      .m_wr_req_row    (wr_req_row[`DBF_CLIENT_XCH*ROW_W+:ROW_W]),
      .m_wr_req_mode   (wr_req_mode[`DBF_CLIENT_XCH]),
      .m_wr_req_k      (wr_req_k[`DBF_CLIENT_XCH*LOG_L+:LOG_L]),
      .m_wr_req_c      (wr_req_c[`DBF_CLIENT_XCH*LOG_L+:LOG_L]),
      .m_wr_req_mask   (wr_req_mask[`DBF_CLIENT_XCH*LANES+:LANES]),
      .m_wr_req_data   (wr_req_data[`DBF_CLIENT_XCH*DATA_W+:DATA_W]),
      .m_wake          (wake[`DBF_CLIENT_XCH]),
      .m_local_tvalid  (xch_out_tvalid),
      .m_local_tready  (xch_out_tready),
      .m_local_tdata   (xch_out_tdata),
      .m_local_tlast   (xch_out_tlast),
      .m_local_tdest   (xch_out_tdest),
      .m_local_tuser   (xch_out_tuser),
      .s_local_tvalid  (xch_in_tvalid),
      .s_local_tready  (xch_in_tready),
      .s_local_tdata   (xch_in_tdata),
      .s_local_tlast   (xch_in_tlast),
      .s_local_tid     (xch_in_tid),
      .s_local_tuser   (xch_in_tuser),
      .recv_number_step(xch_recv_number_step),
      .recv_number     (xch_recv_number),
      .cts_peer        (xch_cts_peer),
      .cts_tag         (xch_cts_tag),
      .cts_hit         (xch_cts_hit),
      .cts_number      (xch_cts_number),
      .cts_take        (xch_cts_take)
  );

  // exchange forwarding, always on

  // The unit takes and offers beats only while its clock runs and its
  // domain is out of reset. Otherwise the forwarder discards its data.
  wire xch_local_open = cluster_clock_enable && unit_clock_ready[`DBF_UNIT_XCH] && !compute_rst;

  dbf_xch_fwd #(
      .LOCAL_PRESENT(1)
  ) u_xch_fwd (
      .clk             (clk),
      .rst             (rst_sync),
      .cluster_id      (cluster_id),
      .s_xch_tvalid    (s_xch_tvalid),
      .s_xch_tready    (fwd_s_xch_tready),
      .s_xch_tdata     (s_xch_tdata),
      .s_xch_tlast     (s_xch_tlast),
      .s_xch_tid       (s_xch_tid),
      .s_xch_tdest     (s_xch_tdest),
      .s_xch_tuser     (s_xch_tuser),
      .m_xch_tvalid    (fwd_m_xch_tvalid),
      .m_xch_tready    (m_xch_tready),
      .m_xch_tdata     (m_xch_tdata),
      .m_xch_tlast     (m_xch_tlast),
      .m_xch_tid       (m_xch_tid),
      .m_xch_tdest     (m_xch_tdest),
      .m_xch_tuser     (m_xch_tuser),
      .local_open      (xch_local_open),
      .m_local_tvalid  (xch_in_tvalid),
      .m_local_tready  (xch_in_tready),
      .m_local_tdata   (xch_in_tdata),
      .m_local_tlast   (xch_in_tlast),
      .m_local_tid     (xch_in_tid),
      .m_local_tuser   (xch_in_tuser),
      .s_local_tvalid  (xch_out_tvalid),
      .s_local_tready  (xch_out_tready),
      .s_local_tdata   (xch_out_tdata),
      .s_local_tlast   (xch_out_tlast),
      .s_local_tdest   (xch_out_tdest),
      .s_local_tuser   (xch_out_tuser),
      .recv_number_step(xch_recv_number_step),
      .recv_number     (xch_recv_number),
      .cts_peer        (xch_cts_peer),
      .cts_tag         (xch_cts_tag),
      .cts_hit         (xch_cts_hit),
      .cts_number      (xch_cts_number),
      .cts_take        (xch_cts_take),
      .local_pending   (xch_pending),
      .dropped_beat    ()
  );

endmodule
