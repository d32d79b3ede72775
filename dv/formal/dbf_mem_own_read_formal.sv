`include "dbf_mem_own_ids.svh"

module dbf_mem_own_read_formal #(
    parameter int LANES = 256,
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
    input logic                          arready,
    input logic                          rvalid,
    input logic [     `DBF_AXI_ID_W-1:0] rid,
    input logic [   `DBF_AXI_DATA_W-1:0] rdata,
    input logic [                   1:0] rresp,
    input logic                          rlast,
    input logic                          wr_ready
);

  localparam int IDS = `DBF_AXI_MAX_READS;
  localparam int SLOT_W = $clog2(IDS);
  localparam int ROW_W = $clog2(BANK_DEPTH);
  localparam int DATA_W = `DBF_WORD_W * LANES;
  localparam int BEATS_PER_ROW = DATA_W / `DBF_AXI_DATA_W;
  localparam bit BUFFERED = BEATS_PER_ROW == `DBF_AXI_BURST_BEATS;
  // two descriptors queued and one being loaded into the ar register
  localparam int PENDING = 3;
  // two beats in the r slice, then stage a, the open segment and the output row
  localparam int BEATS_HELD = 5;
  // cycles a finished burst, or a taken beat, waits before its row is offered
  localparam int OFFER_LIMIT = BUFFERED ? 4 : 3;
  localparam int LOAD_LIMIT = 1;

  if (!BUFFERED && BEATS_PER_ROW != 1) begin : g_size_check
    $error("the read harness takes a row of one beat or of one burst");
  end

  logic                      desc_ready;
  logic                      arvalid;
  logic [ `DBF_AXI_ID_W-1:0] arid;
  logic [   `DBF_ADDR_W-1:0] araddr;
  logic [`DBF_AXI_LEN_W-1:0] arlen;
  logic                      rready;
  logic                      wr_valid;
  logic [         ROW_W-1:0] wr_row;
  logic [ BEATS_PER_ROW-1:0] wr_mask;
  logic [        DATA_W-1:0] wr_data;
  logic                      burst_done;
  logic [       INSTR_W-1:0] burst_instr;
  logic                      error;
  logic [       INSTR_W-1:0] error_instr;
  logic [               1:0] error_resp;

  dbf_mem_rd #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH),
      .INSTR_W   (INSTR_W)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .s_desc_valid (desc_valid),
      .s_desc_ready (desc_ready),
      .s_desc_addr  (desc_addr),
      .s_desc_len   (desc_len),
      .s_desc_row   (desc_row),
      .s_desc_instr (desc_instr),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .m_wr_valid   (wr_valid),
      .m_wr_ready   (wr_ready),
      .m_wr_row     (wr_row),
      .m_wr_mask    (wr_mask),
      .m_wr_data    (wr_data),
      .m_burst_done (burst_done),
      .m_burst_instr(burst_instr),
      .m_error      (error),
      .m_error_instr(error_instr),
      .m_error_resp (error_resp)
  );

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (rst);

  wire               desc_take = desc_valid && desc_ready;
  wire               ar_fire = arvalid && arready;
  wire               r_fire = rvalid && rready;
  wire               grant = wr_valid && wr_ready;
  wire  [SLOT_W-1:0] ar_slot = arid[SLOT_W-1:0];
  wire  [SLOT_W-1:0] r_slot = rid[SLOT_W-1:0];

  // first cycle of each ar
  logic              ar_waiting;
  logic              wr_waiting;
  logic              rst_past;
  always_ff @(posedge clk) begin
    rst_past   <= rst;
    ar_waiting <= !rst && arvalid && !arready;
    wr_waiting <= !rst && wr_valid && !wr_ready;
  end
  wire                   ar_new = arvalid && !ar_waiting;

  // descriptors not yet sent, oldest first
  logic [           3:0] pend_len                        [   PENDING];
  logic [     ROW_W-1:0] pend_row                        [   PENDING];
  logic [   INSTR_W-1:0] pend_instr                      [   PENDING];
  logic [           1:0] pend_count;

  // per ID
  logic [       IDS-1:0] held;
  logic [           4:0] beats_left                      [       IDS];
  logic [           3:0] id_len                          [       IDS];
  logic [     ROW_W-1:0] id_row                          [       IDS];
  logic [   INSTR_W-1:0] id_instr                        [       IDS];

  // finished bursts in arrival order, with a burst buffer
  logic [    SLOT_W-1:0] finish_id                       [       IDS];
  logic [      SLOT_W:0] finish_count;

  // beats not yet written, without a burst buffer
  logic [   INSTR_W-1:0] beat_instr                      [BEATS_HELD];
  logic [BEATS_HELD-1:0] beat_last;
  logic [           2:0] beat_count;

  // reports due in the next cycle
  logic                  done_due;
  logic [   INSTR_W-1:0] done_due_instr;
  logic                  error_due;
  logic [   INSTR_W-1:0] error_due_instr;
  logic [           1:0] error_due_resp;

  // slave returns only beats it owes, rlast on the last
  always_comb begin
    if (rvalid) begin
      assume ((rid >> SLOT_W) == '0);
      assume (beats_left[r_slot] != 5'd0);
      assume (rlast == (beats_left[r_slot] == 5'd1));
    end
  end

  wire [SLOT_W-1:0] finish_head = finish_id[0];
  wire row_waits = BUFFERED ? finish_count != '0 : beat_count != '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      pend_count <= '0;
      held <= '0;
      finish_count <= '0;
      beat_count <= '0;
      done_due <= 1'b0;
      error_due <= 1'b0;
      for (int i = 0; i < IDS; i++) beats_left[i] <= '0;
    end else begin
      for (int e = 0; e < PENDING; e++) begin
        if (ar_new && e + 1 < PENDING) begin
          pend_len[e]   <= pend_len[e+1];
          pend_row[e]   <= pend_row[e+1];
          pend_instr[e] <= pend_instr[e+1];
        end
        if (desc_take && e == int'(pend_count) - int'(ar_new)) begin
          pend_len[e]   <= desc_len;
          pend_row[e]   <= desc_row;
          pend_instr[e] <= desc_instr;
        end
      end
      pend_count <= pend_count + 2'(desc_take) - 2'(ar_new);

      if (r_fire) beats_left[r_slot] <= beats_left[r_slot] - 5'd1;
      if (ar_fire) beats_left[ar_slot] <= {1'b0, arlen[3:0]} + 5'd1;

      done_due <= 1'b0;
      if (BUFFERED) begin
        for (int e = 0; e < IDS; e++) begin
          if (grant && e + 1 < IDS) finish_id[e] <= finish_id[e+1];
          if (r_fire && rlast && e == int'(finish_count) - int'(grant)) finish_id[e] <= r_slot;
        end
        finish_count <= finish_count + (SLOT_W + 1)'(r_fire && rlast) - (SLOT_W + 1)'(grant);
        if (grant) begin
          held[finish_head] <= 1'b0;
          done_due <= 1'b1;
          done_due_instr <= id_instr[finish_head];
        end
      end else begin
        for (int e = 0; e < BEATS_HELD; e++) begin
          if (grant && e + 1 < BEATS_HELD) begin
            beat_instr[e] <= beat_instr[e+1];
            beat_last[e]  <= beat_last[e+1];
          end
          if (r_fire && e == int'(beat_count) - int'(grant)) begin
            beat_instr[e] <= id_instr[r_slot];
            beat_last[e]  <= rlast;
          end
        end
        beat_count <= beat_count + 3'(r_fire) - 3'(grant);
        if (r_fire && rlast) held[r_slot] <= 1'b0;
        if (grant) begin
          done_due <= beat_last[0];
          done_due_instr <= beat_instr[0];
        end
      end

      if (ar_new) begin
        held[ar_slot] <= 1'b1;
        id_len[ar_slot] <= pend_len[0];
        id_row[ar_slot] <= pend_row[0];
        id_instr[ar_slot] <= pend_instr[0];
      end

      error_due <= r_fire && rresp[1];
      if (r_fire) begin
        error_due_instr <= id_instr[r_slot];
        error_due_resp  <= rresp;
      end
    end
  end

  // wait counters
  logic [2:0] offer_wait;
  logic [2:0] load_wait;
  wire id_free = |(~held) && (BUFFERED || beat_count == '0);

  always_ff @(posedge clk) begin
    if (rst || !row_waits || wr_valid) offer_wait <= '0;
    else if (offer_wait != 3'd7) offer_wait <= offer_wait + 3'd1;
    if (rst || pend_count == '0 || !id_free || ar_new || (arvalid && !arready)) load_wait <= '0;
    else if (load_wait != 3'd7) load_wait <= load_wait + 3'd1;
  end

  always_comb begin
    if (!rst && started) begin
      // slot and ID of one burst at a time
      if (ar_new) begin
        assert (pend_count != '0);
        assert ((arid >> SLOT_W) == '0);
        assert (!held[ar_slot]);
        assert (arlen == {4'd0, pend_len[0]});
      end
      assert (pend_count == 2'(dut.desc_count) + 2'(ar_new));
      if (desc_take) assert (int'(pend_count) - int'(ar_new) < PENDING);
      if (r_fire) assert (BUFFERED || int'(beat_count) - int'(grant) < BEATS_HELD);

      // pool against the slots held
      if (BUFFERED)
        for (int i = 0; i < IDS; i++)
        assert (dut.id_free_reg[i] == !(held[i] || (ar_new && ar_slot == SLOT_W'(i))));

      // rows of finished bursts
      if (wr_valid) assert (row_waits);
      if (wr_waiting) assert (wr_valid);
      if (grant && BUFFERED) begin
        assert (wr_row == id_row[finish_head]);
        assert (wr_mask == BEATS_PER_ROW'({BEATS_PER_ROW{1'b1}} >> (4'd15 - id_len[finish_head])));
      end

      // one report per burst
      assert (burst_done == done_due);
      if (done_due) assert (burst_instr == done_due_instr);
      assert (error == error_due);
      if (error_due) assert (error_instr == error_due_instr && error_resp == error_due_resp);

      // bounded waits
      assert (offer_wait <= 3'(OFFER_LIMIT));
      assert (load_wait <= 3'(LOAD_LIMIT));
      if (BUFFERED && !rst_past) assert (rready);
    end
  end

endmodule
