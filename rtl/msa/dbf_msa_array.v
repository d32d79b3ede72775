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

    // step controls, then the step data two cycles later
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

  // the step controls arrive this many cycles ahead of the step data
  localparam LEAD = 2;

  // cycles from a last step to the first drain of group 0 in column 0, to
  // its first modulus row, and to its first output row
  localparam DRAIN_START = G + 3;
  localparam STREAM_START = DRAIN_START - 1;
  localparam REDUCER_LATENCY = 11;
  localparam OUT_LATENCY = DRAIN_START + REDUCER_LATENCY + COLS - 1;

  // timeline lengths, counted from the step data
  localparam VALID_LINE_W = (COLS - 1 > ROWS) ? COLS - 1 : ROWS;
  localparam SPLIT_LINE_W = G + COLS - 1;
  localparam FIRST_LINE_W = ROWS;
  localparam LAST_LINE_W = STREAM_START + 2 * G - 1;

  // time counter width
  localparam MAX_DELAY = G + COLS;
  localparam PTR_W = ($clog2(MAX_DELAY) > 7) ? $clog2(MAX_DELAY) : 7;

  // modulus words of a tile, and the copies of each enable of them
  localparam MOD_W = 2 * ROWS * WORD_W;
  localparam MOD_WORDS = 2 * ROWS;
  localparam FANOUT = 32;
  localparam CAPTURE_ROOTS = (MOD_WORDS + FANOUT - 1) / FANOUT;

  // a tile stays in the tag queue until its group-0 row G-1 leaves
  localparam TAG_DEPTH = (OUT_LATENCY + G) / G + 1;

  localparam BUSY_CYCLES = LEAD + OUT_LATENCY + 2 * G - 1;
  localparam BUSY_W = $clog2(BUSY_CYCLES + 1);

  localparam integer LAST_ROW_INDEX = G - 1;
  localparam [ROW_IDX_W-1:0] LAST_ROW = LAST_ROW_INDEX[ROW_IDX_W-1:0];

  genvar row;
  genvar col;
  genvar group;
  genvar copy;

  // control roots, one cycle ahead of the step data
  reg valid_root_reg;
  reg first_root_reg;
  reg last_root_reg;
  reg split_root_reg;
  wire [CAPTURE_ROOTS-1:0] capture_root;
  wire split_early = s_step_valid && s_step_split;

  always @(posedge clk) begin
    if (rst) begin
      valid_root_reg <= 1'b0;
      first_root_reg <= 1'b0;
      last_root_reg  <= 1'b0;
      split_root_reg <= 1'b0;
    end else begin
      valid_root_reg <= s_step_valid;
      first_root_reg <= s_step_valid && s_step_first;
      last_root_reg  <= s_step_valid && s_step_last;
      split_root_reg <= split_early;
    end
  end

  generate
    for (copy = 0; copy < CAPTURE_ROOTS; copy = copy + 1) begin : g_capture_root
      reg root_reg;

      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          root_reg <= 1'b0;
        end else begin
          root_reg <= s_step_valid && s_step_last;
        end
      end

      assign capture_root[copy] = root_reg;
    end
  endgenerate

  // step timeline, in the cycles of the step data
  reg [VALID_LINE_W-1:0] valid_line_reg;
  reg [SPLIT_LINE_W-1:0] split_line_reg;
  reg [FIRST_LINE_W-1:0] first_line_reg;
  reg [ LAST_LINE_W-1:0] last_line_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_line_reg <= {VALID_LINE_W{1'b0}};
      split_line_reg <= {SPLIT_LINE_W{1'b0}};
      first_line_reg <= {FIRST_LINE_W{1'b0}};
      last_line_reg  <= {LAST_LINE_W{1'b0}};
    end else begin
      valid_line_reg <= {valid_line_reg[VALID_LINE_W-2:0], valid_root_reg};
      split_line_reg <= {split_line_reg[SPLIT_LINE_W-2:0], split_root_reg};
      first_line_reg <= {first_line_reg[FIRST_LINE_W-2:0], first_root_reg};
      last_line_reg  <= {last_line_reg[LAST_LINE_W-2:0], last_root_reg};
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
      .rst(rst),
      .early_valid(s_step_valid),
      .valid_line(valid_line_reg[COLS-2:0]),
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
      .rst(rst),
      .early_valid(split_early),
      .valid_line(split_line_reg),
      .in_data(s_step_data[2*ROW_DATA_W-1:ROW_DATA_W]),
      .out_data(operand_split)
  );

  // time for the weight lines, which are RAMs only in arrays taller than
  // the shipped ones
  reg [PTR_W-1:0] weight_time_reg;

  always @(posedge clk) begin
    if (rst) begin
      weight_time_reg <= {PTR_W{1'b0}};
    end else begin
      weight_time_reg <= weight_time_reg + 1'b1;
    end
  end

  // the rows of a group are placed bottom up, so that the drain chain
  // delivers group row 0 first
  wire [WORD_W-1:0] row_weight[0:ROWS-1];

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_weight
      localparam ARRAY_ROW = (row / G) * G + (G - 1 - row % G);

      wire read_valid;

      if (row > 0) begin : g_read
        assign read_valid = valid_line_reg[row-1];
      end else begin : g_no_read
        assign read_valid = 1'b0;
      end

      dbf_msa_delay #(
          .WIDTH(WORD_W),
          .DELAY(row),
          .PTR_W(PTR_W)
      ) u_delay (
          .clk(clk),
          .rst(rst),
          .early_valid(valid_root_reg),
          .read_valid(read_valid),
          .time_ptr(weight_time_reg),
          .in_data(s_step_weight[ARRAY_ROW*WORD_W+:WORD_W]),
          .out_data(row_weight[row])
      );
    end
  endgenerate

  // group 1 takes split operands through its own copy of the split line
  reg [COLS-1:0] split_select_reg;

  always @(posedge clk) begin
    if (rst) begin
      split_select_reg <= {COLS{1'b0}};
    end else begin
      split_select_reg <= split_line_reg[G+COLS-2:G-1];
    end
  end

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

      assign step_valid_h[row][0] = valid_line_reg[row];
      assign step_first_h[row][0] = first_line_reg[row];
      assign step_last_h[row][0] = last_line_reg[row];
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
          assign operand_in = split_select_reg[col] ? operand_split[col*WORD_W+:WORD_W] :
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

  // moduli of a tile: taken with its last step, held one cycle later, and
  // then split into the stream of each group
  reg [MOD_W-1:0] capture_reg;
  reg [MOD_W-1:0] hold_reg;
  reg [G*2*WORD_W-1:0] wait_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // read only by the bound checker
  wire [MOD_WORDS-1:0] capture_load;
  wire [MOD_WORDS-1:0] hold_load;
  wire [2*G-1:0] wait_load;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MOD_W-1:0] step_moduli = {s_step_mod_q_inv_neg, s_step_mod_q};

  generate
    for (copy = 0; copy < MOD_WORDS; copy = copy + 1) begin : g_capture
      reg capture_load_reg;
      reg hold_load_reg;

      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          capture_load_reg <= 1'b0;
          hold_load_reg <= 1'b0;
        end else begin
          capture_load_reg <= capture_root[copy/FANOUT];
          hold_load_reg <= capture_load_reg;
        end
      end

      always @(posedge clk) begin
        if (capture_load_reg) begin
          capture_reg[copy*WORD_W+:WORD_W] <= step_moduli[copy*WORD_W+:WORD_W];
        end
        if (hold_load_reg) begin
          hold_reg[copy*WORD_W+:WORD_W] <= capture_reg[copy*WORD_W+:WORD_W];
        end
      end

      assign capture_load[copy] = capture_load_reg;
      assign hold_load[copy] = hold_load_reg;
    end

    // group 1 rows wait here while group 0 streams
    for (copy = 0; copy < 2 * G; copy = copy + 1) begin : g_wait
      localparam SOURCE = (copy < G) ? G + copy : ROWS + copy;

      reg wait_load_reg;

      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          wait_load_reg <= 1'b0;
        end else begin
          wait_load_reg <= last_line_reg[G];
        end
      end

      always @(posedge clk) begin
        if (wait_load_reg) begin
          wait_reg[copy*WORD_W+:WORD_W] <= hold_reg[SOURCE*WORD_W+:WORD_W];
        end
      end

      assign wait_load[copy] = wait_load_reg;
    end
  endgenerate

  // per group: modulus stream, modulus chains, reducers, output deskew
  wire [TAG_W-1:0] tag_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // read only by the bound checker
  wire [1:0] residue_valid_first;
  wire [2*COLS-1:0] sum_valid_all;
  wire [2*COLS-1:0] stream_valid_all;
  wire [2*2*G-1:0] stream_load_all;
  wire [2*Q_INV_CHAIN-1:0] q_line_all;
  wire [2*Q_INV_CHAIN-1:0] q_inv_line_all;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ROW_IDX_W-1:0] out_row_reg[0:1];

  generate
    for (group = 0; group < 2; group = group + 1) begin : g_group
      localparam BOTTOM = group * G + G - 1;
      localparam LOAD_TAP = G + group * G;
      localparam STREAM_TAP = STREAM_START - 1 + group * G;

      // the stream loads all G rows at once and then shifts one row a
      // cycle into the chains
      wire [G*2*WORD_W-1:0] stream_source = (group == 0) ?
          {hold_reg[(ROWS+G)*WORD_W-1:ROWS*WORD_W], hold_reg[G*WORD_W-1:0]} : wait_reg;
      reg [WORD_W-1:0] stream_q_reg[0:G-1];
      reg [WORD_W-1:0] stream_q_inv_reg[0:G-1];
      wire [2*G-1:0] stream_load;

      for (copy = 0; copy < 2 * G; copy = copy + 1) begin : g_stream_load
        reg load_reg;

        (* keep *)
        always @(posedge clk) begin
          if (rst) begin
            load_reg <= 1'b0;
          end else begin
            load_reg <= last_line_reg[LOAD_TAP];
          end
        end

        assign stream_load[copy] = load_reg;
      end

      for (row = 0; row < G; row = row + 1) begin : g_stream
        localparam NEXT = (row < G - 1) ? row + 1 : row;

        always @(posedge clk) begin
          stream_q_reg[row] <= stream_load[row] ?
              stream_source[row*WORD_W+:WORD_W] : stream_q_reg[NEXT];
          stream_q_inv_reg[row] <= stream_load[G+row] ?
              stream_source[(G+row)*WORD_W+:WORD_W] : stream_q_inv_reg[NEXT];
        end
      end

      assign stream_load_all[group*2*G+:2*G] = stream_load;

      // chain valid lines, one for q and one for q', from the timeline
      reg [Q_CHAIN-1:0] q_line_reg;
      reg [Q_INV_CHAIN-1:0] q_inv_line_reg;
      wire streaming = |last_line_reg[STREAM_TAP+:G];

      always @(posedge clk) begin
        if (rst) begin
          q_line_reg <= {Q_CHAIN{1'b0}};
          q_inv_line_reg <= {Q_INV_CHAIN{1'b0}};
        end else begin
          q_line_reg <= {q_line_reg[Q_CHAIN-2:0], streaming};
          q_inv_line_reg <= {q_inv_line_reg[Q_INV_CHAIN-2:0], streaming};
        end
      end

      assign q_line_all[group*Q_INV_CHAIN+:Q_INV_CHAIN] = q_line_reg[Q_INV_CHAIN-1:0];
      assign q_inv_line_all[group*Q_INV_CHAIN+:Q_INV_CHAIN] = q_inv_line_reg;

      reg [WORD_W-1:0] q_chain_reg[0:Q_CHAIN-1];
      reg [WORD_W-1:0] q_inv_chain_reg[0:Q_INV_CHAIN-1];

      always @(posedge clk) begin
        if (q_line_reg[0]) begin
          q_chain_reg[0] <= stream_q_reg[0];
        end
        if (q_inv_line_reg[0]) begin
          q_inv_chain_reg[0] <= stream_q_inv_reg[0];
        end
      end

      for (col = 1; col < Q_CHAIN; col = col + 1) begin : g_q_chain
        always @(posedge clk) begin
          if (q_line_reg[col]) begin
            q_chain_reg[col] <= q_chain_reg[col-1];
          end
        end
      end

      for (col = 1; col < Q_INV_CHAIN; col = col + 1) begin : g_q_inv_chain
        always @(posedge clk) begin
          if (q_inv_line_reg[col]) begin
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
        assign stream_valid_all[group*COLS+col] = q_line_reg[col+1];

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
          .rst(rst),
          .early_valid(1'b0),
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

  // tag queue with one-hot pointers; the write pointer moves with the
  // last-step roots, so each entry gets its own registered load
  wire tag_pop = m_out_valid[0] && (out_row_reg[0] == LAST_ROW);
  reg tag_pointer_root_reg;
  reg tag_load_root_reg;
  reg [TAG_DEPTH-1:0] tag_write_reg;
  reg [TAG_DEPTH-1:0] tag_load_reg;
  reg [TAG_DEPTH-1:0] tag_read_reg;
  reg [TAG_W-1:0] tag_entry_reg[0:TAG_DEPTH-1];
  wire [TAG_W-1:0] tag_masked[0:TAG_DEPTH-1];

  (* keep *)
  always @(posedge clk) begin
    if (rst) begin
      tag_pointer_root_reg <= 1'b0;
      tag_load_root_reg <= 1'b0;
    end else begin
      tag_pointer_root_reg <= s_step_valid && s_step_last;
      tag_load_root_reg <= s_step_valid && s_step_last;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tag_write_reg <= {{TAG_DEPTH - 1{1'b0}}, 1'b1};
      tag_load_reg  <= {TAG_DEPTH{1'b0}};
      tag_read_reg  <= {{TAG_DEPTH - 1{1'b0}}, 1'b1};
    end else begin
      if (tag_pointer_root_reg) begin
        tag_write_reg <= {tag_write_reg[TAG_DEPTH-2:0], tag_write_reg[TAG_DEPTH-1]};
      end
      tag_load_reg <= tag_write_reg & {TAG_DEPTH{tag_load_root_reg}};
      if (tag_pop) begin
        tag_read_reg <= {tag_read_reg[TAG_DEPTH-2:0], tag_read_reg[TAG_DEPTH-1]};
      end
    end
  end

  generate
    for (copy = 0; copy < TAG_DEPTH; copy = copy + 1) begin : g_tag
      always @(posedge clk) begin
        if (tag_load_reg[copy]) begin
          tag_entry_reg[copy] <= s_step_tag;
        end
      end

      if (copy == 0) begin : g_first
        assign tag_masked[copy] = tag_entry_reg[copy] & {TAG_W{tag_read_reg[copy]}};
      end else begin : g_next
        assign tag_masked[copy] = tag_masked[copy-1]
            | (tag_entry_reg[copy] & {TAG_W{tag_read_reg[copy]}});
      end
    end
  endgenerate

  assign tag_head = tag_masked[TAG_DEPTH-1];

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

  // busy from the step controls, while a tile is open or its rows are
  // still on the way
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
