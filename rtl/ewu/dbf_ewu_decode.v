`include "dbf_defs.vh"

module dbf_ewu_decode #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter LOG_L = $clog2(LANES),
    parameter ROW_W = $clog2(BANK_DEPTH),
    parameter ID_W = 3,
    parameter SLOTS = 5,
    parameter SLOT_W = 3,
    parameter SELECT_W = 6
) (
    input wire clk,
    input wire rst,
    input wire running,
    input wire table_full,

    // issue
    input  wire                    s_issue_valid,
    output wire                    s_issue_ready,
    input  wire [`DBF_INSTR_W-1:0] s_issue_instr,
    input  wire [ `DBF_SLOT_W-1:0] s_issue_slot,
    input  wire                    s_issue_chain_in,
    input  wire                    s_issue_chain_out,

    // modulus table lookup port
    output wire [`DBF_MOD_INDEX_W-1:0] lookup_index,
    input  wire [     `DBF_WORD_W-1:0] lookup_q,
    input  wire                        lookup_loaded,

    // table entry of the decoded instruction
    output wire                     decode_valid,
    output wire [         ID_W-1:0] decode_id,
    output wire [     SELECT_W-1:0] decode_select0,
    output wire [     SELECT_W-1:0] decode_select1,
    output wire                     decode_chain_in,
    output wire                     decode_chain_out,
    output reg  [       SLOT_W-1:0] decode_chain_slot,
    output wire                     decode_error,
    output reg  [`DBF_STATUS_W-1:0] decode_status,
    output wire [  `DBF_SLOT_W-1:0] decode_slot,
    output wire [        LOG_L-1:0] decode_last_row,
    output wire [        SLOTS-1:0] decode_read_mask,
    output reg  [        SLOTS-1:0] decode_need0,
    output reg  [        SLOTS-1:0] decode_need1,
    output wire                     decode_two_beats,
    output wire [  SLOTS*ROW_W-1:0] decode_base,
    output wire [  `DBF_WORD_W-1:0] decode_constant,
    output reg  [  `DBF_WORD_W-1:0] decode_offset_low,
    output reg  [  `DBF_WORD_W-1:0] decode_offset_high
);

  localparam WORD_W = `DBF_WORD_W;
  localparam [`DBF_WORD_W-1:0] CONSTANT_ONE = 1;
  localparam BUF_SHIFT = LOG_L - 3;

  // operand slots, in scratchpad read order
  localparam SLOT_A = 0;
  localparam SLOT_B = 1;
  localparam SLOT_C = 3;
  localparam [SLOTS-1:0] MASK_A = 5'b00001;
  localparam [SLOTS-1:0] MASK_AB = 5'b00011;
  localparam [SLOTS-1:0] MASK_ABC = 5'b01011;
  localparam [SLOTS-1:0] MASK_ALL = 5'b11111;
  localparam [SLOTS-1:0] MASK_KSIP_BEAT0 = 5'b00011;
  localparam [SLOTS-1:0] MASK_KSIP_BEAT1 = 5'b01001;
  localparam [SLOTS-1:0] MASK_D0 = 5'b00100;
  localparam [SLOTS-1:0] MASK_D1 = 5'b10000;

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

  // issue and modulus lookup
  reg [ID_W-1:0] alloc_id_reg;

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

  assign s_issue_ready = running && !table_full && (!i0_valid_reg || i0_leaving);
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
  reg [SLOTS-1:0] i1_chain_mask;
  reg [WORD_W-1:0] i1_q_multiple;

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
      `DBF_CSEL_SRC0: decode_chain_slot = SLOT_A[SLOT_W-1:0];
      `DBF_CSEL_SRC1: decode_chain_slot = SLOT_B[SLOT_W-1:0];
      default: decode_chain_slot = SLOT_C[SLOT_W-1:0];
    endcase
    i1_chain_mask = i1_chain_in_reg ? (MASK_A << decode_chain_slot) : {SLOTS{1'b0}};

    decode_status = `DBF_ST_OK;
    if (!i1_known) begin
      decode_status = `DBF_ST_ILLEGAL_OPCODE;
    end else if (!lookup_loaded) begin
      decode_status = `DBF_ST_MOD_NOT_LOADED;
    end else if (i1_uses_imm && (i1_imm >= lookup_q)) begin
      decode_status = `DBF_ST_ILLEGAL_FIELD;
    end

    // a failed instruction still moves every row of its chained streams
    if (decode_status != `DBF_ST_OK) begin
      decode_need0 = i1_chain_mask;
      decode_need1 = i1_chain_mask;
    end else if (i1_op == OP_KSIP) begin
      // The first beat also waits for a chained c. It writes DST0, which may
      // be a buffer the producer has not finished reading.
      decode_need0 = MASK_KSIP_BEAT0 | i1_chain_mask | (i1_acc ? MASK_D0 : {SLOTS{1'b0}});
      decode_need1 = MASK_KSIP_BEAT1 | (i1_acc ? MASK_D1 : {SLOTS{1'b0}});
    end else begin
      decode_need0 = i1_op_mask;
      decode_need1 = i1_op_mask;
    end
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

  assign decode_valid = i1_valid_reg;
  assign decode_id = i1_id_reg;
  assign decode_chain_in = i1_chain_in_reg;
  assign decode_chain_out = i1_chain_out_reg;
  assign decode_error = (decode_status != `DBF_ST_OK);
  assign decode_slot = i1_slot_reg;
  assign decode_last_row = {LOG_L{1'b1}} >> (LOG_L[`DBF_LOGN_W-1:0] - i1_row_shift);
  assign decode_read_mask = decode_error ? {SLOTS{1'b0}} : (i1_op_mask & ~i1_chain_mask);
  assign decode_two_beats = !decode_error && (i1_op == OP_KSIP);
  assign decode_base = {
    buffer_row(i1_instr_reg[`DBF_F_DST1]),
    buffer_row(i1_instr_reg[`DBF_F_SRC2]),
    buffer_row(i1_instr_reg[`DBF_F_DST0]),
    buffer_row(i1_instr_reg[`DBF_F_SRC1]),
    buffer_row(i1_instr_reg[`DBF_F_SRC0])
  };
  assign decode_constant = i1_uses_imm ? i1_imm : CONSTANT_ONE;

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
    decode_offset_low  = {WORD_W{1'b0}};
    decode_offset_high = {WORD_W{1'b0}};
    if (i1_op == OP_SUB) begin
      decode_offset_low  = lookup_q;
      decode_offset_high = lookup_q;
    end else if (i1_op == OP_RESCALE) begin
      decode_offset_low  = i1_q_multiple;
      decode_offset_high = drop_modulus_reg;
    end
  end

  // lane operand selects, with the second beat of KSIP apart
  reg x_select;
  reg subtract;
  reg [1:0] y_select;
  reg [1:0] z_select;

  always @(*) begin
    x_select = X_A;
    subtract = 1'b0;
    y_select = Y_B;
    z_select = Z_ZERO;
    case (i1_op)
      OP_ADD: begin
        x_select = X_SUM;
        y_select = Y_CONSTANT;
      end
      OP_SUB: begin
        x_select = X_SUM;
        subtract = 1'b1;
        y_select = Y_CONSTANT;
      end
      OP_MAC: begin
        z_select = Z_C;
      end
      OP_SMUL: begin
        y_select = Y_CONSTANT;
      end
      OP_RESCALE: begin
        x_select = X_SUM;
        subtract = 1'b1;
        y_select = Y_CONSTANT;
      end
      OP_KSIP: begin
        if (i1_acc) begin
          z_select = Z_D0;
        end
      end
      default: begin
        y_select = Y_B;
      end
    endcase
  end

  wire ksip = (i1_op == OP_KSIP);
  wire [1:0] y_second = ksip ? Y_C : y_select;
  wire [1:0] z_second = (ksip && i1_acc) ? Z_D1 : z_select;

  assign decode_select0 = {x_select, subtract, y_select, z_select};
  assign decode_select1 = {x_select, subtract, y_second, z_second};

endmodule
