`include "dbf_defs.vh"

module dbf_cluster_core #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter ARRAY_ROWS = `DBF_ARRAY_ROWS_FULL,
    parameter ARRAY_COLS = `DBF_ARRAY_COLS_FULL,
    parameter ROWREG_DEPTH = `DBF_ROWREG_DEPTH_FULL,
    parameter NUM_MODULI = `DBF_NUM_MODULI_FULL,
    parameter WINDOW_DEPTH = `DBF_WINDOW_DEPTH_FULL,
    parameter [`DBF_NUM_UNITS-1:0] UNITS_PRESENT = {`DBF_NUM_UNITS{1'b1}}
) (
    input wire                            clk_compute,
    input wire [ `DBF_COMPUTE_RESETS-1:0] compute_rst,
    input wire [`DBF_RETAINED_RESETS-1:0] retained_rst,

    // register file
    input  wire                                        cfg_fetch_enable,
    input  wire [      `DBF_NUM_RINGS*`DBF_ADDR_W-1:0] cfg_ring_base,
    input  wire [                `DBF_NUM_RINGS*5-1:0] cfg_ring_size,
    input  wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] cfg_ring_tail,
    input  wire [                  `DBF_NUM_RINGS-1:0] cfg_ring_enable,
    input  wire [                  `DBF_NUM_RINGS-1:0] cfg_ring_size_write,
    input  wire [                  `DBF_NUM_RINGS-1:0] ring_resume_valid,
    input  wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] ring_resume_index,
    input  wire [                     `DBF_ADDR_W-1:0] cfg_cpl_base,
    input  wire [                                 4:0] cfg_cpl_size,
    input  wire [               `DBF_RING_INDEX_W-1:0] cfg_cpl_head,
    input  wire                                        cfg_cpl_size_write,
    input  wire [                                31:0] cfg_xch_timeout,
    input  wire                                        sleep_enable,
    output wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] ring_head,
    output wire [                  `DBF_NUM_RINGS-1:0] ring_halted,
    output wire [    `DBF_NUM_RINGS*`DBF_STATUS_W-1:0] ring_fail_status,
    output wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] ring_fail_index,
    output wire [                  `DBF_NUM_RINGS-1:0] ring_in_window,
    output wire [               `DBF_RING_INDEX_W-1:0] cpl_tail,
    output wire                                        evt_cpl_written,
    output wire                                        evt_ring_halt,
    output wire                                        evt_cpl_error,
    output wire [                                 1:0] evt_cpl_error_resp,
    output wire [                     `DBF_ADDR_W-1:0] evt_cpl_error_addr,
    output wire                                        cp_idle,
    output wire [                                 6:0] window_count,

    // clock gates
    output wire [`DBF_NUM_UNITS-1:0] unit_lookahead,
    output wire [`DBF_NUM_UNITS-1:0] unit_busy,
    input  wire [`DBF_NUM_UNITS-1:0] unit_clock_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the command processor and memory unit run on the compute clock
    input  wire [`DBF_NUM_UNITS-1:0] unit_clock_enable,
    /* verilator lint_on UNUSEDSIGNAL */

    // memory master 0, to its port shim
    output wire                       m0_axi_awvalid,
    input  wire                       m0_axi_awready,
    output wire [  `DBF_AXI_ID_W-1:0] m0_axi_awid,
    output wire [    `DBF_ADDR_W-1:0] m0_axi_awaddr,
    output wire [ `DBF_AXI_LEN_W-1:0] m0_axi_awlen,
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
    input  wire                       m0_axi_rvalid,
    output wire                       m0_axi_rready,
    input  wire [  `DBF_AXI_ID_W-1:0] m0_axi_rid,
    input  wire [`DBF_AXI_DATA_W-1:0] m0_axi_rdata,
    input  wire [                1:0] m0_axi_rresp,
    input  wire                       m0_axi_rlast,

    // memory master 1, to its port shim
    output wire                       m1_axi_awvalid,
    input  wire                       m1_axi_awready,
    output wire [  `DBF_AXI_ID_W-1:0] m1_axi_awid,
    output wire [    `DBF_ADDR_W-1:0] m1_axi_awaddr,
    output wire [ `DBF_AXI_LEN_W-1:0] m1_axi_awlen,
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
    input  wire                       m1_axi_rvalid,
    output wire                       m1_axi_rready,
    input  wire [  `DBF_AXI_ID_W-1:0] m1_axi_rid,
    input  wire [`DBF_AXI_DATA_W-1:0] m1_axi_rdata,
    input  wire [                1:0] m1_axi_rresp,
    input  wire                       m1_axi_rlast,

    // exchange unit, to the forwarder
    output wire                           m_local_tvalid,
    input  wire                           m_local_tready,
    output wire [    `DBF_XCH_DATA_W-1:0] m_local_tdata,
    output wire                           m_local_tlast,
    output wire [      `DBF_XCH_ID_W-1:0] m_local_tdest,
    output wire [    `DBF_XCH_USER_W-1:0] m_local_tuser,
    input  wire                           s_local_tvalid,
    output wire                           s_local_tready,
    input  wire [    `DBF_XCH_DATA_W-1:0] s_local_tdata,
    input  wire                           s_local_tlast,
    input  wire [      `DBF_XCH_ID_W-1:0] s_local_tid,
    input  wire [    `DBF_XCH_USER_W-1:0] s_local_tuser,
    output wire                           xch_recv_number_step,
    input  wire [`DBF_XCH_RECV_NUM_W-1:0] xch_recv_number,
    output wire [      `DBF_XCH_ID_W-1:0] xch_cts_peer,
    output wire [         `DBF_TAG_W-1:0] xch_cts_tag,
    input  wire                           xch_cts_hit,
    input  wire [`DBF_XCH_RECV_NUM_W-1:0] xch_cts_number,
    output wire                           xch_cts_take
);

  localparam LOG_L = $clog2(LANES);
  localparam ROW_W = $clog2(BANK_DEPTH);
  localparam DATA_W = 32 * LANES;
  localparam NUM_UNITS = `DBF_NUM_UNITS;
  localparam CLIENTS = `DBF_SPM_CLIENTS;
  localparam LOOKUPS = 5;
  localparam MOD_W = `DBF_MOD_INDEX_W;
  localparam integer FIRST_GATED_UNIT = {{(32 - `DBF_UNIT_W) {1'b0}}, `DBF_UNIT_NTT};

  // reset copies by block
  localparam RESET_CP = 0;
  localparam RESET_SPM = 1;
  localparam RESET_TCU = 2;
  localparam RESET_MEM = 3;
  localparam RESET_SWITCH = 4;
  localparam RESET_NTT = 5;
  localparam RESET_EWU = 6;
  localparam RESET_MSA = 7;
  localparam RESET_KXU = 8;
  localparam RESET_AUT = 9;
  localparam RESET_P2U = 10;
  localparam RESET_XCH = 11;
  localparam RETAINED_CP = 0;
  localparam RETAINED_TCU = 1;
  localparam RETAINED_NTT = 2;

  // unit clock gates
  wire [NUM_UNITS-1:FIRST_GATED_UNIT] unit_clk;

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
  wire                               preview_valid;
  wire [            `DBF_SLOT_W-1:0] preview_slot;
  wire [           `DBF_INSTR_W-1:0] preview_instr;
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
      .rst                 (compute_rst[RESET_CP]),
      .retained_rst        (retained_rst[RETAINED_CP]),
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
      .m_preview_valid     (preview_valid),
      .m_preview_slot      (preview_slot),
      .m_preview_instr     (preview_instr),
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
  reg  [       CLIENTS-1:0] wake;

  // Every bank wakes while a unit has an instruction at the head of its window
  // queue, at least three cycles before issue, and stays awake while the unit
  // holds it. Requests of a unit fall in that span, however long it waits
  // between them.
  always @(*) begin
    wake = {CLIENTS{1'b0}};
    wake[`DBF_CLIENT_NTT] = unit_lookahead[`DBF_UNIT_NTT] || unit_busy[`DBF_UNIT_NTT];
    wake[`DBF_CLIENT_MSA] = unit_lookahead[`DBF_UNIT_MSA] || unit_busy[`DBF_UNIT_MSA];
    wake[`DBF_CLIENT_EWU] = unit_lookahead[`DBF_UNIT_EWU] || unit_busy[`DBF_UNIT_EWU];
    wake[`DBF_CLIENT_AUT] = unit_lookahead[`DBF_UNIT_AUT] || unit_busy[`DBF_UNIT_AUT];
    wake[`DBF_CLIENT_P2U] = unit_lookahead[`DBF_UNIT_P2U] || unit_busy[`DBF_UNIT_P2U];
    wake[`DBF_CLIENT_XCH] = unit_lookahead[`DBF_UNIT_XCH] || unit_busy[`DBF_UNIT_XCH];
    wake[`DBF_CLIENT_KXU] = unit_lookahead[`DBF_UNIT_KXU] || unit_busy[`DBF_UNIT_KXU];
    wake[`DBF_CLIENT_MEM] = unit_lookahead[`DBF_UNIT_MEM] || unit_busy[`DBF_UNIT_MEM];
  end

  dbf_spm #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_spm (
      .clk           (clk_compute),
      .rst           (compute_rst[RESET_SPM]),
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
      .s_wake        (wake),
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
      .rst                (compute_rst[RESET_TCU]),
      .retained_rst       (retained_rst[RETAINED_TCU]),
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


  // memory unit
  dbf_mem #(
      .LANES       (LANES),
      .BANK_DEPTH  (BANK_DEPTH),
      .WINDOW_DEPTH(WINDOW_DEPTH)
  ) u_mem (
      .clk              (clk_compute),
      .rst              (compute_rst[RESET_MEM]),
      .s_issue_valid    (issue_valid[`DBF_UNIT_MEM]),
      .s_issue_ready    (issue_ready[`DBF_UNIT_MEM]),
      .s_issue_instr    (issue_instr[`DBF_UNIT_MEM*`DBF_INSTR_W+:`DBF_INSTR_W]),
      .s_issue_slot     (issue_slot[`DBF_UNIT_MEM*`DBF_SLOT_W+:`DBF_SLOT_W]),
      .s_issue_chain_in (issue_chain_in[`DBF_UNIT_MEM]),
      .s_issue_chain_out(issue_chain_out[`DBF_UNIT_MEM]),
      .s_preview_valid  (preview_valid),
      .s_preview_slot   (preview_slot),
      .s_preview_instr  (preview_instr),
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
      .m0_axi_awvalid   (m0_axi_awvalid),
      .m0_axi_awready   (m0_axi_awready),
      .m0_axi_awid      (m0_axi_awid),
      .m0_axi_awaddr    (m0_axi_awaddr),
      .m0_axi_awlen     (m0_axi_awlen),
      .m0_axi_wvalid    (m0_axi_wvalid),
      .m0_axi_wready    (m0_axi_wready),
      .m0_axi_wdata     (m0_axi_wdata),
      .m0_axi_wstrb     (m0_axi_wstrb),
      .m0_axi_wlast     (m0_axi_wlast),
      .m0_axi_bvalid    (m0_axi_bvalid),
      .m0_axi_bready    (m0_axi_bready),
      .m0_axi_bid       (m0_axi_bid),
      .m0_axi_bresp     (m0_axi_bresp),
      .m0_axi_arvalid   (m0_axi_arvalid),
      .m0_axi_arready   (m0_axi_arready),
      .m0_axi_arid      (m0_axi_arid),
      .m0_axi_araddr    (m0_axi_araddr),
      .m0_axi_arlen     (m0_axi_arlen),
      .m0_axi_rvalid    (m0_axi_rvalid),
      .m0_axi_rready    (m0_axi_rready),
      .m0_axi_rid       (m0_axi_rid),
      .m0_axi_rdata     (m0_axi_rdata),
      .m0_axi_rresp     (m0_axi_rresp),
      .m0_axi_rlast     (m0_axi_rlast),
      .m1_axi_awvalid   (m1_axi_awvalid),
      .m1_axi_awready   (m1_axi_awready),
      .m1_axi_awid      (m1_axi_awid),
      .m1_axi_awaddr    (m1_axi_awaddr),
      .m1_axi_awlen     (m1_axi_awlen),
      .m1_axi_wvalid    (m1_axi_wvalid),
      .m1_axi_wready    (m1_axi_wready),
      .m1_axi_wdata     (m1_axi_wdata),
      .m1_axi_wstrb     (m1_axi_wstrb),
      .m1_axi_wlast     (m1_axi_wlast),
      .m1_axi_bvalid    (m1_axi_bvalid),
      .m1_axi_bready    (m1_axi_bready),
      .m1_axi_bid       (m1_axi_bid),
      .m1_axi_bresp     (m1_axi_bresp),
      .m1_axi_arvalid   (m1_axi_arvalid),
      .m1_axi_arready   (m1_axi_arready),
      .m1_axi_arid      (m1_axi_arid),
      .m1_axi_araddr    (m1_axi_araddr),
      .m1_axi_arlen     (m1_axi_arlen),
      .m1_axi_rvalid    (m1_axi_rvalid),
      .m1_axi_rready    (m1_axi_rready),
      .m1_axi_rid       (m1_axi_rid),
      .m1_axi_rdata     (m1_axi_rdata),
      .m1_axi_rresp     (m1_axi_rresp),
      .m1_axi_rlast     (m1_axi_rlast)
  );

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
      .rst                 (compute_rst[RESET_SWITCH]),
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
      .rst                (compute_rst[RESET_NTT]),
      .retained_rst       (retained_rst[RETAINED_NTT]),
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
      .rst              (compute_rst[RESET_EWU]),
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
      .rst              (compute_rst[RESET_MSA]),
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
      .rst              (compute_rst[RESET_KXU]),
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
      .rst              (compute_rst[RESET_AUT]),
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
      .rst              (compute_rst[RESET_P2U]),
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
  dbf_xch #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_xch (
      .clk             (clk_xch),
      .rst             (compute_rst[RESET_XCH]),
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
      .m_local_tvalid  (m_local_tvalid),
      .m_local_tready  (m_local_tready),
      .m_local_tdata   (m_local_tdata),
      .m_local_tlast   (m_local_tlast),
      .m_local_tdest   (m_local_tdest),
      .m_local_tuser   (m_local_tuser),
      .s_local_tvalid  (s_local_tvalid),
      .s_local_tready  (s_local_tready),
      .s_local_tdata   (s_local_tdata),
      .s_local_tlast   (s_local_tlast),
      .s_local_tid     (s_local_tid),
      .s_local_tuser   (s_local_tuser),
      .recv_number_step(xch_recv_number_step),
      .recv_number     (xch_recv_number),
      .cts_peer        (xch_cts_peer),
      .cts_tag         (xch_cts_tag),
      .cts_hit         (xch_cts_hit),
      .cts_number      (xch_cts_number),
      .cts_take        (xch_cts_take)
  );


endmodule
