`include "dbf_defs.vh"

module dbf_cluster_aon #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter NUM_MODULI = `DBF_NUM_MODULI_FULL,
    parameter WINDOW_DEPTH = `DBF_WINDOW_DEPTH_FULL,
    parameter [`DBF_NUM_UNITS-1:0] UNITS_PRESENT = {`DBF_NUM_UNITS{1'b1}}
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
    input  wire pwr_down_ack,

    // compute domain clock, resets and configuration
    output wire                                        clk_compute,
    output wire [             `DBF_COMPUTE_RESETS-1:0] compute_rst,
    output wire [            `DBF_RETAINED_RESETS-1:0] retained_rst,
    output wire                                        cfg_fetch_enable,
    output wire [      `DBF_NUM_RINGS*`DBF_ADDR_W-1:0] cfg_ring_base,
    output wire [                `DBF_NUM_RINGS*5-1:0] cfg_ring_size,
    output wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] cfg_ring_tail,
    output wire [                  `DBF_NUM_RINGS-1:0] cfg_ring_enable,
    output wire [                  `DBF_NUM_RINGS-1:0] cfg_ring_size_write,
    output wire [                  `DBF_NUM_RINGS-1:0] ring_resume_valid,
    output wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] ring_resume_index,
    output wire [                     `DBF_ADDR_W-1:0] cfg_cpl_base,
    output wire [                                 4:0] cfg_cpl_size,
    output wire [               `DBF_RING_INDEX_W-1:0] cfg_cpl_head,
    output wire                                        cfg_cpl_size_write,
    output wire [                                31:0] cfg_xch_timeout,
    output wire                                        sleep_enable,
    output wire [                  `DBF_NUM_UNITS-1:0] unit_clock_ready,
    output wire [                  `DBF_NUM_UNITS-1:0] unit_clock_enable,

    // compute domain status, isolated here
    input wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] core_ring_head,
    input wire [                  `DBF_NUM_RINGS-1:0] core_ring_halted,
    input wire [    `DBF_NUM_RINGS*`DBF_STATUS_W-1:0] core_ring_fail_status,
    input wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] core_ring_fail_index,
    input wire [                  `DBF_NUM_RINGS-1:0] core_ring_in_window,
    input wire [               `DBF_RING_INDEX_W-1:0] core_cpl_tail,
    input wire                                        core_evt_cpl_written,
    input wire                                        core_evt_ring_halt,
    input wire                                        core_evt_cpl_error,
    input wire [                                 1:0] core_evt_cpl_error_resp,
    input wire [                     `DBF_ADDR_W-1:0] core_evt_cpl_error_addr,
    input wire                                        core_cp_idle,
    input wire [                                 6:0] core_window_count,
    input wire [                  `DBF_NUM_UNITS-1:0] core_unit_lookahead,
    input wire [                  `DBF_NUM_UNITS-1:0] core_unit_busy,

    // memory unit masters, isolated here
    input  wire                       s0_axi_awvalid,
    output wire                       s0_axi_awready,
    input  wire [  `DBF_AXI_ID_W-1:0] s0_axi_awid,
    input  wire [    `DBF_ADDR_W-1:0] s0_axi_awaddr,
    input  wire [ `DBF_AXI_LEN_W-1:0] s0_axi_awlen,
    input  wire                       s0_axi_wvalid,
    output wire                       s0_axi_wready,
    input  wire [`DBF_AXI_DATA_W-1:0] s0_axi_wdata,
    input  wire [`DBF_AXI_STRB_W-1:0] s0_axi_wstrb,
    input  wire                       s0_axi_wlast,
    output wire                       s0_axi_bvalid,
    input  wire                       s0_axi_bready,
    output wire [  `DBF_AXI_ID_W-1:0] s0_axi_bid,
    output wire [                1:0] s0_axi_bresp,
    input  wire                       s0_axi_arvalid,
    output wire                       s0_axi_arready,
    input  wire [  `DBF_AXI_ID_W-1:0] s0_axi_arid,
    input  wire [    `DBF_ADDR_W-1:0] s0_axi_araddr,
    input  wire [ `DBF_AXI_LEN_W-1:0] s0_axi_arlen,
    output wire                       s0_axi_rvalid,
    input  wire                       s0_axi_rready,
    output wire [  `DBF_AXI_ID_W-1:0] s0_axi_rid,
    output wire [`DBF_AXI_DATA_W-1:0] s0_axi_rdata,
    output wire [                1:0] s0_axi_rresp,
    output wire                       s0_axi_rlast,
    input  wire                       s1_axi_awvalid,
    output wire                       s1_axi_awready,
    input  wire [  `DBF_AXI_ID_W-1:0] s1_axi_awid,
    input  wire [    `DBF_ADDR_W-1:0] s1_axi_awaddr,
    input  wire [ `DBF_AXI_LEN_W-1:0] s1_axi_awlen,
    input  wire                       s1_axi_wvalid,
    output wire                       s1_axi_wready,
    input  wire [`DBF_AXI_DATA_W-1:0] s1_axi_wdata,
    input  wire [`DBF_AXI_STRB_W-1:0] s1_axi_wstrb,
    input  wire                       s1_axi_wlast,
    output wire                       s1_axi_bvalid,
    input  wire                       s1_axi_bready,
    output wire [  `DBF_AXI_ID_W-1:0] s1_axi_bid,
    output wire [                1:0] s1_axi_bresp,
    input  wire                       s1_axi_arvalid,
    output wire                       s1_axi_arready,
    input  wire [  `DBF_AXI_ID_W-1:0] s1_axi_arid,
    input  wire [    `DBF_ADDR_W-1:0] s1_axi_araddr,
    input  wire [ `DBF_AXI_LEN_W-1:0] s1_axi_arlen,
    output wire                       s1_axi_rvalid,
    input  wire                       s1_axi_rready,
    output wire [  `DBF_AXI_ID_W-1:0] s1_axi_rid,
    output wire [`DBF_AXI_DATA_W-1:0] s1_axi_rdata,
    output wire [                1:0] s1_axi_rresp,
    output wire                       s1_axi_rlast,

    // exchange unit, isolated here
    input  wire                           s_local_tvalid,
    output wire                           s_local_tready,
    input  wire [    `DBF_XCH_DATA_W-1:0] s_local_tdata,
    input  wire                           s_local_tlast,
    input  wire [      `DBF_XCH_ID_W-1:0] s_local_tdest,
    input  wire [    `DBF_XCH_USER_W-1:0] s_local_tuser,
    output wire                           m_local_tvalid,
    input  wire                           m_local_tready,
    output wire [    `DBF_XCH_DATA_W-1:0] m_local_tdata,
    output wire                           m_local_tlast,
    output wire [      `DBF_XCH_ID_W-1:0] m_local_tid,
    output wire [    `DBF_XCH_USER_W-1:0] m_local_tuser,
    input  wire                           core_xch_recv_number_step,
    output wire [`DBF_XCH_RECV_NUM_W-1:0] xch_recv_number,
    input  wire [      `DBF_XCH_ID_W-1:0] core_xch_cts_peer,
    input  wire [         `DBF_TAG_W-1:0] core_xch_cts_tag,
    output wire                           xch_cts_hit,
    output wire [`DBF_XCH_RECV_NUM_W-1:0] xch_cts_number,
    input  wire                           core_xch_cts_take
);

  localparam NUM_UNITS = `DBF_NUM_UNITS;
  localparam RINGS = `DBF_NUM_RINGS;
  localparam INDEX_W = `DBF_RING_INDEX_W;

  // reset copies, one for each block that takes a reset
  localparam COPY_PORTS = 0;
  localparam COPY_KEPT = 1;
  localparam COPY_PMR = 2;
  localparam COPY_SHIM0 = 3;
  localparam COPY_SHIM1 = 4;
  localparam COPY_FWD = 5;
  localparam CLUSTER_COPIES = 6;
  localparam COPY_COMPUTE_SHIM0 = 6;
  localparam COPY_COMPUTE_SHIM1 = 7;
  localparam COPY_COMPUTE_LOCAL = 8;
  localparam COPY_COMPUTE_GATES = 9;
  localparam COPY_COMPUTE_CORE = 10;
  localparam COMPUTE_COPIES = 4 + `DBF_COMPUTE_RESETS;
  localparam COPY_RETAINED_CORE = CLUSTER_COPIES + COMPUTE_COPIES;
  localparam RESET_COPIES = COPY_RETAINED_CORE + `DBF_RETAINED_RESETS;

  wire                    compute_hold_next;
  wire                    retained_hold_next;
  wire [RESET_COPIES-1:0] reset_copy;

  dbf_reset_sync #(
      .COPIES(RESET_COPIES)
  ) u_reset_sync (
      .clk(clk),
      .rst_in(rst),
      .hold_next({
        {`DBF_RETAINED_RESETS{retained_hold_next}},
        {COMPUTE_COPIES{compute_hold_next}},
        {CLUSTER_COPIES{1'b0}}
      }),
      .rst_out(reset_copy)
  );

  wire rst_sync = reset_copy[COPY_PORTS];
  wire rst_kept = reset_copy[COPY_KEPT];
  wire rst_pmr = reset_copy[COPY_PMR];
  wire rst_shim0 = reset_copy[COPY_SHIM0];
  wire rst_shim1 = reset_copy[COPY_SHIM1];
  wire rst_fwd = reset_copy[COPY_FWD];
  wire compute_rst_shim0 = reset_copy[COPY_COMPUTE_SHIM0];
  wire compute_rst_shim1 = reset_copy[COPY_COMPUTE_SHIM1];
  wire compute_rst_local = reset_copy[COPY_COMPUTE_LOCAL];
  wire compute_rst_gates = reset_copy[COPY_COMPUTE_GATES];

  assign compute_rst  = reset_copy[COPY_COMPUTE_CORE+:`DBF_COMPUTE_RESETS];
  assign retained_rst = reset_copy[COPY_RETAINED_CORE+:`DBF_RETAINED_RESETS];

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

  // isolation of the compute domain
  localparam MEM_REQUEST_W = `DBF_AXI_ID_W + `DBF_ADDR_W + `DBF_AXI_LEN_W;
  localparam MEM_ISO_W = 2 * MEM_REQUEST_W + `DBF_AXI_DATA_W + `DBF_AXI_STRB_W + 6;
  localparam XCH_ISO_W = `DBF_XCH_DATA_W + `DBF_XCH_ID_W + `DBF_XCH_USER_W + `DBF_XCH_ID_W + `DBF_TAG_W + 5;
  localparam KEPT_W = 2 * RINGS * INDEX_W + RINGS * `DBF_STATUS_W + RINGS + INDEX_W;
  localparam STATUS_ISO_W = RINGS + 3 + 2 + `DBF_ADDR_W + 7 + 2 * NUM_UNITS;

  wire [      RINGS*INDEX_W-1:0] ring_head;
  wire [              RINGS-1:0] ring_halted;
  wire [RINGS*`DBF_STATUS_W-1:0] ring_fail_status;
  wire [      RINGS*INDEX_W-1:0] ring_fail_index;
  wire [              RINGS-1:0] ring_in_window;
  wire [            INDEX_W-1:0] cpl_tail;
  wire                           evt_cpl_written;
  wire                           evt_ring_halt;
  wire                           evt_cpl_error;
  wire [                    1:0] evt_cpl_error_resp;
  wire [        `DBF_ADDR_W-1:0] evt_cpl_error_addr;
  wire                           cp_idle;
  wire [                    6:0] window_count;
  wire [          NUM_UNITS-1:0] unit_lookahead;
  wire [          NUM_UNITS-1:0] unit_busy;

  dbf_iso_clamp #(
      .WIDTH(KEPT_W)
  ) u_iso_kept (
      .iso(pwr_iso_req),
      .d({
        core_ring_head, core_ring_halted, core_ring_fail_status, core_ring_fail_index, core_cpl_tail
      }),
      .q({ring_head, ring_halted, ring_fail_status, ring_fail_index, cpl_tail})
  );

  dbf_iso_clamp #(
      .WIDTH(STATUS_ISO_W)
  ) u_iso_status (
      .iso(pwr_iso_req),
      .d({
        core_ring_in_window,
        core_evt_cpl_written,
        core_evt_ring_halt,
        core_evt_cpl_error,
        core_evt_cpl_error_resp,
        core_evt_cpl_error_addr,
        core_window_count,
        core_unit_lookahead,
        core_unit_busy
      }),
      .q({
        ring_in_window,
        evt_cpl_written,
        evt_ring_halt,
        evt_cpl_error,
        evt_cpl_error_resp,
        evt_cpl_error_addr,
        window_count,
        unit_lookahead,
        unit_busy
      })
  );

  // an isolated command processor reads as idle, as it was when the drain finished
  dbf_iso_clamp #(
      .WIDTH      (1),
      .CLAMP_VALUE(1'b1)
  ) u_iso_idle (
      .iso(pwr_iso_req),
      .d  (core_cp_idle),
      .q  (cp_idle)
  );

  wire mem0_awvalid;
  wire [`DBF_AXI_ID_W-1:0] mem0_awid;
  wire [`DBF_ADDR_W-1:0] mem0_awaddr;
  wire [`DBF_AXI_LEN_W-1:0] mem0_awlen;
  wire mem0_wvalid;
  wire [`DBF_AXI_DATA_W-1:0] mem0_wdata;
  wire [`DBF_AXI_STRB_W-1:0] mem0_wstrb;
  wire mem0_wlast;
  wire mem0_bready;
  wire mem0_arvalid;
  wire [`DBF_AXI_ID_W-1:0] mem0_arid;
  wire [`DBF_ADDR_W-1:0] mem0_araddr;
  wire [`DBF_AXI_LEN_W-1:0] mem0_arlen;
  wire mem0_rready;

  dbf_iso_clamp #(
      .WIDTH(MEM_ISO_W)
  ) u_iso_mem0 (
      .iso(pwr_iso_req),
      .d({
        s0_axi_awvalid,
        s0_axi_awid,
        s0_axi_awaddr,
        s0_axi_awlen,
        s0_axi_wvalid,
        s0_axi_wdata,
        s0_axi_wstrb,
        s0_axi_wlast,
        s0_axi_bready,
        s0_axi_arvalid,
        s0_axi_arid,
        s0_axi_araddr,
        s0_axi_arlen,
        s0_axi_rready
      }),
      .q({
        mem0_awvalid,
        mem0_awid,
        mem0_awaddr,
        mem0_awlen,
        mem0_wvalid,
        mem0_wdata,
        mem0_wstrb,
        mem0_wlast,
        mem0_bready,
        mem0_arvalid,
        mem0_arid,
        mem0_araddr,
        mem0_arlen,
        mem0_rready
      })
  );

  wire mem1_awvalid;
  wire [`DBF_AXI_ID_W-1:0] mem1_awid;
  wire [`DBF_ADDR_W-1:0] mem1_awaddr;
  wire [`DBF_AXI_LEN_W-1:0] mem1_awlen;
  wire mem1_wvalid;
  wire [`DBF_AXI_DATA_W-1:0] mem1_wdata;
  wire [`DBF_AXI_STRB_W-1:0] mem1_wstrb;
  wire mem1_wlast;
  wire mem1_bready;
  wire mem1_arvalid;
  wire [`DBF_AXI_ID_W-1:0] mem1_arid;
  wire [`DBF_ADDR_W-1:0] mem1_araddr;
  wire [`DBF_AXI_LEN_W-1:0] mem1_arlen;
  wire mem1_rready;

  dbf_iso_clamp #(
      .WIDTH(MEM_ISO_W)
  ) u_iso_mem1 (
      .iso(pwr_iso_req),
      .d({
        s1_axi_awvalid,
        s1_axi_awid,
        s1_axi_awaddr,
        s1_axi_awlen,
        s1_axi_wvalid,
        s1_axi_wdata,
        s1_axi_wstrb,
        s1_axi_wlast,
        s1_axi_bready,
        s1_axi_arvalid,
        s1_axi_arid,
        s1_axi_araddr,
        s1_axi_arlen,
        s1_axi_rready
      }),
      .q({
        mem1_awvalid,
        mem1_awid,
        mem1_awaddr,
        mem1_awlen,
        mem1_wvalid,
        mem1_wdata,
        mem1_wstrb,
        mem1_wlast,
        mem1_bready,
        mem1_arvalid,
        mem1_arid,
        mem1_araddr,
        mem1_arlen,
        mem1_rready
      })
  );

  wire                       xch_out_tvalid;
  wire [`DBF_XCH_DATA_W-1:0] xch_out_tdata;
  wire                       xch_out_tlast;
  wire [  `DBF_XCH_ID_W-1:0] xch_out_tdest;
  wire [`DBF_XCH_USER_W-1:0] xch_out_tuser;
  wire                       xch_in_tready;
  wire                       xch_recv_number_step;
  wire [  `DBF_XCH_ID_W-1:0] xch_cts_peer;
  wire [     `DBF_TAG_W-1:0] xch_cts_tag;
  wire                       xch_cts_take;

  dbf_iso_clamp #(
      .WIDTH(XCH_ISO_W)
  ) u_iso_xch (
      .iso(pwr_iso_req),
      .d({
        s_local_tvalid,
        s_local_tdata,
        s_local_tlast,
        s_local_tdest,
        s_local_tuser,
        m_local_tready,
        core_xch_recv_number_step,
        core_xch_cts_peer,
        core_xch_cts_tag,
        core_xch_cts_take
      }),
      .q({
        xch_out_tvalid,
        xch_out_tdata,
        xch_out_tlast,
        xch_out_tdest,
        xch_out_tuser,
        xch_in_tready,
        xch_recv_number_step,
        xch_cts_peer,
        xch_cts_tag,
        xch_cts_take
      })
  );

  // The ring positions and halt status are retained in the compute domain but
  // read by the register file and qactive while it is off. The last value
  // seen before isolation is kept here and shown in its place.
  reg [KEPT_W-1:0] kept_reg;
  wire [KEPT_W-1:0] kept_live = {
    ring_head, ring_halted, ring_fail_status, ring_fail_index, cpl_tail
  };
  wire [KEPT_W-1:0] kept_view = pwr_iso_req ? kept_reg : kept_live;
  wire kept_clk;

  dbf_clock_gate u_kept_gate (
      .clk_in     (clk),
      .enable     (rst_kept || !pwr_iso_req),
      .test_enable(1'b0),
      .clk_out    (kept_clk)
  );

  always @(posedge kept_clk) begin
    if (rst_kept) begin
      kept_reg <= {KEPT_W{1'b0}};
    end else if (!pwr_iso_req) begin
      kept_reg <= kept_live;
    end
  end

  wire [      RINGS*INDEX_W-1:0] ring_head_kept;
  wire [              RINGS-1:0] ring_halted_kept;
  wire [RINGS*`DBF_STATUS_W-1:0] ring_fail_status_kept;
  wire [      RINGS*INDEX_W-1:0] ring_fail_index_kept;
  wire [            INDEX_W-1:0] cpl_tail_kept;

  assign {ring_head_kept, ring_halted_kept, ring_fail_status_kept, ring_fail_index_kept, cpl_tail_kept} =
      kept_view;

  // power manager and register file
  wire       cluster_clock_enable;
  wire [1:0] shim_clear;
  wire [1:0] shim_idle;
  wire       xch_pending;

  dbf_pmr #(
      .LANES        (LANES),
      .BANK_DEPTH   (BANK_DEPTH),
      .NUM_MODULI   (NUM_MODULI),
      .WINDOW_DEPTH (WINDOW_DEPTH),
      .UNITS_PRESENT(UNITS_PRESENT)
  ) u_pmr (
      .clk                 (clk),
      .rst                 (rst_pmr),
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
      .ring_head           (ring_head_kept),
      .ring_halted         (ring_halted_kept),
      .ring_fail_status    (ring_fail_status_kept),
      .ring_fail_index     (ring_fail_index_kept),
      .ring_in_window      (ring_in_window),
      .cpl_tail            (cpl_tail_kept),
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
      .compute_hold_next   (compute_hold_next),
      .retained_hold_next  (retained_hold_next),
      .compute_rst         (compute_rst_gates),
      .shim_clear          (shim_clear),
      .axi_idle            (shim_idle),
      .xch_pending         (xch_pending),
      .cfg_xch_timeout     (cfg_xch_timeout)
  );

  // cluster clock gate
  dbf_clock_gate u_cluster_gate (
      .clk_in     (clk),
      .enable     (cluster_clock_enable),
      .test_enable(1'b0),
      .clk_out    (clk_compute)
  );

  // memory port shims
  dbf_mem_shim u_shim0 (
      .clk          (clk),
      .rst          (rst_shim0),
      .compute_rst  (compute_rst_shim0),
      .s_axi_awvalid(mem0_awvalid),
      .s_axi_awready(s0_axi_awready),
      .s_axi_awid   (mem0_awid),
      .s_axi_awaddr (mem0_awaddr),
      .s_axi_awlen  (mem0_awlen),
      .s_axi_wvalid (mem0_wvalid),
      .s_axi_wready (s0_axi_wready),
      .s_axi_wdata  (mem0_wdata),
      .s_axi_wstrb  (mem0_wstrb),
      .s_axi_wlast  (mem0_wlast),
      .s_axi_bvalid (s0_axi_bvalid),
      .s_axi_bready (mem0_bready),
      .s_axi_bid    (s0_axi_bid),
      .s_axi_bresp  (s0_axi_bresp),
      .s_axi_arvalid(mem0_arvalid),
      .s_axi_arready(s0_axi_arready),
      .s_axi_arid   (mem0_arid),
      .s_axi_araddr (mem0_araddr),
      .s_axi_arlen  (mem0_arlen),
      .s_axi_rvalid (s0_axi_rvalid),
      .s_axi_rready (mem0_rready),
      .s_axi_rid    (s0_axi_rid),
      .s_axi_rdata  (s0_axi_rdata),
      .s_axi_rresp  (s0_axi_rresp),
      .s_axi_rlast  (s0_axi_rlast),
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
      .rst          (rst_shim1),
      .compute_rst  (compute_rst_shim1),
      .s_axi_awvalid(mem1_awvalid),
      .s_axi_awready(s1_axi_awready),
      .s_axi_awid   (mem1_awid),
      .s_axi_awaddr (mem1_awaddr),
      .s_axi_awlen  (mem1_awlen),
      .s_axi_wvalid (mem1_wvalid),
      .s_axi_wready (s1_axi_wready),
      .s_axi_wdata  (mem1_wdata),
      .s_axi_wstrb  (mem1_wstrb),
      .s_axi_wlast  (mem1_wlast),
      .s_axi_bvalid (s1_axi_bvalid),
      .s_axi_bready (mem1_bready),
      .s_axi_bid    (s1_axi_bid),
      .s_axi_bresp  (s1_axi_bresp),
      .s_axi_arvalid(mem1_arvalid),
      .s_axi_arready(s1_axi_arready),
      .s_axi_arid   (mem1_arid),
      .s_axi_araddr (mem1_araddr),
      .s_axi_arlen  (mem1_arlen),
      .s_axi_rvalid (s1_axi_rvalid),
      .s_axi_rready (mem1_rready),
      .s_axi_rid    (s1_axi_rid),
      .s_axi_rdata  (s1_axi_rdata),
      .s_axi_rresp  (s1_axi_rresp),
      .s_axi_rlast  (s1_axi_rlast),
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


  // exchange forwarding, always on

  // The unit takes and offers beats only while its clock runs and its
  // domain is out of reset. Otherwise the forwarder discards its data.
  wire xch_local_open = cluster_clock_enable && unit_clock_ready[`DBF_UNIT_XCH] && !compute_rst_local;

  dbf_xch_fwd #(
      .LOCAL_PRESENT(1)
  ) u_xch_fwd (
      .clk             (clk),
      .rst             (rst_fwd),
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
      .m_local_tvalid  (m_local_tvalid),
      .m_local_tready  (xch_in_tready),
      .m_local_tdata   (m_local_tdata),
      .m_local_tlast   (m_local_tlast),
      .m_local_tid     (m_local_tid),
      .m_local_tuser   (m_local_tuser),
      .s_local_tvalid  (xch_out_tvalid),
      .s_local_tready  (s_local_tready),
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
