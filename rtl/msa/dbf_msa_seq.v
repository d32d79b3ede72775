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

    // steps to the array core
    output wire                 m_step_valid,
    output wire                 m_step_first,
    output wire                 m_step_last,
    output wire                 m_step_split,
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
  localparam GROUP_W = LANES / ARRAY_ROWS;
  localparam LANE_SEL_W = (GROUP_W > 1) ? $clog2(GROUP_W) : 1;
  localparam SPACE_W = $clog2(GROUP_ROWS) + 1;
  localparam COLUMNS_W = WORD_W * ARRAY_COLS;

  // row loads write one word into every array row per cycle
  reg [LANE_SEL_W-1:0] lane_reg;
  wire load_active = s_row_valid && s_row_rowload;
  wire load_pop = load_active && (lane_reg == GROUP_W[LANE_SEL_W-1:0] - 1'b1);
  wire [WEIGHTS_W-1:0] load_words;

  genvar array_row;
  generate
    for (array_row = 0; array_row < ARRAY_ROWS; array_row = array_row + 1) begin : g_load
      wire [GROUP_W*WORD_W-1:0] lanes = s_row_data[array_row*GROUP_W*WORD_W+:GROUP_W*WORD_W];
      assign load_words[array_row*WORD_W+:WORD_W] = lanes[lane_reg*WORD_W+:WORD_W];
    end
  endgenerate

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

  // weights, read one cycle ahead of the step
  wire [ARRAY_ROWS-1:0] weight_rd_en;
  wire [ WEIGHTS_W-1:0] weight_rd_data;

  generate
    for (array_row = 0; array_row < ARRAY_ROWS; array_row = array_row + 1) begin : g_weight_en
      // the upper half of the file is idle in split mode
      assign weight_rd_en[array_row] = step_go && (!s_row_split || (array_row < GROUP_ROWS));
    end
  endgenerate

  dbf_msa_rowreg #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ROWREG_DEPTH(ROWREG_DEPTH),
      .WORD_ADDR_W(WORD_ADDR_W),
      .WEIGHTS_W(WEIGHTS_W)
  ) u_rowreg (
      .clk(clk),
      .wr_en(load_active),
      .wr_addr(s_row_word + {{WORD_ADDR_W - LANE_SEL_W{1'b0}}, lane_reg}),
      .wr_data(load_words),
      .rd_en(weight_rd_en),
      .rd_addr(s_row_word),
      .rd_data(weight_rd_data)
  );

  // column operands
  wire [STEP_W-1:0] step_data;

  generate
    if (HALVES == 1) begin : g_paired
      // the first read of a split step waits here for the second
      reg [COLUMNS_W-1:0] pair_hold_reg;

      always @(posedge clk) begin
        if (pair_pop) begin
          pair_hold_reg <= s_row_data;
        end
      end

      assign step_data = {
        s_row_data, (s_row_split && s_row_group1_on) ? pair_hold_reg : s_row_data
      };
    end else begin : g_halves
      wire [COLUMNS_W-1:0] lower = s_row_data[0+:COLUMNS_W];
      wire [COLUMNS_W-1:0] upper = s_row_data[COLUMNS_W+:COLUMNS_W];

      assign step_data = {upper, s_row_half ? upper : lower};
    end
  endgenerate

  // step registers
  reg step_valid_reg;
  reg step_first_reg;
  reg step_last_reg;
  reg step_split_reg;
  reg [STEP_W-1:0] step_data_reg;
  reg [TAG_W-1:0] step_tag_reg;
  reg [WEIGHTS_W-1:0] step_mod_q_reg;
  reg [WEIGHTS_W-1:0] step_mod_q_inv_neg_reg;

  always @(posedge clk) begin
    if (rst) begin
      step_valid_reg <= 1'b0;
    end else begin
      step_valid_reg <= step_go;
    end
  end

  always @(posedge clk) begin
    if (step_go) begin
      step_first_reg <= s_row_first;
      step_last_reg  <= s_row_last;
      step_split_reg <= s_row_split;
      step_data_reg  <= step_data;
    end
    if (step_go && s_row_last) begin
      step_tag_reg <= {
        s_row_id,
        s_row_instr_end,
        s_row_group1_on,
        s_row_half,
        s_row_split,
        s_row_rows_valid,
        s_row_shift,
        s_row_base
      };
      step_mod_q_reg <= moduli_q;
      step_mod_q_inv_neg_reg <= moduli_q_inv_neg;
    end
  end

  // split mode feeds both groups from the lower half of the file
  generate
    for (array_row = 0; array_row < ARRAY_ROWS; array_row = array_row + 1) begin : g_weight
      localparam LOWER_ROW = array_row % GROUP_ROWS;
      assign m_step_weight[array_row*WORD_W+:WORD_W] = step_split_reg ?
          weight_rd_data[LOWER_ROW*WORD_W+:WORD_W] : weight_rd_data[array_row*WORD_W+:WORD_W];
    end
  endgenerate

  assign m_step_valid = step_valid_reg;
  assign m_step_first = step_first_reg;
  assign m_step_last = step_last_reg;
  assign m_step_split = step_split_reg;
  assign m_step_data = step_data_reg;
  assign m_step_tag = step_tag_reg;
  assign m_step_mod_q = step_mod_q_reg;
  assign m_step_mod_q_inv_neg = step_mod_q_inv_neg_reg;

endmodule
