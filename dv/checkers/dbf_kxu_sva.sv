`include "dbf_defs.vh"

module dbf_kxu_sva #(
    parameter int LANES = 256,
    parameter int ROW_W = 15,
    parameter int DATA_W = 32 * LANES,
    parameter int OUT_SLOTS = 68,
    parameter int ROW_SLOTS = 16,
    parameter int SEQ_W = 5,
    parameter int LOG_L = $clog2(LANES),
    parameter int FILL_W = LOG_L + 2,
    parameter int ID_W = 2
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    s_issue_ready,
    input logic                    m_done_valid,
    input logic                    m_done_ready,
    input logic [             5:0] m_done_slot,
    input logic [             7:0] m_done_status,
    input logic                    m_rd_req_valid,
    input logic                    m_rd_req_ready,
    input logic [       ROW_W-1:0] m_rd_req_row,
    input logic                    m_rd_req_mode,
    input logic [       LOG_L-1:0] m_rd_req_k,
    input logic [       LOG_L-1:0] m_rd_req_c,
    input logic                    m_wr_req_valid,
    input logic                    m_wr_req_ready,
    input logic [       ROW_W-1:0] m_wr_req_row,
    input logic                    m_wr_req_mode,
    input logic [       LOG_L-1:0] m_wr_req_k,
    input logic [       LOG_L-1:0] m_wr_req_c,
    input logic [      DATA_W-1:0] m_wr_req_data,
    input logic                    m_chain_valid,
    input logic                    m_chain_ready,
    input logic [      DATA_W-1:0] m_chain_data,
    input logic                    m_chain_last,
    input logic                    out_valid,
    input logic                    out_checked,
    input logic [      DATA_W-1:0] out_data,
    input logic [            30:0] out_q,
    input logic                    sample_valid,
    input logic [   OUT_SLOTS-1:0] sample_slot_valid,
    input logic [OUT_SLOTS*31-1:0] sample_words,
    input logic [            30:0] sample_q,
    input logic                    return_valid,
    input logic                    return_final,
    input logic                    count_valid,
    input logic [      FILL_W-1:0] count_fill,
    input logic                    count_pair_done,
    input logic                    place_valid,
    input logic                    place_complete,
    input logic                    out_pop,
    input logic [       LOG_L-1:0] out_row,
    input logic [        ID_W-1:0] out_id,
    input logic [       SEQ_W-1:0] rows_held,
    input logic                    seeds_outstanding,
    input logic                    s_rd_rsp_valid,
    input logic                    ring_enable,
    input logic [            63:0] ring_probe,
    input logic                    unit_empty
);

  function automatic bit row_below(logic [DATA_W-1:0] data, logic [30:0] q);
    for (int b = 0; b < LANES; b++) if (data[32*b+:32] >= {1'b0, q}) return 0;
    return 1;
  endfunction

  function automatic bit slots_below(logic [OUT_SLOTS-1:0] valid, logic [OUT_SLOTS*31-1:0] words,
                                     logic [30:0] q);
    for (int s = 0; s < OUT_SLOTS; s++) if (valid[s] && words[31*s+:31] >= q) return 0;
    return 1;
  endfunction

  // every word of a row that leaves, and every kept word, lies in [0, q)
  assert property (@(posedge clk) disable iff (rst) out_valid && out_checked |-> row_below(
      out_data, out_q
  ));
  assert property (@(posedge clk) disable iff (rst) sample_valid |-> slots_below(
      sample_slot_valid, sample_words, sample_q
  ));

  // requests and streams hold until taken
  assert property (@(posedge clk) disable iff (rst)
      m_rd_req_valid && !m_rd_req_ready |=> m_rd_req_valid && $stable(
      m_rd_req_row
  ));
  assert property (@(posedge clk) disable iff (rst)
      m_wr_req_valid && !m_wr_req_ready |=> m_wr_req_valid && $stable(
      m_wr_req_row
  ) && $stable(
      m_wr_req_data
  ));
  assert property (@(posedge clk) disable iff (rst)
      m_chain_valid && !m_chain_ready |=> m_chain_valid && $stable(
      m_chain_data
  ) && $stable(
      m_chain_last
  ));
  assert property (@(posedge clk) disable iff (rst)
      m_done_valid && !m_done_ready |=> m_done_valid && $stable(
      m_done_slot
  ) && $stable(
      m_done_status
  ));

  // plain row requests, reserved fields zero
  assert property (@(posedge clk) disable iff (rst)
      m_rd_req_valid |-> m_rd_req_mode == `DBF_SPM_MODE_ROW && m_rd_req_k == '0 && m_rd_req_c == '0);
  assert property (@(posedge clk) disable iff (rst)
      m_wr_req_valid |-> m_wr_req_mode == `DBF_SPM_MODE_ROW && m_wr_req_k == '0 && m_wr_req_c == '0);

  // a context that finished a permutation meets its sampled count
  assert property (@(posedge clk) disable iff (rst) return_valid && return_final |-> count_valid);

  // a pair is done exactly when both of its rows are full
  assert property (@(posedge clk) disable iff (rst) count_valid |-> count_fill <= FILL_W'(2 * LANES));
  assert property (@(posedge clk) disable iff (rst)
      count_valid |-> count_pair_done == (count_fill == FILL_W'(2 * LANES)));

  // no block lands in a pair slot that has already completed
  assert property (@(posedge clk) disable iff (rst) place_valid |-> !place_complete);

  // the odd row of a pair leaves right after its even row
  logic [LOG_L-1:0] popped_row;
  logic [ ID_W-1:0] popped_id;

  always_ff @(posedge clk) begin
    if (out_pop) begin
      popped_row <= out_row;
      popped_id  <= out_id;
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      out_pop && out_row[0] |-> !popped_row[0] && popped_row[LOG_L-1:1] == out_row[LOG_L-1:1]
      && popped_id == out_id);

  // row slots never overfill, and seed data comes only for a granted read
  assert property (@(posedge clk) disable iff (rst) rows_held <= SEQ_W'(ROW_SLOTS));
  assert property (@(posedge clk) disable iff (rst) s_rd_rsp_valid |-> seeds_outstanding);

  // an idle ring holds its state
  assert property (@(posedge clk) disable iff (rst) !ring_enable |=> $stable(ring_probe));

  // no chained row is left behind once every instruction is reported
  a_chain_empty :
  assert property (@(posedge clk) disable iff (rst) unit_empty |-> !m_chain_valid);

  // nothing is taken in reset or in the cycle after it
  assert property (@(posedge clk) rst |=> !s_issue_ready);

endmodule

bind dbf_kxu dbf_kxu_sva #(
    .LANES(LANES),
    .ROW_W(ROW_W),
    .DATA_W(DATA_W),
    .OUT_SLOTS(OUT_SLOTS),
    .ROW_SLOTS(ROW_SLOTS),
    .SEQ_W(SEQ_W),
    .FILL_W(FILL_W),
    .ID_W(ID_W)
) u_kxu_sva (
    .clk(clk),
    .rst(rst),
    .s_issue_ready(s_issue_ready),
    .m_done_valid(m_done_valid),
    .m_done_ready(m_done_ready),
    .m_done_slot(m_done_slot),
    .m_done_status(m_done_status),
    .m_rd_req_valid(m_rd_req_valid),
    .m_rd_req_ready(m_rd_req_ready),
    .m_rd_req_row(m_rd_req_row),
    .m_rd_req_mode(m_rd_req_mode),
    .m_rd_req_k(m_rd_req_k),
    .m_rd_req_c(m_rd_req_c),
    .m_wr_req_valid(m_wr_req_valid),
    .m_wr_req_ready(m_wr_req_ready),
    .m_wr_req_row(m_wr_req_row),
    .m_wr_req_mode(m_wr_req_mode),
    .m_wr_req_k(m_wr_req_k),
    .m_wr_req_c(m_wr_req_c),
    .m_wr_req_data(m_wr_req_data),
    .m_chain_valid(m_chain_valid),
    .m_chain_ready(m_chain_ready),
    .m_chain_data(m_chain_data),
    .m_chain_last(m_chain_last),
    .out_valid(out_valid_reg),
    .out_checked(!out_error),
    .out_data(row_data),
    .out_q(entry_q[out_id_reg]),
    .sample_valid(sample_valid),
    .sample_slot_valid(sample_slot_valid),
    .sample_words(sample_words),
    .sample_q(u_sampler.reduce_q[4]),
    .return_valid(u_ring.return_valid),
    .return_final(u_ring.return_final),
    .count_valid(count_valid),
    .count_fill(count_fill),
    .count_pair_done(count_pair_done),
    .place_valid(place_valid_reg),
    .place_complete(pair_complete_reg[place_entry_reg]),
    .out_pop(out_pop),
    .out_row(out_row_reg),
    .out_id(out_id_reg),
    .rows_held(rows_held),
    .seeds_outstanding((entry_requested_reg & ~entry_seeded_reg) != 0),
    .s_rd_rsp_valid(s_rd_rsp_valid),
    .ring_enable(ring_enable),
    .ring_probe(u_ring.ring_in_reg[63:0]),
    .unit_empty(used_reg == '0)
);
