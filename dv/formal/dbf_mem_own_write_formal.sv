`include "dbf_mem_own_ids.svh"

module dbf_mem_own_write_formal #(
    parameter int LANES = 16,
    parameter int BANK_DEPTH = 16,
    parameter int INSTR_W = 1
) (
    input logic                          clk,
    input logic                          rst,
    input logic                          desc_valid,
    input logic [       `DBF_ADDR_W-1:0] desc_addr,
    input logic [                   3:0] desc_len,
    input logic [$clog2(BANK_DEPTH)-1:0] desc_row,
    input logic [           INSTR_W-1:0] desc_instr,
    input logic                          awready,
    input logic                          wready,
    input logic                          bvalid,
    input logic [     `DBF_AXI_ID_W-1:0] bid,
    input logic [                   1:0] bresp,
    input logic                          rd_ready,
    input logic [ `DBF_WORD_W*LANES-1:0] rd_rsp_data
);

  localparam int IDS = `DBF_AXI_MAX_WRITES;
  localparam int SLOT_W = $clog2(IDS);
  localparam int ROW_W = $clog2(BANK_DEPTH);
  localparam int DATA_W = `DBF_WORD_W * LANES;
  localparam int LATENCY = `DBF_SPM_RD_LATENCY;
  // four descriptors queued and one being loaded into the aw register
  localparam int PENDING = 5;
  localparam int LOAD_LIMIT = 1;

  logic                       desc_ready;
  logic                       awvalid;
  logic [  `DBF_AXI_ID_W-1:0] awid;
  logic [    `DBF_ADDR_W-1:0] awaddr;
  logic [ `DBF_AXI_LEN_W-1:0] awlen;
  logic                       wvalid;
  logic [`DBF_AXI_DATA_W-1:0] wdata;
  logic [`DBF_AXI_STRB_W-1:0] wstrb;
  logic                       wlast;
  logic                       bready;
  logic                       rd_valid;
  logic [          ROW_W-1:0] rd_row;
  logic                       rd_rsp_valid;
  logic                       burst_done;
  logic [        INSTR_W-1:0] burst_instr;
  logic                       error;
  logic [        INSTR_W-1:0] error_instr;
  logic [                1:0] error_resp;

  dbf_mem_wr #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH),
      .INSTR_W   (INSTR_W)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .s_desc_valid  (desc_valid),
      .s_desc_ready  (desc_ready),
      .s_desc_addr   (desc_addr),
      .s_desc_len    (desc_len),
      .s_desc_row    (desc_row),
      .s_desc_instr  (desc_instr),
      .m_axi_awvalid (awvalid),
      .m_axi_awready (awready),
      .m_axi_awid    (awid),
      .m_axi_awaddr  (awaddr),
      .m_axi_awlen   (awlen),
      .m_axi_wvalid  (wvalid),
      .m_axi_wready  (wready),
      .m_axi_wdata   (wdata),
      .m_axi_wstrb   (wstrb),
      .m_axi_wlast   (wlast),
      .s_axi_bvalid  (bvalid),
      .s_axi_bready  (bready),
      .s_axi_bid     (bid),
      .s_axi_bresp   (bresp),
      .m_rd_valid    (rd_valid),
      .m_rd_ready    (rd_ready),
      .m_rd_row      (rd_row),
      .s_rd_rsp_valid(rd_rsp_valid),
      .s_rd_rsp_data (rd_rsp_data),
      .m_burst_done  (burst_done),
      .m_burst_instr (burst_instr),
      .m_error       (error),
      .m_error_instr (error_instr),
      .m_error_resp  (error_resp)
  );

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (rst);

  // scratchpad read data
  logic [LATENCY-1:0] rsp_pipe;
  always_ff @(posedge clk) begin
    if (rst) rsp_pipe <= '0;
    else rsp_pipe <= {rsp_pipe[LATENCY-2:0], rd_valid && rd_ready};
  end
  assign rd_rsp_valid = rsp_pipe[LATENCY-1];

  wire               desc_take = desc_valid && desc_ready;
  wire               aw_fire = awvalid && awready;
  wire               b_fire = bvalid && bready;
  wire  [SLOT_W-1:0] aw_slot = awid[SLOT_W-1:0];
  wire  [SLOT_W-1:0] b_slot = bid[SLOT_W-1:0];

  // first cycle of each aw
  logic              aw_waiting;
  always_ff @(posedge clk) aw_waiting <= !rst && awvalid && !awready;
  wire                aw_new = awvalid && !aw_waiting;

  // descriptors not yet sent, oldest first
  logic [        3:0] pend_len                        [PENDING];
  logic [INSTR_W-1:0] pend_instr                      [PENDING];
  logic [        2:0] pend_count;

  // per ID
  logic [    IDS-1:0] held;
  logic [    IDS-1:0] accepted;
  logic [INSTR_W-1:0] id_instr                        [    IDS];

  // reports due in the next cycle
  logic               done_due;
  logic [INSTR_W-1:0] done_due_instr;
  logic               error_due;
  logic [        1:0] error_due_resp;

  // Responses may come before the burst's W data. The engine frees an ID on its response
  // alone, so the rules must hold without that ordering too.
  always_comb begin
    if (bvalid) begin
      assume ((bid >> SLOT_W) == '0);
      assume (accepted[b_slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      pend_count <= '0;
      held <= '0;
      accepted <= '0;
      done_due <= 1'b0;
      error_due <= 1'b0;
    end else begin
      for (int e = 0; e < PENDING; e++) begin
        if (aw_new && e + 1 < PENDING) begin
          pend_len[e]   <= pend_len[e+1];
          pend_instr[e] <= pend_instr[e+1];
        end
        if (desc_take && e == int'(pend_count) - int'(aw_new)) begin
          pend_len[e]   <= desc_len;
          pend_instr[e] <= desc_instr;
        end
      end
      pend_count <= pend_count + 3'(desc_take) - 3'(aw_new);

      if (b_fire) begin
        held[b_slot] <= 1'b0;
        accepted[b_slot] <= 1'b0;
      end
      if (aw_fire) accepted[aw_slot] <= 1'b1;
      if (aw_new) begin
        held[aw_slot] <= 1'b1;
        id_instr[aw_slot] <= pend_instr[0];
      end

      done_due  <= b_fire;
      error_due <= b_fire && bresp[1];
      if (b_fire) begin
        done_due_instr <= id_instr[b_slot];
        error_due_resp <= bresp;
      end
    end
  end

  // wait counter
  logic [2:0] load_wait;
  always_ff @(posedge clk) begin
    if (rst || pend_count == '0 || &held || aw_new || (awvalid && !awready)) load_wait <= '0;
    else if (load_wait != 3'd7) load_wait <= load_wait + 3'd1;
  end

  always_comb begin
    if (!rst && started) begin
      // ID of one burst at a time
      if (aw_new) begin
        assert (pend_count != '0);
        assert ((awid >> SLOT_W) == '0);
        assert (!held[aw_slot]);
        assert (awlen == {4'd0, pend_len[0]});
      end
      assert (pend_count == dut.aw_q_count + 3'(aw_new));
      if (desc_take) assert (int'(pend_count) - int'(aw_new) < PENDING);

      // pool against the IDs held
      for (int i = 0; i < IDS; i++)
      assert (dut.id_free_reg[i] == !(held[i] || (aw_new && aw_slot == SLOT_W'(i))));

      // one report per burst
      assert (burst_done == done_due);
      if (done_due) assert (burst_instr == done_due_instr);
      assert (error == error_due);
      if (error_due) assert (error_instr == done_due_instr && error_resp == error_due_resp);

      // bounded wait
      assert (load_wait <= 3'(LOAD_LIMIT));
    end
  end

endmodule
