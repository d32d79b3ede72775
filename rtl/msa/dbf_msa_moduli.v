`include "dbf_defs.vh"

module dbf_msa_moduli #(
    parameter ARRAY_ROWS = `DBF_ARRAY_ROWS_FULL,
    parameter ID_W = 3,
    parameter M_W = 16,
    parameter WEIGHTS_W = `DBF_WORD_W * ARRAY_ROWS
) (
    input wire clk,
    input wire rst,

    // table entry of the instruction whose moduli are fetched
    output wire [            ID_W-1:0] fetch_id,
    input  wire                        fetch_active,
    input  wire                        fetch_rowload,
    input  wire                        fetch_bconv,
    input  wire                        fetch_split,
    input  wire [             M_W-1:0] fetch_m,
    input  wire [`DBF_MOD_INDEX_W-1:0] fetch_mod,
    output wire                        fetch_instr_done,

    // modulus table lookup port
    output wire [`DBF_MOD_INDEX_W-1:0] lookup_index,
    input  wire [     `DBF_WORD_W-1:0] lookup_q,
    input  wire [     `DBF_WORD_W-1:0] lookup_q_inv_neg,

    // moduli of the oldest row block not yet finished
    output wire                 moduli_valid,
    output wire [WEIGHTS_W-1:0] moduli_q,
    output wire [WEIGHTS_W-1:0] moduli_q_inv_neg,
    input  wire                 moduli_pop
);

  localparam WORD_W = `DBF_WORD_W;
  localparam MOD_W = `DBF_MOD_INDEX_W;
  localparam GROUP_ROWS = ARRAY_ROWS / 2;
  localparam ROW_SEL_W = $clog2(ARRAY_ROWS);

  // two sets, so the next block's moduli arrive while the current block runs
  reg [1:0] set_valid_reg;
  reg fill_set_reg;
  reg read_set_reg;
  wire [WEIGHTS_W-1:0] set_q[0:1];
  wire [WEIGHTS_W-1:0] set_q_inv_neg[0:1];

  reg [ID_W-1:0] fetch_id_reg;
  reg [ROW_SEL_W-1:0] row_reg;
  reg [M_W-1:0] block_first_reg;
  reg [MOD_W-1:0] index_reg;

  // lookups in flight: index presented, then data returned
  reg [1:0] lookup_valid_reg;
  reg [1:0] lookup_set_end_reg;
  reg [1:0] lookup_set_reg;
  reg [ROW_SEL_W-1:0] lookup_row_reg[0:1];

  wire [M_W-1:0] block_rows = fetch_split ? GROUP_ROWS[M_W-1:0] : ARRAY_ROWS[M_W-1:0];
  wire [M_W-1:0] group_row = fetch_split ?
      {{M_W - ROW_SEL_W{1'b0}}, row_reg} & (GROUP_ROWS[M_W-1:0] - 1'b1) :
      {{M_W - ROW_SEL_W{1'b0}}, row_reg};
  wire [M_W-1:0] output_index = block_first_reg + group_row;
  wire [MOD_W-1:0] row_index = (fetch_bconv && (output_index < fetch_m)) ?
      fetch_mod + output_index[MOD_W-1:0] : fetch_mod;

  wire skip = fetch_active && fetch_rowload;
  wire lookup_go = fetch_active && !fetch_rowload && !set_valid_reg[fill_set_reg];
  wire row_end = (row_reg == ARRAY_ROWS[ROW_SEL_W-1:0] - 1'b1);
  wire block_end = lookup_go && row_end;
  wire instr_end = block_end && (block_first_reg + block_rows >= fetch_m);
  wire land = lookup_valid_reg[1];
  wire land_set = lookup_set_reg[1];
  assign fetch_instr_done = skip || instr_end;

  always @(posedge clk) begin
    if (rst) begin
      fetch_id_reg <= {ID_W{1'b0}};
      row_reg <= {ROW_SEL_W{1'b0}};
      block_first_reg <= {M_W{1'b0}};
      lookup_valid_reg <= 2'b00;
      lookup_set_end_reg <= 2'b00;
      set_valid_reg <= 2'b00;
      fill_set_reg <= 1'b0;
      read_set_reg <= 1'b0;
    end else begin
      if (fetch_instr_done) begin
        fetch_id_reg <= fetch_id_reg + 1'b1;
        block_first_reg <= {M_W{1'b0}};
      end else if (block_end) begin
        block_first_reg <= block_first_reg + block_rows;
      end
      if (lookup_go) begin
        row_reg <= row_reg + 1'b1;
      end
      if (block_end) begin
        fill_set_reg <= !fill_set_reg;
      end
      lookup_valid_reg   <= {lookup_valid_reg[0], lookup_go};
      lookup_set_end_reg <= {lookup_set_end_reg[0], block_end};
      if (land && lookup_set_end_reg[1]) begin
        set_valid_reg[land_set] <= 1'b1;
      end
      if (moduli_pop) begin
        set_valid_reg[read_set_reg] <= 1'b0;
        read_set_reg <= !read_set_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (lookup_go) begin
      index_reg <= row_index;
    end
    lookup_set_reg <= {lookup_set_reg[0], fill_set_reg};
    lookup_row_reg[0] <= row_reg;
    lookup_row_reg[1] <= lookup_row_reg[0];
  end

  genvar set;
  generate
    for (set = 0; set < 2; set = set + 1) begin : g_set
      reg [WEIGHTS_W-1:0] q_reg;
      reg [WEIGHTS_W-1:0] q_inv_neg_reg;

      always @(posedge clk) begin
        if (land && (land_set == set)) begin
          q_reg[lookup_row_reg[1]*WORD_W+:WORD_W] <= lookup_q;
          q_inv_neg_reg[lookup_row_reg[1]*WORD_W+:WORD_W] <= lookup_q_inv_neg;
        end
      end

      assign set_q[set] = q_reg;
      assign set_q_inv_neg[set] = q_inv_neg_reg;
    end
  endgenerate

  assign fetch_id = fetch_id_reg;
  assign lookup_index = index_reg;
  assign moduli_valid = set_valid_reg[read_set_reg];
  assign moduli_q = set_q[read_set_reg];
  assign moduli_q_inv_neg = set_q_inv_neg[read_set_reg];

endmodule
