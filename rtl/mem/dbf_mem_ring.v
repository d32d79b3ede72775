`include "dbf_defs.vh"

module dbf_mem_ring (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_fetch_req_valid,
    output wire                       s_fetch_req_ready,
    input  wire [    `DBF_ADDR_W-1:0] s_fetch_req_addr,
    input  wire [                3:0] s_fetch_req_beats,
    output wire                       m_fetch_rsp_valid,
    input  wire                       m_fetch_rsp_ready,
    output wire [`DBF_AXI_DATA_W-1:0] m_fetch_rsp_data,
    output wire                       m_fetch_rsp_last,
    output wire [                1:0] m_fetch_rsp_resp,
    input  wire                       s_cpl_req_valid,
    output wire                       s_cpl_req_ready,
    input  wire [    `DBF_ADDR_W-1:0] s_cpl_req_addr,
    input  wire [     `DBF_CPL_W-1:0] s_cpl_req_data,
    output wire                       m_cpl_rsp_valid,
    output wire [                1:0] m_cpl_rsp_resp,
    input  wire                       s_rec_valid,
    output wire                       s_rec_ready,
    input  wire [    `DBF_ADDR_W-1:0] s_rec_addr,
    output wire                       m_rec_valid,
    output wire [`DBF_AXI_DATA_W-1:0] m_rec_data,
    output wire [                1:0] m_rec_resp,
    input  wire                       s_dma_arvalid,
    output wire                       s_dma_arready,
    input  wire [  `DBF_AXI_ID_W-1:0] s_dma_arid,
    input  wire [    `DBF_ADDR_W-1:0] s_dma_araddr,
    input  wire [ `DBF_AXI_LEN_W-1:0] s_dma_arlen,
    output wire                       m_dma_rvalid,
    input  wire                       m_dma_rready,
    input  wire                       s_dma_awvalid,
    output wire                       s_dma_awready,
    input  wire [  `DBF_AXI_ID_W-1:0] s_dma_awid,
    input  wire [    `DBF_ADDR_W-1:0] s_dma_awaddr,
    input  wire [ `DBF_AXI_LEN_W-1:0] s_dma_awlen,
    input  wire                       s_dma_wvalid,
    output wire                       s_dma_wready,
    input  wire [`DBF_AXI_DATA_W-1:0] s_dma_wdata,
    input  wire [`DBF_AXI_STRB_W-1:0] s_dma_wstrb,
    input  wire                       s_dma_wlast,
    output wire                       m_dma_bvalid,
    input  wire                       m_dma_bready,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [  `DBF_AXI_ID_W-1:0] m_axi_awid,
    output wire [    `DBF_ADDR_W-1:0] m_axi_awaddr,
    output wire [ `DBF_AXI_LEN_W-1:0] m_axi_awlen,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    output wire [`DBF_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`DBF_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    input  wire [  `DBF_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `DBF_AXI_ID_W-1:0] m_axi_arid,
    output wire [    `DBF_ADDR_W-1:0] m_axi_araddr,
    output wire [ `DBF_AXI_LEN_W-1:0] m_axi_arlen,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [  `DBF_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`DBF_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast
);

  localparam ID_W = `DBF_AXI_ID_W;
  localparam ADDR_W = `DBF_ADDR_W;
  localparam LEN_W = `DBF_AXI_LEN_W;
  localparam DATA_W = `DBF_AXI_DATA_W;
  localparam STRB_W = `DBF_AXI_STRB_W;
  localparam CPL_W = `DBF_CPL_W;
  localparam CPL_BYTES = `DBF_CPL_BYTES;
  // ids above the dma range
  localparam [ID_W-1:0] FETCH_ID = 6'd32;
  localparam [ID_W-1:0] REC_ID = 6'd33;
  localparam [ID_W-1:0] CPL_ID = 6'd32;
  // Ring traffic is held to its own limits here and transfers to the ID pools
  // of their engines, so a ring request never waits for a transfer slot.
  localparam FETCH_DEPTH = 2 * `DBF_FETCH_BURST_BEATS;
  localparam FETCH_COUNT_W = $clog2(FETCH_DEPTH + 1);
  localparam CPL_MAX = 4;
  localparam CPL_COUNT_W = $clog2(CPL_MAX + 1);
  localparam ORDER_DEPTH = 8;
  localparam ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam LANE_W = 2;

  // ar: ring fetch, then modulus record, then dma
  reg ar_valid_reg;
  reg [ID_W-1:0] ar_id_reg;
  reg [ADDR_W-1:0] ar_addr_reg;
  reg [LEN_W-1:0] ar_len_reg;
  reg [FETCH_COUNT_W-1:0] fetch_reserved_reg;

  wire [FETCH_COUNT_W:0] fetch_need = {1'b0, fetch_reserved_reg} + {{(FETCH_COUNT_W - 3) {1'b0}}, s_fetch_req_beats};
  wire fetch_room = (fetch_need <= FETCH_DEPTH[FETCH_COUNT_W:0]);
  wire ar_free = !ar_valid_reg || m_axi_arready;
  wire fetch_go = s_fetch_req_valid && fetch_room;
  wire fetch_fire = ar_free && fetch_go;
  wire rec_fire = ar_free && !fetch_go && s_rec_valid;
  wire dma_ar_fire = ar_free && !fetch_go && !s_rec_valid && s_dma_arvalid;
  wire fetch_pop = m_fetch_rsp_valid && m_fetch_rsp_ready;

  assign s_fetch_req_ready = !rst && ar_free && fetch_room;
  assign s_rec_ready = ar_free && !fetch_go;
  assign s_dma_arready = ar_free && !fetch_go && !s_rec_valid;

  always @(posedge clk) begin
    if (rst) begin
      ar_valid_reg <= 1'b0;
      fetch_reserved_reg <= {FETCH_COUNT_W{1'b0}};
    end else begin
      if (fetch_fire || rec_fire || dma_ar_fire) begin
        ar_valid_reg <= 1'b1;
      end else if (m_axi_arready) begin
        ar_valid_reg <= 1'b0;
      end
      fetch_reserved_reg <= (fetch_fire ? fetch_need[FETCH_COUNT_W-1:0] : fetch_reserved_reg)
          - {{(FETCH_COUNT_W - 1) {1'b0}}, fetch_pop};
    end
  end

  always @(posedge clk) begin
    if (fetch_fire) begin
      ar_id_reg   <= FETCH_ID;
      ar_addr_reg <= s_fetch_req_addr;
      ar_len_reg  <= {{(LEN_W - 4) {1'b0}}, s_fetch_req_beats - 4'd1};
    end else if (rec_fire) begin
      ar_id_reg   <= REC_ID;
      ar_addr_reg <= s_rec_addr;
      ar_len_reg  <= {LEN_W{1'b0}};
    end else if (dma_ar_fire) begin
      ar_id_reg   <= s_dma_arid;
      ar_addr_reg <= s_dma_araddr;
      ar_len_reg  <= s_dma_arlen;
    end
  end

  // r: split by id
  wire r_fetch = (m_axi_rid == FETCH_ID);
  wire r_rec = (m_axi_rid == REC_ID);
  wire fetch_ready;
  wire [FETCH_COUNT_W-1:0] fetch_count;
  wire fetch_tag_valid;
  wire fetch_tag_ready;
  wire [FETCH_COUNT_W-1:0] fetch_tag_count;
  reg rec_valid_reg;
  reg [DATA_W-1:0] rec_data_reg;
  reg [1:0] rec_resp_reg;

  // The resp and last bits are queued in flops beside the RAM, which keeps
  // the RAM one beat wide. Both queues see the same pushes and pops.
  dbf_ram_fifo #(
      .WIDTH  (DATA_W),
      .DEPTH  (FETCH_DEPTH),
      .COUNT_W(FETCH_COUNT_W)
  ) u_fetch_rsp (
      .clk    (clk),
      .rst    (rst),
      .s_valid(m_axi_rvalid && r_fetch),
      .s_ready(fetch_ready),
      .s_data (m_axi_rdata),
      .m_valid(m_fetch_rsp_valid),
      .m_ready(m_fetch_rsp_ready),
      .m_data (m_fetch_rsp_data),
      .count  (fetch_count)
  );

  dbf_fifo #(
      .WIDTH  (3),
      .DEPTH  (FETCH_DEPTH),
      .COUNT_W(FETCH_COUNT_W)
  ) u_fetch_tag (
      .clk    (clk),
      .rst    (rst),
      .s_valid(m_axi_rvalid && r_fetch && fetch_ready),
      .s_ready(fetch_tag_ready),
      .s_data ({m_axi_rresp, m_axi_rlast}),
      .m_valid(fetch_tag_valid),
      .m_ready(fetch_pop),
      .m_data ({m_fetch_rsp_resp, m_fetch_rsp_last}),
      .count  (fetch_tag_count)
  );

  always @(posedge clk) begin
    if (rst) begin
      rec_valid_reg <= 1'b0;
    end else begin
      rec_valid_reg <= m_axi_rvalid && r_rec;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid && r_rec) begin
      rec_data_reg <= m_axi_rdata;
      rec_resp_reg <= m_axi_rresp;
    end
  end

  assign m_dma_rvalid = m_axi_rvalid && !r_fetch && !r_rec;
  // The id is unknown until the first beat, so the decode is gated with
  // rvalid to keep rready known from reset.
  assign m_axi_rready = m_axi_rvalid && (r_fetch ? fetch_ready : (r_rec || m_dma_rready));
  assign m_rec_valid  = rec_valid_reg;
  assign m_rec_data   = rec_data_reg;
  assign m_rec_resp   = rec_resp_reg;

  // aw: completion records ahead of dma
  reg                      aw_valid_reg;
  reg  [         ID_W-1:0] aw_id_reg;
  reg  [       ADDR_W-1:0] aw_addr_reg;
  reg  [        LEN_W-1:0] aw_len_reg;
  reg  [  CPL_COUNT_W-1:0] cpl_owed_reg;
  wire                     order_ready;
  wire                     order_valid;
  wire                     order_cpl;
  wire                     order_pop;
  wire [ORDER_COUNT_W-1:0] order_count;
  wire                     cpl_w_ready;
  wire                     cpl_w_valid;
  wire                     cpl_w_pop;
  wire [        CPL_W-1:0] cpl_w_data;
  wire [       LANE_W-1:0] cpl_w_lane;
  wire [  CPL_COUNT_W-1:0] cpl_w_count;

  wire                     aw_free = !aw_valid_reg || m_axi_awready;
  wire                     cpl_room = (cpl_owed_reg < CPL_MAX[CPL_COUNT_W-1:0]) && cpl_w_ready;
  wire                     cpl_go = s_cpl_req_valid && cpl_room;
  wire                     cpl_fire = aw_free && order_ready && cpl_go;
  wire                     dma_aw_fire = aw_free && order_ready && !cpl_go && s_dma_awvalid;
  wire                     b_cpl = (m_axi_bid == CPL_ID);
  wire                     cpl_b_fire = m_axi_bvalid && b_cpl;

  assign s_cpl_req_ready = !rst && aw_free && order_ready && cpl_room;
  assign s_dma_awready   = aw_free && order_ready && !cpl_go;

  always @(posedge clk) begin
    if (rst) begin
      aw_valid_reg <= 1'b0;
      cpl_owed_reg <= {CPL_COUNT_W{1'b0}};
    end else begin
      if (cpl_fire || dma_aw_fire) begin
        aw_valid_reg <= 1'b1;
      end else if (m_axi_awready) begin
        aw_valid_reg <= 1'b0;
      end
      cpl_owed_reg <= cpl_owed_reg + {{(CPL_COUNT_W - 1) {1'b0}}, cpl_fire}
          - {{(CPL_COUNT_W - 1) {1'b0}}, cpl_b_fire};
    end
  end

  // a record is written as one aligned beat with its 16 bytes enabled
  always @(posedge clk) begin
    if (cpl_fire) begin
      aw_id_reg   <= CPL_ID;
      aw_addr_reg <= {s_cpl_req_addr[ADDR_W-1:6], 6'd0};
      aw_len_reg  <= {LEN_W{1'b0}};
    end else if (dma_aw_fire) begin
      aw_id_reg   <= s_dma_awid;
      aw_addr_reg <= s_dma_awaddr;
      aw_len_reg  <= s_dma_awlen;
    end
  end

  // w follows aw order
  dbf_fifo #(
      .WIDTH  (1),
      .DEPTH  (ORDER_DEPTH),
      .COUNT_W(ORDER_COUNT_W)
  ) u_order (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cpl_fire || dma_aw_fire),
      .s_ready(order_ready),
      .s_data (cpl_fire),
      .m_valid(order_valid),
      .m_ready(order_pop),
      .m_data (order_cpl),
      .count  (order_count)
  );

  dbf_fifo #(
      .WIDTH  (CPL_W + LANE_W),
      .DEPTH  (CPL_MAX),
      .COUNT_W(CPL_COUNT_W)
  ) u_cpl_w (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cpl_fire),
      .s_ready(cpl_w_ready),
      .s_data ({s_cpl_req_data, s_cpl_req_addr[5:4]}),
      .m_valid(cpl_w_valid),
      .m_ready(cpl_w_pop),
      .m_data ({cpl_w_data, cpl_w_lane}),
      .count  (cpl_w_count)
  );

  reg               w_valid_reg;
  reg  [DATA_W-1:0] w_data_reg;
  reg  [STRB_W-1:0] w_strb_reg;
  reg               w_last_reg;

  wire              w_free = !w_valid_reg || m_axi_wready;
  wire              cpl_w_go = w_free && order_valid && order_cpl && cpl_w_valid;
  wire              dma_w_fire = w_free && order_valid && !order_cpl && s_dma_wvalid;

  assign s_dma_wready = w_free && order_valid && !order_cpl;
  assign cpl_w_pop = cpl_w_go;
  assign order_pop = cpl_w_go || (dma_w_fire && s_dma_wlast);

  always @(posedge clk) begin
    if (rst) begin
      w_valid_reg <= 1'b0;
    end else begin
      if (cpl_w_go || dma_w_fire) begin
        w_valid_reg <= 1'b1;
      end else if (m_axi_wready) begin
        w_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cpl_w_go) begin
      w_data_reg <= {(DATA_W / CPL_W) {cpl_w_data}};
      w_strb_reg <= {{(STRB_W - CPL_BYTES) {1'b0}}, {CPL_BYTES{1'b1}}} << (cpl_w_lane * CPL_BYTES);
      w_last_reg <= 1'b1;
    end else if (dma_w_fire) begin
      w_data_reg <= s_dma_wdata;
      w_strb_reg <= s_dma_wstrb;
      w_last_reg <= s_dma_wlast;
    end
  end

  // b: split by id
  reg       cpl_rsp_valid_reg;
  reg [1:0] cpl_rsp_resp_reg;

  always @(posedge clk) begin
    if (rst) begin
      cpl_rsp_valid_reg <= 1'b0;
    end else begin
      cpl_rsp_valid_reg <= cpl_b_fire;
    end
  end

  always @(posedge clk) begin
    if (cpl_b_fire) begin
      cpl_rsp_resp_reg <= m_axi_bresp;
    end
  end

  assign m_dma_bvalid = m_axi_bvalid && !b_cpl;
  assign m_axi_bready = m_axi_bvalid && (b_cpl || m_dma_bready);
  assign m_cpl_rsp_valid = cpl_rsp_valid_reg;
  assign m_cpl_rsp_resp = cpl_rsp_resp_reg;

  assign m_axi_arvalid = ar_valid_reg;
  assign m_axi_arid = ar_id_reg;
  assign m_axi_araddr = ar_addr_reg;
  assign m_axi_arlen = ar_len_reg;
  assign m_axi_awvalid = aw_valid_reg;
  assign m_axi_awid = aw_id_reg;
  assign m_axi_awaddr = aw_addr_reg;
  assign m_axi_awlen = aw_len_reg;
  assign m_axi_wvalid = w_valid_reg;
  assign m_axi_wdata = w_data_reg;
  assign m_axi_wstrb = w_strb_reg;
  assign m_axi_wlast = w_last_reg;

  wire unused_ring = &{
    fetch_count,
    fetch_tag_valid,
    fetch_tag_ready,
    fetch_tag_count,
    order_count,
    cpl_w_count,
    s_cpl_req_addr[3:0]
  };

endmodule
