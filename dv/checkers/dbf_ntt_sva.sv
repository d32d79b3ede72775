module dbf_ntt_sva #(
    parameter int LANES   = 256,
    parameter int ROW_W   = 15,
    parameter int TAG_W   = 64,
    parameter int QUEUE_W = 3,
    parameter int LOG_L   = 8
) (
    input logic                clk,
    input logic                rst,
    input logic                advance,
    input logic                beat_valid,
    input logic [   TAG_W-1:0] beat_tag,
    input logic                out_valid,
    input logic [   TAG_W-1:0] out_tag,
    input logic [32*LANES-1:0] out_data,
    input logic [        31:0] out_q,
    input logic                first_pass2,
    input logic [ QUEUE_W-1:0] first_queue,
    input logic [   LOG_L-1:0] first_index,
    input logic                s_issue_ready,
    input logic                mod_ready,
    input logic                tables_busy,
    input logic                s_rd_rsp_valid,
    input logic                chain_push,
    input logic                join_ready,
    input logic [        15:0] frame_used,
    input logic [        15:0] frame_rows,
    input logic [        15:0] frame_head,
    input logic                join_missing,
    input logic                out_push,
    input logic                out_ready,
    input logic                m_rd_req_valid,
    input logic                m_rd_req_ready,
    input logic [   ROW_W-1:0] m_rd_req_row,
    input logic                m_wr_req_valid,
    input logic                m_wr_req_ready,
    input logic [   ROW_W-1:0] m_wr_req_row,
    input logic [32*LANES-1:0] m_wr_req_data,
    input logic                m_chain_valid,
    input logic                m_chain_ready,
    input logic [32*LANES-1:0] m_chain_data,
    input logic                m_chain_last,
    input logic                m_done_valid,
    input logic                m_done_ready,
    input logic [         5:0] m_done_slot,
    input logic [   LANES-1:0] rsp_lane,
    input logic                final_valid,
    input logic                final_pass2,
    input logic [   LANES-1:0] out_lane_pass2,
    input logic                frame_read,
    input logic                frame_write,
    input logic [   LANES-1:0] rd_bank_valid,
    input logic [   LANES-1:0] wr_bank_valid,
    input logic                unit_empty
);

  // results below q
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (rst) out_valid |-> out_data[32*lane+:32] < out_q);
  end

  // read requests hold through a stall
  assert property (@(posedge clk) disable iff (rst)
                   m_rd_req_valid && !m_rd_req_ready |=> m_rd_req_valid && $stable(
      m_rd_req_row
  ));

  c_read_held_in_stall :
  cover property (@(posedge clk) disable iff (rst) m_rd_req_valid && !m_rd_req_ready && !advance);
  c_read_granted_in_stall :
  cover property (@(posedge clk) disable iff (rst) m_rd_req_valid && m_rd_req_ready && !advance);

  // output handshakes hold
  assert property (@(posedge clk) disable iff (rst)
                   m_wr_req_valid && !m_wr_req_ready |=> m_wr_req_valid && $stable(
      m_wr_req_row
  ));
  assert property (@(posedge clk) disable iff (rst) m_wr_req_valid && !m_wr_req_ready |=> $stable(
      m_wr_req_data
  ));
  assert property (@(posedge clk) disable iff (rst)
                   m_chain_valid && !m_chain_ready |=> m_chain_valid && $stable(
      m_chain_last
  ));
  assert property (@(posedge clk) disable iff (rst) m_chain_valid && !m_chain_ready |=> $stable(
      m_chain_data
  ));
  assert property (@(posedge clk) disable iff (rst)
                   m_done_valid && !m_done_ready |=> m_done_valid && $stable(
      m_done_slot
  ));

  // no instruction or entry taken while tables are being built
  assert property (@(posedge clk) disable iff (rst) s_issue_ready |-> !tables_busy);
  assert property (@(posedge clk) disable iff (rst) mod_ready |-> !tables_busy);

  // queues never overflow, the join queue never fills, row data arrives in time
  assert property (@(posedge clk) disable iff (rst) join_ready);
  assert property (@(posedge clk) disable iff (rst) chain_push |-> join_ready && !s_rd_rsp_valid);
  assert property (@(posedge clk) disable iff (rst) frame_used <= frame_rows);
  assert property (@(posedge clk) disable iff (rst) frame_head < frame_rows);
  assert property (@(posedge clk) disable iff (rst) out_push |-> out_ready);
  assert property (@(posedge clk) disable iff (rst) !join_missing);

  // beats of one pass enter in order, one index apart
  logic last_valid;
  logic last_pass2;
  logic [QUEUE_W-1:0] last_queue;
  logic [LOG_L-1:0] last_index;

  always_ff @(posedge clk) begin
    if (rst) begin
      last_valid <= 1'b0;
    end else if (beat_valid) begin
      last_valid <= 1'b1;
      last_pass2 <= first_pass2;
      last_queue <= first_queue;
      last_index <= first_index;
    end
  end

  assert property (@(posedge clk) disable iff (rst)
                   beat_valid && last_valid && last_pass2 == first_pass2 && last_queue == first_queue
                   |-> first_index == last_index + 1'b1);
  assert property (@(posedge clk) disable iff (rst)
                   beat_valid && !(last_valid && last_pass2 == first_pass2 && last_queue == first_queue)
                   |-> first_index == '0);

  // every tag leaves the pipe as it entered, in order
  logic [TAG_W-1:0] tags[$];
  logic tag_match;

  always_ff @(posedge clk) begin
    if (rst) begin
      tags.delete();
      tag_match <= 1'b1;
    end else if (advance) begin
      if (beat_valid) tags.push_back(beat_tag);
      if (out_valid) begin
        tag_match <= (tags.size() != 0) && (tags[0] == out_tag);
        if (tags.size() != 0) void'(tags.pop_front());
      end else begin
        tag_match <= 1'b1;
      end
    end else begin
      tag_match <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (rst) tag_match);

  // lane copies of the response valid and of the pass flag at the last layer
  assert property (@(posedge clk) disable iff (rst) rsp_lane == {LANES{s_rd_rsp_valid}})
  else $error("lane copy of the read response valid differs from the response");
  assert property (@(posedge clk) disable iff (rst)
      final_valid |-> out_lane_pass2 == {LANES{final_pass2}})
  else $error("lane copy of the pass flag differs from the tag at the last layer");

  // bank copies taken two cycles ahead match the beats at the frame stages
  assert property (@(posedge clk) disable iff (rst) rd_bank_valid == {LANES{frame_read}})
  else $error("bank copy of the frame read differs from the beat before the join %b %b", rd_bank_valid, frame_read);
  assert property (@(posedge clk) disable iff (rst) wr_bank_valid == {LANES{frame_write}})
  else $error("bank copy of the frame write differs from the beat at the output");

  // no chained row is left behind once every instruction is reported
  a_chain_empty :
  assert property (@(posedge clk) disable iff (rst) unit_empty |-> !m_chain_valid);

endmodule

bind dbf_ntt dbf_ntt_sva #(
    .LANES  (LANES),
    .ROW_W  (ROW_W),
    .TAG_W  (TAG_W),
    .QUEUE_W(QUEUE_W),
    .LOG_L  (LOG_L)
) u_ntt_sva (
    .clk           (clk),
    .rst           (rst),
    .advance       (advance),
    .beat_valid    (beat_valid),
    .beat_tag      (beat_tag),
    .out_valid     (valid_reg[OUT] && advance),
    .out_tag       (tag[OUT]),
    .out_data      (out_reg),
    .out_q         (tag[OUT][T_Q+:32]),
    .first_pass2   (beat_tag[T_PASS2]),
    .first_queue   (beat_tag[T_QUEUE+:QUEUE_W]),
    .first_index   (beat_tag[T_BEAT+:LOG_L]),
    .s_issue_ready (s_issue_ready),
    .mod_ready     (s_ntt_mod_ready),
    .tables_busy   (tables_busy),
    .s_rd_rsp_valid(s_rd_rsp_valid),
    .chain_push    (chain_pop),
    .join_ready    (u_join.s_ready),
    .frame_used    (16'(u_sched.frame_used_reg)),
    .frame_rows    (16'(FRAME_ROWS)),
    .frame_head    (16'(u_sched.frame_head_reg)),
    .join_missing  (valid_reg[JOIN] && !tag[JOIN][T_PASS2] && !u_join.m_valid),
    .out_push      (out_push),
    .out_ready     (u_out.s_ready),
    .m_rd_req_valid(m_rd_req_valid),
    .m_rd_req_ready(m_rd_req_ready),
    .m_rd_req_row  (m_rd_req_row),
    .m_wr_req_valid(m_wr_req_valid),
    .m_wr_req_ready(m_wr_req_ready),
    .m_wr_req_row  (m_wr_req_row),
    .m_wr_req_data (m_wr_req_data),
    .m_chain_valid (m_chain_valid),
    .m_chain_ready (m_chain_ready),
    .m_chain_data  (m_chain_data),
    .m_chain_last  (m_chain_last),
    .m_done_valid  (m_done_valid),
    .m_done_ready  (m_done_ready),
    .m_done_slot   (m_done_slot),
    .rsp_lane      (rsp_lane),
    .final_valid   (valid_reg[LAST_LAYER_OUT]),
    .final_pass2   (tag[LAST_LAYER_OUT][T_PASS2]),
    .out_lane_pass2(out_lane_pass2),
    .frame_read    (valid_reg[JOIN-1] && tag[JOIN-1][T_PASS2]),
    .frame_write   (valid_reg[OUT] && !tag[OUT][T_PASS2]),
    .rd_bank_valid (u_frames.rd_bank_valid),
    .wr_bank_valid (u_frames.wr_bank_valid),
    .unit_empty    (u_sched.tail_reg == u_sched.head_reg)
);

module dbf_ntt_queue_sva #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst,
    input logic               s_valid,
    input logic               s_ready,
    input logic [  WIDTH-1:0] s_data,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [COUNT_W-1:0] count
);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // output handshake
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid);
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> $stable(m_data));

  // occupancy, with a stored row at the head one cycle later
  assert property (@(posedge clk) disable iff (rst) count <= COUNT_W'(DEPTH));
  assert property (@(posedge clk) disable iff (rst) count == COUNT_W'(DEPTH) |-> !s_ready);
  assert property (@(posedge clk) disable iff (rst) m_valid |-> count != '0);
  assert property (@(posedge clk) disable iff (rst) count != '0 && !m_valid |=> m_valid);
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |->
      count == $past(count) + COUNT_W'($past(push)) - COUNT_W'($past(pop)));

  // rows leave in the order they came
  int shadow_count;
  logic [WIDTH-1:0] shadow_head_word;
  bit reset_seen;

  dbf_ref_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ref (
      .clk       (clk),
      .rst       (rst),
      .push      (push),
      .pop       (pop),
      .push_data (s_data),
      .count     (shadow_count),
      .head      (shadow_head_word),
      .reset_seen(reset_seen)
  );

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      pop |-> shadow_count != 0 && m_data == shadow_head_word)
  else $error("dbf_ntt_queue %m: a row left out of order or changed");

endmodule

bind dbf_ntt_queue dbf_ntt_queue_sva #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_queue_sva (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
