`include "dbf_defs.vh"

module tb_mem
  import tb_mem_pkg::*;
#(
    parameter int LANES = 256,
    parameter int BANK_DEPTH = 2048
);

  localparam int ROW_W = $clog2(BANK_DEPTH);
  localparam int LOG_L = $clog2(LANES);
  localparam int DATA_W = 32 * LANES;
  localparam int ROW_BYTES = 4 * LANES;
  localparam int ROWS_PER_BUFFER = LANES / 8;
  localparam int BUFFERS = 8 * BANK_DEPTH / LANES;
  localparam int LOG_N_MAX = 2 * LOG_L;
  localparam int LOG_N_MIN = LOG_N_MAX - 3;
  localparam int LATENCY = `DBF_SPM_RD_LATENCY;
  localparam longint unsigned DMA_BASE = 64'h0000_0001_0000_0000;
  localparam longint unsigned RING_BASE = 64'h0000_0000_4000_0000;
  localparam longint unsigned CPL_BASE = 64'h0000_0000_5000_0000;
  localparam longint unsigned REC_BASE = 64'h0000_0000_6000_0000;
  localparam longint unsigned ERR_BASE = 64'h0000_0002_0000_0000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic crst = 1'b1;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // dut ports
  logic              issue_valid;
  logic              issue_ready;
  logic [     255:0] issue_instr;
  logic [       5:0] issue_slot;
  logic              preview_valid;
  logic [       5:0] preview_slot;
  logic [     255:0] preview_instr;
  logic              done_valid;
  logic              done_ready;
  logic [       5:0] done_slot;
  logic [       7:0] done_status;
  logic              rd_req_valid;
  logic              rd_req_ready;
  logic [ ROW_W-1:0] rd_req_row;
  logic              rd_req_mode;
  logic [ LOG_L-1:0] rd_req_k;
  logic [ LOG_L-1:0] rd_req_c;
  logic              rd_req_boost;
  logic              rd_rsp_valid;
  logic [DATA_W-1:0] rd_rsp_data;
  logic              wr_req_valid;
  logic              wr_req_ready;
  logic [ ROW_W-1:0] wr_req_row;
  logic              wr_req_mode;
  logic [ LOG_L-1:0] wr_req_k;
  logic [ LOG_L-1:0] wr_req_c;
  logic [ LANES-1:0] wr_req_mask;
  logic [DATA_W-1:0] wr_req_data;
  logic              fetch_req_valid;
  logic              fetch_req_ready;
  logic [      63:0] fetch_req_addr;
  logic [       3:0] fetch_req_beats;
  logic              fetch_rsp_valid;
  logic              fetch_rsp_ready;
  logic [     511:0] fetch_rsp_data;
  logic              fetch_rsp_last;
  logic [       1:0] fetch_rsp_resp;
  logic              cpl_req_valid;
  logic              cpl_req_ready;
  logic [      63:0] cpl_req_addr;
  logic [     127:0] cpl_req_data;
  logic              cpl_rsp_valid;
  logic [       1:0] cpl_rsp_resp;
  logic              mod_valid;
  logic              mod_ready;
  logic [       5:0] mod_index;
  logic [      31:0] mod_q;
  logic [      31:0] mod_root;
  logic [      31:0] mod_root_inv;
  logic              mod_done;
  logic [       7:0] mod_status;

  // axi between the unit and its shims (u), and at the cluster port (p)
  logic [1:0] u_awvalid, u_awready, u_wvalid, u_wready, u_wlast, u_bvalid, u_bready;
  logic [1:0] u_arvalid, u_arready, u_rvalid, u_rready, u_rlast;
  logic [5:0] u_awid[2], u_bid[2], u_arid[2], u_rid[2];
  logic [63:0] u_awaddr[2], u_araddr[2], u_wstrb[2];
  logic [7:0] u_awlen[2], u_arlen[2];
  logic [511:0] u_wdata[2], u_rdata[2];
  logic [1:0] u_bresp[2], u_rresp[2];
  logic [1:0] p_awvalid, p_awready, p_wvalid, p_wready, p_wlast, p_bvalid, p_bready;
  logic [1:0] p_arvalid, p_arready, p_rvalid, p_rready, p_rlast;
  logic [5:0] p_awid[2], p_bid[2], p_arid[2], p_rid[2];
  logic [63:0] p_awaddr[2], p_araddr[2], p_wstrb[2];
  logic [7:0] p_awlen[2], p_arlen[2];
  logic [511:0] p_wdata[2], p_rdata[2];
  logic [1:0] p_bresp[2], p_rresp[2];
  logic [1:0] shim_clear, shim_idle;
  int slave_pending[2];

  dbf_mem #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_dut (
      .clk              (clk),
      .rst              (crst),
      .s_issue_valid    (issue_valid),
      .s_issue_ready    (issue_ready),
      .s_issue_instr    (issue_instr),
      .s_issue_slot     (issue_slot),
      .s_issue_chain_in (1'b0),
      .s_issue_chain_out(1'b0),
      .s_preview_valid  (preview_valid),
      .s_preview_slot   (preview_slot),
      .s_preview_instr  (preview_instr),
      .m_done_valid     (done_valid),
      .m_done_ready     (done_ready),
      .m_done_slot      (done_slot),
      .m_done_status    (done_status),
      .m_rd_req_valid   (rd_req_valid),
      .m_rd_req_ready   (rd_req_ready),
      .m_rd_req_row     (rd_req_row),
      .m_rd_req_mode    (rd_req_mode),
      .m_rd_req_k       (rd_req_k),
      .m_rd_req_c       (rd_req_c),
      .m_rd_req_boost   (rd_req_boost),
      .s_rd_rsp_valid   (rd_rsp_valid),
      .s_rd_rsp_data    (rd_rsp_data),
      .m_wr_req_valid   (wr_req_valid),
      .m_wr_req_ready   (wr_req_ready),
      .m_wr_req_row     (wr_req_row),
      .m_wr_req_mode    (wr_req_mode),
      .m_wr_req_k       (wr_req_k),
      .m_wr_req_c       (wr_req_c),
      .m_wr_req_mask    (wr_req_mask),
      .m_wr_req_data    (wr_req_data),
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
      .m0_axi_awvalid   (u_awvalid[0]),
      .m0_axi_awready   (u_awready[0]),
      .m0_axi_awid      (u_awid[0]),
      .m0_axi_awaddr    (u_awaddr[0]),
      .m0_axi_awlen     (u_awlen[0]),
      .m0_axi_wvalid    (u_wvalid[0]),
      .m0_axi_wready    (u_wready[0]),
      .m0_axi_wdata     (u_wdata[0]),
      .m0_axi_wstrb     (u_wstrb[0]),
      .m0_axi_wlast     (u_wlast[0]),
      .m0_axi_bvalid    (u_bvalid[0]),
      .m0_axi_bready    (u_bready[0]),
      .m0_axi_bid       (u_bid[0]),
      .m0_axi_bresp     (u_bresp[0]),
      .m0_axi_arvalid   (u_arvalid[0]),
      .m0_axi_arready   (u_arready[0]),
      .m0_axi_arid      (u_arid[0]),
      .m0_axi_araddr    (u_araddr[0]),
      .m0_axi_arlen     (u_arlen[0]),
      .m0_axi_rvalid    (u_rvalid[0]),
      .m0_axi_rready    (u_rready[0]),
      .m0_axi_rid       (u_rid[0]),
      .m0_axi_rdata     (u_rdata[0]),
      .m0_axi_rresp     (u_rresp[0]),
      .m0_axi_rlast     (u_rlast[0]),
      .m1_axi_awvalid   (u_awvalid[1]),
      .m1_axi_awready   (u_awready[1]),
      .m1_axi_awid      (u_awid[1]),
      .m1_axi_awaddr    (u_awaddr[1]),
      .m1_axi_awlen     (u_awlen[1]),
      .m1_axi_wvalid    (u_wvalid[1]),
      .m1_axi_wready    (u_wready[1]),
      .m1_axi_wdata     (u_wdata[1]),
      .m1_axi_wstrb     (u_wstrb[1]),
      .m1_axi_wlast     (u_wlast[1]),
      .m1_axi_bvalid    (u_bvalid[1]),
      .m1_axi_bready    (u_bready[1]),
      .m1_axi_bid       (u_bid[1]),
      .m1_axi_bresp     (u_bresp[1]),
      .m1_axi_arvalid   (u_arvalid[1]),
      .m1_axi_arready   (u_arready[1]),
      .m1_axi_arid      (u_arid[1]),
      .m1_axi_araddr    (u_araddr[1]),
      .m1_axi_arlen     (u_arlen[1]),
      .m1_axi_rvalid    (u_rvalid[1]),
      .m1_axi_rready    (u_rready[1]),
      .m1_axi_rid       (u_rid[1]),
      .m1_axi_rdata     (u_rdata[1]),
      .m1_axi_rresp     (u_rresp[1]),
      .m1_axi_rlast     (u_rlast[1])
  );

  for (genvar m = 0; m < 2; m++) begin : g_port
    dbf_mem_shim u_shim (
        .clk          (clk),
        .rst          (rst),
        .compute_rst  (crst),
        .s_axi_awvalid(u_awvalid[m]),
        .s_axi_awready(u_awready[m]),
        .s_axi_awid   (u_awid[m]),
        .s_axi_awaddr (u_awaddr[m]),
        .s_axi_awlen  (u_awlen[m]),
        .s_axi_wvalid (u_wvalid[m]),
        .s_axi_wready (u_wready[m]),
        .s_axi_wdata  (u_wdata[m]),
        .s_axi_wstrb  (u_wstrb[m]),
        .s_axi_wlast  (u_wlast[m]),
        .s_axi_bvalid (u_bvalid[m]),
        .s_axi_bready (u_bready[m]),
        .s_axi_bid    (u_bid[m]),
        .s_axi_bresp  (u_bresp[m]),
        .s_axi_arvalid(u_arvalid[m]),
        .s_axi_arready(u_arready[m]),
        .s_axi_arid   (u_arid[m]),
        .s_axi_araddr (u_araddr[m]),
        .s_axi_arlen  (u_arlen[m]),
        .s_axi_rvalid (u_rvalid[m]),
        .s_axi_rready (u_rready[m]),
        .s_axi_rid    (u_rid[m]),
        .s_axi_rdata  (u_rdata[m]),
        .s_axi_rresp  (u_rresp[m]),
        .s_axi_rlast  (u_rlast[m]),
        .m_axi_awvalid(p_awvalid[m]),
        .m_axi_awready(p_awready[m]),
        .m_axi_awid   (p_awid[m]),
        .m_axi_awaddr (p_awaddr[m]),
        .m_axi_awlen  (p_awlen[m]),
        .m_axi_wvalid (p_wvalid[m]),
        .m_axi_wready (p_wready[m]),
        .m_axi_wdata  (p_wdata[m]),
        .m_axi_wstrb  (p_wstrb[m]),
        .m_axi_wlast  (p_wlast[m]),
        .m_axi_bvalid (p_bvalid[m]),
        .m_axi_bready (p_bready[m]),
        .m_axi_bid    (p_bid[m]),
        .m_axi_bresp  (p_bresp[m]),
        .m_axi_arvalid(p_arvalid[m]),
        .m_axi_arready(p_arready[m]),
        .m_axi_arid   (p_arid[m]),
        .m_axi_araddr (p_araddr[m]),
        .m_axi_arlen  (p_arlen[m]),
        .m_axi_rvalid (p_rvalid[m]),
        .m_axi_rready (p_rready[m]),
        .m_axi_rid    (p_rid[m]),
        .m_axi_rdata  (p_rdata[m]),
        .m_axi_rresp  (p_rresp[m]),
        .m_axi_rlast  (p_rlast[m]),
        .clear        (shim_clear[m]),
        .idle         (shim_idle[m])
    );

    tb_mem_axi_slave #(
        .SEED(17 + 40 * m),
        .PORT(m)
    ) u_slave (
        .clk    (clk),
        .rst    (rst),
        .awvalid(p_awvalid[m]),
        .awready(p_awready[m]),
        .awid   (p_awid[m]),
        .awaddr (p_awaddr[m]),
        .awlen  (p_awlen[m]),
        .wvalid (p_wvalid[m]),
        .wready (p_wready[m]),
        .wdata  (p_wdata[m]),
        .wstrb  (p_wstrb[m]),
        .wlast  (p_wlast[m]),
        .bvalid (p_bvalid[m]),
        .bready (p_bready[m]),
        .bid    (p_bid[m]),
        .bresp  (p_bresp[m]),
        .arvalid(p_arvalid[m]),
        .arready(p_arready[m]),
        .arid   (p_arid[m]),
        .araddr (p_araddr[m]),
        .arlen  (p_arlen[m]),
        .rvalid (p_rvalid[m]),
        .rready (p_rready[m]),
        .rid    (p_rid[m]),
        .rdata  (p_rdata[m]),
        .rresp  (p_rresp[m]),
        .rlast  (p_rlast[m]),
        .pending(slave_pending[m])
    );
  end

  // random source shared by the compute-side models
  int unsigned tb_seed = 99;
  function automatic int unsigned tb_roll();
    tb_seed = tb_seed * 1664525 + 1013904223;
    return (tb_seed >> 8) % 100;
  endfunction
  function automatic int unsigned tb_rand(int unsigned limit);
    tb_seed = tb_seed * 1664525 + 1013904223;
    return (tb_seed >> 4) % limit;
  endfunction

  // scratchpad: fixed read latency, random grants, writes seen by later reads
  logic [DATA_W-1:0] spm[BANK_DEPTH];
  logic [DATA_W-1:0] spm_pipe_data[LATENCY];
  logic [LATENCY-1:0] spm_pipe_valid;
  int unsigned spm_ready_percent = 70;
  int spm_read_percent = -1;

  // A higher-ranked client that reads every cycle, as the array does during a product. The
  // arbiter then grants the unit's read only when it is boosted or has waited the age limit.
  bit spm_reader_beside = 1'b0;
  int unsigned rd_age;

  always @(posedge clk) begin
    if (crst || !rd_req_valid || rd_req_ready) rd_age <= 0;
    else rd_age <= rd_age + 1;
  end

  always @(posedge clk) begin
    if (crst) begin
      rd_req_ready   <= 1'b0;
      wr_req_ready   <= 1'b0;
      spm_pipe_valid <= '0;
    end else begin
      spm_pipe_valid   <= {spm_pipe_valid[LATENCY-2:0], rd_req_valid && rd_req_ready};
      spm_pipe_data[0] <= spm[rd_req_row];
      for (int i = 1; i < LATENCY; i++) spm_pipe_data[i] <= spm_pipe_data[i-1];
      if (wr_req_valid && wr_req_ready) begin
        if (wr_req_mode != 1'b0 || wr_req_k != 0 || wr_req_c != 0)
          $fatal(1, "scratchpad write not in row mode");
        for (int b = 0; b < LANES; b++) begin
          if (wr_req_mask[b]) spm[wr_req_row][32*b+:32] <= wr_req_data[32*b+:32];
        end
      end
      if (rd_req_valid && rd_req_ready && (rd_req_mode != 1'b0 || !rd_req_boost))
        $fatal(1, "scratchpad read not a boosted row read");
      if (spm_reader_beside) rd_req_ready <= rd_req_boost || rd_age + 1 >= `DBF_SPM_AGE_LIMIT;
      else if (spm_read_percent >= 0) rd_req_ready <= tb_roll() < spm_read_percent;
      else rd_req_ready <= tb_roll() < spm_ready_percent;
      wr_req_ready <= tb_roll() < spm_ready_percent;
    end
  end
  assign rd_rsp_valid = spm_pipe_valid[LATENCY-1];
  assign rd_rsp_data  = spm_pipe_data[LATENCY-1];

  // command processor: window entry, issue in order, loads and stores each reported in order
  typedef struct {
    logic [255:0] instr;
    int           slot;
  } issue_t;
  issue_t enter_q[$];
  issue_t issue_q[$];
  longint unsigned entry_count = 0;
  longint unsigned reg_age[64];
  longint unsigned preview_cycle[64];
  int slot_order[$];
  int next_slot = 0;
  bit done_seen[64];
  logic [7:0] done_code[64];
  longint unsigned reg_lo[64];
  longint unsigned reg_hi[64];
  bit reg_active[64];
  bit reg_store[64];
  logic [7:0] reg_first_error[64];
  longint unsigned issue_cycle[64];
  longint unsigned done_cycle[64];
  longint unsigned first_ar_cycle[64];
  longint unsigned last_b_cycle[64];
  logic [7:0] reg_held_status[64];
  int unsigned done_overtakes = 0;
  int unsigned issue_percent = 80;
  bit issue_paused = 1'b0;
  int unsigned done_percent = 80;

  always @(posedge clk) begin
    if (crst) begin
      issue_valid   <= 1'b0;
      preview_valid <= 1'b0;
      done_ready    <= 1'b0;
      enter_q.delete();
      issue_q.delete();
      slot_order.delete();
    end else begin
      if (issue_valid && issue_ready) begin
        slot_order.push_back(issue_slot);
        issue_cycle[issue_slot] = cycle;
        issue_valid <= 1'b0;
      end
      if ((!issue_valid || issue_ready) && issue_q.size() > 0 && !issue_paused
          && tb_roll() < issue_percent) begin
        issue_valid <= 1'b1;
        issue_instr <= issue_q[0].instr;
        issue_slot  <= 6'(issue_q[0].slot);
        void'(issue_q.pop_front());
      end
      // A load is previewed in the cycle after it was queued, one a cycle, and may be offered
      // on the issue port from that same cycle. The command processor previews a cycle after
      // window entry, so the testbench counts the cycle before the preview as the entry.
      preview_valid <= 1'b0;
      if (enter_q.size() > 0) begin
        preview_valid <= 1'b1;
        preview_slot  <= 6'(enter_q[0].slot);
        preview_instr <= enter_q[0].instr;
        preview_cycle[enter_q[0].slot] = cycle + 1;
        void'(enter_q.pop_front());
      end
      if (done_valid && done_ready) begin
        int position;
        position = -1;
        foreach (slot_order[i]) begin
          if (slot_order[i] == int'(done_slot)) begin
            position = i;
            break;
          end
        end
        if (position < 0) $fatal(1, "done for slot %0d never issued", done_slot);
        for (int i = 0; i < position; i++) begin
          int older;
          older = slot_order[i];
          if (reg_store[older] == reg_store[done_slot])
            $fatal(
                1,
                "%s in slot %0d finished ahead of the older one in slot %0d",
                reg_store[older] ? "store" : "load",
                done_slot,
                older
            );
          if (reg_lo[older] < reg_hi[done_slot] && reg_lo[done_slot] < reg_hi[older])
            $fatal(
                1, "slot %0d finished ahead of the older overlapping slot %0d", done_slot, older
            );
        end
        if (position > 0) done_overtakes++;

        // a younger overlapping load that entered the window no later than the report of a
        // failed store (previewed no later than the cycle after it) takes the store's status
        if (reg_store[done_slot] && done_status != `DBF_ST_OK) begin
          for (int younger = 0; younger < 64; younger++) begin
            if (reg_active[younger] && !reg_store[younger] && younger != int'(done_slot)
                && reg_age[younger] > reg_age[done_slot] && preview_cycle[younger] != 0
                && preview_cycle[younger] <= cycle + 1 && reg_held_status[younger] == `DBF_ST_OK
                && reg_lo[younger] < reg_hi[done_slot] && reg_lo[done_slot] < reg_hi[younger])
              reg_held_status[younger] = done_status;
          end
        end
        if (!reg_store[done_slot] && reg_held_status[done_slot] != `DBF_ST_OK
            && done_status != reg_held_status[done_slot])
          $fatal(
              1,
              "load in slot %0d that entered before the report of a failed overlapping store finished with %h, not %h",
              done_slot,
              done_status,
              reg_held_status[done_slot]
          );
        slot_order.delete(position);
        done_cycle[done_slot] = cycle;
        done_seen[done_slot]  = 1'b1;
        done_code[done_slot]  = done_status;
        reg_active[done_slot] = 1'b0;
      end
      done_ready <= tb_roll() < done_percent;
    end
  end

  function automatic logic [255:0] make_instr(logic [7:0] opcode, int logn, int buffer,
                                              longint unsigned addr, logic [31:0] imm,
                                              logic [31:0] aux, int modulus);
    logic [255:0] instr = '0;
    instr[`DBF_F_OPCODE] = opcode;
    instr[`DBF_F_LOGN] = 5'(logn);
    instr[`DBF_F_MOD] = 6'(modulus);
    if (opcode == `DBF_OP_STORE || opcode == `DBF_OP_STORE2D) instr[`DBF_F_SRC0] = 16'(buffer);
    else instr[`DBF_F_DST0] = 16'(buffer);
    instr[`DBF_F_ADDR] = addr;
    instr[`DBF_F_IMM]  = imm;
    instr[`DBF_F_AUX]  = aux;
    return instr;
  endfunction

  function automatic int issue(logic [255:0] instr, longint unsigned lo, longint unsigned hi);
    int slot = next_slot;
    next_slot = (next_slot + 1) % 64;
    done_seen[slot] = 1'b0;
    reg_lo[slot] = lo;
    reg_hi[slot] = hi;
    reg_first_error[slot] = `DBF_ST_OK;
    reg_held_status[slot] = `DBF_ST_OK;
    reg_active[slot] = 1'b1;
    reg_store[slot] = instr[`DBF_F_OPCODE] == `DBF_OP_STORE || instr[`DBF_F_OPCODE] == `DBF_OP_STORE2D;
    reg_age[slot] = ++entry_count;
    preview_cycle[slot] = 0;
    first_ar_cycle[slot] = 0;
    last_b_cycle[slot] = 0;
    if (!reg_store[slot]) enter_q.push_back('{instr, slot});
    issue_q.push_back('{instr, slot});
    return slot;
  endfunction

  task automatic wait_done(int slot);
    longint unsigned start = cycle;
    while (!done_seen[slot]) begin
      @(posedge clk);
      if (cycle - start > 400000) $fatal(1, "slot %0d never finished", slot);
    end
  endtask

  // first error of each instruction, seen at the unit's ports
  longint unsigned rd_addr_by_id[2][64];
  longint unsigned wr_addr_by_id[2][64];
  int reads_out[2];
  int writes_out[2];
  int reads_max[2];
  int writes_max[2];
  bit fetch_cpl_seen;
  int ring_writes_out;
  int ring_writes_max;
  int ring_writes_beside;
  int ring_reads_beside;

  always @(posedge clk) begin
    longint unsigned error_addr[$];
    logic [1:0] error_resp[$];
    if (crst) begin
      reg_active = '{default: 1'b0};
      reads_out  = '{0, 0};
      writes_out = '{0, 0};
      ring_writes_out = 0;
    end else begin
      // ring requests taken while master 0 holds its transfer limit
      if (u_awvalid[0] && u_awready[0] && u_awid[0] >= 16) begin
        ring_writes_out++;
        if (writes_out[0] == 16) ring_writes_beside++;
      end
      if (u_bvalid[0] && u_bready[0] && u_bid[0] >= 16) ring_writes_out--;
      if (ring_writes_out > ring_writes_max) ring_writes_max = ring_writes_out;
      if (u_arvalid[0] && u_arready[0] && u_arid[0] >= 32 && reads_out[0] == 32)
        ring_reads_beside++;

      for (int m = 0; m < 2; m++) begin
        if (u_arvalid[m] && u_arready[m]) begin
          rd_addr_by_id[m][u_arid[m]] = u_araddr[m];
          if (u_arid[m] < 32) reads_out[m]++;
          for (int s = 0; s < 64; s++) begin
            if (reg_active[s] && !reg_store[s] && first_ar_cycle[s] == 0 && u_araddr[m] >= reg_lo[s]
                && u_araddr[m] < reg_hi[s])
              first_ar_cycle[s] = cycle;
          end
        end
        if (u_rvalid[m] && u_rready[m]) begin
          if (u_rid[m] < 32 && u_rresp[m][1]) begin
            error_addr.push_back(rd_addr_by_id[m][u_rid[m]]);
            error_resp.push_back(u_rresp[m]);
          end
          if (u_rid[m] < 32 && u_rlast[m]) reads_out[m]--;
        end
        if (u_awvalid[m] && u_awready[m]) begin
          wr_addr_by_id[m][u_awid[m]] = u_awaddr[m];
          if (u_awid[m] < 16) writes_out[m]++;
        end
        if (u_bvalid[m] && u_bready[m] && u_bid[m] < 16) begin
          for (int s = 0; s < 64; s++) begin
            if (reg_active[s] && reg_store[s] && wr_addr_by_id[m][u_bid[m]] >= reg_lo[s]
                && wr_addr_by_id[m][u_bid[m]] < reg_hi[s])
              last_b_cycle[s] = cycle;
          end
          if (u_bresp[m][1]) begin
            error_addr.push_back(wr_addr_by_id[m][u_bid[m]]);
            error_resp.push_back(u_bresp[m]);
          end
          writes_out[m]--;
        end
        if (reads_out[m] > reads_max[m]) reads_max[m] = reads_out[m];
        if (writes_out[m] > writes_max[m]) writes_max[m] = writes_out[m];
      end
      // slverr ahead of decerr within one cycle
      for (int pass = 0; pass < 2; pass++) begin
        foreach (error_addr[i]) begin
          if (error_resp[i] != (pass == 0 ? 2'b10 : 2'b11)) continue;
          for (int s = 0; s < 64; s++) begin
            if (reg_active[s] && reg_first_error[s] == `DBF_ST_OK && error_addr[i] >= reg_lo[s]
                && error_addr[i] < reg_hi[s])
              reg_first_error[s] = (pass == 0) ? `DBF_ST_AXI_SLVERR : `DBF_ST_AXI_DECERR;
          end
        end
      end
    end
  end

  // ring fetch and completion writes, in their own regions
  typedef struct {
    longint unsigned addr;
    bit              last;
  } fetch_beat_t;
  typedef struct {
    longint unsigned addr;
    logic [127:0]    data;
  } cpl_t;
  fetch_beat_t fetch_expect[$];
  cpl_t cpl_expect[$];
  bit ring_traffic = 1'b0;
  int unsigned fetch_checks = 0;
  int unsigned cpl_checks = 0;

  // directed requests, sent ahead of the random ones
  int fetch_post[$];
  int cpl_post = 0;

  always @(posedge clk) begin
    if (crst) begin
      fetch_req_valid <= 1'b0;
      cpl_req_valid   <= 1'b0;
      fetch_rsp_ready <= 1'b0;
      fetch_expect.delete();
      cpl_expect.delete();
    end else begin
      if (fetch_req_valid && fetch_req_ready) begin
        for (int i = 0; i < fetch_req_beats; i++)
        fetch_expect.push_back('{fetch_req_addr + 64 * i, i == fetch_req_beats - 1});
        fetch_req_valid <= 1'b0;
      end
      if ((!fetch_req_valid || fetch_req_ready) && (fetch_post.size() > 0 || ring_traffic && tb_roll() < 10))
      begin
        fetch_req_valid <= 1'b1;
        fetch_req_addr  <= RING_BASE + 512 * tb_rand(512);
        if (fetch_post.size() > 0) fetch_req_beats <= 4'(fetch_post.pop_front());
        else fetch_req_beats <= 4'(1 + tb_rand(8));
      end
      if (fetch_rsp_valid && fetch_rsp_ready) begin
        if (fetch_expect.size() == 0) $fatal(1, "fetch beat never asked for");
        if (fetch_rsp_data != read_beat(
                fetch_expect[0].addr
            ) || fetch_rsp_resp != 2'b00 || fetch_rsp_last != fetch_expect[0].last)
          $fatal(1, "fetch beat at %h wrong", fetch_expect[0].addr);
        void'(fetch_expect.pop_front());
        fetch_checks++;
      end
      fetch_rsp_ready <= tb_roll() < 70;

      if (cpl_req_valid && cpl_req_ready) begin
        cpl_expect.push_back('{cpl_req_addr, cpl_req_data});
        cpl_req_valid <= 1'b0;
      end
      if ((!cpl_req_valid || cpl_req_ready) && (cpl_post > 0 || ring_traffic && tb_roll() < 5)) begin
        if (cpl_post > 0) cpl_post--;
        cpl_req_valid <= 1'b1;
        cpl_req_addr <= CPL_BASE + 16 * tb_rand(65536);
        cpl_req_data <= {
          tb_seed, 32'(cycle), 32'(tb_rand(1 << 30)), 32'hc0de0000 | 32'(cpl_checks)
        };
      end
      if (cpl_rsp_valid) begin
        beat_t beat;
        if (cpl_expect.size() == 0) $fatal(1, "completion response never asked for");
        beat = read_beat(cpl_expect[0].addr);
        if (cpl_rsp_resp != 2'b00 || beat[cpl_expect[0].addr[5:4]*128+:128] != cpl_expect[0].data)
          $fatal(1, "completion record at %h wrong", cpl_expect[0].addr);
        void'(cpl_expect.pop_front());
        cpl_checks++;
      end
    end
  end

  // modulus table
  typedef struct {
    logic [5:0]  index;
    logic [31:0] q;
    logic [31:0] root;
    logic [31:0] root_inv;
  } mod_t;
  mod_t mod_seen[$];
  int mod_delay = -1;

  always @(posedge clk) begin
    if (crst) begin
      mod_ready <= 1'b0;
      mod_done  <= 1'b0;
      mod_delay = -1;
    end else begin
      mod_done <= 1'b0;
      if (mod_valid && mod_ready) begin
        mod_seen.push_back('{mod_index, mod_q, mod_root, mod_root_inv});
        mod_delay = 5 + tb_rand(20);
      end
      if (mod_delay == 0) begin
        mod_done   <= 1'b1;
        mod_status <= `DBF_ST_OK;
      end
      if (mod_delay >= 0) mod_delay--;
      mod_ready <= tb_roll() < 50;
    end
  end

  // reference checks from the memory image rule
  function automatic longint unsigned first_row(int buffer);
    return buffer * ROWS_PER_BUFFER;
  endfunction

  // the word loops stay rolled, so the test's initial block compiles in reasonable time
  task automatic check_rows(string what, int row, longint unsigned addr, int rows,
                            longint unsigned stride, longint unsigned skip_lo = 0,
                            longint unsigned skip_hi = 0);
    /*verilator unroll_disable*/
    for (int r = 0; r < rows; r++) begin
      /*verilator unroll_disable*/
      for (int b = 0; b < LANES; b++) begin
        logic [31:0] want = read_word(addr + r * stride + 4 * b);
        if (addr + r * stride + 4 * b >= skip_lo && addr + r * stride + 4 * b < skip_hi) continue;
        if (spm[row+r][32*b+:32] !== want)
          $fatal(
              1,
              "%s: row %0d lane %0d holds %h, memory %h at %h",
              what,
              row + r,
              b,
              spm[row+r][32*b+:32],
              want,
              addr + r * stride + 4 * b
          );
      end
    end
    checks++;
  endtask

  task automatic fill_rows(int row, int rows);
    /*verilator unroll_disable*/
    for (int r = 0; r < rows; r++) begin
      /*verilator unroll_disable*/
      for (int b = 0; b < LANES; b++) spm[row+r][32*b+:32] = {tb_seed[15:0], 16'(tb_rand(65536))};
    end
  endtask

  function automatic longint unsigned dma_addr(int span_kib);
    return DMA_BASE + 1024 * tb_rand(16384 - span_kib);
  endfunction

  // loads and stores of every size, several in flight
  task automatic run_linear(bit store, int rounds);
    /*verilator unroll_disable*/
    for (int n = 0; n < rounds; n++) begin
      int slot[4];
      int buffer[4];
      int logn[4];
      longint unsigned addr[4];
      beat_t guard[4];
      /*verilator unroll_disable*/
      for (int k = 0; k < 4; k++) begin
        logn[k]   = LOG_N_MIN + (n + k) % 4;
        buffer[k] = k * (BUFFERS / 4) + tb_rand(BUFFERS / 4 - (1 << (logn[k] - LOG_N_MIN)) + 1);
        addr[k]   = DMA_BASE + k * (4 << 20) + 1024 * tb_rand(3072);
        guard[k]  = read_beat(addr[k] + 4 * (1 << logn[k]));
        if (store) fill_rows(first_row(buffer[k]), (1 << logn[k]) / LANES);
        slot[k] = issue(
            make_instr(
                store ? `DBF_OP_STORE : `DBF_OP_LOAD, logn[k], buffer[k], addr[k], 0, 0, 0
            ),
            addr[k],
            addr[k] + 4 * (1 << logn[k])
        );
      end
      /*verilator unroll_disable*/
      for (int k = 0; k < 4; k++) begin
        int rows = (1 << logn[k]) / LANES;
        wait_done(slot[k]);
        if (done_code[slot[k]] != `DBF_ST_OK)
          $fatal(1, "transfer failed with %h", done_code[slot[k]]);
        check_rows(store ? "store" : "load", first_row(buffer[k]), addr[k], rows, ROW_BYTES);
        if (read_beat(addr[k] + 4 * (1 << logn[k])) != guard[k])
          $fatal(1, "transfer wrote past its end");
      end
    end
  endtask

  task automatic run_two_d(bit store, int rows, longint unsigned stride);
    int buffer = tb_rand(BUFFERS - (rows + ROWS_PER_BUFFER - 1) / ROWS_PER_BUFFER);
    longint unsigned addr = dma_addr(rows * stride / 1024 + 1);
    int slot;
    if (store) fill_rows(first_row(buffer), rows);
    slot = issue(
        make_instr(
            store ? `DBF_OP_STORE2D : `DBF_OP_LOAD2D, 0, buffer, addr, rows, stride, 0
        ),
        addr,
        addr + (rows - 1) * stride + ROW_BYTES
    );
    wait_done(slot);
    if (done_code[slot] != `DBF_ST_OK) $fatal(1, "2-d transfer failed with %h", done_code[slot]);
    check_rows(store ? "store2d" : "load2d", first_row(buffer), addr, rows, stride);
  endtask

  // memory order: store then overlapping load, load then overlapping store
  task automatic run_order();
    int logn = LOG_N_MIN + 1;
    int rows = (1 << logn) / LANES;
    int span = 1 << (logn - LOG_N_MIN);
    int source = 0;
    int target = BUFFERS / 2;
    longint unsigned addr = dma_addr(256);
    logic [DATA_W-1:0] old_rows[$];
    logic [DATA_W-1:0] new_rows[$];
    int store_slot;
    int load_slot;

    fill_rows(first_row(source), rows);
    store_slot =
        issue(make_instr(`DBF_OP_STORE, logn, source, addr, 0, 0, 0), addr, addr + 4 * (1 << logn));
    load_slot =
        issue(make_instr(`DBF_OP_LOAD, logn, target, addr, 0, 0, 0), addr, addr + 4 * (1 << logn));
    wait_done(store_slot);
    wait_done(load_slot);
    for (int r = 0; r < rows; r++)
      if (spm[first_row(target)+r] !== spm[first_row(source)+r])
        $fatal(1, "load passed an older overlapping store at row %0d", r);
    checks++;

    for (int r = 0; r < rows; r++) old_rows.push_back(spm[first_row(source)+r]);
    fill_rows(first_row(source + span), rows);
    for (int r = 0; r < rows; r++) new_rows.push_back(spm[first_row(source+span)+r]);
    load_slot =
        issue(make_instr(`DBF_OP_LOAD, logn, target, addr, 0, 0, 0), addr, addr + 4 * (1 << logn));
    store_slot = issue(make_instr(`DBF_OP_STORE, logn, source + span, addr, 0, 0, 0), addr,
                       addr + 4 * (1 << logn));
    wait_done(load_slot);
    wait_done(store_slot);
    for (int r = 0; r < rows; r++)
      if (spm[first_row(target)+r] !== old_rows[r])
        $fatal(1, "store passed an older overlapping load at row %0d", r);
    check_rows("store after load", first_row(source + span), addr, rows, ROW_BYTES);
    checks++;
  endtask

  // error responses: every burst ends, the first error is reported
  task automatic run_errors();
    int logn = LOG_N_MAX;
    int bytes = 4 * (1 << logn);
    int slot[3];
    logic [7:0] want;
    clear_errors();
    add_error(ERR_BASE + bytes / 4, ERR_BASE + bytes / 4 + 1024, 2'b10);
    add_error(ERR_BASE + 2 * bytes + bytes / 2, ERR_BASE + 2 * bytes + bytes / 2 + 2048, 2'b11);
    add_error(ERR_BASE + 4 * bytes + 1024, ERR_BASE + 4 * bytes + 2048, 2'b11);
    add_error(ERR_BASE + 4 * bytes + bytes - 1024, ERR_BASE + 4 * bytes + bytes, 2'b10);
    slot[0] =
        issue(make_instr(`DBF_OP_LOAD, logn, 0, ERR_BASE, 0, 0, 0), ERR_BASE, ERR_BASE + bytes);
    fill_rows(first_row(BUFFERS / 2), (1 << logn) / LANES);
    slot[1] = issue(
        make_instr(
            `DBF_OP_STORE, logn, BUFFERS / 2, ERR_BASE + 2 * bytes, 0, 0, 0
        ),
        ERR_BASE + 2 * bytes,
        ERR_BASE + 3 * bytes
    );
    slot[2] = issue(
        make_instr(
            `DBF_OP_LOAD, logn, BUFFERS / 4, ERR_BASE + 4 * bytes, 0, 0, 0
        ),
        ERR_BASE + 4 * bytes,
        ERR_BASE + 5 * bytes
    );
    for (int k = 0; k < 3; k++) begin
      wait_done(slot[k]);
      want = reg_first_error[slot[k]];
      if (want == `DBF_ST_OK) $fatal(1, "error case %0d saw no error response", k);
      if (done_code[slot[k]] != want)
        $fatal(
            1, "error case %0d finished with %h, first error was %h", k, done_code[slot[k]], want
        );
      checks++;
    end
    clear_errors();
  endtask

  // modulus records
  task automatic run_modload(logic [31:0] q, logic [31:0] root, logic [31:0] root_inv, int spoil,
                             bit error_range, logic [7:0] want);
    longint unsigned addr = REC_BASE + 64 * tb_rand(1024);
    beat_t record = '0;
    int slot;
    int seen = mod_seen.size();
    int index = tb_rand(64);
    record[31:0]  = q;
    record[63:32] = root;
    record[95:64] = root_inv;
    if (spoil > 2) record[32*spoil+:32] = 32'h1 << tb_rand(32);
    write_beat(addr, record, '1);
    if (error_range) add_error(addr, addr + 64, 2'b10);
    slot = issue(make_instr(`DBF_OP_MODLOAD, 0, 0, addr, 0, 0, index), addr, addr + 64);
    wait_done(slot);
    clear_errors();
    if (done_code[slot] != want)
      $fatal(1, "modload finished with %h, expected %h", done_code[slot], want);
    if (want == `DBF_ST_OK) begin
      if (mod_seen.size() != seen + 1 || mod_seen[seen].index != index || mod_seen[seen].q != q
          || mod_seen[seen].root != root || mod_seen[seen].root_inv != root_inv)
        $fatal(1, "modulus entry not passed on as read");
    end else if (mod_seen.size() != seen) begin
      $fatal(1, "bad modulus record reached the table");
    end
    checks++;
  endtask

  task automatic wait_quiet();
    longint unsigned start = cycle;
    while (slave_pending[0] != 0 || slave_pending[1] != 0 || shim_clear != 2'b11
           || fetch_expect.size() != 0 || cpl_expect.size() != 0) begin
      @(posedge clk);
      if (cycle - start > 200000) $fatal(1, "traffic never drained");
    end
  endtask

  // reset of the compute domain, or of the whole cluster, in mid-traffic
  task automatic run_reset(bit cluster, int delay);
    int rows = 64;
    int span = (rows + ROWS_PER_BUFFER - 1) / ROWS_PER_BUFFER;
    longint unsigned load_addr = dma_addr(512);
    longint unsigned store_addr = DMA_BASE + (16 << 20) + 1024 * tb_rand(1024);
    logic [31:0] old_words[$];
    logic [DATA_W-1:0] frozen[$];
    int slot;
    bit cleared;

    for (int r = 0; r < rows; r++) begin
      /*verilator unroll_disable*/
      for (int b = 0; b < LANES; b++) old_words.push_back(read_word(store_addr + 1024 * r + 4 * b));
    end
    fill_rows(first_row(span), rows);
    ring_traffic = 1'b1;
    // slow row reads leave write bursts started but short of data
    spm_ready_percent = 15;
    void'(issue(
        make_instr(
            `DBF_OP_LOAD2D, 0, 0, load_addr, rows, 1024, 0
        ),
        load_addr,
        load_addr + 1024 * rows
    ));
    void'(issue(
        make_instr(
            `DBF_OP_STORE2D, 0, span, store_addr, rows, 1024, 0
        ),
        store_addr,
        store_addr + 1024 * rows
    ));
    repeat (delay) @(posedge clk);
    if (slot_order.size() == 0) $fatal(1, "reset case found the unit idle");
    @(negedge clk);
    crst = 1'b1;
    if (cluster) rst = 1'b1;
    spm_ready_percent = 70;
    @(posedge clk);
    ring_traffic = 1'b0;
    cleared = 1'b0;
    repeat (15) begin
      @(posedge clk);
      if (shim_clear == 2'b11) cleared = 1'b1;
    end
    if (cluster && !cleared) $fatal(1, "cluster reset left the shims owing");

    // access in the first cycle after the reset
    @(negedge clk);
    rst = 1'b0;
    crst = 1'b0;
    slot = issue(
        make_instr(
            `DBF_OP_LOAD, LOG_N_MIN, 2 * span, load_addr + (1 << 20), 0, 0, 0
        ),
        load_addr + (1 << 20),
        load_addr + (1 << 20) + 4 * (1 << LOG_N_MIN)
    );
    for (int r = 0; r < rows; r++) frozen.push_back(spm[first_row(0)+r]);
    wait_done(slot);
    if (done_code[slot] != `DBF_ST_OK) $fatal(1, "load after reset failed");
    check_rows("load after reset", first_row(2 * span), load_addr + (1 << 20),
               (1 << LOG_N_MIN) / LANES, ROW_BYTES);
    wait_quiet();

    // nothing of the old load lands after the reset, and the old store leaves old or new words
    for (int r = 0; r < rows; r++)
      if (spm[first_row(0)+r] !== frozen[r]) $fatal(1, "stale read data written after reset");
    for (int r = 0; r < rows; r++) begin
      /*verilator unroll_disable*/
      for (int b = 0; b < LANES; b++) begin
        logic [31:0] now_word = read_word(store_addr + 1024 * r + 4 * b);
        logic [31:0] new_word = spm[first_row(span)+r][32*b+:32];
        if (now_word != old_words[r*LANES+b] && now_word != new_word)
          $fatal(1, "interrupted store left a foreign word at %h", store_addr + 1024 * r + 4 * b);
      end
    end
    checks++;
    run_linear(1'b0, 1);
    run_linear(1'b1, 1);
  endtask

  // scratchpad write grants of a load whose bursts return whole
  int unsigned write_grants;
  always @(posedge clk) if (wr_req_valid && wr_req_ready) write_grants++;

  task automatic check_grants(int unsigned grants, int rows);
    $display(
        "FIGURE mem scratchpad write grants per loaded row (%0d lanes): measured %0.2f, target 1",
        LANES, real'(grants) / rows);
    if (grants != rows) $fatal(1, "load of %0d rows took %0d write grants", rows, grants);
    checks++;
  endtask

  // outstanding bursts per master with no back-pressure
  task automatic run_figures();
    int slot;
    longint unsigned start;
    longint unsigned alone;
    longint unsigned beside;
    longint unsigned addr = DMA_BASE + (32 << 20);
    int bytes;
    ready_percent = 100;
    valid_percent = 100;
    spm_ready_percent = 100;
    issue_percent = 100;
    reads_max = '{0, 0};
    writes_max = '{0, 0};
    if (LANES >= 256) begin
      bytes = 4 * (1 << LOG_N_MAX);
      start = cycle;
      slot  = issue(make_instr(`DBF_OP_LOAD, LOG_N_MAX, 0, addr, 0, 0, 0), addr, addr + bytes);
      wait_done(slot);
      $display("mem load of %0d bytes, read data interleaved by beat: %0d cycles", bytes,
               cycle - start);
      interleave = 1'b0;
      start = cycle;
      write_grants = 0;
      slot = issue(make_instr(`DBF_OP_LOAD, LOG_N_MAX, 0, addr, 0, 0, 0), addr, addr + bytes);
      wait_done(slot);
      interleave = 1'b1;
      $display("mem load of %0d bytes, read data by whole burst: %0d cycles", bytes, cycle - start);
      check_grants(write_grants, (1 << LOG_N_MAX) / LANES);
      start = cycle;
      slot = issue(
          make_instr(
              `DBF_OP_STORE, LOG_N_MAX, 0, addr + bytes, 0, 0, 0
          ),
          addr + bytes,
          addr + 2 * bytes
      );
      wait_done(slot);
      alone = cycle - start;
      $display("mem store of %0d bytes took %0d cycles", bytes, alone);

      // the same store beside a client that reads every cycle
      spm_reader_beside = 1'b1;
      start = cycle;
      slot = issue(
          make_instr(
              `DBF_OP_STORE, LOG_N_MAX, 0, addr + bytes, 0, 0, 0
          ),
          addr + bytes,
          addr + 2 * bytes
      );
      wait_done(slot);
      spm_reader_beside = 1'b0;
      beside = cycle - start;
      $display("mem store of %0d bytes beside a client that reads every cycle took %0d cycles",
               bytes, beside);
      if (4 * beside > 5 * alone)
        $fatal(1, "store took %0d cycles beside a reader against %0d alone", beside, alone);
      checks++;
    end else begin
      interleave = 1'b0;
      write_grants = 0;
      slot = issue(
          make_instr(
              `DBF_OP_LOAD2D, 0, 0, addr, BANK_DEPTH / 2, 1024, 0
          ),
          addr,
          addr + 1024 * BANK_DEPTH
      );
      wait_done(slot);
      interleave = 1'b1;
      check_grants(write_grants, BANK_DEPTH / 2);
      slot = issue(
          make_instr(
              `DBF_OP_STORE2D, 0, 0, addr + (1 << 20), BANK_DEPTH / 2, 1024, 0
          ),
          addr + (1 << 20),
          addr + (1 << 20) + 1024 * BANK_DEPTH
      );
      wait_done(slot);
    end
    for (int m = 0; m < 2; m++) begin
      $display(
          "FIGURE mem read bursts outstanding on master %0d (%0d lanes): measured %0d, target 32",
          m, LANES, reads_max[m]);
      $display(
          "FIGURE mem write bursts outstanding on master %0d (%0d lanes): measured %0d, target 16",
          m, LANES, writes_max[m]);
      if (reads_max[m] != 32 || writes_max[m] != 16) $fatal(1, "outstanding limit not reached");
      checks++;
    end
    ready_percent = 70;
    valid_percent = 80;
    spm_ready_percent = 70;
    issue_percent = 80;
  endtask

  // interleaved read data with one SLVERR beat
  task automatic check_read_statistics(string what, int open_min);
    for (int m = 0; m < 2; m++) begin
      $display(
          "%s master %0d: %0d bursts outstanding, %0d open at once, %0d switches, %0d overtakes",
          what, m, reads_max[m], read_open_max[m], read_switches[m], read_overtakes[m]);
      if (reads_max[m] != 32)
        $fatal(1, "%s: master %0d held %0d read bursts, not 32", what, m, reads_max[m]);
      if (read_overtakes[m] == 0) $fatal(1, "%s: master %0d returned bursts in order", what, m);
      if (read_switches[m] == 0 || (LANES >= 256 && read_open_max[m] < 8))
        $fatal(1, "%s: master %0d saw too little interleaving", what, m);
      checks++;
    end
    if (read_open_max[0] + read_open_max[1] < open_min)
      $fatal(1, "%s saw too few bursts open at once", what);
  endtask

  task automatic run_interleave();
    longint unsigned addr = DMA_BASE + (48 << 20);
    longint unsigned error_addr;
    int slot[4];
    int rows[4];
    int row[4];
    longint unsigned base[4];
    longint unsigned stride[4];
    int failing;

    clear_errors();
    clear_read_statistics();
    reads_max = '{0, 0};
    beat_errors = 1'b1;
    // slow write grants make the unit lower rready
    spm_ready_percent = 40;
    if (LANES >= 256) begin
      failing = 0;
      rows[0] = (1 << LOG_N_MAX) / LANES;
      row[0] = 0;
      base[0] = addr;
      stride[0] = ROW_BYTES;
      error_addr = addr + 64 * (16 * (rows[0] / 2 + tb_rand(rows[0] / 2)) + 1 + tb_rand(14));
      add_error(error_addr, error_addr + 64, 2'b10);
      fill_rows(row[0], rows[0]);
      slot[0] = issue(make_instr(`DBF_OP_LOAD, LOG_N_MAX, 0, addr, 0, 0, 0), addr,
                      addr + 4 * (1 << LOG_N_MAX));
      wait_done(slot[0]);
    end else begin
      // a long 2-d load of one-beat bursts beside three loads of one 16-beat burst each
      failing = 2;
      rows[0] = BANK_DEPTH / 2;
      row[0] = 0;
      base[0] = addr;
      stride[0] = 1024;
      for (int k = 1; k < 4; k++) begin
        rows[k] = (1 << LOG_N_MAX) / LANES;
        row[k] = BANK_DEPTH / 2 + (k - 1) * rows[k];
        base[k] = addr + (1 << 20) + k * 4096;
        stride[k] = ROW_BYTES;
      end
      error_addr = base[failing] + 64 * (1 + tb_rand(14));
      add_error(error_addr, error_addr + 64, 2'b10);
      for (int k = 0; k < 4; k++) fill_rows(row[k], rows[k]);
      // the long bursts go first, so the one-beat bursts return while they are open
      for (int k = 1; k < 4; k++)
      slot[k] = issue(
          make_instr(
              `DBF_OP_LOAD, LOG_N_MAX, row[k] / ROWS_PER_BUFFER, base[k], 0, 0, 0
          ),
          base[k],
          base[k] + 4 * (1 << LOG_N_MAX)
      );
      slot[0] = issue(
          make_instr(
              `DBF_OP_LOAD2D, 0, 0, base[0], rows[0], 1024, 0
          ),
          base[0],
          base[0] + 1024 * rows[0]
      );
      for (int k = 0; k < 4; k++) wait_done(slot[k]);
    end
    beat_errors = 1'b0;
    clear_errors();
    spm_ready_percent = 70;

    for (int k = 0; k < (LANES >= 256 ? 1 : 4); k++) begin
      logic [7:0] want = k == failing ? `DBF_ST_AXI_SLVERR : `DBF_ST_OK;
      if (done_code[slot[k]] != want)
        $fatal(
            1, "interleaved load %0d finished with %h, expected %h", k, done_code[slot[k]], want
        );
      check_rows(k == failing ? "rows beside an error beat" : "interleaved load", row[k], base[k],
                 rows[k], stride[k], error_addr, error_addr + 64);
    end
    check_read_statistics("interleaved loads", LANES >= 256 ? 16 : 3);
  endtask

  // a full-size load as fast with beats interleaved as with whole bursts
  task automatic run_interleave_figure();
    longint unsigned addr = DMA_BASE + (32 << 20);
    int bytes = 4 * (1 << LOG_N_MAX);
    longint unsigned start;
    longint unsigned interleaved;
    longint unsigned whole;
    int slot;
    ready_percent = 100;
    valid_percent = 100;
    spm_ready_percent = 100;
    issue_percent = 100;
    interleave = 1'b1;
    clear_read_statistics();
    start = cycle;
    slot  = issue(make_instr(`DBF_OP_LOAD, LOG_N_MAX, 0, addr, 0, 0, 0), addr, addr + bytes);
    wait_done(slot);
    interleaved = cycle - start;
    if (read_switches[0] == 0 || read_switches[1] == 0) $fatal(1, "read data never interleaved");
    check_rows("interleaved load", 0, addr, (1 << LOG_N_MAX) / LANES, ROW_BYTES);
    interleave = 1'b0;
    start = cycle;
    slot = issue(make_instr(`DBF_OP_LOAD, LOG_N_MAX, 0, addr, 0, 0, 0), addr, addr + bytes);
    wait_done(slot);
    whole = cycle - start;
    interleave = 1'b1;
    $display("FIGURE mem LOAD of 2^%0d words, bursts returned whole (cycles): measured %0d",
             LOG_N_MAX, whole);
    $display("FIGURE mem LOAD of 2^%0d words, beats interleaved (cycles): measured %0d, target %0d",
             LOG_N_MAX, interleaved, (11 * whole) / 10);
    if (10 * interleaved > 11 * whole)
      $fatal(
          1, "interleaved load took %0d cycles against %0d with whole bursts", interleaved, whole
      );
    checks++;
    ready_percent = 70;
    valid_percent = 80;
    spm_ready_percent = 70;
    issue_percent = 80;
  endtask

  // completion records and fetches while master 0 holds 16 writes and 32 reads of a transfer
  task automatic run_ring_beside();
    int rows = LANES >= 256 ? (1 << LOG_N_MAX) / LANES : BANK_DEPTH / 2;
    int span = rows / ROWS_PER_BUFFER;
    int stride = LANES >= 256 ? ROW_BYTES : 1024;
    longint unsigned store_addr = DMA_BASE + (112 << 20);
    longint unsigned load_addr = DMA_BASE + (120 << 20);
    int unsigned cpl_start;
    int unsigned fetch_start;
    longint unsigned start;
    int slot;

    // records beside the writes
    write_latency = 4000;
    reads_max = '{0, 0};
    writes_max = '{0, 0};
    ring_writes_max = 0;
    ring_writes_beside = 0;
    ring_reads_beside = 0;
    fill_rows(first_row(0), rows);
    if (LANES >= 256)
      slot = issue(
          make_instr(
              `DBF_OP_STORE, LOG_N_MAX, 0, store_addr, 0, 0, 0
          ),
          store_addr,
          store_addr + rows * stride
      );
    else
      slot = issue(
          make_instr(
              `DBF_OP_STORE2D, 0, 0, store_addr, rows, stride, 0
          ),
          store_addr,
          store_addr + (rows - 1) * stride + ROW_BYTES
      );
    start = cycle;
    while (writes_out[0] < 16) begin
      @(posedge clk);
      if (cycle - start > 20000) $fatal(1, "store never held 16 writes on master 0");
    end
    cpl_start = cpl_checks;
    cpl_post  = 6;
    wait_done(slot);
    if (done_code[slot] != `DBF_ST_OK)
      $fatal(1, "store beside records failed with %h", done_code[slot]);
    start = cycle;
    while (cpl_checks < cpl_start + 6) begin
      @(posedge clk);
      if (cycle - start > 20000) $fatal(1, "completion records beside a store never finished");
    end
    write_latency = 200;
    check_rows("store beside records", first_row(0), store_addr, rows, stride);
    $display(
        "mem ring beside transfers: %0d of 6 records issued while 16 transfer writes were outstanding, %0d at once",
        ring_writes_beside, ring_writes_max);
    if (ring_writes_beside < 4)
      $fatal(
          1, "%0d records issued while master 0 held 16 transfer writes, not 4", ring_writes_beside
      );
    if (ring_writes_max != 4)
      $fatal(1, "%0d completion writes outstanding at once, not 4", ring_writes_max);
    checks++;

    // fetches beside the reads
    read_latency = 4000;
    if (LANES >= 256)
      slot = issue(
          make_instr(
              `DBF_OP_LOAD, LOG_N_MAX, span, load_addr, 0, 0, 0
          ),
          load_addr,
          load_addr + rows * stride
      );
    else
      slot = issue(
          make_instr(
              `DBF_OP_LOAD2D, 0, span, load_addr, rows, stride, 0
          ),
          load_addr,
          load_addr + (rows - 1) * stride + ROW_BYTES
      );
    start = cycle;
    while (reads_out[0] < 32) begin
      @(posedge clk);
      if (cycle - start > 20000) $fatal(1, "load never held 32 reads on master 0");
    end
    fetch_start = fetch_checks;
    fetch_post  = '{8, 8, 8};
    wait_done(slot);
    if (done_code[slot] != `DBF_ST_OK)
      $fatal(1, "load beside fetches failed with %h", done_code[slot]);
    start = cycle;
    while (fetch_checks < fetch_start + 24) begin
      @(posedge clk);
      if (cycle - start > 20000) $fatal(1, "fetches beside a load never finished");
    end
    read_latency = 200;
    check_rows("load beside fetches", first_row(span), load_addr, rows, stride);
    $display(
        "mem ring beside transfers: %0d of 3 fetches issued while 32 transfer reads were outstanding",
        ring_reads_beside);
    if (ring_reads_beside < 2)
      $fatal(
          1, "%0d fetches issued while master 0 held 32 transfer reads, not 2", ring_reads_beside
      );
    checks++;

    for (int m = 0; m < 2; m++) begin
      $display(
          "mem ring beside transfers: master %0d held %0d transfer reads and %0d transfer writes at most",
          m, reads_max[m], writes_max[m]);
      if (reads_max[m] != 32 || writes_max[m] != 16)
        $fatal(1, "transfer limits not kept beside ring traffic");
    end
    checks++;
  endtask

  // a load that does not overlap a slow store passes it, one that does waits
  task automatic run_store_overtaken();
    int logn = LOG_N_MAX;
    int rows = (1 << logn) / LANES;
    int span = 1 << (logn - LOG_N_MIN);
    int bytes = 4 * (1 << logn);
    longint unsigned store_addr = DMA_BASE + (64 << 20);
    longint unsigned load_addr = DMA_BASE + (72 << 20);
    logic [DATA_W-1:0] stored[$];
    int store_slot;
    int load_slot;
    int next_slot;
    int second_store;

    spm_read_percent = 4;
    fill_rows(first_row(0), rows);
    store_slot = issue(make_instr(`DBF_OP_STORE, logn, 0, store_addr, 0, 0, 0), store_addr,
                       store_addr + bytes);
    load_slot = issue(make_instr(`DBF_OP_LOAD, logn, span, load_addr, 0, 0, 0), load_addr,
                      load_addr + bytes);
    wait_done(store_slot);
    wait_done(load_slot);
    if (done_code[store_slot] != `DBF_ST_OK || done_code[load_slot] != `DBF_ST_OK)
      $fatal(1, "slow store or its neighbour failed");
    if (first_ar_cycle[load_slot] == 0 || first_ar_cycle[load_slot] > done_cycle[store_slot])
      $fatal(
          1,
          "load behind a slow store started at cycle %0d, store done at %0d",
          first_ar_cycle[load_slot],
          done_cycle[store_slot]
      );
    if (done_cycle[load_slot] > done_cycle[store_slot])
      $fatal(
          1,
          "load behind a slow store finished at cycle %0d, after the store at %0d",
          done_cycle[load_slot],
          done_cycle[store_slot]
      );
    check_rows("slow store", first_row(0), store_addr, rows, ROW_BYTES);
    check_rows("load beside a slow store", first_row(span), load_addr, rows, ROW_BYTES);
    checks++;

    // overlapping load waits for the last response, and the next load waits behind it
    fill_rows(first_row(0), rows);
    for (int r = 0; r < rows; r++) stored.push_back(spm[first_row(0)+r]);
    store_slot = issue(make_instr(`DBF_OP_STORE, logn, 0, store_addr, 0, 0, 0), store_addr,
                       store_addr + bytes);
    load_slot = issue(
        make_instr(
            `DBF_OP_LOAD, LOG_N_MIN, 2 * span, store_addr + bytes / 2, 0, 0, 0
        ),
        store_addr + bytes / 2,
        store_addr + bytes / 2 + 4 * (1 << LOG_N_MIN)
    );
    next_slot = issue(
        make_instr(
            `DBF_OP_LOAD, logn, 3 * span, load_addr + bytes, 0, 0, 0
        ),
        load_addr + bytes,
        load_addr + 2 * bytes
    );
    fill_rows(first_row(span), rows);
    second_store = issue(
        make_instr(
            `DBF_OP_STORE, logn, span, load_addr + 2 * bytes, 0, 0, 0
        ),
        load_addr + 2 * bytes,
        load_addr + 3 * bytes
    );
    wait_done(store_slot);
    wait_done(load_slot);
    wait_done(next_slot);
    wait_done(second_store);
    spm_read_percent = -1;
    if (first_ar_cycle[load_slot] <= last_b_cycle[store_slot])
      $fatal(
          1,
          "overlapping load read at cycle %0d before the store's last response at %0d",
          first_ar_cycle[load_slot],
          last_b_cycle[store_slot]
      );
    if (first_ar_cycle[next_slot] <= last_b_cycle[store_slot])
      $fatal(
          1,
          "load behind a waiting load read at cycle %0d, store's last response at %0d",
          first_ar_cycle[next_slot],
          last_b_cycle[store_slot]
      );
    for (int r = 0; r < (1 << LOG_N_MIN) / LANES; r++)
      if (spm[first_row(2*span)+r] !== stored[rows/2+r])
        $fatal(1, "overlapping load row %0d does not hold the stored row", r);
    check_rows("load behind a waiting load", first_row(3 * span), load_addr + bytes, rows,
               ROW_BYTES);
    check_rows("second store", first_row(span), load_addr + 2 * bytes, rows, ROW_BYTES);
    checks++;
  endtask

  // a load released by a failed overlapping store takes its error and reads nothing
  task automatic run_failed_store(bit [1:0] resp);
    int logn = LOG_N_MAX;
    int rows = (1 << logn) / LANES;
    int span = 1 << (logn - LOG_N_MIN);
    int bytes = 4 * (1 << logn);
    int load_bytes = 4 * (1 << LOG_N_MIN);
    longint unsigned store_addr = DMA_BASE + (80 << 20) + (resp == 2'b11 ? (4 << 20) : 0);
    longint unsigned other_addr = store_addr + (2 << 20);
    logic [7:0] want = resp == 2'b10 ? `DBF_ST_AXI_SLVERR : `DBF_ST_AXI_DECERR;
    int store_slot;
    int load_slot;
    int next_slot;

    // the error sits in the store's last beat, clear of the load's range
    clear_errors();
    add_error(store_addr + bytes - 64, store_addr + bytes, resp);
    spm_read_percent = 20;
    fill_rows(first_row(0), rows);
    store_slot = issue(make_instr(`DBF_OP_STORE, logn, 0, store_addr, 0, 0, 0), store_addr,
                       store_addr + bytes);
    load_slot = issue(
        make_instr(
            `DBF_OP_LOAD, LOG_N_MIN, span, store_addr, 0, 0, 0
        ),
        store_addr,
        store_addr + load_bytes
    );
    next_slot = issue(
        make_instr(
            `DBF_OP_LOAD, logn, 2 * span, other_addr, 0, 0, 0
        ),
        other_addr,
        other_addr + bytes
    );
    wait_done(store_slot);
    wait_done(load_slot);
    wait_done(next_slot);
    spm_read_percent = -1;
    clear_errors();
    if (done_code[store_slot] != want)
      $fatal(
          1, "store into an error range finished with %h, expected %h", done_code[store_slot], want
      );
    if (done_code[load_slot] != want)
      $fatal(
          1,
          "load released by a failed store finished with %h, expected %h",
          done_code[load_slot],
          want
      );
    if (first_ar_cycle[load_slot] != 0)
      $fatal(
          1, "load released by a failed store read memory at cycle %0d", first_ar_cycle[load_slot]
      );
    if (done_code[next_slot] != `DBF_ST_OK) $fatal(1, "load behind it failed");
    check_rows("load behind a released load", first_row(2 * span), other_addr, rows, ROW_BYTES);
    checks++;
  endtask

  // a load that waits for a free entry while an older overlapping store fails, with the
  // store's report held at the done port
  task automatic run_failed_store_report();
    int logn = LOG_N_MIN;
    int rows = (1 << logn) / LANES;
    int bytes = 4 * (1 << logn);
    longint unsigned base = DMA_BASE + (112 << 20);
    int store_slot[8];
    int load_slot;

    clear_errors();
    add_error(base, base + 64, 2'b10);
    write_latency = 600;
    done_percent  = 10;
    for (int k = 0; k < 8; k++) begin
      fill_rows(first_row(k), rows);
      store_slot[k] = issue(make_instr(`DBF_OP_STORE, logn, k, base + k * (1 << 20), 0, 0, 0),
                            base + k * (1 << 20), base + k * (1 << 20) + bytes);
    end
    load_slot = issue(make_instr(`DBF_OP_LOAD, logn, 8, base, 0, 0, 0), base, base + bytes);
    for (int k = 0; k < 8; k++) wait_done(store_slot[k]);
    wait_done(load_slot);
    write_latency = 200;
    done_percent  = 80;
    clear_errors();

    if (done_code[store_slot[0]] != `DBF_ST_AXI_SLVERR)
      $fatal(1, "store into an error range finished with %h", done_code[store_slot[0]]);
    for (int k = 1; k < 8; k++)
      if (done_code[store_slot[k]] != `DBF_ST_OK) $fatal(1, "store %0d beside it failed", k);
    $display("failed store reported at cycle %0d, overlapping load taken at cycle %0d",
             done_cycle[store_slot[0]], issue_cycle[load_slot]);
    if (done_code[load_slot] != `DBF_ST_AXI_SLVERR || first_ar_cycle[load_slot] != 0)
      $fatal(
          1,
          "load that entered before the failed store's report finished with %h, first read at cycle %0d",
          done_code[load_slot],
          first_ar_cycle[load_slot]
      );
    checks++;
  endtask

  // The table is full of slow loads and a store that fails, so that loads which overlap the
  // store wait in front of the unit until after its report. Each must take the store's error
  // and read nothing, and a load that enters after the report reads memory.
  task automatic run_failed_store_queued();
    int logn = LOG_N_MIN;
    int rows = (1 << logn) / LANES;
    int bytes = 4 * (1 << logn);
    longint unsigned base = DMA_BASE + (144 << 20);
    longint unsigned store_addr = base + (8 << 20);
    int load_slot[7];
    int store_slot;
    int queued_slot[3];
    int after_slot;
    int mods = mod_seen.size();
    bit aw_seen = 1'b0;

    clear_errors();
    add_error(store_addr, store_addr + 64, 2'b10);
    read_latency  = LANES >= 256 ? 4000 : 3000;
    write_latency = LANES >= 256 ? 600 : 800;
    for (int k = 0; k < 7; k++)
      load_slot[k] = issue(make_instr(`DBF_OP_LOAD, logn, k, base + k * (1 << 20), 0, 0, 0),
                           base + k * (1 << 20), base + k * (1 << 20) + bytes);
    fill_rows(first_row(7), rows);
    store_slot = issue(make_instr(`DBF_OP_STORE, logn, 7, store_addr, 0, 0, 0), store_addr,
                       store_addr + bytes);
    while (!aw_seen) begin
      @(posedge clk);
      for (int m = 0; m < 2; m++)
        if (u_awvalid[m] && u_awaddr[m] >= store_addr && u_awaddr[m] < store_addr + bytes)
          aw_seen = 1'b1;
    end
    queued_slot[0] = issue(make_instr(`DBF_OP_LOAD, logn, 8, store_addr, 0, 0, 0), store_addr,
                           store_addr + bytes);
    queued_slot[1] = issue(make_instr(`DBF_OP_LOAD2D, 0, 9, store_addr, 2, 1024, 0),
                           store_addr, store_addr + 1024 + ROW_BYTES);
    queued_slot[2] = issue(make_instr(`DBF_OP_MODLOAD, 0, 0, store_addr, 0, 0, 5), store_addr,
                           store_addr + 64);
    wait_done(store_slot);
    for (int k = 0; k < 3; k++) wait_done(queued_slot[k]);
    if (done_code[store_slot] != `DBF_ST_AXI_SLVERR)
      $fatal(1, "store into an error range finished with %h", done_code[store_slot]);
    $display("failed store reported at cycle %0d, queued loads taken at cycles %0d %0d %0d",
             done_cycle[store_slot], issue_cycle[queued_slot[0]], issue_cycle[queued_slot[1]],
             issue_cycle[queued_slot[2]]);
    if (issue_cycle[queued_slot[0]] <= done_cycle[store_slot])
      $fatal(1, "the overlapping load was taken before the store's report, so it did not wait in front of the unit");
    for (int k = 0; k < 3; k++) begin
      if (done_code[queued_slot[k]] != `DBF_ST_AXI_SLVERR || first_ar_cycle[queued_slot[k]] != 0)
        $fatal(
            1,
            "queued load %0d behind a failed store finished with %h, first read at cycle %0d",
            k,
            done_code[queued_slot[k]],
            first_ar_cycle[queued_slot[k]]
        );
    end
    if (mod_seen.size() != mods) $fatal(1, "a modulus was written by a MODLOAD behind a failed store");

    // entered after the report: reads memory
    clear_errors();
    after_slot = issue(make_instr(`DBF_OP_LOAD, logn, 10, store_addr, 0, 0, 0), store_addr,
                       store_addr + bytes);
    wait_done(after_slot);
    if (done_code[after_slot] != `DBF_ST_OK || first_ar_cycle[after_slot] == 0)
      $fatal(1, "load that entered after the failed store's report finished with %h, first read at cycle %0d",
             done_code[after_slot], first_ar_cycle[after_slot]);
    for (int k = 0; k < 7; k++) begin
      wait_done(load_slot[k]);
      if (done_code[load_slot[k]] != `DBF_ST_OK) $fatal(1, "slow load %0d failed", k);
    end
    read_latency  = 200;
    write_latency = 200;
    checks += 3;
  endtask

  // A failed STORE2D of one row meets an overlapping load whose window entry falls at every
  // cycle from about eight before the store's report to a few after it. The report is either
  // held at the done port or follows a write response held at the slave, and nothing, a
  // younger store or a younger load reports right behind it.
  localparam int WINDOW_MODES = 3;
  localparam int WINDOW_STEPS = 18;
  localparam int WINDOW_BIAS = 16;
  localparam int WINDOW_LAST = 2;
  string window_mode_name[WINDOW_MODES] = '{
      "report held",
      "response held, load offered at once",
      "response held, load offered after the report"
  };

  // A load taken before the store finishes keeps the store from retiring until the intake is
  // empty, so with the load offered at once no entry falls 2 to 7 cycles ahead of the report.
  int window_first[WINDOW_MODES] = '{-8, -1, -8};
  string window_follower_name[3] = '{"nothing", "a store", "a load"};
  string window_kind_name[3] = '{"LOAD", "LOAD2D", "MODLOAD"};
  int unsigned window_count[WINDOW_MODES][3][3][2*WINDOW_BIAS];
  int window_gap_min[WINDOW_MODES][3];
  int window_gap_max[WINDOW_MODES][3];
  int unsigned window_failures = 0;

  task automatic run_window_round(int mode, int follower, int kind, int step, int round);
    longint unsigned store_addr = DMA_BASE + (192 << 20) + round * (256 << 10);
    longint unsigned younger_addr = store_addr + (64 << 10);
    logic [1:0] resp = (round % 2 == 0) ? 2'b10 : 2'b11;
    logic [7:0] want = (resp == 2'b10) ? `DBF_ST_AXI_SLVERR : `DBF_ST_AXI_DECERR;
    int load_buffer = 3;
    int load_rows = (kind == 0) ? (1 << LOG_N_MIN) / LANES : 2;
    int load_stride = (kind == 0) ? ROW_BYTES : 1024;
    int release_step = (mode == 0) ? 10 : 4;
    int row_beats = ROW_BYTES / 64;
    int index = round % 64;
    int mods = mod_seen.size();
    logic [255:0] load_instr;
    longint unsigned load_hi;
    logic [DATA_W-1:0] old_rows[$];
    beat_t record = '0;
    int store_slot;
    int younger_slot = -1;
    int load_slot = -1;
    bit burst_out = 1'b0;
    longint unsigned start;
    int offset;
    int gap;
    string label;

    case (kind)
      0: begin
        load_instr = make_instr(`DBF_OP_LOAD, LOG_N_MIN, load_buffer, store_addr, 0, 0, 0);
        load_hi = store_addr + 4 * (1 << LOG_N_MIN);
      end
      1: begin
        load_instr = make_instr(`DBF_OP_LOAD2D, 0, load_buffer, store_addr, 2, 1024, 0);
        load_hi = store_addr + 1024 + ROW_BYTES;
      end
      default: begin
        load_instr = make_instr(`DBF_OP_MODLOAD, 0, 0, store_addr, 0, 0, index);
        load_hi = store_addr + 64;
        record[31:0] = 32'd786433;
        record[63:32] = 32'd5;
        record[95:64] = 32'd7;
        write_beat(store_addr, record, '1);
      end
    endcase
    clear_errors();
    add_error(store_addr, store_addr + ROW_BYTES, resp);
    fill_rows(first_row(0), 1);
    fill_rows(first_row(1), 1);
    fill_rows(first_row(load_buffer), load_rows);
    for (int r = 0; r < load_rows; r++) old_rows.push_back(spm[first_row(load_buffer)+r]);

    // failed store and the instruction behind it
    if (mode == 0) done_percent = 0;
    else add_hold(store_addr, store_addr + ROW_BYTES);
    if (follower == 2) add_hold(younger_addr, younger_addr + ROW_BYTES);
    store_slot = issue(
        make_instr(
            `DBF_OP_STORE2D, 0, 0, store_addr, 1, 1024, 0
        ),
        store_addr,
        store_addr + ROW_BYTES
    );
    if (follower != 0)
      younger_slot = issue(
          make_instr(
              (follower == 1) ? `DBF_OP_STORE2D : `DBF_OP_LOAD2D, 0, follower, younger_addr, 1, 1024, 0
          ),
          younger_addr,
          younger_addr + ROW_BYTES
      );

    // Wait until the failed report sits at the done port (or the store's write burst sits at
    // the slave) and the younger instruction can finish at once, so that it reports right
    // behind the failed store.
    start = cycle;
    forever begin
      @(posedge clk);
      for (int m = 0; m < 2; m++)
      if (p_awvalid[m] && p_awready[m] && p_awaddr[m] >= store_addr
            && p_awaddr[m] < store_addr + ROW_BYTES)
        burst_out = 1'b1;
      if (cycle - start > 20000) $fatal(1, "failed store window round %0d never got ready", round);
      if (mode == 0 && !(done_valid && int'(done_slot) == store_slot)) continue;
      if (mode != 0 && !burst_out) continue;
      if (follower == 1 && last_b_cycle[younger_slot] == 0) continue;
      if (follower == 2 && first_ar_cycle[younger_slot] == 0) continue;
      break;
    end
    if (mode == 0 && follower == 2) begin
      clear_holds();
      while (reads_out[0] != 0 || reads_out[1] != 0) @(posedge clk);
    end
    repeat (40) @(posedge clk);

    // The slave fixes a burst's response when it takes the address, so the error range is
    // cleared here to let the load that enters after the report read the same bytes.
    clear_errors();
    issue_paused = (mode == 2);
    if (done_seen[store_slot] || (younger_slot >= 0 && done_seen[younger_slot]))
      $fatal(1, "failed store window round %0d reported before its release", round);

    // The sweep moves the load's entry against the release of the report or response. The
    // younger load's data goes out ahead by the beats of its row and two cycles, since it takes
    // that much longer than the store to finish.
    for (int j = 0; j < WINDOW_STEPS + row_beats + 8; j++) begin
      if (j == step + row_beats - 1) load_slot = issue(load_instr, store_addr, load_hi);
      if (j == release_step - 3) release_hold(younger_addr);
      if (j == release_step + row_beats - 1) begin
        if (mode == 0) done_percent = 100;
        else release_hold(store_addr);
      end
      @(posedge clk);
    end
    wait_done(store_slot);
    issue_paused = 1'b0;
    if (younger_slot >= 0) wait_done(younger_slot);
    wait_done(load_slot);

    offset = int'(preview_cycle[load_slot] - 1) - int'(done_cycle[store_slot]);
    label = $sformatf(
        "%s, %s behind, %s entering %0d cycles from the report (round %0d)",
        window_mode_name[mode],
        window_follower_name[follower],
        window_kind_name[kind],
        offset,
        round
    );
    if (offset < -WINDOW_BIAS || offset >= WINDOW_BIAS)
      $fatal(1, "%s: entry outside the sweep", label);
    window_count[mode][follower][kind][offset+WINDOW_BIAS]++;

    if (done_code[store_slot] != want) begin
      $error("%s: failed store finished with %h, expected %h", label, done_code[store_slot], want);
      window_failures++;
    end

    // entered no later than the report: the store's status, no read, nothing written
    if (offset <= 0) begin
      if (done_code[load_slot] != want || first_ar_cycle[load_slot] != 0) begin
        $error("%s: load finished with %h, first read at cycle %0d, expected %h and no read",
               label, done_code[load_slot], first_ar_cycle[load_slot], want);
        window_failures++;
      end
      if (kind == 2 && mod_seen.size() != mods) begin
        $error("%s: MODLOAD wrote a modulus", label);
        window_failures++;
      end
      if (kind != 2) begin
        for (int r = 0; r < load_rows; r++) begin
          if (spm[first_row(load_buffer)+r] !== old_rows[r]) begin
            $error("%s: load wrote row %0d of its buffer", label, r);
            window_failures++;
            break;
          end
        end
      end
    end else begin
      if (done_code[load_slot] != `DBF_ST_OK || first_ar_cycle[load_slot] == 0) begin
        $error("%s: load finished with %h, first read at cycle %0d, expected OK and a read", label,
               done_code[load_slot], first_ar_cycle[load_slot]);
        window_failures++;
      end
      if (kind == 2 && (mod_seen.size() != mods + 1 || mod_seen[mods].index != 6'(index)
                        || mod_seen[mods].q != record[31:0] || mod_seen[mods].root != record[63:32]
                        || mod_seen[mods].root_inv != record[95:64])) begin
        $error("%s: modulus entry not passed on as read", label);
        window_failures++;
      end
      if (kind != 2) check_rows(label, first_row(load_buffer), store_addr, load_rows, load_stride);
    end

    // the younger instruction reports right behind the store with its own status
    if (younger_slot >= 0) begin
      gap = int'(done_cycle[younger_slot]) - int'(done_cycle[store_slot]);
      if (gap < window_gap_min[mode][follower]) window_gap_min[mode][follower] = gap;
      if (gap > window_gap_max[mode][follower]) window_gap_max[mode][follower] = gap;
      if (mode != 1 && (gap < 1 || gap > 4))
        $fatal(1, "%s: younger instruction reported %0d cycles after the failed store", label, gap);
      if (done_code[younger_slot] != `DBF_ST_OK) begin
        $error("%s: younger instruction finished with %h", label, done_code[younger_slot]);
        window_failures++;
      end
      check_rows({label, ", younger instruction"}, first_row(follower), younger_addr, 1, 1024);
    end
    checks++;
  endtask

  task automatic run_failed_store_window();
    int round = 0;
    int unsigned early;
    int unsigned late;
    ready_percent = 100;
    valid_percent = 100;
    spm_ready_percent = 100;
    issue_percent = 100;
    done_percent = 100;
    read_latency = 20;
    write_latency = 0;
    window_gap_min = '{default: 1000};
    window_gap_max = '{default: -1000};

    for (int mode = 0; mode < WINDOW_MODES; mode++)
      for (int follower = 0; follower < 3; follower++)
        for (int kind = 0; kind < 3; kind++)
          for (int step = 0; step < WINDOW_STEPS; step++) begin
            run_window_round(mode, follower, kind, step, round);
            round++;
          end

    // rounds on each side of the report, and every entry offset of the sweep seen
    for (int mode = 0; mode < WINDOW_MODES; mode++) begin
      for (int follower = 0; follower < 3; follower++) begin
        if (follower > 0)
          $display(
              "failed store window, %s, %s behind: reported %0d to %0d cycles after the store",
              window_mode_name[mode],
              window_follower_name[follower],
              window_gap_min[mode][follower],
              window_gap_max[mode][follower]
          );
        for (int kind = 0; kind < 3; kind++) begin
          string offsets = "";
          early = 0;
          late  = 0;
          for (int k = 0; k < 2 * WINDOW_BIAS; k++) begin
            if (window_count[mode][follower][kind][k] == 0) continue;
            offsets = {offsets, $sformatf(" %0d", k - WINDOW_BIAS)};
            if (k <= WINDOW_BIAS) early += window_count[mode][follower][kind][k];
            else late += window_count[mode][follower][kind][k];
          end
          $display(
              "failed store window, %s, %s behind, %s: %0d rounds entered no later than the report, %0d after, entry offsets%s",
              window_mode_name[mode], window_follower_name[follower], window_kind_name[kind],
              early, late, offsets);
          if (early == 0 || late == 0) $fatal(1, "the sweep did not cross the report");
          for (int k = window_first[mode]; k <= WINDOW_LAST; k++)
          if (window_count[mode][follower][kind][k+WINDOW_BIAS] == 0)
            $fatal(1, "no %s entered %0d cycles from the report", window_kind_name[kind], k);
        end
      end
    end
    if (window_failures != 0) $fatal(1, "%0d failed store window checks failed", window_failures);

    ready_percent = 70;
    valid_percent = 80;
    spm_ready_percent = 70;
    issue_percent = 80;
    done_percent = 80;
    read_latency = 200;
    write_latency = 200;
  endtask

  // a full-size load at a short read latency, with whole bursts and then with every beat of
  // a burst placed between beats of other bursts
  task automatic run_interleave_rate();
    longint unsigned addr = DMA_BASE + (32 << 20);
    int bytes = 4 * (1 << LOG_N_MAX);
    longint unsigned start;
    longint unsigned interleaved;
    longint unsigned whole;
    int slot;
    ready_percent = 100;
    valid_percent = 100;
    spm_ready_percent = 100;
    issue_percent = 100;
    read_latency = 40;

    interleave = 1'b0;
    start = cycle;
    slot = issue(make_instr(`DBF_OP_LOAD, LOG_N_MAX, 0, addr, 0, 0, 0), addr, addr + bytes);
    wait_done(slot);
    whole = cycle - start;
    check_rows("load of whole bursts", 0, addr, (1 << LOG_N_MAX) / LANES, ROW_BYTES);
    fill_rows(0, (1 << LOG_N_MAX) / LANES);

    interleave = 1'b1;
    interleave_strict = 1'b1;
    clear_read_statistics();
    start = cycle;
    slot = issue(make_instr(`DBF_OP_LOAD, LOG_N_MAX, 0, addr, 0, 0, 0), addr, addr + bytes);
    wait_done(slot);
    interleaved = cycle - start;
    interleave_strict = 1'b0;
    check_rows("load of interleaved beats", 0, addr, (1 << LOG_N_MAX) / LANES, ROW_BYTES);
    for (int m = 0; m < 2; m++) begin
      $display("master %0d: %0d beats, %0d of them after a beat of another open burst", m,
               read_beats[m], read_switches[m]);
      if (10 * read_switches[m] < 9 * read_beats[m])
        $fatal(1, "master %0d interleaved only %0d of %0d beats", m, read_switches[m],
               read_beats[m]);
    end

    $display(
        "FIGURE mem LOAD of 2^%0d words at read latency 40, bursts returned whole (cycles): measured %0d",
        LOG_N_MAX, whole);
    $display(
        "FIGURE mem LOAD of 2^%0d words at read latency 40, each beat between beats of other bursts (cycles): measured %0d, target %0d",
        LOG_N_MAX, interleaved, (105 * whole) / 100);
    if (100 * interleaved > 105 * whole)
      $fatal(
          1, "interleaved load took %0d cycles against %0d with whole bursts", interleaved, whole
      );
    checks++;
    read_latency = 200;
    ready_percent = 70;
    valid_percent = 80;
    spm_ready_percent = 70;
    issue_percent = 80;
  endtask

  // drain with slots held and bursts in flight, then a reset as at the end of quiescence
  task automatic wait_idle(string what);
    longint unsigned start = cycle;
    while (slot_order.size() != 0 || enter_q.size() != 0 || issue_q.size() != 0 || issue_valid
           || shim_idle != 2'b11 || slave_pending[0] != 0 || slave_pending[1] != 0) begin
      @(posedge clk);
      if (cycle - start > 100000) $fatal(1, "%s never drained", what);
    end
  endtask

  task automatic start_traffic(ref int slot[4], ref int row[4], ref longint unsigned base[4],
                               ref int rows[4], input longint unsigned addr);
    int logn = LOG_N_MAX;
    int next_row = 0;
    for (int k = 0; k < 4; k++) begin
      rows[k] = (1 << logn) / LANES;
      // at the reduced size a 2-d load gives enough bursts to fill both masters
      if (k == 0 && LANES < 256) rows[k] = BANK_DEPTH / 4;
      row[k]  = next_row;
      base[k] = addr + k * (1 << 20);
      next_row += rows[k];
    end
    fill_rows(row[3], rows[3]);
    if (LANES < 256)
      slot[0] = issue(
          make_instr(
              `DBF_OP_LOAD2D, 0, 0, base[0], rows[0], 1024, 0
          ),
          base[0],
          base[0] + 1024 * rows[0]
      );
    else
      slot[0] = issue(
          make_instr(`DBF_OP_LOAD, logn, 0, base[0], 0, 0, 0), base[0], base[0] + 4 * (1 << logn)
      );
    for (int k = 1; k < 3; k++)
      slot[k] = issue(
          make_instr(
              `DBF_OP_LOAD, logn, row[k] / ROWS_PER_BUFFER, base[k], 0, 0, 0
          ),
          base[k],
          base[k] + 4 * (1 << logn)
      );
    slot[3] = issue(
        make_instr(
            `DBF_OP_STORE, logn, row[3] / ROWS_PER_BUFFER, base[3], 0, 0, 0
        ),
        base[3],
        base[3] + 4 * (1 << logn)
    );
  endtask

  task automatic wait_reads_open();
    longint unsigned start = cycle;
    clear_read_statistics();
    while (reads_out[0] < 8 || reads_out[1] < 8
           || (LANES >= 256 ? read_open_max[0] < 2 || read_open_max[1] < 2
                            : read_open_max[0] + read_open_max[1] == 0)) begin
      @(posedge clk);
      if (cycle - start > 20000) $fatal(1, "loads never had bursts open on both masters");
    end
  endtask

  task automatic run_drain(bit reset_now);
    longint unsigned addr = DMA_BASE + (96 << 20) + (reset_now ? (8 << 20) : 0);
    int slot[4];
    int row[4];
    longint unsigned base[4];
    int rows[4];
    logic [DATA_W-1:0] frozen[$];
    logic [31:0] old_words[$];
    int after;

    ring_traffic = 1'b1;
    spm_ready_percent = 40;
    start_traffic(slot, row, base, rows, addr);
    for (int w = 0; w < LANES * rows[3]; w++) old_words.push_back(read_word(base[3] + 4 * w));
    wait_reads_open();
    ring_traffic = 1'b0;

    if (!reset_now) begin
      // no new work, every transfer finishes, then the domain is reset
      wait_idle("drain");
      spm_ready_percent = 70;
      for (int k = 0; k < 4; k++) begin
        if (done_code[slot[k]] != `DBF_ST_OK) $fatal(1, "drained transfer %0d failed", k);
        check_rows(k == 3 ? "drained store" : "drained load", row[k], base[k], rows[k],
                   k == 0 && LANES < 256 ? 1024 : ROW_BYTES);
      end
    end
    @(negedge clk);
    crst = 1'b1;
    spm_ready_percent = 70;
    repeat (16) @(posedge clk);
    for (int k = 0; k < 3; k++) for (int r = 0; r < rows[k]; r++) frozen.push_back(spm[row[k]+r]);

    // access in the first cycle after the reset
    @(negedge clk);
    crst = 1'b0;
    after = issue(
        make_instr(
            `DBF_OP_LOAD, LOG_N_MIN, BUFFERS - 1, addr + (8 << 20), 0, 0, 0
        ),
        addr + (8 << 20),
        addr + (8 << 20) + 4 * (1 << LOG_N_MIN)
    );
    wait_done(after);
    if (done_code[after] != `DBF_ST_OK) $fatal(1, "load after the reset failed");
    check_rows("load after the reset", first_row(BUFFERS - 1), addr + (8 << 20),
               (1 << LOG_N_MIN) / LANES, ROW_BYTES);
    wait_quiet();
    begin
      int index = 0;
      for (int k = 0; k < 3; k++)
      for (int r = 0; r < rows[k]; r++) begin
        if (spm[row[k]+r] !== frozen[index]) $fatal(1, "stale read data written after reset");
        index++;
      end
    end
    if (reset_now) begin
      for (int w = 0; w < LANES * rows[3]; w++) begin
        logic [31:0] now_word = read_word(base[3] + 4 * w);
        if (now_word != old_words[w] && now_word != spm[row[3]+w/LANES][32*(w%LANES)+:32])
          $fatal(1, "interrupted store left a foreign word at %h", base[3] + 4 * w);
      end
    end
    checks++;
    run_linear(1'b0, 1);
    run_linear(1'b1, 1);
  endtask

  task automatic run_suite();
    ring_traffic = 1'b1;
    run_linear(1'b0, 4);
    run_linear(1'b1, 4);
    for (int rows = 1; rows <= 6; rows++) begin
      run_two_d(1'b0, rows, 1024 * (1 + tb_rand(4)));
      run_two_d(1'b1, rows, 1024 * (1 + tb_rand(4)));
    end
    run_two_d(1'b0, BANK_DEPTH / 4, 2048);
    run_two_d(1'b1, BANK_DEPTH / 4, 3072);
    repeat (3) run_order();
    run_errors();
    ring_traffic = 1'b0;

    run_modload(32'd65537, 32'd3, 32'd21846, 0, 1'b0, `DBF_ST_OK);
    run_modload(32'h7fff_ffff - 32'd18, 32'd12345, 32'd999, 0, 1'b0, `DBF_ST_OK);
    run_modload(32'd65537, 32'd3, 32'd21846, 3 + tb_rand(13), 1'b0, `DBF_ST_ILLEGAL_FIELD);
    run_modload(32'd65538, 32'd3, 32'd5, 0, 1'b0, `DBF_ST_ILLEGAL_FIELD);
    run_modload(32'd40961, 32'd3, 32'd5, 0, 1'b0, `DBF_ST_ILLEGAL_FIELD);
    run_modload(32'h8000_0001, 32'd3, 32'd5, 0, 1'b0, `DBF_ST_ILLEGAL_FIELD);
    run_modload(32'd786433, 32'd786433, 32'd5, 0, 1'b0, `DBF_ST_ILLEGAL_FIELD);
    run_modload(32'd786433, 32'd5, 32'd786434, 0, 1'b0, `DBF_ST_ILLEGAL_FIELD);
    run_modload(32'd786433, 32'd5, 32'd7, 0, 1'b1, `DBF_ST_AXI_SLVERR);

    run_reset(1'b0, 20 + tb_rand(40));
    run_reset(1'b0, 60 + tb_rand(40));
    run_reset(1'b0, 150 + tb_rand(100));
    run_reset(1'b1, 40 + tb_rand(100));

    ring_traffic = 1'b1;
    run_linear(1'b1, 2);
    ring_traffic = 1'b0;

    // slow row reads, so that a waiting row read of one write engine meets the other's turn
    spm_ready_percent = 30;
    run_linear(1'b1, 2);
    spm_ready_percent = 70;
    wait_quiet();
    run_figures();
    wait_quiet();

    if (fetch_checks == 0 || cpl_checks == 0) $fatal(1, "no ring traffic was checked");
    checks += 2;
  endtask

  initial begin
    string name = "suite";
    void'($value$plusargs("test=%s", name));
    repeat (20) @(posedge clk);
    @(negedge clk);
    rst  = 1'b0;
    crst = 1'b0;

    // first cycle after the cluster reset
    run_linear(1'b0, 1);
    case (name)
      "suite": run_suite();
      "interleave": begin
        run_interleave();
        if (LANES >= 256) run_interleave_figure();
      end
      "rate": begin
        if (LANES < 256) $fatal(1, "a row is one beat at %0d lanes, so beats cannot interleave within it", LANES);
        run_interleave_rate();
      end
      "order": begin
        run_store_overtaken();
        run_failed_store(2'b10);
        run_failed_store(2'b11);
        run_failed_store_report();
        repeat (2) run_order();
      end
      "drain": begin
        run_drain(1'b0);
        run_drain(1'b1);
      end
      "ring":  run_ring_beside();
      "failed_store_queued": run_failed_store_queued();
      "failed_store_window": run_failed_store_window();
      default: $fatal(1, "unknown test %s", name);
    endcase
    wait_quiet();
    $display(
        "mem unit test: %0d checks passed, %0d fetch beats, %0d completion records, %0d cycles",
        checks, fetch_checks, cpl_checks, cycle);
    if (checks == 0) $fatal(1, "no checks ran");
    $finish;
  end

  initial begin
    #8000000;
    $fatal(1, "test timed out");
  end

endmodule
