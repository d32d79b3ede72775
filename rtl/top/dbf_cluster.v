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

  localparam NUM_UNITS = `DBF_NUM_UNITS;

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


  // nets between the always-on slice and the compute domain
  wire                                        clk_compute;
  wire [             `DBF_COMPUTE_RESETS-1:0] compute_rst;
  wire [            `DBF_RETAINED_RESETS-1:0] retained_rst;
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
  wire [                                31:0] cfg_xch_timeout;
  wire                                        sleep_enable;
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
  wire [                  `DBF_NUM_UNITS-1:0] unit_lookahead;
  wire [                  `DBF_NUM_UNITS-1:0] unit_busy;
  wire [                  `DBF_NUM_UNITS-1:0] unit_clock_ready;
  wire [                  `DBF_NUM_UNITS-1:0] unit_clock_enable;
  wire                                        mem0_awvalid;
  wire                                        mem0_awready;
  wire [                   `DBF_AXI_ID_W-1:0] mem0_awid;
  wire [                     `DBF_ADDR_W-1:0] mem0_awaddr;
  wire [                  `DBF_AXI_LEN_W-1:0] mem0_awlen;
  wire                                        mem0_wvalid;
  wire                                        mem0_wready;
  wire [                 `DBF_AXI_DATA_W-1:0] mem0_wdata;
  wire [                 `DBF_AXI_STRB_W-1:0] mem0_wstrb;
  wire                                        mem0_wlast;
  wire                                        mem0_bvalid;
  wire                                        mem0_bready;
  wire [                   `DBF_AXI_ID_W-1:0] mem0_bid;
  wire [                                 1:0] mem0_bresp;
  wire                                        mem0_arvalid;
  wire                                        mem0_arready;
  wire [                   `DBF_AXI_ID_W-1:0] mem0_arid;
  wire [                     `DBF_ADDR_W-1:0] mem0_araddr;
  wire [                  `DBF_AXI_LEN_W-1:0] mem0_arlen;
  wire                                        mem0_rvalid;
  wire                                        mem0_rready;
  wire [                   `DBF_AXI_ID_W-1:0] mem0_rid;
  wire [                 `DBF_AXI_DATA_W-1:0] mem0_rdata;
  wire [                                 1:0] mem0_rresp;
  wire                                        mem0_rlast;
  wire                                        mem1_awvalid;
  wire                                        mem1_awready;
  wire [                   `DBF_AXI_ID_W-1:0] mem1_awid;
  wire [                     `DBF_ADDR_W-1:0] mem1_awaddr;
  wire [                  `DBF_AXI_LEN_W-1:0] mem1_awlen;
  wire                                        mem1_wvalid;
  wire                                        mem1_wready;
  wire [                 `DBF_AXI_DATA_W-1:0] mem1_wdata;
  wire [                 `DBF_AXI_STRB_W-1:0] mem1_wstrb;
  wire                                        mem1_wlast;
  wire                                        mem1_bvalid;
  wire                                        mem1_bready;
  wire [                   `DBF_AXI_ID_W-1:0] mem1_bid;
  wire [                                 1:0] mem1_bresp;
  wire                                        mem1_arvalid;
  wire                                        mem1_arready;
  wire [                   `DBF_AXI_ID_W-1:0] mem1_arid;
  wire [                     `DBF_ADDR_W-1:0] mem1_araddr;
  wire [                  `DBF_AXI_LEN_W-1:0] mem1_arlen;
  wire                                        mem1_rvalid;
  wire                                        mem1_rready;
  wire [                   `DBF_AXI_ID_W-1:0] mem1_rid;
  wire [                 `DBF_AXI_DATA_W-1:0] mem1_rdata;
  wire [                                 1:0] mem1_rresp;
  wire                                        mem1_rlast;
  wire                                        xch_out_tvalid;
  wire                                        xch_out_tready;
  wire [                 `DBF_XCH_DATA_W-1:0] xch_out_tdata;
  wire                                        xch_out_tlast;
  wire [                   `DBF_XCH_ID_W-1:0] xch_out_tdest;
  wire [                 `DBF_XCH_USER_W-1:0] xch_out_tuser;
  wire                                        xch_in_tvalid;
  wire                                        xch_in_tready;
  wire [                 `DBF_XCH_DATA_W-1:0] xch_in_tdata;
  wire                                        xch_in_tlast;
  wire [                   `DBF_XCH_ID_W-1:0] xch_in_tid;
  wire [                 `DBF_XCH_USER_W-1:0] xch_in_tuser;
  wire                                        xch_recv_number_step;
  wire [             `DBF_XCH_RECV_NUM_W-1:0] xch_recv_number;
  wire [                   `DBF_XCH_ID_W-1:0] xch_cts_peer;
  wire [                      `DBF_TAG_W-1:0] xch_cts_tag;
  wire                                        xch_cts_hit;
  wire [             `DBF_XCH_RECV_NUM_W-1:0] xch_cts_number;
  wire                                        xch_cts_take;

  dbf_cluster_aon #(
      .LANES        (LANES),
      .BANK_DEPTH   (BANK_DEPTH),
      .NUM_MODULI   (NUM_MODULI),
      .WINDOW_DEPTH (WINDOW_DEPTH),
      .UNITS_PRESENT(UNITS_PRESENT)
  ) u_aon (
      .clk                      (clk),
      .rst                      (rst),
      .cluster_id               (cluster_id),
      .s_axil_awvalid           (s_axil_awvalid),
      .s_axil_awready           (s_axil_awready),
      .s_axil_awaddr            (s_axil_awaddr),
      .s_axil_awprot            (s_axil_awprot),
      .s_axil_wvalid            (s_axil_wvalid),
      .s_axil_wready            (s_axil_wready),
      .s_axil_wdata             (s_axil_wdata),
      .s_axil_wstrb             (s_axil_wstrb),
      .s_axil_bvalid            (s_axil_bvalid),
      .s_axil_bready            (s_axil_bready),
      .s_axil_bresp             (s_axil_bresp),
      .s_axil_arvalid           (s_axil_arvalid),
      .s_axil_arready           (s_axil_arready),
      .s_axil_araddr            (s_axil_araddr),
      .s_axil_arprot            (s_axil_arprot),
      .s_axil_rvalid            (s_axil_rvalid),
      .s_axil_rready            (s_axil_rready),
      .s_axil_rdata             (s_axil_rdata),
      .s_axil_rresp             (s_axil_rresp),
      .m0_axi_awvalid           (m0_axi_awvalid),
      .m0_axi_awready           (m0_axi_awready),
      .m0_axi_awid              (m0_axi_awid),
      .m0_axi_awaddr            (m0_axi_awaddr),
      .m0_axi_awlen             (m0_axi_awlen),
      .m0_axi_awsize            (m0_axi_awsize),
      .m0_axi_awburst           (m0_axi_awburst),
      .m0_axi_awlock            (m0_axi_awlock),
      .m0_axi_awcache           (m0_axi_awcache),
      .m0_axi_awprot            (m0_axi_awprot),
      .m0_axi_wvalid            (m0_axi_wvalid),
      .m0_axi_wready            (m0_axi_wready),
      .m0_axi_wdata             (m0_axi_wdata),
      .m0_axi_wstrb             (m0_axi_wstrb),
      .m0_axi_wlast             (m0_axi_wlast),
      .m0_axi_bvalid            (m0_axi_bvalid),
      .m0_axi_bready            (m0_axi_bready),
      .m0_axi_bid               (m0_axi_bid),
      .m0_axi_bresp             (m0_axi_bresp),
      .m0_axi_arvalid           (m0_axi_arvalid),
      .m0_axi_arready           (m0_axi_arready),
      .m0_axi_arid              (m0_axi_arid),
      .m0_axi_araddr            (m0_axi_araddr),
      .m0_axi_arlen             (m0_axi_arlen),
      .m0_axi_arsize            (m0_axi_arsize),
      .m0_axi_arburst           (m0_axi_arburst),
      .m0_axi_arlock            (m0_axi_arlock),
      .m0_axi_arcache           (m0_axi_arcache),
      .m0_axi_arprot            (m0_axi_arprot),
      .m0_axi_rvalid            (m0_axi_rvalid),
      .m0_axi_rready            (m0_axi_rready),
      .m0_axi_rid               (m0_axi_rid),
      .m0_axi_rdata             (m0_axi_rdata),
      .m0_axi_rresp             (m0_axi_rresp),
      .m0_axi_rlast             (m0_axi_rlast),
      .m1_axi_awvalid           (m1_axi_awvalid),
      .m1_axi_awready           (m1_axi_awready),
      .m1_axi_awid              (m1_axi_awid),
      .m1_axi_awaddr            (m1_axi_awaddr),
      .m1_axi_awlen             (m1_axi_awlen),
      .m1_axi_awsize            (m1_axi_awsize),
      .m1_axi_awburst           (m1_axi_awburst),
      .m1_axi_awlock            (m1_axi_awlock),
      .m1_axi_awcache           (m1_axi_awcache),
      .m1_axi_awprot            (m1_axi_awprot),
      .m1_axi_wvalid            (m1_axi_wvalid),
      .m1_axi_wready            (m1_axi_wready),
      .m1_axi_wdata             (m1_axi_wdata),
      .m1_axi_wstrb             (m1_axi_wstrb),
      .m1_axi_wlast             (m1_axi_wlast),
      .m1_axi_bvalid            (m1_axi_bvalid),
      .m1_axi_bready            (m1_axi_bready),
      .m1_axi_bid               (m1_axi_bid),
      .m1_axi_bresp             (m1_axi_bresp),
      .m1_axi_arvalid           (m1_axi_arvalid),
      .m1_axi_arready           (m1_axi_arready),
      .m1_axi_arid              (m1_axi_arid),
      .m1_axi_araddr            (m1_axi_araddr),
      .m1_axi_arlen             (m1_axi_arlen),
      .m1_axi_arsize            (m1_axi_arsize),
      .m1_axi_arburst           (m1_axi_arburst),
      .m1_axi_arlock            (m1_axi_arlock),
      .m1_axi_arcache           (m1_axi_arcache),
      .m1_axi_arprot            (m1_axi_arprot),
      .m1_axi_rvalid            (m1_axi_rvalid),
      .m1_axi_rready            (m1_axi_rready),
      .m1_axi_rid               (m1_axi_rid),
      .m1_axi_rdata             (m1_axi_rdata),
      .m1_axi_rresp             (m1_axi_rresp),
      .m1_axi_rlast             (m1_axi_rlast),
      .s_xch_tvalid             (s_xch_tvalid),
      .s_xch_tready             (s_xch_tready),
      .s_xch_tdata              (s_xch_tdata),
      .s_xch_tlast              (s_xch_tlast),
      .s_xch_tid                (s_xch_tid),
      .s_xch_tdest              (s_xch_tdest),
      .s_xch_tuser              (s_xch_tuser),
      .m_xch_tvalid             (m_xch_tvalid),
      .m_xch_tready             (m_xch_tready),
      .m_xch_tdata              (m_xch_tdata),
      .m_xch_tlast              (m_xch_tlast),
      .m_xch_tid                (m_xch_tid),
      .m_xch_tdest              (m_xch_tdest),
      .m_xch_tuser              (m_xch_tuser),
      .irq                      (irq),
      .qreqn                    (qreqn),
      .qacceptn                 (qacceptn),
      .qdeny                    (qdeny),
      .qactive                  (qactive),
      .pwr_iso_req              (pwr_iso_req),
      .pwr_ret_req              (pwr_ret_req),
      .pwr_down_req             (pwr_down_req),
      .pwr_down_ack             (pwr_down_ack),
      .clk_compute              (clk_compute),
      .compute_rst              (compute_rst),
      .retained_rst             (retained_rst),
      .cfg_fetch_enable         (cfg_fetch_enable),
      .cfg_ring_base            (cfg_ring_base),
      .cfg_ring_size            (cfg_ring_size),
      .cfg_ring_tail            (cfg_ring_tail),
      .cfg_ring_enable          (cfg_ring_enable),
      .cfg_ring_size_write      (cfg_ring_size_write),
      .ring_resume_valid        (ring_resume_valid),
      .ring_resume_index        (ring_resume_index),
      .cfg_cpl_base             (cfg_cpl_base),
      .cfg_cpl_size             (cfg_cpl_size),
      .cfg_cpl_head             (cfg_cpl_head),
      .cfg_cpl_size_write       (cfg_cpl_size_write),
      .cfg_xch_timeout          (cfg_xch_timeout),
      .sleep_enable             (sleep_enable),
      .unit_clock_ready         (unit_clock_ready),
      .unit_clock_enable        (unit_clock_enable),
      .core_ring_head           (ring_head),
      .core_ring_halted         (ring_halted),
      .core_ring_fail_status    (ring_fail_status),
      .core_ring_fail_index     (ring_fail_index),
      .core_ring_in_window      (ring_in_window),
      .core_cpl_tail            (cpl_tail),
      .core_evt_cpl_written     (evt_cpl_written),
      .core_evt_ring_halt       (evt_ring_halt),
      .core_evt_cpl_error       (evt_cpl_error),
      .core_evt_cpl_error_resp  (evt_cpl_error_resp),
      .core_evt_cpl_error_addr  (evt_cpl_error_addr),
      .core_cp_idle             (cp_idle),
      .core_window_count        (window_count),
      .core_unit_lookahead      (unit_lookahead),
      .core_unit_busy           (unit_busy),
      .s0_axi_awvalid           (mem0_awvalid),
      .s0_axi_awready           (mem0_awready),
      .s0_axi_awid              (mem0_awid),
      .s0_axi_awaddr            (mem0_awaddr),
      .s0_axi_awlen             (mem0_awlen),
      .s0_axi_wvalid            (mem0_wvalid),
      .s0_axi_wready            (mem0_wready),
      .s0_axi_wdata             (mem0_wdata),
      .s0_axi_wstrb             (mem0_wstrb),
      .s0_axi_wlast             (mem0_wlast),
      .s0_axi_bvalid            (mem0_bvalid),
      .s0_axi_bready            (mem0_bready),
      .s0_axi_bid               (mem0_bid),
      .s0_axi_bresp             (mem0_bresp),
      .s0_axi_arvalid           (mem0_arvalid),
      .s0_axi_arready           (mem0_arready),
      .s0_axi_arid              (mem0_arid),
      .s0_axi_araddr            (mem0_araddr),
      .s0_axi_arlen             (mem0_arlen),
      .s0_axi_rvalid            (mem0_rvalid),
      .s0_axi_rready            (mem0_rready),
      .s0_axi_rid               (mem0_rid),
      .s0_axi_rdata             (mem0_rdata),
      .s0_axi_rresp             (mem0_rresp),
      .s0_axi_rlast             (mem0_rlast),
      .s1_axi_awvalid           (mem1_awvalid),
      .s1_axi_awready           (mem1_awready),
      .s1_axi_awid              (mem1_awid),
      .s1_axi_awaddr            (mem1_awaddr),
      .s1_axi_awlen             (mem1_awlen),
      .s1_axi_wvalid            (mem1_wvalid),
      .s1_axi_wready            (mem1_wready),
      .s1_axi_wdata             (mem1_wdata),
      .s1_axi_wstrb             (mem1_wstrb),
      .s1_axi_wlast             (mem1_wlast),
      .s1_axi_bvalid            (mem1_bvalid),
      .s1_axi_bready            (mem1_bready),
      .s1_axi_bid               (mem1_bid),
      .s1_axi_bresp             (mem1_bresp),
      .s1_axi_arvalid           (mem1_arvalid),
      .s1_axi_arready           (mem1_arready),
      .s1_axi_arid              (mem1_arid),
      .s1_axi_araddr            (mem1_araddr),
      .s1_axi_arlen             (mem1_arlen),
      .s1_axi_rvalid            (mem1_rvalid),
      .s1_axi_rready            (mem1_rready),
      .s1_axi_rid               (mem1_rid),
      .s1_axi_rdata             (mem1_rdata),
      .s1_axi_rresp             (mem1_rresp),
      .s1_axi_rlast             (mem1_rlast),
      .s_local_tvalid           (xch_out_tvalid),
      .s_local_tready           (xch_out_tready),
      .s_local_tdata            (xch_out_tdata),
      .s_local_tlast            (xch_out_tlast),
      .s_local_tdest            (xch_out_tdest),
      .s_local_tuser            (xch_out_tuser),
      .m_local_tvalid           (xch_in_tvalid),
      .m_local_tready           (xch_in_tready),
      .m_local_tdata            (xch_in_tdata),
      .m_local_tlast            (xch_in_tlast),
      .m_local_tid              (xch_in_tid),
      .m_local_tuser            (xch_in_tuser),
      .core_xch_recv_number_step(xch_recv_number_step),
      .xch_recv_number          (xch_recv_number),
      .core_xch_cts_peer        (xch_cts_peer),
      .core_xch_cts_tag         (xch_cts_tag),
      .xch_cts_hit              (xch_cts_hit),
      .xch_cts_number           (xch_cts_number),
      .core_xch_cts_take        (xch_cts_take)
  );

  dbf_cluster_core #(
      .LANES        (LANES),
      .BANK_DEPTH   (BANK_DEPTH),
      .ARRAY_ROWS   (ARRAY_ROWS),
      .ARRAY_COLS   (ARRAY_COLS),
      .ROWREG_DEPTH (ROWREG_DEPTH),
      .NUM_MODULI   (NUM_MODULI),
      .WINDOW_DEPTH (WINDOW_DEPTH),
      .UNITS_PRESENT(UNITS_PRESENT)
  ) u_core (
      .clk_compute         (clk_compute),
      .compute_rst         (compute_rst),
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
      .cfg_xch_timeout     (cfg_xch_timeout),
      .sleep_enable        (sleep_enable),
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
      .m0_axi_awvalid      (mem0_awvalid),
      .m0_axi_awready      (mem0_awready),
      .m0_axi_awid         (mem0_awid),
      .m0_axi_awaddr       (mem0_awaddr),
      .m0_axi_awlen        (mem0_awlen),
      .m0_axi_wvalid       (mem0_wvalid),
      .m0_axi_wready       (mem0_wready),
      .m0_axi_wdata        (mem0_wdata),
      .m0_axi_wstrb        (mem0_wstrb),
      .m0_axi_wlast        (mem0_wlast),
      .m0_axi_bvalid       (mem0_bvalid),
      .m0_axi_bready       (mem0_bready),
      .m0_axi_bid          (mem0_bid),
      .m0_axi_bresp        (mem0_bresp),
      .m0_axi_arvalid      (mem0_arvalid),
      .m0_axi_arready      (mem0_arready),
      .m0_axi_arid         (mem0_arid),
      .m0_axi_araddr       (mem0_araddr),
      .m0_axi_arlen        (mem0_arlen),
      .m0_axi_rvalid       (mem0_rvalid),
      .m0_axi_rready       (mem0_rready),
      .m0_axi_rid          (mem0_rid),
      .m0_axi_rdata        (mem0_rdata),
      .m0_axi_rresp        (mem0_rresp),
      .m0_axi_rlast        (mem0_rlast),
      .m1_axi_awvalid      (mem1_awvalid),
      .m1_axi_awready      (mem1_awready),
      .m1_axi_awid         (mem1_awid),
      .m1_axi_awaddr       (mem1_awaddr),
      .m1_axi_awlen        (mem1_awlen),
      .m1_axi_wvalid       (mem1_wvalid),
      .m1_axi_wready       (mem1_wready),
      .m1_axi_wdata        (mem1_wdata),
      .m1_axi_wstrb        (mem1_wstrb),
      .m1_axi_wlast        (mem1_wlast),
      .m1_axi_bvalid       (mem1_bvalid),
      .m1_axi_bready       (mem1_bready),
      .m1_axi_bid          (mem1_bid),
      .m1_axi_bresp        (mem1_bresp),
      .m1_axi_arvalid      (mem1_arvalid),
      .m1_axi_arready      (mem1_arready),
      .m1_axi_arid         (mem1_arid),
      .m1_axi_araddr       (mem1_araddr),
      .m1_axi_arlen        (mem1_arlen),
      .m1_axi_rvalid       (mem1_rvalid),
      .m1_axi_rready       (mem1_rready),
      .m1_axi_rid          (mem1_rid),
      .m1_axi_rdata        (mem1_rdata),
      .m1_axi_rresp        (mem1_rresp),
      .m1_axi_rlast        (mem1_rlast),
      .m_local_tvalid      (xch_out_tvalid),
      .m_local_tready      (xch_out_tready),
      .m_local_tdata       (xch_out_tdata),
      .m_local_tlast       (xch_out_tlast),
      .m_local_tdest       (xch_out_tdest),
      .m_local_tuser       (xch_out_tuser),
      .s_local_tvalid      (xch_in_tvalid),
      .s_local_tready      (xch_in_tready),
      .s_local_tdata       (xch_in_tdata),
      .s_local_tlast       (xch_in_tlast),
      .s_local_tid         (xch_in_tid),
      .s_local_tuser       (xch_in_tuser),
      .xch_recv_number_step(xch_recv_number_step),
      .xch_recv_number     (xch_recv_number),
      .xch_cts_peer        (xch_cts_peer),
      .xch_cts_tag         (xch_cts_tag),
      .xch_cts_hit         (xch_cts_hit),
      .xch_cts_number      (xch_cts_number),
      .xch_cts_take        (xch_cts_take)
  );

endmodule
