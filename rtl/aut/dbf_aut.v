`include "dbf_defs.vh"

module dbf_aut #(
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
    // only the fields of AUTO are read
    input  wire [ `DBF_INSTR_W-1:0] s_issue_instr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `DBF_SLOT_W-1:0] s_issue_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // AUTO is never half of a chained pair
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
    /* verilator lint_off UNUSEDSIGNAL */
    // negation needs q alone
    input  wire [     `DBF_WORD_W-1:0] lookup_q_inv_neg,
    input  wire [     `DBF_WORD_W-1:0] lookup_r2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        lookup_loaded
);

  localparam WORD_W = `DBF_WORD_W;
  localparam INSTR_DEPTH = 4;
  localparam ID_W = 2;
  localparam USED_W = ID_W + 1;
  localparam RD_LATENCY = `DBF_SPM_RD_LATENCY;
  localparam QUEUE_DEPTH = RD_LATENCY + 6;
  localparam COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam LOGN_MAX = 2 * LOG_L;
  localparam LOGN_MIN = LOGN_MAX - 3;
  localparam ACC_W = LOGN_MAX + 1;
  localparam POS_W = LOG_L + 1;
  localparam SHIFT_W = $clog2(LOG_L + 1);
  localparam BUF_SHIFT = LOG_L - 3;
  localparam TAG_W = ID_W + 1 + ROW_W + POS_W;
  localparam FANOUT = 32;
  localparam GROUPS = (LANES + FANOUT - 1) / FANOUT;
  localparam POSITION_LANES = 8;
  localparam POSITION_GROUPS = (LANES + POSITION_LANES - 1) / POSITION_LANES;

  // instruction table
  reg [INSTR_DEPTH-1:0] entry_read_todo_reg;
  reg [INSTR_DEPTH-1:0] entry_finished_reg;

  reg entry_error[0:INSTR_DEPTH-1];
  reg entry_form[0:INSTR_DEPTH-1];
  reg [`DBF_STATUS_W-1:0] entry_status[0:INSTR_DEPTH-1];
  reg [`DBF_SLOT_W-1:0] entry_slot[0:INSTR_DEPTH-1];
  reg [ROW_W-1:0] entry_src_row[0:INSTR_DEPTH-1];
  reg [ROW_W-1:0] entry_dst_row[0:INSTR_DEPTH-1];
  reg [LOG_L-1:0] entry_last_row[0:INSTR_DEPTH-1];
  reg [SHIFT_W-1:0] entry_row_shift[0:INSTR_DEPTH-1];
  reg [ACC_W-1:0] entry_start[0:INSTR_DEPTH-1];
  reg [ACC_W-1:0] entry_step[0:INSTR_DEPTH-1];
  reg [ACC_W-1:0] entry_acc_mask[0:INSTR_DEPTH-1];
  reg [POS_W-1:0] entry_k2l[0:INSTR_DEPTH-1];
  reg [WORD_W-1:0] entry_q[0:INSTR_DEPTH-1];

  reg [ID_W-1:0] alloc_id_reg;
  reg [ID_W-1:0] done_id_reg;
  reg [USED_W-1:0] used_reg;
  reg running_reg;

  always @(posedge clk) begin
    running_reg <= !rst;
  end

  // issue and modulus lookup
  reg i0_valid_reg;
  reg [ID_W-1:0] i0_id_reg;
  reg [`DBF_INSTR_W-1:0] i0_instr_reg;
  reg [`DBF_SLOT_W-1:0] i0_slot_reg;

  reg i1_valid_reg;
  reg [ID_W-1:0] i1_id_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DBF_INSTR_W-1:0] i1_instr_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`DBF_SLOT_W-1:0] i1_slot_reg;

  wire issue_take = s_issue_valid && s_issue_ready;
  wire done_take = m_done_valid && m_done_ready;

  assign s_issue_ready = running_reg && (used_reg != INSTR_DEPTH[USED_W-1:0]);
  assign lookup_index  = i0_instr_reg[`DBF_F_MOD];

  always @(posedge clk) begin
    if (rst) begin
      i0_valid_reg <= 1'b0;
      i1_valid_reg <= 1'b0;
      alloc_id_reg <= {ID_W{1'b0}};
      used_reg <= {USED_W{1'b0}};
    end else begin
      i0_valid_reg <= issue_take;
      i1_valid_reg <= i0_valid_reg;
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
    end
    if (i0_valid_reg) begin
      i1_id_reg <= i0_id_reg;
      i1_instr_reg <= i0_instr_reg;
      i1_slot_reg <= i0_slot_reg;
    end
  end

  // decode with the looked-up modulus
  wire [`DBF_OP_W-1:0] i1_opcode = i1_instr_reg[`DBF_F_OPCODE];
  wire i1_form = i1_instr_reg[`DBF_F_FORM];
  wire [`DBF_LOGN_W-1:0] i1_logn = i1_instr_reg[`DBF_F_LOGN];
  wire [WORD_W-1:0] i1_k = i1_instr_reg[`DBF_F_IMM];
  wire [`DBF_LOGN_W-1:0] i1_row_shift = i1_logn - LOG_L[`DBF_LOGN_W-1:0];
  wire [ACC_W-1:0] i1_mask_2n = {ACC_W{1'b1}} >> (LOGN_MAX[`DBF_LOGN_W-1:0] - i1_logn);
  wire [ACC_W-1:0] i1_mask_n = i1_mask_2n >> 1;
  wire [ACC_W-1:0] i1_k_low = i1_k[ACC_W-1:0];
  wire [ACC_W-1:0] i1_half = i1_k[ACC_W:1];
  wire i1_logn_ok = (i1_logn >= LOGN_MIN[`DBF_LOGN_W-1:0])
      && (i1_logn <= LOGN_MAX[`DBF_LOGN_W-1:0]);
  wire i1_k_ok = i1_k[0] && ((i1_k >> i1_logn) >> 1) == {WORD_W{1'b0}};

  reg [`DBF_STATUS_W-1:0] i1_status;

  always @(*) begin
    i1_status = `DBF_ST_OK;
    if (i1_opcode != `DBF_OP_AUTO) begin
      i1_status = `DBF_ST_ILLEGAL_OPCODE;
    end else if (!i1_k_ok) begin
      i1_status = `DBF_ST_ILLEGAL_FIELD;
    end else if (!i1_logn_ok) begin
      i1_status = `DBF_ST_LOGN_RANGE;
    end else if (!lookup_loaded) begin
      i1_status = `DBF_ST_MOD_NOT_LOADED;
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

  // Coefficient form steps the source row and accumulates r k mod 2N, and
  // evaluation form steps the destination row and accumulates g k + (k - 1)/2
  // mod N, so no multiplier sits on the row path.
  always @(posedge clk) begin
    if (i1_valid_reg) begin
      entry_error[i1_id_reg] <= (i1_status != `DBF_ST_OK);
      entry_form[i1_id_reg] <= i1_form;
      entry_status[i1_id_reg] <= i1_status;
      entry_slot[i1_id_reg] <= i1_slot_reg;
      entry_src_row[i1_id_reg] <= buffer_row(i1_instr_reg[`DBF_F_SRC0]);
      entry_dst_row[i1_id_reg] <= buffer_row(i1_instr_reg[`DBF_F_DST0]);
      entry_last_row[i1_id_reg] <= {LOG_L{1'b1}} >> (LOG_L[`DBF_LOGN_W-1:0] - i1_row_shift);
      entry_row_shift[i1_id_reg] <= i1_row_shift[SHIFT_W-1:0];
      entry_start[i1_id_reg] <= i1_form ? i1_half : {ACC_W{1'b0}};
      entry_step[i1_id_reg] <= i1_k_low & (i1_form ? i1_mask_n : i1_mask_2n);
      entry_acc_mask[i1_id_reg] <= i1_form ? i1_mask_n : i1_mask_2n;
      entry_k2l[i1_id_reg] <= i1_k[POS_W-1:0];
      entry_q[i1_id_reg] <= lookup_q;
    end
  end

  // read sequencer
  reg [ID_W-1:0] read_id_reg;
  reg [LOG_L-1:0] read_row_reg;
  reg read_fresh_reg;
  reg [ACC_W-1:0] acc_reg;

  wire read_active = entry_read_todo_reg[read_id_reg];
  wire read_error = entry_error[read_id_reg];
  wire read_form = entry_form[read_id_reg];
  wire read_last = (read_row_reg == entry_last_row[read_id_reg]);
  wire read_skip = read_active && read_error;
  wire out_pop;
  wire request_ready;
  wire request_load = read_active && !read_error && request_ready;
  wire read_instr_done = read_skip || (request_load && read_last);

  wire [ACC_W-1:0] acc_now = read_fresh_reg ? entry_start[read_id_reg] : acc_reg;
  wire [ACC_W-1:0] acc_next = (acc_now + entry_step[read_id_reg]) & entry_acc_mask[read_id_reg];
  // the accumulator stays below 2N, so its bits above 2L after the shift are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W-1:0] acc_upper = acc_now >> entry_row_shift[read_id_reg];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LOG_L-1:0] row_mask = entry_last_row[read_id_reg];
  wire [LOG_L-1:0] acc_row = acc_now[LOG_L-1:0] & row_mask;
  wire [POS_W-1:0] acc_position = acc_upper[POS_W-1:0];
  wire [ROW_W-1:0] src_row = entry_src_row[read_id_reg];
  wire [ROW_W-1:0] dst_row = entry_dst_row[read_id_reg];
  wire [ROW_W-1:0] walk_offset = {{ROW_W - LOG_L{1'b0}}, read_row_reg};
  wire [ROW_W-1:0] mapped_offset = {{ROW_W - LOG_L{1'b0}}, acc_row};
  wire [LOG_L-1:0] k_low = entry_step[read_id_reg][LOG_L-1:0];

  always @(posedge clk) begin
    if (rst) begin
      read_id_reg <= {ID_W{1'b0}};
      read_row_reg <= {LOG_L{1'b0}};
      read_fresh_reg <= 1'b1;
    end else begin
      if (read_instr_done) begin
        read_id_reg <= read_id_reg + 1'b1;
        read_row_reg <= {LOG_L{1'b0}};
        read_fresh_reg <= 1'b1;
      end else if (request_load) begin
        read_row_reg   <= read_row_reg + 1'b1;
        read_fresh_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (request_load) begin
      acc_reg <= acc_next;
    end
  end

  // the source row is read whole in coefficient form and through the lane
  // map in evaluation form, and the destination row the other way round
  wire [ROW_W-1:0] read_row = src_row + (read_form ? mapped_offset : walk_offset);
  wire [TAG_W-1:0] read_tag = {
    read_id_reg, read_last, dst_row + (read_form ? walk_offset : mapped_offset), acc_position
  };
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire tag_oldest_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire early_valid;
  // only the entry number and position are read from the early tag
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TAG_W-1:0] early_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TAG_W-1:0] rsp_tag;

  dbf_row_reader #(
      .ROW_W  (ROW_W),
      .LOG_L  (LOG_L),
      .TAG_W  (TAG_W),
      .CREDITS(QUEUE_DEPTH)
  ) u_row_reader (
      .clk(clk),
      .rst(rst),
      .s_valid(read_active && !read_error),
      .s_ready(request_ready),
      .s_row(read_row),
      .s_mode(read_form ? `DBF_SPM_MODE_AFFINE : `DBF_SPM_MODE_ROW),
      .s_k(read_form ? k_low : {LOG_L{1'b0}}),
      .s_c(read_form ? acc_position[LOG_L-1:0] : {LOG_L{1'b0}}),
      .s_boost(1'b0),
      .s_tag(read_tag),
      .credit_take(1'b0),
      .credit_return(out_pop),
      .credit_free(),
      .quiet(),
      .m_rd_req_valid(m_rd_req_valid),
      .m_rd_req_ready(m_rd_req_ready),
      .m_rd_req_row(m_rd_req_row),
      .m_rd_req_mode(m_rd_req_mode),
      .m_rd_req_k(m_rd_req_k),
      .m_rd_req_c(m_rd_req_c),
      .m_rd_req_boost(m_rd_req_boost),
      .early_valid(early_valid),
      .early_tag(early_tag),
      .rsp_valid(tag_oldest_valid),
      .rsp_tag(rsp_tag)
  );

  // response tags, one cycle ahead of the data
  wire [ID_W-1:0] early_id = early_tag[TAG_W-1-:ID_W];
  wire [POS_W-1:0] early_position = early_tag[POS_W-1:0];
  wire [POS_W-1:0] early_k2l = entry_k2l[early_id];
  wire early_negate = !entry_form[early_id];
  wire [WORD_W-1:0] early_q = entry_q[early_id];

  reg lane_valid_reg;
  reg [TAG_W-1:0] lane_tag_reg;
  wire [DATA_W-1:0] lane_result;

  always @(posedge clk) begin
    if (rst) begin
      lane_valid_reg <= 1'b0;
    end else begin
      lane_valid_reg <= s_rd_rsp_valid;
    end
  end

  always @(posedge clk) begin
    if (s_rd_rsp_valid) begin
      lane_tag_reg <= rsp_tag;
    end
  end

  // The lane controls are registered from the tags a cycle ahead, in copies
  // that serve at most FANOUT lanes, and the lane enable is the expected read
  // data valid. The position terms go to groups of POSITION_LANES lanes,
  // because each of their bits enters several gates of every lane's
  // position sum.
  wire [GROUPS-1:0] enable_copy;
  wire [GROUPS-1:0] negate_copy;
  wire [GROUPS*WORD_W-1:0] q_copy;
  wire [POSITION_GROUPS*POS_W-1:0] k2l_copy;
  wire [POSITION_GROUPS*POS_W-1:0] position_copy;
  wire [LANES-1:0] lane_negate;

  dbf_copy_reg #(
      .COPIES(GROUPS)
  ) u_enable_copy (
      .clk(clk),
      .rst(rst),
      .d  (early_valid),
      .q  (enable_copy)
  );

  dbf_copy_reg #(
      .COPIES(GROUPS),
      .RESET (0)
  ) u_negate_copy (
      .clk(clk),
      .rst(rst),
      .d  (early_negate),
      .q  (negate_copy)
  );

  dbf_copy_reg #(
      .WIDTH (WORD_W),
      .COPIES(GROUPS),
      .RESET (0)
  ) u_q_copy (
      .clk(clk),
      .rst(rst),
      .d  (early_q),
      .q  (q_copy)
  );

  dbf_copy_reg #(
      .WIDTH (POS_W),
      .COPIES(POSITION_GROUPS),
      .RESET (0)
  ) u_k2l_copy (
      .clk(clk),
      .rst(rst),
      .d  (early_k2l),
      .q  (k2l_copy)
  );

  dbf_copy_reg #(
      .WIDTH (POS_W),
      .COPIES(POSITION_GROUPS),
      .RESET (0)
  ) u_position_copy (
      .clk(clk),
      .rst(rst),
      .d  (early_position),
      .q  (position_copy)
  );

  genvar lane;
  generate
    // data lane b lands at position (k b + a) mod 2L of the destination row,
    // and the upper half of that range is negated
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam GROUP = lane / FANOUT;
      localparam POSITION_GROUP = lane / POSITION_LANES;
      localparam [POS_W-1:0] LANE_INDEX = lane;

      wire [POS_W-1:0] position = k2l_copy[POSITION_GROUP*POS_W+:POS_W] * LANE_INDEX
          + position_copy[POSITION_GROUP*POS_W+:POS_W];

      assign lane_negate[lane] = negate_copy[GROUP] && position[LOG_L];

      dbf_aut_lane u_lane (
          .clk   (clk),
          .enable(enable_copy[GROUP]),
          .negate(lane_negate[lane]),
          .q     (q_copy[GROUP*WORD_W+:WORD_W]),
          .word  (s_rd_rsp_data[lane*WORD_W+:WORD_W]),
          .result(lane_result[lane*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // write queue, sized by the read credits
  wire out_valid;
  wire [TAG_W-1:0] out_tag;
  wire [DATA_W-1:0] out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // observed by the bound checker
  wire queue_in_ready;
  wire [COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dbf_ram_fifo #(
      .WIDTH(TAG_W + DATA_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_write_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(lane_valid_reg),
      .s_ready(queue_in_ready),
      .s_data ({lane_tag_reg, lane_result}),
      .m_valid(out_valid),
      .m_ready(out_pop),
      .m_data ({out_tag, out_data}),
      .count  (queue_count)
  );

  wire [ID_W-1:0] out_id = out_tag[TAG_W-1-:ID_W];
  wire out_last = out_tag[TAG_W-1-ID_W];
  wire [ROW_W-1:0] out_row = out_tag[POS_W+:ROW_W];
  wire [LOG_L-1:0] out_offset = out_tag[LOG_L-1:0];
  wire out_form = entry_form[out_id];

  assign out_pop = out_valid && m_wr_req_ready;

  assign m_wr_req_valid = out_valid;
  assign m_wr_req_row = out_row;
  assign m_wr_req_mode = out_form ? `DBF_SPM_MODE_ROW : `DBF_SPM_MODE_AFFINE;
  assign m_wr_req_k = out_form ? {LOG_L{1'b0}} : entry_step[out_id][LOG_L-1:0];
  assign m_wr_req_c = out_form ? {LOG_L{1'b0}} : out_offset;
  assign m_wr_req_mask = {LANES{1'b1}};
  assign m_wr_req_data = out_data;

  // instruction flags and done reports, in issue order
  assign m_done_valid = entry_finished_reg[done_id_reg];
  assign m_done_slot = entry_slot[done_id_reg];
  assign m_done_status = entry_status[done_id_reg];

  always @(posedge clk) begin
    if (rst) begin
      entry_read_todo_reg <= {INSTR_DEPTH{1'b0}};
      entry_finished_reg <= {INSTR_DEPTH{1'b0}};
      done_id_reg <= {ID_W{1'b0}};
    end else begin
      if (i1_valid_reg) begin
        entry_read_todo_reg[i1_id_reg] <= 1'b1;
      end
      if (read_instr_done) begin
        entry_read_todo_reg[read_id_reg] <= 1'b0;
      end
      if (read_skip) begin
        entry_finished_reg[read_id_reg] <= 1'b1;
      end
      if (out_pop && out_last) begin
        entry_finished_reg[out_id] <= 1'b1;
      end
      if (done_take) begin
        entry_finished_reg[done_id_reg] <= 1'b0;
        done_id_reg <= done_id_reg + 1'b1;
      end
    end
  end

endmodule
