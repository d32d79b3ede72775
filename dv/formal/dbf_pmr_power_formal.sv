module dbf_pmr_power_formal (
    input logic        clk,
    input logic        rst,
    input logic        soft_reset_request,
    input logic        fetch_enable,
    input logic        q_enable,
    input logic [31:0] q_timeout,
    input logic        cp_idle,
    input logic [ 1:0] axi_idle,
    input logic [ 1:0] shim_clear,
    input logic        qreqn,
    input logic        pwr_down_ack
);

  localparam logic [31:0] DRAIN_SETTLE = 32'd4;

  logic       qacceptn;
  logic       qdeny;
  logic       pwr_iso_req;
  logic       pwr_ret_req;
  logic       pwr_down_req;
  logic       compute_hold_next;
  logic       retained_hold_next;
  logic       cluster_clock_enable;
  logic       cfg_fetch_enable;
  logic       soft_reset_start;
  logic       soft_reset_busy;
  logic       compute_reset_status;
  logic       compute_running;
  logic       quiesced;
  logic [2:0] pm_state;

  dbf_pmr_power dut (
      .clk                 (clk),
      .rst                 (rst),
      .soft_reset_request  (soft_reset_request),
      .fetch_enable        (fetch_enable),
      .q_enable            (q_enable),
      .q_timeout           (q_timeout),
      .cp_idle             (cp_idle),
      .axi_idle            (axi_idle),
      .shim_clear          (shim_clear),
      .qreqn               (qreqn),
      .qacceptn            (qacceptn),
      .qdeny               (qdeny),
      .pwr_iso_req         (pwr_iso_req),
      .pwr_ret_req         (pwr_ret_req),
      .pwr_down_req        (pwr_down_req),
      .pwr_down_ack        (pwr_down_ack),
      .compute_hold_next   (compute_hold_next),
      .retained_hold_next  (retained_hold_next),
      .cluster_clock_enable(cluster_clock_enable),
      .cfg_fetch_enable    (cfg_fetch_enable),
      .soft_reset_start    (soft_reset_start),
      .soft_reset_busy     (soft_reset_busy),
      .compute_reset_status(compute_reset_status),
      .compute_running     (compute_running),
      .quiesced            (quiesced),
      .pm_state            (pm_state)
  );

  // start in reset, with the outputs known from the second cycle
  logic started = 1'b0;
  logic settled = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    settled <= started;
  end

  always_comb if (!started) assume (rst);

  // The domain resets as a copy in the reset synchronizer carries them. A copy
  // is set with the cluster reset and loads the hold term at every edge, so
  // it reads as the cluster reset or the registered hold term.
  logic compute_hold_reg;
  logic retained_hold_reg;

  always_ff @(posedge clk) begin
    compute_hold_reg  <= compute_hold_next;
    retained_hold_reg <= retained_hold_next;
  end

  wire compute_rst = rst || compute_hold_reg;
  wire retained_rst = rst || retained_hold_reg;

  // the domain must see a powered, clocked reset before isolation ends, and
  // one of retained state too after a cluster reset that could not reach it
  logic domain_reset_due = 1'b1;
  logic retained_reset_due = 1'b1;
  wire  domain_reset_now = compute_rst && cluster_clock_enable && !pwr_down_ack;
  wire  retained_reset_now = retained_rst && cluster_clock_enable && !pwr_down_ack;

  always_ff @(posedge clk) begin
    if (pwr_down_ack || (rst && !domain_reset_now)) domain_reset_due <= 1'b1;
    else if (domain_reset_now) domain_reset_due <= 1'b0;
    if (rst && !retained_reset_now) retained_reset_due <= 1'b1;
    else if (retained_reset_now) retained_reset_due <= 1'b0;
  end

  // previous cycle
  logic past_valid;
  logic past_qreqn;
  logic past_qacceptn;
  logic past_qdeny;
  logic past_iso;
  logic past_ret;
  logic past_down;
  logic past_ack;
  logic past_drained;
  logic past_compute_rst;
  logic past_rst;

  always_ff @(posedge clk) begin
    past_valid <= !rst;
    past_rst <= rst;
    past_qreqn <= qreqn;
    past_qacceptn <= qacceptn;
    past_qdeny <= qdeny;
    past_iso <= pwr_iso_req;
    past_ret <= pwr_ret_req;
    past_down <= pwr_down_req;
    past_ack <= pwr_down_ack;
    past_drained <= cp_idle && (&axi_idle) && !soft_reset_busy && !soft_reset_start;
    past_compute_rst <= compute_rst;
  end

  // Controller and switch follow their four-phase handshakes, and neither is
  // reset with the cluster. A denied request is withdrawn before a reset.
  always_comb begin
    if (settled) begin
      if (!qreqn && past_qreqn) assume (past_qacceptn && !past_qdeny);
      if (qreqn && !past_qreqn) assume (!past_qacceptn || past_qdeny);
      if (rst && qdeny) assume (qreqn);
    end
    if (started && pwr_down_ack && !past_ack) assume (past_down);
    if (started && !pwr_down_ack && past_ack) assume (!past_down);
  end

  // rst comes through the reset synchronizer, which holds it for two cycles
  logic [1:0] reset_length = 2'd0;

  always_ff @(posedge clk) begin
    if (!rst) reset_length <= 2'd0;
    else if (reset_length != 2'd2) reset_length <= reset_length + 1'b1;
  end

  always_comb if (!rst) assume (reset_length != 2'd1);

  // Q_TIMEOUT is set while no request is pending
  logic [31:0] past_timeout;

  always_ff @(posedge clk) past_timeout <= q_timeout;

  always_comb begin
    if (!rst && past_valid && !qreqn && !past_qreqn) assume (q_timeout == past_timeout);
  end

  // cycles since the request while the device has neither accepted nor denied
  logic [32:0] wait_count;

  always_ff @(posedge clk) begin
    if (rst || qreqn || !qacceptn || qdeny) wait_count <= '0;
    else wait_count <= wait_count + 1'b1;
  end

  wire [32:0] deny_after = (q_timeout > DRAIN_SETTLE) ? {1'b0, q_timeout} : {1'b0, DRAIN_SETTLE};

  // every cycle out of reset, the first one included
  always_comb begin
    if (!rst && started) begin
      assert (!pwr_down_ack || (pwr_iso_req && pwr_ret_req));
      assert (!qacceptn || !retained_reset_due);
      if (!pwr_iso_req && past_iso) assert (!domain_reset_due);

      // the copies follow the domain reset registers in the same cycle
      assert (compute_hold_reg == (dut.soft_rst_reg || dut.wake_rst_reg));
      assert (retained_hold_reg == (dut.soft_rst_reg || dut.wake_clear_reg));

      // state invariants that carry the induction
      if (dut.state_reg <= 3'd1 || dut.state_reg == 3'd5) assert (!domain_reset_due);
      if (dut.reset_wake_reg) assert (dut.state_reg == 3'd4);
      assert (dut.wake_clear_reg == (dut.wake_rst_reg && dut.reset_wake_reg));
      if (retained_reset_due) assert (dut.reset_wake_reg);
      if (dut.state_reg == 3'd3) assert (!cluster_clock_enable);
      if (dut.state_reg == 3'd2 && cluster_clock_enable) assert (dut.step_reg == 3'd0 && past_rst);
      if (dut.state_reg == 3'd2) assert (!domain_reset_due);
      if (dut.state_reg == 3'd4 && dut.step_reg != 3'd0) begin
        assert (cluster_clock_enable);
        if (dut.step_reg != 3'd1 || dut.wake_count_reg != 0) begin
          assert (!domain_reset_due && !retained_reset_due);
        end
      end
    end
  end

  // Q-channel device side in reset and across its last edge
  always_comb begin
    if (settled && (rst || past_rst)) begin
      assert (!(!qacceptn && qdeny));
      if (!qacceptn && past_qacceptn) assert (!past_qreqn && !past_qdeny);
      if (qacceptn && !past_qacceptn) assert (past_qreqn && !past_qdeny);
      if (qdeny && !past_qdeny) assert (!past_qreqn && past_qacceptn);
      if (!qdeny && past_qdeny) assert (past_qreqn);
    end
    if (settled && past_rst) assert (!qdeny && qacceptn == (past_qreqn && !past_ack && !past_down));
  end

  always_comb begin
    if (!rst && past_valid) begin
      // Q-channel device side
      assert (!(!qacceptn && qdeny));
      if (!qacceptn && past_qacceptn) assert (!past_qreqn && past_drained);
      if (qacceptn && !past_qacceptn) assert (past_qreqn && !past_iso && !past_ack);
      if (qdeny && !past_qdeny) assert (!past_qreqn && past_qacceptn);
      if (!qdeny && past_qdeny) assert (past_qreqn);

      // the gate, open through a cluster reset, closes after it while the switch is off
      assert (!pwr_down_ack || !cluster_clock_enable);

      // power switch order
      assert (!pwr_ret_req || pwr_iso_req);
      assert (!pwr_down_req || pwr_ret_req);
      assert (!pwr_iso_req || !qacceptn);
      if (pwr_iso_req && !past_iso) assert (!past_qacceptn);
      if (pwr_ret_req && !past_ret) assert (past_iso);
      if (pwr_down_req && !past_down) assert (past_ret);
      if (!pwr_down_req && past_down) assert (past_ack && past_qreqn);
      if (!pwr_ret_req && past_ret) assert (!past_down && !past_ack && !past_compute_rst);
      if (!pwr_iso_req && past_iso) assert (!past_ret);
      assert (!compute_running || qacceptn);

      // request levels in each state and step
      assert (dut.state_reg <= 3'd5);
      assert (dut.soft_state_reg != 2'd3);
      assert (dut.soft_rst_reg == (dut.soft_state_reg == 2'd1));
      assert (dut.wake_rst_reg == (dut.state_reg == 3'd4 && dut.step_reg == 3'd1));
      if (dut.soft_state_reg != 2'd0) assert (dut.state_reg <= 3'd1 || dut.state_reg == 3'd5);
      case (dut.state_reg)
        3'd2: begin
          assert (dut.step_reg <= 3'd3);
          assert (pwr_iso_req == (dut.step_reg >= 3'd1));
          assert (pwr_ret_req == (dut.step_reg >= 3'd2));
          assert (pwr_down_req == (dut.step_reg == 3'd3));
          assert (!pwr_down_ack || dut.step_reg == 3'd3);
        end
        3'd3: assert (pwr_iso_req && pwr_ret_req && pwr_down_req && pwr_down_ack);
        3'd4: begin
          assert (dut.step_reg <= 3'd4);
          assert (!pwr_down_req);
          assert (qreqn || dut.reset_wake_reg);
          assert (pwr_iso_req == (dut.step_reg <= 3'd3));
          assert (pwr_ret_req == (dut.step_reg <= 3'd2));
          assert (!pwr_down_ack || dut.step_reg == 3'd0);
        end
        default: assert (!pwr_iso_req && !pwr_ret_req && !pwr_down_req && !pwr_down_ack);
      endcase

      // answer within the time-out, with the drain count as its witness
      assert (qdeny == (dut.state_reg == 3'd5));
      assert (qacceptn == (dut.state_reg <= 3'd1 || dut.state_reg == 3'd5));
      if (dut.state_reg == 3'd0) assert (wait_count == '0);
      if (dut.state_reg == 3'd1) begin
        assert (!qreqn);
        assert (wait_count == {1'b0, dut.drain_count_reg} + 33'd1);
        assert (dut.drain_count_reg <= deny_after[31:0]);
      end
      if (!qreqn && qacceptn && !qdeny) assert (wait_count <= deny_after + 33'd1);
    end
  end

endmodule
