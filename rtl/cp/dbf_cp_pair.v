`include "dbf_defs.vh"

module dbf_cp_pair #(
    parameter RANGE_W = 11
) (
    input wire clk,
    input wire rst,

    input wire                         in_valid,
    input wire [     `DBF_INSTR_W-1:0] in_instr,
    input wire [                  1:0] in_ring,
    input wire [`DBF_RING_INDEX_W-1:0] in_index,
    input wire [                 31:0] in_seq,
    input wire                         in_consumer,
    input wire                         in_producer,
    input wire [      `DBF_UNIT_W-1:0] in_unit,
    input wire [    `DBF_STATUS_W-1:0] in_status,
    input wire                         in_absent,
    input wire                         in_fence,
    input wire                         in_modload,
    input wire                         in_poisonable,
    input wire [       10*RANGE_W-1:0] in_ranges,

    output wire                         ent_valid,
    output wire                         ent_pair,
    output wire [                  1:0] ent_ring,
    output wire                         ent_head_advance,
    output wire [`DBF_RING_INDEX_W-1:0] ent_head_next,
    output wire [     `DBF_INSTR_W-1:0] ent_a_instr,
    output wire [`DBF_RING_INDEX_W-1:0] ent_a_index,
    output wire [                 31:0] ent_a_seq,
    output wire [      `DBF_UNIT_W-1:0] ent_a_unit,
    output wire [    `DBF_STATUS_W-1:0] ent_a_status,
    output wire                         ent_a_fence,
    output wire                         ent_a_modload,
    output wire                         ent_a_poisonable,
    output wire [       10*RANGE_W-1:0] ent_a_ranges,
    output wire [     `DBF_INSTR_W-1:0] ent_b_instr,
    output wire [`DBF_RING_INDEX_W-1:0] ent_b_index,
    output wire [                 31:0] ent_b_seq,
    output wire [      `DBF_UNIT_W-1:0] ent_b_unit,
    output wire [    `DBF_STATUS_W-1:0] ent_b_status,
    output wire [       10*RANGE_W-1:0] ent_b_ranges,
    output wire                         busy
);

  localparam HOLD_W = `DBF_INSTR_W + `DBF_RING_INDEX_W + 32 + `DBF_UNIT_W + `DBF_STATUS_W + 4
      + 10 * RANGE_W;

  // held producer
  reg hold_valid_reg;
  reg [HOLD_W-1:0] hold_reg;

  wire [`DBF_INSTR_W-1:0] p_instr;
  wire [`DBF_RING_INDEX_W-1:0] p_index;
  wire [31:0] p_seq;
  wire [`DBF_UNIT_W-1:0] p_unit;
  wire [`DBF_STATUS_W-1:0] p_status;
  wire p_absent;
  wire p_fence;
  wire p_modload;
  wire p_poisonable;
  wire [10*RANGE_W-1:0] p_ranges;

  assign {p_instr, p_index, p_seq, p_unit, p_status, p_absent, p_fence, p_modload, p_poisonable,
          p_ranges} = hold_reg;

  wire take_hold = in_valid && in_producer;
  wire take_pair = in_valid && in_consumer;

  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= 1'b0;
    end else if (take_hold) begin
      hold_valid_reg <= 1'b1;
    end else if (take_pair) begin
      hold_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take_hold) begin
      hold_reg <= {
        in_instr,
        in_index,
        in_seq,
        in_unit,
        in_status,
        in_absent,
        in_fence,
        in_modload,
        in_poisonable,
        in_ranges
      };
    end
  end

  // pair rules
  wire [7:0] p_op = p_instr[`DBF_F_OPCODE];
  wire [7:0] c_op = in_instr[`DBF_F_OPCODE];
  wire p_transform = (p_op == `DBF_OP_NTT) || (p_op == `DBF_OP_INTT);
  wire c_transform = (c_op == `DBF_OP_NTT) || (c_op == `DBF_OP_INTT);
  wire p_elementwise = (p_op == `DBF_OP_ADD) || (p_op == `DBF_OP_SUB) || (p_op == `DBF_OP_MUL)
      || (p_op == `DBF_OP_MAC) || (p_op == `DBF_OP_SMUL) || (p_op == `DBF_OP_RESCALE);
  wire c_keyed = (c_op == `DBF_OP_ADD) || (c_op == `DBF_OP_SUB) || (c_op == `DBF_OP_MUL)
      || (c_op == `DBF_OP_MAC) || (c_op == `DBF_OP_SMUL) || (c_op == `DBF_OP_KSIP);
  wire c_elementwise = c_keyed || (c_op == `DBF_OP_RESCALE);
  wire p_lift = (p_op == `DBF_OP_P2LIFT);
  wire c_recover = (c_op == `DBF_OP_P2RECOVER);
  wire path_ok = (p_transform && c_elementwise) || (p_elementwise && c_transform)
      || ((p_op == `DBF_OP_KEYEXP) && c_keyed) || (p_lift && (c_op == `DBF_OP_NTT))
      || (p_transform && c_recover);

  reg [1:0] c_sources;

  always @(*) begin
    c_sources = 2'd0;
    if (c_transform || c_recover || c_op == `DBF_OP_SMUL) c_sources = 2'd1;
    if (c_op == `DBF_OP_ADD || c_op == `DBF_OP_SUB || c_op ==
        `DBF_OP_MUL
        || c_op == `DBF_OP_RESCALE)
      c_sources = 2'd2;
    if (c_op == `DBF_OP_MAC || c_op == `DBF_OP_KSIP) c_sources = 2'd3;
  end

  wire beta_zero = (p_lift && p_instr[197:192] == 6'd0) || (c_recover && in_instr[197:192] == 6'd0);
  wire pair_bad = !path_ok || in_instr[`DBF_F_CHAIN]
      || (p_instr[`DBF_F_LOGN] != in_instr[`DBF_F_LOGN])
      || (in_instr[`DBF_F_CSEL] >= c_sources) || beta_zero;
  wire p_failed = (p_status != `DBF_ST_OK) || p_absent;
  wire c_failed = (in_status != `DBF_ST_OK) || in_absent;

  reg [`DBF_STATUS_W-1:0] a_status;
  reg [`DBF_STATUS_W-1:0] b_status;

  always @(*) begin
    if (take_pair) begin
      a_status = p_absent ? `DBF_ST_UNIT_ABSENT : `DBF_ST_OK;
      if (c_failed) a_status = `DBF_ST_CHAIN_PARTNER;
      if (pair_bad) a_status = `DBF_ST_CHAIN;
      if (p_status != `DBF_ST_OK) a_status = p_status;
    end else begin
      a_status = in_absent ? `DBF_ST_UNIT_ABSENT : `DBF_ST_OK;
      if (in_status != `DBF_ST_OK) a_status = in_status;
    end
    b_status = in_absent ? `DBF_ST_UNIT_ABSENT : `DBF_ST_OK;
    if (p_failed || pair_bad) b_status = `DBF_ST_CHAIN_PARTNER;
    if (in_status != `DBF_ST_OK) b_status = in_status;
  end

  // entry register
  reg ent_valid_reg;
  reg ent_pair_reg;
  reg [1:0] ent_ring_reg;
  reg ent_head_advance_reg;
  reg [`DBF_RING_INDEX_W-1:0] ent_head_next_reg;
  reg [`DBF_INSTR_W-1:0] a_instr_reg;
  reg [`DBF_RING_INDEX_W-1:0] a_index_reg;
  reg [31:0] a_seq_reg;
  reg [`DBF_UNIT_W-1:0] a_unit_reg;
  reg [`DBF_STATUS_W-1:0] a_status_reg;
  reg a_fence_reg;
  reg a_modload_reg;
  reg a_poisonable_reg;
  reg [10*RANGE_W-1:0] a_ranges_reg;
  reg [`DBF_INSTR_W-1:0] b_instr_reg;
  reg [`DBF_RING_INDEX_W-1:0] b_index_reg;
  reg [31:0] b_seq_reg;
  reg [`DBF_UNIT_W-1:0] b_unit_reg;
  reg [`DBF_STATUS_W-1:0] b_status_reg;
  reg [10*RANGE_W-1:0] b_ranges_reg;

  wire emit = in_valid && !in_producer;
  wire fetch_error = (in_status == `DBF_ST_FETCH_ERROR);

  always @(posedge clk) begin
    if (rst) begin
      ent_valid_reg <= 1'b0;
    end else begin
      ent_valid_reg <= emit;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      ent_pair_reg <= take_pair;
      ent_ring_reg <= in_ring;
      ent_head_advance_reg <= !fetch_error;
      ent_head_next_reg <= in_index + 1'b1;
      a_status_reg <= a_status;
      if (take_pair) begin
        a_instr_reg <= p_instr;
        a_index_reg <= p_index;
        a_seq_reg <= p_seq;
        a_unit_reg <= p_unit;
        a_fence_reg <= p_fence;
        a_modload_reg <= p_modload;
        a_poisonable_reg <= p_poisonable;
        a_ranges_reg <= p_ranges;
      end else begin
        a_instr_reg <= in_instr;
        a_index_reg <= in_index;
        a_seq_reg <= in_seq;
        a_unit_reg <= in_unit;
        a_fence_reg <= in_fence;
        a_modload_reg <= in_modload;
        a_poisonable_reg <= in_poisonable;
        a_ranges_reg <= in_ranges;
      end
      b_instr_reg  <= in_instr;
      b_index_reg  <= in_index;
      b_seq_reg    <= in_seq;
      b_unit_reg   <= in_unit;
      b_status_reg <= b_status;
      b_ranges_reg <= in_ranges;
    end
  end

  assign ent_valid = ent_valid_reg;
  assign ent_pair = ent_pair_reg;
  assign ent_ring = ent_ring_reg;
  assign ent_head_advance = ent_head_advance_reg;
  assign ent_head_next = ent_head_next_reg;
  assign ent_a_instr = a_instr_reg;
  assign ent_a_index = a_index_reg;
  assign ent_a_seq = a_seq_reg;
  assign ent_a_unit = a_unit_reg;
  assign ent_a_status = a_status_reg;
  assign ent_a_fence = a_fence_reg;
  assign ent_a_modload = a_modload_reg;
  assign ent_a_poisonable = a_poisonable_reg;
  assign ent_a_ranges = a_ranges_reg;
  assign ent_b_instr = b_instr_reg;
  assign ent_b_index = b_index_reg;
  assign ent_b_seq = b_seq_reg;
  assign ent_b_unit = b_unit_reg;
  assign ent_b_status = b_status_reg;
  assign ent_b_ranges = b_ranges_reg;
  assign busy = hold_valid_reg || ent_valid_reg;

endmodule
