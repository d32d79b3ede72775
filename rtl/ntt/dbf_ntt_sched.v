`include "dbf_defs.vh"

module dbf_ntt_sched #(
    parameter LANES = 256,
    parameter BANK_DEPTH = 32768,
    parameter NUM_MODULI = 64,
    parameter QUEUE_DEPTH = 8,
    parameter REC_SLOTS = 9,
    parameter LOG_L = $clog2(LANES),
    parameter ROW_W = $clog2(BANK_DEPTH),
    parameter MOD_W = $clog2(NUM_MODULI),
    parameter FRAME_ROWS = 3 * LANES,
    parameter FRAME_W = $clog2(FRAME_ROWS),
    parameter QUEUE_W = $clog2(QUEUE_DEPTH),
    parameter SLOT_W = 4
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     advance,
    input  wire                     tables_busy,
    input  wire                     s_issue_valid,
    output wire                     s_issue_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `DBF_INSTR_W-1:0] s_issue_instr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `DBF_SLOT_W-1:0] s_issue_slot,
    input  wire                     s_issue_chain_in,
    input  wire                     s_issue_chain_out,
    output wire                     m_done_valid,
    input  wire                     m_done_ready,
    output wire [  `DBF_SLOT_W-1:0] m_done_slot,
    output wire [`DBF_STATUS_W-1:0] m_done_status,
    output wire                     m_rd_req_valid,
    input  wire                     m_rd_req_ready,
    output wire [        ROW_W-1:0] m_rd_req_row,
    input  wire                     s_rd_rsp_valid,
    input  wire                     chain_valid,
    output wire                     chain_pop,
    output wire [        MOD_W-1:0] lookup_index,
    input  wire [  `DBF_WORD_W-1:0] lookup_q,
    input  wire [  `DBF_WORD_W-1:0] lookup_q_inv_neg,
    input  wire [  `DBF_WORD_W-1:0] lookup_one,
    input  wire                     written_valid,
    input  wire [      QUEUE_W-1:0] written_index,
    input  wire                     finished_valid,
    input  wire [      QUEUE_W-1:0] finished_index,
    output wire                     beat_valid,
    output wire [      QUEUE_W-1:0] beat_queue,
    output wire                     beat_pass2,
    output wire                     beat_inverse,
    output wire [              1:0] beat_size,
    output wire [        LOG_L-1:0] beat_index,
    output wire                     beat_last,
    output wire [        LOG_L-1:0] beat_active,
    output wire [       SLOT_W-1:0] beat_slot,
    output wire                     beat_seed,
    output wire [        MOD_W-1:0] beat_mod,
    output wire                     beat_lpoint,
    output wire [      FRAME_W-1:0] beat_frame,
    output wire                     beat_chain,
    output wire [        ROW_W-1:0] beat_row,
    output wire [  `DBF_WORD_W-1:0] beat_q,
    output wire [  `DBF_WORD_W-1:0] beat_q_inv_neg,
    output wire [  `DBF_WORD_W-1:0] beat_one
);

  localparam WORD_W = `DBF_WORD_W;
  localparam PTR_W = QUEUE_W + 1;
  localparam LOG_N_MIN = 2 * LOG_L - 3;
  localparam ROW_SHIFT = LOG_L - 3;
  localparam COUNT_W = FRAME_W + 1;
  localparam integer FRAME_LIMIT_VALUE = FRAME_ROWS;
  localparam [COUNT_W:0] FRAME_LIMIT = FRAME_LIMIT_VALUE[COUNT_W:0];
  localparam integer SLOT_LAST_VALUE = REC_SLOTS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_VALUE[SLOT_W-1:0];
  localparam integer SEED_BEATS_VALUE = REC_SLOTS;
  localparam [LOG_L:0] SEED_BEATS = SEED_BEATS_VALUE[LOG_L:0];
  localparam integer SIZE_BASE_VALUE = LOG_N_MIN;
  localparam [1:0] SIZE_BASE = SIZE_BASE_VALUE[1:0];

  // instruction queue
  reg  [     `DBF_SLOT_W-1:0] entry_slot_reg                                [0:QUEUE_DEPTH-1];
  reg                         entry_inverse_reg                             [0:QUEUE_DEPTH-1];
  reg  [                 1:0] entry_size_reg                                [0:QUEUE_DEPTH-1];
  reg  [           MOD_W-1:0] entry_mod_reg                                 [0:QUEUE_DEPTH-1];
  reg  [           ROW_W-1:0] entry_src_reg                                 [0:QUEUE_DEPTH-1];
  reg  [           ROW_W-1:0] entry_dst_reg                                 [0:QUEUE_DEPTH-1];
  reg                         entry_chain_in_reg                            [0:QUEUE_DEPTH-1];
  reg                         entry_chain_out_reg                           [0:QUEUE_DEPTH-1];
  reg  [         FRAME_W-1:0] entry_frame_reg                               [0:QUEUE_DEPTH-1];
  reg  [     QUEUE_DEPTH-1:0] written_reg;
  reg  [     QUEUE_DEPTH-1:0] finished_reg;

  reg  [           PTR_W-1:0] tail_reg;
  reg  [           PTR_W-1:0] head_reg;
  reg  [           PTR_W-1:0] first_ptr_reg;
  reg  [           PTR_W-1:0] second_ptr_reg;

  wire [         QUEUE_W-1:0] tail_index = tail_reg[QUEUE_W-1:0];
  wire [         QUEUE_W-1:0] head_index = head_reg[QUEUE_W-1:0];
  wire [         QUEUE_W-1:0] first_index = first_ptr_reg[QUEUE_W-1:0];
  wire [         QUEUE_W-1:0] second_index = second_ptr_reg[QUEUE_W-1:0];
  wire [           PTR_W-1:0] occupancy = tail_reg - head_reg;

  wire                        issue_accept = s_issue_valid && s_issue_ready;
  wire                        done_accept = m_done_valid && m_done_ready;

  // decode has checked every field, and the unit uses only these
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     `DBF_LOGN_W-1:0] issue_log_n = s_issue_instr[`DBF_F_LOGN];
  wire [      `DBF_BUF_W-1:0] issue_src = s_issue_instr[`DBF_F_SRC0];
  wire [      `DBF_BUF_W-1:0] issue_dst = s_issue_instr[`DBF_F_DST0];
  wire [`DBF_MOD_INDEX_W-1:0] issue_mod = s_issue_instr[`DBF_F_MOD];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                 1:0] issue_size = issue_log_n[1:0] - SIZE_BASE;

  always @(posedge clk) begin
    if (issue_accept) begin
      entry_slot_reg[tail_index] <= s_issue_slot;
      entry_inverse_reg[tail_index] <= (s_issue_instr[`DBF_F_OPCODE] == `DBF_OP_INTT);
      entry_size_reg[tail_index] <= issue_size;
      entry_mod_reg[tail_index] <= issue_mod[MOD_W-1:0];
      entry_src_reg[tail_index] <= {issue_src[ROW_W-ROW_SHIFT-1:0], {ROW_SHIFT{1'b0}}};
      entry_dst_reg[tail_index] <= {issue_dst[ROW_W-ROW_SHIFT-1:0], {ROW_SHIFT{1'b0}}};
      entry_chain_in_reg[tail_index] <= s_issue_chain_in;
      entry_chain_out_reg[tail_index] <= s_issue_chain_out;
    end
  end

  // pass state
  reg pass_active_reg;
  reg pass_second_reg;
  reg [QUEUE_W-1:0] pass_queue_reg;
  reg [LOG_L-1:0] pass_beat_reg;
  reg [LOG_L-1:0] pass_last_reg;
  reg [SLOT_W-1:0] pass_slot_reg;
  reg pass_inverse_reg;
  reg [1:0] pass_size_reg;
  reg [MOD_W-1:0] pass_mod_reg;
  reg [ROW_W-1:0] pass_row_reg;
  reg [FRAME_W-1:0] pass_frame_reg;
  reg pass_chain_in_reg;
  reg pass_chain_out_reg;
  reg [LOG_L-1:0] pass_active_mask_reg;
  reg pass_lpoint_reg;
  reg [WORD_W-1:0] pass_q_reg;
  reg [WORD_W-1:0] pass_q_inv_reg;
  reg [WORD_W-1:0] pass_one_reg;

  // frame ring
  reg [FRAME_W-1:0] frame_head_reg;
  reg [COUNT_W-1:0] frame_used_reg;
  reg [3:0] reads_pending_reg;

  // row read of the current beat
  reg read_wait_reg;
  reg read_done_reg;

  // candidate passes
  wire second_ready = (second_ptr_reg != first_ptr_reg) && written_reg[second_index];
  wire first_waiting = (first_ptr_reg != tail_reg);
  wire [1:0] first_size = entry_size_reg[first_index];
  wire [LOG_L:0] first_rows = {{LOG_L{1'b0}}, 1'b1} << ROW_SHIFT << first_size;
  wire [COUNT_W:0] frame_need = {1'b0, frame_used_reg} + {{COUNT_W - LOG_L{1'b0}}, first_rows};
  wire frame_room = (frame_need <= FRAME_LIMIT);
  wire                 first_ready = first_waiting && frame_room
                                     && (!entry_chain_in_reg[first_index] || chain_valid);
  wire start_second = !pass_active_reg && second_ready;
  wire start_first = !pass_active_reg && !second_ready && first_ready;
  wire start_pass = start_second || start_first;
  wire [QUEUE_W-1:0] start_index = start_second ? second_index : first_index;
  wire start_inverse = entry_inverse_reg[start_index];
  wire [1:0] start_size = entry_size_reg[start_index];
  wire start_lpoint = start_inverse ? start_second : !start_second;
  wire [LOG_L-1:0] start_rows = {{LOG_L - 1{1'b0}}, 1'b1} << ROW_SHIFT << start_size;

  // active layers: all for the L-point pass, the first log2 R inverse, the last log2 R forward
  reg [LOG_L-1:0] start_mask;
  integer h;
  integer start_log_r;
  always @(*) begin
    start_log_r = ROW_SHIFT + {30'd0, start_size};
    for (h = 0; h < LOG_L; h = h + 1) begin
      if (start_lpoint) begin
        start_mask[h] = 1'b1;
      end else if (start_inverse) begin
        start_mask[h] = (h < start_log_r);
      end else begin
        start_mask[h] = (h + start_log_r >= LOG_L);
      end
    end
  end

  assign lookup_index = entry_mod_reg[start_index];

  // beats of the running pass
  wire spm_read = pass_active_reg && !pass_second_reg && !pass_chain_in_reg;
  wire chain_read = pass_active_reg && !pass_second_reg && pass_chain_in_reg;
  wire read_grant = m_rd_req_valid && m_rd_req_ready;
  wire emit = pass_active_reg && advance
              && (pass_second_reg || (spm_read && (read_grant || read_done_reg))
                  || (chain_read && chain_valid && (reads_pending_reg == 4'd0)));
  wire pass_end = emit && (pass_beat_reg == pass_last_reg);
  wire free_frame = pass_end && pass_second_reg;
  wire [LOG_L:0] pass_rows = {1'b0, pass_last_reg} + 1'b1;
  wire [FRAME_W:0] frame_head_sum = {1'b0, frame_head_reg} + {{FRAME_W - LOG_L{1'b0}}, first_rows};
  wire [FRAME_W-1:0] frame_head_wrap = frame_head_sum[FRAME_W-1:0] - FRAME_LIMIT[FRAME_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      tail_reg <= {PTR_W{1'b0}};
      head_reg <= {PTR_W{1'b0}};
      first_ptr_reg <= {PTR_W{1'b0}};
      second_ptr_reg <= {PTR_W{1'b0}};
      written_reg <= {QUEUE_DEPTH{1'b0}};
      finished_reg <= {QUEUE_DEPTH{1'b0}};
      pass_active_reg <= 1'b0;
      frame_head_reg <= {FRAME_W{1'b0}};
      frame_used_reg <= {COUNT_W{1'b0}};
      reads_pending_reg <= 4'd0;
      read_wait_reg <= 1'b0;
      read_done_reg <= 1'b0;
    end else begin
      if (issue_accept) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (done_accept) begin
        head_reg <= head_reg + 1'b1;
      end
      if (written_valid) begin
        written_reg[written_index] <= 1'b1;
      end
      if (finished_valid) begin
        finished_reg[finished_index] <= 1'b1;
      end
      if (issue_accept) begin
        written_reg[tail_index]  <= 1'b0;
        finished_reg[tail_index] <= 1'b0;
      end
      if (start_first) begin
        first_ptr_reg <= first_ptr_reg + 1'b1;
        frame_head_reg <= (frame_head_sum >= FRAME_LIMIT[FRAME_W:0]) ? frame_head_wrap
                                                                     : frame_head_sum[FRAME_W-1:0];
      end
      if (start_second) begin
        second_ptr_reg <= second_ptr_reg + 1'b1;
      end
      if (start_pass) begin
        pass_active_reg <= 1'b1;
      end else if (pass_end) begin
        pass_active_reg <= 1'b0;
      end
      frame_used_reg <= frame_used_reg
                        + (start_first ? {{COUNT_W - LOG_L - 1{1'b0}}, first_rows} : {COUNT_W{1'b0}})
                        - (free_frame ? {{COUNT_W - LOG_L - 1{1'b0}}, pass_rows} : {COUNT_W{1'b0}});
      reads_pending_reg <= reads_pending_reg + {3'd0, read_grant} - {3'd0, s_rd_rsp_valid};
      read_wait_reg <= m_rd_req_valid && !m_rd_req_ready;
      read_done_reg <= (read_done_reg || read_grant) && !advance;
    end
  end

  always @(posedge clk) begin
    if (start_first) begin
      entry_frame_reg[first_index] <= frame_head_reg;
    end
    if (start_pass) begin
      pass_second_reg <= start_second;
      pass_queue_reg <= start_index;
      pass_beat_reg <= {LOG_L{1'b0}};
      pass_last_reg <= start_rows - 1'b1;
      pass_slot_reg <= {SLOT_W{1'b0}};
      pass_inverse_reg <= start_inverse;
      pass_size_reg <= start_size;
      pass_mod_reg <= entry_mod_reg[start_index];
      pass_row_reg <= start_second ? entry_dst_reg[start_index] : entry_src_reg[start_index];
      pass_frame_reg <= start_second ? entry_frame_reg[start_index] : frame_head_reg;
      pass_chain_in_reg <= entry_chain_in_reg[start_index];
      pass_chain_out_reg <= entry_chain_out_reg[start_index];
      pass_active_mask_reg <= start_mask;
      pass_lpoint_reg <= start_lpoint;
      pass_q_reg <= lookup_q;
      pass_q_inv_reg <= lookup_q_inv_neg;
      pass_one_reg <= lookup_one;
    end else if (emit) begin
      pass_beat_reg <= pass_beat_reg + 1'b1;
      pass_slot_reg <= (pass_slot_reg == SLOT_LAST) ? {SLOT_W{1'b0}} : pass_slot_reg + 1'b1;
    end
  end

  // beat tag; beat factors of an L-point pass are constant and always read as seeds
  wire seed_beat = pass_lpoint_reg || ({1'b0, pass_beat_reg} < SEED_BEATS);

  assign beat_valid = emit;
  assign beat_queue = pass_queue_reg;
  assign beat_pass2 = pass_second_reg;
  assign beat_inverse = pass_inverse_reg;
  assign beat_size = pass_size_reg;
  assign beat_index = pass_beat_reg;
  assign beat_last = (pass_beat_reg == pass_last_reg);
  assign beat_active = pass_active_mask_reg;
  assign beat_slot = pass_slot_reg;
  assign beat_seed = seed_beat;
  assign beat_mod = pass_mod_reg;
  assign beat_lpoint = pass_lpoint_reg;
  assign beat_frame = pass_frame_reg;
  assign beat_chain = pass_chain_out_reg;
  assign beat_row = pass_row_reg + {{ROW_W - LOG_L{1'b0}}, pass_beat_reg};
  assign beat_q = pass_q_reg;
  assign beat_q_inv_neg = pass_q_inv_reg;
  assign beat_one = pass_one_reg;

  // a read granted in a stall is kept until its beat enters the pipe, so the
  // join queue holds at most one row beyond the beats in the pipe
  assign m_rd_req_valid = spm_read && !read_done_reg && (advance || read_wait_reg);
  assign m_rd_req_row = pass_row_reg + {{ROW_W - LOG_L{1'b0}}, pass_beat_reg};
  assign chain_pop = emit && chain_read;

  // issue and done
  assign s_issue_ready = (occupancy < QUEUE_DEPTH) && !tables_busy;
  assign m_done_valid = (head_reg != second_ptr_reg) && finished_reg[head_index];
  assign m_done_slot = entry_slot_reg[head_index];
  assign m_done_status = `DBF_ST_OK;

endmodule
