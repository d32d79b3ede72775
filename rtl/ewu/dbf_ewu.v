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

  // operand slots, in scratchpad read order
  localparam SLOT_D0 = 2;
  localparam SLOT_D1 = 4;
  localparam [SLOTS-1:0] MASK_A = 5'b00001;
  localparam [SLOTS-1:0] MASK_ALL = 5'b11111;
  localparam [SLOTS-1:0] CLEAR_KSIP_BEAT0 = 5'b00110;
  localparam [SLOTS-1:0] CLEAR_KSIP_BEAT1 = 5'b11001;

  // instruction table
  reg [INSTR_DEPTH-1:0] entry_read_todo_reg;
  reg [INSTR_DEPTH-1:0] entry_fire_todo_reg;
  reg [INSTR_DEPTH-1:0] entry_finished_reg;

  reg [SELECT_W-1:0] entry_select0[0:INSTR_DEPTH-1];
  reg [SELECT_W-1:0] entry_select1[0:INSTR_DEPTH-1];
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

  reg [ID_W-1:0] done_id_reg;
  reg [USED_W-1:0] used_reg;
  reg running_reg;

  always @(posedge clk) begin
    running_reg <= !rst;
  end

  // issue and decode
  wire decode_valid;
  wire [ID_W-1:0] decode_id;
  wire [SELECT_W-1:0] decode_select0;
  wire [SELECT_W-1:0] decode_select1;
  wire decode_chain_in;
  wire decode_chain_out;
  wire [SLOT_W-1:0] decode_chain_slot;
  wire decode_error;
  wire [`DBF_STATUS_W-1:0] decode_status;
  wire [`DBF_SLOT_W-1:0] decode_slot;
  wire [LOG_L-1:0] decode_last_row;
  wire [SLOTS-1:0] decode_read_mask;
  wire [SLOTS-1:0] decode_need0;
  wire [SLOTS-1:0] decode_need1;
  wire decode_two_beats;
  wire [SLOTS*ROW_W-1:0] decode_base;
  wire [WORD_W-1:0] decode_constant;
  wire [WORD_W-1:0] decode_offset_low;
  wire [WORD_W-1:0] decode_offset_high;

  wire issue_take = s_issue_valid && s_issue_ready;
  wire done_take = m_done_valid && m_done_ready;

  dbf_ewu_decode #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH),
      .LOG_L(LOG_L),
      .ROW_W(ROW_W),
      .ID_W(ID_W),
      .SLOTS(SLOTS),
      .SLOT_W(SLOT_W),
      .SELECT_W(SELECT_W)
  ) u_decode (
      .clk(clk),
      .rst(rst),
      .running(running_reg),
      .table_full(used_reg == INSTR_DEPTH[USED_W-1:0]),
      .s_issue_valid(s_issue_valid),
      .s_issue_ready(s_issue_ready),
      .s_issue_instr(s_issue_instr),
      .s_issue_slot(s_issue_slot),
      .s_issue_chain_in(s_issue_chain_in),
      .s_issue_chain_out(s_issue_chain_out),
      .lookup_index(lookup_index),
      .lookup_q(lookup_q),
      .lookup_loaded(lookup_loaded),
      .decode_valid(decode_valid),
      .decode_id(decode_id),
      .decode_select0(decode_select0),
      .decode_select1(decode_select1),
      .decode_chain_in(decode_chain_in),
      .decode_chain_out(decode_chain_out),
      .decode_chain_slot(decode_chain_slot),
      .decode_error(decode_error),
      .decode_status(decode_status),
      .decode_slot(decode_slot),
      .decode_last_row(decode_last_row),
      .decode_read_mask(decode_read_mask),
      .decode_need0(decode_need0),
      .decode_need1(decode_need1),
      .decode_two_beats(decode_two_beats),
      .decode_base(decode_base),
      .decode_constant(decode_constant),
      .decode_offset_low(decode_offset_low),
      .decode_offset_high(decode_offset_high)
  );

  always @(posedge clk) begin
    if (rst) begin
      used_reg <= {USED_W{1'b0}};
    end else begin
      used_reg <= used_reg + {{USED_W - 1{1'b0}}, issue_take} - {{USED_W - 1{1'b0}}, done_take};
    end
  end

  always @(posedge clk) begin
    if (decode_valid) begin
      entry_select0[decode_id] <= decode_select0;
      entry_select1[decode_id] <= decode_select1;
      entry_chain_in[decode_id] <= decode_chain_in;
      entry_chain_out[decode_id] <= decode_chain_out;
      entry_chain_slot[decode_id] <= decode_chain_slot;
      entry_error[decode_id] <= decode_error;
      entry_status[decode_id] <= decode_status;
      entry_slot[decode_id] <= decode_slot;
      entry_last_row[decode_id] <= decode_last_row;
      entry_read_mask[decode_id] <= decode_read_mask;
      entry_need0[decode_id] <= decode_need0;
      entry_need1[decode_id] <= decode_need1;
      entry_two_beats[decode_id] <= decode_two_beats;
      entry_base[decode_id] <= decode_base;
      entry_q[decode_id] <= lookup_q;
      entry_mu[decode_id] <= lookup_mu;
      entry_constant[decode_id] <= decode_constant;
      entry_offset_low[decode_id] <= decode_offset_low;
      entry_offset_high[decode_id] <= decode_offset_high;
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
          || (stage_valid_reg != {PIPE_STAGES{1'b0}}) || decode_valid;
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
  wire [SELECT_W-1:0] lane_select = fire_beat_reg ? entry_select1[fire_id_reg] :
      entry_select0[fire_id_reg];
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
  wire [ID_W-1:0] chain_id;
  wire chain_finished;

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
      .second_beat_fire(fire && fire_beat_reg),
      .out_id(out_id),
      .out_two_beats(entry_two_beats[out_id]),
      .out_to_chain(entry_chain_out[out_id]),
      .out_error(entry_error[out_id]),
      .out_base0(entry_base[out_id][SLOT_D0*ROW_W+:ROW_W]),
      .out_base1(entry_base[out_id][SLOT_D1*ROW_W+:ROW_W]),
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
      entry_read_todo_reg <= {INSTR_DEPTH{1'b0}};
      entry_fire_todo_reg <= {INSTR_DEPTH{1'b0}};
      entry_finished_reg <= {INSTR_DEPTH{1'b0}};
      done_id_reg <= {ID_W{1'b0}};
    end else begin
      if (decode_valid) begin
        entry_read_todo_reg[decode_id] <= 1'b1;
        entry_fire_todo_reg[decode_id] <= 1'b1;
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
