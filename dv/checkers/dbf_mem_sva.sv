module dbf_mem_axi_sva #(
    parameter int MAX_READS = 32,
    parameter int MAX_WRITES = 16
) (
    input logic         clk,
    input logic         rst,
    input logic         awvalid,
    input logic         awready,
    input logic [  5:0] awid,
    input logic [ 63:0] awaddr,
    input logic [  7:0] awlen,
    input logic         wvalid,
    input logic         wready,
    input logic [511:0] wdata,
    input logic [ 63:0] wstrb,
    input logic         wlast,
    input logic         bvalid,
    input logic         bready,
    input logic [  5:0] bid,
    input logic         arvalid,
    input logic         arready,
    input logic [  5:0] arid,
    input logic [ 63:0] araddr,
    input logic [  7:0] arlen,
    input logic         rvalid,
    input logic         rready,
    input logic [  5:0] rid,
    input logic         rlast
);

  int reads;
  int writes;
  int w_beats;
  int aw_lens[$];
  int w_lens[$];
  bit wlast_wrong;
  bit read_id_reused;
  bit write_id_reused;
  bit [63:0] read_busy;
  bit [63:0] write_busy;

  // dma ids are unique while outstanding, ring ids sit above them
  always @(posedge clk) begin
    if (rst) begin
      reads = 0;
      writes = 0;
      w_beats = 0;
      aw_lens.delete();
      w_lens.delete();
      wlast_wrong = 1'b0;
      read_id_reused = 1'b0;
      write_id_reused = 1'b0;
      read_busy = '0;
      write_busy = '0;
    end else begin
      if (arvalid && arready && arid < MAX_READS) begin
        if (read_busy[arid]) read_id_reused = 1'b1;
        read_busy[arid] = 1'b1;
        reads++;
      end
      if (rvalid && rready && rlast && rid < MAX_READS) begin
        read_busy[rid] = 1'b0;
        reads--;
      end
      if (awvalid && awready) begin
        if (awid < MAX_WRITES) begin
          if (write_busy[awid]) write_id_reused = 1'b1;
          write_busy[awid] = 1'b1;
          writes++;
        end
        aw_lens.push_back(int'(awlen) + 1);
      end
      if (bvalid && bready && bid < MAX_WRITES) begin
        write_busy[bid] = 1'b0;
        writes--;
      end
      if (wvalid && wready) begin
        w_beats++;
        if (wlast) begin
          w_lens.push_back(w_beats);
          w_beats = 0;
        end
      end
      while (aw_lens.size() > 0 && w_lens.size() > 0) begin
        if (aw_lens[0] != w_lens[0]) wlast_wrong = 1'b1;
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
      if (aw_lens.size() > 0 && w_beats > aw_lens[0]) wlast_wrong = 1'b1;
    end
  end

  // valid held until ready, payload stable
  assert property (@(posedge clk) disable iff (rst)
      arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen}));
  assert property (@(posedge clk) disable iff (rst)
      awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen}));
  assert property (@(posedge clk) disable iff (rst)
      wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}));
  assert property (@(posedge clk) $past(rst) |-> !arvalid && !awvalid && !wvalid);

  // bursts of at most 16 beats inside one 4 KiB page
  assert property (@(posedge clk) disable iff (rst)
      arvalid |-> arlen < 16 && {52'd0, araddr[11:0]} + 64 * ({56'd0, arlen} + 1) <= 4096);
  assert property (@(posedge clk) disable iff (rst)
      awvalid |-> awlen < 16 && {52'd0, awaddr[11:0]} + 64 * ({56'd0, awlen} + 1) <= 4096);

  // wlast on the last beat of every burst
  assert property (@(posedge clk) disable iff (rst) !wlast_wrong);

  // outstanding limits
  assert property (@(posedge clk) disable iff (rst) reads <= MAX_READS && reads >= 0);
  assert property (@(posedge clk) disable iff (rst) writes <= MAX_WRITES && writes >= 0);
  assert property (@(posedge clk) disable iff (rst) !read_id_reused && !write_id_reused);

endmodule

module dbf_mem_sva #(
    parameter int LANES = 256,
    parameter int ROW_W = 15
) (
    input logic                clk,
    input logic                rst,
    input logic                s_issue_valid,
    input logic                s_issue_ready,
    input logic                s_issue_chain_in,
    input logic                s_issue_chain_out,
    input logic                m_done_valid,
    input logic                m_done_ready,
    input logic [         5:0] m_done_slot,
    input logic [         7:0] m_done_status,
    input logic                m_rd_req_valid,
    input logic                m_rd_req_ready,
    input logic [   ROW_W-1:0] m_rd_req_row,
    input logic                s_rd_rsp_valid,
    input logic                m_wr_req_valid,
    input logic                m_wr_req_ready,
    input logic [   ROW_W-1:0] m_wr_req_row,
    input logic [   LANES-1:0] m_wr_req_mask,
    input logic [32*LANES-1:0] m_wr_req_data,
    input logic                s_fetch_req_ready,
    input logic                m_fetch_rsp_valid,
    input logic                m_fetch_rsp_ready,
    input logic [       511:0] m_fetch_rsp_data,
    input logic                m_fetch_rsp_last,
    input logic [         1:0] m_fetch_rsp_resp,
    input logic                s_cpl_req_ready,
    input logic                m_mod_valid,
    input logic                m_mod_ready,
    input logic [         5:0] m_mod_index,
    input logic [        31:0] m_mod_q,
    input logic [        31:0] m_mod_root,
    input logic [        31:0] m_mod_root_inv,
    input logic                wr_hold,
    input logic                wr_fresh_pick,
    input logic                wr_pick,
    input logic                rd_hold,
    input logic                rd_fresh_pick,
    input logic                rd_pick
);

  int taken;
  int reported;

  always @(posedge clk) begin
    if (rst) begin
      taken = 0;
      reported = 0;
    end else begin
      if (s_issue_valid && s_issue_ready) taken++;
      if (m_done_valid && m_done_ready) reported++;
    end
  end

  // nothing taken in reset
  assert property (@(posedge clk) rst |-> !s_issue_ready && !s_fetch_req_ready && !s_cpl_req_ready);

  // held outputs
  assert property (@(posedge clk) disable iff (rst)
      m_done_valid && !m_done_ready |=> m_done_valid && $stable({m_done_slot, m_done_status}));
  assert property (@(posedge clk) disable iff (rst)
      m_mod_valid && !m_mod_ready |=> m_mod_valid
      && $stable({m_mod_index, m_mod_q, m_mod_root, m_mod_root_inv}));
  assert property (@(posedge clk) disable iff (rst)
      m_fetch_rsp_valid && !m_fetch_rsp_ready |=> m_fetch_rsp_valid
      && $stable({m_fetch_rsp_data, m_fetch_rsp_last, m_fetch_rsp_resp}));
  assert property (@(posedge clk) disable iff (rst)
      m_rd_req_valid && !m_rd_req_ready |=> m_rd_req_valid && $stable(m_rd_req_row));
  assert property (@(posedge clk) disable iff (rst)
      m_wr_req_valid && !m_wr_req_ready |=> m_wr_req_valid
      && $stable({m_wr_req_row, m_wr_req_mask, m_wr_req_data}));

  // a waiting request kept against the turn
  c_write_held_over_turn :
  cover property (@(posedge clk) disable iff (rst) wr_hold && wr_fresh_pick != wr_pick);
  c_read_held_over_turn :
  cover property (@(posedge clk) disable iff (rst) rd_hold && rd_fresh_pick != rd_pick);

  // one report per instruction taken, never ahead of it
  assert property (@(posedge clk) disable iff (rst) reported <= taken);
  assert property (@(posedge clk) disable iff (rst) m_done_valid |-> reported < taken);

  // a modulus record is accepted only in range
  assert property (@(posedge clk) disable iff (rst)
      m_mod_valid |-> m_mod_q[0] && m_mod_q < 32'h8000_0000 && m_mod_q > 32'h1_0000
      && m_mod_root < m_mod_q && m_mod_root_inv < m_mod_q);

  // the unit is never chained, writes something and gets read data on time
  assert property (@(posedge clk) disable iff (rst)
      s_issue_valid |-> !s_issue_chain_in && !s_issue_chain_out);
  assert property (@(posedge clk) disable iff (rst) m_wr_req_valid |-> |m_wr_req_mask);
  assert property (@(posedge clk) disable iff (rst)
      s_rd_rsp_valid |-> $past(m_rd_req_valid && m_rd_req_ready, `DBF_SPM_RD_LATENCY));

endmodule

module dbf_mem_shim_sva (
    input logic clk,
    input logic rst,
    input logic compute_rst,
    input logic drain_reg,
    input logic clear,
    input logic s_axi_arready,
    input logic s_axi_awready,
    input logic s_axi_wready,
    input logic s_axi_rvalid,
    input logic s_axi_bvalid,
    input logic m_axi_rready,
    input logic m_axi_bready,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [63:0] m_axi_wstrb
);

  // nothing passes to the unit while it is in reset or draining
  assert property (@(posedge clk) compute_rst || drain_reg || rst |-> !s_axi_arready
      && !s_axi_awready && !s_axi_wready && !s_axi_rvalid && !s_axi_bvalid);
  assert property (@(posedge clk) rst |-> !m_axi_rready && !m_axi_bready);

  // a drain ends only when nothing is owed
  assert property (@(posedge clk) disable iff (rst)
      drain_reg && !compute_rst |=> drain_reg || $past(clear));

  // beats sent while draining carry no strobes unless already queued
  assert property (@(posedge clk) disable iff (rst)
      $past(drain_reg) && drain_reg && m_axi_wvalid && $rose(m_axi_wvalid) |-> m_axi_wstrb == '0);

endmodule

module dbf_mem_wr_sva #(
    parameter int BEATS_PER_ROW = 16,
    parameter int ROW_BUFFERS = 2
) (
    input logic clk,
    input logic rst,
    input logic m_rd_valid,
    input logic m_rd_ready,
    input logic m_axi_wvalid,
    input logic m_axi_wready
);

  longint unsigned granted;
  longint unsigned sent;

  always @(posedge clk) begin
    if (rst) begin
      granted = 0;
      sent = 0;
    end else begin
      if (m_rd_valid && m_rd_ready) granted++;
      if (m_axi_wvalid && m_axi_wready) sent++;
    end
  end

  // Row reads are boosted, so the engine must never hold more rows than its buffers ahead of
  // the w channel. The extra beat is the one waiting in the w register after its row was freed.
  assert property (@(posedge clk) disable iff (rst)
      granted * BEATS_PER_ROW <= sent + ROW_BUFFERS * BEATS_PER_ROW + 1);

endmodule

bind dbf_mem_wr dbf_mem_wr_sva #(
    .BEATS_PER_ROW(BEATS_PER_ROW),
    .ROW_BUFFERS  (ROW_BUFFERS)
) u_wr_sva (
    .clk         (clk),
    .rst         (rst),
    .m_rd_valid  (m_rd_valid),
    .m_rd_ready  (m_rd_ready),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready)
);

bind dbf_mem dbf_mem_axi_sva u_m0_axi_sva (
    .clk    (clk),
    .rst    (rst),
    .awvalid(m0_axi_awvalid),
    .awready(m0_axi_awready),
    .awid   (m0_axi_awid),
    .awaddr (m0_axi_awaddr),
    .awlen  (m0_axi_awlen),
    .wvalid (m0_axi_wvalid),
    .wready (m0_axi_wready),
    .wdata  (m0_axi_wdata),
    .wstrb  (m0_axi_wstrb),
    .wlast  (m0_axi_wlast),
    .bvalid (m0_axi_bvalid),
    .bready (m0_axi_bready),
    .bid    (m0_axi_bid),
    .arvalid(m0_axi_arvalid),
    .arready(m0_axi_arready),
    .arid   (m0_axi_arid),
    .araddr (m0_axi_araddr),
    .arlen  (m0_axi_arlen),
    .rvalid (m0_axi_rvalid),
    .rready (m0_axi_rready),
    .rid    (m0_axi_rid),
    .rlast  (m0_axi_rlast)
);

bind dbf_mem dbf_mem_axi_sva u_m1_axi_sva (
    .clk    (clk),
    .rst    (rst),
    .awvalid(m1_axi_awvalid),
    .awready(m1_axi_awready),
    .awid   (m1_axi_awid),
    .awaddr (m1_axi_awaddr),
    .awlen  (m1_axi_awlen),
    .wvalid (m1_axi_wvalid),
    .wready (m1_axi_wready),
    .wdata  (m1_axi_wdata),
    .wstrb  (m1_axi_wstrb),
    .wlast  (m1_axi_wlast),
    .bvalid (m1_axi_bvalid),
    .bready (m1_axi_bready),
    .bid    (m1_axi_bid),
    .arvalid(m1_axi_arvalid),
    .arready(m1_axi_arready),
    .arid   (m1_axi_arid),
    .araddr (m1_axi_araddr),
    .arlen  (m1_axi_arlen),
    .rvalid (m1_axi_rvalid),
    .rready (m1_axi_rready),
    .rid    (m1_axi_rid),
    .rlast  (m1_axi_rlast)
);

bind dbf_mem_shim dbf_mem_axi_sva u_port_axi_sva (
    .clk    (clk),
    .rst    (rst),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .awid   (m_axi_awid),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .bid    (m_axi_bid),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .arid   (m_axi_arid),
    .araddr (m_axi_araddr),
    .arlen  (m_axi_arlen),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready),
    .rid    (m_axi_rid),
    .rlast  (m_axi_rlast)
);

bind dbf_mem dbf_mem_sva #(
    .LANES(LANES),
    .ROW_W(ROW_W)
) u_mem_sva (
    .clk              (clk),
    .rst              (rst),
    .s_issue_valid    (s_issue_valid),
    .s_issue_ready    (s_issue_ready),
    .s_issue_chain_in (s_issue_chain_in),
    .s_issue_chain_out(s_issue_chain_out),
    .m_done_valid     (m_done_valid),
    .m_done_ready     (m_done_ready),
    .m_done_slot      (m_done_slot),
    .m_done_status    (m_done_status),
    .m_rd_req_valid   (m_rd_req_valid),
    .m_rd_req_ready   (m_rd_req_ready),
    .m_rd_req_row     (m_rd_req_row),
    .s_rd_rsp_valid   (s_rd_rsp_valid),
    .m_wr_req_valid   (m_wr_req_valid),
    .m_wr_req_ready   (m_wr_req_ready),
    .m_wr_req_row     (m_wr_req_row),
    .m_wr_req_mask    (m_wr_req_mask),
    .m_wr_req_data    (m_wr_req_data),
    .s_fetch_req_ready(s_fetch_req_ready),
    .m_fetch_rsp_valid(m_fetch_rsp_valid),
    .m_fetch_rsp_ready(m_fetch_rsp_ready),
    .m_fetch_rsp_data (m_fetch_rsp_data),
    .m_fetch_rsp_last (m_fetch_rsp_last),
    .m_fetch_rsp_resp (m_fetch_rsp_resp),
    .s_cpl_req_ready  (s_cpl_req_ready),
    .m_mod_valid      (m_mod_valid),
    .m_mod_ready      (m_mod_ready),
    .m_mod_index      (m_mod_index),
    .m_mod_q          (m_mod_q),
    .m_mod_root       (m_mod_root),
    .m_mod_root_inv   (m_mod_root_inv),
    .wr_hold          (wr_hold_reg),
    .wr_fresh_pick    (wr_fresh_pick),
    .wr_pick          (wr_pick),
    .rd_hold          (rd_hold_reg),
    .rd_fresh_pick    (rd_fresh_pick),
    .rd_pick          (rd_pick)
);

bind dbf_mem_shim dbf_mem_shim_sva u_shim_sva (
    .clk          (clk),
    .rst          (rst),
    .compute_rst  (compute_rst),
    .drain_reg    (drain_reg),
    .clear        (clear),
    .s_axi_arready(s_axi_arready),
    .s_axi_awready(s_axi_awready),
    .s_axi_wready (s_axi_wready),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_bvalid (s_axi_bvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_bready (m_axi_bready),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wstrb  (m_axi_wstrb)
);
