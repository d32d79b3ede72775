`include "dbf_defs.vh"

module dbf_p2u #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter LOG_L = $clog2(LANES),
    parameter ROW_W = $clog2(BANK_DEPTH),
    parameter DATA_W = `DBF_WORD_W * LANES
) (
    input wire clk,
    input wire rst,

    // issue and done
    input  wire                     s_issue_valid,
    output wire                     s_issue_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the fields of the power-of-two opcodes are read
    input  wire [ `DBF_INSTR_W-1:0] s_issue_instr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `DBF_SLOT_W-1:0] s_issue_slot,
    input  wire                     s_issue_chain_in,
    input  wire                     s_issue_chain_out,
    output wire                     m_done_valid,
    input  wire                     m_done_ready,
    output wire [  `DBF_SLOT_W-1:0] m_done_slot,
    output wire [`DBF_STATUS_W-1:0] m_done_status,

    // scratchpad client
    output wire              m_rd_req_valid,
    input  wire              m_rd_req_ready,
    output wire [ ROW_W-1:0] m_rd_req_row,
    output wire              m_rd_req_mode,
    output wire [ LOG_L-1:0] m_rd_req_k,
    output wire [ LOG_L-1:0] m_rd_req_c,
    output wire              m_rd_req_boost,
    input  wire              s_rd_rsp_valid,
    input  wire [DATA_W-1:0] s_rd_rsp_data,
    output wire              m_wr_req_valid,
    input  wire              m_wr_req_ready,
    output wire [ ROW_W-1:0] m_wr_req_row,
    output wire              m_wr_req_mode,
    output wire [ LOG_L-1:0] m_wr_req_k,
    output wire [ LOG_L-1:0] m_wr_req_c,
    output wire [ LANES-1:0] m_wr_req_mask,
    output wire [DATA_W-1:0] m_wr_req_data,

    // chain streams
    input  wire              s_chain_valid,
    output wire              s_chain_ready,
    input  wire [DATA_W-1:0] s_chain_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // rows are counted from LOGN, so last is not needed
    input  wire              s_chain_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire              m_chain_valid,
    input  wire              m_chain_ready,
    output wire [DATA_W-1:0] m_chain_data,
    output wire              m_chain_last,

    // modulus table lookup port
    output wire [`DBF_MOD_INDEX_W-1:0] lookup_index,
    input  wire [     `DBF_WORD_W-1:0] lookup_q,
    input  wire [     `DBF_WORD_W-1:0] lookup_q_inv_neg,
    input  wire [     `DBF_WORD_W-1:0] lookup_r2,
    input  wire                        lookup_loaded
);

  localparam WORD_W = `DBF_WORD_W;
  localparam INSTR_DEPTH = 4;
  localparam ID_W = 2;
  localparam USED_W = 3;
  localparam RD_LATENCY = `DBF_SPM_RD_LATENCY;
  localparam OPERAND_DEPTH = RD_LATENCY + 5;
  localparam OUT_DEPTH = 4;
  localparam CONTROL_W = 5;
  localparam CONSTANT_W = 22 * WORD_W + 1;
  localparam MONT_LATENCY = `DBF_MONT_LATENCY;
  localparam PIPE_STAGES = 2 * MONT_LATENCY + 8;
  localparam FINAL_STAGE = PIPE_STAGES - 1;
  localparam BUF_SHIFT = LOG_L - 3;
  localparam SHIFT_W = $clog2(LOG_L + 1);
  localparam ROW_TAG_W = ID_W + 2 + LOG_L + 1;
  localparam ELEMENT_W = 3 + ROW_TAG_W;

  // broadcast stages of the lane pipeline
  localparam SIGN_STAGE = MONT_LATENCY;
  localparam DIGIT_STAGE = MONT_LATENCY + 1;
  localparam SUB_STAGE = 2 * MONT_LATENCY + 1;
  localparam HIGH_STAGE = 2 * MONT_LATENCY + 2;
  localparam SUM_STAGE = 2 * MONT_LATENCY + 6;

  integer i;

  // instruction table
  reg [INSTR_DEPTH-1:0] entry_setup_todo_reg;
  reg [INSTR_DEPTH-1:0] entry_read_todo_reg;
  reg [INSTR_DEPTH-1:0] entry_finished_reg;

  reg entry_recover[0:INSTR_DEPTH-1];
  reg entry_known[0:INSTR_DEPTH-1];
  reg entry_beta_bad[0:INSTR_DEPTH-1];
  reg entry_chain_bad[0:INSTR_DEPTH-1];
  reg entry_chain_in[0:INSTR_DEPTH-1];
  reg entry_chain_out[0:INSTR_DEPTH-1];
  reg entry_error[0:INSTR_DEPTH-1];
  reg entry_skip[0:INSTR_DEPTH-1];
  reg [`DBF_STATUS_W-1:0] entry_status[0:INSTR_DEPTH-1];
  reg [`DBF_SLOT_W-1:0] entry_slot[0:INSTR_DEPTH-1];
  reg [`DBF_MOD_INDEX_W-1:0] entry_mod[0:INSTR_DEPTH-1];
  reg [1:0] entry_m[0:INSTR_DEPTH-1];
  reg [4:0] entry_beta[0:INSTR_DEPTH-1];
  reg entry_beta_zero[0:INSTR_DEPTH-1];
  reg [ROW_W-1:0] entry_src_row[0:INSTR_DEPTH-1];
  reg [ROW_W-1:0] entry_dst_row[0:INSTR_DEPTH-1];
  reg [SHIFT_W-1:0] entry_row_shift[0:INSTR_DEPTH-1];
  reg [LOG_L-1:0] entry_last_row[0:INSTR_DEPTH-1];

  // constants from the setup engine
  reg [WORD_W-1:0] entry_q[0:3*INSTR_DEPTH-1];
  reg [WORD_W-1:0] entry_q_inv[0:3*INSTR_DEPTH-1];
  reg [WORD_W-1:0] entry_r1[0:3*INSTR_DEPTH-1];
  reg [WORD_W-1:0] entry_inverse01[0:INSTR_DEPTH-1];
  reg [WORD_W-1:0] entry_inverse012[0:INSTR_DEPTH-1];
  reg [WORD_W-1:0] entry_inverse1[0:INSTR_DEPTH-1];
  reg [WORD_W-1:0] entry_radix01[0:INSTR_DEPTH-1];
  reg [WORD_W-1:0] entry_product[0:INSTR_DEPTH-1];

  reg [ID_W-1:0] alloc_id_reg;
  reg [ID_W-1:0] setup_id_reg;
  reg [ID_W-1:0] done_id_reg;
  reg [USED_W-1:0] used_reg;
  reg running_reg;

  always @(posedge clk) begin
    running_reg <= !rst;
  end

  // issue and decode
  reg i0_valid_reg;
  reg [ID_W-1:0] i0_id_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DBF_INSTR_W-1:0] i0_instr_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`DBF_SLOT_W-1:0] i0_slot_reg;
  reg i0_chain_in_reg;
  reg i0_chain_out_reg;

  wire issue_take = s_issue_valid && s_issue_ready;
  wire done_take = m_done_valid && m_done_ready;

  assign s_issue_ready = running_reg && (used_reg != INSTR_DEPTH[USED_W-1:0]);

  always @(posedge clk) begin
    if (rst) begin
      i0_valid_reg <= 1'b0;
      alloc_id_reg <= {ID_W{1'b0}};
      used_reg <= {USED_W{1'b0}};
    end else begin
      i0_valid_reg <= issue_take;
      if (issue_take) begin
        alloc_id_reg <= alloc_id_reg + 1'b1;
      end
      used_reg <= used_reg + {{USED_W - 1{1'b0}}, issue_take} - {{USED_W - 1{1'b0}}, done_take};
    end
  end

  always @(posedge clk) begin
    if (issue_take) begin
      i0_id_reg <= alloc_id_reg;
      i0_instr_reg <= s_issue_instr;
      i0_slot_reg <= s_issue_slot;
      i0_chain_in_reg <= s_issue_chain_in;
      i0_chain_out_reg <= s_issue_chain_out;
    end
  end

  // m is the smallest integer with 31 m > 2 beta + log2 N + 1
  wire [`DBF_OP_W-1:0] i0_opcode = i0_instr_reg[`DBF_F_OPCODE];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W-1:0] i0_imm = i0_instr_reg[`DBF_F_IMM];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [5:0] i0_beta = i0_imm[5:0];
  wire [`DBF_LOGN_W-1:0] i0_logn = i0_instr_reg[`DBF_F_LOGN];
  wire [`DBF_LOGN_W-1:0] i0_row_shift = i0_logn - LOG_L[`DBF_LOGN_W-1:0];
  wire [7:0] i0_bits = {1'b0, i0_beta, 1'b0} + {3'b000, i0_logn} + 8'd1;
  wire [1:0] i0_m = (i0_bits < 8'd31) ? 2'd1 : (i0_bits < 8'd62) ? 2'd2 : 2'd3;
  wire i0_chained = i0_chain_in_reg || i0_chain_out_reg;

  // buffer bits above the row space are zero after decode
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [ROW_W-1:0] buffer_row;
    input [`DBF_BUF_W-1:0] buffer;
    begin
      buffer_row = {buffer[ROW_W-BUF_SHIFT-1:0], {BUF_SHIFT{1'b0}}};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (i0_valid_reg) begin
      entry_recover[i0_id_reg] <= (i0_opcode == `DBF_OP_P2RECOVER);
      entry_known[i0_id_reg] <= (i0_opcode == `DBF_OP_P2LIFT) || (i0_opcode == `DBF_OP_P2RECOVER);
      entry_beta_bad[i0_id_reg] <= (i0_beta > 6'd31);
      entry_chain_bad[i0_id_reg] <= i0_chained && ((i0_m != 2'd1) || (i0_beta == 6'd0));
      entry_chain_in[i0_id_reg] <= i0_chain_in_reg;
      entry_chain_out[i0_id_reg] <= i0_chain_out_reg;
      entry_slot[i0_id_reg] <= i0_slot_reg;
      entry_mod[i0_id_reg] <= i0_instr_reg[`DBF_F_MOD];
      entry_m[i0_id_reg] <= i0_m;
      entry_beta[i0_id_reg] <= i0_beta[4:0];
      entry_beta_zero[i0_id_reg] <= (i0_beta == 6'd0);
      entry_src_row[i0_id_reg] <= buffer_row(i0_instr_reg[`DBF_F_SRC0]);
      entry_dst_row[i0_id_reg] <= buffer_row(i0_instr_reg[`DBF_F_DST0]);
      entry_row_shift[i0_id_reg] <= i0_row_shift[SHIFT_W-1:0];
      entry_last_row[i0_id_reg] <= {LOG_L{1'b1}} >> (LOG_L[`DBF_LOGN_W-1:0] - i0_row_shift);
    end
  end

  // setup engine, one instruction ahead of the reader where it can be
  wire setup_idle;
  wire setup_done;
  wire setup_loaded;
  wire [3*WORD_W-1:0] setup_q;
  wire [3*WORD_W-1:0] setup_q_inv;
  wire [3*WORD_W-1:0] setup_r1;
  wire [WORD_W-1:0] setup_inverse01;
  wire [WORD_W-1:0] setup_inverse012;
  wire [WORD_W-1:0] setup_inverse1;
  wire [WORD_W-1:0] setup_radix01;
  wire [WORD_W-1:0] setup_product;
  reg setup_busy_reg;

  wire setup_start = entry_setup_todo_reg[setup_id_reg] && !setup_busy_reg && setup_idle;

  dbf_p2u_setup u_setup (
      .clk(clk),
      .rst(rst),
      .start(setup_start),
      .start_mod(entry_mod[setup_id_reg]),
      .start_m(entry_m[setup_id_reg]),
      .start_recover(entry_recover[setup_id_reg]),
      .idle(setup_idle),
      .done(setup_done),
      .lookup_index(lookup_index),
      .lookup_q(lookup_q),
      .lookup_q_inv_neg(lookup_q_inv_neg),
      .lookup_r2(lookup_r2),
      .lookup_loaded(lookup_loaded),
      .loaded(setup_loaded),
      .q(setup_q),
      .q_inv_neg(setup_q_inv),
      .r1(setup_r1),
      .inverse01(setup_inverse01),
      .inverse012(setup_inverse012),
      .inverse1(setup_inverse1),
      .radix01(setup_radix01),
      .product(setup_product)
  );

  // decode checks in the order of the status table
  reg [`DBF_STATUS_W-1:0] setup_status;

  always @(*) begin
    setup_status = `DBF_ST_OK;
    if (!entry_known[setup_id_reg]) begin
      setup_status = `DBF_ST_ILLEGAL_OPCODE;
    end else if (!setup_loaded) begin
      setup_status = `DBF_ST_MOD_NOT_LOADED;
    end else if (entry_beta_bad[setup_id_reg]) begin
      setup_status = `DBF_ST_BETA_RANGE;
    end else if (entry_chain_bad[setup_id_reg]) begin
      setup_status = `DBF_ST_CHAIN;
    end
  end

  wire setup_error = (setup_status != `DBF_ST_OK);
  wire setup_chained = entry_chain_in[setup_id_reg] || entry_chain_out[setup_id_reg];

  always @(posedge clk) begin
    if (rst) begin
      setup_busy_reg <= 1'b0;
      setup_id_reg   <= {ID_W{1'b0}};
    end else begin
      if (setup_start) begin
        setup_busy_reg <= 1'b1;
      end else if (setup_done) begin
        setup_busy_reg <= 1'b0;
        setup_id_reg   <= setup_id_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (setup_done) begin
      entry_status[setup_id_reg] <= setup_status;
      entry_error[setup_id_reg] <= setup_error;
      entry_skip[setup_id_reg] <= !setup_chained && (setup_error || entry_beta_zero[setup_id_reg]);
      for (i = 0; i < 3; i = i + 1) begin
        entry_q[3*setup_id_reg+i] <= setup_q[i*WORD_W+:WORD_W];
        entry_q_inv[3*setup_id_reg+i] <= setup_q_inv[i*WORD_W+:WORD_W];
        entry_r1[3*setup_id_reg+i] <= setup_r1[i*WORD_W+:WORD_W];
      end
      entry_inverse01[setup_id_reg] <= setup_inverse01;
      entry_inverse012[setup_id_reg] <= setup_inverse012;
      entry_inverse1[setup_id_reg] <= setup_inverse1;
      entry_radix01[setup_id_reg] <= setup_radix01;
      entry_product[setup_id_reg] <= setup_product;
    end
  end

  // element reads and operand queue
  wire [ID_W-1:0] read_id;
  wire read_skip;
  wire read_instr_done;
  wire operand_valid;
  wire operand_pop;
  wire [ELEMENT_W-1:0] operand_tag;
  wire [DATA_W-1:0] operand_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // observed by the bound checker
  wire tag_oldest_valid;
  wire operand_in_ready;
  wire direct_push;
  /* verilator lint_on UNUSEDSIGNAL */

  dbf_p2u_reader #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH),
      .ID_W(ID_W),
      .ELEMENT_W(ELEMENT_W),
      .OPERAND_DEPTH(OPERAND_DEPTH)
  ) u_reader (
      .clk(clk),
      .rst(rst),
      .running(running_reg),
      .read_id(read_id),
      .read_active(entry_read_todo_reg[read_id]),
      .read_skip_flag(entry_skip[read_id]),
      .read_recover(entry_recover[read_id]),
      .read_chain_in(entry_chain_in[read_id]),
      .read_chain_out(entry_chain_out[read_id]),
      .read_error(entry_error[read_id]),
      .read_m(entry_m[read_id]),
      .read_last_row(entry_last_row[read_id]),
      .read_src_row(entry_src_row[read_id]),
      .read_row_shift(entry_row_shift[read_id]),
      .read_skip(read_skip),
      .read_instr_done(read_instr_done),
      .m_rd_req_valid(m_rd_req_valid),
      .m_rd_req_ready(m_rd_req_ready),
      .m_rd_req_row(m_rd_req_row),
      .m_rd_req_mode(m_rd_req_mode),
      .m_rd_req_k(m_rd_req_k),
      .m_rd_req_c(m_rd_req_c),
      .m_rd_req_boost(m_rd_req_boost),
      .s_rd_rsp_valid(s_rd_rsp_valid),
      .s_rd_rsp_data(s_rd_rsp_data),
      .s_chain_valid(s_chain_valid),
      .s_chain_ready(s_chain_ready),
      .s_chain_data(s_chain_data),
      .m_operand_valid(operand_valid),
      .m_operand_ready(operand_pop),
      .m_operand_tag(operand_tag),
      .m_operand_data(operand_data),
      .tag_oldest_valid(tag_oldest_valid),
      .operand_in_ready(operand_in_ready),
      .direct_push(direct_push)
  );

  // beat assembly and fire, a lift beat once for each of its limbs
  wire advance;
  reg beat_complete_reg;
  reg [ID_W-1:0] beat_id_reg;
  reg [1:0] beat_limb_reg;
  reg [1:0] beat_last_limb_reg;
  reg [LOG_L-1:0] beat_row_reg;
  reg beat_final_reg;

  wire [1:0] operand_slot = operand_tag[ELEMENT_W-1-:2];
  wire operand_last_slot = operand_tag[ELEMENT_W-3];
  wire beat_repeat = (beat_limb_reg != beat_last_limb_reg);
  wire fire = beat_complete_reg && advance;
  wire fire_last = fire && !beat_repeat;
  assign operand_pop = operand_valid && (!beat_complete_reg || fire_last);
  wire [2:0] load_slot = operand_pop ? (3'b001 << operand_slot) : 3'b000;
  wire [ROW_TAG_W-1:0] beat_tag = {
    beat_id_reg, beat_limb_reg, beat_row_reg, beat_final_reg && !beat_repeat
  };

  always @(posedge clk) begin
    if (rst) begin
      beat_complete_reg <= 1'b0;
    end else if (operand_pop && operand_last_slot) begin
      beat_complete_reg <= 1'b1;
    end else if (fire_last) begin
      beat_complete_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (operand_pop && operand_last_slot) begin
      beat_limb_reg <= 2'd0;
    end else if (fire && beat_repeat) begin
      beat_limb_reg <= beat_limb_reg + 1'b1;
    end
  end

  // the centering constants feed stage 0 itself, so they are taken with the beat
  wire [ID_W-1:0] operand_id = operand_tag[ROW_TAG_W-1-:ID_W];
  wire [31:0] operand_full = 32'd1 << entry_beta[operand_id];
  reg beat_lift_reg;
  reg [WORD_W-1:0] beat_half_reg;
  reg [WORD_W-1:0] beat_full_reg;
  reg [WORD_W-1:0] beat_mask_reg;

  always @(posedge clk) begin
    if (operand_pop && operand_last_slot) begin
      beat_id_reg <= operand_id;
      beat_last_limb_reg <= operand_tag[LOG_L+2:LOG_L+1];
      beat_row_reg <= operand_tag[LOG_L:1];
      beat_final_reg <= operand_tag[0];
      beat_lift_reg <= !entry_recover[operand_id];
      beat_half_reg <= {1'b0, operand_full[WORD_W-1:1]};
      beat_full_reg <= operand_full;
      beat_mask_reg <= operand_full - 1'b1;
    end
  end

  // pipeline tags, one per lane register stage
  reg [PIPE_STAGES-1:0] stage_valid_reg;
  reg [ROW_TAG_W-1:0] stage_tag_reg[0:PIPE_STAGES-1];
  reg pipe_busy_reg;
  wire pipe_enable = advance && pipe_busy_reg;

  always @(posedge clk) begin
    if (rst) begin
      pipe_busy_reg   <= 1'b0;
      stage_valid_reg <= {PIPE_STAGES{1'b0}};
    end else begin
      pipe_busy_reg <= (used_reg != {USED_W{1'b0}}) || (stage_valid_reg != {PIPE_STAGES{1'b0}});
      if (pipe_enable) begin
        stage_valid_reg <= {stage_valid_reg[PIPE_STAGES-2:0], fire};
      end
    end
  end

  always @(posedge clk) begin
    if (pipe_enable) begin
      stage_tag_reg[0] <= beat_tag;
      for (i = 1; i < PIPE_STAGES; i = i + 1) begin
        stage_tag_reg[i] <= stage_tag_reg[i-1];
      end
    end
  end

  // constants of a beat, from its entry and limb
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [ID_W-1:0] tag_id;
    input [ROW_TAG_W-1:0] tag;
    begin
      tag_id = tag[ROW_TAG_W-1-:ID_W];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [ID_W-1:0] fire_id = beat_id_reg;
  wire [1:0] fire_limb = beat_limb_reg;
  wire fire_lift = !entry_recover[fire_id];
  wire [1:0] fire_m = entry_m[fire_id];
  wire [1:0] fire_a_index = fire_lift ? fire_limb : (fire_m == 2'd1) ? 2'd0 : 2'd1;
  wire [1:0] fire_b_index = (fire_m == 2'd3) ? 2'd2 : 2'd0;

  reg [WORD_W-1:0] l0_a_constant_reg;
  reg [WORD_W-1:0] l0_a_q_reg;
  reg [WORD_W-1:0] l0_a_q_inv_reg;
  reg [WORD_W-1:0] l0_b_constant_reg;
  reg [WORD_W-1:0] l0_b_q_reg;
  reg [WORD_W-1:0] l0_b_q_inv_reg;
  reg [1:0] l0_a_index_reg[0:SIGN_STAGE-1];
  reg [1:0] l0_b_index_reg[0:SUB_STAGE-1];

  always @(posedge clk) begin
    if (fire) begin
      l0_a_constant_reg <= fire_lift ? entry_r1[3*fire_id+fire_limb] : entry_inverse01[fire_id];
      l0_a_q_reg <= entry_q[3*fire_id+fire_a_index];
      l0_a_q_inv_reg <= entry_q_inv[3*fire_id+fire_a_index];
      l0_b_constant_reg <= fire_lift ? {WORD_W{1'b0}} : entry_inverse012[fire_id];
      l0_b_q_reg <= entry_q[3*fire_id+fire_b_index];
      l0_b_q_inv_reg <= entry_q_inv[3*fire_id+fire_b_index];
    end
    if (pipe_enable) begin
      l0_a_index_reg[0] <= fire_a_index;
      l0_b_index_reg[0] <= fire_b_index;
      for (i = 1; i < SIGN_STAGE; i = i + 1) begin
        l0_a_index_reg[i] <= l0_a_index_reg[i-1];
      end
      for (i = 1; i < SUB_STAGE; i = i + 1) begin
        l0_b_index_reg[i] <= l0_b_index_reg[i-1];
      end
    end
  end

  // later stages take their constants as the beat moves in
  wire [ID_W-1:0] sign_id = tag_id(stage_tag_reg[SIGN_STAGE-1]);
  wire [ID_W-1:0] digit_id = tag_id(stage_tag_reg[DIGIT_STAGE-1]);
  wire [ID_W-1:0] sub_id = tag_id(stage_tag_reg[SUB_STAGE-1]);
  wire [ID_W-1:0] high_id = tag_id(stage_tag_reg[HIGH_STAGE-1]);
  wire [ID_W-1:0] sum_id = tag_id(stage_tag_reg[SUM_STAGE-1]);
  wire digit_lift = !entry_recover[digit_id];
  wire high_lift = !entry_recover[high_id];
  wire sum_lift = !entry_recover[sum_id];
  wire [1:0] digit_m = entry_m[digit_id];
  wire [1:0] high_m = entry_m[high_id];
  wire [31:0] sum_full = 32'd1 << entry_beta[sum_id];

  reg [WORD_W-1:0] l8_a_q_reg;
  reg [WORD_W-1:0] l8_b_q_reg;
  reg [WORD_W-1:0] l9_c_constant_reg;
  reg [WORD_W-1:0] l9_c_q_reg;
  reg [WORD_W-1:0] l9_c_q_inv_reg;
  reg [WORD_W-1:0] l9_radix0_reg;
  reg [WORD_W-1:0] l9_half0_reg;
  reg [WORD_W-1:0] l9_half1_reg;
  reg [WORD_W-1:0] l17_c_q_reg;
  reg [WORD_W-1:0] l18_radix01_reg;
  reg [WORD_W-1:0] l18_half2_reg;
  reg [WORD_W-1:0] l22_product_reg;
  reg [WORD_W-1:0] l22_mask_reg;

  always @(posedge clk) begin
    if (pipe_enable) begin
      l8_a_q_reg <= entry_q[3*sign_id+l0_a_index_reg[SIGN_STAGE-1]];
      l8_b_q_reg <= entry_q[3*sign_id+l0_b_index_reg[SIGN_STAGE-1]];
      l9_c_constant_reg <= digit_lift ? {WORD_W{1'b0}} : entry_inverse1[digit_id];
      l9_c_q_reg <= entry_q[3*digit_id+l0_b_index_reg[DIGIT_STAGE-1]];
      l9_c_q_inv_reg <= entry_q_inv[3*digit_id+l0_b_index_reg[DIGIT_STAGE-1]];
      l9_radix0_reg <= digit_lift ? {{WORD_W - 1{1'b0}}, 1'b1} : entry_q[3*digit_id];
      l9_half0_reg <= {1'b0, entry_q[3*digit_id][WORD_W-1:1]};
      l9_half1_reg <= (digit_lift || digit_m == 2'd1) ? {WORD_W{1'b0}} :
          {1'b0, entry_q[3*digit_id+1][WORD_W-1:1]};
      l17_c_q_reg <= entry_q[3*sub_id+l0_b_index_reg[SUB_STAGE-1]];
      l18_radix01_reg <= high_lift ? {WORD_W{1'b0}} : entry_radix01[high_id];
      l18_half2_reg <= (high_lift || high_m != 2'd3) ? {WORD_W{1'b0}} :
          {1'b0, entry_q[3*high_id+2][WORD_W-1:1]};
      l22_product_reg <= sum_lift ? {WORD_W{1'b0}} : entry_product[sum_id];
      l22_mask_reg <= sum_lift ? {WORD_W{1'b1}} : sum_full - 1'b1;
    end
  end

  // lane inputs of this cycle, constants in lane port order
  wire [CONTROL_W-1:0] lane_control = {pipe_enable, fire, load_slot};
  wire [CONSTANT_W-1:0] lane_constant = {
    beat_lift_reg,
    beat_half_reg,
    beat_full_reg,
    beat_mask_reg,
    l0_a_constant_reg,
    l0_a_q_reg,
    l0_a_q_inv_reg,
    l0_b_constant_reg,
    l0_b_q_reg,
    l0_b_q_inv_reg,
    l8_a_q_reg,
    l8_b_q_reg,
    l9_c_constant_reg,
    l9_c_q_reg,
    l9_c_q_inv_reg,
    l9_radix0_reg,
    l9_half0_reg,
    l9_half1_reg,
    l17_c_q_reg,
    l18_radix01_reg,
    l18_half2_reg,
    l22_product_reg,
    l22_mask_reg
  };

  wire [DATA_W-1:0] lane_result;

  dbf_p2u_lanes #(
      .LANES(LANES),
      .CONTROL_W(CONTROL_W),
      .CONSTANT_W(CONSTANT_W)
  ) u_lanes (
      .clk(clk),
      .rst(rst),
      .control(lane_control),
      .constants(lane_constant),
      .load_data(operand_data),
      .result(lane_result)
  );

  // result queue and write-back
  wire [ID_W-1:0] out_id;
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] out_limb;
  /* verilator lint_on UNUSEDSIGNAL */
  wire out_finished;
  wire [ID_W-1:0] chain_id;
  wire chain_finished;

  dbf_p2u_writer #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH),
      .LOG_L(LOG_L),
      .ROW_W(ROW_W),
      .DATA_W(DATA_W),
      .ID_W(ID_W),
      .SHIFT_W(SHIFT_W),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_writer (
      .clk(clk),
      .rst(rst),
      .pipe_enable(pipe_enable),
      .final_valid(stage_valid_reg[FINAL_STAGE]),
      .final_tag(stage_tag_reg[FINAL_STAGE]),
      .lane_result(lane_result),
      .advance(advance),
      .out_id(out_id),
      .out_limb(out_limb),
      .out_to_chain(entry_chain_out[out_id]),
      .out_error(entry_error[out_id]),
      .out_dst_row(entry_dst_row[out_id]),
      .out_row_shift(entry_row_shift[out_id]),
      .out_finished(out_finished),
      .chain_id(chain_id),
      .chain_finished(chain_finished),
      .m_wr_req_valid(m_wr_req_valid),
      .m_wr_req_ready(m_wr_req_ready),
      .m_wr_req_row(m_wr_req_row),
      .m_wr_req_mode(m_wr_req_mode),
      .m_wr_req_k(m_wr_req_k),
      .m_wr_req_c(m_wr_req_c),
      .m_wr_req_mask(m_wr_req_mask),
      .m_wr_req_data(m_wr_req_data),
      .m_chain_valid(m_chain_valid),
      .m_chain_ready(m_chain_ready),
      .m_chain_data(m_chain_data),
      .m_chain_last(m_chain_last)
  );

  // instruction flags and done reports, in issue order
  assign m_done_valid  = entry_finished_reg[done_id_reg];
  assign m_done_slot   = entry_slot[done_id_reg];
  assign m_done_status = entry_status[done_id_reg];

  always @(posedge clk) begin
    if (rst) begin
      entry_setup_todo_reg <= {INSTR_DEPTH{1'b0}};
      entry_read_todo_reg <= {INSTR_DEPTH{1'b0}};
      entry_finished_reg <= {INSTR_DEPTH{1'b0}};
      done_id_reg <= {ID_W{1'b0}};
    end else begin
      if (i0_valid_reg) begin
        entry_setup_todo_reg[i0_id_reg] <= 1'b1;
      end
      if (setup_start) begin
        entry_setup_todo_reg[setup_id_reg] <= 1'b0;
      end
      if (setup_done) begin
        entry_read_todo_reg[setup_id_reg] <= 1'b1;
      end
      if (read_instr_done) begin
        entry_read_todo_reg[read_id] <= 1'b0;
      end
      if (read_skip) begin
        entry_finished_reg[read_id] <= 1'b1;
      end
      if (out_finished) begin
        entry_finished_reg[out_id] <= 1'b1;
      end
      if (chain_finished) begin
        entry_finished_reg[chain_id] <= 1'b1;
      end
      if (done_take) begin
        entry_finished_reg[done_id_reg] <= 1'b0;
        done_id_reg <= done_id_reg + 1'b1;
      end
    end
  end

endmodule
