`include "dbf_defs.vh"

module dbf_kxu #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter LOG_L = $clog2(LANES),
    parameter ROW_W = $clog2(BANK_DEPTH),
    parameter DATA_W = `DBF_WORD_W * LANES,
    parameter KECCAK_STAGES = (LANES >= 128) ? 6 : 2,
    parameter STAGE_ROUNDS = 4,
    parameter ROW_SLOTS = (LANES >= 128) ? 32 : 16
) (
    input wire clk,
    input wire rst,

    // issue and done
    input  wire                     s_issue_valid,
    output wire                     s_issue_ready,
    input  wire [ `DBF_INSTR_W-1:0] s_issue_instr,
    input  wire [  `DBF_SLOT_W-1:0] s_issue_slot,
    // key expansion has no streamed source
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                     s_issue_chain_in,
    /* verilator lint_on UNUSEDSIGNAL */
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
    // only lanes 0 to 7 of the seed row are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [DATA_W-1:0] s_rd_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire              m_wr_req_valid,
    input  wire              m_wr_req_ready,
    output wire [ ROW_W-1:0] m_wr_req_row,
    output wire              m_wr_req_mode,
    output wire [ LOG_L-1:0] m_wr_req_k,
    output wire [ LOG_L-1:0] m_wr_req_c,
    output wire [ LANES-1:0] m_wr_req_mask,
    output wire [DATA_W-1:0] m_wr_req_data,

    // chain output
    output wire              m_chain_valid,
    input  wire              m_chain_ready,
    output wire [DATA_W-1:0] m_chain_data,
    output wire              m_chain_last,

    // modulus table lookup port
    output wire [`DBF_MOD_INDEX_W-1:0] lookup_index,
    input  wire [     `DBF_WORD_W-1:0] lookup_q,
    // only q is needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `DBF_WORD_W-1:0] lookup_q_inv_neg,
    input  wire [     `DBF_WORD_W-1:0] lookup_r2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        lookup_loaded
);

  localparam WORD_W = `DBF_WORD_W;
  localparam STATE_W = 1600;
  localparam BLOCK_W = 1344;
  localparam TAIL_W = 34;
  localparam LIMIT_W = 34;
  localparam Q_W = 31;
  localparam SEED_W = 256;
  localparam PAIR_W = LOG_L - 1;
  localparam PAIR_LANES = 2 * LANES;
  localparam FILL_W = LOG_L + 2;
  localparam OUT_SLOTS = (PAIR_LANES < 68) ? PAIR_LANES : 68;
  localparam INSTR_DEPTH = 4;
  localparam ID_W = 2;
  localparam USED_W = ID_W + 1;
  localparam PAIR_SLOTS = ROW_SLOTS / 2;
  localparam ENTRY_W = $clog2(PAIR_SLOTS);
  localparam SEQ_W = ENTRY_W + 2;
  localparam BUF_SHIFT = LOG_L - 3;
  localparam DONE_W = `DBF_SLOT_W + `DBF_STATUS_W;

  integer i;
  genvar lane;

  reg running_reg;

  always @(posedge clk) begin
    running_reg <= !rst;
  end

  // instruction table
  reg [INSTR_DEPTH-1:0] entry_decoded_reg;
  reg [INSTR_DEPTH-1:0] entry_requested_reg;
  reg [INSTR_DEPTH-1:0] entry_seeded_reg;

  reg [`DBF_SLOT_W-1:0] entry_slot[0:INSTR_DEPTH-1];
  reg [`DBF_STATUS_W-1:0] entry_status[0:INSTR_DEPTH-1];
  reg entry_error[0:INSTR_DEPTH-1];
  reg entry_chain_out[0:INSTR_DEPTH-1];
  reg [LOG_L-1:0] entry_last_row[0:INSTR_DEPTH-1];
  reg [ROW_W-1:0] entry_src_row[0:INSTR_DEPTH-1];
  reg [ROW_W-1:0] entry_dst_row[0:INSTR_DEPTH-1];
  reg [WORD_W-1:0] entry_imm[0:INSTR_DEPTH-1];
  reg [Q_W-1:0] entry_q[0:INSTR_DEPTH-1];
  reg [5:0] entry_width[0:INSTR_DEPTH-1];
  reg [LIMIT_W-1:0] entry_limit[0:INSTR_DEPTH-1];
  reg [SEED_W-1:0] entry_seed[0:INSTR_DEPTH-1];

  reg [ID_W-1:0] alloc_id_reg;
  reg [USED_W-1:0] used_reg;

  wire issue_take = s_issue_valid && s_issue_ready;
  wire done_take = m_done_valid && m_done_ready;

  assign s_issue_ready = running_reg && (used_reg != INSTR_DEPTH[USED_W-1:0]);

  // decode: modulus lookup, bit length, multiples of q, limit
  reg d0_valid_reg;
  reg [ID_W-1:0] d0_id_reg;
  reg [`DBF_INSTR_W-1:0] d0_instr_reg;
  reg [`DBF_SLOT_W-1:0] d0_slot_reg;
  reg d0_chain_out_reg;

  reg d1_valid_reg;
  reg [ID_W-1:0] d1_id_reg;
  // only LOGN, SRC0, DST0 and IMM are read after the lookup
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`DBF_INSTR_W-1:0] d1_instr_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`DBF_SLOT_W-1:0] d1_slot_reg;
  reg d1_chain_out_reg;

  reg d2_valid_reg;
  reg [ID_W-1:0] d2_id_reg;
  reg [Q_W-1:0] d2_q_reg;
  reg [5:0] d2_width_reg;

  reg d3_valid_reg;
  reg [ID_W-1:0] d3_id_reg;
  reg [5:0] d3_width_reg;
  reg [LIMIT_W:0] d3_multiple_reg[8:15];

  assign lookup_index = d0_instr_reg[`DBF_F_MOD];

  // bit length of q, which lies above 2^16
  reg [5:0] q_length;

  always @(*) begin
    q_length = 6'd17;
    for (i = 17; i < WORD_W; i = i + 1) begin
      if (lookup_q[i]) begin
        q_length = i[5:0] + 6'd1;
      end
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

  wire [`DBF_LOGN_W-1:0] d1_row_shift = d1_instr_reg[`DBF_F_LOGN] - LOG_L[`DBF_LOGN_W-1:0];
  wire [LOG_L-1:0] d1_last_row = {LOG_L{1'b1}} >> (LOG_L[`DBF_LOGN_W-1:0] - d1_row_shift);
  wire [LIMIT_W:0] d2_q_wide = {{LIMIT_W - Q_W + 1{1'b0}}, d2_q_reg};

  always @(posedge clk) begin
    if (rst) begin
      d0_valid_reg <= 1'b0;
      d1_valid_reg <= 1'b0;
      d2_valid_reg <= 1'b0;
      d3_valid_reg <= 1'b0;
      alloc_id_reg <= {ID_W{1'b0}};
      used_reg <= {USED_W{1'b0}};
    end else begin
      d0_valid_reg <= issue_take;
      d1_valid_reg <= d0_valid_reg;
      d2_valid_reg <= d1_valid_reg;
      d3_valid_reg <= d2_valid_reg;
      if (issue_take) begin
        alloc_id_reg <= alloc_id_reg + 1'b1;
      end
      used_reg <= used_reg + {{USED_W - 1{1'b0}}, issue_take} - {{USED_W - 1{1'b0}}, done_take};
    end
  end

  // the lookup answers in the cycle after the index
  always @(posedge clk) begin
    if (issue_take) begin
      d0_id_reg <= alloc_id_reg;
      d0_instr_reg <= s_issue_instr;
      d0_slot_reg <= s_issue_slot;
      d0_chain_out_reg <= s_issue_chain_out;
    end
    if (d0_valid_reg) begin
      d1_id_reg <= d0_id_reg;
      d1_instr_reg <= d0_instr_reg;
      d1_slot_reg <= d0_slot_reg;
      d1_chain_out_reg <= d0_chain_out_reg;
    end
    if (d1_valid_reg) begin
      d2_id_reg <= d1_id_reg;
      d2_q_reg <= lookup_q[Q_W-1:0];
      d2_width_reg <= q_length + 6'd3;
      entry_slot[d1_id_reg] <= d1_slot_reg;
      entry_status[d1_id_reg] <= lookup_loaded ? `DBF_ST_OK : `DBF_ST_MOD_NOT_LOADED;
      entry_error[d1_id_reg] <= !lookup_loaded;
      entry_chain_out[d1_id_reg] <= d1_chain_out_reg;
      entry_last_row[d1_id_reg] <= d1_last_row;
      entry_src_row[d1_id_reg] <= buffer_row(d1_instr_reg[`DBF_F_SRC0]);
      entry_dst_row[d1_id_reg] <= buffer_row(d1_instr_reg[`DBF_F_DST0]);
      entry_imm[d1_id_reg] <= d1_instr_reg[`DBF_F_IMM];
      entry_q[d1_id_reg] <= lookup_q[Q_W-1:0];
      entry_width[d1_id_reg] <= q_length + 6'd3;
    end
    if (d2_valid_reg) begin
      d3_id_reg <= d2_id_reg;
      d3_width_reg <= d2_width_reg;
      d3_multiple_reg[8] <= d2_q_wide << 3;
      d3_multiple_reg[9] <= (d2_q_wide << 3) + d2_q_wide;
      d3_multiple_reg[10] <= (d2_q_wide << 3) + (d2_q_wide << 1);
      d3_multiple_reg[11] <= (d2_q_wide << 3) + (d2_q_wide << 1) + d2_q_wide;
      d3_multiple_reg[12] <= (d2_q_wide << 3) + (d2_q_wide << 2);
      d3_multiple_reg[13] <= (d2_q_wide << 3) + (d2_q_wide << 2) + d2_q_wide;
      d3_multiple_reg[14] <= (d2_q_wide << 4) - (d2_q_wide << 1);
      d3_multiple_reg[15] <= (d2_q_wide << 4) - d2_q_wide;
    end
  end

  // k q is the largest multiple below 2^(b+3), with k from 8 to 15
  reg [LIMIT_W-1:0] d3_limit;

  always @(*) begin
    d3_limit = d3_multiple_reg[8][LIMIT_W-1:0];
    for (i = 9; i <= 15; i = i + 1) begin
      if ((d3_multiple_reg[i] >> d3_width_reg) == {LIMIT_W + 1{1'b0}}) begin
        d3_limit = d3_multiple_reg[i][LIMIT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (d3_valid_reg) begin
      entry_limit[d3_id_reg] <= d3_limit;
    end
  end

  // seed reads, one per instruction in issue order
  reg [ID_W-1:0] seed_request_id_reg;
  reg [ID_W-1:0] seed_response_id_reg;

  wire seed_take = m_rd_req_valid && m_rd_req_ready;

  assign m_rd_req_valid = entry_decoded_reg[seed_request_id_reg]
      && !entry_requested_reg[seed_request_id_reg];
  assign m_rd_req_row = entry_src_row[seed_request_id_reg];
  assign m_rd_req_mode = `DBF_SPM_MODE_ROW;
  assign m_rd_req_k = {LOG_L{1'b0}};
  assign m_rd_req_c = {LOG_L{1'b0}};
  assign m_rd_req_boost = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      seed_request_id_reg  <= {ID_W{1'b0}};
      seed_response_id_reg <= {ID_W{1'b0}};
    end else begin
      if (seed_take) begin
        seed_request_id_reg <= seed_request_id_reg + 1'b1;
      end
      if (s_rd_rsp_valid) begin
        seed_response_id_reg <= seed_response_id_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (s_rd_rsp_valid) begin
      entry_seed[seed_response_id_reg] <= s_rd_rsp_data[SEED_W-1:0];
    end
  end

  // pair starts, in limb row order across instructions
  reg [ID_W-1:0] start_id_reg;
  reg [PAIR_W-1:0] start_pair_reg;
  reg [SEQ_W-1:0] row_in_seq_reg;
  reg [SEQ_W-1:0] row_out_seq_reg;

  wire [SEQ_W-1:0] rows_held = row_in_seq_reg - row_out_seq_reg;
  wire pair_space = (rows_held <= ROW_SLOTS[SEQ_W-1:0] - {{SEQ_W - 2{1'b0}}, 2'd2});
  wire start_ready = entry_seeded_reg[start_id_reg] && pair_space;
  wire start_error = start_ready && entry_error[start_id_reg];
  wire [ENTRY_W-1:0] start_entry = row_in_seq_reg[ENTRY_W:1];
  wire ring_slot_free;
  wire start_ring = start_ready && !entry_error[start_id_reg] && ring_slot_free;
  wire start_take = start_error || start_ring;
  wire start_last = (start_pair_reg == entry_last_row[start_id_reg][LOG_L-1:1]);

  always @(posedge clk) begin
    if (rst) begin
      start_id_reg   <= {ID_W{1'b0}};
      start_pair_reg <= {PAIR_W{1'b0}};
      row_in_seq_reg <= {SEQ_W{1'b0}};
    end else if (start_take) begin
      row_in_seq_reg <= row_in_seq_reg + {{SEQ_W - 2{1'b0}}, 2'd2};
      if (start_last) begin
        start_id_reg   <= start_id_reg + 1'b1;
        start_pair_reg <= {PAIR_W{1'b0}};
      end else begin
        start_pair_reg <= start_pair_reg + 1'b1;
      end
    end
  end

  // pair slots hold both rows of a pair until they leave in order
  reg [PAIR_SLOTS-1:0] pair_complete_reg;
  reg [ID_W-1:0] pair_id[0:PAIR_SLOTS-1];
  reg [PAIR_W-1:0] pair_index[0:PAIR_SLOTS-1];

  always @(posedge clk) begin
    if (start_take) begin
      pair_id[start_entry] <= start_id_reg;
      pair_index[start_entry] <= start_pair_reg;
    end
  end

  // absorbed block of a new pair: seed, key, digit, limb, q, pair and padding
  wire [SEED_W-1:0] start_seed = entry_seed[start_id_reg];
  wire [STATE_W-1:0] start_state = {
    {STATE_W - BLOCK_W{1'b0}},
    1'b1,
    {BLOCK_W - 345{1'b0}},
    8'h1f,
    {16 - PAIR_W{1'b0}},
    start_pair_reg,
    {{WORD_W - Q_W{1'b0}}, entry_q[start_id_reg]},
    entry_imm[start_id_reg],
    start_seed
  };

  // keccak ring
  // the enable is observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire ring_enable;
  /* verilator lint_on UNUSEDSIGNAL */
  wire block_valid;
  wire [BLOCK_W-1:0] block_state;
  wire [TAIL_W-1:0] block_tail;
  wire [5:0] block_tail_count;
  wire [FILL_W-1:0] block_fill;
  wire [ID_W-1:0] block_id;
  wire [ENTRY_W-1:0] block_entry;

  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire count_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FILL_W-1:0] count_fill;
  wire [5:0] count_tail_count;
  wire count_pair_done;

  dbf_kxu_ring #(
      .KECCAK_STAGES(KECCAK_STAGES),
      .STAGE_ROUNDS(STAGE_ROUNDS),
      .STATE_W(STATE_W),
      .BLOCK_W(BLOCK_W),
      .TAIL_W(TAIL_W),
      .ID_W(ID_W),
      .ENTRY_W(ENTRY_W),
      .FILL_W(FILL_W)
  ) u_ring (
      .clk(clk),
      .rst(rst),
      .start_ring(start_ring),
      .start_state(start_state),
      .start_id(start_id_reg),
      .start_entry(start_entry),
      .slot_free(ring_slot_free),
      .enable(ring_enable),
      .count_fill(count_fill),
      .count_tail_count(count_tail_count),
      .count_pair_done(count_pair_done),
      .block_valid(block_valid),
      .block_state(block_state),
      .block_tail(block_tail),
      .block_tail_count(block_tail_count),
      .block_fill(block_fill),
      .block_id(block_id),
      .block_entry(block_entry)
  );

  // sampler on every finished permutation
  localparam TAG_W = ENTRY_W;

  wire sample_valid;
  // a block always starts below lane 2 L
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FILL_W-1:0] sample_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_SLOTS-1:0] sample_slot_valid;
  wire [OUT_SLOTS*31-1:0] sample_words;
  wire sample_pair_done;
  wire [TAG_W-1:0] sample_entry;

  dbf_kxu_sampler #(
      .LANES    (LANES),
      .LOG_L    (LOG_L),
      .FILL_W   (FILL_W),
      .OUT_SLOTS(OUT_SLOTS),
      .TAG_W    (TAG_W)
  ) u_sampler (
      .clk             (clk),
      .rst             (rst),
      .s_valid         (block_valid),
      .s_block         (block_state),
      .s_tail          (block_tail),
      .s_tail_count    (block_tail_count),
      .s_fill          (block_fill),
      .s_width         (entry_width[block_id]),
      .s_limit         (entry_limit[block_id]),
      .s_q             (entry_q[block_id]),
      .s_tag           (block_entry),
      .count_valid     (count_valid),
      .count_fill      (count_fill),
      .count_tail_count(count_tail_count),
      .count_pair_done (count_pair_done),
      .m_valid         (sample_valid),
      .m_fill          (sample_fill),
      .m_slot_valid    (sample_slot_valid),
      .m_words         (sample_words),
      .m_pair_done     (sample_pair_done),
      .m_tag           (sample_entry)
  );

  // place the kept words at the fill position of their pair, which spans
  // lanes 0 to L - 1 of the even row and L to 2 L - 1 of the odd row
  wire [  2*DATA_W-1:0] packed_words;
  wire [PAIR_LANES-1:0] packed_valid = {{PAIR_LANES - OUT_SLOTS{1'b0}}, sample_slot_valid};

  generate
    for (lane = 0; lane < PAIR_LANES; lane = lane + 1) begin : g_packed
      if (lane < OUT_SLOTS) begin : g_word
        assign packed_words[lane*WORD_W+:WORD_W] = {1'b0, sample_words[lane*31+:31]};
      end else begin : g_empty
        assign packed_words[lane*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      end
    end
  endgenerate

  reg place_valid_reg;
  reg place_done_reg;
  reg [ENTRY_W-1:0] place_entry_reg;
  reg [PAIR_LANES-1:0] place_mask_reg;
  reg [2*DATA_W-1:0] place_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      place_valid_reg <= 1'b0;
    end else begin
      place_valid_reg <= sample_valid;
    end
  end

  always @(posedge clk) begin
    if (sample_valid) begin
      place_done_reg  <= sample_pair_done;
      place_entry_reg <= sample_entry;
      place_mask_reg  <= packed_valid << sample_fill[LOG_L:0];
      place_data_reg  <= packed_words << {sample_fill[LOG_L:0], 5'd0};
    end
  end

  // output in row order, the even row of a pair first
  reg out_valid_reg;
  reg [ID_W-1:0] out_id_reg;
  reg [LOG_L-1:0] out_row_reg;
  wire [2*DATA_W-1:0] pair_data;
  wire out_pop;
  wire out_odd = row_out_seq_reg[0];
  wire [ENTRY_W-1:0] out_entry = row_out_seq_reg[ENTRY_W:1];
  wire out_read = pair_complete_reg[out_entry] && (!out_valid_reg || out_pop);
  wire [DATA_W-1:0] row_data = out_row_reg[0] ? pair_data[DATA_W+:DATA_W] : pair_data[DATA_W-1:0];

  // only the half that holds the row is read
  generate
    for (lane = 0; lane < PAIR_LANES; lane = lane + 1) begin : g_row_ram
      wire half_read = out_read && (out_odd == (lane >= LANES));

      dbf_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(PAIR_SLOTS)
      ) u_row (
          .clk    (clk),
          .sleep  (1'b0),
          .rd_en  (half_read),
          .rd_addr(out_entry),
          .rd_data(pair_data[lane*WORD_W+:WORD_W]),
          .wr_en  (place_valid_reg && place_mask_reg[lane]),
          .wr_addr(place_entry_reg),
          .wr_data(place_data_reg[lane*WORD_W+:WORD_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      pair_complete_reg <= {PAIR_SLOTS{1'b0}};
      row_out_seq_reg <= {SEQ_W{1'b0}};
      out_valid_reg <= 1'b0;
    end else begin
      if (start_error) begin
        pair_complete_reg[start_entry] <= 1'b1;
      end
      if (place_valid_reg && place_done_reg) begin
        pair_complete_reg[place_entry_reg] <= 1'b1;
      end
      if (out_read) begin
        if (out_odd) begin
          pair_complete_reg[out_entry] <= 1'b0;
        end
        row_out_seq_reg <= row_out_seq_reg + 1'b1;
        out_valid_reg   <= 1'b1;
      end else if (out_pop) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (out_read) begin
      out_id_reg  <= pair_id[out_entry];
      out_row_reg <= {pair_index[out_entry], out_odd};
    end
  end

  // rows go to the chain, to DST0, or nowhere after a failure
  wire out_error = entry_error[out_id_reg];
  wire out_to_chain = entry_chain_out[out_id_reg];
  wire out_write = !out_error && !out_to_chain;
  wire out_drop = out_error && !out_to_chain;
  wire out_last = (out_row_reg == entry_last_row[out_id_reg]);
  wire chain_in_ready;
  wire [DATA_W-1:0] out_data = out_error ? {DATA_W{1'b0}} : row_data;

  // after the last chained row of an instruction the output waits until the
  // row has left, so that its done report follows it and keeps issue order
  reg chain_tail_reg;
  reg [ID_W-1:0] chain_tail_id_reg;
  wire chain_tail_leaves = m_chain_valid && m_chain_ready && m_chain_last;

  assign out_pop = out_valid_reg && !chain_tail_reg && (out_drop
      || (out_to_chain && chain_in_ready) || (out_write && m_wr_req_ready));

  always @(posedge clk) begin
    if (rst) begin
      chain_tail_reg <= 1'b0;
    end else if (out_pop && out_to_chain && out_last) begin
      chain_tail_reg <= 1'b1;
    end else if (chain_tail_leaves) begin
      chain_tail_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (out_pop && out_to_chain && out_last) begin
      chain_tail_id_reg <= out_id_reg;
    end
  end

  assign m_wr_req_valid = out_valid_reg && out_write && !chain_tail_reg;
  assign m_wr_req_row = entry_dst_row[out_id_reg] + {{ROW_W - LOG_L{1'b0}}, out_row_reg};
  assign m_wr_req_mode = `DBF_SPM_MODE_ROW;
  assign m_wr_req_k = {LOG_L{1'b0}};
  assign m_wr_req_c = {LOG_L{1'b0}};
  assign m_wr_req_mask = {LANES{1'b1}};
  assign m_wr_req_data = row_data;

  dbf_skid #(
      .WIDTH(DATA_W + 1)
  ) u_chain_skid (
      .clk    (clk),
      .rst    (rst),
      .s_valid(out_valid_reg && out_to_chain && !chain_tail_reg),
      .s_ready(chain_in_ready),
      .s_data ({out_last, out_data}),
      .m_valid(m_chain_valid),
      .m_ready(m_chain_ready),
      .m_data ({m_chain_last, m_chain_data})
  );

  // done reports in issue order; the queue holds every table entry, so a
  // last row never waits for it
  wire done_push = (out_pop && out_last && !out_to_chain) || chain_tail_leaves;
  wire [ID_W-1:0] done_id = chain_tail_leaves ? chain_tail_id_reg : out_id_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire done_in_ready;
  wire [$clog2(INSTR_DEPTH+1)-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dbf_fifo #(
      .WIDTH(DONE_W),
      .DEPTH(INSTR_DEPTH)
  ) u_done_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(done_push),
      .s_ready(done_in_ready),
      .s_data ({entry_slot[done_id], entry_status[done_id]}),
      .m_valid(m_done_valid),
      .m_ready(m_done_ready),
      .m_data ({m_done_slot, m_done_status}),
      .count  (done_count)
  );

  // table flags
  reg [ID_W-1:0] free_id_reg;

  always @(posedge clk) begin
    if (rst) begin
      entry_decoded_reg <= {INSTR_DEPTH{1'b0}};
      entry_requested_reg <= {INSTR_DEPTH{1'b0}};
      entry_seeded_reg <= {INSTR_DEPTH{1'b0}};
      free_id_reg <= {ID_W{1'b0}};
    end else begin
      if (d3_valid_reg) begin
        entry_decoded_reg[d3_id_reg] <= 1'b1;
      end
      if (seed_take) begin
        entry_requested_reg[seed_request_id_reg] <= 1'b1;
      end
      if (s_rd_rsp_valid) begin
        entry_seeded_reg[seed_response_id_reg] <= 1'b1;
      end

      // the start pointer can come round to an entry whose report is still
      // waiting, so the entry stops offering rows once its last row starts
      if (start_take && start_last) begin
        entry_seeded_reg[start_id_reg] <= 1'b0;
      end
      if (done_take) begin
        entry_decoded_reg[free_id_reg] <= 1'b0;
        entry_requested_reg[free_id_reg] <= 1'b0;
        free_id_reg <= free_id_reg + 1'b1;
      end
    end
  end

endmodule
