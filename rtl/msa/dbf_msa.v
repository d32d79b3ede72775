`include "dbf_defs.vh"

module dbf_msa #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter ARRAY_ROWS = `DBF_ARRAY_ROWS_FULL,
    parameter ARRAY_COLS = `DBF_ARRAY_COLS_FULL,
    parameter ROWREG_DEPTH = `DBF_ROWREG_DEPTH_FULL,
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
    /* verilator lint_off UNUSEDSIGNAL */
    // the array is in no chained pair
    input  wire                     s_issue_chain_in,
    input  wire                     s_issue_chain_out,
    /* verilator lint_on UNUSEDSIGNAL */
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

    // modulus table lookup port
    output wire [`DBF_MOD_INDEX_W-1:0] lookup_index,
    input  wire [     `DBF_WORD_W-1:0] lookup_q,
    input  wire [     `DBF_WORD_W-1:0] lookup_q_inv_neg,
    /* verilator lint_off UNUSEDSIGNAL */
    // decode has checked that every modulus is loaded, and the array
    // needs no 2^64 mod q of its own
    input  wire [     `DBF_WORD_W-1:0] lookup_r2,
    input  wire                        lookup_loaded
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam WORD_W = `DBF_WORD_W;
  localparam MOD_W = `DBF_MOD_INDEX_W;
  localparam INSTR_DEPTH = 8;
  localparam ID_W = 3;
  localparam USED_W = ID_W + 1;
  localparam K_W = 13;
  localparam M_W = 16;
  localparam SHIFT_W = 4;
  localparam WORD_ADDR_W = $clog2(ROWREG_DEPTH);
  localparam VALID_W = $clog2(ARRAY_ROWS) + 1;
  localparam TAG_W = ID_W + 4 + VALID_W + SHIFT_W + ROW_W;
  localparam GROUP_ROWS = ARRAY_ROWS / 2;
  localparam ROW_IDX_W = (GROUP_ROWS > 1) ? $clog2(GROUP_ROWS) : 1;
  localparam WEIGHTS_W = WORD_W * ARRAY_ROWS;
  localparam STEP_W = 2 * WORD_W * ARRAY_COLS;
  localparam BUF_SHIFT = LOG_L - 3;

  // output rows held per group: enough for every tile in flight behind a
  // base conversion with K = 12 at the array's fill latency
  localparam OUT_DEPTH = (ARRAY_COLS >= 64) ? 128 : 64;

  // instruction table
  reg [INSTR_DEPTH-1:0] entry_feed_todo_reg;
  reg [INSTR_DEPTH-1:0] entry_fetch_todo_reg;
  reg [INSTR_DEPTH-1:0] entry_group0_done_reg;
  reg [INSTR_DEPTH-1:0] entry_group1_done_reg;

  reg entry_rowload[0:INSTR_DEPTH-1];
  reg entry_bconv[0:INSTR_DEPTH-1];
  reg entry_split[0:INSTR_DEPTH-1];
  reg [K_W-1:0] entry_k[0:INSTR_DEPTH-1];
  reg [M_W-1:0] entry_m[0:INSTR_DEPTH-1];
  reg [SHIFT_W-1:0] entry_shift[0:INSTR_DEPTH-1];
  reg [ROW_W-1:0] entry_src[0:INSTR_DEPTH-1];
  reg [ROW_W-1:0] entry_dst[0:INSTR_DEPTH-1];
  reg [WORD_ADDR_W-1:0] entry_word[0:INSTR_DEPTH-1];
  reg [MOD_W-1:0] entry_mod[0:INSTR_DEPTH-1];
  reg [`DBF_SLOT_W-1:0] entry_slot[0:INSTR_DEPTH-1];

  reg [ID_W-1:0] alloc_id_reg;
  reg [ID_W-1:0] done_id_reg;
  reg [USED_W-1:0] used_reg;
  reg running_reg;

  always @(posedge clk) begin
    running_reg <= !rst;
  end

  // issue
  reg decode_valid_reg;
  reg [ID_W-1:0] decode_id_reg;
  // only the fields of the array opcodes are read
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DBF_INSTR_W-1:0] decode_instr_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`DBF_SLOT_W-1:0] decode_slot_reg;

  wire issue_take = s_issue_valid && s_issue_ready;
  wire done_take = m_done_valid && m_done_ready;

  assign s_issue_ready = running_reg && (used_reg != INSTR_DEPTH[USED_W-1:0]);

  always @(posedge clk) begin
    if (rst) begin
      decode_valid_reg <= 1'b0;
      alloc_id_reg <= {ID_W{1'b0}};
      used_reg <= {USED_W{1'b0}};
    end else begin
      decode_valid_reg <= issue_take;
      if (issue_take) begin
        alloc_id_reg <= alloc_id_reg + 1'b1;
      end
      used_reg <= used_reg + {{USED_W - 1{1'b0}}, issue_take} - {{USED_W - 1{1'b0}}, done_take};
    end
  end

  always @(posedge clk) begin
    if (issue_take) begin
      decode_id_reg <= alloc_id_reg;
      decode_instr_reg <= s_issue_instr;
      decode_slot_reg <= s_issue_slot;
    end
  end

  // decode
  wire [`DBF_OP_W-1:0] decode_opcode = decode_instr_reg[`DBF_F_OPCODE];
  wire decode_rowload = (decode_opcode == `DBF_OP_ROWLOAD);
  wire decode_bconv = (decode_opcode == `DBF_OP_BCONV);
  wire [WORD_W-1:0] decode_imm = decode_instr_reg[`DBF_F_IMM];
  // the row register file address and the row shift use their low bits only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W-1:0] decode_aux = decode_instr_reg[`DBF_F_AUX];
  wire [`DBF_LOGN_W-1:0] decode_row_shift = decode_instr_reg[`DBF_F_LOGN] - LOG_L[`DBF_LOGN_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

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
    if (decode_valid_reg) begin
      entry_rowload[decode_id_reg] <= decode_rowload;
      entry_bconv[decode_id_reg] <= decode_bconv;
      entry_split[decode_id_reg] <= decode_instr_reg[`DBF_F_SPLIT] && !decode_rowload;
      entry_k[decode_id_reg] <= decode_imm[K_W-1:0];
      entry_m[decode_id_reg] <= decode_rowload ? decode_imm[15:0] : decode_imm[31:16];
      entry_shift[decode_id_reg] <= decode_bconv ? decode_row_shift[SHIFT_W-1:0] : {SHIFT_W{1'b0}};
      entry_src[decode_id_reg] <= buffer_row(decode_instr_reg[`DBF_F_SRC0]);
      entry_dst[decode_id_reg] <= buffer_row(decode_instr_reg[`DBF_F_DST0]);
      entry_word[decode_id_reg] <= decode_aux[WORD_ADDR_W-1:0];
      entry_mod[decode_id_reg] <= decode_instr_reg[`DBF_F_MOD];
      entry_slot[decode_id_reg] <= decode_slot_reg;
    end
  end

  // scratchpad reads
  wire [ID_W-1:0] feed_id;
  wire feed_instr_done;
  wire row_valid;
  wire row_ready;
  wire [DATA_W-1:0] row_data;
  wire row_rowload;
  wire row_first;
  wire row_last;
  wire row_block_end;
  wire row_instr_end;
  wire row_pair_first;
  wire row_split;
  wire row_half;
  wire row_group1_on;
  wire [ID_W-1:0] row_id;
  wire [WORD_ADDR_W-1:0] row_word;
  wire [ROW_W-1:0] row_base;
  wire [SHIFT_W-1:0] row_shift;
  wire [VALID_W-1:0] row_rows_valid;
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire tag_oldest_valid;
  wire row_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  dbf_msa_feed #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH),
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .ROWREG_DEPTH(ROWREG_DEPTH),
      .LOG_L(LOG_L),
      .ROW_W(ROW_W),
      .DATA_W(DATA_W),
      .ID_W(ID_W),
      .K_W(K_W),
      .M_W(M_W),
      .SHIFT_W(SHIFT_W),
      .WORD_ADDR_W(WORD_ADDR_W),
      .VALID_W(VALID_W)
  ) u_feed (
      .clk(clk),
      .rst(rst),
      .feed_id(feed_id),
      .feed_active(entry_feed_todo_reg[feed_id]),
      .feed_rowload(entry_rowload[feed_id]),
      .feed_split(entry_split[feed_id]),
      .feed_k(entry_k[feed_id]),
      .feed_m(entry_m[feed_id]),
      .feed_shift(entry_shift[feed_id]),
      .feed_src(entry_src[feed_id]),
      .feed_dst(entry_dst[feed_id]),
      .feed_word(entry_word[feed_id]),
      .feed_instr_done(feed_instr_done),
      .m_rd_req_valid(m_rd_req_valid),
      .m_rd_req_ready(m_rd_req_ready),
      .m_rd_req_row(m_rd_req_row),
      .m_rd_req_mode(m_rd_req_mode),
      .m_rd_req_k(m_rd_req_k),
      .m_rd_req_c(m_rd_req_c),
      .m_rd_req_boost(m_rd_req_boost),
      .s_rd_rsp_valid(s_rd_rsp_valid),
      .s_rd_rsp_data(s_rd_rsp_data),
      .m_row_valid(row_valid),
      .m_row_ready(row_ready),
      .m_row_data(row_data),
      .m_row_rowload(row_rowload),
      .m_row_first(row_first),
      .m_row_last(row_last),
      .m_row_block_end(row_block_end),
      .m_row_instr_end(row_instr_end),
      .m_row_pair_first(row_pair_first),
      .m_row_split(row_split),
      .m_row_half(row_half),
      .m_row_group1_on(row_group1_on),
      .m_row_id(row_id),
      .m_row_word(row_word),
      .m_row_base(row_base),
      .m_row_shift(row_shift),
      .m_row_rows_valid(row_rows_valid),
      .tag_oldest_valid(tag_oldest_valid),
      .row_in_ready(row_in_ready)
  );

  // moduli, one set per row block
  wire [ID_W-1:0] fetch_id;
  wire fetch_instr_done;
  wire moduli_valid;
  wire [WEIGHTS_W-1:0] moduli_q;
  wire [WEIGHTS_W-1:0] moduli_q_inv_neg;
  wire moduli_pop;

  dbf_msa_moduli #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ID_W(ID_W),
      .M_W(M_W),
      .WEIGHTS_W(WEIGHTS_W)
  ) u_moduli (
      .clk(clk),
      .rst(rst),
      .fetch_id(fetch_id),
      .fetch_active(entry_fetch_todo_reg[fetch_id]),
      .fetch_rowload(entry_rowload[fetch_id]),
      .fetch_bconv(entry_bconv[fetch_id]),
      .fetch_split(entry_split[fetch_id]),
      .fetch_m(entry_m[fetch_id]),
      .fetch_mod(entry_mod[fetch_id]),
      .fetch_instr_done(fetch_instr_done),
      .lookup_index(lookup_index),
      .lookup_q(lookup_q),
      .lookup_q_inv_neg(lookup_q_inv_neg),
      .moduli_valid(moduli_valid),
      .moduli_q(moduli_q),
      .moduli_q_inv_neg(moduli_q_inv_neg),
      .moduli_pop(moduli_pop)
  );

  // steps
  wire out_room;
  wire out_reserve;
  wire control_valid;
  wire control_first;
  wire control_last;
  wire control_split;
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire step_valid;
  wire step_last;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WEIGHTS_W-1:0] step_weight;
  wire [STEP_W-1:0] step_data;
  wire [TAG_W-1:0] step_tag;
  wire [WEIGHTS_W-1:0] step_mod_q;
  wire [WEIGHTS_W-1:0] step_mod_q_inv_neg;
  wire load_done;
  wire [ID_W-1:0] load_done_id;
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire weight_read;
  wire [ID_W-1:0] weight_read_id;
  /* verilator lint_on UNUSEDSIGNAL */

  dbf_msa_seq #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH),
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .ROWREG_DEPTH(ROWREG_DEPTH),
      .ROW_W(ROW_W),
      .DATA_W(DATA_W),
      .ID_W(ID_W),
      .SHIFT_W(SHIFT_W),
      .WORD_ADDR_W(WORD_ADDR_W),
      .VALID_W(VALID_W),
      .TAG_W(TAG_W),
      .WEIGHTS_W(WEIGHTS_W),
      .STEP_W(STEP_W)
  ) u_seq (
      .clk(clk),
      .rst(rst),
      .s_row_valid(row_valid),
      .s_row_ready(row_ready),
      .s_row_data(row_data),
      .s_row_rowload(row_rowload),
      .s_row_first(row_first),
      .s_row_last(row_last),
      .s_row_block_end(row_block_end),
      .s_row_instr_end(row_instr_end),
      .s_row_pair_first(row_pair_first),
      .s_row_split(row_split),
      .s_row_half(row_half),
      .s_row_group1_on(row_group1_on),
      .s_row_id(row_id),
      .s_row_word(row_word),
      .s_row_base(row_base),
      .s_row_shift(row_shift),
      .s_row_rows_valid(row_rows_valid),
      .out_room(out_room),
      .out_reserve(out_reserve),
      .moduli_valid(moduli_valid),
      .moduli_q(moduli_q),
      .moduli_q_inv_neg(moduli_q_inv_neg),
      .moduli_pop(moduli_pop),
      .m_control_valid(control_valid),
      .m_control_first(control_first),
      .m_control_last(control_last),
      .m_control_split(control_split),
      .m_step_valid(step_valid),
      .m_step_last(step_last),
      .m_step_weight(step_weight),
      .m_step_data(step_data),
      .m_step_tag(step_tag),
      .m_step_mod_q(step_mod_q),
      .m_step_mod_q_inv_neg(step_mod_q_inv_neg),
      .load_done(load_done),
      .load_done_id(load_done_id),
      .weight_read(weight_read),
      .weight_read_id(weight_read_id)
  );

  // array core
  wire [1:0] core_out_valid;
  wire [2*ROW_IDX_W-1:0] core_out_row;
  wire [STEP_W-1:0] core_out_data;
  wire [2*TAG_W-1:0] core_out_tag;
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire core_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  dbf_msa_array #(
      .ROWS (ARRAY_ROWS),
      .COLS (ARRAY_COLS),
      .TAG_W(TAG_W)
  ) u_array (
      .clk(clk),
      .rst(rst),
      .s_step_valid(control_valid),
      .s_step_first(control_first),
      .s_step_last(control_last),
      .s_step_split(control_split),
      .s_step_weight(step_weight),
      .s_step_data(step_data),
      .s_step_tag(step_tag),
      .s_step_mod_q(step_mod_q),
      .s_step_mod_q_inv_neg(step_mod_q_inv_neg),
      .m_out_valid(core_out_valid),
      .m_out_row(core_out_row),
      .m_out_data(core_out_data),
      .m_out_tag(core_out_tag),
      .busy(core_busy)
  );

  // output rows to the scratchpad
  wire [1:0] group_done;
  wire [2*ID_W-1:0] group_done_id;
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] head_valid;
  wire [1:0] head_write;
  wire [2*ID_W-1:0] head_id;
  wire [2*ROW_W-1:0] head_row;
  /* verilator lint_on UNUSEDSIGNAL */

  dbf_msa_out #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH),
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .LOG_L(LOG_L),
      .ROW_W(ROW_W),
      .DATA_W(DATA_W),
      .ID_W(ID_W),
      .SHIFT_W(SHIFT_W),
      .VALID_W(VALID_W),
      .TAG_W(TAG_W),
      .GROUP_ROWS(GROUP_ROWS),
      .ROW_IDX_W(ROW_IDX_W),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .out_room(out_room),
      .out_reserve(out_reserve),
      .s_out_valid(core_out_valid),
      .s_out_row(core_out_row),
      .s_out_data(core_out_data),
      .s_out_tag(core_out_tag),
      .m_wr_req_valid(m_wr_req_valid),
      .m_wr_req_ready(m_wr_req_ready),
      .m_wr_req_row(m_wr_req_row),
      .m_wr_req_mode(m_wr_req_mode),
      .m_wr_req_k(m_wr_req_k),
      .m_wr_req_c(m_wr_req_c),
      .m_wr_req_mask(m_wr_req_mask),
      .m_wr_req_data(m_wr_req_data),
      .group_done(group_done),
      .group_done_id(group_done_id),
      .head_valid(head_valid),
      .head_write(head_write),
      .head_id(head_id),
      .head_row(head_row)
  );

  // instruction flags and done reports, in issue order
  wire [ID_W-1:0] group0_done_id = group_done_id[0+:ID_W];
  wire [ID_W-1:0] group1_done_id = group_done_id[ID_W+:ID_W];
  wire [INSTR_DEPTH-1:0] entry_finished = entry_group0_done_reg & entry_group1_done_reg;

  assign m_done_valid  = entry_finished[done_id_reg];
  assign m_done_slot   = entry_slot[done_id_reg];
  assign m_done_status = `DBF_ST_OK;

  always @(posedge clk) begin
    if (rst) begin
      entry_feed_todo_reg <= {INSTR_DEPTH{1'b0}};
      entry_fetch_todo_reg <= {INSTR_DEPTH{1'b0}};
      entry_group0_done_reg <= {INSTR_DEPTH{1'b0}};
      entry_group1_done_reg <= {INSTR_DEPTH{1'b0}};
      done_id_reg <= {ID_W{1'b0}};
    end else begin
      if (decode_valid_reg) begin
        entry_feed_todo_reg[decode_id_reg]  <= 1'b1;
        entry_fetch_todo_reg[decode_id_reg] <= 1'b1;
      end
      if (feed_instr_done) begin
        entry_feed_todo_reg[feed_id] <= 1'b0;
      end
      if (fetch_instr_done) begin
        entry_fetch_todo_reg[fetch_id] <= 1'b0;
      end
      if (load_done) begin
        entry_group0_done_reg[load_done_id] <= 1'b1;
        entry_group1_done_reg[load_done_id] <= 1'b1;
      end
      if (group_done[0]) begin
        entry_group0_done_reg[group0_done_id] <= 1'b1;
      end
      if (group_done[1]) begin
        entry_group1_done_reg[group1_done_id] <= 1'b1;
      end
      if (done_take) begin
        entry_group0_done_reg[done_id_reg] <= 1'b0;
        entry_group1_done_reg[done_id_reg] <= 1'b0;
        done_id_reg <= done_id_reg + 1'b1;
      end
    end
  end

endmodule
