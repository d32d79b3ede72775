module dbf_kxu_sampler #(
    parameter LANES = 256,
    parameter LOG_L = $clog2(LANES),
    parameter FILL_W = LOG_L + 2,
    parameter OUT_SLOTS = (2 * LANES < 68) ? 2 * LANES : 68,
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst,

    // one squeezed block with the state of its pair
    input wire              s_valid,
    input wire [  1343:0] s_block,
    input wire [    33:0] s_tail,
    input wire [     5:0] s_tail_count,
    input wire [FILL_W-1:0] s_fill,
    input wire [     5:0] s_width,
    input wire [    33:0] s_limit,
    input wire [    30:0] s_q,
    input wire [ TAG_W-1:0] s_tag,

    // pair state, three cycles after the block
    output wire              count_valid,
    output wire [FILL_W-1:0] count_fill,
    output wire [       5:0] count_tail_count,
    output wire              count_pair_done,

    // kept words, reduced and packed from slot 0
    output wire                    m_valid,
    output wire [FILL_W-1:0]       m_fill,
    output wire [   OUT_SLOTS-1:0] m_slot_valid,
    output wire [OUT_SLOTS*31-1:0] m_words,
    output wire                    m_pair_done,
    output wire [       TAG_W-1:0] m_tag
);

  localparam BLOCK_W = 1344;
  localparam TAIL_W = 34;
  localparam CAND_W = 34;
  localparam CANDIDATES = 68;
  localparam GROUP = 8;
  localparam GROUPS = (CANDIDATES + GROUP - 1) / GROUP;
  localparam SHIFT_W = CANDIDATES * CAND_W;
  localparam INDEX_W = 7;
  localparam PAIR_WORDS = 2 * LANES;
  localparam SUM_W = ((FILL_W > INDEX_W) ? FILL_W : INDEX_W) + 1;
  localparam REDUCE_STEPS = 4;

  integer j;
  integer g;
  integer width;

  // candidates per block and leftover bits, by candidate width
  function automatic [6:0] block_candidates;
    input [5:0] w;
    begin
      case (w)
        6'd20: block_candidates = 7'd67;
        6'd21: block_candidates = 7'd64;
        6'd22: block_candidates = 7'd61;
        6'd23: block_candidates = 7'd58;
        6'd24: block_candidates = 7'd56;
        6'd25: block_candidates = 7'd53;
        6'd26: block_candidates = 7'd51;
        6'd27: block_candidates = 7'd49;
        6'd28: block_candidates = 7'd48;
        6'd29: block_candidates = 7'd46;
        6'd30: block_candidates = 7'd44;
        6'd31: block_candidates = 7'd43;
        6'd32: block_candidates = 7'd42;
        6'd33: block_candidates = 7'd40;
        default: block_candidates = 7'd39;
      endcase
    end
  endfunction

  function automatic [5:0] block_remainder;
    input [5:0] w;
    begin
      case (w)
        6'd20: block_remainder = 6'd4;
        6'd22: block_remainder = 6'd2;
        6'd23: block_remainder = 6'd10;
        6'd25: block_remainder = 6'd19;
        6'd26: block_remainder = 6'd18;
        6'd27: block_remainder = 6'd21;
        6'd29: block_remainder = 6'd10;
        6'd30: block_remainder = 6'd24;
        6'd31: block_remainder = 6'd11;
        6'd33: block_remainder = 6'd24;
        6'd34: block_remainder = 6'd18;
        default: block_remainder = 6'd0;
      endcase
    end
  endfunction

  // stage 1: align the stream and cut candidates
  wire [SHIFT_W-1:0] stream_wide = {{SHIFT_W - BLOCK_W - TAIL_W{1'b0}}, s_block, s_tail};
  wire [5:0] stream_shift = TAIL_W[5:0] - s_tail_count;
  wire [SHIFT_W-1:0] stream = stream_wide >> stream_shift;
  wire [5:0] leftover_sum = s_tail_count + block_remainder(s_width);
  wire extra_candidate = (leftover_sum >= s_width);
  wire [6:0] candidate_count = block_candidates(s_width) + {6'd0, extra_candidate};
  wire [5:0] leftover_next = extra_candidate ? leftover_sum - s_width : leftover_sum;
  wire [CAND_W-1:0] width_mask = {CAND_W{1'b1}} >> (TAIL_W[5:0] - s_width);

  reg [CAND_W-1:0] cut[0:CANDIDATES-1];
  reg [CANDIDATES-1:0] cut_valid;

  always @(*) begin
    for (j = 0; j < CANDIDATES; j = j + 1) begin
      cut[j] = {CAND_W{1'b0}};
      for (width = 20; width <= CAND_W; width = width + 1) begin
        if (s_width == width[5:0]) begin
          cut[j] = stream[j*width+:CAND_W] & width_mask;
        end
      end
      cut_valid[j] = (j[6:0] < candidate_count);
    end
  end

  localparam STAGES = 10;

  reg [STAGES-1:0] valid_reg;
  reg [CANDIDATES*CAND_W-1:0] s1_candidate;
  reg [CANDIDATES-1:0] s1_valid;
  reg [5:0] s1_tail_count;
  reg [FILL_W-1:0] s1_fill;
  reg [CAND_W-1:0] s1_limit;
  reg [30:0] s1_q;
  reg [TAG_W-1:0] s1_tag;

  always @(posedge clk) begin
    if (s_valid) begin
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        s1_candidate[j*CAND_W+:CAND_W] <= cut[j];
      end
      s1_valid <= cut_valid;
      s1_tail_count <= leftover_next;
      s1_fill <= s_fill;
      s1_limit <= s_limit;
      s1_q <= s_q;
      s1_tag <= s_tag;
    end
  end

  // stage 2: keep candidates below k q
  reg [CANDIDATES*CAND_W-1:0] s2_candidate;
  reg [CANDIDATES-1:0] s2_kept;
  reg [5:0] s2_tail_count;
  reg [FILL_W-1:0] s2_fill;
  reg [30:0] s2_q;
  reg [TAG_W-1:0] s2_tag;

  always @(posedge clk) begin
    if (valid_reg[0]) begin
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        s2_candidate[j*CAND_W+:CAND_W] <= s1_candidate[j*CAND_W+:CAND_W];
        s2_kept[j] <= s1_valid[j] && (s1_candidate[j*CAND_W+:CAND_W] < s1_limit);
      end
      s2_tail_count <= s1_tail_count;
      s2_fill <= s1_fill;
      s2_q <= s1_q;
      s2_tag <= s1_tag;
    end
  end

  // stage 3: count per group and advance the fill
  localparam TREE = 16;

  reg [3:0] group_dropped[0:GROUPS-1];
  reg [2:0] local_dropped[0:CANDIDATES-1];
  reg [INDEX_W-1:0] kept_tree[0:TREE-1];
  reg [SUM_W-1:0] fill_sum;
  integer span;

  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_dropped[g] = 4'd0;
      for (j = g * GROUP; j < (g + 1) * GROUP && j < CANDIDATES; j = j + 1) begin
        local_dropped[j] = group_dropped[g][2:0];
        group_dropped[g] = group_dropped[g] + {3'd0, !s2_kept[j]};
      end
    end

    // kept candidates summed as a balanced tree over the groups
    for (g = 0; g < TREE; g = g + 1) begin
      kept_tree[g] = {INDEX_W{1'b0}};
      if (g < GROUPS) begin
        for (j = g * GROUP; j < (g + 1) * GROUP && j < CANDIDATES; j = j + 1) begin
          kept_tree[g] = kept_tree[g] + {{INDEX_W - 1{1'b0}}, s2_kept[j]};
        end
      end
    end
    for (span = TREE / 2; span >= 1; span = span / 2) begin
      for (g = 0; g < span; g = g + 1) begin
        kept_tree[g] = kept_tree[2*g] + kept_tree[2*g+1];
      end
    end
    fill_sum = {{SUM_W - FILL_W{1'b0}}, s2_fill} + {{SUM_W - INDEX_W{1'b0}}, kept_tree[0]};
  end

  wire fill_done = (fill_sum >= PAIR_WORDS[SUM_W-1:0]);

  reg [CANDIDATES*CAND_W-1:0] s3_candidate;
  reg [CANDIDATES-1:0] s3_kept;
  reg [2:0] s3_local[0:CANDIDATES-1];
  reg [3:0] s3_group[0:GROUPS-1];
  reg [5:0] s3_tail_count;
  reg [FILL_W-1:0] s3_fill;
  reg [FILL_W-1:0] s3_fill_next;
  reg s3_done;
  reg [30:0] s3_q;
  reg [TAG_W-1:0] s3_tag;

  always @(posedge clk) begin
    if (valid_reg[1]) begin
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        s3_candidate[j*CAND_W+:CAND_W] <= s2_candidate[j*CAND_W+:CAND_W];
        s3_local[j] <= local_dropped[j];
      end
      for (g = 0; g < GROUPS; g = g + 1) begin
        s3_group[g] <= group_dropped[g];
      end
      s3_kept <= s2_kept;
      s3_tail_count <= s2_tail_count;
      s3_fill <= s2_fill;
      s3_fill_next <= fill_done ? PAIR_WORDS[FILL_W-1:0] : fill_sum[FILL_W-1:0];
      s3_done <= fill_done;
      s3_q <= s2_q;
      s3_tag <= s2_tag;
    end
  end

  assign count_valid = valid_reg[2];
  assign count_fill = s3_fill_next;
  assign count_tail_count = s3_tail_count;
  assign count_pair_done = s3_done;

  // stage 4: distance of each kept candidate from its packed slot, with the
  // group offsets formed as a log-depth prefix sum
  reg [INDEX_W-1:0] group_offset[0:TREE-1];
  reg [INDEX_W-1:0] distance[0:CANDIDATES-1];

  always @(*) begin
    for (g = 0; g < TREE; g = g + 1) begin
      group_offset[g] = (g > 0 && g <= GROUPS) ? {3'd0, s3_group[g-1]} : {INDEX_W{1'b0}};
    end
    for (span = 1; span < TREE; span = span * 2) begin
      for (g = TREE - 1; g >= span; g = g - 1) begin
        group_offset[g] = group_offset[g] + group_offset[g-span];
      end
    end
    for (j = 0; j < CANDIDATES; j = j + 1) begin
      distance[j] = group_offset[j/GROUP] + {4'd0, s3_local[j]};
    end
  end

  reg [CANDIDATES*CAND_W-1:0] s4_candidate;
  reg [CANDIDATES-1:0] s4_kept;
  reg [INDEX_W-1:0] s4_distance[0:CANDIDATES-1];
  reg [FILL_W-1:0] s4_fill;
  reg s4_done;
  reg [30:0] s4_q;
  reg [TAG_W-1:0] s4_tag;

  always @(posedge clk) begin
    if (valid_reg[2]) begin
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        s4_candidate[j*CAND_W+:CAND_W] <= s3_candidate[j*CAND_W+:CAND_W];
        s4_distance[j] <= distance[j];
      end
      s4_kept <= s3_kept;
      s4_fill <= s3_fill;
      s4_done <= s3_done;
      s4_q <= s3_q;
      s4_tag <= s3_tag;
    end
  end

  // stages 5 and 6: pack toward slot 0, moving by the low distance bits
  // first, which keeps any two candidates off one slot at every step
  localparam PACK_SPLIT = 4;

  reg [CAND_W-1:0] low_word[0:CANDIDATES-1];
  reg [INDEX_W-1:0] low_distance[0:CANDIDATES-1];
  reg [CANDIDATES-1:0] low_valid;
  reg [CAND_W-1:0] high_word[0:CANDIDATES-1];
  reg [INDEX_W-1:0] high_distance[0:CANDIDATES-1];
  reg [CANDIDATES-1:0] high_valid;

  reg [CANDIDATES*CAND_W-1:0] s5_word;
  reg [INDEX_W-1:0] s5_distance[0:CANDIDATES-1];
  reg [CANDIDATES-1:0] s5_valid;
  reg [FILL_W-1:0] s5_fill;
  reg s5_done;
  reg [30:0] s5_q;
  reg [TAG_W-1:0] s5_tag;

  always @(*) begin
    for (j = 0; j < CANDIDATES; j = j + 1) begin
      low_word[j] = s4_candidate[j*CAND_W+:CAND_W];
      low_distance[j] = s4_distance[j];
      low_valid[j] = s4_kept[j];
    end
    for (width = 0; width < PACK_SPLIT; width = width + 1) begin
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        if (j + (1 << width) < CANDIDATES && low_valid[j+(1<<width)]
            && low_distance[j+(1<<width)][width]) begin
          low_word[j] = low_word[j+(1<<width)];
          low_distance[j] = low_distance[j+(1<<width)];
          low_valid[j] = 1'b1;
        end else if (low_distance[j][width]) begin
          low_valid[j] = 1'b0;
        end
      end
    end

    for (j = 0; j < CANDIDATES; j = j + 1) begin
      high_word[j] = s5_word[j*CAND_W+:CAND_W];
      high_distance[j] = s5_distance[j];
      high_valid[j] = s5_valid[j];
    end
    for (width = PACK_SPLIT; width < INDEX_W; width = width + 1) begin
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        if (j + (1 << width) < CANDIDATES && high_valid[j+(1<<width)]
            && high_distance[j+(1<<width)][width]) begin
          high_word[j] = high_word[j+(1<<width)];
          high_distance[j] = high_distance[j+(1<<width)];
          high_valid[j] = 1'b1;
        end else if (high_distance[j][width]) begin
          high_valid[j] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (valid_reg[3]) begin
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        s5_word[j*CAND_W+:CAND_W] <= low_word[j];
        s5_distance[j] <= low_distance[j];
      end
      s5_valid <= low_valid;
      s5_fill <= s4_fill;
      s5_done <= s4_done;
      s5_q <= s4_q;
      s5_tag <= s4_tag;
    end
  end

  // stages 7 to 10: reduce the packed words, subtracting 8q, 4q, 2q and q
  reg [(REDUCE_STEPS+1)*OUT_SLOTS*CAND_W-1:0] reduce_word;
  reg [OUT_SLOTS-1:0] reduce_valid[0:REDUCE_STEPS];
  reg [FILL_W-1:0] reduce_fill[0:REDUCE_STEPS];
  reg reduce_done[0:REDUCE_STEPS];
  reg [30:0] reduce_q[0:REDUCE_STEPS];
  reg [TAG_W-1:0] reduce_tag[0:REDUCE_STEPS];
  integer step;

  always @(posedge clk) begin
    if (valid_reg[4]) begin
      for (j = 0; j < OUT_SLOTS; j = j + 1) begin
        reduce_word[j*CAND_W+:CAND_W] <= high_word[j];
        reduce_valid[0][j] <= high_valid[j];
      end
      reduce_fill[0] <= s5_fill;
      reduce_done[0] <= s5_done;
      reduce_q[0] <= s5_q;
      reduce_tag[0] <= s5_tag;
    end
    for (step = 0; step < REDUCE_STEPS; step = step + 1) begin
      if (valid_reg[5+step]) begin
        for (j = 0; j < OUT_SLOTS; j = j + 1) begin
          if (reduce_word[(step*OUT_SLOTS+j)*CAND_W+:CAND_W] >= ({3'd0, reduce_q[step]} << (REDUCE_STEPS - 1 - step))) begin
            reduce_word[((step+1)*OUT_SLOTS+j)*CAND_W+:CAND_W] <= reduce_word[(step*OUT_SLOTS+j)*CAND_W+:CAND_W]
                - ({3'd0, reduce_q[step]} << (REDUCE_STEPS - 1 - step));
          end else begin
            reduce_word[((step+1)*OUT_SLOTS+j)*CAND_W+:CAND_W] <= reduce_word[(step*OUT_SLOTS+j)*CAND_W+:CAND_W];
          end
        end
        reduce_valid[step+1] <= reduce_valid[step];
        reduce_fill[step+1] <= reduce_fill[step];
        reduce_done[step+1] <= reduce_done[step];
        reduce_q[step+1] <= reduce_q[step];
        reduce_tag[step+1] <= reduce_tag[step];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], s_valid};
    end
  end

  assign m_valid = valid_reg[STAGES-1];
  assign m_fill = reduce_fill[REDUCE_STEPS];
  assign m_slot_valid = reduce_valid[REDUCE_STEPS];
  assign m_pair_done = reduce_done[REDUCE_STEPS];
  assign m_tag = reduce_tag[REDUCE_STEPS];

  genvar slot;
  generate
    for (slot = 0; slot < OUT_SLOTS; slot = slot + 1) begin : g_slot
      assign m_words[slot*31+:31] = reduce_word[(REDUCE_STEPS*OUT_SLOTS+slot)*CAND_W+:31];
    end
  endgenerate

endmodule
