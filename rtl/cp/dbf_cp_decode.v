`include "dbf_defs.vh"

module dbf_cp_decode #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter NUM_MODULI = `DBF_NUM_MODULI_FULL,
    parameter ARRAY_ROWS = `DBF_ARRAY_ROWS_FULL,
    parameter ROWREG_DEPTH = `DBF_ROWREG_DEPTH_FULL,
    parameter [`DBF_NUM_UNITS-1:0] UNITS_PRESENT = {`DBF_NUM_UNITS{1'b1}},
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
    input wire                         in_fetch_error,

    input wire [  NUM_MODULI-1:0] mod_loaded,
    input wire [5*NUM_MODULI-1:0] mod_valuation,

    output wire                         out_valid,
    output wire [     `DBF_INSTR_W-1:0] out_instr,
    output wire [                  1:0] out_ring,
    output wire [`DBF_RING_INDEX_W-1:0] out_index,
    output wire [                 31:0] out_seq,
    output wire                         out_consumer,
    output wire                         out_producer,
    output wire [      `DBF_UNIT_W-1:0] out_unit,
    output wire [    `DBF_STATUS_W-1:0] out_status,
    output wire                         out_absent,
    output wire                         out_fence,
    output wire                         out_modload,
    output wire                         out_poisonable,
    output wire [       10*RANGE_W-1:0] out_ranges,
    output wire                         busy
);

  localparam LOG_L = $clog2(LANES);
  localparam LOGN_MAX = 2 * LOG_L;
  localparam LOGN_MIN = LOGN_MAX - 3;
  localparam NUM_BUFFERS = 8 * BANK_DEPTH / LANES;
  localparam ROWS_LOG = LOG_L - 3;
  localparam SPAN_W = 20;
  localparam END_W = 21;
  localparam [END_W-1:0] BUFFER_LIMIT = NUM_BUFFERS[END_W-1:0];
  localparam [16:0] MODULI_LIMIT = NUM_MODULI;
  localparam [16:0] ROWS_ROUND = (1 << ROWS_LOG) - 1;
  localparam LOG_AR = $clog2(ARRAY_ROWS);
  localparam GROUP_LOG = LOG_L - LOG_AR;
  localparam [31:0] FILE_WORDS = ROWREG_DEPTH;
  localparam LIMB_MASK_W = 3;

  wire [7:0] opcode = in_instr[`DBF_F_OPCODE];
  wire [4:0] logn = in_instr[`DBF_F_LOGN];
  wire [5:0] mod_index = in_instr[`DBF_F_MOD];
  wire [31:0] imm = in_instr[`DBF_F_IMM];
  wire [9:0] aux_low = in_instr[224+9:224];
  wire [63:0] addr = in_instr[`DBF_F_ADDR];
  wire [1:0] csel = in_instr[`DBF_F_CSEL];

  // opcode classes
  wire op_fence = (opcode == `DBF_OP_FENCE);
  wire op_load = (opcode == `DBF_OP_LOAD);
  wire op_store = (opcode == `DBF_OP_STORE);
  wire op_load2d = (opcode == `DBF_OP_LOAD2D);
  wire op_store2d = (opcode == `DBF_OP_STORE2D);
  wire op_modload = (opcode == `DBF_OP_MODLOAD);
  wire op_ntt = (opcode == `DBF_OP_NTT) || (opcode == `DBF_OP_INTT);
  wire op_two = (opcode == `DBF_OP_ADD) || (opcode == `DBF_OP_SUB) || (opcode == `DBF_OP_MUL);
  wire op_mac = (opcode == `DBF_OP_MAC);
  wire op_smul = (opcode == `DBF_OP_SMUL);
  wire op_rescale = (opcode == `DBF_OP_RESCALE);
  wire op_ksip = (opcode == `DBF_OP_KSIP);
  wire op_rowload = (opcode == `DBF_OP_ROWLOAD);
  wire op_bconv = (opcode == `DBF_OP_BCONV);
  wire op_matmul = (opcode == `DBF_OP_MATMUL);
  wire op_auto = (opcode == `DBF_OP_AUTO);
  wire op_keyexp = (opcode == `DBF_OP_KEYEXP);
  wire op_lift = (opcode == `DBF_OP_P2LIFT);
  wire op_recover = (opcode == `DBF_OP_P2RECOVER);
  wire op_send = (opcode == `DBF_OP_SEND);
  wire op_recv = (opcode == `DBF_OP_RECV);
  wire op_ew = op_two || op_mac || op_smul || op_rescale || op_ksip;
  wire op_array = op_rowload || op_bconv || op_matmul;
  wire op_mem = op_load || op_store || op_load2d || op_store2d || op_modload;
  wire op_p2 = op_lift || op_recover;
  wire op_xch = op_send || op_recv;
  wire op_legal = op_fence || op_mem || op_ntt || op_ew || op_array || op_auto || op_keyexp
      || op_p2 || op_xch;

  reg [`DBF_UNIT_W-1:0] unit;

  always @(*) begin
    unit = `DBF_UNIT_CP;
    if (op_mem) unit = `DBF_UNIT_MEM;
    if (op_ntt) unit = `DBF_UNIT_NTT;
    if (op_ew) unit = `DBF_UNIT_EWU;
    if (op_array) unit = `DBF_UNIT_MSA;
    if (op_auto) unit = `DBF_UNIT_AUT;
    if (op_keyexp) unit = `DBF_UNIT_KXU;
    if (op_p2) unit = `DBF_UNIT_P2U;
    if (op_xch) unit = `DBF_UNIT_XCH;
  end

  wire uses_logn = op_load || op_store || op_ntt || op_ew || op_bconv || op_matmul || op_auto
      || op_keyexp || op_p2 || op_xch;
  wire uses_mod = op_modload || op_ntt || op_ew || op_bconv || op_matmul || op_auto || op_keyexp
      || op_p2;
  // MATMUL works on whole rows and ignores LOGN
  wire logn_bad = uses_logn && !op_matmul && ((logn < LOGN_MIN[4:0]) || (logn > LOGN_MAX[4:0]));
  wire [1:0] shift = logn[1:0] - LOGN_MIN[1:0];

  // scratch moduli for power-of-two limbs: smallest m with 31 m > 2 beta + log2 N + 1
  wire [5:0] beta = imm[5:0];
  wire [7:0] lift_bits = {1'b0, beta, 1'b0} + {3'd0, logn} + 8'd1;
  wire [2:0] scratch = 3'd1 + {2'd0, lift_bits >= 8'd31} + {2'd0, lift_bits >= 8'd62}
      + {2'd0, lift_bits >= 8'd93} + {2'd0, lift_bits >= 8'd124} + {2'd0, lift_bits >= 8'd155};

  wire [15:0] k_count = imm[15:0];
  wire [15:0] m_count = imm[31:16];
  reg [16:0] mod_count;

  always @(*) begin
    mod_count = 17'd1;
    if (op_bconv && m_count != 16'd0) mod_count = {1'b0, m_count};
    if (op_p2) mod_count = {14'd0, scratch};
  end

  // illegal fields
  wire reserved_set = (in_instr[`DBF_F_RSVD0] != 2'd0) || (in_instr[`DBF_F_RSVD1] != 3'd0)
      || (in_instr[`DBF_F_RSVD2] != 2'd0);
  wire unused_set = (in_instr[`DBF_F_ACC] && !op_ksip) || (in_instr[`DBF_F_FORM] && !op_auto)
      || (in_instr[`DBF_F_SPLIT] && !(op_bconv || op_matmul)) || ((csel != 2'd0) && !in_consumer)
      || ((logn != 5'd0) && !uses_logn) || ((mod_index != 6'd0) && !uses_mod);
  wire align_bad = ((op_load || op_store) && (addr[9:0] != 10'd0))
      || ((op_load2d || op_store2d) && ((addr[9:0] != 10'd0) || (aux_low != 10'd0)))
      || (op_modload && (addr[5:0] != 6'd0));
  wire table_bad = (uses_mod && ({11'd0, mod_index} + mod_count > MODULI_LIMIT))
      || (op_rescale && ({11'd0, aux_low[5:0]} >= MODULI_LIMIT));
  wire rows_bad = (op_load2d || op_store2d || op_rowload) && (k_count == 16'd0);
  wire [31:0] file_end = {16'd0, in_instr[224+15:224]} + ({16'd0, k_count} << GROUP_LOG);
  wire file_bad = op_rowload && (file_end > FILE_WORDS);
  wire outputs_bad = (op_bconv || op_matmul) && (m_count == 16'd0);
  wire [32:0] two_n = 33'd1 << ({1'b0, logn} + 6'd1);
  wire auto_bad = op_auto && (!imm[0] || ({1'b0, imm} >= two_n));
  wire field_bad = reserved_set || unused_set || align_bad || table_bad || rows_bad || auto_bad
      || file_bad || outputs_bad;

  // weight rows per array row: ceil(M / P) with P array rows, or half of them in split mode
  wire [4:0] tile_log = in_instr[`DBF_F_SPLIT] ? LOG_AR[4:0] - 5'd1 : LOG_AR[4:0];
  wire [16:0] tile_round = (17'd1 << tile_log) - 17'd1;
  wire [16:0] weight_rows = ({1'b0, m_count} + tile_round) >> tile_log;

  wire k_bad = (op_bconv && ((k_count == 16'd0) || (k_count > 16'd15)))
      || (op_matmul && ((k_count < 16'd64) || (k_count > 16'd4608)));
  wire beta_bad = op_p2 && (beta > 6'd31);

  // buffer spans
  wire [16:0] row_buffers = ({1'b0, k_count} + ROWS_ROUND) >> ROWS_LOG;
  wire [16:0] out_row_buffers = ({1'b0, m_count} + ROWS_ROUND) >> ROWS_LOG;
  wire [SPAN_W-1:0] limb_span = {{(SPAN_W - 1) {1'b0}}, 1'b1} << shift;
  wire [LIMB_MASK_W-1:0] limb_mask = ~({LIMB_MASK_W{1'b1}} << shift);
  reg [SPAN_W-1:0] src0_span;
  reg [SPAN_W-1:0] dst0_span;

  always @(*) begin
    src0_span = limb_span;
    if (op_store2d || op_rowload || op_matmul) src0_span = {3'd0, row_buffers};
    if (op_keyexp) src0_span = {{(SPAN_W - 1) {1'b0}}, 1'b1};
    if (op_bconv) src0_span = {4'd0, k_count} << shift;
    if (op_recover) src0_span = {{(SPAN_W - 3) {1'b0}}, scratch} << shift;
    dst0_span = limb_span;
    if (op_load2d) dst0_span = {3'd0, row_buffers};
    if (op_bconv) dst0_span = {4'd0, m_count} << shift;
    if (op_matmul) dst0_span = {3'd0, out_row_buffers};
    if (op_lift) dst0_span = {{(SPAN_W - 3) {1'b0}}, scratch} << shift;
  end

  wire use_src0 = (op_store || op_store2d || op_ntt || op_ew || op_rowload || op_bconv
      || op_matmul || op_auto || op_keyexp || op_p2 || op_send)
      && !(in_consumer && csel == `DBF_CSEL_SRC0);
  wire use_src1 = (op_two || op_mac || op_rescale || op_ksip)
      && !(in_consumer && csel == `DBF_CSEL_SRC1);
  wire use_src2 = (op_mac || op_ksip) && !(in_consumer && csel == `DBF_CSEL_SRC2);
  wire use_dst0 = (op_load || op_load2d || op_ntt || op_ew || op_bconv || op_matmul || op_auto
      || op_keyexp || op_p2 || op_recv) && !in_producer;
  wire use_dst1 = op_ksip && !in_producer;

  // stage 1
  reg d1_valid_reg;
  reg [`DBF_INSTR_W-1:0] d1_instr_reg;
  reg [1:0] d1_ring_reg;
  reg [`DBF_RING_INDEX_W-1:0] d1_index_reg;
  reg [31:0] d1_seq_reg;
  reg d1_consumer_reg;
  reg d1_producer_reg;
  reg d1_error_reg;
  reg [`DBF_UNIT_W-1:0] d1_unit_reg;
  reg d1_legal_reg;
  reg d1_field_bad_reg;
  reg d1_logn_bad_reg;
  reg d1_k_bad_reg;
  reg d1_beta_bad_reg;
  reg d1_array_reg;
  reg [16:0] d1_weight_rows_reg;
  reg d1_overlap_src_reg;
  reg d1_overlap_dst_reg;
  reg d1_overlap_limbs_reg;
  reg [LIMB_MASK_W-1:0] d1_limb_mask_reg;
  reg d1_needs_mod_reg;
  reg d1_rescale_reg;
  reg d1_root_reg;
  reg [16:0] d1_mod_count_reg;
  reg [4:0] d1_use_reg;
  reg [SPAN_W-1:0] d1_src0_span_reg;
  reg [SPAN_W-1:0] d1_dst0_span_reg;
  reg [SPAN_W-1:0] d1_limb_span_reg;
  reg d1_fence_reg;
  reg d1_modload_reg;
  reg d1_poisonable_reg;
  reg d1_spans_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      d1_valid_reg <= 1'b0;
    end else begin
      d1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    d1_instr_reg <= in_instr;
    d1_ring_reg <= in_ring;
    d1_index_reg <= in_index;
    d1_seq_reg <= in_seq;
    d1_consumer_reg <= in_consumer;
    d1_producer_reg <= in_producer;
    d1_error_reg <= in_fetch_error;
    d1_unit_reg <= unit;
    d1_legal_reg <= op_legal;
    d1_field_bad_reg <= field_bad;
    d1_logn_bad_reg <= logn_bad;
    d1_k_bad_reg <= k_bad;
    d1_beta_bad_reg <= beta_bad;
    d1_array_reg <= op_bconv || op_matmul;
    d1_weight_rows_reg <= weight_rows;
    d1_overlap_src_reg <= op_auto || op_bconv || op_matmul;
    d1_overlap_dst_reg <= op_ksip;
    d1_overlap_limbs_reg <= op_p2;
    d1_limb_mask_reg <= limb_mask;
    d1_needs_mod_reg <= uses_mod && !op_modload;
    d1_rescale_reg <= op_rescale;
    d1_root_reg <= op_ntt;
    d1_mod_count_reg <= mod_count;
    d1_use_reg <= {use_dst1, use_dst0, use_src2, use_src1, use_src0};
    d1_src0_span_reg <= src0_span;
    d1_dst0_span_reg <= dst0_span;
    d1_limb_span_reg <= limb_span;
    d1_fence_reg <= op_fence;
    d1_modload_reg <= op_modload;
    d1_poisonable_reg <= op_load || op_load2d || op_recv;
    d1_spans_valid_reg <= !logn_bad;
  end

  // stage 2: range ends, overlap and modulus table
  wire [15:0] d1_src0 = d1_instr_reg[`DBF_F_SRC0];
  wire [15:0] d1_src1 = d1_instr_reg[`DBF_F_SRC1];
  wire [15:0] d1_src2 = d1_instr_reg[`DBF_F_SRC2];
  wire [15:0] d1_dst0 = d1_instr_reg[`DBF_F_DST0];
  wire [15:0] d1_dst1 = d1_instr_reg[`DBF_F_DST1];
  wire [END_W-1:0] src0_end = {5'd0, d1_src0} + {1'b0, d1_src0_span_reg};
  wire [END_W-1:0] src1_end = {5'd0, d1_src1} + {1'b0, d1_limb_span_reg};
  wire [END_W-1:0] src2_end = {5'd0, d1_src2} + {1'b0, d1_limb_span_reg};
  wire [END_W-1:0] dst0_end = {5'd0, d1_dst0} + {1'b0, d1_dst0_span_reg};
  wire [END_W-1:0] dst1_end = {5'd0, d1_dst1} + {1'b0, d1_limb_span_reg};
  wire [4:0] over_limit = {
    dst1_end > BUFFER_LIMIT,
    dst0_end > BUFFER_LIMIT,
    src2_end > BUFFER_LIMIT,
    src1_end > BUFFER_LIMIT,
    src0_end > BUFFER_LIMIT
  };
  wire range_bad = d1_spans_valid_reg && ((over_limit & d1_use_reg) != 5'd0);
  wire d1_src0_empty = (d1_src0_span_reg == {SPAN_W{1'b0}});
  wire d1_dst0_empty = (d1_dst0_span_reg == {SPAN_W{1'b0}});
  wire src0_meets_dst0 = ({5'd0, d1_src0} < dst0_end) && ({5'd0, d1_dst0} < src0_end);
  wire overlap_src = d1_overlap_src_reg && !d1_src0_empty && !d1_dst0_empty && src0_meets_dst0;
  wire overlap_dst = d1_overlap_dst_reg && ({5'd0, d1_dst0} < dst1_end)
      && ({5'd0, d1_dst1} < dst0_end);

  // power-of-two limbs meet a source only limb for limb
  wire limb_aligned = ((d1_src0[LIMB_MASK_W-1:0] ^ d1_dst0[LIMB_MASK_W-1:0]) & d1_limb_mask_reg)
      == {LIMB_MASK_W{1'b0}};
  // The limb index k needs no compare of its own. A one-limb range that meets the m-limb range
  // starts less than one limb below it and below its end, so aligned starts give 0 <= k < m.
  wire overlap_limbs = d1_overlap_limbs_reg && d1_use_reg[0] && d1_use_reg[3] && src0_meets_dst0
      && !limb_aligned;

  wire [5:0] d1_mod = d1_instr_reg[`DBF_F_MOD];
  wire [5:0] d1_aux_mod = d1_instr_reg[192+32+5:192+32];
  wire [4:0] d1_logn = d1_instr_reg[`DBF_F_LOGN];
  wire [NUM_MODULI-1:0] first_moduli = ~({NUM_MODULI{1'b1}} << d1_mod_count_reg);
  wire [NUM_MODULI-1:0] needed_moduli = first_moduli << d1_mod;
  wire [NUM_MODULI-1:0] rescale_modulus = {{(NUM_MODULI - 1) {1'b0}}, 1'b1} << d1_aux_mod;
  wire mod_missing = d1_needs_mod_reg && (((needed_moduli & ~mod_loaded) != {NUM_MODULI{1'b0}})
      || (d1_rescale_reg && ((rescale_modulus & ~mod_loaded) != {NUM_MODULI{1'b0}})));
  wire mod_in_table = ({26'd0, d1_mod} < NUM_MODULI);
  wire [4:0] valuation = mod_in_table ? mod_valuation[5*d1_mod+:5] : 5'd0;
  wire root_bad = d1_root_reg && ({1'b0, valuation} < {1'b0, d1_logn} + 6'd1);

  reg [RANGE_W-1:0] range_start[0:4];
  reg [RANGE_W-1:0] range_end[0:4];
  integer n;

  always @(*) begin
    range_start[0] = d1_src0[RANGE_W-1:0];
    range_end[0]   = src0_end[RANGE_W-1:0];
    range_start[1] = d1_src1[RANGE_W-1:0];
    range_end[1]   = src1_end[RANGE_W-1:0];
    range_start[2] = d1_src2[RANGE_W-1:0];
    range_end[2]   = src2_end[RANGE_W-1:0];
    range_start[3] = d1_dst0[RANGE_W-1:0];
    range_end[3]   = dst0_end[RANGE_W-1:0];
    range_start[4] = d1_dst1[RANGE_W-1:0];
    range_end[4]   = dst1_end[RANGE_W-1:0];
    for (n = 0; n < 5; n = n + 1) begin
      if (!d1_use_reg[n] || !d1_spans_valid_reg) begin
        range_start[n] = {RANGE_W{1'b0}};
        range_end[n]   = {RANGE_W{1'b0}};
      end
    end
  end

  // row register file words that the weights need
  wire [32:0] weight_words = d1_weight_rows_reg * d1_instr_reg[207:192];
  wire file_short = d1_array_reg && (weight_words > {1'b0, FILE_WORDS});

  // delay to the bound result
  localparam META_W = `DBF_INSTR_W + 2 + `DBF_RING_INDEX_W + 32 + 3 + `DBF_UNIT_W + 3;
  localparam CHECK_W = 10;
  localparam PIPE_W = META_W + CHECK_W + 10 * RANGE_W;

  reg [PIPE_W-1:0] pipe_reg[0:3];
  reg [3:0] pipe_valid_reg;
  wire [10*RANGE_W-1:0] d2_ranges = {
    range_end[4],
    range_start[4],
    range_end[3],
    range_start[3],
    range_end[2],
    range_start[2],
    range_end[1],
    range_start[1],
    range_end[0],
    range_start[0]
  };
  wire [CHECK_W-1:0] d2_checks = {
    d1_legal_reg,
    d1_field_bad_reg,
    range_bad,
    d1_logn_bad_reg,
    mod_missing,
    root_bad,
    d1_k_bad_reg || file_short,
    d1_array_reg,
    d1_beta_bad_reg,
    overlap_src || overlap_dst || overlap_limbs
  };
  wire [META_W-1:0] d2_meta = {
    d1_instr_reg,
    d1_ring_reg,
    d1_index_reg,
    d1_seq_reg,
    d1_consumer_reg,
    d1_producer_reg,
    d1_error_reg,
    d1_unit_reg,
    d1_fence_reg,
    d1_modload_reg,
    d1_poisonable_reg
  };

  always @(posedge clk) begin
    if (rst) begin
      pipe_valid_reg <= 4'd0;
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[2:0], d1_valid_reg};
    end
  end

  always @(posedge clk) begin
    pipe_reg[0] <= {d2_meta, d2_checks, d2_ranges};
    pipe_reg[1] <= pipe_reg[0];
    pipe_reg[2] <= pipe_reg[1];
    pipe_reg[3] <= pipe_reg[2];
  end

  wire over;

  dbf_cp_bound u_bound (
      .clk  (clk),
      .k    (k_count),
      .a_max(addr[31:0]),
      .b_max(addr[63:32]),
      .over (over)
  );

  // stage 6 outputs, aligned with the bound result
  wire [PIPE_W-1:0] d5 = pipe_reg[3];
  wire [10*RANGE_W-1:0] d5_ranges = d5[10*RANGE_W-1:0];
  wire [CHECK_W-1:0] d5_checks = d5[10*RANGE_W+:CHECK_W];
  wire [META_W-1:0] d5_meta = d5[PIPE_W-1-:META_W];
  wire d5_error = d5_meta[3+`DBF_UNIT_W+0];
  wire [`DBF_UNIT_W-1:0] d5_unit = d5_meta[3+:`DBF_UNIT_W];

  reg [`DBF_STATUS_W-1:0] status;

  always @(*) begin
    status = `DBF_ST_OK;
    if (d5_checks[0]) status = `DBF_ST_OVERLAP;
    if (d5_checks[1]) status = `DBF_ST_BETA_RANGE;
    if (d5_checks[2] && over) status = `DBF_ST_OVERFLOW_BOUND;
    if (d5_checks[3]) status = `DBF_ST_K_RANGE;
    if (d5_checks[4]) status = `DBF_ST_MOD_ROOT;
    if (d5_checks[5]) status = `DBF_ST_MOD_NOT_LOADED;
    if (d5_checks[6]) status = `DBF_ST_LOGN_RANGE;
    if (d5_checks[7]) status = `DBF_ST_BUFFER_RANGE;
    if (d5_checks[8]) status = `DBF_ST_ILLEGAL_FIELD;
    if (!d5_checks[9]) status = `DBF_ST_ILLEGAL_OPCODE;
    if (d5_error) status = `DBF_ST_FETCH_ERROR;
  end

  assign out_valid = pipe_valid_reg[3];
  assign {out_instr, out_ring, out_index, out_seq, out_consumer, out_producer} =
      d5_meta[META_W-1:3+`DBF_UNIT_W+1];
  assign out_unit = d5_error ? `DBF_UNIT_CP : d5_unit;
  assign out_status = status;
  assign out_absent = !d5_error && !UNITS_PRESENT[d5_unit];
  assign out_fence = d5_meta[2] && !d5_error && d5_checks[9];
  assign out_modload = d5_meta[1] && !d5_error;
  assign out_poisonable = d5_meta[0];
  assign out_ranges = d5_ranges;
  assign busy = d1_valid_reg || (pipe_valid_reg != 4'd0);

endmodule
