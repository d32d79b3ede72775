module dbf_mem_axi_sva #(
    parameter int MAX_READS = 32,
    parameter int MAX_WRITES = 16,
    parameter int FETCH_BEATS = 16,
    parameter int RECORD_READS = 1,
    parameter int COMPLETION_WRITES = 4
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
  int fetch_beats;
  int record_reads;
  int completion_writes;
  bit ring_id_wrong;

  // ring ids of master 0
  localparam bit [5:0] FETCH_ID = 6'd32;
  localparam bit [5:0] RECORD_ID = 6'd33;
  localparam bit [5:0] COMPLETION_ID = 6'd32;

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
      fetch_beats = 0;
      record_reads = 0;
      completion_writes = 0;
      ring_id_wrong = 1'b0;
    end else begin
      if (arvalid && arready && arid >= MAX_READS) begin
        if (arid == FETCH_ID) fetch_beats += int'(arlen) + 1;
        else if (arid == RECORD_ID) record_reads++;
        else ring_id_wrong = 1'b1;
      end
      if (rvalid && rready && rid == FETCH_ID) fetch_beats--;
      if (rvalid && rready && rlast && rid == RECORD_ID) record_reads--;
      if (awvalid && awready && awid >= MAX_WRITES) begin
        if (awid == COMPLETION_ID) completion_writes++;
        else ring_id_wrong = 1'b1;
      end
      if (bvalid && bready && bid == COMPLETION_ID) completion_writes--;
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
  // The valids are random before the first reset edge, and so is the first sample of $past.
  bit started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  assert property (@(posedge clk) started && $past(rst) |-> !arvalid && !awvalid && !wvalid);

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

  // ring traffic of master 0, counted apart from the transfer limits
  assert property (@(posedge clk) disable iff (rst) fetch_beats <= FETCH_BEATS && fetch_beats >= 0);
  assert property (@(posedge clk) disable iff (rst) record_reads <= RECORD_READS && record_reads >= 0);
  assert property (@(posedge clk) disable iff (rst)
      completion_writes <= COMPLETION_WRITES && completion_writes >= 0);
  assert property (@(posedge clk) disable iff (rst) !ring_id_wrong);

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
    input logic [63:0] m_axi_wstrb,
    input logic s_axi_arvalid,
    input logic s_axi_awvalid,
    input logic s_axi_wvalid,
    input logic m_axi_rvalid,
    input logic m_axi_bvalid,
    input logic request_enable,
    input logic write_enable,
    input logic response_enable,
    input logic request_held,
    input logic write_held,
    input logic response_held,
    input logic request_change,
    input logic write_change,
    input logic response_change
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

  // a closed slice clock holds back no beat, handshake or change of state
  a_request_gate_idle :
  assert property (@(posedge clk) !request_enable |-> !(s_axi_arvalid && s_axi_arready)
      && !(s_axi_awvalid && s_axi_awready) && !request_held && !request_change);
  a_write_gate_idle :
  assert property (@(posedge clk) !write_enable |-> !(s_axi_wvalid && s_axi_wready) && !write_held
      && !write_change);
  a_response_gate_idle :
  assert property (@(posedge clk) !response_enable |-> !m_axi_rvalid && !m_axi_bvalid && !response_held
      && !response_change);

endmodule

module dbf_mem_wr_sva #(
    parameter int BEATS_PER_ROW = 16,
    parameter int ROW_BUFFERS = 2,
    parameter int IDS = 16,
    parameter int INSTR_W = 3
) (
    input logic               clk,
    input logic               rst,
    input logic               m_rd_valid,
    input logic               m_rd_ready,
    input logic               m_axi_wvalid,
    input logic               m_axi_wready,
    input logic               s_desc_valid,
    input logic               s_desc_ready,
    input logic [        3:0] s_desc_len,
    input logic [INSTR_W-1:0] s_desc_instr,
    input logic               m_axi_awvalid,
    input logic               m_axi_awready,
    input logic [        5:0] m_axi_awid,
    input logic [        7:0] m_axi_awlen,
    input logic               s_axi_bvalid,
    input logic               s_axi_bready,
    input logic [        5:0] s_axi_bid,
    input logic [        1:0] s_axi_bresp,
    input logic               m_burst_done,
    input logic [INSTR_W-1:0] m_burst_instr,
    input logic               m_error,
    input logic [INSTR_W-1:0] m_error_instr,
    input logic [        1:0] m_error_resp,
    input logic [    IDS-1:0] id_free_reg
);

  localparam int LOAD_LIMIT = 1;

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

  // id ownership seen from the ports
  typedef struct packed {
    logic [3:0]         len;
    logic [INSTR_W-1:0] instr;
  } burst_t;

  burst_t pending[$];
  logic [INSTR_W-1:0] id_instr[IDS];
  bit [IDS-1:0] held;
  bit [IDS-1:0] accepted;
  bit aw_waiting;
  bit done_due;
  bit error_due;
  logic [INSTR_W-1:0] due_instr;
  logic [1:0] due_resp;
  int load_wait;
  bit aw_unplanned;
  bit id_reused;
  bit response_unowed;
  bit pool_wrong;
  bit report_wrong;
  bit load_late;

  always @(posedge clk) begin
    if (rst) begin
      pending.delete();
      held = '0;
      accepted = '0;
      aw_waiting = 1'b0;
      done_due = 1'b0;
      error_due = 1'b0;
      load_wait = 0;
      aw_unplanned = 1'b0;
      id_reused = 1'b0;
      response_unowed = 1'b0;
      pool_wrong = 1'b0;
      report_wrong = 1'b0;
      load_late = 1'b0;
    end else begin
      automatic bit aw_new = m_axi_awvalid && !aw_waiting;
      automatic int aw_slot = int'(m_axi_awid);
      automatic int b_slot = int'(s_axi_bid);
      automatic bit b_fire = s_axi_bvalid && s_axi_bready;

      // checks on the state before this edge
      if (aw_new) begin
        if (pending.size() == 0 || m_axi_awlen != {4'd0, pending[0].len}) aw_unplanned = 1'b1;
        if (aw_slot >= IDS || held[aw_slot]) id_reused = 1'b1;
      end
      if (b_fire && (b_slot >= IDS || !accepted[b_slot])) response_unowed = 1'b1;
      for (int i = 0; i < IDS; i++)
        if (id_free_reg[i] != !(held[i] || (aw_new && aw_slot == i))) pool_wrong = 1'b1;
      if (m_burst_done != done_due || (done_due && m_burst_instr != due_instr)) report_wrong = 1'b1;
      if (m_error != error_due || (error_due && (m_error_instr != due_instr || m_error_resp != due_resp)))
        report_wrong = 1'b1;
      if (load_wait > LOAD_LIMIT) load_late = 1'b1;

      // shadow update
      if (pending.size() == 0 || aw_new || held == '1 || (m_axi_awvalid && !m_axi_awready))
        load_wait = 0;
      else load_wait++;
      if (aw_new && pending.size() != 0) begin
        if (aw_slot < IDS) id_instr[aw_slot] = pending[0].instr;
        void'(pending.pop_front());
      end
      if (s_desc_valid && s_desc_ready) pending.push_back('{len: s_desc_len, instr: s_desc_instr});
      done_due  = b_fire;
      error_due = b_fire && s_axi_bresp[1];
      if (b_fire && b_slot < IDS) begin
        due_instr = id_instr[b_slot];
        due_resp  = s_axi_bresp;
        held[b_slot] = 1'b0;
        accepted[b_slot] = 1'b0;
      end
      if (m_axi_awvalid && m_axi_awready && aw_slot < IDS) accepted[aw_slot] = 1'b1;
      if (aw_new && aw_slot < IDS) held[aw_slot] = 1'b1;
      aw_waiting = m_axi_awvalid && !m_axi_awready;
    end
  end

  // an aw carries the next descriptor and an ID that no burst holds
  a_aw_planned :
  assert property (@(posedge clk) disable iff (rst) !aw_unplanned);
  a_write_id_free :
  assert property (@(posedge clk) disable iff (rst) !id_reused);
  a_response_owed :
  assert property (@(posedge clk) disable iff (rst) !response_unowed);

  // the pool matches the IDs held, so each ID is freed once, at its response
  a_write_pool :
  assert property (@(posedge clk) disable iff (rst) !pool_wrong);

  // one report per response, to the instruction of its burst
  a_write_report :
  assert property (@(posedge clk) disable iff (rst) !report_wrong);

  // a freed ID is loaded again at once
  a_write_load_wait :
  assert property (@(posedge clk) disable iff (rst) !load_late);

endmodule

bind dbf_mem_wr dbf_mem_wr_sva #(
    .BEATS_PER_ROW(BEATS_PER_ROW),
    .ROW_BUFFERS  (ROW_BUFFERS),
    .IDS          (IDS),
    .INSTR_W      (INSTR_W)
) u_wr_sva (
    .clk          (clk),
    .rst          (rst),
    .m_rd_valid   (m_rd_valid),
    .m_rd_ready   (m_rd_ready),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .s_desc_valid (s_desc_valid),
    .s_desc_ready (s_desc_ready),
    .s_desc_len   (s_desc_len),
    .s_desc_instr (s_desc_instr),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awlen  (m_axi_awlen),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_bid    (s_axi_bid),
    .s_axi_bresp  (s_axi_bresp),
    .m_burst_done (m_burst_done),
    .m_burst_instr(m_burst_instr),
    .m_error      (m_error),
    .m_error_instr(m_error_instr),
    .m_error_resp (m_error_resp),
    .id_free_reg  (id_free_reg)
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

bind dbf_mem dbf_mem_axi_sva #(
    .FETCH_BEATS      (0),
    .RECORD_READS     (0),
    .COMPLETION_WRITES(0)
) u_m1_axi_sva (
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

// a slice whose registers would take a new value at this edge
`define DBF_SLICE_CHANGE(slice) (slice.m_valid_next != slice.m_valid_reg \
    || slice.skid_valid_next != slice.skid_valid_reg || slice.s_ready_reg == slice.skid_valid_next \
    || slice.m_new_next != slice.m_new_reg || slice.load_output || slice.load_skid)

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
    .m_axi_wstrb  (m_axi_wstrb),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_wvalid (s_axi_wvalid),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_bvalid (m_axi_bvalid),
    .request_enable(request_enable),
    .write_enable(write_enable),
    .response_enable(response_enable),
    .request_held(u_ar.m_valid_reg || u_aw.m_valid_reg || u_len.count_reg != '0),
    .write_held(u_w.m_valid_reg),
    .response_held(u_r.m_valid_reg || u_b.m_valid_reg),
    .request_change(`DBF_SLICE_CHANGE(u_ar) || `DBF_SLICE_CHANGE(u_aw) || u_len.push || u_len.pop),
    .write_change(`DBF_SLICE_CHANGE(u_w)),
    .response_change(`DBF_SLICE_CHANGE(u_r) || `DBF_SLICE_CHANGE(u_b))
);

`undef DBF_SLICE_CHANGE

module dbf_mem_rd_sva #(
    parameter int IDS = 32,
    parameter int SLOT_W = 5,
    parameter int BUFFERED = 1,
    parameter int INSTR_W = 3,
    parameter int ROW_W = 15,
    parameter int BEATS_PER_ROW = 16
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     s_desc_valid,
    input logic                     s_desc_ready,
    input logic [              3:0] s_desc_len,
    input logic [        ROW_W-1:0] s_desc_row,
    input logic [      INSTR_W-1:0] s_desc_instr,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_arready,
    input logic [              5:0] m_axi_arid,
    input logic [              7:0] m_axi_arlen,
    input logic                     s_axi_rvalid,
    input logic [              5:0] s_axi_rid,
    input logic [              1:0] s_axi_rresp,
    input logic                     s_axi_rlast,
    input logic [        ROW_W-1:0] m_wr_row,
    input logic [BEATS_PER_ROW-1:0] m_wr_mask,
    input logic                     m_error,
    input logic [      INSTR_W-1:0] m_error_instr,
    input logic [              1:0] m_error_resp,
    input logic [          IDS-1:0] id_free_reg,
    input logic               ar_load,
    input logic [ SLOT_W-1:0] free_slot,
    input logic [INSTR_W-1:0] desc_instr,
    input logic [        3:0] desc_len,
    input logic               m_wr_valid,
    input logic               m_wr_ready,
    input logic [INSTR_W-1:0] m_burst_instr,
    input logic              row_free,
    input logic [SLOT_W-1:0] row_free_slot,
    input logic              r_take,
    input logic [SLOT_W-1:0] r_slot,
    input logic              r_last,
    input logic              m_burst_done,
    input logic              s_axi_rready
);

  bit [IDS-1:0] owned;
  bit [IDS-1:0] finished;
  bit given_twice;
  bit freed_twice;
  bit stray_beat;
  bit finished_twice;
  longint unsigned allocated;
  longint unsigned reported;
  longint unsigned burst_rows[1<<INSTR_W];
  longint unsigned rows_written[1<<INSTR_W];
  longint unsigned rows_due[1<<INSTR_W];
  bit row_granted;
  bit early_report;

  function automatic longint unsigned rows_of(logic [3:0] len);
    return (int'(len) + 1 < BEATS_PER_ROW) ? 1 : (int'(len) + 1) / BEATS_PER_ROW;
  endfunction

  // The engine copies the tag of a granted row into m_burst_instr one cycle later, and a
  // burst is reported in the cycle after its last row, so the grant is counted first.
  always @(posedge clk) begin
    if (rst) begin
      rows_written = '{default: 0};
      rows_due = '{default: 0};
      row_granted = 1'b0;
      early_report = 1'b0;
    end else begin
      if (row_granted) rows_written[m_burst_instr]++;
      if (m_burst_done) begin
        rows_due[m_burst_instr] += burst_rows[m_burst_instr];
        if (rows_due[m_burst_instr] > rows_written[m_burst_instr]) early_report = 1'b1;
      end
      if (ar_load) burst_rows[desc_instr] = rows_of(desc_len);
      row_granted = m_wr_valid && m_wr_ready;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      owned = '0;
      finished = '0;
      given_twice = 1'b0;
      freed_twice = 1'b0;
      stray_beat = 1'b0;
      finished_twice = 1'b0;
      allocated = 0;
      reported = 0;
    end else begin
      if (r_take && !owned[r_slot]) stray_beat = 1'b1;
      if (r_take && r_last) begin
        if (finished[r_slot]) finished_twice = 1'b1;
        finished[r_slot] = 1'b1;
      end
      if (row_free) begin
        if (!owned[row_free_slot]) freed_twice = 1'b1;
        owned[row_free_slot] = 1'b0;
        finished[row_free_slot] = 1'b0;
      end
      if (ar_load) begin
        if (owned[free_slot]) given_twice = 1'b1;
        owned[free_slot] = 1'b1;
        allocated++;
      end
      if (m_burst_done) reported++;
    end
  end

  // a slot holds one burst from its ar to its free, and is freed once
  assert property (@(posedge clk) disable iff (rst) !given_twice && !freed_twice);
  assert property (@(posedge clk) disable iff (rst) !stray_beat && !finished_twice);

  // no burst is reported done more often than bursts were issued
  assert property (@(posedge clk) disable iff (rst) reported <= allocated);

  // a burst is reported only after every row of it was written
  assert property (@(posedge clk) disable iff (rst) !early_report);

  // with a burst buffer every beat is taken as it comes
  assert property (@(posedge clk) disable iff (rst)
      BUFFERED != 0 && !$past(rst) |-> s_axi_rready);

  // slot, ID and report ownership seen from the ports
  localparam int BEATS_HELD = 5;
  localparam int OFFER_LIMIT = (BUFFERED != 0) ? 4 : 3;
  localparam int LOAD_LIMIT = 1;

  typedef struct packed {
    logic [3:0]         len;
    logic [ROW_W-1:0]   row;
    logic [INSTR_W-1:0] instr;
  } burst_t;

  typedef struct packed {
    logic               last;
    logic [INSTR_W-1:0] instr;
  } beat_t;

  burst_t pending[$];
  burst_t id_burst[IDS];
  int beats_left[IDS];
  int finish_queue[$];
  beat_t beat_queue[$];
  bit [IDS-1:0] held;
  bit ar_waiting;
  bit wr_waiting;
  bit done_due;
  logic [INSTR_W-1:0] done_due_instr;
  bit error_due;
  logic [INSTR_W-1:0] error_due_instr;
  logic [1:0] error_due_resp;
  int offer_wait;
  int load_wait;
  bit ar_unplanned;
  bit id_reused;
  bit beat_unowed;
  bit pool_wrong;
  bit row_unowned;
  bit report_wrong;
  bit offer_late;
  bit load_late;

  always @(posedge clk) begin
    if (rst) begin
      pending.delete();
      finish_queue.delete();
      beat_queue.delete();
      beats_left = '{default: 0};
      held = '0;
      ar_waiting = 1'b0;
      wr_waiting = 1'b0;
      done_due = 1'b0;
      error_due = 1'b0;
      offer_wait = 0;
      load_wait = 0;
      ar_unplanned = 1'b0;
      id_reused = 1'b0;
      beat_unowed = 1'b0;
      pool_wrong = 1'b0;
      row_unowned = 1'b0;
      report_wrong = 1'b0;
      offer_late = 1'b0;
      load_late = 1'b0;
    end else begin
      automatic bit ar_new = m_axi_arvalid && !ar_waiting;
      automatic int ar_slot = int'(m_axi_arid);
      automatic int rx_slot = int'(s_axi_rid);
      automatic bit rx_fire = s_axi_rvalid && s_axi_rready;
      automatic bit grant = m_wr_valid && m_wr_ready;
      automatic bit row_waits = (BUFFERED != 0) ? finish_queue.size() != 0 : beat_queue.size() != 0;
      automatic bit id_open = held != '1 && (BUFFERED != 0 || beat_queue.size() == 0);
      automatic int head = (finish_queue.size() != 0) ? finish_queue[0] : 0;

      // checks on the state before this edge
      if (ar_new) begin
        if (pending.size() == 0 || m_axi_arlen != {4'd0, pending[0].len}) ar_unplanned = 1'b1;
        if (ar_slot >= IDS || held[ar_slot]) id_reused = 1'b1;
      end
      if (rx_fire && (rx_slot >= IDS || beats_left[rx_slot] == 0
          || s_axi_rlast != (beats_left[rx_slot] == 1)))
        beat_unowed = 1'b1;
      if (BUFFERED != 0)
        for (int i = 0; i < IDS; i++)
          if (id_free_reg[i] != !(held[i] || (ar_new && ar_slot == i))) pool_wrong = 1'b1;
      if ((m_wr_valid && !row_waits) || (wr_waiting && !m_wr_valid)) row_unowned = 1'b1;
      if (grant && BUFFERED != 0 && row_waits && (m_wr_row != id_burst[head].row
          || m_wr_mask != BEATS_PER_ROW'({BEATS_PER_ROW{1'b1}} >> (4'd15 - id_burst[head].len))))
        row_unowned = 1'b1;
      if (m_burst_done != done_due || (done_due && m_burst_instr != done_due_instr))
        report_wrong = 1'b1;
      if (m_error != error_due
          || (error_due && (m_error_instr != error_due_instr || m_error_resp != error_due_resp)))
        report_wrong = 1'b1;
      if (offer_wait > OFFER_LIMIT) offer_late = 1'b1;
      if (load_wait > LOAD_LIMIT) load_late = 1'b1;

      // shadow update
      if (!row_waits || m_wr_valid) offer_wait = 0;
      else offer_wait++;
      if (pending.size() == 0 || !id_open || ar_new || (m_axi_arvalid && !m_axi_arready))
        load_wait = 0;
      else load_wait++;

      done_due  = 1'b0;
      error_due = rx_fire && s_axi_rresp[1];
      if (rx_fire && rx_slot < IDS) begin
        error_due_instr = id_burst[rx_slot].instr;
        error_due_resp  = s_axi_rresp;
        if (beats_left[rx_slot] > 0) beats_left[rx_slot]--;
      end
      if (BUFFERED != 0) begin
        if (grant && row_waits) begin
          held[head] = 1'b0;
          done_due = 1'b1;
          done_due_instr = id_burst[head].instr;
          void'(finish_queue.pop_front());
        end
        if (rx_fire && s_axi_rlast && rx_slot < IDS) finish_queue.push_back(rx_slot);
      end else begin
        if (grant && row_waits) begin
          done_due = beat_queue[0].last;
          done_due_instr = beat_queue[0].instr;
          void'(beat_queue.pop_front());
        end
        if (rx_fire && rx_slot < IDS) begin
          beat_queue.push_back('{last: s_axi_rlast, instr: id_burst[rx_slot].instr});
          if (s_axi_rlast) held[rx_slot] = 1'b0;
        end
      end
      if (m_axi_arvalid && m_axi_arready && ar_slot < IDS)
        beats_left[ar_slot] = int'(m_axi_arlen) + 1;
      if (ar_new && ar_slot < IDS && pending.size() != 0) begin
        held[ar_slot] = 1'b1;
        id_burst[ar_slot] = pending[0];
      end
      if (ar_new && pending.size() != 0) void'(pending.pop_front());
      if (s_desc_valid && s_desc_ready)
        pending.push_back('{len: s_desc_len, row: s_desc_row, instr: s_desc_instr});
      ar_waiting = m_axi_arvalid && !m_axi_arready;
      wr_waiting = m_wr_valid && !m_wr_ready;
    end
  end

  // an ar carries the next descriptor and a slot and ID that no burst holds
  a_ar_planned :
  assert property (@(posedge clk) disable iff (rst) !ar_unplanned);
  a_read_id_free :
  assert property (@(posedge clk) disable iff (rst) !id_reused);
  a_beat_owed :
  assert property (@(posedge clk) disable iff (rst) !beat_unowed);

  // the pool matches the slots held, so each slot is freed once, at its row's grant
  a_read_pool :
  assert property (@(posedge clk) disable iff (rst) !pool_wrong);

  // a row is offered only for a finished burst, with its row and beats, until granted
  a_row_owned :
  assert property (@(posedge clk) disable iff (rst) !row_unowned);

  // one report per burst, to its own instruction, in the cycle after its last row
  a_read_report :
  assert property (@(posedge clk) disable iff (rst) !report_wrong);

  // a finished row is offered and a freed ID is loaded again within their bounds
  a_offer_wait :
  assert property (@(posedge clk) disable iff (rst) !offer_late);
  a_read_load_wait :
  assert property (@(posedge clk) disable iff (rst) !load_late);

endmodule

bind dbf_mem_rd dbf_mem_rd_sva #(
    .IDS          (IDS),
    .SLOT_W       (SLOT_W),
    .BUFFERED     (BEATS_PER_ROW == BURST_BEATS),
    .INSTR_W      (INSTR_W),
    .ROW_W        (ROW_W),
    .BEATS_PER_ROW(BEATS_PER_ROW)
) u_rd_sva (
    .clk          (clk),
    .rst          (rst),
    .s_desc_valid (s_desc_valid),
    .s_desc_ready (s_desc_ready),
    .s_desc_len   (s_desc_len),
    .s_desc_row   (s_desc_row),
    .s_desc_instr (s_desc_instr),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_arlen  (m_axi_arlen),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rid    (s_axi_rid),
    .s_axi_rresp  (s_axi_rresp),
    .s_axi_rlast  (s_axi_rlast),
    .m_wr_row     (m_wr_row),
    .m_wr_mask    (m_wr_mask),
    .m_error      (m_error),
    .m_error_instr(m_error_instr),
    .m_error_resp (m_error_resp),
    .id_free_reg  (id_free_reg),
    .ar_load      (ar_load),
    .free_slot    (free_slot),
    .desc_instr   (desc_instr),
    .desc_len     (desc_len),
    .m_wr_valid   (m_wr_valid),
    .m_wr_ready   (m_wr_ready),
    .m_burst_instr(m_burst_instr),
    .row_free     (row_free),
    .row_free_slot(row_free_slot),
    .r_take       (r_take),
    .r_slot       (r_slot),
    .r_last       (r_last),
    .m_burst_done (m_burst_done),
    .s_axi_rready (s_axi_rready)
);

module dbf_mem_stream_sva #(
    parameter int DEPTH = 8,
    parameter int TAG_W = 3
) (
    input logic               clk,
    input logic               rst,
    input logic               s_enter_valid,
    input logic [  TAG_W-1:0] tail_reg,
    input logic               gen_emit,
    input logic [  TAG_W-1:0] gen_tag_reg,
    input logic               gen_start_mod,
    input logic [  TAG_W-1:0] gen_ptr_reg,
    input logic [        1:0] s_burst_done,
    input logic [2*TAG_W-1:0] s_burst_tag,
    input logic               s_mod_finish,
    input logic [  TAG_W-1:0] s_mod_tag,
    input logic               s_retire,
    input logic [  TAG_W-1:0] head_reg
);

  longint unsigned issued[DEPTH];
  longint unsigned done[DEPTH];
  bit over_reported;
  bit retired_short;

  always @(posedge clk) begin
    if (rst) begin
      issued = '{default: 0};
      done = '{default: 0};
      over_reported = 1'b0;
      retired_short = 1'b0;
    end else begin
      if (s_retire && done[head_reg] != issued[head_reg]) retired_short = 1'b1;
      if (gen_emit) issued[gen_tag_reg]++;
      if (gen_start_mod) issued[gen_ptr_reg]++;
      for (int k = 0; k < 2; k++) if (s_burst_done[k]) done[s_burst_tag[k*TAG_W+:TAG_W]]++;
      if (s_mod_finish) done[s_mod_tag]++;
      for (int t = 0; t < DEPTH; t++) if (done[t] > issued[t]) over_reported = 1'b1;
      if (s_enter_valid) begin
        issued[tail_reg] = 0;
        done[tail_reg] = 0;
      end
    end
  end

  // every burst an instruction issued is reported exactly once before it retires
  assert property (@(posedge clk) disable iff (rst) !over_reported && !retired_short);

endmodule

bind dbf_mem_stream dbf_mem_stream_sva #(
    .DEPTH(DEPTH),
    .TAG_W(TAG_W)
) u_stream_sva (
    .clk          (clk),
    .rst          (rst),
    .s_enter_valid(s_enter_valid),
    .tail_reg     (tail_reg),
    .gen_emit     (gen_emit),
    .gen_tag_reg  (gen_tag_reg),
    .gen_start_mod(gen_start_mod),
    .gen_ptr_reg  (gen_ptr_reg),
    .s_burst_done (s_burst_done),
    .s_burst_tag  (s_burst_tag),
    .s_mod_finish (s_mod_finish),
    .s_mod_tag    (s_mod_tag),
    .s_retire     (s_retire),
    .head_reg     (head_reg)
);

module dbf_mem_order_sva #(
    parameter int DEPTH = 8,
    parameter int TAG_W = 3
) (
    input logic             clk,
    input logic             rst,
    input logic             enter,
    input logic             enter_store,
    input logic [     63:0] enter_start,
    input logic [     63:0] enter_end,
    input logic [      7:0] enter_status,
    input logic [TAG_W-1:0] load_tail,
    input logic [TAG_W-1:0] store_tail,
    input logic             load_start,
    input logic [TAG_W-1:0] load_start_tag,
    input logic             store_start,
    input logic [TAG_W-1:0] store_start_tag,
    input logic             load_retire,
    input logic [TAG_W-1:0] load_head,
    input logic [      7:0] load_status,
    input logic             store_retire,
    input logic [TAG_W-1:0] store_head,
    input logic [      7:0] store_status,
    input logic             issue_ready,
    input logic             done_valid,
    input logic             done_ready
);

  // index 0 holds loads, index 1 stores
  longint unsigned age[2][DEPTH];
  bit held[2][DEPTH];
  logic [63:0] range_start[2][DEPTH];
  logic [63:0] range_end[2][DEPTH];
  logic [7:0] poison[DEPTH];
  longint unsigned entered;
  bit load_early;
  bit store_early;
  bit poisoned_burst;
  bit poison_lost;
  bit out_of_order;
  bit failed_report;
  bit intake_open;

  function automatic bit overlap(int s, int t, int u, int v);
    return range_start[s][t] < range_end[u][v] && range_start[u][v] < range_end[s][t];
  endfunction

  // an older held entry of stream u that overlaps entry t of stream s
  function automatic bit older_overlap(int s, int t, int u);
    for (int v = 0; v < DEPTH; v++)
      if (held[u][v] && age[u][v] < age[s][t] && overlap(s, t, u, v)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit older_held(int s, int t);
    for (int v = 0; v < DEPTH; v++) if (held[s][v] && age[s][v] < age[s][t]) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      held = '{default: '{default: 1'b0}};
      entered = 0;
      load_early = 1'b0;
      store_early = 1'b0;
      poisoned_burst = 1'b0;
      poison_lost = 1'b0;
      out_of_order = 1'b0;
      failed_report = 1'b0;
      intake_open = 1'b0;
    end else begin
      // no instruction is taken while a failed store's report waits for the done port
      if (failed_report && issue_ready) intake_open = 1'b1;
      if (load_retire || store_retire) failed_report = store_retire && store_status != 8'h00;
      else if (done_valid && done_ready) failed_report = 1'b0;

      // bursts start only after every older overlap they wait for
      if (load_start) begin
        if (older_overlap(0, load_start_tag, 1)) load_early = 1'b1;
        if (poison[load_start_tag] != 8'h00) poisoned_burst = 1'b1;
      end
      if (store_start && (older_overlap(1, store_start_tag, 0)
          || older_overlap(1, store_start_tag, 1)))
        store_early = 1'b1;

      if (enter) begin
        automatic int s = enter_store ? 1 : 0;
        automatic int t = enter_store ? int'(store_tail) : int'(load_tail);
        held[s][t] = 1'b1;
        age[s][t] = entered++;
        range_start[s][t] = enter_start;
        range_end[s][t] = enter_end;
        if (!enter_store) poison[t] = enter_status;
      end

      // each stream finishes in order, overlaps in window order, a failed store poisons
      if (load_retire) begin
        if (older_held(0, load_head) || older_overlap(0, load_head, 1)) out_of_order = 1'b1;
        if (poison[load_head] != 8'h00 && load_status != poison[load_head]) poison_lost = 1'b1;
        held[0][load_head] = 1'b0;
      end
      if (store_retire) begin
        if (older_held(1, store_head) || older_overlap(1, store_head, 0)) out_of_order = 1'b1;
        if (store_status != 8'h00)
          for (int v = 0; v < DEPTH; v++)
            if (held[0][v] && age[0][v] > age[1][store_head] && overlap(0, v, 1, store_head)
                && poison[v] == 8'h00)
              poison[v] = store_status;
        held[1][store_head] = 1'b0;
      end
    end
  end

  a_load_after_store :
  assert property (@(posedge clk) disable iff (rst) !load_early);
  a_store_after_overlap :
  assert property (@(posedge clk) disable iff (rst) !store_early);
  a_poisoned_load_no_burst :
  assert property (@(posedge clk) disable iff (rst) !poisoned_burst);
  a_poisoned_load_status :
  assert property (@(posedge clk) disable iff (rst) !poison_lost);
  a_finish_order :
  assert property (@(posedge clk) disable iff (rst) !out_of_order);
  a_failed_report_holds_intake :
  assert property (@(posedge clk) disable iff (rst) !intake_open);

endmodule

// the two streams are reached from the control block of the unit
bind dbf_mem_ctrl dbf_mem_order_sva #(
    .DEPTH(INSTR_DEPTH),
    .TAG_W(INSTR_W)
) u_order_sva (
    .clk            (clk),
    .rst            (rst),
    .enter          (enter),
    .enter_store    (n_store),
    .enter_start    (n_addr),
    .enter_end      (p5_end),
    .enter_status   (n_status),
    .load_tail      (u_load.tail_reg),
    .store_tail     (u_store.tail_reg),
    .load_start     ((u_load.gen_start && !u_load.gen_empty) || u_load.gen_start_mod),
    .load_start_tag (u_load.gen_ptr_reg),
    .store_start    (u_store.gen_start && !u_store.gen_empty),
    .store_start_tag(u_store.gen_ptr_reg),
    .load_retire    (load_retire),
    .load_head      (u_load.head_reg),
    .load_status    (load_finished_status),
    .store_retire   (store_retire),
    .store_head     (u_store.head_reg),
    .store_status   (store_finished_status),
    .issue_ready    (s_issue_ready),
    .done_valid     (m_done_valid),
    .done_ready     (m_done_ready)
);

// table invariants of one stream, the helper assertions of the memory-order proof
module dbf_mem_stream_table_sva #(
    parameter int DEPTH = 8,
    parameter int TAG_W = 3,
    parameter int COUNT_W = 17
) (
    input logic               clk,
    input logic               rst,
    input logic [  DEPTH-1:0] entry_valid_reg,
    input logic [  DEPTH-1:0] entry_gen_done_reg,
    input logic [  DEPTH-1:0] entry_mod_reg,
    input logic [  DEPTH-1:0] entry_wait_own_reg  [DEPTH],
    input logic [  DEPTH-1:0] entry_wait_other_reg[DEPTH],
    input logic [COUNT_W-1:0] entry_issued_reg    [DEPTH],
    input logic [COUNT_W-1:0] entry_done_reg      [DEPTH],
    input logic [COUNT_W-1:0] entry_count_reg     [DEPTH],
    input logic [  TAG_W-1:0] head_reg,
    input logic [  TAG_W-1:0] tail_reg,
    input logic [  TAG_W-1:0] gen_ptr_reg,
    input logic               gen_active_reg,
    input logic [  TAG_W-1:0] gen_tag_reg,
    input logic [COUNT_W-1:0] gen_left_reg,
    input logic               gen_start_mod,
    input logic               desc_valid_reg,
    input logic [  TAG_W-1:0] desc_tag_reg,
    input logic               desc_accept,
    input logic               s_enter_valid,
    input logic [  TAG_W-1:0] s_enter_tag,
    input logic [        1:0] s_burst_done,
    input logic [2*TAG_W-1:0] s_burst_tag,
    input logic               s_mod_finish,
    input logic [  TAG_W-1:0] s_mod_tag
);

  // bursts and modulus reads taken by the engines and not yet reported
  longint owed[DEPTH];
  logic queue_ok;
  logic generated_ok;
  logic active_ok;
  logic count_ok;
  logic started_ok;

  always @(posedge clk) begin
    if (rst) owed = '{default: 0};
    else begin
      if (desc_accept) owed[desc_tag_reg]++;
      if (gen_start_mod) owed[gen_ptr_reg]++;
      for (int k = 0; k < 2; k++) if (s_burst_done[k]) owed[s_burst_tag[k*TAG_W+:TAG_W]]--;
      if (s_mod_finish) owed[s_mod_tag]--;
      if (s_enter_valid) owed[s_enter_tag] = 0;
    end
  end

  function automatic int place(int t);
    logic [TAG_W-1:0] distance = TAG_W'(t) - head_reg;
    return int'(distance);
  endfunction

  always_comb begin
    automatic int count = $countones(entry_valid_reg);
    automatic int generated = $countones(entry_valid_reg & entry_gen_done_reg);
    queue_ok = int'(TAG_W'(tail_reg - head_reg)) == count % DEPTH;
    generated_ok = int'(TAG_W'(gen_ptr_reg - head_reg)) == generated % DEPTH;
    active_ok = !gen_active_reg || (entry_valid_reg[gen_tag_reg] && !entry_gen_done_reg[gen_tag_reg]
        && gen_tag_reg == gen_ptr_reg && gen_left_reg != '0
        && longint'(entry_issued_reg[gen_tag_reg]) + longint'(gen_left_reg)
        == longint'(entry_count_reg[gen_tag_reg]));
    count_ok = !desc_valid_reg || entry_valid_reg[desc_tag_reg];
    started_ok = 1'b1;
    for (int t = 0; t < DEPTH; t++) begin
      automatic logic active = gen_active_reg && int'(gen_tag_reg) == t;
      automatic logic offered = desc_valid_reg && int'(desc_tag_reg) == t;
      if (entry_valid_reg[t] != (place(t) < count)) queue_ok = 1'b0;
      if (entry_valid_reg[t] && entry_gen_done_reg[t] != (place(t) < generated))
        generated_ok = 1'b0;
      if (entry_valid_reg[t]) begin
        if (longint'(entry_done_reg[t]) + owed[t] + longint'(offered)
            != longint'(entry_issued_reg[t]))
          count_ok = 1'b0;
        if (!entry_mod_reg[t] && entry_issued_reg[t] > entry_count_reg[t]) count_ok = 1'b0;
        if (!entry_gen_done_reg[t] && !active && entry_issued_reg[t] != '0) count_ok = 1'b0;
        if ((entry_gen_done_reg[t] || active)
            && (entry_wait_own_reg[t] != '0 || entry_wait_other_reg[t] != '0))
          started_ok = 1'b0;
      end
    end
  end

  // valid entries run from the head to the tail, generated ones from the head to the generator
  a_table_queue :
  assert property (@(posedge clk) disable iff (rst) queue_ok);
  a_table_generated :
  assert property (@(posedge clk) disable iff (rst) generated_ok);
  a_table_active :
  assert property (@(posedge clk) disable iff (rst) active_ok);
  // every burst issued is done, owed by an engine or still offered
  a_table_count :
  assert property (@(posedge clk) disable iff (rst) count_ok);
  // an entry starts only with no older overlap left to wait for
  a_table_started :
  assert property (@(posedge clk) disable iff (rst) started_ok);

endmodule

bind dbf_mem_stream dbf_mem_stream_table_sva #(
    .DEPTH  (DEPTH),
    .TAG_W  (TAG_W),
    .COUNT_W(COUNT_W)
) u_table_sva (
    .clk                 (clk),
    .rst                 (rst),
    .entry_valid_reg     (entry_valid_reg),
    .entry_gen_done_reg  (entry_gen_done_reg),
    .entry_mod_reg       (entry_mod_reg),
    .entry_wait_own_reg  (entry_wait_own_reg),
    .entry_wait_other_reg(entry_wait_other_reg),
    .entry_issued_reg    (entry_issued_reg),
    .entry_done_reg      (entry_done_reg),
    .entry_count_reg     (entry_count_reg),
    .head_reg            (head_reg),
    .tail_reg            (tail_reg),
    .gen_ptr_reg         (gen_ptr_reg),
    .gen_active_reg      (gen_active_reg),
    .gen_tag_reg         (gen_tag_reg),
    .gen_left_reg        (gen_left_reg),
    .gen_start_mod       (gen_start_mod),
    .desc_valid_reg      (desc_valid_reg),
    .desc_tag_reg        (desc_tag_reg),
    .desc_accept         (desc_accept),
    .s_enter_valid       (s_enter_valid),
    .s_enter_tag         (tail_reg),
    .s_burst_done        (s_burst_done),
    .s_burst_tag         (s_burst_tag),
    .s_mod_finish        (s_mod_finish),
    .s_mod_tag           (s_mod_tag)
);

// both tables against the entry order, the helper assertions of the memory-order proof
module dbf_mem_order_table_sva #(
    parameter int DEPTH = 8,
    parameter int TAG_W = 3,
    parameter int COUNT_W = 17
) (
    input logic               clk,
    input logic               rst,
    input logic               enter,
    input logic               enter_store,
    input logic [       63:0] enter_start,
    input logic [       63:0] enter_end,
    input logic               load_retire,
    input logic               store_retire,
    input logic [        7:0] store_status,
    input logic [  DEPTH-1:0] load_valid,
    input logic [  TAG_W-1:0] load_head,
    input logic [  TAG_W-1:0] load_tail,
    input logic [       63:0] load_start        [DEPTH],
    input logic [       63:0] load_end          [DEPTH],
    input logic [  DEPTH-1:0] load_wait_own     [DEPTH],
    input logic [  DEPTH-1:0] load_wait_other   [DEPTH],
    input logic [        7:0] load_entry_status [DEPTH],
    input logic [COUNT_W-1:0] load_issued       [DEPTH],
    input logic               load_gen_active,
    input logic [  TAG_W-1:0] load_gen_tag,
    input logic [  DEPTH-1:0] store_valid,
    input logic [  TAG_W-1:0] store_head,
    input logic [  TAG_W-1:0] store_tail,
    input logic [       63:0] store_start       [DEPTH],
    input logic [       63:0] store_end         [DEPTH],
    input logic [  DEPTH-1:0] store_wait_own    [DEPTH],
    input logic [  DEPTH-1:0] store_wait_other  [DEPTH]
);

  // index 0 holds loads, index 1 stores
  longint unsigned age[2][DEPTH];
  bit held[2][DEPTH];
  logic [63:0] range_start[2][DEPTH];
  logic [63:0] range_end[2][DEPTH];
  bit poison[DEPTH];
  longint unsigned entered;
  bit held_error;
  bit range_error;
  bit age_error;
  bit wait_error;
  bit poison_error;

  function automatic bit overlap(int s, int t, int u, int v);
    return range_start[s][t] < range_end[u][v] && range_start[u][v] < range_end[s][t];
  endfunction

  function automatic int place(int s, int t);
    logic [TAG_W-1:0] distance = TAG_W'(t) - (s == 0 ? load_head : store_head);
    return int'(distance);
  endfunction

  // the wait bits entry t of stream s must hold, one per entry of stream u
  function automatic logic [DEPTH-1:0] blockers(int s, int t, int u);
    logic [DEPTH-1:0] bits = '0;
    for (int v = 0; v < DEPTH; v++)
      bits[v] = held[u][v] && age[u][v] < age[s][t] && overlap(s, t, u, v);
    return bits;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      held = '{default: '{default: 1'b0}};
      poison = '{default: 1'b0};
      entered = 0;
      held_error = 1'b0;
      range_error = 1'b0;
      age_error = 1'b0;
      wait_error = 1'b0;
      poison_error = 1'b0;
    end else begin
      automatic int count = 0;
      held_error = 1'b0;
      range_error = 1'b0;
      age_error = 1'b0;
      wait_error = 1'b0;
      poison_error = 1'b0;

      // the tables as they stand before this edge
      for (int t = 0; t < DEPTH; t++) begin
        count += int'(held[0][t]) + int'(held[1][t]);
        if (load_valid[t] != held[0][t] || store_valid[t] != held[1][t]) held_error = 1'b1;
        if (held[0][t] && (load_start[t] != range_start[0][t] || load_end[t] != range_end[0][t]))
          range_error = 1'b1;
        if (held[1][t] && (store_start[t] != range_start[1][t] || store_end[t] != range_end[1][t]))
          range_error = 1'b1;
        for (int s = 0; s < 2; s++)
          for (int v = 0; v < DEPTH; v++)
            if (held[s][t] && held[s][v] && (age[s][v] < age[s][t]) != (place(s, v) < place(s, t)))
              age_error = 1'b1;
        if (held[0][t] && (load_wait_own[t] != '0 || load_wait_other[t] != blockers(0, t, 1)))
          wait_error = 1'b1;
        if (held[1][t] && (store_wait_own[t] != blockers(1, t, 1)
            || store_wait_other[t] != blockers(1, t, 0)))
          wait_error = 1'b1;
        if (held[0][t] && poison[t] && (load_entry_status[t] == 8'h00 || load_issued[t] != '0
            || (load_gen_active && int'(load_gen_tag) == t)))
          poison_error = 1'b1;
      end
      if (count > DEPTH) held_error = 1'b1;

      // retires first, because an entry taken in the same cycle does not wait for them
      if (load_retire) held[0][load_head] = 1'b0;
      if (store_retire) begin
        if (store_status != 8'h00)
          for (int v = 0; v < DEPTH; v++)
            if (held[0][v] && age[0][v] > age[1][store_head]
                && overlap(0, v, 1, int'(store_head)))
              poison[v] = 1'b1;
        held[1][store_head] = 1'b0;
      end
      if (enter) begin
        automatic int s = enter_store ? 1 : 0;
        automatic int t = enter_store ? int'(store_tail) : int'(load_tail);
        held[s][t] = 1'b1;
        age[s][t] = entered++;
        range_start[s][t] = enter_start;
        range_end[s][t] = enter_end;
        if (!enter_store) poison[t] = 1'b0;
      end
    end
  end

  a_table_held :
  assert property (@(posedge clk) disable iff (rst) !held_error);
  a_table_ranges :
  assert property (@(posedge clk) disable iff (rst) !range_error);
  a_table_age :
  assert property (@(posedge clk) disable iff (rst) !age_error);
  // a wait bit for each older overlapping entry still held, and no other
  a_table_wait :
  assert property (@(posedge clk) disable iff (rst) !wait_error);
  // a load poisoned by a failed store has failed and sent nothing
  a_table_poisoned :
  assert property (@(posedge clk) disable iff (rst) !poison_error);

endmodule

bind dbf_mem_ctrl dbf_mem_order_table_sva #(
    .DEPTH  (INSTR_DEPTH),
    .TAG_W  (INSTR_W),
    .COUNT_W(COUNT_W)
) u_order_table_sva (
    .clk              (clk),
    .rst              (rst),
    .enter            (enter),
    .enter_store      (n_store),
    .enter_start      (n_addr),
    .enter_end        (p5_end),
    .load_retire      (load_retire),
    .store_retire     (store_retire),
    .store_status     (store_finished_status),
    .load_valid       (u_load.entry_valid_reg),
    .load_head        (u_load.head_reg),
    .load_tail        (u_load.tail_reg),
    .load_start       (u_load.entry_start_reg),
    .load_end         (u_load.entry_end_reg),
    .load_wait_own    (u_load.entry_wait_own_reg),
    .load_wait_other  (u_load.entry_wait_other_reg),
    .load_entry_status(u_load.entry_status_reg),
    .load_issued      (u_load.entry_issued_reg),
    .load_gen_active  (u_load.gen_active_reg),
    .load_gen_tag     (u_load.gen_tag_reg),
    .store_valid      (u_store.entry_valid_reg),
    .store_head       (u_store.head_reg),
    .store_tail       (u_store.tail_reg),
    .store_start      (u_store.entry_start_reg),
    .store_end        (u_store.entry_end_reg),
    .store_wait_own   (u_store.entry_wait_own_reg),
    .store_wait_other (u_store.entry_wait_other_reg)
);

// loads that entered the window before a failed store's report, modelled from the preview
// port, take the store's status wherever they wait
module dbf_mem_pending_sva #(
    parameter int LANES = 256
) (
    input logic         clk,
    input logic         rst,
    input logic         preview_valid,
    input logic [  5:0] preview_slot,
    input logic [255:0] preview_instr,
    input logic         take_valid,
    input logic [  5:0] take_slot,
    input logic         fail_valid,
    input logic [ 63:0] fail_start,
    input logic [ 63:0] fail_end,
    input logic [  7:0] fail_status,
    input logic         issue_ready,
    input logic         enter,
    input logic         enter_store,
    input logic [  5:0] enter_slot,
    input logic [  7:0] enter_status
);

  bit entered[64];
  bit taken[64];
  logic [63:0] slot_start[64];
  logic [63:0] slot_end[64];
  logic [7:0] mark[64];
  logic [7:0] expected[64];
  bit recent_fail;
  logic [63:0] recent_start;
  logic [63:0] recent_end;
  logic [7:0] recent_status;
  bit status_error;

  function automatic logic [63:0] extent(logic [255:0] instr);
    logic [7:0] opcode = instr[`DBF_F_OPCODE];
    logic [31:0] imm = instr[`DBF_F_IMM];
    logic [31:0] aux = instr[`DBF_F_AUX];
    if (opcode == `DBF_OP_MODLOAD) return 64'd64;
    if (opcode == `DBF_OP_LOAD2D) return 64'(imm[15:0] - 16'd1) * 64'(aux) + 64'(4 * LANES);
    return 64'd4 << instr[`DBF_F_LOGN];
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      entered = '{default: 1'b0};
      taken = '{default: 1'b0};
      recent_fail = 1'b0;
      status_error = 1'b0;
    end else begin
      status_error = 1'b0;

      // a load taken by the intake reaches its table with the status it was taken with
      if (enter && !enter_store && enter_status != expected[enter_slot]) status_error = 1'b1;

      // a preview in the cycle after a failed report entered the window in the report cycle
      if (preview_valid) begin
        automatic logic [63:0] start = preview_instr[`DBF_F_ADDR];
        entered[preview_slot] = 1'b1;
        taken[preview_slot] = 1'b0;
        slot_start[preview_slot] = start;
        slot_end[preview_slot] = start + extent(preview_instr);
        mark[preview_slot] = 8'h00;
        if (recent_fail && start < recent_end && recent_start < slot_end[preview_slot])
          mark[preview_slot] = recent_status;
      end

      if (take_valid) begin
        expected[take_slot] = (entered[take_slot] && !taken[take_slot]) ? mark[take_slot] : 8'h00;
        taken[take_slot] = 1'b1;
      end

      recent_fail = fail_valid;
      if (fail_valid) begin
        recent_start  = fail_start;
        recent_end    = fail_end;
        recent_status = fail_status;
        for (int s = 0; s < 64; s++)
          if (entered[s] && !taken[s] && mark[s] == 8'h00 && slot_start[s] < fail_end
              && fail_start < slot_end[s])
            mark[s] = fail_status;
      end
    end
  end

  // a load taken after a failed store's report carries the status the rule gives it
  a_pending_status :
  assert property (@(posedge clk) disable iff (rst) !status_error);
  // nothing is taken until the marks of a failed store are written
  a_pending_issue_hold :
  assert property (@(posedge clk) disable iff (rst) fail_valid |=> !issue_ready [* 6]);
  // one failed store is marked at a time
  a_pending_one_store :
  assert property (@(posedge clk) disable iff (rst) fail_valid |=> !fail_valid [* 6]);

endmodule

bind dbf_mem_ctrl dbf_mem_pending_sva #(
    .LANES(LANES)
) u_pending_sva (
    .clk          (clk),
    .rst          (rst),
    .preview_valid(s_preview_valid),
    .preview_slot (s_preview_slot),
    .preview_instr(s_preview_instr),
    .take_valid   (issue_fire && !op_store),
    .take_slot    (s_issue_slot),
    .fail_valid   (m_done_valid && m_done_ready && done_store_failed_reg),
    .fail_start   (done_start_reg),
    .fail_end     (done_end_reg),
    .fail_status  (done_status_reg),
    .issue_ready  (s_issue_ready),
    .enter        (enter),
    .enter_store  (n_store),
    .enter_slot   (n_slot),
    .enter_status (n_status)
);
