`include "dbf_defs.vh"

module dbf_ntt #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter NUM_MODULI = `DBF_NUM_MODULI_FULL,
    parameter LOG_L = $clog2(LANES),
    parameter ROW_W = $clog2(BANK_DEPTH)
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         retained_rst,
    input  wire                         s_issue_valid,
    output wire                         s_issue_ready,
    input  wire [     `DBF_INSTR_W-1:0] s_issue_instr,
    input  wire [      `DBF_SLOT_W-1:0] s_issue_slot,
    input  wire                         s_issue_chain_in,
    input  wire                         s_issue_chain_out,
    output wire                         m_done_valid,
    input  wire                         m_done_ready,
    output wire [      `DBF_SLOT_W-1:0] m_done_slot,
    output wire [    `DBF_STATUS_W-1:0] m_done_status,
    output wire                         m_rd_req_valid,
    input  wire                         m_rd_req_ready,
    output wire [            ROW_W-1:0] m_rd_req_row,
    output wire                         m_rd_req_mode,
    output wire [            LOG_L-1:0] m_rd_req_k,
    output wire [            LOG_L-1:0] m_rd_req_c,
    output wire                         m_rd_req_boost,
    input  wire                         s_rd_rsp_valid,
    input  wire [`DBF_WORD_W*LANES-1:0] s_rd_rsp_data,
    output wire                         m_wr_req_valid,
    input  wire                         m_wr_req_ready,
    output wire [            ROW_W-1:0] m_wr_req_row,
    output wire                         m_wr_req_mode,
    output wire [            LOG_L-1:0] m_wr_req_k,
    output wire [            LOG_L-1:0] m_wr_req_c,
    output wire [            LANES-1:0] m_wr_req_mask,
    output wire [`DBF_WORD_W*LANES-1:0] m_wr_req_data,
    input  wire                         s_chain_valid,
    output wire                         s_chain_ready,
    input  wire [`DBF_WORD_W*LANES-1:0] s_chain_data,
    // rows are counted from LOGN, so the last flag of the chain is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                         s_chain_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                         m_chain_valid,
    input  wire                         m_chain_ready,
    output wire [`DBF_WORD_W*LANES-1:0] m_chain_data,
    output wire                         m_chain_last,
    input  wire                         s_ntt_mod_valid,
    output wire                         s_ntt_mod_ready,
    input  wire [ `DBF_MOD_INDEX_W-1:0] s_ntt_mod_index,
    input  wire [      `DBF_WORD_W-1:0] s_ntt_mod_q,
    input  wire [      `DBF_WORD_W-1:0] s_ntt_mod_q_inv_neg,
    input  wire [      `DBF_WORD_W-1:0] s_ntt_mod_r2,
    input  wire [      `DBF_WORD_W-1:0] s_ntt_mod_root,
    // inverse powers come from the same power tables as psi^(2^w - e)
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `DBF_WORD_W-1:0] s_ntt_mod_root_inv,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                  4:0] s_ntt_mod_valuation
);

  localparam WORD_W = `DBF_WORD_W;
  localparam DATA_W = WORD_W * LANES;
  localparam MONT = `DBF_MONT_LATENCY;
  localparam LAYER_LAT = MONT + 2;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam REC_SLOTS = MONT + 1;
  localparam SLOT_W = 4;
  localparam MOD_W = $clog2(NUM_MODULI);
  localparam FRAME_ROWS = 3 * LANES;
  localparam FRAME_W = $clog2(FRAME_ROWS);
  localparam JOIN_DEPTH = 10;

  // the pipe moves on a decision taken ADVANCE_LEAD cycles earlier, so the
  // result queue keeps a free row for every beat that can arrive meanwhile
  // and one for its read register
  localparam ADVANCE_LEAD = 2;
  localparam OUT_DEPTH = 5 + ADVANCE_LEAD;
  localparam integer OUT_LIMIT = OUT_DEPTH - 1 - ADVANCE_LEAD;
  localparam COPY_LOADS = 32;

  // pipeline stages
  localparam JOIN = 8;
  localparam FIRST_LAYER = JOIN + 1;
  localparam LAST_LAYER_OUT = FIRST_LAYER + LAYER_LAT * LOG_L;
  localparam OUT = LAST_LAYER_OUT + 1;

  // beat tag fields
  localparam T_QUEUE = 0;
  localparam T_PASS2 = T_QUEUE + QUEUE_W;
  localparam T_INV = T_PASS2 + 1;
  localparam T_SIZE = T_INV + 1;
  localparam T_BEAT = T_SIZE + 2;
  localparam T_LAST = T_BEAT + LOG_L;
  localparam T_ACTIVE = T_LAST + 1;
  localparam T_SLOT = T_ACTIVE + LOG_L;
  localparam T_SEED = T_SLOT + SLOT_W;
  localparam T_MOD = T_SEED + 1;
  localparam T_LPOINT = T_MOD + MOD_W;
  localparam T_FRAME = T_LPOINT + 1;
  localparam T_CHAIN = T_FRAME + FRAME_W;
  localparam T_ROW = T_CHAIN + 1;
  localparam T_Q = T_ROW + ROW_W;
  localparam T_QINV = T_Q + WORD_W;
  localparam T_ONE = T_QINV + WORD_W;
  localparam TAG_W = T_ONE + WORD_W;

  wire advance;
  wire [OUT:0] valid_next;
  wire [TAG_W-1:0] tag[0:OUT];

  // modulus tables
  wire tables_busy;
  wire [MOD_W-1:0] lookup_index;
  wire [WORD_W-1:0] lookup_q;
  wire [WORD_W-1:0] lookup_q_inv_neg;
  wire [WORD_W-1:0] lookup_one;
  wire pos_wr_en;
  wire [WORD_W*LANES/2-1:0] pos_wr_data;
  wire [LOG_L-1:0] seed_wr_en;
  wire [MOD_W-1:0] wr_mod;
  wire wr_inverse;
  wire wr_lpoint;
  wire [1:0] wr_size;
  wire [SLOT_W-1:0] wr_slot;
  wire [WORD_W-1:0] factor_wr_data;

  dbf_ntt_tables #(
      .LANES     (LANES),
      .NUM_MODULI(NUM_MODULI),
      .REC_SLOTS (REC_SLOTS)
  ) u_tables (
      .clk             (clk),
      .rst             (rst),
      .retained_rst    (retained_rst),
      .s_mod_valid     (s_ntt_mod_valid),
      .s_mod_ready     (s_ntt_mod_ready),
      .s_mod_index     (s_ntt_mod_index),
      .s_mod_q         (s_ntt_mod_q),
      .s_mod_q_inv_neg (s_ntt_mod_q_inv_neg),
      .s_mod_r2        (s_ntt_mod_r2),
      .s_mod_root      (s_ntt_mod_root),
      .s_mod_valuation (s_ntt_mod_valuation),
      .busy            (tables_busy),
      .lookup_index    (lookup_index),
      .lookup_q        (lookup_q),
      .lookup_q_inv_neg(lookup_q_inv_neg),
      .lookup_one      (lookup_one),
      .pos_wr_en       (pos_wr_en),
      .pos_wr_data     (pos_wr_data),
      .seed_wr_en      (seed_wr_en),
      .wr_mod          (wr_mod),
      .wr_inverse      (wr_inverse),
      .wr_lpoint       (wr_lpoint),
      .wr_size         (wr_size),
      .wr_slot         (wr_slot),
      .factor_wr_data  (factor_wr_data)
  );

  // chain input
  wire chain_valid;
  wire chain_pop;
  wire [DATA_W-1:0] chain_data;

  dbf_skid #(
      .WIDTH(DATA_W)
  ) u_chain_in (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_chain_valid),
      .s_ready(s_chain_ready),
      .s_data (s_chain_data),
      .m_valid(chain_valid),
      .m_ready(chain_pop),
      .m_data (chain_data)
  );

  // scheduler
  wire written_valid;
  wire [QUEUE_W-1:0] written_index;
  wire finished_valid;
  wire [QUEUE_W-1:0] finished_index;
  wire beat_valid;
  wire [TAG_W-1:0] beat_tag;

  dbf_ntt_sched #(
      .LANES      (LANES),
      .BANK_DEPTH (BANK_DEPTH),
      .NUM_MODULI (NUM_MODULI),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .REC_SLOTS  (REC_SLOTS)
  ) u_sched (
      .clk              (clk),
      .rst              (rst),
      .advance          (advance),
      .tables_busy      (tables_busy),
      .s_issue_valid    (s_issue_valid),
      .s_issue_ready    (s_issue_ready),
      .s_issue_instr    (s_issue_instr),
      .s_issue_slot     (s_issue_slot),
      .s_issue_chain_in (s_issue_chain_in),
      .s_issue_chain_out(s_issue_chain_out),
      .m_done_valid     (m_done_valid),
      .m_done_ready     (m_done_ready),
      .m_done_slot      (m_done_slot),
      .m_done_status    (m_done_status),
      .m_rd_req_valid   (m_rd_req_valid),
      .m_rd_req_ready   (m_rd_req_ready),
      .m_rd_req_row     (m_rd_req_row),
      .s_rd_rsp_valid   (s_rd_rsp_valid),
      .chain_valid      (chain_valid),
      .chain_pop        (chain_pop),
      .lookup_index     (lookup_index),
      .lookup_q         (lookup_q),
      .lookup_q_inv_neg (lookup_q_inv_neg),
      .lookup_one       (lookup_one),
      .written_valid    (written_valid),
      .written_index    (written_index),
      .finished_valid   (finished_valid),
      .finished_index   (finished_index),
      .beat_valid       (beat_valid),
      .beat_queue       (beat_tag[T_QUEUE+:QUEUE_W]),
      .beat_pass2       (beat_tag[T_PASS2]),
      .beat_inverse     (beat_tag[T_INV]),
      .beat_size        (beat_tag[T_SIZE+:2]),
      .beat_index       (beat_tag[T_BEAT+:LOG_L]),
      .beat_last        (beat_tag[T_LAST]),
      .beat_active      (beat_tag[T_ACTIVE+:LOG_L]),
      .beat_slot        (beat_tag[T_SLOT+:SLOT_W]),
      .beat_seed        (beat_tag[T_SEED]),
      .beat_mod         (beat_tag[T_MOD+:MOD_W]),
      .beat_lpoint      (beat_tag[T_LPOINT]),
      .beat_frame       (beat_tag[T_FRAME+:FRAME_W]),
      .beat_chain       (beat_tag[T_CHAIN]),
      .beat_row         (beat_tag[T_ROW+:ROW_W]),
      .beat_q           (beat_tag[T_Q+:WORD_W]),
      .beat_q_inv_neg   (beat_tag[T_QINV+:WORD_W]),
      .beat_one         (beat_tag[T_ONE+:WORD_W])
  );

  // stall decision and its copies
  localparam STAGES = OUT + 1;
  localparam TAG_CHUNKS = (TAG_W + COPY_LOADS - 1) / COPY_LOADS;
  localparam TAG_COPIES = STAGES * TAG_CHUNKS;
  localparam TAG_LEAVES = (TAG_COPIES + COPY_LOADS - 1) / COPY_LOADS;
  // a stage valid bit feeds its own select and the look-ahead logic, so one
  // copy serves half as many stages as it would bits
  localparam VALID_STAGES = COPY_LOADS / 2;
  localparam VALID_COPIES = (STAGES + VALID_STAGES - 1) / VALID_STAGES;
  localparam LANE_LEAVES = (LANES + COPY_LOADS - 1) / COPY_LOADS;
  localparam MISC_COPIES = 5 + LOG_L;

  localparam ROOT_TAG = 0;
  localparam ROOT_VALID = ROOT_TAG + TAG_LEAVES;
  localparam ROOT_IN = ROOT_VALID + 1;
  localparam ROOT_OUT = ROOT_IN + LANE_LEAVES;
  localparam ROOT_MISC = ROOT_OUT + LANE_LEAVES;
  localparam ROOT_FRAMES = ROOT_MISC + 1;
  localparam ROOT_AHEAD = ROOT_FRAMES + 1;
  localparam ROOT_LAYER = ROOT_AHEAD + 1;
  localparam ROOTS = ROOT_LAYER + LOG_L;

  localparam MISC_SCHED = 0;
  localparam MISC_QUEUE = 1;
  localparam MISC_JOIN_AHEAD = 2;
  localparam MISC_OUT_AHEAD = 3;
  localparam MISC_PASS2 = 4;
  localparam MISC_READ = 5;

  wire [$clog2(OUT_DEPTH + 1)-1:0] out_count;
  wire advance_decision = (out_count <= OUT_LIMIT[$clog2(OUT_DEPTH+1)-1:0]);
  wire [ROOTS-1:0] advance_root;
  wire [TAG_COPIES-1:0] tag_advance;
  wire [VALID_COPIES-1:0] valid_advance;
  wire [LANES-1:0] in_advance;
  wire [LANES-1:0] out_advance;
  wire [MISC_COPIES-1:0] misc_advance;

  dbf_copy_reg #(
      .COPIES(ROOTS)
  ) u_advance_root (
      .clk(clk),
      .rst(rst),
      .d  (advance_decision),
      .q  (advance_root)
  );

  genvar k;
  generate
    for (k = 0; k < TAG_LEAVES; k = k + 1) begin : g_tag_leaf
      localparam integer COUNT = (TAG_COPIES - COPY_LOADS * k < COPY_LOADS) ?
          TAG_COPIES - COPY_LOADS * k : COPY_LOADS;

      dbf_copy_reg #(
          .COPIES(COUNT)
      ) u_copy (
          .clk(clk),
          .rst(rst),
          .d  (advance_root[ROOT_TAG+k]),
          .q  (tag_advance[COPY_LOADS*k+:COUNT])
      );
    end

    for (k = 0; k < LANE_LEAVES; k = k + 1) begin : g_lane_leaf
      localparam integer COUNT = (LANES - COPY_LOADS * k < COPY_LOADS) ?
          LANES - COPY_LOADS * k : COPY_LOADS;

      dbf_copy_reg #(
          .COPIES(COUNT)
      ) u_in_copy (
          .clk(clk),
          .rst(rst),
          .d  (advance_root[ROOT_IN+k]),
          .q  (in_advance[COPY_LOADS*k+:COUNT])
      );

      dbf_copy_reg #(
          .COPIES(COUNT)
      ) u_out_copy (
          .clk(clk),
          .rst(rst),
          .d  (advance_root[ROOT_OUT+k]),
          .q  (out_advance[COPY_LOADS*k+:COUNT])
      );
    end
  endgenerate

  dbf_copy_reg #(
      .COPIES(VALID_COPIES)
  ) u_valid_copy (
      .clk(clk),
      .rst(rst),
      .d  (advance_root[ROOT_VALID]),
      .q  (valid_advance)
  );

  dbf_copy_reg #(
      .COPIES(MISC_COPIES)
  ) u_misc_copy (
      .clk(clk),
      .rst(rst),
      .d  (advance_root[ROOT_MISC]),
      .q  (misc_advance)
  );

  assign advance = misc_advance[MISC_SCHED];

  // tag pipeline, one entry per stage, all stages move together
  reg [OUT:0] valid_reg;

  genvar s;
  genvar c;
  generate
    for (s = 0; s <= OUT; s = s + 1) begin : g_stage
      reg  [TAG_W-1:0] tag_reg;
      wire [TAG_W-1:0] tag_in;
      wire             stage_advance = valid_advance[s/VALID_STAGES];

      if (s == 0) begin : g_first
        assign tag_in = beat_tag;
        assign valid_next[s] = stage_advance ? beat_valid : valid_reg[s];
      end else begin : g_next
        assign tag_in = tag[s-1];
        assign valid_next[s] = stage_advance ? valid_reg[s-1] : valid_reg[s];
      end

      for (c = 0; c < TAG_CHUNKS; c = c + 1) begin : g_chunk
        localparam integer LOW = COPY_LOADS * c;
        localparam integer BITS = (TAG_W - LOW < COPY_LOADS) ? TAG_W - LOW : COPY_LOADS;

        always @(posedge clk) begin
          if (tag_advance[TAG_CHUNKS*s+c]) begin
            tag_reg[LOW+:BITS] <= tag_in[LOW+:BITS];
          end
        end
      end

      assign tag[s] = tag_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {OUT + 1{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  // stage views one and two cycles ahead, the second from the root copy
  wire ahead_root = advance_root[ROOT_AHEAD];
  wire [TAG_W-1:0] join_ahead = misc_advance[MISC_JOIN_AHEAD] ? tag[JOIN-2] : tag[JOIN-1];
  wire [TAG_W-1:0] out_ahead = misc_advance[MISC_OUT_AHEAD] ? tag[OUT-1] : tag[OUT];
  wire [OUT:0] pass2_at;
  wire [OUT:1] pass2_next;

  generate
    for (s = 0; s <= OUT; s = s + 1) begin : g_pass2
      assign pass2_at[s] = tag[s][T_PASS2];
    end
  endgenerate

  assign pass2_next = misc_advance[MISC_PASS2] ? pass2_at[OUT-1:0] : pass2_at[OUT:1];

  wire frame_read_ahead = ahead_root ? valid_next[JOIN-2] && pass2_next[JOIN-2]
                                     : valid_next[JOIN-1] && pass2_next[JOIN-1];
  wire frame_write_ahead = ahead_root ? valid_next[OUT-1] && !pass2_next[OUT-1]
                                      : valid_next[OUT] && !pass2_next[OUT];
  wire final_pass2_ahead = ahead_root ? pass2_next[LAST_LAYER_OUT-1] : pass2_next[LAST_LAYER_OUT];

  // row data for pass one, from the scratchpad or the chain
  wire queue_advance = misc_advance[MISC_QUEUE];
  wire [DATA_W-1:0] join_data;
  wire join_pop = queue_advance && valid_reg[JOIN] && !tag[JOIN][T_PASS2];

  // the join select is rebuilt from the unit's own read grants and copied per
  // lane, because the response valid of the scratchpad is a single register
  localparam RSP_LINE = `DBF_SPM_RD_LATENCY - 2;
  localparam GROUP_LANES = (LANES < 32) ? LANES : 32;
  localparam GROUPS = LANES / GROUP_LANES;

  reg  [RSP_LINE-1:0] rsp_line_reg;
  wire [  GROUPS-1:0] rsp_group;
  wire [   LANES-1:0] rsp_lane;
  wire [  DATA_W-1:0] join_in;

  always @(posedge clk) begin
    if (rst) begin
      rsp_line_reg <= {RSP_LINE{1'b0}};
    end else begin
      rsp_line_reg <= {rsp_line_reg[RSP_LINE-2:0], m_rd_req_valid && m_rd_req_ready};
    end
  end

  dbf_copy_reg #(
      .COPIES(GROUPS)
  ) u_rsp_group (
      .clk(clk),
      .rst(rst),
      .d  (rsp_line_reg[RSP_LINE-1]),
      .q  (rsp_group)
  );

  genvar g;
  genvar lane;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_rsp_group
      dbf_copy_reg #(
          .COPIES(GROUP_LANES)
      ) u_rsp_lane (
          .clk(clk),
          .rst(rst),
          .d  (rsp_group[g]),
          .q  (rsp_lane[GROUP_LANES*g+:GROUP_LANES])
      );
    end

    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_join_lane
      assign join_in[WORD_W*lane+:WORD_W] = rsp_lane[lane] ? s_rd_rsp_data[WORD_W*lane+:WORD_W] :
          chain_data[WORD_W*lane+:WORD_W];
    end
  endgenerate

  // the join queue has room by construction (a read is granted only for the beat
  // that enters the pipe next), and its head is there before its beat reaches
  // the join, so its ready, valid and count are left open
  /* verilator lint_off PINCONNECTEMPTY */
  dbf_ntt_queue #(
      .WIDTH(DATA_W),
      .DEPTH(JOIN_DEPTH)
  ) u_join (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_rd_rsp_valid || chain_pop),
      .s_ready(),
      .s_data (join_in),
      .m_valid(),
      .m_ready(join_pop),
      .m_data (join_data),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // transpose frames
  wire [DATA_W-1:0] frame_rd_data;
  wire [DATA_W-1:0] frame_wr_data;
  wire [DATA_W-1:0] out_row_data;

  dbf_ntt_frames #(
      .LANES(LANES)
  ) u_frames (
      .clk          (clk),
      .rst          (rst),
      .advance_ahead(advance_root[ROOT_FRAMES]),
      .rd_valid     (frame_read_ahead),
      .rd_base      (join_ahead[T_FRAME+:FRAME_W]),
      .rd_beat      (join_ahead[T_BEAT+:LOG_L]),
      .rd_uniform   (join_ahead[T_INV]),
      .rd_size      (join_ahead[T_SIZE+:2]),
      .rd_data      (frame_rd_data),
      .wr_valid     (frame_write_ahead),
      .wr_base      (out_ahead[T_FRAME+:FRAME_W]),
      .wr_beat      (out_ahead[T_BEAT+:LOG_L]),
      .wr_uniform   (!out_ahead[T_INV]),
      .wr_size      (out_ahead[T_SIZE+:2]),
      .wr_data      (frame_wr_data)
  );

  // input ordering
  wire [DATA_W-1:0] input_lanes;
  reg  [DATA_W-1:0] layer_in_reg;

  dbf_ntt_input #(
      .LANES(LANES)
  ) u_input (
      .pass2     (tag[JOIN][T_PASS2]),
      .inverse   (tag[JOIN][T_INV]),
      .size      (tag[JOIN][T_SIZE+:2]),
      .beat      (tag[JOIN][T_BEAT+:LOG_L]),
      .row_data  (join_data),
      .frame_data(frame_rd_data),
      .lanes     (input_lanes)
  );

  // loads on every advance, because a stage valid would span the lanes
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_in_lane
      always @(posedge clk) begin
        if (in_advance[lane]) begin
          layer_in_reg[WORD_W*lane+:WORD_W] <= input_lanes[WORD_W*lane+:WORD_W];
        end
      end
    end
  endgenerate

  // butterfly layers
  wire [DATA_W-1:0] layer_data[0:LOG_L];
  assign layer_data[0] = layer_in_reg;

  genvar h;
  generate
    for (h = 0; h < LOG_L; h = h + 1) begin : g_layer
      localparam integer START = FIRST_LAYER + LAYER_LAT * h;
      localparam integer READ = START - MONT - 1;
      localparam integer LAUNCH = START - MONT + 1;
      localparam integer MID = START + 1;
      localparam integer POST = START + MONT + 1;

      localparam integer SLOTS = ((1 << h) > (LANES >> (h + 1))) ? (1 << h) : (LANES >> (h + 1));

      // table reads are issued for the beat that will sit one stage later,
      // and the enables of the next cycle go to the layer's own copies
      wire layer_root = advance_root[ROOT_LAYER+h];
      wire [TAG_W-1:0] read_tag = misc_advance[MISC_READ+h] ? tag[READ] : tag[READ+1];
      wire [TAG_W-1:0] cur_tag = tag[READ+1];
      wire [WORD_W-1:0] launch_q = tag[LAUNCH][T_Q+:WORD_W];
      wire [WORD_W-1:0] launch_q_inv_neg = tag[LAUNCH][T_QINV+:WORD_W];
      wire [TAG_W-1:0] pre_tag = tag[START];
      wire [TAG_W-1:0] mid_tag = tag[MID];
      wire [TAG_W-1:0] post_tag = tag[POST];
      wire twiddle_busy_next = |valid_next[LAUNCH+MONT-1:LAUNCH];
      wire butterfly_busy_next = |valid_next[POST:START];

      dbf_ntt_layer #(
          .LANES     (LANES),
          .LAYER     (h),
          .NUM_MODULI(NUM_MODULI),
          .REC_SLOTS (REC_SLOTS),
          .SLOT_W    (SLOT_W),
          .SLOTS     (SLOTS)
      ) u_layer (
          .clk             (clk),
          .rst             (rst),
          .launch_ahead    (layer_root && valid_next[READ+1]),
          .record_ahead    (layer_root && valid_next[MID]),
          .twiddle_ahead   (layer_root && twiddle_busy_next),
          .butterfly_ahead (layer_root && butterfly_busy_next),
          .table_read      (valid_reg[READ] || valid_reg[READ+1]),
          .read_mod        (read_tag[T_MOD+:MOD_W]),
          .read_inverse    (read_tag[T_INV]),
          .read_lpoint     (read_tag[T_LPOINT]),
          .read_size       (read_tag[T_SIZE+:2]),
          .read_slot       (read_tag[T_SLOT+:SLOT_W]),
          .cur_seed        (cur_tag[T_SEED]),
          .cur_slot        (cur_tag[T_SLOT+:SLOT_W]),
          .cur_active      (cur_tag[T_ACTIVE+h]),
          .cur_one         (cur_tag[T_ONE+:WORD_W]),
          .launch_q        (launch_q),
          .launch_q_inv_neg(launch_q_inv_neg),
          .emerge_valid    (valid_reg[MID]),
          .emerge_slot     (mid_tag[T_SLOT+:SLOT_W]),
          .pre_gs          (pre_tag[T_INV] && pre_tag[T_ACTIVE+h]),
          .pre_q           (pre_tag[T_Q+:WORD_W]),
          .mid_inverse     (mid_tag[T_INV]),
          .mid_halve       (mid_tag[T_INV] && mid_tag[T_ACTIVE+h]),
          .mid_q           (mid_tag[T_Q+:WORD_W]),
          .mid_q_inv_neg   (mid_tag[T_QINV+:WORD_W]),
          .post_ct         (!post_tag[T_INV] && post_tag[T_ACTIVE+h]),
          .post_q          (post_tag[T_Q+:WORD_W]),
          .data_in         (layer_data[h]),
          .data_out        (layer_data[h+1]),
          .pos_wr_en       (pos_wr_en),
          .pos_wr_data     (pos_wr_data[WORD_W*SLOTS-1:0]),
          .seed_wr_en      (seed_wr_en[h]),
          .wr_mod          (wr_mod),
          .wr_inverse      (wr_inverse),
          .wr_lpoint       (wr_lpoint),
          .wr_size         (wr_size),
          .wr_slot         (wr_slot),
          .factor_wr_data  (factor_wr_data)
      );
    end
  endgenerate

  // output ordering
  wire [DATA_W-1:0] output_row;
  wire [DATA_W-1:0] output_frame;
  reg  [DATA_W-1:0] out_reg;

  dbf_ntt_output #(
      .LANES(LANES)
  ) u_output (
      .pass2     (tag[LAST_LAYER_OUT][T_PASS2]),
      .inverse   (tag[LAST_LAYER_OUT][T_INV]),
      .size      (tag[LAST_LAYER_OUT][T_SIZE+:2]),
      .beat      (tag[LAST_LAYER_OUT][T_BEAT+:LOG_L]),
      .lanes     (layer_data[LOG_L]),
      .row_data  (output_row),
      .frame_data(output_frame)
  );

  // output lane copies of the pass flag, taken two cycles ahead so that
  // they match the last layer's tag in every cycle
  wire [GROUPS-1:0] out_group_pass2;
  wire [ LANES-1:0] out_lane_pass2;

  dbf_copy_reg #(
      .COPIES(GROUPS)
  ) u_out_group_pass2 (
      .clk(clk),
      .rst(rst),
      .d  (final_pass2_ahead),
      .q  (out_group_pass2)
  );

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_out_group
      dbf_copy_reg #(
          .COPIES(GROUP_LANES)
      ) u_out_lane_pass2 (
          .clk(clk),
          .rst(rst),
          .d  (out_group_pass2[g]),
          .q  (out_lane_pass2[GROUP_LANES*g+:GROUP_LANES])
      );
    end

    // loads on every advance, because an idle last layer holds its outputs
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_out_lane
      always @(posedge clk) begin
        if (out_advance[lane]) begin
          out_reg[WORD_W*lane+:WORD_W] <= out_lane_pass2[lane] ? output_row[WORD_W*lane+:WORD_W] :
              output_frame[WORD_W*lane+:WORD_W];
        end
      end
    end
  endgenerate

  wire frame_write = queue_advance && valid_reg[OUT] && !tag[OUT][T_PASS2];

  assign frame_wr_data = out_reg;
  assign out_row_data  = out_reg;
  assign written_valid = frame_write && tag[OUT][T_LAST];
  assign written_index = tag[OUT][T_QUEUE+:QUEUE_W];

  // result rows toward the scratchpad or the chain
  localparam OUT_W = DATA_W + ROW_W + QUEUE_W + 2;
  wire out_push = queue_advance && valid_reg[OUT] && tag[OUT][T_PASS2];
  wire out_valid;
  wire out_pop;
  wire [OUT_W-1:0] out_data;

  // the decision keeps a row free for every beat in flight, so the ready is
  // not needed
  /* verilator lint_off PINCONNECTEMPTY */
  dbf_ntt_queue #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .s_valid(out_push),
      .s_ready(),
      .s_data({
        tag[OUT][T_QUEUE+:QUEUE_W],
        tag[OUT][T_LAST],
        tag[OUT][T_CHAIN],
        tag[OUT][T_ROW+:ROW_W],
        out_row_data
      }),
      .m_valid(out_valid),
      .m_ready(out_pop),
      .m_data(out_data),
      .count(out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire out_chain = out_data[DATA_W+ROW_W];
  wire out_last = out_data[DATA_W+ROW_W+1];

  assign out_pop = out_valid && (out_chain ? m_chain_ready : m_wr_req_ready);
  assign finished_valid = out_pop && out_last;
  assign finished_index = out_data[DATA_W+ROW_W+2+:QUEUE_W];

  assign m_wr_req_valid = out_valid && !out_chain;
  assign m_wr_req_row = out_data[DATA_W+:ROW_W];
  assign m_wr_req_mode = `DBF_SPM_MODE_ROW;
  assign m_wr_req_k = {LOG_L{1'b0}};
  assign m_wr_req_c = {LOG_L{1'b0}};
  assign m_wr_req_mask = {LANES{1'b1}};
  assign m_wr_req_data = out_data[DATA_W-1:0];

  assign m_chain_valid = out_valid && out_chain;
  assign m_chain_data = out_data[DATA_W-1:0];
  assign m_chain_last = out_last;

  assign m_rd_req_mode = `DBF_SPM_MODE_ROW;
  assign m_rd_req_k = {LOG_L{1'b0}};
  assign m_rd_req_c = {LOG_L{1'b0}};
  assign m_rd_req_boost = 1'b0;

endmodule
