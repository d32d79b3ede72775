`include "dbf_defs.vh"

module dbf_mem_shim (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       compute_rst,
    input  wire                       s_axi_awvalid,
    output wire                       s_axi_awready,
    input  wire [  `DBF_AXI_ID_W-1:0] s_axi_awid,
    input  wire [    `DBF_ADDR_W-1:0] s_axi_awaddr,
    input  wire [ `DBF_AXI_LEN_W-1:0] s_axi_awlen,
    input  wire                       s_axi_wvalid,
    output wire                       s_axi_wready,
    input  wire [`DBF_AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [`DBF_AXI_STRB_W-1:0] s_axi_wstrb,
    input  wire                       s_axi_wlast,
    output wire                       s_axi_bvalid,
    input  wire                       s_axi_bready,
    output wire [  `DBF_AXI_ID_W-1:0] s_axi_bid,
    output wire [                1:0] s_axi_bresp,
    input  wire                       s_axi_arvalid,
    output wire                       s_axi_arready,
    input  wire [  `DBF_AXI_ID_W-1:0] s_axi_arid,
    input  wire [    `DBF_ADDR_W-1:0] s_axi_araddr,
    input  wire [ `DBF_AXI_LEN_W-1:0] s_axi_arlen,
    output wire                       s_axi_rvalid,
    input  wire                       s_axi_rready,
    output wire [  `DBF_AXI_ID_W-1:0] s_axi_rid,
    output wire [`DBF_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [                1:0] s_axi_rresp,
    output wire                       s_axi_rlast,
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
    input  wire                       m_axi_rlast,
    output wire                       clear,
    output wire                       idle
);

  localparam ID_W = `DBF_AXI_ID_W;
  localparam ADDR_W = `DBF_ADDR_W;
  localparam LEN_W = `DBF_AXI_LEN_W;
  localparam DATA_W = `DBF_AXI_DATA_W;
  localparam STRB_W = `DBF_AXI_STRB_W;
  localparam AREQ_W = ID_W + ADDR_W + LEN_W;
  localparam W_W = DATA_W + STRB_W + 1;
  localparam R_W = ID_W + DATA_W + 2 + 1;
  localparam B_W = ID_W + 2;
  localparam COUNT_W = 8;
  localparam BEATS_W = 12;
  localparam LEN_DEPTH = 32;
  localparam LEN_COUNT_W = 6;
  // the aw slice can hold two bursts whose lengths are not yet queued
  localparam LEN_ROOM = LEN_DEPTH - 3;

  reg drain_reg;
  reg [COUNT_W-1:0] reads_owed_reg;
  reg [COUNT_W-1:0] writes_owed_reg;
  reg [BEATS_W-1:0] beats_owed_reg;
  reg [BEATS_W-1:0] beats_credit_reg;
  reg [LEN_W-1:0] beat_index_reg;
  reg zero_valid_reg;
  reg zero_last_reg;

  wire blocked = compute_rst || drain_reg;
  wire flush = rst || blocked;

  wire ar_s_ready;
  wire ar_m_valid;
  wire [AREQ_W-1:0] ar_m_data;
  wire ar_m_new;
  wire aw_s_ready;
  wire aw_m_valid;
  wire [AREQ_W-1:0] aw_m_data;
  wire aw_m_new;
  wire w_s_ready;
  wire w_m_valid;
  wire [W_W-1:0] w_m_data;
  wire w_m_new;
  wire r_s_ready;
  wire r_m_valid;
  wire [R_W-1:0] r_m_data;
  wire r_m_new;
  wire b_s_ready;
  wire b_m_valid;
  wire [B_W-1:0] b_m_data;
  wire b_m_new;

  wire len_s_ready;
  wire len_m_valid;
  wire [LEN_W-1:0] len_m_data;
  wire [LEN_COUNT_W-1:0] len_count;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire w_beat_last = w_fire && (beat_index_reg == len_m_data);
  wire [BEATS_W-1:0] aw_beats = {{(BEATS_W - LEN_W) {1'b0}}, aw_m_data[LEN_W-1:0]} + 1'b1;
  wire s_w_fire = s_axi_wvalid && s_axi_wready;
  wire unused_handshake = &{ar_m_new, w_m_new, r_m_new, b_m_new, len_s_ready};


  // Each group of slices runs on its own gated clock, open while a slice
  // holds a beat, is offered one, or has not yet raised its ready after a
  // reset or flush. A closed gate therefore never holds back a change of
  // state, and the idle port clocks only its counters.
  wire request_clk;
  wire write_clk;
  wire response_clk;
  wire request_enable = rst || !ar_s_ready || !aw_s_ready || s_axi_arvalid || ar_m_valid
      || s_axi_awvalid || aw_m_valid || len_m_valid;
  wire write_enable = rst || !w_s_ready || s_axi_wvalid || w_m_valid;
  wire response_enable = rst || !r_s_ready || !b_s_ready || m_axi_rvalid || r_m_valid || m_axi_bvalid
      || b_m_valid;

  dbf_clock_gate u_request_gate (
      .clk_in     (clk),
      .enable     (request_enable),
      .test_enable(1'b0),
      .clk_out    (request_clk)
  );

  dbf_clock_gate u_write_gate (
      .clk_in     (clk),
      .enable     (write_enable),
      .test_enable(1'b0),
      .clk_out    (write_clk)
  );

  dbf_clock_gate u_response_gate (
      .clk_in     (clk),
      .enable     (response_enable),
      .test_enable(1'b0),
      .clk_out    (response_clk)
  );

  // request channels
  wire aw_room = (len_count <= LEN_ROOM[LEN_COUNT_W-1:0]);
  wire w_credit = (beats_credit_reg != {BEATS_W{1'b0}});
  wire s_aw_valid = s_axi_awvalid && aw_room;
  wire s_w_valid = s_axi_wvalid && w_credit;

  dbf_mem_slice #(
      .WIDTH       (AREQ_W),
      .FLUSH_OUTPUT(0)
  ) u_ar (
      .clk    (request_clk),
      .rst    (rst),
      .flush  (flush),
      .s_valid(s_axi_arvalid),
      .s_ready(ar_s_ready),
      .s_data ({s_axi_arid, s_axi_araddr, s_axi_arlen}),
      .m_valid(ar_m_valid),
      .m_ready(m_axi_arready),
      .m_data (ar_m_data),
      .m_new  (ar_m_new)
  );

  dbf_mem_slice #(
      .WIDTH       (AREQ_W),
      .FLUSH_OUTPUT(0)
  ) u_aw (
      .clk    (request_clk),
      .rst    (rst),
      .flush  (flush),
      .s_valid(s_aw_valid),
      .s_ready(aw_s_ready),
      .s_data ({s_axi_awid, s_axi_awaddr, s_axi_awlen}),
      .m_valid(aw_m_valid),
      .m_ready(m_axi_awready),
      .m_data (aw_m_data),
      .m_new  (aw_m_new)
  );

  dbf_mem_slice #(
      .WIDTH       (W_W),
      .FLUSH_OUTPUT(0)
  ) u_w (
      .clk    (write_clk),
      .rst    (rst),
      .flush  (flush),
      .s_valid(s_w_valid),
      .s_ready(w_s_ready),
      .s_data ({s_axi_wdata, s_axi_wstrb, s_axi_wlast}),
      .m_valid(w_m_valid),
      .m_ready(m_axi_wready),
      .m_data (w_m_data),
      .m_new  (w_m_new)
  );

  // response channels
  dbf_mem_slice #(
      .WIDTH       (R_W),
      .FLUSH_OUTPUT(1)
  ) u_r (
      .clk    (response_clk),
      .rst    (rst),
      .flush  (flush),
      .s_valid(m_axi_rvalid),
      .s_ready(r_s_ready),
      .s_data ({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}),
      .m_valid(r_m_valid),
      .m_ready(s_axi_rready),
      .m_data (r_m_data),
      .m_new  (r_m_new)
  );

  dbf_mem_slice #(
      .WIDTH       (B_W),
      .FLUSH_OUTPUT(1)
  ) u_b (
      .clk    (response_clk),
      .rst    (rst),
      .flush  (flush),
      .s_valid(m_axi_bvalid),
      .s_ready(b_s_ready),
      .s_data ({m_axi_bid, m_axi_bresp}),
      .m_valid(b_m_valid),
      .m_ready(s_axi_bready),
      .m_data (b_m_data),
      .m_new  (b_m_new)
  );

  // burst lengths in aw order, for wlast while draining
  dbf_fifo #(
      .WIDTH  (LEN_W),
      .DEPTH  (LEN_DEPTH),
      .COUNT_W(LEN_COUNT_W)
  ) u_len (
      .clk    (request_clk),
      .rst    (rst),
      .s_valid(aw_m_new),
      .s_ready(len_s_ready),
      .s_data (aw_m_data[LEN_W-1:0]),
      .m_valid(len_m_valid),
      .m_ready(w_beat_last),
      .m_data (len_m_data),
      .count  (len_count)
  );

  wire owed_zero = (reads_owed_reg == {COUNT_W{1'b0}}) && (writes_owed_reg == {COUNT_W{1'b0}})
      && (beats_owed_reg == {BEATS_W{1'b0}});
  wire clear_now = owed_zero && !ar_m_valid && !aw_m_valid && !w_m_valid && !zero_valid_reg;

  // owed counts
  always @(posedge clk) begin
    if (rst) begin
      reads_owed_reg  <= {COUNT_W{1'b0}};
      writes_owed_reg <= {COUNT_W{1'b0}};
      beats_owed_reg  <= {BEATS_W{1'b0}};
      beat_index_reg  <= {LEN_W{1'b0}};
    end else begin
      reads_owed_reg <= reads_owed_reg + {{(COUNT_W - 1) {1'b0}}, ar_fire}
          - {{(COUNT_W - 1) {1'b0}}, r_fire && m_axi_rlast};
      writes_owed_reg <= writes_owed_reg + {{(COUNT_W - 1) {1'b0}}, aw_fire}
          - {{(COUNT_W - 1) {1'b0}}, b_fire};
      beats_owed_reg <= beats_owed_reg + (aw_m_new ? aw_beats : {BEATS_W{1'b0}})
          - {{(BEATS_W - 1) {1'b0}}, w_fire};
      if (w_beat_last) begin
        beat_index_reg <= {LEN_W{1'b0}};
      end else if (w_fire) begin
        beat_index_reg <= beat_index_reg + 1'b1;
      end
    end
  end

  // upstream w credit follows aw bursts that are committed to the port
  always @(posedge clk) begin
    if (rst || blocked) begin
      beats_credit_reg <= {BEATS_W{1'b0}};
    end else begin
      beats_credit_reg <= beats_credit_reg + (aw_m_new ? aw_beats : {BEATS_W{1'b0}})
          - {{(BEATS_W - 1) {1'b0}}, s_w_fire};
    end
  end

  // drain state
  always @(posedge clk) begin
    if (rst) begin
      drain_reg <= 1'b0;
    end else if (compute_rst) begin
      drain_reg <= 1'b1;
    end else if (clear_now) begin
      drain_reg <= 1'b0;
    end
  end

  // zero-strobe beats finish started write bursts, one at a time
  wire zero_load = blocked && !w_m_valid && !zero_valid_reg && (beats_owed_reg != {BEATS_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      zero_valid_reg <= 1'b0;
      zero_last_reg  <= 1'b0;
    end else if (zero_load) begin
      zero_valid_reg <= 1'b1;
      zero_last_reg  <= (beat_index_reg == len_m_data);
    end else if (m_axi_wready) begin
      zero_valid_reg <= 1'b0;
    end
  end

  // upstream side
  assign s_axi_arready = ar_s_ready && !rst;
  assign s_axi_awready = aw_s_ready && aw_room && !rst;
  assign s_axi_wready = w_s_ready && w_credit && !rst;
  assign s_axi_rvalid = r_m_valid && !flush;
  assign {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast} = r_m_data;
  assign s_axi_bvalid = b_m_valid && !flush;
  assign {s_axi_bid, s_axi_bresp} = b_m_data;

  // port side
  assign m_axi_arvalid = ar_m_valid;
  assign {m_axi_arid, m_axi_araddr, m_axi_arlen} = ar_m_data;
  assign m_axi_awvalid = aw_m_valid;
  assign {m_axi_awid, m_axi_awaddr, m_axi_awlen} = aw_m_data;
  assign m_axi_wvalid = w_m_valid || zero_valid_reg;
  assign m_axi_wdata = w_m_valid ? w_m_data[W_W-1-:DATA_W] : {DATA_W{1'b0}};
  assign m_axi_wstrb = w_m_valid ? w_m_data[STRB_W:1] : {STRB_W{1'b0}};
  assign m_axi_wlast = w_m_valid ? w_m_data[0] : zero_last_reg;
  assign m_axi_rready = !rst && (blocked || r_s_ready);
  assign m_axi_bready = !rst && (blocked || b_s_ready);

  assign clear = clear_now;
  assign idle = clear_now && !r_m_valid && !b_m_valid && !s_axi_arvalid && !s_axi_awvalid
      && !s_axi_wvalid;

endmodule
