`include "dbf_defs.vh"

module dbf_msa_array #(
    parameter ROWS = `DBF_ARRAY_ROWS_FULL,
    parameter COLS = `DBF_ARRAY_COLS_FULL,
    parameter TAG_W = 16,
    parameter GROUP_ROWS = ROWS / 2,
    parameter ROW_IDX_W = (GROUP_ROWS > 1) ? $clog2(GROUP_ROWS) : 1
) (
    input wire clk,
    input wire rst,

    // steps
    input wire                          s_step_valid,
    input wire                          s_step_first,
    input wire                          s_step_last,
    input wire                          s_step_split,
    input wire [  ROWS*`DBF_WORD_W-1:0] s_step_weight,
    input wire [2*COLS*`DBF_WORD_W-1:0] s_step_data,
    input wire [             TAG_W-1:0] s_step_tag,
    input wire [  ROWS*`DBF_WORD_W-1:0] s_step_mod_q,
    input wire [  ROWS*`DBF_WORD_W-1:0] s_step_mod_q_inv_neg,

    // reduced rows
    output wire [                   1:0] m_out_valid,
    output wire [       2*ROW_IDX_W-1:0] m_out_row,
    output wire [2*COLS*`DBF_WORD_W-1:0] m_out_data,
    output wire [           2*TAG_W-1:0] m_out_tag,

    output wire busy
);

  localparam WORD_W = `DBF_WORD_W;
  localparam HIGH_W = `DBF_ACC_W - WORD_W;
  localparam G = GROUP_ROWS;
  localparam ROW_DATA_W = COLS * WORD_W;

  // reducer stages that read the modulus chains
  localparam Q_INV_TAP0 = 0;
  localparam Q_TAP0 = 2;
  localparam Q_INV_TAP1 = 5;
  localparam Q_TAP1 = 7;
  localparam Q_TAP2 = 10;
  localparam Q_CHAIN = COLS + Q_TAP2;
  localparam Q_INV_CHAIN = COLS + Q_INV_TAP1;

  // cycles from a last step at the port to the first drain of group 0 in
  // column 0, and to its first output row
  localparam DRAIN_START = G + 3;
  localparam STREAM_START = DRAIN_START - 1;
  localparam REDUCER_LATENCY = 11;
  localparam OUT_LATENCY = DRAIN_START + REDUCER_LATENCY + COLS - 1;

  // timeline lengths
  localparam VALID_LINE_W = (COLS - 1 > ROWS) ? COLS - 1 : ROWS;
  localparam SPLIT_LINE_W = G + COLS;
  localparam FIRST_LINE_W = ROWS;
  localparam LAST_LINE_W = (ROWS > STREAM_START + 1) ? ROWS : STREAM_START + 1;

  localparam MAX_DELAY = G + COLS;
  localparam PTR_W = ($clog2(MAX_DELAY) > 7) ? $clog2(MAX_DELAY) : 7;

  // a tile stays in the modulus queue until its group-0 stream ends, and
  // in the tag queue until its group-0 row G-1 leaves
  localparam MOD_DEPTH = (2 * G + 1) / G + 1;
  localparam TAG_DEPTH = (OUT_LATENCY + G) / G + 1;
  localparam MOD_W = 2 * ROWS * WORD_W;

  localparam BUSY_CYCLES = OUT_LATENCY + 2 * G - 1;
  localparam BUSY_W = $clog2(BUSY_CYCLES + 1);

  localparam integer LAST_ROW_INDEX = G - 1;
  localparam [ROW_IDX_W-1:0] LAST_ROW = LAST_ROW_INDEX[ROW_IDX_W-1:0];

  genvar row;
  genvar col;
  genvar group;

  // step timeline
  reg  [VALID_LINE_W-1:1] valid_pipe_reg;
  reg  [SPLIT_LINE_W-1:1] split_pipe_reg;
  reg  [FIRST_LINE_W-1:1] first_pipe_reg;
  reg  [ LAST_LINE_W-1:1] last_pipe_reg;

  wire [VALID_LINE_W-1:0] valid_line = {valid_pipe_reg, s_step_valid};
  wire [SPLIT_LINE_W-1:0] split_line = {split_pipe_reg, s_step_valid && s_step_split};
  wire [FIRST_LINE_W-1:0] first_line = {first_pipe_reg, s_step_valid && s_step_first};
  wire [ LAST_LINE_W-1:0] last_line = {last_pipe_reg, s_step_valid && s_step_last};

  always @(posedge clk) begin
    if (rst) begin
      valid_pipe_reg <= {VALID_LINE_W - 1{1'b0}};
      split_pipe_reg <= {SPLIT_LINE_W - 1{1'b0}};
      first_pipe_reg <= {FIRST_LINE_W - 1{1'b0}};
      last_pipe_reg  <= {LAST_LINE_W - 1{1'b0}};
    end else begin
      valid_pipe_reg <= valid_line[VALID_LINE_W-2:0];
      split_pipe_reg <= split_line[SPLIT_LINE_W-2:0];
      first_pipe_reg <= first_line[FIRST_LINE_W-2:0];
      last_pipe_reg  <= last_line[LAST_LINE_W-2:0];
    end
  end

  // free-running time for the RAM delay lines
  reg [PTR_W-1:0] time_reg;

  always @(posedge clk) begin
    if (rst) begin
      time_reg <= {PTR_W{1'b0}};
    end else begin
      time_reg <= time_reg + 1'b1;
    end
  end

  // input skew
  wire [ROW_DATA_W-1:0] operand_top;
  wire [ROW_DATA_W-1:0] operand_split;

  dbf_msa_skew #(
      .COLS  (COLS),
      .BASE  (0),
      .DESKEW(0),
      .PTR_W (PTR_W)
  ) u_operand_skew (
      .clk(clk),
      .time_ptr(time_reg),
      .valid_line(valid_line[COLS-2:0]),
      .in_data(s_step_data[ROW_DATA_W-1:0]),
      .out_data(operand_top)
  );

  // split operands enter group 1 directly, so they wait G cycles more
  dbf_msa_skew #(
      .COLS  (COLS),
      .BASE  (G),
      .DESKEW(0),
      .PTR_W (PTR_W)
  ) u_split_skew (
      .clk(clk),
      .time_ptr(time_reg),
      .valid_line(split_line[G+COLS-2:0]),
      .in_data(s_step_data[2*ROW_DATA_W-1:ROW_DATA_W]),
      .out_data(operand_split)
  );

  // the rows of a group are placed bottom up, so that the drain chain
  // delivers group row 0 first
  wire [WORD_W-1:0] row_weight[0:ROWS-1];

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_weight
      localparam ARRAY_ROW = (row / G) * G + (G - 1 - row % G);
      localparam LINE_W = (row > 0) ? row : 1;

      wire [LINE_W-1:0] weight_line;

      if (row > 0) begin : g_line
        assign weight_line = valid_line[row-1:0];
      end else begin : g_no_line
        assign weight_line = 1'b0;
      end

      dbf_msa_delay #(
          .WIDTH(WORD_W),
          .DELAY(row),
          .PTR_W(PTR_W)
      ) u_delay (
          .clk(clk),
          .time_ptr(time_reg),
          .valid_line(weight_line),
          .in_data(s_step_weight[ARRAY_ROW*WORD_W+:WORD_W]),
          .out_data(row_weight[row])
      );
    end
  endgenerate

  // processing elements
  wire step_valid_h[0:ROWS-1][0:COLS];
  wire step_first_h[0:ROWS-1][0:COLS];
  wire step_last_h[0:ROWS-1][0:COLS];
  wire [WORD_W-1:0] weight_h[0:ROWS-1][0:COLS];
  wire [WORD_W-1:0] operand_v[1:ROWS][0:COLS-1];
  wire drain_v[0:ROWS-1][0:COLS-1];
  wire tile_done[0:ROWS-1][0:COLS-1];
  wire [WORD_W-1:0] sum_low_v[0:ROWS-1][0:COLS-1];
  wire [HIGH_W-1:0] sum_high_v[0:ROWS-1][0:COLS-1];

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam GROUP_TOP = (row % G == 0);
      localparam GROUP_BOTTOM = (row / G) * G + G - 1;

      assign step_valid_h[row][0] = valid_line[row];
      assign step_first_h[row][0] = first_line[row];
      assign step_last_h[row][0] = last_line[row];
      assign weight_h[row][0] = row_weight[row];

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        wire [WORD_W-1:0] operand_in;
        wire drain_start;
        wire drain_in;
        wire [WORD_W-1:0] sum_low_in;
        wire [HIGH_W-1:0] sum_high_in;

        if (row == 0) begin : g_top
          assign operand_in = operand_top[col*WORD_W+:WORD_W];
        end else if (row == G) begin : g_split
          assign operand_in = split_line[G+col] ? operand_split[col*WORD_W+:WORD_W] :
              operand_v[row][col];
        end else begin : g_pass
          assign operand_in = operand_v[row][col];
        end

        if (GROUP_TOP) begin : g_chain_top
          assign drain_start = 1'b0;
          assign drain_in = 1'b0;
          assign sum_low_in = {WORD_W{1'b0}};
          assign sum_high_in = {HIGH_W{1'b0}};
        end else begin : g_chain
          assign drain_start = tile_done[GROUP_BOTTOM][col];
          assign drain_in = drain_v[row-1][col];
          assign sum_low_in = sum_low_v[row-1][col];
          assign sum_high_in = sum_high_v[row-1][col];
        end

        dbf_msa_pe u_pe (
            .clk(clk),
            .rst(rst),
            .step_valid_in(step_valid_h[row][col]),
            .step_first_in(step_first_h[row][col]),
            .step_last_in(step_last_h[row][col]),
            .weight_in(weight_h[row][col]),
            .step_valid_out(step_valid_h[row][col+1]),
            .step_first_out(step_first_h[row][col+1]),
            .step_last_out(step_last_h[row][col+1]),
            .weight_out(weight_h[row][col+1]),
            .operand_in(operand_in),
            .operand_out(operand_v[row+1][col]),
            .drain_start(drain_start),
            .drain_in(drain_in),
            .drain_out(drain_v[row][col]),
            .tile_done(tile_done[row][col]),
            .sum_low_in(sum_low_in),
            .sum_high_in(sum_high_in),
            .sum_low_out(sum_low_v[row][col]),
            .sum_high_out(sum_high_v[row][col])
        );
      end
    end
  endgenerate

  // modulus queue, one entry per tile
  /* verilator lint_off UNUSEDSIGNAL */
  // queue flags are read only by the bound checker
  wire moduli_ready;
  wire moduli_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MOD_W-1:0] moduli_head;
  wire moduli_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  dbf_fifo #(
      .WIDTH(MOD_W),
      .DEPTH(MOD_DEPTH)
  ) u_moduli (
      .clk(clk),
      .rst(rst),
      .s_valid(last_line[0]),
      .s_ready(moduli_ready),
      .s_data({s_step_mod_q_inv_neg, s_step_mod_q}),
      .m_valid(moduli_valid),
      .m_ready(moduli_pop),
      .m_data(moduli_head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // modulus streams, one row per cycle into column 0 of each group
  reg stream0_busy_reg;
  reg [ROW_IDX_W-1:0] stream0_row_reg;
  reg stream1_busy_reg;
  reg [ROW_IDX_W-1:0] stream1_row_reg;
  reg [G*2*WORD_W-1:0] held_reg;

  wire stream0_load = last_line[STREAM_START] || stream0_busy_reg;
  wire [ROW_IDX_W-1:0] stream0_row = stream0_busy_reg ? stream0_row_reg : {ROW_IDX_W{1'b0}};
  assign moduli_pop = stream0_load && (stream0_row == LAST_ROW);

  always @(posedge clk) begin
    if (rst) begin
      stream0_busy_reg <= 1'b0;
      stream0_row_reg  <= {ROW_IDX_W{1'b0}};
      stream1_busy_reg <= 1'b0;
      stream1_row_reg  <= {ROW_IDX_W{1'b0}};
    end else begin
      if (stream0_load) begin
        stream0_busy_reg <= !moduli_pop;
        stream0_row_reg  <= stream0_row + 1'b1;
      end
      if (moduli_pop) begin
        stream1_busy_reg <= 1'b1;
        stream1_row_reg  <= {ROW_IDX_W{1'b0}};
      end else if (stream1_busy_reg) begin
        stream1_busy_reg <= (stream1_row_reg != LAST_ROW);
        stream1_row_reg  <= stream1_row_reg + 1'b1;
      end
    end
  end

  // group 0 rows of the head entry, group 1 rows held as q and q' pairs
  wire [WORD_W-1:0] head_q[0:G-1];
  wire [WORD_W-1:0] head_q_inv[0:G-1];

  generate
    for (row = 0; row < G; row = row + 1) begin : g_head
      assign head_q[row] = moduli_head[row*WORD_W+:WORD_W];
      assign head_q_inv[row] = moduli_head[(ROWS+row)*WORD_W+:WORD_W];

      always @(posedge clk) begin
        if (moduli_pop) begin
          held_reg[2*row*WORD_W+:2*WORD_W] <= {
            moduli_head[(ROWS+G+row)*WORD_W+:WORD_W], moduli_head[(G+row)*WORD_W+:WORD_W]
          };
        end
      end
    end
  endgenerate

  wire [WORD_W-1:0] stream_q[0:1];
  wire [WORD_W-1:0] stream_q_inv[0:1];
  wire stream_load[0:1];

  assign stream_q[0] = head_q[stream0_row];
  assign stream_q_inv[0] = head_q_inv[stream0_row];
  assign stream_q[1] = held_reg[2*stream1_row_reg*WORD_W+:WORD_W];
  assign stream_q_inv[1] = held_reg[(2*stream1_row_reg+1)*WORD_W+:WORD_W];
  assign stream_load[0] = stream0_load;
  assign stream_load[1] = stream1_busy_reg;

  // per group: modulus chains, reducers, output deskew
  wire [TAG_W-1:0] tag_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // read only by the bound checker
  wire tag_valid;
  wire tag_ready;
  wire [1:0] residue_valid_first;
  wire [2*COLS-1:0] sum_valid_all;
  wire [2*COLS-1:0] stream_valid_all;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ROW_IDX_W-1:0] out_row_reg[0:1];

  generate
    for (group = 0; group < 2; group = group + 1) begin : g_group
      localparam BOTTOM = group * G + G - 1;

      reg [Q_CHAIN-2:0] q_valid_reg;
      reg [WORD_W-1:0] q_chain_reg[0:Q_CHAIN-1];
      reg [WORD_W-1:0] q_inv_chain_reg[0:Q_INV_CHAIN-1];

      always @(posedge clk) begin
        if (rst) begin
          q_valid_reg <= {Q_CHAIN - 1{1'b0}};
        end else begin
          q_valid_reg <= {q_valid_reg[Q_CHAIN-3:0], stream_load[group]};
        end
      end

      always @(posedge clk) begin
        if (stream_load[group]) begin
          q_chain_reg[0] <= stream_q[group];
          q_inv_chain_reg[0] <= stream_q_inv[group];
        end
      end

      for (col = 1; col < Q_CHAIN; col = col + 1) begin : g_q_chain
        always @(posedge clk) begin
          if (q_valid_reg[col-1]) begin
            q_chain_reg[col] <= q_chain_reg[col-1];
          end
        end
      end

      for (col = 1; col < Q_INV_CHAIN; col = col + 1) begin : g_q_inv_chain
        always @(posedge clk) begin
          if (q_valid_reg[col-1]) begin
            q_inv_chain_reg[col] <= q_inv_chain_reg[col-1];
          end
        end
      end

      wire [ROW_DATA_W-1:0] residues;
      /* verilator lint_off UNUSEDSIGNAL */
      // column 0 times the deskew, the checker compares the others with it
      wire [COLS-1:0] residue_valid;
      /* verilator lint_on UNUSEDSIGNAL */

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        reg feed_reg;

        always @(posedge clk) begin
          if (rst) begin
            feed_reg <= 1'b0;
          end else begin
            feed_reg <= drain_v[BOTTOM][col];
          end
        end

        assign sum_valid_all[group*COLS+col] = tile_done[BOTTOM][col] || feed_reg;
        assign stream_valid_all[group*COLS+col] = q_valid_reg[col];

        dbf_msa_reducer u_reducer (
            .clk(clk),
            .rst(rst),
            .sum_valid(sum_valid_all[group*COLS+col]),
            .sum_low(sum_low_v[BOTTOM][col]),
            .sum_high(sum_high_v[BOTTOM][col]),
            .q_inv_neg_stage0(q_inv_chain_reg[col+Q_INV_TAP0]),
            .q_stage2(q_chain_reg[col+Q_TAP0]),
            .q_inv_neg_stage5(q_inv_chain_reg[col+Q_INV_TAP1]),
            .q_stage7(q_chain_reg[col+Q_TAP1]),
            .q_stage10(q_chain_reg[col+Q_TAP2]),
            .residue_valid(residue_valid[col]),
            .residue(residues[col*WORD_W+:WORD_W])
        );
      end

      // output deskew, timed from column 0
      reg  [COLS-1:1] out_pipe_reg;
      wire [COLS-1:0] out_line = {out_pipe_reg, residue_valid[0]};

      always @(posedge clk) begin
        if (rst) begin
          out_pipe_reg <= {COLS - 1{1'b0}};
        end else begin
          out_pipe_reg <= out_line[COLS-2:0];
        end
      end

      dbf_msa_skew #(
          .COLS  (COLS),
          .BASE  (0),
          .DESKEW(1),
          .PTR_W (PTR_W)
      ) u_deskew (
          .clk(clk),
          .time_ptr(time_reg),
          .valid_line(out_line[COLS-2:0]),
          .in_data(residues),
          .out_data(m_out_data[group*ROW_DATA_W+:ROW_DATA_W])
      );

      assign m_out_valid[group] = out_line[COLS-1];
      assign residue_valid_first[group] = residue_valid[0];

      always @(posedge clk) begin
        if (rst) begin
          out_row_reg[group] <= {ROW_IDX_W{1'b0}};
        end else if (m_out_valid[group]) begin
          out_row_reg[group] <= (out_row_reg[group] == LAST_ROW) ?
              {ROW_IDX_W{1'b0}} : out_row_reg[group] + 1'b1;
        end
      end

      assign m_out_row[group*ROW_IDX_W+:ROW_IDX_W] = out_row_reg[group];
    end
  endgenerate

  // tags: group 1 repeats group 0 exactly G cycles later
  wire tag_pop = m_out_valid[0] && (out_row_reg[0] == LAST_ROW);

  /* verilator lint_off PINCONNECTEMPTY */
  dbf_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk(clk),
      .rst(rst),
      .s_valid(last_line[0]),
      .s_ready(tag_ready),
      .s_data(s_step_tag),
      .m_valid(tag_valid),
      .m_ready(tag_pop),
      .m_data(tag_head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg [TAG_W-1:0] tag_delay_reg[0:G-1];

  always @(posedge clk) begin
    tag_delay_reg[0] <= tag_head;
  end

  generate
    for (row = 1; row < G; row = row + 1) begin : g_tag_delay
      always @(posedge clk) begin
        tag_delay_reg[row] <= tag_delay_reg[row-1];
      end
    end
  endgenerate

  assign m_out_tag = {tag_delay_reg[G-1], tag_head};

  // busy while a tile is open or its rows are still on the way
  reg tile_open_reg;
  reg [BUSY_W-1:0] busy_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      tile_open_reg  <= 1'b0;
      busy_count_reg <= {BUSY_W{1'b0}};
    end else begin
      if (s_step_valid) begin
        tile_open_reg  <= !s_step_last;
        busy_count_reg <= BUSY_CYCLES[BUSY_W-1:0];
      end else if (busy_count_reg != {BUSY_W{1'b0}}) begin
        busy_count_reg <= busy_count_reg - 1'b1;
      end
    end
  end

  assign busy = tile_open_reg || (busy_count_reg != {BUSY_W{1'b0}});

endmodule
