`include "dbf_defs.vh"

module dbf_ewu #(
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
    input  wire [ `DBF_INSTR_W-1:0] s_issue_instr,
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
    output wire              m_wake,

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
    input  wire [     `DBF_WORD_W-1:0] lookup_mu,
    input  wire                        lookup_loaded
);

  localparam WORD_W = `DBF_WORD_W;
  localparam SLOTS = 5;
  localparam SLOT_W = 3;
  localparam INSTR_DEPTH = 8;
  localparam ID_W = 3;
  localparam USED_W = ID_W + 1;
  localparam RD_LATENCY = `DBF_SPM_RD_LATENCY;
  localparam OPERAND_DEPTH = RD_LATENCY + 5;
  localparam OUT_DEPTH = 4;
  localparam CONTROL_W = 2 + 2 * SLOTS;
  localparam SELECT_W = 6;
  localparam PIPE_STAGES = 1 + `DBF_BARRETT_LATENCY;
  localparam FINAL_STAGE = PIPE_STAGES - 1;
  localparam [`DBF_WORD_W-1:0] CONSTANT_ONE = 1;
  localparam BUF_SHIFT = LOG_L - 3;

  // operand slots, in scratchpad read order
  localparam SLOT_A = 0;
  localparam SLOT_B = 1;
  localparam SLOT_D0 = 2;
  localparam SLOT_C = 3;
  localparam SLOT_D1 = 4;
  localparam [SLOTS-1:0] MASK_A = 5'b00001;
  localparam [SLOTS-1:0] MASK_AB = 5'b00011;
  localparam [SLOTS-1:0] MASK_ABC = 5'b01011;
  localparam [SLOTS-1:0] MASK_ALL = 5'b11111;
  localparam [SLOTS-1:0] MASK_KSIP_BEAT0 = 5'b00011;
  localparam [SLOTS-1:0] MASK_KSIP_BEAT1 = 5'b01001;
  localparam [SLOTS-1:0] MASK_D0 = 5'b00100;
  localparam [SLOTS-1:0] MASK_D1 = 5'b10000;
  localparam [SLOTS-1:0] CLEAR_KSIP_BEAT0 = 5'b00110;
  localparam [SLOTS-1:0] CLEAR_KSIP_BEAT1 = 5'b11001;

  // internal operation codes
  localparam OP_W = 3;
  localparam [OP_W-1:0] OP_ADD = 3'd0;
  localparam [OP_W-1:0] OP_SUB = 3'd1;
  localparam [OP_W-1:0] OP_MUL = 3'd2;
  localparam [OP_W-1:0] OP_MAC = 3'd3;
  localparam [OP_W-1:0] OP_SMUL = 3'd4;
  localparam [OP_W-1:0] OP_RESCALE = 3'd5;
  localparam [OP_W-1:0] OP_KSIP = 3'd6;

  // lane operand selects
  localparam X_A = 1'b0;
  localparam X_SUM = 1'b1;

  localparam [1:0] Y_B = 2'd0;
  localparam [1:0] Y_C = 2'd1;
  localparam [1:0] Y_CONSTANT = 2'd2;

  localparam [1:0] Z_ZERO = 2'd0;
  localparam [1:0] Z_C = 2'd1;
  localparam [1:0] Z_D0 = 2'd2;
  localparam [1:0] Z_D1 = 2'd3;

  // instruction table
  reg [INSTR_DEPTH-1:0] entry_read_todo_reg;
  reg [INSTR_DEPTH-1:0] entry_fire_todo_reg;
  reg [INSTR_DEPTH-1:0] entry_finished_reg;

  reg [OP_W-1:0] entry_op[0:INSTR_DEPTH-1];
  reg entry_acc[0:INSTR_DEPTH-1];
  reg entry_chain_in[0:INSTR_DEPTH-1];
  reg entry_chain_out[0:INSTR_DEPTH-1];
  reg [SLOT_W-1:0] entry_chain_slot[0:INSTR_DEPTH-1];
  reg entry_error[0:INSTR_DEPTH-1];
  reg [`DBF_STATUS_W-1:0] entry_status[0:INSTR_DEPTH-1];
  reg [`DBF_SLOT_W-1:0] entry_slot[0:INSTR_DEPTH-1];
  reg [LOG_L-1:0] entry_last_row[0:INSTR_DEPTH-1];
  reg [SLOTS-1:0] entry_read_mask[0:INSTR_DEPTH-1];
  reg [SLOTS-1:0] entry_need0[0:INSTR_DEPTH-1];
  reg [SLOTS-1:0] entry_need1[0:INSTR_DEPTH-1];
  reg entry_two_beats[0:INSTR_DEPTH-1];
  reg [SLOTS*ROW_W-1:0] entry_base[0:INSTR_DEPTH-1];
  reg [WORD_W-1:0] entry_q[0:INSTR_DEPTH-1];
  reg [WORD_W-1:0] entry_mu[0:INSTR_DEPTH-1];
  reg [WORD_W-1:0] entry_constant[0:INSTR_DEPTH-1];
  reg [WORD_W-1:0] entry_offset_low[0:INSTR_DEPTH-1];
  reg [WORD_W-1:0] entry_offset_high[0:INSTR_DEPTH-1];

  reg [ID_W-1:0] alloc_id_reg;
  reg [ID_W-1:0] done_id_reg;
  reg [USED_W-1:0] used_reg;
  reg running_reg;

  always @(posedge clk) begin
    running_reg <= !rst;
  end

  // issue and modulus lookup
  reg i0_valid_reg;
  reg i0_phase_reg;
  reg [ID_W-1:0] i0_id_reg;
  reg [`DBF_INSTR_W-1:0] i0_instr_reg;
  reg [`DBF_SLOT_W-1:0] i0_slot_reg;
  reg i0_chain_in_reg;
  reg i0_chain_out_reg;
  reg [WORD_W-1:0] drop_modulus_reg;

  reg i1_valid_reg;
  reg [ID_W-1:0] i1_id_reg;
  // only the fields of the element-wise opcodes are read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DBF_INSTR_W-1:0] i1_instr_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`DBF_SLOT_W-1:0] i1_slot_reg;
  reg i1_chain_in_reg;
  reg i1_chain_out_reg;

  // rescale looks up the dropped modulus first, then MOD
  wire i0_rescale = (i0_instr_reg[`DBF_F_OPCODE] == `DBF_OP_RESCALE);
  wire i0_leaving = i0_valid_reg && (!i0_rescale || i0_phase_reg);
  wire issue_take = s_issue_valid && s_issue_ready;
  wire done_take = m_done_valid && m_done_ready;

  assign s_issue_ready = running_reg && (used_reg != INSTR_DEPTH[USED_W-1:0])
      && (!i0_valid_reg || i0_leaving);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W-1:0] i0_aux = i0_instr_reg[`DBF_F_AUX];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`DBF_MOD_INDEX_W-1:0] i0_drop_index = i0_aux[`DBF_MOD_INDEX_W-1:0];

  assign lookup_index = (i0_rescale && !i0_phase_reg) ? i0_drop_index : i0_instr_reg[`DBF_F_MOD];

  always @(posedge clk) begin
    if (rst) begin
      i0_valid_reg <= 1'b0;
      i0_phase_reg <= 1'b0;
      i1_valid_reg <= 1'b0;
      alloc_id_reg <= {ID_W{1'b0}};
      used_reg <= {USED_W{1'b0}};
    end else begin
      if (issue_take) begin
        i0_valid_reg <= 1'b1;
        i0_phase_reg <= 1'b0;
        alloc_id_reg <= alloc_id_reg + 1'b1;
      end else if (i0_leaving) begin
        i0_valid_reg <= 1'b0;
      end else if (i0_valid_reg) begin
        i0_phase_reg <= 1'b1;
      end
      i1_valid_reg <= i0_leaving;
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
    if (i0_valid_reg && i0_rescale && i0_phase_reg) begin
      drop_modulus_reg <= lookup_q;
    end
    if (i0_leaving) begin
      i1_id_reg <= i0_id_reg;
      i1_instr_reg <= i0_instr_reg;
      i1_slot_reg <= i0_slot_reg;
      i1_chain_in_reg <= i0_chain_in_reg;
      i1_chain_out_reg <= i0_chain_out_reg;
    end
  end

  // decode with the looked-up modulus
  wire [`DBF_OP_W-1:0] i1_opcode = i1_instr_reg[`DBF_F_OPCODE];
  wire i1_acc = i1_instr_reg[`DBF_F_ACC];
  wire [1:0] i1_csel = i1_instr_reg[`DBF_F_CSEL];
  wire [WORD_W-1:0] i1_imm = i1_instr_reg[`DBF_F_IMM];
  wire [`DBF_LOGN_W-1:0] i1_row_shift = i1_instr_reg[`DBF_F_LOGN] - LOG_L[`DBF_LOGN_W-1:0];

  reg [OP_W-1:0] i1_op;
  reg i1_known;
  reg i1_uses_imm;
  reg [SLOTS-1:0] i1_op_mask;
  reg [SLOT_W-1:0] i1_chain_slot;
  reg [SLOTS-1:0] i1_chain_mask;
  reg [`DBF_STATUS_W-1:0] i1_status;
  reg i1_error;
  reg [SLOTS-1:0] i1_need0;
  reg [SLOTS-1:0] i1_need1;
  reg [LOG_L-1:0] i1_last_row;
  reg [WORD_W-1:0] i1_q_multiple;
  reg [WORD_W-1:0] i1_offset_low;
  reg [WORD_W-1:0] i1_offset_high;

  always @(*) begin
    i1_known = 1'b1;
    i1_uses_imm = 1'b0;
    i1_op = OP_ADD;
    i1_op_mask = MASK_AB;
    case (i1_opcode)
      `DBF_OP_ADD: i1_op = OP_ADD;
      `DBF_OP_SUB: i1_op = OP_SUB;
      `DBF_OP_MUL: i1_op = OP_MUL;
      `DBF_OP_MAC: begin
        i1_op = OP_MAC;
        i1_op_mask = MASK_ABC;
      end
      `DBF_OP_SMUL: begin
        i1_op = OP_SMUL;
        i1_op_mask = MASK_A;
        i1_uses_imm = 1'b1;
      end
      `DBF_OP_RESCALE: begin
        i1_op = OP_RESCALE;
        i1_uses_imm = 1'b1;
      end
      `DBF_OP_KSIP: begin
        i1_op = OP_KSIP;
        i1_op_mask = i1_acc ? MASK_ALL : MASK_ABC;
      end
      default: i1_known = 1'b0;
    endcase

    case (i1_csel)
      `DBF_CSEL_SRC0: i1_chain_slot = SLOT_A[SLOT_W-1:0];
      `DBF_CSEL_SRC1: i1_chain_slot = SLOT_B[SLOT_W-1:0];
      default: i1_chain_slot = SLOT_C[SLOT_W-1:0];
    endcase
    i1_chain_mask = i1_chain_in_reg ? (MASK_A << i1_chain_slot) : {SLOTS{1'b0}};

    i1_status = `DBF_ST_OK;
    if (!i1_known) begin
      i1_status = `DBF_ST_ILLEGAL_OPCODE;
    end else if (!lookup_loaded) begin
      i1_status = `DBF_ST_MOD_NOT_LOADED;
    end else if (i1_uses_imm && (i1_imm >= lookup_q)) begin
      i1_status = `DBF_ST_ILLEGAL_FIELD;
    end
    i1_error = (i1_status != `DBF_ST_OK);

    // a failed instruction still moves every row of its chained streams
    if (i1_error) begin
      i1_need0 = i1_chain_mask;
      i1_need1 = i1_chain_mask;
    end else if (i1_op == OP_KSIP) begin
      // The first beat also waits for a chained c. It writes DST0, which may
      // be a buffer the producer has not finished reading.
      i1_need0 = MASK_KSIP_BEAT0 | i1_chain_mask | (i1_acc ? MASK_D0 : {SLOTS{1'b0}});
      i1_need1 = MASK_KSIP_BEAT1 | (i1_acc ? MASK_D1 : {SLOTS{1'b0}});
    end else begin
      i1_need0 = i1_op_mask;
      i1_need1 = i1_op_mask;
    end

    i1_last_row = {LOG_L{1'b1}} >> (LOG_L[`DBF_LOGN_W-1:0] - i1_row_shift);
  end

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
    if (i1_valid_reg) begin
      entry_op[i1_id_reg] <= i1_op;
      entry_acc[i1_id_reg] <= i1_acc;
      entry_chain_in[i1_id_reg] <= i1_chain_in_reg;
      entry_chain_out[i1_id_reg] <= i1_chain_out_reg;
      entry_chain_slot[i1_id_reg] <= i1_chain_slot;
      entry_error[i1_id_reg] <= i1_error;
      entry_status[i1_id_reg] <= i1_status;
      entry_slot[i1_id_reg] <= i1_slot_reg;
      entry_last_row[i1_id_reg] <= i1_last_row;
      entry_read_mask[i1_id_reg] <= i1_error ? {SLOTS{1'b0}} : (i1_op_mask & ~i1_chain_mask);
      entry_need0[i1_id_reg] <= i1_need0;
      entry_need1[i1_id_reg] <= i1_need1;
      entry_two_beats[i1_id_reg] <= !i1_error && (i1_op == OP_KSIP);
      entry_base[i1_id_reg] <= {
        buffer_row(i1_instr_reg[`DBF_F_DST1]),
        buffer_row(i1_instr_reg[`DBF_F_SRC2]),
        buffer_row(i1_instr_reg[`DBF_F_DST0]),
        buffer_row(i1_instr_reg[`DBF_F_SRC1]),
        buffer_row(i1_instr_reg[`DBF_F_SRC0])
      };
      entry_q[i1_id_reg] <= lookup_q;
      entry_mu[i1_id_reg] <= lookup_mu;
      entry_constant[i1_id_reg] <= i1_uses_imm ? i1_imm : CONSTANT_ONE;
      entry_offset_low[i1_id_reg] <= i1_offset_low;
      entry_offset_high[i1_id_reg] <= i1_offset_high;
    end
  end

  // scratchpad reads
  wire [ID_W-1:0] read_id;
  wire read_instr_done;
  wire operand_valid;
  wire operand_pop;
  wire [SLOT_W-1:0] operand_slot;
  wire [ID_W-1:0] operand_id;
  wire [DATA_W-1:0] operand_data;
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire tag_oldest_valid;
  wire operand_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  dbf_ewu_reader #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH),
      .LOG_L(LOG_L),
      .ROW_W(ROW_W),
      .DATA_W(DATA_W),
      .ID_W(ID_W),
      .SLOTS(SLOTS),
      .SLOT_W(SLOT_W),
      .OPERAND_DEPTH(OPERAND_DEPTH)
  ) u_reader (
      .clk(clk),
      .rst(rst),
      .read_id(read_id),
      .read_active(entry_read_todo_reg[read_id]),
      .read_mask(entry_read_mask[read_id]),
      .read_last_row(entry_last_row[read_id]),
      .read_bases(entry_base[read_id]),
      .read_boost(entry_chain_in[read_id]),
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
      .m_operand_valid(operand_valid),
      .m_operand_ready(operand_pop),
      .m_operand_slot(operand_slot),
      .m_operand_id(operand_id),
      .m_operand_data(operand_data),
      .tag_oldest_valid(tag_oldest_valid),
      .operand_in_ready(operand_in_ready)
  );

  // row assembly and fire
  reg [ID_W-1:0] fire_id_reg;
  reg [LOG_L-1:0] fire_row_reg;
  reg fire_beat_reg;
  reg [SLOTS-1:0] filled_reg;

  wire advance;
  wire fire_active = entry_fire_todo_reg[fire_id_reg];
  wire [OP_W-1:0] fire_op = entry_op[fire_id_reg];
  wire fire_acc = entry_acc[fire_id_reg];
  wire fire_two_beats = entry_two_beats[fire_id_reg];
  wire [SLOT_W-1:0] fire_chain_slot = entry_chain_slot[fire_id_reg];
  wire [SLOTS-1:0] fire_need = fire_beat_reg ? entry_need1[fire_id_reg] : entry_need0[fire_id_reg];
  wire [SLOTS-1:0] fire_clear = !fire_two_beats ? MASK_ALL :
      fire_beat_reg ? CLEAR_KSIP_BEAT1 : CLEAR_KSIP_BEAT0;
  wire fire_complete = fire_active && ((filled_reg & fire_need) == fire_need);
  wire fire = fire_complete && advance;
  wire fire_row_end = fire && (!fire_two_beats || fire_beat_reg);
  wire fire_instr_end = fire_row_end && (fire_row_reg == entry_last_row[fire_id_reg]);
  wire [SLOTS-1:0] filled_kept = fire ? (filled_reg & ~fire_clear) : filled_reg;
  wire [SLOTS-1:0] operand_slot_mask = MASK_A << operand_slot;
  wire [SLOTS-1:0] chain_slot_mask = MASK_A << fire_chain_slot;

  // the next instruction's first word may enter as the last row fires
  assign operand_pop = operand_valid && (
      (fire_active && (operand_id == fire_id_reg)
       && ((filled_kept & operand_slot_mask) == {SLOTS{1'b0}}))
      || (fire_instr_end && (operand_id == fire_id_reg + 1'b1)));
  wire chain_take = s_chain_valid && s_chain_ready;

  // a KSIP row frees its chained slot before its second beat, so the rows
  // taken are counted to keep the next instruction's stream out
  reg [LOG_L:0] chain_rows_reg;
  wire chain_rows_left = (chain_rows_reg <= {1'b0, entry_last_row[fire_id_reg]});

  assign s_chain_ready = running_reg && fire_active && entry_chain_in[fire_id_reg]
      && chain_rows_left && ((filled_kept & chain_slot_mask) == {SLOTS{1'b0}}) && !fire_instr_end;

  always @(posedge clk) begin
    if (rst || fire_instr_end) begin
      chain_rows_reg <= {LOG_L + 1{1'b0}};
    end else if (chain_take) begin
      chain_rows_reg <= chain_rows_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fire_id_reg <= {ID_W{1'b0}};
      fire_row_reg <= {LOG_L{1'b0}};
      fire_beat_reg <= 1'b0;
      filled_reg <= {SLOTS{1'b0}};
    end else begin
      filled_reg <= filled_kept | (operand_pop ? operand_slot_mask : {SLOTS{1'b0}})
          | (chain_take ? chain_slot_mask : {SLOTS{1'b0}});
      if (fire_instr_end) begin
        fire_id_reg   <= fire_id_reg + 1'b1;
        fire_row_reg  <= {LOG_L{1'b0}};
        fire_beat_reg <= 1'b0;
      end else if (fire_row_end) begin
        fire_row_reg  <= fire_row_reg + 1'b1;
        fire_beat_reg <= 1'b0;
      end else if (fire) begin
        fire_beat_reg <= 1'b1;
      end
    end
  end

  // front sum offsets
  always @(*) begin
    // q shifted up to bit 30, a multiple of q in [2^30, 2^31)
    i1_q_multiple = lookup_q;
    if (i1_q_multiple[WORD_W-2-:16] == 16'd0) begin
      i1_q_multiple = i1_q_multiple << 16;
    end
    if (i1_q_multiple[WORD_W-2-:8] == 8'd0) begin
      i1_q_multiple = i1_q_multiple << 8;
    end
    if (i1_q_multiple[WORD_W-2-:4] == 4'd0) begin
      i1_q_multiple = i1_q_multiple << 4;
    end
    if (i1_q_multiple[WORD_W-2-:2] == 2'd0) begin
      i1_q_multiple = i1_q_multiple << 2;
    end
    if (!i1_q_multiple[WORD_W-2]) begin
      i1_q_multiple = i1_q_multiple << 1;
    end

    // the low offset serves b up to (p - 1) / 2, the high one b above it
    i1_offset_low  = {WORD_W{1'b0}};
    i1_offset_high = {WORD_W{1'b0}};
    if (i1_op == OP_SUB) begin
      i1_offset_low  = lookup_q;
      i1_offset_high = lookup_q;
    end else if (i1_op == OP_RESCALE) begin
      i1_offset_low  = i1_q_multiple;
      i1_offset_high = drop_modulus_reg;
    end
  end

  // lane operand selects of the row being fired
  reg fire_x;
  reg fire_subtract;
  reg [1:0] fire_y;
  reg [1:0] fire_z;

  always @(*) begin
    fire_x = X_A;
    fire_subtract = 1'b0;
    fire_y = Y_B;
    fire_z = Z_ZERO;
    case (fire_op)
      OP_ADD: begin
        fire_x = X_SUM;
        fire_y = Y_CONSTANT;
      end
      OP_SUB: begin
        fire_x = X_SUM;
        fire_subtract = 1'b1;
        fire_y = Y_CONSTANT;
      end
      OP_MAC: begin
        fire_z = Z_C;
      end
      OP_SMUL: begin
        fire_y = Y_CONSTANT;
      end
      OP_RESCALE: begin
        fire_x = X_SUM;
        fire_subtract = 1'b1;
        fire_y = Y_CONSTANT;
      end
      OP_KSIP: begin
        fire_y = fire_beat_reg ? Y_C : Y_B;
        if (fire_acc) begin
          fire_z = fire_beat_reg ? Z_D1 : Z_D0;
        end
      end
      default: begin
        fire_y = Y_B;
      end
    endcase
  end

  // pipeline control, one entry per lane register stage
  reg [PIPE_STAGES-1:0] stage_valid_reg;

  // the lane enable fans out to every multiplier stage, so it is formed from
  // a registered superset of the cycles with a row to fire or move.
  reg pipe_busy_reg;
  wire pipe_enable = advance && pipe_busy_reg;

  always @(posedge clk) begin
    if (rst) begin
      pipe_busy_reg <= 1'b0;
    end else begin
      pipe_busy_reg <= (entry_fire_todo_reg != {INSTR_DEPTH{1'b0}})
          || (stage_valid_reg != {PIPE_STAGES{1'b0}}) || i1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg <= {PIPE_STAGES{1'b0}};
    end else if (pipe_enable) begin
      stage_valid_reg <= {stage_valid_reg[PIPE_STAGES-2:0], fire};
    end
  end

  // modulus of the row that fires
  reg [WORD_W-1:0] product_q_reg;
  reg [WORD_W-1:0] product_mu_reg;

  always @(posedge clk) begin
    if (fire) begin
      product_q_reg  <= entry_q[fire_id_reg];
      product_mu_reg <= entry_mu[fire_id_reg];
    end
  end

  // lane controls of this cycle
  wire [SLOTS-1:0] load_scratch = operand_pop ? operand_slot_mask : {SLOTS{1'b0}};
  wire [SLOTS-1:0] load_chain = chain_take ? chain_slot_mask : {SLOTS{1'b0}};
  wire [WORD_W-1:0] fire_offset_high = entry_offset_high[fire_id_reg];
  wire [CONTROL_W-1:0] lane_control = {pipe_enable, fire, load_scratch, load_chain};
  wire [SELECT_W-1:0] lane_select = {fire_x, fire_subtract, fire_y, fire_z};
  wire [4*WORD_W-1:0] lane_constant = {
    entry_constant[fire_id_reg],
    entry_offset_low[fire_id_reg],
    fire_offset_high,
    1'b0,
    fire_offset_high[WORD_W-1:1]
  };

  wire [DATA_W-1:0] lane_result;

  dbf_ewu_lanes #(
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_lanes (
      .clk(clk),
      .rst(rst),
      .control(lane_control),
      .select(lane_select),
      .constants(lane_constant),
      .product_q(product_q_reg),
      .product_mu(product_mu_reg),
      .scratch_data(operand_data),
      .chain_data(s_chain_data),
      .result(lane_result)
  );

  // result queue and write-back
  wire [ID_W-1:0] out_id;
  wire out_finished;

  dbf_ewu_writer #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH),
      .LOG_L(LOG_L),
      .ROW_W(ROW_W),
      .DATA_W(DATA_W),
      .ID_W(ID_W),
      .PIPE_STAGES(PIPE_STAGES),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_writer (
      .clk(clk),
      .rst(rst),
      .pipe_enable(pipe_enable),
      .fire_id(fire_id_reg),
      .fire_row(fire_row_reg),
      .fire_beat(fire_beat_reg),
      .fire_last(fire_instr_end),
      .final_valid(stage_valid_reg[FINAL_STAGE]),
      .lane_result(lane_result),
      .advance(advance),
      .out_id(out_id),
      .out_to_chain(entry_chain_out[out_id]),
      .out_error(entry_error[out_id]),
      .out_base0(entry_base[out_id][SLOT_D0*ROW_W+:ROW_W]),
      .out_base1(entry_base[out_id][SLOT_D1*ROW_W+:ROW_W]),
      .out_finished(out_finished),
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
      entry_read_todo_reg <= {INSTR_DEPTH{1'b0}};
      entry_fire_todo_reg <= {INSTR_DEPTH{1'b0}};
      entry_finished_reg <= {INSTR_DEPTH{1'b0}};
      done_id_reg <= {ID_W{1'b0}};
    end else begin
      if (i1_valid_reg) begin
        entry_read_todo_reg[i1_id_reg] <= 1'b1;
        entry_fire_todo_reg[i1_id_reg] <= 1'b1;
      end
      if (read_instr_done) begin
        entry_read_todo_reg[read_id] <= 1'b0;
      end
      if (fire_instr_end) begin
        entry_fire_todo_reg[fire_id_reg] <= 1'b0;
      end
      if (out_finished) begin
        entry_finished_reg[out_id] <= 1'b1;
      end
      if (done_take) begin
        entry_finished_reg[done_id_reg] <= 1'b0;
        done_id_reg <= done_id_reg + 1'b1;
      end
    end
  end

  reg wake_reg;

  always @(posedge clk) begin
    if (rst) begin
      wake_reg <= 1'b0;
    end else begin
      wake_reg <= (used_reg != {USED_W{1'b0}});
    end
  end

  assign m_wake = wake_reg;

endmodule
