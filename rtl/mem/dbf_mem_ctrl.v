`include "dbf_defs.vh"

module dbf_mem_ctrl #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter INSTR_DEPTH = 4,
    parameter INSTR_W = 2,
    parameter ROW_W = $clog2(BANK_DEPTH),
    parameter BEATS_PER_ROW = `DBF_WORD_W * LANES / `DBF_AXI_DATA_W
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        s_issue_valid,
    output wire                        s_issue_ready,
    input  wire [    `DBF_INSTR_W-1:0] s_issue_instr,
    input  wire [     `DBF_SLOT_W-1:0] s_issue_slot,
    output wire                        m_done_valid,
    input  wire                        m_done_ready,
    output wire [     `DBF_SLOT_W-1:0] m_done_slot,
    output wire [   `DBF_STATUS_W-1:0] m_done_status,
    output wire [                 1:0] m_rdesc_valid,
    input  wire [                 1:0] m_rdesc_ready,
    output wire [                 1:0] m_wdesc_valid,
    input  wire [                 1:0] m_wdesc_ready,
    output wire [     `DBF_ADDR_W-1:0] m_desc_addr,
    output wire [                 3:0] m_desc_len,
    output wire [           ROW_W-1:0] m_desc_row,
    output wire [         INSTR_W-1:0] m_desc_instr,
    input  wire [                 3:0] s_burst_done,
    input  wire [       4*INSTR_W-1:0] s_burst_instr,
    input  wire [                 3:0] s_error,
    input  wire [       4*INSTR_W-1:0] s_error_instr,
    input  wire [                 7:0] s_error_resp,
    output wire                        m_rec_valid,
    input  wire                        m_rec_ready,
    output wire [     `DBF_ADDR_W-1:0] m_rec_addr,
    input  wire                        s_rec_valid,
    input  wire [ `DBF_AXI_DATA_W-1:0] s_rec_data,
    input  wire [                 1:0] s_rec_resp,
    output wire                        m_mod_valid,
    input  wire                        m_mod_ready,
    output wire [`DBF_MOD_INDEX_W-1:0] m_mod_index,
    output wire [     `DBF_WORD_W-1:0] m_mod_q,
    output wire [     `DBF_WORD_W-1:0] m_mod_root,
    output wire [     `DBF_WORD_W-1:0] m_mod_root_inv,
    input  wire                        s_mod_done,
    input  wire [   `DBF_STATUS_W-1:0] s_mod_status,
    output wire                        busy
);

  localparam ADDR_W = `DBF_ADDR_W;
  localparam SLOT_W = `DBF_SLOT_W;
  localparam STATUS_W = `DBF_STATUS_W;
  localparam MOD_W = `DBF_MOD_INDEX_W;
  localparam WORD_W = `DBF_WORD_W;
  localparam LOG_L = $clog2(LANES);
  localparam LOG_BPR = $clog2(BEATS_PER_ROW);
  localparam COUNT_W = 17;
  localparam STEP_W = 32;
  localparam ROW_STEP_W = 5;
  localparam RESERVE_W = $clog2(INSTR_DEPTH + 1);
  localparam [ROW_STEP_W-1:0] ROWS_PER_BURST = `DBF_AXI_BURST_BEATS >> LOG_BPR;
  localparam integer ROW_LAST = BEATS_PER_ROW - 1;
  localparam [3:0] ROW_LEN = ROW_LAST[3:0];
  localparam [47:0] ROW_BYTES = 4 * LANES;
  localparam [2:0] MOD_IDLE = 3'd0;
  localparam [2:0] MOD_READ = 3'd1;
  localparam [2:0] MOD_WAIT = 3'd2;
  localparam [2:0] MOD_CHECK = 3'd3;
  localparam [2:0] MOD_SEND = 3'd4;
  localparam [2:0] MOD_TABLE = 3'd5;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // intake pipeline, one instruction per cycle, table entry reserved at accept
  reg  [RESERVE_W-1:0] reserved_reg;
  wire                 retire;
  wire                 issue_fire = s_issue_valid && s_issue_ready;

  assign s_issue_ready = !rst && (reserved_reg < INSTR_DEPTH[RESERVE_W-1:0]);

  always @(posedge clk) begin
    if (rst) begin
      reserved_reg <= {RESERVE_W{1'b0}};
    end else begin
      reserved_reg <= reserved_reg + {{(RESERVE_W - 1) {1'b0}}, issue_fire}
          - {{(RESERVE_W - 1) {1'b0}}, retire};
    end
  end

  wire [  `DBF_OP_W-1:0] opcode = s_issue_instr[`DBF_F_OPCODE];
  wire                   op_store = (opcode == `DBF_OP_STORE) || (opcode == `DBF_OP_STORE2D);
  wire                   op_two_d = (opcode == `DBF_OP_LOAD2D) || (opcode == `DBF_OP_STORE2D);
  wire                   op_mod = (opcode == `DBF_OP_MODLOAD);
  wire [           31:0] imm = s_issue_instr[`DBF_F_IMM];

  // stage 1: fields
  reg                    p1_valid_reg;
  reg                    p1_store_reg;
  reg                    p1_two_d_reg;
  reg                    p1_mod_reg;
  reg  [     ADDR_W-1:0] p1_addr_reg;
  reg  [     SLOT_W-1:0] p1_slot_reg;
  reg  [      MOD_W-1:0] p1_mod_index_reg;
  reg  [`DBF_LOGN_W-1:0] p1_logn_reg;
  reg  [           15:0] p1_rows_reg;
  reg  [           15:0] p1_rows_less_reg;
  reg  [     STEP_W-1:0] p1_aux_reg;
  reg  [ `DBF_BUF_W-1:0] p1_buffer_reg;

  always @(posedge clk) begin
    if (issue_fire) begin
      p1_store_reg     <= op_store;
      p1_two_d_reg     <= op_two_d;
      p1_mod_reg       <= op_mod;
      p1_addr_reg      <= s_issue_instr[`DBF_F_ADDR];
      p1_slot_reg      <= s_issue_slot;
      p1_mod_index_reg <= s_issue_instr[`DBF_F_MOD];
      p1_logn_reg      <= s_issue_instr[`DBF_F_LOGN];
      p1_rows_reg      <= imm[15:0];
      p1_rows_less_reg <= imm[15:0] - 16'd1;
      p1_aux_reg       <= s_issue_instr[`DBF_F_AUX];
      p1_buffer_reg    <= op_store ? s_issue_instr[`DBF_F_SRC0] : s_issue_instr[`DBF_F_DST0];
    end
  end

  // stage 2: burst plan and partial products of the 2-d span
  reg                         p2_store_reg;
  reg                         p2_two_d_reg;
  reg                         p2_mod_reg;
  reg  [          ADDR_W-1:0] p2_addr_reg;
  reg  [          SLOT_W-1:0] p2_slot_reg;
  reg  [           MOD_W-1:0] p2_mod_index_reg;
  reg  [           ROW_W-1:0] p2_row_reg;
  reg  [         COUNT_W-1:0] p2_count_reg;
  reg  [                 3:0] p2_len_reg;
  reg  [      ROW_STEP_W-1:0] p2_row_step_reg;
  reg  [          STEP_W-1:0] p2_addr_step_reg;
  reg  [                31:0] p2_low_product_reg;
  reg  [                31:0] p2_high_product_reg;
  reg  [                19:0] p2_bytes_reg;

  wire [ROW_W+`DBF_BUF_W-1:0] first_row = {{ROW_W{1'b0}}, p1_buffer_reg} << (LOG_L - 3);
  wire                        p1_long = (p1_logn_reg >= 5'd8);
  wire [                 4:0] p1_shift_long = p1_logn_reg - 5'd8;
  wire [                 4:0] p1_shift_short = p1_logn_reg - 5'd4;
  reg  [         COUNT_W-1:0] p1_count;
  reg  [                 3:0] p1_len;

  always @(*) begin
    if (p1_mod_reg) begin
      p1_count = {{(COUNT_W - 1) {1'b0}}, 1'b1};
      p1_len   = 4'd0;
    end else if (p1_two_d_reg) begin
      p1_count = {1'b0, p1_rows_reg};
      p1_len   = ROW_LEN;
    end else if (p1_long) begin
      p1_count = {{(COUNT_W - 1) {1'b0}}, 1'b1} << p1_shift_long;
      p1_len   = 4'd15;
    end else begin
      p1_count = {{(COUNT_W - 1) {1'b0}}, 1'b1};
      p1_len   = (4'd1 << p1_shift_short[1:0]) - 4'd1;
    end
  end

  always @(posedge clk) begin
    p2_store_reg        <= p1_store_reg;
    p2_two_d_reg        <= p1_two_d_reg;
    p2_mod_reg          <= p1_mod_reg;
    p2_addr_reg         <= p1_addr_reg;
    p2_slot_reg         <= p1_slot_reg;
    p2_mod_index_reg    <= p1_mod_index_reg;
    p2_row_reg          <= first_row[ROW_W-1:0];
    p2_count_reg        <= p1_count;
    p2_len_reg          <= p1_len;
    p2_row_step_reg     <= p1_two_d_reg ? {{(ROW_STEP_W - 1) {1'b0}}, 1'b1} : ROWS_PER_BURST;
    p2_addr_step_reg    <= p1_two_d_reg ? p1_aux_reg : `DBF_LIMB_ALIGN_BYTES;
    p2_low_product_reg  <= p1_rows_less_reg * p1_aux_reg[15:0];
    p2_high_product_reg <= p1_rows_less_reg * p1_aux_reg[31:16];
    p2_bytes_reg        <= p1_mod_reg ? 20'd64 : (20'd4 << p1_logn_reg);
  end

  // stages 3 to 5: byte range
  reg [      47:0] p3_span_reg;
  reg [      63:0] p4_extent_reg;
  reg [ADDR_W-1:0] p5_end_reg;
  localparam BUNDLE_W = 3 + ADDR_W + SLOT_W + MOD_W + ROW_W + COUNT_W + 4 + ROW_STEP_W + STEP_W;
  reg [BUNDLE_W-1:0] p3_bundle_reg;
  reg [BUNDLE_W-1:0] p4_bundle_reg;
  reg [BUNDLE_W-1:0] p5_bundle_reg;
  reg [19:0] p3_bytes_reg;
  reg [3:0] pipe_valid_reg;

  wire [BUNDLE_W-1:0] p2_bundle = {
    p2_store_reg,
    p2_two_d_reg,
    p2_mod_reg,
    p2_addr_reg,
    p2_slot_reg,
    p2_mod_index_reg,
    p2_row_reg,
    p2_count_reg,
    p2_len_reg,
    p2_row_step_reg,
    p2_addr_step_reg
  };

  wire n_store;
  wire n_two_d;
  wire n_mod;
  wire [ADDR_W-1:0] n_addr;
  wire [SLOT_W-1:0] n_slot;
  wire [MOD_W-1:0] n_mod_index;
  wire [ROW_W-1:0] n_row;
  wire [COUNT_W-1:0] n_count;
  wire [3:0] n_len;
  wire [ROW_STEP_W-1:0] n_row_step;
  wire [STEP_W-1:0] n_addr_step;
  wire p3_two_d = p3_bundle_reg[BUNDLE_W-2];
  wire [ADDR_W-1:0] p4_addr = p4_bundle_reg[BUNDLE_W-4-:ADDR_W];

  assign {n_store, n_two_d, n_mod, n_addr, n_slot, n_mod_index, n_row, n_count, n_len, n_row_step,
          n_addr_step} = p5_bundle_reg;

  always @(posedge clk) begin
    p3_span_reg   <= {16'd0, p2_low_product_reg} + {p2_high_product_reg, 16'd0};
    p3_bundle_reg <= p2_bundle;
    p3_bytes_reg  <= p2_bytes_reg;
    p4_extent_reg <= p3_two_d ? {16'd0, p3_span_reg + ROW_BYTES} : {44'd0, p3_bytes_reg};
    p4_bundle_reg <= p3_bundle_reg;
    p5_end_reg    <= p4_addr + p4_extent_reg;
    p5_bundle_reg <= p4_bundle_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      pipe_valid_reg <= 4'd0;
      p1_valid_reg   <= 1'b0;
    end else begin
      p1_valid_reg   <= issue_fire;
      pipe_valid_reg <= {pipe_valid_reg[2:0], p1_valid_reg};
    end
  end

  wire                      enter = pipe_valid_reg[3];

  // instruction table, allocated and retired in order
  reg     [INSTR_DEPTH-1:0] entry_valid_reg;
  reg     [INSTR_DEPTH-1:0] entry_store_reg;
  reg     [INSTR_DEPTH-1:0] entry_mod_reg;
  reg     [INSTR_DEPTH-1:0] entry_gen_done_reg;
  reg     [INSTR_DEPTH-1:0] entry_wait_reg            [0:INSTR_DEPTH-1];
  reg     [   STATUS_W-1:0] entry_status_reg          [0:INSTR_DEPTH-1];
  reg     [    COUNT_W-1:0] entry_issued_reg          [0:INSTR_DEPTH-1];
  reg     [    COUNT_W-1:0] entry_done_reg            [0:INSTR_DEPTH-1];
  reg     [     ADDR_W-1:0] entry_start_reg           [0:INSTR_DEPTH-1];
  reg     [     ADDR_W-1:0] entry_end_reg             [0:INSTR_DEPTH-1];
  reg     [     SLOT_W-1:0] entry_slot_reg            [0:INSTR_DEPTH-1];
  reg     [      MOD_W-1:0] entry_mod_index_reg       [0:INSTR_DEPTH-1];
  reg     [      ROW_W-1:0] entry_row_reg             [0:INSTR_DEPTH-1];
  reg     [    COUNT_W-1:0] entry_count_reg           [0:INSTR_DEPTH-1];
  reg     [            3:0] entry_len_reg             [0:INSTR_DEPTH-1];
  reg     [ ROW_STEP_W-1:0] entry_row_step_reg        [0:INSTR_DEPTH-1];
  reg     [     STEP_W-1:0] entry_addr_step_reg       [0:INSTR_DEPTH-1];
  reg     [    INSTR_W-1:0] head_reg;
  reg     [    INSTR_W-1:0] tail_reg;
  reg     [    INSTR_W-1:0] gen_ptr_reg;

  // memory order: loads wait for older overlapping stores, stores for any older overlap
  reg     [INSTR_DEPTH-1:0] retire_mask;
  reg     [INSTR_DEPTH-1:0] new_wait;
  integer                   e;
  integer                   j;

  always @(*) begin
    for (e = 0; e < INSTR_DEPTH; e = e + 1) begin
      retire_mask[e] = retire && (head_reg == e[INSTR_W-1:0]);
      new_wait[e] = entry_valid_reg[e] && !retire_mask[e] && (n_store || entry_store_reg[e])
          && (n_addr < entry_end_reg[e]) && (entry_start_reg[e] < p5_end_reg);
    end
  end

  // generator
  reg gen_active_reg;
  reg [INSTR_W-1:0] gen_instr_reg;
  reg gen_store_reg;
  reg [ADDR_W-1:0] gen_addr_reg;
  reg [ROW_W-1:0] gen_row_reg;
  reg [COUNT_W-1:0] gen_left_reg;
  reg [3:0] gen_len_reg;
  reg [ROW_STEP_W-1:0] gen_row_step_reg;
  reg [STEP_W-1:0] gen_addr_step_reg;
  reg gen_master_reg;
  reg desc_valid_reg;
  reg desc_store_reg;
  reg desc_master_reg;
  reg [ADDR_W-1:0] desc_addr_reg;
  reg [3:0] desc_len_reg;
  reg [ROW_W-1:0] desc_row_reg;
  reg [INSTR_W-1:0] desc_instr_reg;
  reg [2:0] mod_state_reg;

  wire                  gen_entry_ready = entry_valid_reg[gen_ptr_reg] && !entry_gen_done_reg[gen_ptr_reg]
      && !gen_active_reg && ((entry_wait_reg[gen_ptr_reg] & entry_valid_reg) == {INSTR_DEPTH{1'b0}});
  wire gen_entry_mod = entry_mod_reg[gen_ptr_reg];
  wire gen_start_mod = gen_entry_ready && gen_entry_mod && (mod_state_reg == MOD_IDLE);
  wire gen_start = gen_entry_ready && !gen_entry_mod;
  wire gen_empty = (entry_count_reg[gen_ptr_reg] == {COUNT_W{1'b0}});
  wire gen_failed = (entry_status_reg[gen_instr_reg] != `DBF_ST_OK);
  wire                  desc_accept = desc_valid_reg && (desc_store_reg ? m_wdesc_ready[desc_master_reg]
      : m_rdesc_ready[desc_master_reg]);
  wire desc_free = !desc_valid_reg || desc_accept;
  wire gen_emit = gen_active_reg && !gen_failed && desc_free;
  wire gen_last = (gen_left_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  wire gen_stop = gen_active_reg && (gen_failed || (gen_emit && gen_last));
  wire gen_finish_now = gen_start_mod || (gen_start && gen_empty) || gen_stop;

  always @(posedge clk) begin
    if (rst) begin
      gen_active_reg <= 1'b0;
      gen_ptr_reg    <= {INSTR_W{1'b0}};
      gen_master_reg <= 1'b0;
      desc_valid_reg <= 1'b0;
    end else begin
      if (gen_start && !gen_empty) begin
        gen_active_reg <= 1'b1;
      end else if (gen_stop) begin
        gen_active_reg <= 1'b0;
      end
      if (gen_finish_now) begin
        gen_ptr_reg <= gen_ptr_reg + 1'b1;
      end
      if (gen_emit) begin
        gen_master_reg <= !gen_master_reg;
        desc_valid_reg <= 1'b1;
      end else if (desc_accept) begin
        desc_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (gen_start) begin
      gen_instr_reg     <= gen_ptr_reg;
      gen_store_reg     <= entry_store_reg[gen_ptr_reg];
      gen_addr_reg      <= entry_start_reg[gen_ptr_reg];
      gen_row_reg       <= entry_row_reg[gen_ptr_reg];
      gen_left_reg      <= entry_count_reg[gen_ptr_reg];
      gen_len_reg       <= entry_len_reg[gen_ptr_reg];
      gen_row_step_reg  <= entry_row_step_reg[gen_ptr_reg];
      gen_addr_step_reg <= entry_addr_step_reg[gen_ptr_reg];
    end else if (gen_emit) begin
      gen_addr_reg <= gen_addr_reg + {{(ADDR_W - STEP_W) {1'b0}}, gen_addr_step_reg};
      gen_row_reg  <= gen_row_reg + {{(ROW_W - ROW_STEP_W) {1'b0}}, gen_row_step_reg};
      gen_left_reg <= gen_left_reg - 1'b1;
    end
    if (gen_emit) begin
      desc_store_reg  <= gen_store_reg;
      desc_master_reg <= gen_master_reg;
      desc_addr_reg   <= gen_addr_reg;
      desc_len_reg    <= gen_len_reg;
      desc_row_reg    <= gen_row_reg;
      desc_instr_reg  <= gen_instr_reg;
    end
  end

  // modulus record
  reg [INSTR_W-1:0] mod_instr_reg;
  reg [ADDR_W-1:0] mod_addr_reg;
  reg [MOD_W-1:0] mod_index_reg;
  reg [WORD_W-1:0] mod_q_reg;
  reg [WORD_W-1:0] mod_root_reg;
  reg [WORD_W-1:0] mod_root_inv_reg;
  reg mod_rest_reg;
  reg [1:0] mod_resp_reg;
  reg mod_finish_reg;
  reg [STATUS_W-1:0] mod_status_reg;

  wire                mod_bad = mod_rest_reg || !mod_q_reg[0] || mod_q_reg[WORD_W-1]
      || (mod_q_reg[WORD_W-1:16] == 16'd0) || (mod_root_reg >= mod_q_reg)
      || (mod_root_inv_reg >= mod_q_reg);

  always @(posedge clk) begin
    if (rst) begin
      mod_state_reg  <= MOD_IDLE;
      mod_finish_reg <= 1'b0;
    end else begin
      mod_finish_reg <= 1'b0;
      case (mod_state_reg)
        MOD_IDLE: begin
          if (gen_start_mod) begin
            mod_state_reg <= MOD_READ;
          end
        end
        MOD_READ: begin
          if (m_rec_ready) begin
            mod_state_reg <= MOD_WAIT;
          end
        end
        MOD_WAIT: begin
          if (s_rec_valid) begin
            mod_state_reg <= MOD_CHECK;
          end
        end
        MOD_CHECK: begin
          if (mod_resp_reg[1] || mod_bad) begin
            mod_state_reg  <= MOD_IDLE;
            mod_finish_reg <= 1'b1;
          end else begin
            mod_state_reg <= MOD_SEND;
          end
        end
        MOD_SEND: begin
          if (m_mod_ready) begin
            mod_state_reg <= MOD_TABLE;
          end
        end
        MOD_TABLE: begin
          if (s_mod_done) begin
            mod_state_reg  <= MOD_IDLE;
            mod_finish_reg <= 1'b1;
          end
        end
        default: begin
          mod_state_reg <= MOD_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (gen_start_mod) begin
      mod_instr_reg <= gen_ptr_reg;
      mod_addr_reg  <= entry_start_reg[gen_ptr_reg];
      mod_index_reg <= entry_mod_index_reg[gen_ptr_reg];
    end
    if (mod_state_reg == MOD_WAIT && s_rec_valid) begin
      mod_q_reg        <= s_rec_data[`DBF_MREC_Q];
      mod_root_reg     <= s_rec_data[`DBF_MREC_ROOT];
      mod_root_inv_reg <= s_rec_data[`DBF_MREC_ROOT_INV];
      mod_rest_reg     <= |s_rec_data[`DBF_AXI_DATA_W-1:3*WORD_W];
      mod_resp_reg     <= s_rec_resp;
    end
    if (mod_state_reg == MOD_CHECK) begin
      if (mod_resp_reg == RESP_SLVERR) begin
        mod_status_reg <= `DBF_ST_AXI_SLVERR;
      end else if (mod_resp_reg[1]) begin
        mod_status_reg <= `DBF_ST_AXI_DECERR;
      end else begin
        mod_status_reg <= `DBF_ST_ILLEGAL_FIELD;
      end
    end else if (mod_state_reg == MOD_TABLE && s_mod_done) begin
      mod_status_reg <= s_mod_status;
    end
  end

  // table updates
  reg     [STATUS_W-1:0] error_status[0:INSTR_DEPTH-1];
  reg     [         2:0] done_add    [0:INSTR_DEPTH-1];
  integer                k;

  always @(*) begin
    for (e = 0; e < INSTR_DEPTH; e = e + 1) begin
      error_status[e] = `DBF_ST_OK;
      done_add[e] = 3'd0;
      for (k = 3; k >= 0; k = k - 1) begin
        if (s_error[k] && (s_error_instr[k*INSTR_W+:INSTR_W] == e[INSTR_W-1:0])
            && (error_status[e] != `DBF_ST_AXI_SLVERR)) begin
          error_status[e] = (s_error_resp[k*2+:2] == RESP_SLVERR) ?
          `DBF_ST_AXI_SLVERR
          : `DBF_ST_AXI_DECERR;
        end
        if (s_burst_done[k] && (s_burst_instr[k*INSTR_W+:INSTR_W] == e[INSTR_W-1:0])) begin
          done_add[e] = done_add[e] + 3'd1;
        end
      end
      if (mod_finish_reg && (mod_instr_reg == e[INSTR_W-1:0])) begin
        error_status[e] = mod_status_reg;
        done_add[e] = done_add[e] + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      entry_valid_reg <= {INSTR_DEPTH{1'b0}};
      entry_gen_done_reg <= {INSTR_DEPTH{1'b0}};
      head_reg <= {INSTR_W{1'b0}};
      tail_reg <= {INSTR_W{1'b0}};
    end else begin
      if (enter) begin
        entry_valid_reg[tail_reg] <= 1'b1;
        entry_gen_done_reg[tail_reg] <= 1'b0;
        tail_reg <= tail_reg + 1'b1;
      end
      if (gen_finish_now) begin
        entry_gen_done_reg[gen_start_mod||gen_start?gen_ptr_reg : gen_instr_reg] <= 1'b1;
      end
      if (retire) begin
        entry_valid_reg[head_reg] <= 1'b0;
        head_reg <= head_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < INSTR_DEPTH; e = e + 1) begin
      if (enter && (tail_reg == e[INSTR_W-1:0])) begin
        entry_status_reg[e] <= `DBF_ST_OK;
        entry_issued_reg[e] <= {COUNT_W{1'b0}};
        entry_done_reg[e]   <= {COUNT_W{1'b0}};
        entry_wait_reg[e]   <= new_wait;
      end else begin
        if (entry_status_reg[e] == `DBF_ST_OK) begin
          entry_status_reg[e] <= error_status[e];
        end
        if ((gen_emit && (gen_instr_reg == e[INSTR_W-1:0]))
            || (gen_start_mod && (gen_ptr_reg == e[INSTR_W-1:0]))) begin
          entry_issued_reg[e] <= entry_issued_reg[e] + 1'b1;
        end
        entry_done_reg[e] <= entry_done_reg[e] + {{(COUNT_W - 3) {1'b0}}, done_add[e]};
        for (j = 0; j < INSTR_DEPTH; j = j + 1) begin
          if (retire_mask[j]) begin
            entry_wait_reg[e][j] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (enter) begin
      entry_store_reg[tail_reg]     <= n_store;
      entry_mod_reg[tail_reg]       <= n_mod;
      entry_start_reg[tail_reg]     <= n_addr;
      entry_end_reg[tail_reg]       <= p5_end_reg;
      entry_slot_reg[tail_reg]      <= n_slot;
      entry_mod_index_reg[tail_reg] <= n_mod_index;
      entry_row_reg[tail_reg]       <= n_row;
      entry_count_reg[tail_reg]     <= n_count;
      entry_len_reg[tail_reg]       <= n_len;
      entry_row_step_reg[tail_reg]  <= n_row_step;
      entry_addr_step_reg[tail_reg] <= n_addr_step;
    end
  end

  // completion in order
  reg done_valid_reg;
  reg [SLOT_W-1:0] done_slot_reg;
  reg [STATUS_W-1:0] done_status_reg;

  wire head_finished = entry_valid_reg[head_reg] && entry_gen_done_reg[head_reg]
      && (entry_issued_reg[head_reg] == entry_done_reg[head_reg]);
  assign retire = head_finished && (!done_valid_reg || m_done_ready);

  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg <= 1'b0;
    end else if (retire) begin
      done_valid_reg <= 1'b1;
    end else if (m_done_ready) begin
      done_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (retire) begin
      done_slot_reg   <= entry_slot_reg[head_reg];
      done_status_reg <= entry_status_reg[head_reg];
    end
  end

  assign m_done_valid = done_valid_reg;
  assign m_done_slot = done_slot_reg;
  assign m_done_status = done_status_reg;
  assign m_rdesc_valid = {
    desc_valid_reg && !desc_store_reg && desc_master_reg,
    desc_valid_reg && !desc_store_reg && !desc_master_reg
  };
  assign m_wdesc_valid = {
    desc_valid_reg && desc_store_reg && desc_master_reg,
    desc_valid_reg && desc_store_reg && !desc_master_reg
  };
  assign m_desc_addr = desc_addr_reg;
  assign m_desc_len = desc_len_reg;
  assign m_desc_row = desc_row_reg;
  assign m_desc_instr = desc_instr_reg;
  assign m_rec_valid = (mod_state_reg == MOD_READ);
  assign m_rec_addr = mod_addr_reg;
  assign m_mod_valid = (mod_state_reg == MOD_SEND);
  assign m_mod_index = mod_index_reg;
  assign m_mod_q = mod_q_reg;
  assign m_mod_root = mod_root_reg;
  assign m_mod_root_inv = mod_root_inv_reg;
  assign busy = (reserved_reg != {RESERVE_W{1'b0}});

  wire unused_ctrl = &{n_two_d, imm[31:16], s_issue_instr[127:96], s_issue_instr[79:64],
      s_issue_instr[47:46], s_issue_instr[39:37], s_issue_instr[31:8], first_row[ROW_W+`DBF_BUF_W-1:ROW_W],
      p1_shift_short[4:2]};

endmodule
