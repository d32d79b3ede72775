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
    output wire                         m_wake,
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
  localparam OUT_DEPTH = 4;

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
      .beat_one         (beat_tag[T_ONE+:WORD_W]),
      .wake             (m_wake)
  );

  // tag pipeline, one entry per stage, all stages move together
  reg [TAG_W-1:0] tag_reg[0:OUT];
  reg [OUT:0] valid_reg;
  integer s;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {OUT + 1{1'b0}};
    end else if (advance) begin
      valid_reg <= {valid_reg[OUT-1:0], beat_valid};
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      tag_reg[0] <= beat_tag;
      for (s = 1; s <= OUT; s = s + 1) begin
        tag_reg[s] <= tag_reg[s-1];
      end
    end
  end

  // row data for pass one, from the scratchpad or the chain
  wire join_valid;
  wire [DATA_W-1:0] join_data;
  wire join_pop = advance && valid_reg[JOIN] && !tag_reg[JOIN][T_PASS2];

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

  genvar g;
  genvar lane;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_rsp_group
      reg group_reg;

      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          group_reg <= 1'b0;
        end else begin
          group_reg <= rsp_line_reg[RSP_LINE-1];
        end
      end

      assign rsp_group[g] = group_reg;
    end

    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_rsp_lane
      reg lane_reg;

      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          lane_reg <= 1'b0;
        end else begin
          lane_reg <= rsp_group[lane/GROUP_LANES];
        end
      end

      assign rsp_lane[lane] = lane_reg;
      assign join_in[WORD_W*lane+:WORD_W] = rsp_lane[lane] ? s_rd_rsp_data[WORD_W*lane+:WORD_W] :
          chain_data[WORD_W*lane+:WORD_W];
    end
  endgenerate

  // the join queue has room by construction (a read is granted only for the beat
  // that enters the pipe next), so its ready and count are left open
  /* verilator lint_off PINCONNECTEMPTY */
  dbf_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(JOIN_DEPTH)
  ) u_join (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_rd_rsp_valid || chain_pop),
      .s_ready(),
      .s_data (join_in),
      .m_valid(join_valid),
      .m_ready(join_pop),
      .m_data (join_data),
      .count  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // transpose frames
  wire [DATA_W-1:0] frame_rd_data;
  wire [DATA_W-1:0] frame_wr_data;
  wire [DATA_W-1:0] out_row_data;
  wire frame_write = advance && valid_reg[OUT] && !tag_reg[OUT][T_PASS2];

  dbf_ntt_frames #(
      .LANES(LANES)
  ) u_frames (
      .clk       (clk),
      .rst       (rst),
      .advance   (advance),
      .rd_valid  (valid_reg[JOIN-3] && tag_reg[JOIN-3][T_PASS2]),
      .rd_base   (tag_reg[JOIN-2][T_FRAME+:FRAME_W]),
      .rd_beat   (tag_reg[JOIN-2][T_BEAT+:LOG_L]),
      .rd_uniform(tag_reg[JOIN-2][T_INV]),
      .rd_size   (tag_reg[JOIN-2][T_SIZE+:2]),
      .rd_data   (frame_rd_data),
      .wr_valid  (valid_reg[LAST_LAYER_OUT-1] && !tag_reg[LAST_LAYER_OUT-1][T_PASS2]),
      .wr_base   (tag_reg[LAST_LAYER_OUT][T_FRAME+:FRAME_W]),
      .wr_beat   (tag_reg[LAST_LAYER_OUT][T_BEAT+:LOG_L]),
      .wr_uniform(!tag_reg[LAST_LAYER_OUT][T_INV]),
      .wr_size   (tag_reg[LAST_LAYER_OUT][T_SIZE+:2]),
      .wr_data   (frame_wr_data)
  );

  // input ordering
  wire [DATA_W-1:0] input_lanes;
  reg  [DATA_W-1:0] layer_in_reg;

  dbf_ntt_input #(
      .LANES(LANES)
  ) u_input (
      .pass2     (tag_reg[JOIN][T_PASS2]),
      .inverse   (tag_reg[JOIN][T_INV]),
      .size      (tag_reg[JOIN][T_SIZE+:2]),
      .beat      (tag_reg[JOIN][T_BEAT+:LOG_L]),
      .row_data  (join_data),
      .frame_data(frame_rd_data),
      .lanes     (input_lanes)
  );

  // loads on every advance, because a stage valid would span the lanes
  always @(posedge clk) begin
    if (advance) begin
      layer_in_reg <= input_lanes;
    end
  end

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

      // table reads are issued for the beat that will sit one stage later
      wire [TAG_W-1:0] read_tag = advance ? tag_reg[READ] : tag_reg[READ+1];
      wire [TAG_W-1:0] cur_tag = tag_reg[READ+1];
      wire [WORD_W-1:0] launch_q = tag_reg[LAUNCH][T_Q+:WORD_W];
      wire [WORD_W-1:0] launch_q_inv_neg = tag_reg[LAUNCH][T_QINV+:WORD_W];
      wire [TAG_W-1:0] pre_tag = tag_reg[START];
      wire [TAG_W-1:0] mid_tag = tag_reg[MID];
      wire [TAG_W-1:0] post_tag = tag_reg[POST];
      wire twiddle_busy = |valid_reg[LAUNCH+MONT-1:LAUNCH];
      wire butterfly_busy = |valid_reg[POST:START];

      dbf_ntt_layer #(
          .LANES     (LANES),
          .LAYER     (h),
          .NUM_MODULI(NUM_MODULI),
          .REC_SLOTS (REC_SLOTS),
          .SLOT_W    (SLOT_W),
          .SLOTS     (SLOTS)
      ) u_layer (
          .clk             (clk),
          .advance         (advance),
          .twiddle_enable  (advance && twiddle_busy),
          .butterfly_enable(advance && butterfly_busy),
          .table_read      (valid_reg[READ] || valid_reg[READ+1]),
          .read_mod        (read_tag[T_MOD+:MOD_W]),
          .read_inverse    (read_tag[T_INV]),
          .read_lpoint     (read_tag[T_LPOINT]),
          .read_size       (read_tag[T_SIZE+:2]),
          .read_slot       (read_tag[T_SLOT+:SLOT_W]),
          .cur_valid       (valid_reg[READ+1]),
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
      .pass2     (tag_reg[LAST_LAYER_OUT][T_PASS2]),
      .inverse   (tag_reg[LAST_LAYER_OUT][T_INV]),
      .size      (tag_reg[LAST_LAYER_OUT][T_SIZE+:2]),
      .beat      (tag_reg[LAST_LAYER_OUT][T_BEAT+:LOG_L]),
      .lanes     (layer_data[LOG_L]),
      .row_data  (output_row),
      .frame_data(output_frame)
  );

  // output lane copies of the pass flag
  wire [GROUPS-1:0] out_group_pass2;
  wire [ LANES-1:0] out_lane_pass2;

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_out_group
      reg pass2_reg;

      (* keep *)
      always @(posedge clk) begin
        if (advance) begin
          pass2_reg <= tag_reg[LAST_LAYER_OUT-2][T_PASS2];
        end
      end

      assign out_group_pass2[g] = pass2_reg;
    end

    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_out_lane
      reg pass2_reg;

      (* keep *)
      always @(posedge clk) begin
        if (advance) begin
          pass2_reg <= out_group_pass2[lane/GROUP_LANES];
        end
      end

      assign out_lane_pass2[lane] = pass2_reg;

      // loads on every advance, because an idle last layer holds its outputs
      always @(posedge clk) begin
        if (advance) begin
          out_reg[WORD_W*lane+:WORD_W] <= out_lane_pass2[lane] ? output_row[WORD_W*lane+:WORD_W] :
              output_frame[WORD_W*lane+:WORD_W];
        end
      end
    end
  endgenerate

  assign frame_wr_data = out_reg;
  assign out_row_data  = out_reg;
  assign written_valid = frame_write && tag_reg[OUT][T_LAST];
  assign written_index = tag_reg[OUT][T_QUEUE+:QUEUE_W];

  // result rows toward the scratchpad or the chain
  localparam OUT_W = DATA_W + ROW_W + QUEUE_W + 2;
  wire out_push = advance && valid_reg[OUT] && tag_reg[OUT][T_PASS2];
  wire out_valid;
  wire out_pop;
  wire [OUT_W-1:0] out_data;
  wire [$clog2(OUT_DEPTH + 1)-1:0] out_count;

  // the pipe advances only with two free entries, so the ready is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  dbf_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .s_valid(out_push),
      .s_ready(),
      .s_data({
        tag_reg[OUT][T_QUEUE+:QUEUE_W],
        tag_reg[OUT][T_LAST],
        tag_reg[OUT][T_CHAIN],
        tag_reg[OUT][T_ROW+:ROW_W],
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

  // the pipe stops only for a full result queue or missing row data
  wire join_missing = valid_reg[JOIN] && !tag_reg[JOIN][T_PASS2] && !join_valid;
  assign advance = (out_count <= OUT_DEPTH - 2) && !join_missing;

endmodule
