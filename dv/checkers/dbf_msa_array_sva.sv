module dbf_msa_pe_sva (
    input logic        clk,
    input logic        rst,
    input logic        step_valid_in,
    input logic        valid0_reg,
    input logic        valid2_reg,
    input logic        first2_reg,
    input logic [31:0] weight_reg,
    input logic [31:0] operand_reg,
    input logic [31:0] pp_low_low_reg,
    input logic [31:0] pp_high_high_reg,
    input logic [39:0] sum_high_reg,
    input logic [31:0] product_high_reg,
    input logic [ 1:0] carry_reg
);

  // the high part of each accumulating add, with one bit to spare
  logic signed [41:0] exact_high;
  assign exact_high = (first2_reg ? 42'sd0 : 42'(signed'(sum_high_reg)))
      + 42'(signed'(product_high_reg)) + 42'(carry_reg);

  // no accumulator leaves the signed 72-bit range
  assert property (@(posedge clk) disable iff (rst)
      valid2_reg |-> exact_high >= -(42'sd1 <<< 39) && exact_high < (42'sd1 <<< 39))
  else $error("dbf_msa_pe %m: accumulator overflow");

  // operand isolation
  assert property (@(posedge clk) disable iff (rst) !step_valid_in |=> $stable(
      weight_reg
  ) && $stable(
      operand_reg
  ));
  assert property (@(posedge clk) disable iff (rst) !valid0_reg |=> $stable(
      pp_low_low_reg
  ) && $stable(
      pp_high_high_reg
  ));

endmodule

module dbf_msa_reducer_sva (
    input logic        clk,
    input logic        rst,
    input logic [10:0] valid_reg,
    input logic [33:0] t2_reg,
    input logic [31:0] q_stage10,
    input logic        residue_valid,
    input logic [31:0] residue
);

  // t2 lies in (-q, 2q) and the mapped residue in [0, q)
  assert property (@(posedge clk) disable iff (rst)
      valid_reg[9] |-> signed'(t2_reg) > -signed'(34'(q_stage10))
      && signed'(t2_reg) < signed'(34'(q_stage10) << 1))
  else $error("dbf_msa_reducer %m: t2 out of range");
  assert property (@(posedge clk) disable iff (rst) residue_valid |-> residue < $past(q_stage10))
  else $error("dbf_msa_reducer %m: residue not below q");

endmodule

module dbf_msa_delay_sva #(
    parameter int DELAY = 1,
    parameter int WORDS = 1
) (
    input logic             clk,
    input logic             rst,
    input logic             early_valid,
    input logic [WORDS-1:0] write_valid,
    input logic [WORDS-1:0] final_valid
);

  int since_reset;

  always @(posedge clk) begin
    if (rst) since_reset <= 0;
    else if (since_reset <= DELAY) since_reset <= since_reset + 1;
  end

  // every word's write copy follows the early valid by one cycle, and the
  // valid at the last stage or the RAM read by the length of the line
  if (DELAY > 0) begin : g_line
    assert property (@(posedge clk) disable iff (rst)
        since_reset >= 1 |-> write_valid == {WORDS{$past(
        early_valid
    )}})
    else $error("dbf_msa_delay %m: write valid copy differs from its source");
    assert property (@(posedge clk) disable iff (rst)
        since_reset >= DELAY |-> final_valid == {WORDS{$past(
        early_valid, DELAY
    )}})
    else $error("dbf_msa_delay %m: read valid not %0d cycles after the write", DELAY - 1);
  end

endmodule

module dbf_msa_skew_sva #(
    parameter int DESKEW = 0,
    parameter int LINE_W = 15,
    parameter int PTR_W = 8,
    parameter int ROOTS = 1,
    parameter int READ_COPIES = 1,
    parameter int TIME_COPIES = 1,
    parameter int COLS = 16
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         early_valid,
    input logic [           LINE_W-1:0] valid_line,
    input logic [            ROOTS-1:0] root,
    input logic [      READ_COPIES-1:0] read_copy,
    input logic [TIME_COPIES*PTR_W-1:0] time_copy
);

  bit [PTR_W-1:0] cycles;
  bit out_of_reset;

  always @(posedge clk) begin
    if (rst) begin
      cycles <= '0;
      out_of_reset <= 1'b0;
    end else begin
      cycles <= cycles + 1'b1;
      out_of_reset <= 1'b1;
    end
  end

  // every time copy counts the cycles since reset
  for (genvar copy = 0; copy < TIME_COPIES; copy++) begin : g_time
    assert property (@(posedge clk) disable iff (rst) time_copy[copy*PTR_W+:PTR_W] == cycles)
    else $error("dbf_msa_skew %m: time copy %0d differs from the others", copy);
  end

  // valid copies equal their source one cycle earlier
  if (DESKEW != 0) begin : g_deskew
    assert property (@(posedge clk) disable iff (rst)
        out_of_reset |-> read_copy == {READ_COPIES{$past(
        valid_line[COLS-3]
    )}})
    else $error("dbf_msa_skew %m: read copy differs from its source");
  end else begin : g_skew
    assert property (@(posedge clk) disable iff (rst) out_of_reset |-> root == {ROOTS{$past(
        early_valid
    )}})
    else $error("dbf_msa_skew %m: root copy differs from its source");
  end

endmodule

module dbf_msa_array_sva #(
    parameter int ROWS = 4,
    parameter int COLS = 16,
    parameter int TAG_W = 16,
    parameter int ROW_IDX_W = 1,
    parameter int LEAD = 2,
    parameter int VALID_LINE_W = 16,
    parameter int SPLIT_LINE_W = 17,
    parameter int FIRST_LINE_W = 4,
    parameter int LAST_LINE_W = 7,
    parameter int CAPTURE_ROOTS = 1,
    parameter int Q_INV_CHAIN = 21,
    parameter int TAG_DEPTH = 16
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     s_step_valid,
    input logic                     s_step_first,
    input logic                     s_step_last,
    input logic                     s_step_split,
    input logic [      ROWS*32-1:0] s_step_mod_q,
    input logic [              1:0] m_out_valid,
    input logic [  2*ROW_IDX_W-1:0] m_out_row,
    input logic [    2*COLS*32-1:0] m_out_data,
    input logic [      2*TAG_W-1:0] m_out_tag,
    input logic                     busy,
    input logic                     valid_root,
    input logic                     first_root,
    input logic                     last_root,
    input logic                     split_root,
    input logic [CAPTURE_ROOTS-1:0] capture_root,
    input logic [ VALID_LINE_W-1:0] valid_line,
    input logic [ SPLIT_LINE_W-1:0] split_line,
    input logic [ FIRST_LINE_W-1:0] first_line,
    input logic [  LAST_LINE_W-1:0] last_line,
    input logic [         COLS-1:0] split_select,
    input logic [       2*ROWS-1:0] capture_load,
    input logic [       2*ROWS-1:0] hold_load,
    input logic [         ROWS-1:0] wait_load,
    input logic [       2*ROWS-1:0] stream_load_all,
    input logic [2*Q_INV_CHAIN-1:0] q_line_all,
    input logic [2*Q_INV_CHAIN-1:0] q_inv_line_all,
    input logic                     tag_pointer_root,
    input logic                     tag_load_root,
    input logic [    TAG_DEPTH-1:0] tag_load,
    input logic                     tag_pop,
    input logic [    TAG_DEPTH-1:0] tag_write,
    input logic [    TAG_DEPTH-1:0] tag_read,
    input logic [              1:0] residue_valid_first,
    input logic [       2*COLS-1:0] sum_valid_all,
    input logic [       2*COLS-1:0] stream_valid_all
);

  localparam int G = ROWS / 2;

  // sender rules: last steps at least G cycles apart, split fixed within a
  // tile, first only outside a tile and other steps only inside one
  int since_last;
  bit tile_open;
  bit tile_split;
  int since_reset;

  always @(posedge clk) begin
    if (rst) begin
      since_last  <= G;
      tile_open   <= 1'b0;
      since_reset <= 0;
    end else begin
      if (since_reset < 1000) since_reset <= since_reset + 1;
      if (s_step_valid && s_step_last) since_last <= 1;
      else if (since_last < G) since_last <= since_last + 1;
      if (s_step_valid) begin
        tile_open <= !s_step_last;
        if (s_step_first) tile_split <= s_step_split;
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst) s_step_valid && s_step_last |-> since_last >= G)
  else $error("dbf_msa_array: last steps closer than %0d cycles", G);
  assert property (@(posedge clk) disable iff (rst) s_step_valid |-> s_step_first == !tile_open)
  else $error("dbf_msa_array: first step inside a tile or step outside one");
  assert property (@(posedge clk) disable iff (rst)
      s_step_valid && !s_step_first |-> s_step_split == tile_split)
  else $error("dbf_msa_array: split changed within a tile");

  // control roots and the start of each timeline follow the step controls
  assert property (@(posedge clk) disable iff (rst) since_reset >= 1 |-> valid_root == $past(
      s_step_valid
  ) && first_root == $past(
      s_step_valid && s_step_first
  ) && last_root == $past(
      s_step_valid && s_step_last
  ) && split_root == $past(
      s_step_valid && s_step_split
  ) && capture_root == {CAPTURE_ROOTS{last_root}})
  else $error("dbf_msa_array: control root differs from its source");
  assert property (@(posedge clk) disable iff (rst) since_reset >= LEAD |-> valid_line[0] == $past(
      s_step_valid, LEAD
  ) && split_line[0] == $past(
      s_step_valid && s_step_split, LEAD
  ) && first_line[0] == $past(
      s_step_valid && s_step_first, LEAD
  ) && last_line[0] == $past(
      s_step_valid && s_step_last, LEAD
  ))
  else $error("dbf_msa_array: timeline not %0d cycles behind the step controls", LEAD);

  // every enable copy equals the timeline position it stands for
  assert property (@(posedge clk) disable iff (rst)
      split_select[COLS-2:0] == split_line[SPLIT_LINE_W-1:G])
  else $error("dbf_msa_array: split select copy differs from the split line");
  assert property (@(posedge clk) disable iff (rst)
      since_reset >= 1 |-> split_select[COLS-1] == $past(
      split_line[SPLIT_LINE_W-1]
  ))
  else $error("dbf_msa_array: split select copy differs from the split line");
  assert property (@(posedge clk) disable iff (rst)
      capture_load == {2 * ROWS{last_line[0]}} && hold_load == {2 * ROWS{last_line[1]}}
      && wait_load == {ROWS{last_line[G+1]}}
      && stream_load_all == {{ROWS{last_line[2*G+1]}}, {ROWS{last_line[G+1]}}})
  else $error("dbf_msa_array: modulus load copy differs from the last-step line");
  assert property (@(posedge clk) disable iff (rst) q_line_all == q_inv_line_all)
  else $error("dbf_msa_array: q and q' chain valid lines differ");

  // moduli per tile and group, for the output range check; the moduli
  // arrive LEAD cycles after the controls of the last step
  typedef bit [31:0] moduli_t[G];
  moduli_t moduli_queue[2][$];
  bit [1:0] rows_below;

  always @(posedge clk) begin
    if (rst) begin
      moduli_queue[0].delete();
      moduli_queue[1].delete();
    end else begin
      if (last_line[0]) begin
        for (int g = 0; g < 2; g++) begin
          moduli_t moduli;
          for (int i = 0; i < G; i++) moduli[i] = s_step_mod_q[32*(g*G+i)+:32];
          moduli_queue[g].push_back(moduli);
        end
      end
      for (int g = 0; g < 2; g++) begin
        if (m_out_valid[g] && moduli_queue[g].size() > 0
            && int'(m_out_row[g*ROW_IDX_W+:ROW_IDX_W]) == G - 1) begin
          void'(moduli_queue[g].pop_front());
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      rows_below[g] = 1'b1;
      if (moduli_queue[g].size() == 0) begin
        rows_below[g] = 1'b0;
      end else begin
        for (int c = 0; c < COLS; c++) begin
          if (m_out_data[32*(g*COLS+c)+:32]
              >= moduli_queue[g][0][m_out_row[g*ROW_IDX_W+:ROW_IDX_W]]) begin
            rows_below[g] = 1'b0;
          end
        end
      end
    end
  end

  // every output residue below its modulus
  for (genvar g = 0; g < 2; g++) begin : g_group
    int next_row;

    always @(posedge clk) begin
      if (rst) next_row <= 0;
      else if (m_out_valid[g]) next_row <= (next_row == G - 1) ? 0 : next_row + 1;
    end

    assert property (@(posedge clk) disable iff (rst) m_out_valid[g] |-> rows_below[g])
    else $error("dbf_msa_array: group %0d row not below its moduli or not expected", g);

    // rows of a group leave in order, one per cycle
    assert property (@(posedge clk) disable iff (rst)
        m_out_valid[g] |-> int'(m_out_row[g*ROW_IDX_W+:ROW_IDX_W]) == next_row)
    else $error("dbf_msa_array: group %0d row out of order", g);
    assert property (@(posedge clk) disable iff (rst)
        m_out_valid[g] && int'(m_out_row[g*ROW_IDX_W+:ROW_IDX_W]) != G - 1 |=> m_out_valid[g])
    else $error("dbf_msa_array: group %0d rows not consecutive", g);

    // each reducer takes a sum exactly when its modulus chain holds a row
    assert property (@(posedge clk) disable iff (rst)
        sum_valid_all[g*COLS+:COLS] == stream_valid_all[g*COLS+:COLS])
    else $error("dbf_msa_array: group %0d sums and moduli out of step", g);
    assert property (@(posedge clk) disable iff (rst)
        since_reset > 11 |-> residue_valid_first[g] == $past(
        sum_valid_all[g*COLS], 11
    ))
    else $error("dbf_msa_array: group %0d reducer latency is not 11", g);
  end

  // group 1 follows group 0 by exactly G cycles, with the same tag
  assert property (@(posedge clk) disable iff (rst) since_reset > G |-> m_out_valid[1] == $past(
      m_out_valid[0], G
  ))
  else $error("dbf_msa_array: group 1 not G cycles behind group 0");
  assert property (@(posedge clk) disable iff (rst)
      m_out_valid[1] && since_reset > G |-> m_out_tag[TAG_W+:TAG_W] == $past(
      m_out_tag[TAG_W-1:0], G
  ));

  // the tag queue never overflows or underflows, and its pointers stay one-hot
  int tags_held;

  always @(posedge clk) begin
    if (rst) tags_held <= 0;
    else tags_held <= tags_held + int'(last_line[0]) - int'(tag_pop);
  end

  assert property (@(posedge clk) disable iff (rst) last_line[0] && !tag_pop |-> tags_held < TAG_DEPTH)
  else $error("dbf_msa_array: tag queue overflow");
  assert property (@(posedge clk) disable iff (rst) tag_pop |-> tags_held > 0)
  else $error("dbf_msa_array: tag queue underflow");
  assert property (@(posedge clk) disable iff (rst) $onehot(tag_write) && $onehot(tag_read));
  assert property (@(posedge clk) disable iff (rst)
      tag_pointer_root == last_root && tag_load_root == last_root
      && (last_line[0] ? tag_load == $past(
      tag_write
  ) : tag_load == '0))
  else $error("dbf_msa_array: tag queue copy differs from the last-step line");

  assert property (@(posedge clk) disable iff (rst) m_out_valid != 2'b00 |-> busy);

endmodule

bind dbf_msa_pe dbf_msa_pe_sva u_pe_sva (
    .clk(clk),
    .rst(rst),
    .step_valid_in(step_valid_in),
    .valid0_reg(valid0_reg),
    .valid2_reg(valid2_reg),
    .first2_reg(first2_reg),
    .weight_reg(weight_reg),
    .operand_reg(operand_reg),
    .pp_low_low_reg(pp_low_low_reg),
    .pp_high_high_reg(pp_high_high_reg),
    .sum_high_reg(sum_high_reg),
    .product_high_reg(product_high_reg),
    .carry_reg(carry_reg)
);

bind dbf_msa_reducer dbf_msa_reducer_sva u_reducer_sva (
    .clk(clk),
    .rst(rst),
    .valid_reg(valid_reg),
    .t2_reg(t2_reg),
    .q_stage10(q_stage10),
    .residue_valid(residue_valid),
    .residue(residue)
);

bind dbf_msa_delay dbf_msa_delay_sva #(
    .DELAY(DELAY),
    .WORDS(WORDS)
) u_delay_sva (
    .clk(clk),
    .rst(rst),
    .early_valid(early_valid),
    .write_valid(write_valid),
    .final_valid(final_valid)
);

bind dbf_msa_skew dbf_msa_skew_sva #(
    .DESKEW(DESKEW),
    .LINE_W(LINE_W),
    .PTR_W(PTR_W),
    .ROOTS(ROOTS),
    .READ_COPIES(READ_COPIES),
    .TIME_COPIES(TIME_COPIES),
    .COLS(COLS)
) u_skew_sva (
    .clk(clk),
    .rst(rst),
    .early_valid(early_valid),
    .valid_line(valid_line),
    .root(root),
    .read_copy(read_copy),
    .time_copy(time_copy)
);

bind dbf_msa_array dbf_msa_array_sva #(
    .ROWS(ROWS),
    .COLS(COLS),
    .TAG_W(TAG_W),
    .ROW_IDX_W(ROW_IDX_W),
    .LEAD(LEAD),
    .VALID_LINE_W(VALID_LINE_W),
    .SPLIT_LINE_W(SPLIT_LINE_W),
    .FIRST_LINE_W(FIRST_LINE_W),
    .LAST_LINE_W(LAST_LINE_W),
    .CAPTURE_ROOTS(CAPTURE_ROOTS),
    .Q_INV_CHAIN(Q_INV_CHAIN),
    .TAG_DEPTH(TAG_DEPTH)
) u_array_sva (
    .clk(clk),
    .rst(rst),
    .s_step_valid(s_step_valid),
    .s_step_first(s_step_first),
    .s_step_last(s_step_last),
    .s_step_split(s_step_split),
    .s_step_mod_q(s_step_mod_q),
    .m_out_valid(m_out_valid),
    .m_out_row(m_out_row),
    .m_out_data(m_out_data),
    .m_out_tag(m_out_tag),
    .busy(busy),
    .valid_root(valid_root_reg),
    .first_root(first_root_reg),
    .last_root(last_root_reg),
    .split_root(split_root_reg),
    .capture_root(capture_root),
    .valid_line(valid_line_reg),
    .split_line(split_line_reg),
    .first_line(first_line_reg),
    .last_line(last_line_reg),
    .split_select(split_select_reg),
    .capture_load(capture_load),
    .hold_load(hold_load),
    .wait_load(wait_load),
    .stream_load_all(stream_load_all),
    .q_line_all(q_line_all),
    .q_inv_line_all(q_inv_line_all),
    .tag_pointer_root(tag_pointer_root_reg),
    .tag_load_root(tag_load_root_reg),
    .tag_load(tag_load_reg),
    .tag_pop(tag_pop),
    .tag_write(tag_write_reg),
    .tag_read(tag_read_reg),
    .residue_valid_first(residue_valid_first),
    .sum_valid_all(sum_valid_all),
    .stream_valid_all(stream_valid_all)
);
