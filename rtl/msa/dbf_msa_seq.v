`include "dbf_defs.vh"

module dbf_msa_seq #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter ARRAY_ROWS = `DBF_ARRAY_ROWS_FULL,
    parameter ARRAY_COLS = `DBF_ARRAY_COLS_FULL,
    parameter ROWREG_DEPTH = `DBF_ROWREG_DEPTH_FULL,
    parameter ROW_W = $clog2(BANK_DEPTH),
    parameter DATA_W = `DBF_WORD_W * LANES,
    parameter ID_W = 3,
    parameter SHIFT_W = 4,
    parameter WORD_ADDR_W = $clog2(ROWREG_DEPTH),
    parameter VALID_W = $clog2(ARRAY_ROWS) + 1,
    parameter TAG_W = ID_W + 4 + VALID_W + SHIFT_W + ROW_W,
    parameter WEIGHTS_W = `DBF_WORD_W * ARRAY_ROWS,
    parameter STEP_W = 2 * `DBF_WORD_W * ARRAY_COLS
) (
    input wire clk,
    input wire rst,

    // rows from the feeder
    input  wire                   s_row_valid,
    output wire                   s_row_ready,
    input  wire [     DATA_W-1:0] s_row_data,
    input  wire                   s_row_rowload,
    input  wire                   s_row_first,
    input  wire                   s_row_last,
    input  wire                   s_row_block_end,
    input  wire                   s_row_instr_end,
    input  wire                   s_row_pair_first,
    input  wire                   s_row_split,
    input  wire                   s_row_half,
    input  wire                   s_row_group1_on,
    input  wire [       ID_W-1:0] s_row_id,
    input  wire [WORD_ADDR_W-1:0] s_row_word,
    input  wire [      ROW_W-1:0] s_row_base,
    input  wire [    SHIFT_W-1:0] s_row_shift,
    input  wire [    VALID_W-1:0] s_row_rows_valid,

    // output writer room and moduli of the current row block
    input  wire                 out_room,
    output wire                 out_reserve,
    input  wire                 moduli_valid,
    input  wire [WEIGHTS_W-1:0] moduli_q,
    input  wire [WEIGHTS_W-1:0] moduli_q_inv_neg,
    output wire                 moduli_pop,

    // step controls to the array core, two cycles ahead of the step data
    output wire m_control_valid,
    output wire m_control_first,
    output wire m_control_last,
    output wire m_control_split,

    // step data to the array core, with the valid and last flags that the
    // bound checkers observe beside it
    output wire                 m_step_valid,
    output wire                 m_step_last,
    output wire [WEIGHTS_W-1:0] m_step_weight,
    output wire [   STEP_W-1:0] m_step_data,
    output wire [    TAG_W-1:0] m_step_tag,
    output wire [WEIGHTS_W-1:0] m_step_mod_q,
    output wire [WEIGHTS_W-1:0] m_step_mod_q_inv_neg,

    // a row load has written its last word
    output wire            load_done,
    output wire [ID_W-1:0] load_done_id,

    // observed by the bound checker
    output wire            weight_read,
    output wire [ID_W-1:0] weight_read_id
);

  localparam WORD_W = `DBF_WORD_W;
  localparam HALVES = LANES / ARRAY_COLS;
  localparam GROUP_ROWS = ARRAY_ROWS / 2;
  localparam UPPER_ROWS = ARRAY_ROWS - GROUP_ROWS;
  localparam GROUP_W = LANES / ARRAY_ROWS;
  localparam LANE_SEL_W = (GROUP_W > 1) ? $clog2(GROUP_W) : 1;
  localparam SPACE_W = $clog2(GROUP_ROWS) + 1;
  localparam COLUMNS_W = WORD_W * ARRAY_COLS;

  // copies per register in the step distribution
  localparam FANOUT = 32;
  localparam STEP_WORDS = STEP_W / WORD_W;
  localparam STEP_ROOTS = (STEP_WORDS + FANOUT - 1) / FANOUT;
  localparam SELECT_WORDS = COLUMNS_W / WORD_W;
  localparam SELECT_ROOTS = (SELECT_WORDS + FANOUT - 1) / FANOUT;

  genvar array_row;
  genvar copy;
  genvar lane;
  genvar bit_index;

  // row loads write one word into every array row per cycle
  reg [LANE_SEL_W-1:0] lane_reg;
  wire load_active = s_row_valid && s_row_rowload;
  wire load_pop = load_active && (lane_reg == GROUP_W[LANE_SEL_W-1:0] - 1'b1);

  always @(posedge clk) begin
    if (rst || load_pop) begin
      lane_reg <= {LANE_SEL_W{1'b0}};
    end else if (load_active) begin
      lane_reg <= lane_reg + 1'b1;
    end
  end

  assign load_done = load_pop && s_row_last;
  assign load_done_id = s_row_id;

  // drain spacing between last steps
  reg [SPACE_W-1:0] since_last_reg;
  wire spacing_ok = (since_last_reg == GROUP_ROWS[SPACE_W-1:0] - 1'b1);

  // step decision
  wire step_row = s_row_valid && !s_row_rowload;
  wire pair_pop = step_row && s_row_pair_first;
  wire step_go = step_row && !s_row_pair_first && (!s_row_first || out_room)
      && (!s_row_last || (spacing_ok && moduli_valid));

  assign s_row_ready = load_pop || pair_pop || step_go;
  assign out_reserve = step_go && s_row_first;
  assign moduli_pop = step_go && s_row_last && s_row_block_end;
  assign weight_read = step_go;
  assign weight_read_id = s_row_id;

  always @(posedge clk) begin
    if (rst) begin
      since_last_reg <= GROUP_ROWS[SPACE_W-1:0] - 1'b1;
    end else if (step_go && s_row_last) begin
      since_last_reg <= {SPACE_W{1'b0}};
    end else if (!spacing_ok) begin
      since_last_reg <= since_last_reg + 1'b1;
    end
  end

  // the second operand source of the lower columns: the upper half, or at
  // one half per row the held first read of a split step
  wire operand_select = (HALVES == 1) ? (s_row_split && s_row_group1_on) : s_row_half;

  // stage a: capture the row and the step controls, with the row data taken
  // from the read register of the feeder's queue, which holds the data of the
  // head of the cycle before
  reg load_a_reg;
  reg pair_a_reg;
  reg control_valid_a_reg;
  reg [ARRAY_ROWS-1:0] read_a_reg;
  reg first_a_reg;
  reg last_a_reg;
  reg split_a_reg;
  reg [WORD_ADDR_W-1:0] read_word_a_reg;
  reg [WORD_ADDR_W-1:0] write_word_a_reg;
  reg [TAG_W-1:0] tag_a_reg;
  reg [WEIGHTS_W-1:0] mod_q_a_reg;
  reg [WEIGHTS_W-1:0] mod_q_inv_neg_a_reg;
  wire [STEP_ROOTS-1:0] step_a;
  wire [SELECT_ROOTS-1:0] select_a;

  always @(posedge clk) begin
    if (rst) begin
      load_a_reg <= 1'b0;
      pair_a_reg <= 1'b0;
      control_valid_a_reg <= 1'b0;
      read_a_reg <= {ARRAY_ROWS{1'b0}};
    end else begin
      load_a_reg <= load_active;
      pair_a_reg <= pair_pop;
      control_valid_a_reg <= step_go;
      // the upper half of the file is idle in split mode
      read_a_reg <= {{UPPER_ROWS{step_go && !s_row_split}}, {GROUP_ROWS{step_go}}};
    end
  end

  always @(posedge clk) begin
    first_a_reg <= s_row_first;
    last_a_reg <= s_row_last;
    split_a_reg <= s_row_split;
    read_word_a_reg <= s_row_word;
    write_word_a_reg <= s_row_word + {{WORD_ADDR_W - LANE_SEL_W{1'b0}}, lane_reg};
    tag_a_reg <= {
      s_row_id,
      s_row_instr_end,
      s_row_group1_on,
      s_row_half,
      s_row_split,
      s_row_rows_valid,
      s_row_shift,
      s_row_base
    };
    mod_q_a_reg <= moduli_q;
    mod_q_inv_neg_a_reg <= moduli_q_inv_neg;
  end

  // step and select roots
  dbf_copy_reg #(
      .COPIES(STEP_ROOTS)
  ) u_step_a (
      .clk(clk),
      .rst(rst),
      .d  (step_go),
      .q  (step_a)
  );

  dbf_copy_reg #(
      .COPIES(SELECT_ROOTS),
      .RESET (0)
  ) u_select_a (
      .clk(clk),
      .rst(rst),
      .d  (operand_select),
      .q  (select_a)
  );

  // row load words, one lane of each array row
  wire [WEIGHTS_W-1:0] load_words;

  generate
    for (array_row = 0; array_row < ARRAY_ROWS; array_row = array_row + 1) begin : g_load
      wire [GROUP_W*WORD_W-1:0] lanes = s_row_data[array_row*GROUP_W*WORD_W+:GROUP_W*WORD_W];
      wire [GROUP_W*WORD_W-1:0] picked;
      wire [LANE_SEL_W-1:0] lane_copy;

      dbf_copy_reg #(
          .WIDTH(LANE_SEL_W),
          .RESET(0)
      ) u_lane_copy (
          .clk(clk),
          .rst(rst),
          .d  (lane_reg),
          .q  (lane_copy)
      );

      for (lane = 0; lane < GROUP_W; lane = lane + 1) begin : g_lane
        localparam [LANE_SEL_W-1:0] LANE = lane;

        assign picked[lane*WORD_W+:WORD_W] = (lane_copy == LANE) ?
            lanes[lane*WORD_W+:WORD_W] : {WORD_W{1'b0}};
      end

      for (bit_index = 0; bit_index < WORD_W; bit_index = bit_index + 1) begin : g_bit
        wire [GROUP_W-1:0] column;

        for (lane = 0; lane < GROUP_W; lane = lane + 1) begin : g_lane
          assign column[lane] = picked[lane*WORD_W+bit_index];
        end

        assign load_words[array_row*WORD_W+bit_index] = |column;
      end
    end
  endgenerate

  // weights reach the macros two cycles after the step is taken, and row
  // load writes take the same path, so reads and writes stay in order
  wire [WEIGHTS_W-1:0] weight_rd_data;

  dbf_msa_rowreg #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ROWREG_DEPTH(ROWREG_DEPTH),
      .WORD_ADDR_W(WORD_ADDR_W),
      .WEIGHTS_W(WEIGHTS_W)
  ) u_rowreg (
      .clk(clk),
      .rst(rst),
      .wr_en(load_a_reg),
      .wr_addr(write_word_a_reg),
      .wr_data(load_words),
      .rd_en(read_a_reg),
      .rd_addr(read_word_a_reg),
      .rd_data(weight_rd_data)
  );

  // stage b: spread the step enables and operand selects
  reg last_b_reg;
  reg split_b_reg;
  reg [DATA_W-1:0] data_b_reg;
  reg [TAG_W-1:0] tag_b_reg;
  reg [WEIGHTS_W-1:0] mod_q_b_reg;
  reg [WEIGHTS_W-1:0] mod_q_inv_neg_b_reg;
  wire [STEP_WORDS-1:0] step_b;
  wire [SELECT_WORDS-1:0] select_b;

  always @(posedge clk) begin
    last_b_reg <= last_a_reg;
    split_b_reg <= split_a_reg;
    data_b_reg <= s_row_data;
    tag_b_reg <= tag_a_reg;
    mod_q_b_reg <= mod_q_a_reg;
    mod_q_inv_neg_b_reg <= mod_q_inv_neg_a_reg;
  end

  // each root drives up to FANOUT word copies
  generate
    for (copy = 0; copy < STEP_ROOTS; copy = copy + 1) begin : g_step_b
      localparam WORDS = (STEP_WORDS - copy * FANOUT < FANOUT) ? STEP_WORDS - copy * FANOUT : FANOUT;

      dbf_copy_reg #(
          .COPIES(WORDS)
      ) u_copy (
          .clk(clk),
          .rst(rst),
          .d  (step_a[copy]),
          .q  (step_b[copy*FANOUT+:WORDS])
      );
    end

    for (copy = 0; copy < SELECT_ROOTS; copy = copy + 1) begin : g_select_b
      localparam WORDS = (SELECT_WORDS - copy * FANOUT < FANOUT) ?
          SELECT_WORDS - copy * FANOUT : FANOUT;

      dbf_copy_reg #(
          .COPIES(WORDS),
          .RESET (0)
      ) u_copy (
          .clk(clk),
          .rst(rst),
          .d  (select_a[copy]),
          .q  (select_b[copy*FANOUT+:WORDS])
      );
    end
  endgenerate

  // column operands
  wire [COLUMNS_W-1:0] lower_b;
  wire [COLUMNS_W-1:0] upper_b;
  wire [COLUMNS_W-1:0] other_b;

  generate
    if (HALVES == 1) begin : g_paired
      // the first read of a split step waits here for the second
      reg [COLUMNS_W-1:0] pair_hold_reg;
      wire [SELECT_WORDS-1:0] pair_b;

      dbf_copy_reg #(
          .COPIES(SELECT_WORDS)
      ) u_pair_b (
          .clk(clk),
          .rst(rst),
          .d  (pair_a_reg),
          .q  (pair_b)
      );

      for (copy = 0; copy < SELECT_WORDS; copy = copy + 1) begin : g_pair_b
        always @(posedge clk) begin
          if (pair_b[copy]) begin
            pair_hold_reg[copy*WORD_W+:WORD_W] <= data_b_reg[copy*WORD_W+:WORD_W];
          end
        end
      end

      assign lower_b = data_b_reg;
      assign upper_b = data_b_reg;
      assign other_b = pair_hold_reg;
    end else begin : g_halves
      /* verilator lint_off UNUSEDSIGNAL */
      // both halves arrive in one read, so no first read is held
      wire unused = pair_a_reg;
      /* verilator lint_on UNUSEDSIGNAL */

      assign lower_b = data_b_reg[0+:COLUMNS_W];
      assign upper_b = data_b_reg[COLUMNS_W+:COLUMNS_W];
      assign other_b = upper_b;
    end
  endgenerate

  wire [STEP_W-1:0] step_data_b;

  generate
    for (copy = 0; copy < SELECT_WORDS; copy = copy + 1) begin : g_operand
      assign step_data_b[copy*WORD_W+:WORD_W] = select_b[copy] ?
          other_b[copy*WORD_W+:WORD_W] : lower_b[copy*WORD_W+:WORD_W];
    end
  endgenerate

  assign step_data_b[STEP_W-1:COLUMNS_W] = upper_b;

  // stage c: step registers, in the cycle the weights leave the file
  reg step_valid_reg;
  reg step_last_reg;
  reg [STEP_W-1:0] step_data_reg;
  reg [TAG_W-1:0] step_tag_reg;
  reg [WEIGHTS_W-1:0] step_mod_q_reg;
  reg [WEIGHTS_W-1:0] step_mod_q_inv_neg_reg;
  wire [UPPER_ROWS-1:0] split_c;

  always @(posedge clk) begin
    if (rst) begin
      step_valid_reg <= 1'b0;
    end else begin
      step_valid_reg <= step_b[0];
    end
  end

  always @(posedge clk) begin
    step_last_reg <= last_b_reg;
    step_tag_reg <= tag_b_reg;
    step_mod_q_reg <= mod_q_b_reg;
    step_mod_q_inv_neg_reg <= mod_q_inv_neg_b_reg;
  end

  // idle steps hold the operands
  generate
    for (copy = 0; copy < STEP_WORDS; copy = copy + 1) begin : g_step_data
      always @(posedge clk) begin
        if (step_b[copy]) begin
          step_data_reg[copy*WORD_W+:WORD_W] <= step_data_b[copy*WORD_W+:WORD_W];
        end
      end
    end

  endgenerate

  dbf_copy_reg #(
      .COPIES(UPPER_ROWS),
      .RESET (0)
  ) u_split_c (
      .clk(clk),
      .rst(rst),
      .d  (split_b_reg),
      .q  (split_c)
  );

  // split mode feeds both groups from the lower half of the file
  generate
    for (array_row = 0; array_row < ARRAY_ROWS; array_row = array_row + 1) begin : g_weight
      if (array_row < GROUP_ROWS) begin : g_lower
        assign m_step_weight[array_row*WORD_W+:WORD_W] = weight_rd_data[array_row*WORD_W+:WORD_W];
      end else begin : g_upper
        localparam LOWER_ROW = array_row - GROUP_ROWS;

        assign m_step_weight[array_row*WORD_W+:WORD_W] = split_c[LOWER_ROW] ?
            weight_rd_data[LOWER_ROW*WORD_W+:WORD_W] : weight_rd_data[array_row*WORD_W+:WORD_W];
      end
    end
  endgenerate

  assign m_control_valid = control_valid_a_reg;
  assign m_control_first = first_a_reg;
  assign m_control_last = last_a_reg;
  assign m_control_split = split_a_reg;
  assign m_step_valid = step_valid_reg;
  assign m_step_last = step_last_reg;
  assign m_step_data = step_data_reg;
  assign m_step_tag = step_tag_reg;
  assign m_step_mod_q = step_mod_q_reg;
  assign m_step_mod_q_inv_neg = step_mod_q_inv_neg_reg;

endmodule
