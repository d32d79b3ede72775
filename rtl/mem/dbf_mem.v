`include "dbf_defs.vh"

module dbf_mem #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter WINDOW_DEPTH = `DBF_WINDOW_DEPTH_FULL,
    parameter ROW_W = $clog2(BANK_DEPTH),
    parameter LOG_L = $clog2(LANES),
    parameter DATA_W = `DBF_WORD_W * LANES
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        s_issue_valid,
    output wire                        s_issue_ready,
    input  wire [    `DBF_INSTR_W-1:0] s_issue_instr,
    input  wire [     `DBF_SLOT_W-1:0] s_issue_slot,
    input  wire                        s_issue_chain_in,
    input  wire                        s_issue_chain_out,
    input  wire                        s_preview_valid,
    input  wire [     `DBF_SLOT_W-1:0] s_preview_slot,
    input  wire [    `DBF_INSTR_W-1:0] s_preview_instr,
    output wire                        m_done_valid,
    input  wire                        m_done_ready,
    output wire [     `DBF_SLOT_W-1:0] m_done_slot,
    output wire [   `DBF_STATUS_W-1:0] m_done_status,
    output wire                        m_rd_req_valid,
    input  wire                        m_rd_req_ready,
    output wire [           ROW_W-1:0] m_rd_req_row,
    output wire                        m_rd_req_mode,
    output wire [           LOG_L-1:0] m_rd_req_k,
    output wire [           LOG_L-1:0] m_rd_req_c,
    output wire                        m_rd_req_boost,
    input  wire                        s_rd_rsp_valid,
    input  wire [          DATA_W-1:0] s_rd_rsp_data,
    output wire                        m_wr_req_valid,
    input  wire                        m_wr_req_ready,
    output wire [           ROW_W-1:0] m_wr_req_row,
    output wire                        m_wr_req_mode,
    output wire [           LOG_L-1:0] m_wr_req_k,
    output wire [           LOG_L-1:0] m_wr_req_c,
    output wire [           LANES-1:0] m_wr_req_mask,
    output wire [          DATA_W-1:0] m_wr_req_data,
    input  wire                        s_fetch_req_valid,
    output wire                        s_fetch_req_ready,
    input  wire [     `DBF_ADDR_W-1:0] s_fetch_req_addr,
    input  wire [                 3:0] s_fetch_req_beats,
    output wire                        m_fetch_rsp_valid,
    input  wire                        m_fetch_rsp_ready,
    output wire [ `DBF_AXI_DATA_W-1:0] m_fetch_rsp_data,
    output wire                        m_fetch_rsp_last,
    output wire [                 1:0] m_fetch_rsp_resp,
    input  wire                        s_cpl_req_valid,
    output wire                        s_cpl_req_ready,
    input  wire [     `DBF_ADDR_W-1:0] s_cpl_req_addr,
    input  wire [      `DBF_CPL_W-1:0] s_cpl_req_data,
    output wire                        m_cpl_rsp_valid,
    output wire [                 1:0] m_cpl_rsp_resp,
    output wire                        m_mod_valid,
    input  wire                        m_mod_ready,
    output wire [`DBF_MOD_INDEX_W-1:0] m_mod_index,
    output wire [     `DBF_WORD_W-1:0] m_mod_q,
    output wire [     `DBF_WORD_W-1:0] m_mod_root,
    output wire [     `DBF_WORD_W-1:0] m_mod_root_inv,
    input  wire                        s_mod_done,
    input  wire [   `DBF_STATUS_W-1:0] s_mod_status,
    output wire                        m0_axi_awvalid,
    input  wire                        m0_axi_awready,
    output wire [   `DBF_AXI_ID_W-1:0] m0_axi_awid,
    output wire [     `DBF_ADDR_W-1:0] m0_axi_awaddr,
    output wire [  `DBF_AXI_LEN_W-1:0] m0_axi_awlen,
    output wire                        m0_axi_wvalid,
    input  wire                        m0_axi_wready,
    output wire [ `DBF_AXI_DATA_W-1:0] m0_axi_wdata,
    output wire [ `DBF_AXI_STRB_W-1:0] m0_axi_wstrb,
    output wire                        m0_axi_wlast,
    input  wire                        m0_axi_bvalid,
    output wire                        m0_axi_bready,
    input  wire [   `DBF_AXI_ID_W-1:0] m0_axi_bid,
    input  wire [                 1:0] m0_axi_bresp,
    output wire                        m0_axi_arvalid,
    input  wire                        m0_axi_arready,
    output wire [   `DBF_AXI_ID_W-1:0] m0_axi_arid,
    output wire [     `DBF_ADDR_W-1:0] m0_axi_araddr,
    output wire [  `DBF_AXI_LEN_W-1:0] m0_axi_arlen,
    input  wire                        m0_axi_rvalid,
    output wire                        m0_axi_rready,
    input  wire [   `DBF_AXI_ID_W-1:0] m0_axi_rid,
    input  wire [ `DBF_AXI_DATA_W-1:0] m0_axi_rdata,
    input  wire [                 1:0] m0_axi_rresp,
    input  wire                        m0_axi_rlast,
    output wire                        m1_axi_awvalid,
    input  wire                        m1_axi_awready,
    output wire [   `DBF_AXI_ID_W-1:0] m1_axi_awid,
    output wire [     `DBF_ADDR_W-1:0] m1_axi_awaddr,
    output wire [  `DBF_AXI_LEN_W-1:0] m1_axi_awlen,
    output wire                        m1_axi_wvalid,
    input  wire                        m1_axi_wready,
    output wire [ `DBF_AXI_DATA_W-1:0] m1_axi_wdata,
    output wire [ `DBF_AXI_STRB_W-1:0] m1_axi_wstrb,
    output wire                        m1_axi_wlast,
    input  wire                        m1_axi_bvalid,
    output wire                        m1_axi_bready,
    input  wire [   `DBF_AXI_ID_W-1:0] m1_axi_bid,
    input  wire [                 1:0] m1_axi_bresp,
    output wire                        m1_axi_arvalid,
    input  wire                        m1_axi_arready,
    output wire [   `DBF_AXI_ID_W-1:0] m1_axi_arid,
    output wire [     `DBF_ADDR_W-1:0] m1_axi_araddr,
    output wire [  `DBF_AXI_LEN_W-1:0] m1_axi_arlen,
    input  wire                        m1_axi_rvalid,
    output wire                        m1_axi_rready,
    input  wire [   `DBF_AXI_ID_W-1:0] m1_axi_rid,
    input  wire [ `DBF_AXI_DATA_W-1:0] m1_axi_rdata,
    input  wire [                 1:0] m1_axi_rresp,
    input  wire                        m1_axi_rlast
);

  localparam INSTR_DEPTH = 8;
  localparam INSTR_W = 3;
  localparam BEATS_PER_ROW = DATA_W / `DBF_AXI_DATA_W;
  localparam SEG_LANES = `DBF_AXI_DATA_W / `DBF_WORD_W;

  // burst descriptors
  wire [                1:0] rdesc_valid;
  wire [                1:0] rdesc_ready;
  wire [    `DBF_ADDR_W-1:0] rdesc_addr;
  wire [                3:0] rdesc_len;
  wire [          ROW_W-1:0] rdesc_row;
  wire [        INSTR_W-1:0] rdesc_instr;
  wire [                1:0] wdesc_valid;
  wire [                1:0] wdesc_ready;
  wire [    `DBF_ADDR_W-1:0] wdesc_addr;
  wire [                3:0] wdesc_len;
  wire [          ROW_W-1:0] wdesc_row;
  wire [        INSTR_W-1:0] wdesc_instr;

  // engine reports, read engines first
  wire [                3:0] burst_done;
  wire [      4*INSTR_W-1:0] burst_instr;
  wire [                3:0] error;
  wire [      4*INSTR_W-1:0] error_instr;
  wire [                7:0] error_resp;

  // modulus record read
  wire                       rec_req_valid;
  wire                       rec_req_ready;
  wire [    `DBF_ADDR_W-1:0] rec_req_addr;
  wire                       rec_valid;
  wire [`DBF_AXI_DATA_W-1:0] rec_data;
  wire [                1:0] rec_resp;

  dbf_mem_ctrl #(
      .LANES        (LANES),
      .BANK_DEPTH   (BANK_DEPTH),
      .WINDOW_DEPTH (WINDOW_DEPTH),
      .INSTR_DEPTH  (INSTR_DEPTH),
      .INSTR_W      (INSTR_W),
      .ROW_W        (ROW_W),
      .BEATS_PER_ROW(BEATS_PER_ROW)
  ) u_ctrl (
      .clk            (clk),
      .rst            (rst),
      .s_issue_valid  (s_issue_valid),
      .s_issue_ready  (s_issue_ready),
      .s_issue_instr  (s_issue_instr),
      .s_issue_slot   (s_issue_slot),
      .s_preview_valid(s_preview_valid),
      .s_preview_slot (s_preview_slot),
      .s_preview_instr(s_preview_instr),
      .m_done_valid   (m_done_valid),
      .m_done_ready   (m_done_ready),
      .m_done_slot    (m_done_slot),
      .m_done_status  (m_done_status),
      .m_rdesc_valid  (rdesc_valid),
      .m_rdesc_ready  (rdesc_ready),
      .m_rdesc_addr   (rdesc_addr),
      .m_rdesc_len    (rdesc_len),
      .m_rdesc_row    (rdesc_row),
      .m_rdesc_instr  (rdesc_instr),
      .m_wdesc_valid  (wdesc_valid),
      .m_wdesc_ready  (wdesc_ready),
      .m_wdesc_addr   (wdesc_addr),
      .m_wdesc_len    (wdesc_len),
      .m_wdesc_row    (wdesc_row),
      .m_wdesc_instr  (wdesc_instr),
      .s_burst_done   (burst_done),
      .s_burst_instr  (burst_instr),
      .s_error        (error),
      .s_error_instr  (error_instr),
      .s_error_resp   (error_resp),
      .m_rec_valid    (rec_req_valid),
      .m_rec_ready    (rec_req_ready),
      .m_rec_addr     (rec_req_addr),
      .s_rec_valid    (rec_valid),
      .s_rec_data     (rec_data),
      .s_rec_resp     (rec_resp),
      .m_mod_valid    (m_mod_valid),
      .m_mod_ready    (m_mod_ready),
      .m_mod_index    (m_mod_index),
      .m_mod_q        (m_mod_q),
      .m_mod_root     (m_mod_root),
      .m_mod_root_inv (m_mod_root_inv),
      .s_mod_done     (s_mod_done),
      .s_mod_status   (s_mod_status)
  );

  // master 0 dma side, merged with ring traffic below
  wire                       dma0_arvalid;
  wire                       dma0_arready;
  wire [  `DBF_AXI_ID_W-1:0] dma0_arid;
  wire [    `DBF_ADDR_W-1:0] dma0_araddr;
  wire [ `DBF_AXI_LEN_W-1:0] dma0_arlen;
  wire                       dma0_rvalid;
  wire                       dma0_rready;
  wire                       dma0_awvalid;
  wire                       dma0_awready;
  wire [  `DBF_AXI_ID_W-1:0] dma0_awid;
  wire [    `DBF_ADDR_W-1:0] dma0_awaddr;
  wire [ `DBF_AXI_LEN_W-1:0] dma0_awlen;
  wire                       dma0_wvalid;
  wire                       dma0_wready;
  wire [`DBF_AXI_DATA_W-1:0] dma0_wdata;
  wire [`DBF_AXI_STRB_W-1:0] dma0_wstrb;
  wire                       dma0_wlast;
  wire                       dma0_bvalid;
  wire                       dma0_bready;

  // scratchpad requests of each engine
  wire [                1:0] seg_valid;
  wire [                1:0] seg_ready;
  wire [        2*ROW_W-1:0] seg_row;
  wire [2*BEATS_PER_ROW-1:0] seg_mask;
  wire [       2*DATA_W-1:0] seg_data;
  wire [                1:0] fill_valid;
  wire [                1:0] fill_ready;
  wire [        2*ROW_W-1:0] fill_row;

  dbf_mem_rd #(
      .LANES        (LANES),
      .BANK_DEPTH   (BANK_DEPTH),
      .INSTR_W      (INSTR_W),
      .ROW_W        (ROW_W),
      .DATA_W       (DATA_W),
      .BEATS_PER_ROW(BEATS_PER_ROW)
  ) u_rd0 (
      .clk          (clk),
      .rst          (rst),
      .s_desc_valid (rdesc_valid[0]),
      .s_desc_ready (rdesc_ready[0]),
      .s_desc_addr  (rdesc_addr),
      .s_desc_len   (rdesc_len),
      .s_desc_row   (rdesc_row),
      .s_desc_instr (rdesc_instr),
      .m_axi_arvalid(dma0_arvalid),
      .m_axi_arready(dma0_arready),
      .m_axi_arid   (dma0_arid),
      .m_axi_araddr (dma0_araddr),
      .m_axi_arlen  (dma0_arlen),
      .s_axi_rvalid (dma0_rvalid),
      .s_axi_rready (dma0_rready),
      .s_axi_rid    (m0_axi_rid),
      .s_axi_rdata  (m0_axi_rdata),
      .s_axi_rresp  (m0_axi_rresp),
      .s_axi_rlast  (m0_axi_rlast),
      .m_wr_valid   (seg_valid[0]),
      .m_wr_ready   (seg_ready[0]),
      .m_wr_row     (seg_row[0+:ROW_W]),
      .m_wr_mask    (seg_mask[0+:BEATS_PER_ROW]),
      .m_wr_data    (seg_data[0+:DATA_W]),
      .m_burst_done (burst_done[0]),
      .m_burst_instr(burst_instr[0+:INSTR_W]),
      .m_error      (error[0]),
      .m_error_instr(error_instr[0+:INSTR_W]),
      .m_error_resp (error_resp[0+:2])
  );

  dbf_mem_rd #(
      .LANES        (LANES),
      .BANK_DEPTH   (BANK_DEPTH),
      .INSTR_W      (INSTR_W),
      .ROW_W        (ROW_W),
      .DATA_W       (DATA_W),
      .BEATS_PER_ROW(BEATS_PER_ROW)
  ) u_rd1 (
      .clk          (clk),
      .rst          (rst),
      .s_desc_valid (rdesc_valid[1]),
      .s_desc_ready (rdesc_ready[1]),
      .s_desc_addr  (rdesc_addr),
      .s_desc_len   (rdesc_len),
      .s_desc_row   (rdesc_row),
      .s_desc_instr (rdesc_instr),
      .m_axi_arvalid(m1_axi_arvalid),
      .m_axi_arready(m1_axi_arready),
      .m_axi_arid   (m1_axi_arid),
      .m_axi_araddr (m1_axi_araddr),
      .m_axi_arlen  (m1_axi_arlen),
      .s_axi_rvalid (m1_axi_rvalid),
      .s_axi_rready (m1_axi_rready),
      .s_axi_rid    (m1_axi_rid),
      .s_axi_rdata  (m1_axi_rdata),
      .s_axi_rresp  (m1_axi_rresp),
      .s_axi_rlast  (m1_axi_rlast),
      .m_wr_valid   (seg_valid[1]),
      .m_wr_ready   (seg_ready[1]),
      .m_wr_row     (seg_row[ROW_W+:ROW_W]),
      .m_wr_mask    (seg_mask[BEATS_PER_ROW+:BEATS_PER_ROW]),
      .m_wr_data    (seg_data[DATA_W+:DATA_W]),
      .m_burst_done (burst_done[1]),
      .m_burst_instr(burst_instr[INSTR_W+:INSTR_W]),
      .m_error      (error[1]),
      .m_error_instr(error_instr[INSTR_W+:INSTR_W]),
      .m_error_resp (error_resp[2+:2])
  );

  dbf_mem_wr #(
      .LANES        (LANES),
      .BANK_DEPTH   (BANK_DEPTH),
      .INSTR_W      (INSTR_W),
      .ROW_W        (ROW_W),
      .DATA_W       (DATA_W),
      .BEATS_PER_ROW(BEATS_PER_ROW)
  ) u_wr0 (
      .clk           (clk),
      .rst           (rst),
      .s_desc_valid  (wdesc_valid[0]),
      .s_desc_ready  (wdesc_ready[0]),
      .s_desc_addr   (wdesc_addr),
      .s_desc_len    (wdesc_len),
      .s_desc_row    (wdesc_row),
      .s_desc_instr  (wdesc_instr),
      .m_axi_awvalid (dma0_awvalid),
      .m_axi_awready (dma0_awready),
      .m_axi_awid    (dma0_awid),
      .m_axi_awaddr  (dma0_awaddr),
      .m_axi_awlen   (dma0_awlen),
      .m_axi_wvalid  (dma0_wvalid),
      .m_axi_wready  (dma0_wready),
      .m_axi_wdata   (dma0_wdata),
      .m_axi_wstrb   (dma0_wstrb),
      .m_axi_wlast   (dma0_wlast),
      .s_axi_bvalid  (dma0_bvalid),
      .s_axi_bready  (dma0_bready),
      .s_axi_bid     (m0_axi_bid),
      .s_axi_bresp   (m0_axi_bresp),
      .m_rd_valid    (fill_valid[0]),
      .m_rd_ready    (fill_ready[0]),
      .m_rd_row      (fill_row[0+:ROW_W]),
      .s_rd_rsp_valid(s_rd_rsp_valid),
      .s_rd_rsp_data (s_rd_rsp_data),
      .m_burst_done  (burst_done[2]),
      .m_burst_instr (burst_instr[2*INSTR_W+:INSTR_W]),
      .m_error       (error[2]),
      .m_error_instr (error_instr[2*INSTR_W+:INSTR_W]),
      .m_error_resp  (error_resp[4+:2])
  );

  dbf_mem_wr #(
      .LANES        (LANES),
      .BANK_DEPTH   (BANK_DEPTH),
      .INSTR_W      (INSTR_W),
      .ROW_W        (ROW_W),
      .DATA_W       (DATA_W),
      .BEATS_PER_ROW(BEATS_PER_ROW)
  ) u_wr1 (
      .clk           (clk),
      .rst           (rst),
      .s_desc_valid  (wdesc_valid[1]),
      .s_desc_ready  (wdesc_ready[1]),
      .s_desc_addr   (wdesc_addr),
      .s_desc_len    (wdesc_len),
      .s_desc_row    (wdesc_row),
      .s_desc_instr  (wdesc_instr),
      .m_axi_awvalid (m1_axi_awvalid),
      .m_axi_awready (m1_axi_awready),
      .m_axi_awid    (m1_axi_awid),
      .m_axi_awaddr  (m1_axi_awaddr),
      .m_axi_awlen   (m1_axi_awlen),
      .m_axi_wvalid  (m1_axi_wvalid),
      .m_axi_wready  (m1_axi_wready),
      .m_axi_wdata   (m1_axi_wdata),
      .m_axi_wstrb   (m1_axi_wstrb),
      .m_axi_wlast   (m1_axi_wlast),
      .s_axi_bvalid  (m1_axi_bvalid),
      .s_axi_bready  (m1_axi_bready),
      .s_axi_bid     (m1_axi_bid),
      .s_axi_bresp   (m1_axi_bresp),
      .m_rd_valid    (fill_valid[1]),
      .m_rd_ready    (fill_ready[1]),
      .m_rd_row      (fill_row[ROW_W+:ROW_W]),
      .s_rd_rsp_valid(s_rd_rsp_valid),
      .s_rd_rsp_data (s_rd_rsp_data),
      .m_burst_done  (burst_done[3]),
      .m_burst_instr (burst_instr[3*INSTR_W+:INSTR_W]),
      .m_error       (error[3]),
      .m_error_instr (error_instr[3*INSTR_W+:INSTR_W]),
      .m_error_resp  (error_resp[6+:2])
  );

  dbf_mem_ring u_ring (
      .clk              (clk),
      .rst              (rst),
      .s_fetch_req_valid(s_fetch_req_valid),
      .s_fetch_req_ready(s_fetch_req_ready),
      .s_fetch_req_addr (s_fetch_req_addr),
      .s_fetch_req_beats(s_fetch_req_beats),
      .m_fetch_rsp_valid(m_fetch_rsp_valid),
      .m_fetch_rsp_ready(m_fetch_rsp_ready),
      .m_fetch_rsp_data (m_fetch_rsp_data),
      .m_fetch_rsp_last (m_fetch_rsp_last),
      .m_fetch_rsp_resp (m_fetch_rsp_resp),
      .s_cpl_req_valid  (s_cpl_req_valid),
      .s_cpl_req_ready  (s_cpl_req_ready),
      .s_cpl_req_addr   (s_cpl_req_addr),
      .s_cpl_req_data   (s_cpl_req_data),
      .m_cpl_rsp_valid  (m_cpl_rsp_valid),
      .m_cpl_rsp_resp   (m_cpl_rsp_resp),
      .s_rec_valid      (rec_req_valid),
      .s_rec_ready      (rec_req_ready),
      .s_rec_addr       (rec_req_addr),
      .m_rec_valid      (rec_valid),
      .m_rec_data       (rec_data),
      .m_rec_resp       (rec_resp),
      .s_dma_arvalid    (dma0_arvalid),
      .s_dma_arready    (dma0_arready),
      .s_dma_arid       (dma0_arid),
      .s_dma_araddr     (dma0_araddr),
      .s_dma_arlen      (dma0_arlen),
      .m_dma_rvalid     (dma0_rvalid),
      .m_dma_rready     (dma0_rready),
      .s_dma_awvalid    (dma0_awvalid),
      .s_dma_awready    (dma0_awready),
      .s_dma_awid       (dma0_awid),
      .s_dma_awaddr     (dma0_awaddr),
      .s_dma_awlen      (dma0_awlen),
      .s_dma_wvalid     (dma0_wvalid),
      .s_dma_wready     (dma0_wready),
      .s_dma_wdata      (dma0_wdata),
      .s_dma_wstrb      (dma0_wstrb),
      .s_dma_wlast      (dma0_wlast),
      .m_dma_bvalid     (dma0_bvalid),
      .m_dma_bready     (dma0_bready),
      .m_axi_awvalid    (m0_axi_awvalid),
      .m_axi_awready    (m0_axi_awready),
      .m_axi_awid       (m0_axi_awid),
      .m_axi_awaddr     (m0_axi_awaddr),
      .m_axi_awlen      (m0_axi_awlen),
      .m_axi_wvalid     (m0_axi_wvalid),
      .m_axi_wready     (m0_axi_wready),
      .m_axi_wdata      (m0_axi_wdata),
      .m_axi_wstrb      (m0_axi_wstrb),
      .m_axi_wlast      (m0_axi_wlast),
      .m_axi_bvalid     (m0_axi_bvalid),
      .m_axi_bready     (m0_axi_bready),
      .m_axi_bid        (m0_axi_bid),
      .m_axi_bresp      (m0_axi_bresp),
      .m_axi_arvalid    (m0_axi_arvalid),
      .m_axi_arready    (m0_axi_arready),
      .m_axi_arid       (m0_axi_arid),
      .m_axi_araddr     (m0_axi_araddr),
      .m_axi_arlen      (m0_axi_arlen),
      .m_axi_rvalid     (m0_axi_rvalid),
      .m_axi_rready     (m0_axi_rready),
      .m_axi_rid        (m0_axi_rid),
      .m_axi_rdata      (m0_axi_rdata),
      .m_axi_rresp      (m0_axi_rresp),
      .m_axi_rlast      (m0_axi_rlast)
  );

  // scratchpad write port, round robin between the read engines
  reg wr_turn_reg;
  reg wr_hold_reg;
  reg wr_hold_pick_reg;
  reg rd_turn_reg;
  reg rd_hold_reg;
  reg rd_hold_pick_reg;

  // a waiting request keeps its engine, so the turn applies to fresh requests only
  wire wr_fresh_pick = seg_valid[1] && (!seg_valid[0] || wr_turn_reg);
  wire rd_fresh_pick = fill_valid[1] && (!fill_valid[0] || rd_turn_reg);
  wire wr_pick = wr_hold_reg ? wr_hold_pick_reg : wr_fresh_pick;
  wire rd_pick = rd_hold_reg ? rd_hold_pick_reg : rd_fresh_pick;
  wire wr_stall = m_wr_req_valid && !m_wr_req_ready;
  wire rd_stall = m_rd_req_valid && !m_rd_req_ready;
  wire [BEATS_PER_ROW-1:0] pick_mask = wr_pick ? seg_mask[BEATS_PER_ROW+:BEATS_PER_ROW]
      : seg_mask[0+:BEATS_PER_ROW];

  always @(posedge clk) begin
    if (rst) begin
      wr_turn_reg <= 1'b0;
      wr_hold_reg <= 1'b0;
      wr_hold_pick_reg <= 1'b0;
      rd_turn_reg <= 1'b0;
      rd_hold_reg <= 1'b0;
      rd_hold_pick_reg <= 1'b0;
    end else begin
      if (m_wr_req_valid && m_wr_req_ready) begin
        wr_turn_reg <= !wr_pick;
      end
      if (m_rd_req_valid && m_rd_req_ready) begin
        rd_turn_reg <= !rd_pick;
      end
      wr_hold_reg <= wr_stall;
      wr_hold_pick_reg <= wr_pick;
      rd_hold_reg <= rd_stall;
      rd_hold_pick_reg <= rd_pick;
    end
  end

  assign m_wr_req_valid = |seg_valid;
  assign m_wr_req_row = wr_pick ? seg_row[ROW_W+:ROW_W] : seg_row[0+:ROW_W];
  assign m_wr_req_data = wr_pick ? seg_data[DATA_W+:DATA_W] : seg_data[0+:DATA_W];
  assign seg_ready = {m_wr_req_ready && wr_pick, m_wr_req_ready && !wr_pick};

  genvar b;
  generate
    for (b = 0; b < LANES; b = b + 1) begin : g_mask
      assign m_wr_req_mask[b] = pick_mask[b/SEG_LANES];
    end
  endgenerate

  // scratchpad read port, round robin between the write engines
  assign m_rd_req_valid = |fill_valid;
  assign m_rd_req_row = rd_pick ? fill_row[ROW_W+:ROW_W] : fill_row[0+:ROW_W];
  assign fill_ready = {m_rd_req_ready && rd_pick, m_rd_req_ready && !rd_pick};

  // whole rows only
  assign m_rd_req_mode = `DBF_SPM_MODE_ROW;
  assign m_rd_req_k = {LOG_L{1'b0}};
  assign m_rd_req_c = {LOG_L{1'b0}};
  // Boost every row read so that a store is not held to the age limit behind a unit that
  // reads every cycle. The row buffers bound the grants to the rate the w channels drain.
  assign m_rd_req_boost = 1'b1;
  assign m_wr_req_mode = `DBF_SPM_MODE_ROW;
  assign m_wr_req_k = {LOG_L{1'b0}};
  assign m_wr_req_c = {LOG_L{1'b0}};

  // loads and stores are never chained
  wire unused_chain = &{s_issue_chain_in, s_issue_chain_out};

endmodule
