module dbf_pmr_sva (
    input logic        clk,
    input logic        rst,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        qreqn,
    input logic        qacceptn,
    input logic        qdeny,
    input logic        pwr_iso_req,
    input logic        pwr_ret_req,
    input logic        pwr_down_req,
    input logic        pwr_down_ack,
    input logic        cluster_clock_enable,
    input logic        compute_rst,
    input logic        soft_rst,
    input logic        wake_rst,
    input logic        wake_clear,
    input logic        cp_idle,
    input logic [ 1:0] axi_idle,
    input logic        soft_reset_start,
    input logic        soft_reset_busy,
    input logic [31:0] q_timeout,
    input logic [ 3:0] cfg_ring_size_write,
    input logic        cfg_cpl_size_write,
    input logic [ 3:0] ring_resume_valid
);

  // no transfer in reset
  assert property (@(posedge clk) rst |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  assert property (@(posedge clk) rst |=> !s_axil_bvalid && !s_axil_rvalid);

  // host side of the handshakes, checked so that a faulty testbench shows
  assert property (@(posedge clk) disable iff (rst)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  assert property (@(posedge clk) disable iff (rst)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ));
  assert property (@(posedge clk) disable iff (rst)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // slave responses
  assert property (@(posedge clk) disable iff (rst)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  assert property (@(posedge clk) disable iff (rst)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ));

  // a response only for a request taken: count requests against responses
  int writes_open;
  int reads_open;
  int aw_taken;
  int w_taken;

  always @(posedge clk) begin
    if (rst) begin
      aw_taken <= 0;
      w_taken <= 0;
      reads_open <= 0;
    end else begin
      aw_taken <= aw_taken + int'(s_axil_awvalid && s_axil_awready)
          - int'(s_axil_bvalid && s_axil_bready);
      w_taken <= w_taken + int'(s_axil_wvalid && s_axil_wready)
          - int'(s_axil_bvalid && s_axil_bready);
      reads_open <= reads_open + int'(s_axil_arvalid && s_axil_arready)
          - int'(s_axil_rvalid && s_axil_rready);
    end
  end

  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> aw_taken > 0 && w_taken > 0);
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> reads_open > 0);
  assert property (@(posedge clk) disable iff (rst) aw_taken <= 1 && w_taken <= 1 && reads_open <= 1);

  // Q-channel: accept and deny are never active together
  assert property (@(posedge clk) disable iff (rst) !(!qacceptn && qdeny));

  // Q-channel: device transitions only in the legal order
  assert property (@(posedge clk) disable iff (rst) $fell(qacceptn) |-> !qreqn && !qdeny);
  assert property (@(posedge clk) disable iff (rst) $rose(qacceptn) |-> qreqn);
  assert property (@(posedge clk) disable iff (rst) $rose(qdeny) |-> !qreqn && qacceptn);
  assert property (@(posedge clk) disable iff (rst) $fell(qdeny) |-> qreqn);

  // Q-channel: controller side, so a faulty testbench shows
  assert property (@(posedge clk) disable iff (rst) $fell(qreqn) |-> qacceptn && !qdeny);
  assert property (@(posedge clk) disable iff (rst) $rose(qreqn) |-> !qacceptn || qdeny);

  // Every request takes its reset value at each edge of the cluster reset, so
  // isolation and retention can fall together at its last edge.
  logic reset_last;
  logic ret_last;

  always @(posedge clk) begin
    reset_last <= rst;
    ret_last   <= pwr_ret_req;
  end

  // The Q-channel controller is not reset with the cluster, so the handshake
  // holds through every cluster reset and across its last edge. The outputs
  // are known from the second cycle of the first reset.
  bit reset_seen = 1'b0;
  bit reset_seen_last = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
    reset_seen_last <= reset_seen;
  end

  wire in_reset_edge = reset_seen_last && (rst || reset_last);

  a_reset_accept_deny_exclusive :
  assert property (@(posedge clk) in_reset_edge |-> !(!qacceptn && qdeny));
  a_reset_accept_falls :
  assert property (@(posedge clk) in_reset_edge && $fell(qacceptn) |-> $past(!qreqn && !qdeny));
  a_reset_accept_rises :
  assert property (@(posedge clk) in_reset_edge && $rose(qacceptn) |-> $past(qreqn && !qdeny));
  a_reset_deny_rises :
  assert property (@(posedge clk) in_reset_edge && $rose(qdeny) |-> $past(!qreqn && qacceptn));
  a_reset_deny_falls :
  assert property (@(posedge clk) in_reset_edge && $fell(qdeny) |-> $past(qreqn));

  // qacceptn takes qreqn at every edge of the reset while the switch reports
  // power and no power-off request is withdrawn
  a_reset_accept_level :
  assert property (@(posedge clk) reset_seen_last && reset_last |-> !qdeny && qacceptn == $past(
      qreqn && !pwr_down_ack && !pwr_down_req
  ));

  // controller side: a denied request is withdrawn before a reset, and qreqn
  // moves only as the handshake allows while the cluster is in reset
  a_reset_no_denied_request :
  assert property (@(posedge clk) reset_seen && rst && qdeny |-> qreqn);
  a_reset_request_falls :
  assert property (@(posedge clk) in_reset_edge && $fell(qreqn) |-> $past(qacceptn && !qdeny));
  a_reset_request_rises :
  assert property (@(posedge clk) in_reset_edge && $rose(qreqn) |-> $past(!qacceptn || qdeny));

  // power switch requests rise as isolation, retention, power-off and fall in reverse
  assert property (@(posedge clk) disable iff (rst) pwr_ret_req |-> pwr_iso_req);
  assert property (@(posedge clk) disable iff (rst) pwr_down_req |-> pwr_ret_req);
  assert property (@(posedge clk) disable iff (rst) $rose(pwr_ret_req) |-> $past(pwr_iso_req));
  assert property (@(posedge clk) disable iff (rst) $rose(pwr_down_req) |-> $past(pwr_ret_req));
  assert property (@(posedge clk) disable iff (rst || reset_last) $fell(pwr_iso_req) |-> !ret_last);
  assert property (@(posedge clk) disable iff (rst) $fell(pwr_ret_req) |-> $past(!pwr_down_req));

  // four-phase with the switch
  assert property (@(posedge clk) disable iff (rst) $fell(pwr_down_req) |-> $past(pwr_down_ack));
  assert property (@(posedge clk) disable iff (rst) $fell(pwr_ret_req) |-> !pwr_down_ack);

  // isolation is up whenever the compute domain is gated, and the cluster has
  // accepted whenever isolation is up
  assert property (@(posedge clk) disable iff (rst) pwr_iso_req |-> !qacceptn);
  assert property (@(posedge clk) disable iff (rst) !cluster_clock_enable |-> !qacceptn);

  // isolation and retention held while the switch reports the domain off,
  // also when a cluster reset meets the switch off
  assert property (@(posedge clk) disable iff (rst) pwr_down_ack |-> pwr_iso_req && pwr_ret_req);

  // the gate, open through a reset, is closed once it has ended
  assert property (@(posedge clk) disable iff (rst)
      pwr_down_ack && !reset_last |-> !cluster_clock_enable);

  // The domain resets are the cluster reset or a soft or power-up reset
  // register. The clock-gate block takes its compute reset from a copy in the
  // reset synchronizer, which must follow them in the same cycles.
  wire retained_rst = rst || soft_rst || wake_clear;

  a_compute_reset_copy :
  assert property (@(posedge clk) compute_rst == (rst || soft_rst || wake_rst));

  // a powered, clocked compute reset before isolation ends, and a retained
  // reset too after a cluster reset that the domain did not see
  logic domain_reset_due;
  logic retained_reset_due;
  wire  domain_reset_now = compute_rst && cluster_clock_enable && !pwr_down_ack;
  wire  retained_reset_now = retained_rst && cluster_clock_enable && !pwr_down_ack;

  always @(posedge clk) begin
    if (pwr_down_ack || (rst && !domain_reset_now)) domain_reset_due <= 1'b1;
    else if (domain_reset_now) domain_reset_due <= 1'b0;
    if (rst && !retained_reset_now) retained_reset_due <= 1'b1;
    else if (retained_reset_now) retained_reset_due <= 1'b0;
  end

  assert property (@(posedge clk) disable iff (rst) $fell(pwr_iso_req) |-> !domain_reset_due);
  assert property (@(posedge clk) disable iff (rst) qacceptn |-> !retained_reset_due);

  // the retained reset never comes without the compute reset
  assert property (@(posedge clk) retained_rst |-> compute_rst);

  // a request to the retained ring positions is sent only in a cycle whose
  // edge clocks the compute domain out of reset
  a_retained_request_reaches :
  assert property (@(posedge clk) disable iff (rst)
      (cfg_ring_size_write != 4'd0) || cfg_cpl_size_write || (ring_resume_valid != 4'd0)
      |-> cluster_clock_enable && !compute_rst);

  // Outside a reset, accept only once the drain is complete, with no AXI
  // transaction and no soft reset open or starting. An accept at the last edge
  // of a reset is checked above, because the reset has emptied the cluster.
  assert property (@(posedge clk) disable iff (rst) $fell(
      qacceptn
  ) && !reset_last |-> $past(
      cp_idle && (&axi_idle) && !soft_reset_busy && !soft_reset_start
  ));

  // an answer within the time-out, counted from the request
  logic [32:0] q_wait;

  always @(posedge clk) begin
    if (rst || qreqn || !qacceptn || qdeny) q_wait <= '0;
    else q_wait <= q_wait + 1'b1;
  end

  assert property (@(posedge clk) disable iff (rst)
      !qreqn && qacceptn && !qdeny |-> q_wait <= ((q_timeout > 32'd4) ? {1'b0, q_timeout} : 33'd4) + 33'd1);

endmodule

bind dbf_pmr dbf_pmr_sva u_pmr_sva (
    .clk                 (clk),
    .rst                 (rst),
    .s_axil_awvalid      (s_axil_awvalid),
    .s_axil_awready      (s_axil_awready),
    .s_axil_awaddr       (s_axil_awaddr),
    .s_axil_wvalid       (s_axil_wvalid),
    .s_axil_wready       (s_axil_wready),
    .s_axil_wdata        (s_axil_wdata),
    .s_axil_wstrb        (s_axil_wstrb),
    .s_axil_bvalid       (s_axil_bvalid),
    .s_axil_bready       (s_axil_bready),
    .s_axil_bresp        (s_axil_bresp),
    .s_axil_arvalid      (s_axil_arvalid),
    .s_axil_arready      (s_axil_arready),
    .s_axil_araddr       (s_axil_araddr),
    .s_axil_rvalid       (s_axil_rvalid),
    .s_axil_rready       (s_axil_rready),
    .s_axil_rdata        (s_axil_rdata),
    .s_axil_rresp        (s_axil_rresp),
    .qreqn               (qreqn),
    .qacceptn            (qacceptn),
    .qdeny               (qdeny),
    .pwr_iso_req         (pwr_iso_req),
    .pwr_ret_req         (pwr_ret_req),
    .pwr_down_req        (pwr_down_req),
    .pwr_down_ack        (pwr_down_ack),
    .cluster_clock_enable(cluster_clock_enable),
    .compute_rst         (compute_rst),
    .soft_rst            (u_power.soft_rst_reg),
    .wake_rst            (u_power.wake_rst_reg),
    .wake_clear          (u_power.wake_clear_reg),
    .cp_idle             (cp_idle),
    .axi_idle            (axi_idle),
    .soft_reset_start    (soft_reset_start),
    .soft_reset_busy     (soft_reset_busy),
    .q_timeout           (q_timeout_reg),
    .cfg_ring_size_write (cfg_ring_size_write),
    .cfg_cpl_size_write  (cfg_cpl_size_write),
    .ring_resume_valid   (ring_resume_valid)
);
