module dbf_msa_sva #(
    parameter int LANES = 256,
    parameter int ROW_W = 15,
    parameter int ROWS = 16,
    parameter int COLS = 128,
    parameter int ID_W = 3,
    parameter int OUT_DEPTH = 128,
    parameter int GROUP_ROWS = ROWS / 2,
    parameter int ROW_IDX_W = (GROUP_ROWS > 1) ? $clog2(GROUP_ROWS) : 1
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   s_issue_valid,
    input logic                   s_issue_ready,
    input logic [          255:0] s_issue_instr,
    input logic                   m_done_valid,
    input logic                   m_done_ready,
    input logic [            5:0] m_done_slot,
    input logic [            7:0] m_done_status,
    input logic                   m_rd_req_valid,
    input logic                   m_rd_req_ready,
    input logic [      ROW_W-1:0] m_rd_req_row,
    input logic                   s_rd_rsp_valid,
    input logic                   m_wr_req_valid,
    input logic                   m_wr_req_ready,
    input logic [      ROW_W-1:0] m_wr_req_row,
    input logic [      LANES-1:0] m_wr_req_mask,
    input logic [   32*LANES-1:0] m_wr_req_data,
    input logic                   tag_oldest_valid,
    input logic                   row_in_ready,
    input logic                   decode_valid,
    input logic [       ID_W-1:0] decode_id,
    input logic                   decode_rowload,
    input logic                   load_done,
    input logic [       ID_W-1:0] load_done_id,
    input logic                   weight_read,
    input logic [       ID_W-1:0] weight_read_id,
    input logic                   step_valid,
    input logic                   step_last,
    input logic [  2*COLS*32-1:0] step_data,
    input logic [    ROWS*32-1:0] step_mod_q,
    input logic [            1:0] out_valid,
    input logic [2*ROW_IDX_W-1:0] out_row,
    input logic [  2*COLS*32-1:0] out_data,
    input logic [            1:0] buffer_push,
    input logic [           15:0] buffer_used0,
    input logic [           15:0] buffer_used1
);

  localparam int IDS = 1 << ID_W;

  // requests hold until granted
  assert property (@(posedge clk) disable iff (rst)
      m_rd_req_valid && !m_rd_req_ready |=> m_rd_req_valid && $stable(
      m_rd_req_row
  ));
  assert property (@(posedge clk) disable iff (rst)
      m_wr_req_valid && !m_wr_req_ready |=> m_wr_req_valid && $stable(
      m_wr_req_row
  ) && $stable(
      m_wr_req_mask
  ) && $stable(
      m_wr_req_data
  ));
  assert property (@(posedge clk) disable iff (rst)
      m_done_valid && !m_done_ready |=> m_done_valid && $stable(
      m_done_slot
  ) && $stable(
      m_done_status
  ));

  // read data arrives exactly for a granted read and always has room
  assert property (@(posedge clk) disable iff (rst) s_rd_rsp_valid == tag_oldest_valid);
  assert property (@(posedge clk) disable iff (rst) s_rd_rsp_valid |-> row_in_ready);

  // nothing is taken in reset or in the cycle after it
  assert property (@(posedge clk) rst |=> !s_issue_ready);

  // every write touches at least one lane
  assert property (@(posedge clk) disable iff (rst) m_wr_req_valid |-> m_wr_req_mask != '0);

  // a product reads weights only after every older row load has written its last word
  int unsigned loads_issued;
  int unsigned loads_finished;
  int unsigned loads_before[IDS];
  bit load_order_error;

  always @(posedge clk) begin
    load_order_error <= 1'b0;
    if (rst) begin
      loads_issued   <= 0;
      loads_finished <= 0;
    end else begin
      if (decode_valid) begin
        loads_before[decode_id] <= loads_issued;
        if (decode_rowload) loads_issued <= loads_issued + 1;
      end
      if (load_done) loads_finished <= loads_finished + 1;
      if (weight_read && loads_finished < loads_before[weight_read_id]) load_order_error <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (rst) !load_order_error);

  // last steps keep the drain time apart, and idle steps hold the operands
  int since_last;

  always @(posedge clk) begin
    if (rst) since_last <= GROUP_ROWS;
    else if (step_valid && step_last) since_last <= 1;
    else if (since_last < GROUP_ROWS) since_last <= since_last + 1;
  end

  assert property (@(posedge clk) disable iff (rst) step_valid && step_last |-> since_last >= GROUP_ROWS);
  assert property (@(posedge clk) disable iff (rst) !step_valid && !$past(
      rst
  ) |-> $stable(
      step_data
  ));

  // every drained residue lies below the modulus of its array row
  typedef logic [ROWS*32-1:0] moduli_t;
  moduli_t tile_moduli[2][$];
  bit residue_error;

  always @(posedge clk) begin
    residue_error <= 1'b0;
    if (rst) begin
      tile_moduli[0].delete();
      tile_moduli[1].delete();
    end else begin
      for (int g = 0; g < 2; g++) begin
        if (out_valid[g]) begin
          automatic int k = int'(out_row[g*ROW_IDX_W+:ROW_IDX_W]);
          if (tile_moduli[g].size() == 0) begin
            residue_error <= 1'b1;
          end else begin
            automatic logic [31:0] q = tile_moduli[g][0][32*(g*GROUP_ROWS+k)+:32];
            for (int c = 0; c < COLS; c++)
            if (out_data[32*(g*COLS+c)+:32] >= q) residue_error <= 1'b1;
            if (k == GROUP_ROWS - 1) void'(tile_moduli[g].pop_front());
          end
        end
        if (step_valid && step_last) tile_moduli[g].push_back(step_mod_q);
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst) !residue_error);

  // the output buffers never overflow, because every tile reserved its rows
  assert property (@(posedge clk) disable iff (rst) buffer_push[0] |-> buffer_used0 < OUT_DEPTH);
  assert property (@(posedge clk) disable iff (rst) buffer_push[1] |-> buffer_used1 < OUT_DEPTH);

endmodule

module dbf_msa_seq_sva #(
    parameter int ROWS = 16,
    parameter int STEP_ROOTS = 8,
    parameter int STEP_WORDS = 256,
    parameter int SELECT_ROOTS = 4,
    parameter int SELECT_WORDS = 128,
    parameter int UPPER_ROWS = 8
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    weight_read,
    input logic                    m_step_valid,
    input logic                    load_a,
    input logic [        ROWS-1:0] read_a,
    input logic [  STEP_ROOTS-1:0] step_a,
    input logic [  STEP_WORDS-1:0] step_b,
    input logic [SELECT_ROOTS-1:0] select_a,
    input logic [SELECT_WORDS-1:0] select_b,
    input logic                    split_b,
    input logic [  UPPER_ROWS-1:0] split_c
);

  localparam int LATENCY = 3;

  int since_reset;

  always @(posedge clk) begin
    if (rst) since_reset <= 0;
    else if (since_reset < LATENCY) since_reset <= since_reset + 1;
  end

  // every taken step reaches the core exactly three cycles later, and no other
  assert property (@(posedge clk) disable iff (rst)
      since_reset >= LATENCY |-> m_step_valid == $past(
      weight_read, LATENCY
  ))
  else $error("dbf_msa_seq: step lost, repeated or mistimed");

  // every replica of a distributed register holds the same value
  assert property (@(posedge clk) disable iff (rst) step_a == {STEP_ROOTS{step_a[0]}});
  assert property (@(posedge clk) disable iff (rst) step_b == {STEP_WORDS{step_b[0]}});
  assert property (@(posedge clk) disable iff (rst) select_a == {SELECT_ROOTS{select_a[0]}});
  assert property (@(posedge clk) disable iff (rst)
      since_reset >= 1 |-> select_b == {SELECT_WORDS{$past(
      select_a[0]
  )}});
  assert property (@(posedge clk) disable iff (rst)
      since_reset >= 1 |-> split_c == {UPPER_ROWS{$past(
      split_b
  )}});

  // a row load write and a weight read never reach the file together
  assert property (@(posedge clk) disable iff (rst) !(load_a && |read_a));

endmodule

bind dbf_msa dbf_msa_sva #(
    .LANES(LANES),
    .ROW_W(ROW_W),
    .ROWS(ARRAY_ROWS),
    .COLS(ARRAY_COLS),
    .ID_W(ID_W),
    .OUT_DEPTH(OUT_DEPTH)
) u_msa_sva (
    .clk(clk),
    .rst(rst),
    .s_issue_valid(s_issue_valid),
    .s_issue_ready(s_issue_ready),
    .s_issue_instr(s_issue_instr),
    .m_done_valid(m_done_valid),
    .m_done_ready(m_done_ready),
    .m_done_slot(m_done_slot),
    .m_done_status(m_done_status),
    .m_rd_req_valid(m_rd_req_valid),
    .m_rd_req_ready(m_rd_req_ready),
    .m_rd_req_row(m_rd_req_row),
    .s_rd_rsp_valid(s_rd_rsp_valid),
    .m_wr_req_valid(m_wr_req_valid),
    .m_wr_req_ready(m_wr_req_ready),
    .m_wr_req_row(m_wr_req_row),
    .m_wr_req_mask(m_wr_req_mask),
    .m_wr_req_data(m_wr_req_data),
    .tag_oldest_valid(tag_oldest_valid),
    .row_in_ready(row_in_ready),
    .decode_valid(decode_valid_reg),
    .decode_id(decode_id_reg),
    .decode_rowload(decode_rowload),
    .load_done(load_done),
    .load_done_id(load_done_id),
    .weight_read(weight_read),
    .weight_read_id(weight_read_id),
    .step_valid(step_valid),
    .step_last(step_last),
    .step_data(step_data),
    .step_mod_q(step_mod_q),
    .out_valid(core_out_valid),
    .out_row(core_out_row),
    .out_data(core_out_data),
    .buffer_push(core_out_valid),
    .buffer_used0(16'(u_out.g_group[0].stored_reg) + 16'(u_out.g_group[0].head_loaded_reg)),
    .buffer_used1(16'(u_out.g_group[1].stored_reg) + 16'(u_out.g_group[1].head_loaded_reg))
);

bind dbf_msa_seq dbf_msa_seq_sva #(
    .ROWS(ARRAY_ROWS),
    .STEP_ROOTS(STEP_ROOTS),
    .STEP_WORDS(STEP_WORDS),
    .SELECT_ROOTS(SELECT_ROOTS),
    .SELECT_WORDS(SELECT_WORDS),
    .UPPER_ROWS(UPPER_ROWS)
) u_seq_sva (
    .clk(clk),
    .rst(rst),
    .weight_read(weight_read),
    .m_step_valid(m_step_valid),
    .load_a(load_a_reg),
    .read_a(read_a_reg),
    .step_a(step_a),
    .step_b(step_b),
    .select_a(select_a),
    .select_b(select_b),
    .split_b(split_b_reg),
    .split_c(split_c)
);

module dbf_msa_feed_sva #(
    parameter int DATA_W = 8192,
    parameter int SLICES = 4
) (
    input logic              clk,
    input logic              rst,
    input logic              s_rd_rsp_valid,
    input logic [DATA_W-1:0] s_rd_rsp_data,
    input logic              m_row_valid,
    input logic              m_row_ready,
    input logic [DATA_W-1:0] m_row_data,
    input logic [SLICES-1:0] data_rd_en,
    input logic [SLICES-1:0] data_wr_en
);

  logic [DATA_W-1:0] rows[$];
  logic [DATA_W-1:0] head_row;
  logic head_seen = 1'b0;
  logic reset_line = 1'b1;
  logic valid_line = 1'b0;
  logic ready_line = 1'b0;
  logic new_head;

  always @(posedge clk) begin
    reset_line <= rst;
    valid_line <= m_row_valid;
    ready_line <= m_row_ready;
  end

  assign new_head = m_row_valid && (!valid_line || ready_line);

  // row data follow their head tag by one cycle, for as long as the head waits
  always @(posedge clk) begin
    if (rst) begin
      rows.delete();
      head_seen <= 1'b0;
    end else begin
      if (head_seen)
        assert (m_row_data == head_row)
        else $error("dbf_msa_feed %m: row data differ from the row at the head the cycle before");
      head_seen <= m_row_valid;
      if (m_row_valid) begin
        assert (rows.size() != 0)
        else $error("dbf_msa_feed %m: head tag without row data");
        head_row <= rows[0];
      end
      if (m_row_valid && m_row_ready) void'(rows.pop_front());
      if (s_rd_rsp_valid) rows.push_back(s_rd_rsp_data);
    end
  end

  // each row is read once, in its first cycle at the head, and written as it arrives
  assert property (@(posedge clk) disable iff (rst)
      !reset_line |-> data_rd_en == {SLICES{new_head}})
  else $error("dbf_msa_feed %m: row data read outside the first cycle of a head");
  assert property (@(posedge clk) disable iff (rst)
      !reset_line |-> data_wr_en == {SLICES{s_rd_rsp_valid}})
  else $error("dbf_msa_feed %m: row data write differs from the response valid");

endmodule

bind dbf_msa_feed dbf_msa_feed_sva #(
    .DATA_W(DATA_W),
    .SLICES(SLICES)
) u_feed_sva (
    .clk(clk),
    .rst(rst),
    .s_rd_rsp_valid(s_rd_rsp_valid),
    .s_rd_rsp_data(s_rd_rsp_data),
    .m_row_valid(m_row_valid),
    .m_row_ready(m_row_ready),
    .m_row_data(m_row_data),
    .data_rd_en(data_rd_en),
    .data_wr_en(data_wr_en)
);
