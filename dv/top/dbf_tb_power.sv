`include "dbf_defs.vh"

module dbf_tb_power (
    input  logic clk,
    input  logic rst,
    output logic qreqn,
    input  logic qacceptn,
    input  logic qdeny,
    input  logic qactive,
    input  logic pwr_iso_req,
    input  logic pwr_ret_req,
    input  logic pwr_down_req,
    output logic pwr_down_ack
);

  import dbf_tb_pkg::*;

  int unsigned switch_delay = 24;
  int unsigned switch_count;
  longint unsigned off_cycles;
  longint unsigned power_downs;

  // power switch
  always @(posedge clk) begin
    if (rst) begin
      pwr_down_ack <= 1'b0;
      switch_count = 0;
    end else begin
      if (pwr_down_req != pwr_down_ack) begin
        switch_count++;
        if (switch_count >= switch_delay) begin
          pwr_down_ack <= pwr_down_req;
          if (pwr_down_req) power_downs++;
          switch_count = 0;
        end
      end else begin
        switch_count = 0;
      end
      if (pwr_down_ack) off_cycles++;
    end
  end

  // The compute domain's outputs are driven with new random values in every
  // cycle from the switch-off request until the switch has closed again. The
  // nets are those between the two halves of the cluster, so the forces stand
  // for the unpowered domain and leave the product untouched.
  logic [1535:0] noise;
  bit noise_on;
  longint unsigned noise_cycles;

  always @(posedge clk) begin
    for (int i = 0; i < 48; i++) noise[i*32+:32] <= $urandom();
  end

  task automatic corrupt_domain();
    force u_cluster.ring_head = noise >> 0;
    force u_cluster.ring_halted = noise >> 7;
    force u_cluster.ring_fail_status = noise >> 14;
    force u_cluster.ring_fail_index = noise >> 21;
    force u_cluster.ring_in_window = noise >> 28;
    force u_cluster.cpl_tail = noise >> 35;
    force u_cluster.evt_cpl_written = noise >> 42;
    force u_cluster.evt_ring_halt = noise >> 49;
    force u_cluster.evt_cpl_error = noise >> 56;
    force u_cluster.evt_cpl_error_resp = noise >> 63;
    force u_cluster.evt_cpl_error_addr = noise >> 70;
    force u_cluster.cp_idle = noise >> 77;
    force u_cluster.window_count = noise >> 84;
    force u_cluster.unit_lookahead = noise >> 91;
    force u_cluster.unit_busy = noise >> 98;
    force u_cluster.mem0_awvalid = noise >> 105;
    force u_cluster.mem0_awid = noise >> 112;
    force u_cluster.mem0_awaddr = noise >> 119;
    force u_cluster.mem0_awlen = noise >> 126;
    force u_cluster.mem0_wvalid = noise >> 133;
    force u_cluster.mem0_wdata = noise >> 140;
    force u_cluster.mem0_wstrb = noise >> 147;
    force u_cluster.mem0_wlast = noise >> 154;
    force u_cluster.mem0_bready = noise >> 161;
    force u_cluster.mem0_arvalid = noise >> 168;
    force u_cluster.mem0_arid = noise >> 175;
    force u_cluster.mem0_araddr = noise >> 182;
    force u_cluster.mem0_arlen = noise >> 189;
    force u_cluster.mem0_rready = noise >> 196;
    force u_cluster.mem1_awvalid = noise >> 203;
    force u_cluster.mem1_awid = noise >> 210;
    force u_cluster.mem1_awaddr = noise >> 217;
    force u_cluster.mem1_awlen = noise >> 224;
    force u_cluster.mem1_wvalid = noise >> 231;
    force u_cluster.mem1_wdata = noise >> 238;
    force u_cluster.mem1_wstrb = noise >> 245;
    force u_cluster.mem1_wlast = noise >> 252;
    force u_cluster.mem1_bready = noise >> 259;
    force u_cluster.mem1_arvalid = noise >> 266;
    force u_cluster.mem1_arid = noise >> 273;
    force u_cluster.mem1_araddr = noise >> 280;
    force u_cluster.mem1_arlen = noise >> 287;
    force u_cluster.mem1_rready = noise >> 294;
    force u_cluster.xch_out_tvalid = noise >> 301;
    force u_cluster.xch_out_tdata = noise >> 308;
    force u_cluster.xch_out_tlast = noise >> 315;
    force u_cluster.xch_out_tdest = noise >> 322;
    force u_cluster.xch_out_tuser = noise >> 329;
    force u_cluster.xch_in_tready = noise >> 336;
    force u_cluster.xch_recv_number_step = noise >> 343;
    force u_cluster.xch_cts_peer = noise >> 350;
    force u_cluster.xch_cts_tag = noise >> 357;
    force u_cluster.xch_cts_take = noise >> 364;
  endtask

  task automatic restore_domain();
    release u_cluster.ring_head;
    release u_cluster.ring_halted;
    release u_cluster.ring_fail_status;
    release u_cluster.ring_fail_index;
    release u_cluster.ring_in_window;
    release u_cluster.cpl_tail;
    release u_cluster.evt_cpl_written;
    release u_cluster.evt_ring_halt;
    release u_cluster.evt_cpl_error;
    release u_cluster.evt_cpl_error_resp;
    release u_cluster.evt_cpl_error_addr;
    release u_cluster.cp_idle;
    release u_cluster.window_count;
    release u_cluster.unit_lookahead;
    release u_cluster.unit_busy;
    release u_cluster.mem0_awvalid;
    release u_cluster.mem0_awid;
    release u_cluster.mem0_awaddr;
    release u_cluster.mem0_awlen;
    release u_cluster.mem0_wvalid;
    release u_cluster.mem0_wdata;
    release u_cluster.mem0_wstrb;
    release u_cluster.mem0_wlast;
    release u_cluster.mem0_bready;
    release u_cluster.mem0_arvalid;
    release u_cluster.mem0_arid;
    release u_cluster.mem0_araddr;
    release u_cluster.mem0_arlen;
    release u_cluster.mem0_rready;
    release u_cluster.mem1_awvalid;
    release u_cluster.mem1_awid;
    release u_cluster.mem1_awaddr;
    release u_cluster.mem1_awlen;
    release u_cluster.mem1_wvalid;
    release u_cluster.mem1_wdata;
    release u_cluster.mem1_wstrb;
    release u_cluster.mem1_wlast;
    release u_cluster.mem1_bready;
    release u_cluster.mem1_arvalid;
    release u_cluster.mem1_arid;
    release u_cluster.mem1_araddr;
    release u_cluster.mem1_arlen;
    release u_cluster.mem1_rready;
    release u_cluster.xch_out_tvalid;
    release u_cluster.xch_out_tdata;
    release u_cluster.xch_out_tlast;
    release u_cluster.xch_out_tdest;
    release u_cluster.xch_out_tuser;
    release u_cluster.xch_in_tready;
    release u_cluster.xch_recv_number_step;
    release u_cluster.xch_cts_peer;
    release u_cluster.xch_cts_tag;
    release u_cluster.xch_cts_take;
  endtask

  // The forced nets are the unit ports themselves after elaboration, so the
  // noise stays off in reset, where the power ports still hold initial values
  // and the unit checkers are clocked.
  always @(posedge clk) begin
    if (!noise_on && !rst && (pwr_down_req || pwr_down_ack)) begin
      corrupt_domain();
      noise_on = 1;
    end else if (noise_on && (rst || (!pwr_down_req && !pwr_down_ack))) begin
      restore_domain();
      noise_on = 0;
    end
    if (noise_on) noise_cycles++;
  end

  // Power-off also loses every flop of the compute domain that is not
  // retained. Those that could reach retained state at the first edge of the
  // power-up reset are given random values here, once per power-down of a test
  // that sets scramble_enable, with their write strobes set as a flop coming
  // back from power-off may have them. The twiddle builder's held entry and
  // pending flag are retained and left alone, because a power-down can freeze
  // a build that the power-up then restarts from them.
  longint unsigned scrambles;
  int builds_frozen;
  bit scramble_enable;
  bit ack_last;

  task automatic scramble_domain();
`ifndef DBF_GATE_NETLIST
    if (u_cluster.u_core.u_ntt.u_tables.pending_reg) builds_frozen++;

    // modulus table load sequence in its store state
    u_cluster.u_core.u_tcu.state_reg = 3'd4;
    u_cluster.u_core.u_tcu.index_reg = 6'($urandom_range(0, 3));
    u_cluster.u_core.u_tcu.q_reg = $urandom();
    u_cluster.u_core.u_tcu.root_reg = $urandom();

    // twiddle table builder at its root capture, with table writes pending
    u_cluster.u_core.u_ntt.u_tables.state_reg = 3'd2;
    u_cluster.u_core.u_ntt.u_tables.wait_reg = 4'd1;
    u_cluster.u_core.u_ntt.u_tables.one_reg = $urandom();
    u_cluster.u_core.u_ntt.u_tables.row_write_reg = 1'b1;
    u_cluster.u_core.u_ntt.u_tables.seed_write_reg = 16'($urandom());
    u_cluster.u_core.u_ntt.u_tables.write_data_reg = $urandom();

    // row register leaves of the first four rows, writing
    u_cluster.u_core.u_msa.u_seq.u_rowreg.g_row[0].g_leaf[0].leaf_wr_en_reg = 1'b1;
    u_cluster.u_core.u_msa.u_seq.u_rowreg.g_row[0].g_leaf[0].leaf_wr_addr_reg = 13'($urandom_range(0, 63));
    u_cluster.u_core.u_msa.u_seq.u_rowreg.g_row[0].g_leaf[0].leaf_wr_data_reg = $urandom();
    u_cluster.u_core.u_msa.u_seq.u_rowreg.g_row[1].g_leaf[0].leaf_wr_en_reg = 1'b1;
    u_cluster.u_core.u_msa.u_seq.u_rowreg.g_row[1].g_leaf[0].leaf_wr_addr_reg = 13'($urandom_range(0, 63));
    u_cluster.u_core.u_msa.u_seq.u_rowreg.g_row[1].g_leaf[0].leaf_wr_data_reg = $urandom();
    u_cluster.u_core.u_msa.u_seq.u_rowreg.g_row[2].g_leaf[0].leaf_wr_en_reg = 1'b1;
    u_cluster.u_core.u_msa.u_seq.u_rowreg.g_row[2].g_leaf[0].leaf_wr_addr_reg = 13'($urandom_range(0, 63));
    u_cluster.u_core.u_msa.u_seq.u_rowreg.g_row[2].g_leaf[0].leaf_wr_data_reg = $urandom();
    u_cluster.u_core.u_msa.u_seq.u_rowreg.g_row[3].g_leaf[0].leaf_wr_en_reg = 1'b1;
    u_cluster.u_core.u_msa.u_seq.u_rowreg.g_row[3].g_leaf[0].leaf_wr_addr_reg = 13'($urandom_range(0, 63));
    u_cluster.u_core.u_msa.u_seq.u_rowreg.g_row[3].g_leaf[0].leaf_wr_data_reg = $urandom();

    // window leave stage holding a slot
    u_cluster.u_core.u_cp.u_window.leave_valid_reg = 1'b1;
    u_cluster.u_core.u_cp.u_window.leave_slot_reg = 6'($urandom());

    // fetch with a finished burst to split, and an entry into the window
    u_cluster.u_core.u_cp.u_fetch.u_burst.count_reg = 4'd1;
    u_cluster.u_core.u_cp.u_fetch.u_buf_a.count_reg = 5'd1;
    u_cluster.u_core.u_cp.u_fetch.pop_toggle_reg = 1'b0;
    u_cluster.u_core.u_cp.u_fetch.modload_pending_reg = 8'd0;
    u_cluster.u_core.u_cp.u_fetch.error_sent_reg = 1'b0;
    u_cluster.u_core.u_cp.u_pair.ent_valid_reg = 1'b1;
    u_cluster.u_core.u_cp.u_pair.ent_head_advance_reg = 1'b1;
    u_cluster.u_core.u_cp.u_pair.ent_ring_reg = 2'($urandom());
    u_cluster.u_core.u_cp.u_pair.ent_head_next_reg = 16'($urandom());
`endif
    scrambles++;
  endtask

  always @(posedge clk) begin
    if (scramble_enable && !rst && pwr_down_ack && !ack_last) scramble_domain();
    ack_last = pwr_down_ack;
  end

  // isolation checks
  localparam int KEPT_W = 2 * `DBF_NUM_RINGS * `DBF_RING_INDEX_W + `DBF_NUM_RINGS * `DBF_STATUS_W
      + `DBF_NUM_RINGS + `DBF_RING_INDEX_W;
  localparam int PORT_W = 2 * (2 * `DBF_AXI_ID_W + 2 * `DBF_ADDR_W + 2 * `DBF_AXI_LEN_W + `DBF_AXI_DATA_W
      + `DBF_AXI_STRB_W + 32);

  bit iso_seen;
  logic [KEPT_W-1:0] kept_expected;
  logic [PORT_W-1:0] ports_at_iso;
  longint unsigned iso_cycles;
  int clamp_leaks;
  int kept_leaks;
  int port_leaks;
  int retained_lost;
  int not_reset;
  int power_ups;

  always @(posedge clk) begin
    if (rst) begin
      iso_seen = 0;
    end else if (pwr_iso_req) begin
      if (!iso_seen) begin
        kept_expected = {u_cluster.ring_head, u_cluster.ring_halted, u_cluster.ring_fail_status, u_cluster.ring_fail_index, u_cluster.cpl_tail};
        ports_at_iso = {u_cluster.m0_axi_awvalid, u_cluster.m0_axi_awid, u_cluster.m0_axi_awaddr, u_cluster.m0_axi_awlen, u_cluster.m0_axi_awsize, u_cluster.m0_axi_awburst, u_cluster.m0_axi_awlock, u_cluster.m0_axi_awcache, u_cluster.m0_axi_awprot, u_cluster.m0_axi_wvalid, u_cluster.m0_axi_wdata, u_cluster.m0_axi_wstrb, u_cluster.m0_axi_wlast, u_cluster.m0_axi_bready, u_cluster.m0_axi_arvalid, u_cluster.m0_axi_arid, u_cluster.m0_axi_araddr, u_cluster.m0_axi_arlen, u_cluster.m0_axi_arsize, u_cluster.m0_axi_arburst, u_cluster.m0_axi_arlock, u_cluster.m0_axi_arcache, u_cluster.m0_axi_arprot, u_cluster.m0_axi_rready, u_cluster.m1_axi_awvalid, u_cluster.m1_axi_awid, u_cluster.m1_axi_awaddr, u_cluster.m1_axi_awlen, u_cluster.m1_axi_awsize, u_cluster.m1_axi_awburst, u_cluster.m1_axi_awlock, u_cluster.m1_axi_awcache, u_cluster.m1_axi_awprot, u_cluster.m1_axi_wvalid, u_cluster.m1_axi_wdata, u_cluster.m1_axi_wstrb, u_cluster.m1_axi_wlast, u_cluster.m1_axi_bready, u_cluster.m1_axi_arvalid, u_cluster.m1_axi_arid, u_cluster.m1_axi_araddr, u_cluster.m1_axi_arlen, u_cluster.m1_axi_arsize, u_cluster.m1_axi_arburst, u_cluster.m1_axi_arlock, u_cluster.m1_axi_arcache, u_cluster.m1_axi_arprot, u_cluster.m1_axi_rready};
        iso_seen = 1;
      end
      iso_cycles++;
`ifndef DBF_GATE_NETLIST
      if (u_cluster.u_aon.ring_in_window != '0 ||
        u_cluster.u_aon.evt_cpl_written != '0 ||
        u_cluster.u_aon.evt_ring_halt != '0 ||
        u_cluster.u_aon.evt_cpl_error != '0 ||
        u_cluster.u_aon.evt_cpl_error_resp != '0 ||
        u_cluster.u_aon.evt_cpl_error_addr != '0 ||
        u_cluster.u_aon.cp_idle != '1 ||
        u_cluster.u_aon.window_count != '0 ||
        u_cluster.u_aon.unit_lookahead != '0 ||
        u_cluster.u_aon.unit_busy != '0 ||
        u_cluster.u_aon.mem0_awvalid != '0 ||
        u_cluster.u_aon.mem0_awid != '0 ||
        u_cluster.u_aon.mem0_awaddr != '0 ||
        u_cluster.u_aon.mem0_awlen != '0 ||
        u_cluster.u_aon.mem0_wvalid != '0 ||
        u_cluster.u_aon.mem0_wdata != '0 ||
        u_cluster.u_aon.mem0_wstrb != '0 ||
        u_cluster.u_aon.mem0_wlast != '0 ||
        u_cluster.u_aon.mem0_bready != '0 ||
        u_cluster.u_aon.mem0_arvalid != '0 ||
        u_cluster.u_aon.mem0_arid != '0 ||
        u_cluster.u_aon.mem0_araddr != '0 ||
        u_cluster.u_aon.mem0_arlen != '0 ||
        u_cluster.u_aon.mem0_rready != '0 ||
        u_cluster.u_aon.mem1_awvalid != '0 ||
        u_cluster.u_aon.mem1_awid != '0 ||
        u_cluster.u_aon.mem1_awaddr != '0 ||
        u_cluster.u_aon.mem1_awlen != '0 ||
        u_cluster.u_aon.mem1_wvalid != '0 ||
        u_cluster.u_aon.mem1_wdata != '0 ||
        u_cluster.u_aon.mem1_wstrb != '0 ||
        u_cluster.u_aon.mem1_wlast != '0 ||
        u_cluster.u_aon.mem1_bready != '0 ||
        u_cluster.u_aon.mem1_arvalid != '0 ||
        u_cluster.u_aon.mem1_arid != '0 ||
        u_cluster.u_aon.mem1_araddr != '0 ||
        u_cluster.u_aon.mem1_arlen != '0 ||
        u_cluster.u_aon.mem1_rready != '0 ||
        u_cluster.u_aon.xch_out_tvalid != '0 ||
        u_cluster.u_aon.xch_out_tdata != '0 ||
        u_cluster.u_aon.xch_out_tlast != '0 ||
        u_cluster.u_aon.xch_out_tdest != '0 ||
        u_cluster.u_aon.xch_out_tuser != '0 ||
        u_cluster.u_aon.xch_in_tready != '0 ||
        u_cluster.u_aon.xch_recv_number_step != '0 ||
        u_cluster.u_aon.xch_cts_peer != '0 ||
        u_cluster.u_aon.xch_cts_tag != '0 ||
        u_cluster.u_aon.xch_cts_take != '0)
        clamp_leaks++;
      if ({u_cluster.u_aon.ring_head_kept, u_cluster.u_aon.ring_halted_kept, u_cluster.u_aon.ring_fail_status_kept, u_cluster.u_aon.ring_fail_index_kept, u_cluster.u_aon.cpl_tail_kept} != kept_expected) kept_leaks++;
`endif
      if ({u_cluster.m0_axi_awvalid, u_cluster.m0_axi_awid, u_cluster.m0_axi_awaddr, u_cluster.m0_axi_awlen, u_cluster.m0_axi_awsize, u_cluster.m0_axi_awburst, u_cluster.m0_axi_awlock, u_cluster.m0_axi_awcache, u_cluster.m0_axi_awprot, u_cluster.m0_axi_wvalid, u_cluster.m0_axi_wdata, u_cluster.m0_axi_wstrb, u_cluster.m0_axi_wlast, u_cluster.m0_axi_bready, u_cluster.m0_axi_arvalid, u_cluster.m0_axi_arid, u_cluster.m0_axi_araddr, u_cluster.m0_axi_arlen, u_cluster.m0_axi_arsize, u_cluster.m0_axi_arburst, u_cluster.m0_axi_arlock, u_cluster.m0_axi_arcache, u_cluster.m0_axi_arprot, u_cluster.m0_axi_rready, u_cluster.m1_axi_awvalid, u_cluster.m1_axi_awid, u_cluster.m1_axi_awaddr, u_cluster.m1_axi_awlen, u_cluster.m1_axi_awsize, u_cluster.m1_axi_awburst, u_cluster.m1_axi_awlock, u_cluster.m1_axi_awcache, u_cluster.m1_axi_awprot, u_cluster.m1_axi_wvalid, u_cluster.m1_axi_wdata, u_cluster.m1_axi_wstrb, u_cluster.m1_axi_wlast, u_cluster.m1_axi_bready, u_cluster.m1_axi_arvalid, u_cluster.m1_axi_arid, u_cluster.m1_axi_araddr, u_cluster.m1_axi_arlen, u_cluster.m1_axi_arsize, u_cluster.m1_axi_arburst, u_cluster.m1_axi_arlock, u_cluster.m1_axi_arcache, u_cluster.m1_axi_arprot, u_cluster.m1_axi_rready} != ports_at_iso || u_cluster.m0_axi_awvalid || u_cluster.m0_axi_wvalid ||
          u_cluster.m0_axi_arvalid || u_cluster.m1_axi_awvalid || u_cluster.m1_axi_wvalid || u_cluster.m1_axi_arvalid)
        port_leaks++;
    end else if (iso_seen) begin
      // first cycle after isolation ends: retained state as before, control outputs at reset values
      iso_seen = 0;
      power_ups++;
      if ({u_cluster.ring_head, u_cluster.ring_halted, u_cluster.ring_fail_status, u_cluster.ring_fail_index, u_cluster.cpl_tail} != kept_expected) retained_lost++;
      if (!u_cluster.cp_idle || u_cluster.ring_in_window != '0 ||
          u_cluster.evt_cpl_written != '0 ||
          u_cluster.evt_ring_halt != '0 ||
          u_cluster.evt_cpl_error != '0 ||
          u_cluster.window_count != '0 ||
          u_cluster.unit_lookahead != '0 ||
          u_cluster.unit_busy != '0 ||
          u_cluster.mem0_awvalid != '0 ||
          u_cluster.mem0_wvalid != '0 ||
          u_cluster.mem0_arvalid != '0 ||
          u_cluster.mem1_awvalid != '0 ||
          u_cluster.mem1_wvalid != '0 ||
          u_cluster.mem1_arvalid != '0 ||
          u_cluster.xch_out_tvalid != '0 ||
          u_cluster.xch_recv_number_step != '0 ||
          u_cluster.xch_cts_take != '0)
        not_reset++;
    end
  end

  initial qreqn = 1'b1;

  // returns 1 on accept, 0 on deny
  task automatic request(output bit accepted, input int unsigned limit = 1000000);
    int unsigned waited = 0;
    @(posedge clk);
    qreqn <= 1'b0;
    do begin
      @(posedge clk);
      if (++waited > limit) $fatal(1, "Q-channel request answered neither accept nor deny");
    end while (qacceptn && !qdeny);
    accepted = !qacceptn;
  endtask

  // drops qreqn without waiting for the answer
  task automatic drop_request();
    @(posedge clk);
    qreqn <= 1'b0;
  endtask

  task automatic release_request(input int unsigned limit = 1000000);
    int unsigned waited = 0;
    @(posedge clk);
    qreqn <= 1'b1;
    do begin
      @(posedge clk);
      if (++waited > limit) $fatal(1, "Q-channel exit did not complete");
    end while (!qacceptn || qdeny);
  endtask

  task automatic wait_off(input int unsigned limit = 100000);
    int unsigned waited = 0;
    while (!pwr_down_ack) begin
      @(posedge clk);
      if (++waited > limit) $fatal(1, "compute domain did not power down");
    end
  endtask

endmodule
