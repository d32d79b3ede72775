`include "dbf_defs.vh"

module dbf_msa_out #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter ARRAY_ROWS = `DBF_ARRAY_ROWS_FULL,
    parameter ARRAY_COLS = `DBF_ARRAY_COLS_FULL,
    parameter LOG_L = $clog2(LANES),
    parameter ROW_W = $clog2(BANK_DEPTH),
    parameter DATA_W = `DBF_WORD_W * LANES,
    parameter ID_W = 3,
    parameter SHIFT_W = 4,
    parameter VALID_W = $clog2(ARRAY_ROWS) + 1,
    parameter TAG_W = ID_W + 4 + VALID_W + SHIFT_W + ROW_W,
    parameter GROUP_ROWS = ARRAY_ROWS / 2,
    parameter ROW_IDX_W = (GROUP_ROWS > 1) ? $clog2(GROUP_ROWS) : 1,
    parameter OUT_DEPTH = 128
) (
    input wire clk,
    input wire rst,

    // room for one more tile in both groups
    output wire out_room,
    input  wire out_reserve,

    // deskewed rows from the array core
    input wire [                         1:0] s_out_valid,
    input wire [             2*ROW_IDX_W-1:0] s_out_row,
    input wire [2*`DBF_WORD_W*ARRAY_COLS-1:0] s_out_data,
    input wire [                 2*TAG_W-1:0] s_out_tag,

    // scratchpad write port
    output wire              m_wr_req_valid,
    input  wire              m_wr_req_ready,
    output wire [ ROW_W-1:0] m_wr_req_row,
    output wire              m_wr_req_mode,
    output wire [ LOG_L-1:0] m_wr_req_k,
    output wire [ LOG_L-1:0] m_wr_req_c,
    output wire [ LANES-1:0] m_wr_req_mask,
    output wire [DATA_W-1:0] m_wr_req_data,

    // a group has taken the last row of an instruction
    output wire [       1:0] group_done,
    output wire [2*ID_W-1:0] group_done_id,

    // observed by the bound checker
    output wire [         1:0] head_valid,
    output wire [         1:0] head_write,
    output wire [2*(ID_W)-1:0] head_id,
    output wire [ 2*ROW_W-1:0] head_row
);

  localparam WORD_W = `DBF_WORD_W;
  localparam HALVES = LANES / ARRAY_COLS;
  localparam COLUMNS_W = WORD_W * ARRAY_COLS;
  localparam PTR_W = $clog2(OUT_DEPTH);
  localparam COUNT_W = PTR_W + 1;
  localparam ENTRY_META_W = ID_W + 4 + ROW_W;
  localparam ENTRY_W = ENTRY_META_W + COLUMNS_W;
  localparam integer ROOM_ROWS = OUT_DEPTH - GROUP_ROWS;
  localparam [COUNT_W-1:0] ROOM_LIMIT = ROOM_ROWS[COUNT_W-1:0];

  // reservations, one tile of rows in each group
  wire [1:0] group_room;
  wire [1:0] pop;

  assign out_room = (group_room == 2'b11);

  // per group: where each drained row goes, and its buffer
  wire [ENTRY_W-1:0] head_entry[0:1];
  wire [1:0] head_loaded;
  wire [1:0] head_merge;
  wire [1:0] head_wen;
  // whole rows at the reduced size have no half to pick
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] head_half;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] head_last;
  wire [ID_W-1:0] head_entry_id[0:1];
  wire [ROW_W-1:0] head_entry_row[0:1];
  wire [COLUMNS_W-1:0] head_data[0:1];

  genvar group;
  generate
    for (group = 0; group < 2; group = group + 1) begin : g_group
      wire [TAG_W-1:0] tag = s_out_tag[group*TAG_W+:TAG_W];
      wire [ROW_IDX_W-1:0] row_index = s_out_row[group*ROW_IDX_W+:ROW_IDX_W];
      wire [ID_W-1:0] tag_id;
      wire tag_instr_end;
      wire tag_group1_on;
      wire tag_half;
      wire tag_split;
      wire [VALID_W-1:0] tag_rows_valid;
      wire [SHIFT_W-1:0] tag_shift;
      wire [ROW_W-1:0] tag_base;

      assign {
        tag_id,
        tag_instr_end,
        tag_group1_on,
        tag_half,
        tag_split,
        tag_rows_valid,
        tag_shift,
        tag_base
      } = tag;

      // output index within the row block
      wire [VALID_W-1:0] block_row = (tag_split || (group == 0)) ?
          {{VALID_W - ROW_IDX_W{1'b0}}, row_index} :
          GROUP_ROWS[VALID_W-1:0] + {{VALID_W - ROW_IDX_W{1'b0}}, row_index};
      wire pair_row = tag_split && (HALVES == 1) && (group == 1);
      wire [ROW_W-1:0] write_row = tag_base + ({{ROW_W - VALID_W{1'b0}}, block_row} << tag_shift)
          + {{ROW_W - 1{1'b0}}, pair_row};
      wire write_on = (block_row < tag_rows_valid) && ((group == 0) || tag_group1_on);
      wire merge = tag_split && (HALVES == 2);
      wire half = (HALVES == 2) && (tag_split ? (group == 1) : tag_half);
      wire last = tag_instr_end && (row_index == GROUP_ROWS[ROW_IDX_W-1:0] - 1'b1);

      reg [PTR_W-1:0] wr_ptr_reg;
      reg [PTR_W-1:0] rd_ptr_reg;
      reg [COUNT_W-1:0] stored_reg;
      reg [COUNT_W-1:0] reserved_reg;
      reg head_loaded_reg;
      wire push = s_out_valid[group];
      wire load = (stored_reg != {COUNT_W{1'b0}}) && (!head_loaded_reg || pop[group]);

      assign head_loaded[group] = head_loaded_reg;
      assign group_room[group]  = (reserved_reg <= ROOM_LIMIT);

      always @(posedge clk) begin
        if (rst) begin
          wr_ptr_reg <= {PTR_W{1'b0}};
          rd_ptr_reg <= {PTR_W{1'b0}};
          stored_reg <= {COUNT_W{1'b0}};
          head_loaded_reg <= 1'b0;
          reserved_reg <= {COUNT_W{1'b0}};
        end else begin
          if (push) begin
            wr_ptr_reg <= wr_ptr_reg + 1'b1;
          end
          if (load) begin
            rd_ptr_reg <= rd_ptr_reg + 1'b1;
          end
          stored_reg <= stored_reg + {{COUNT_W - 1{1'b0}}, push} - {{COUNT_W - 1{1'b0}}, load};
          head_loaded_reg <= load || (head_loaded_reg && !pop[group]);
          reserved_reg <= reserved_reg
              + (out_reserve ? GROUP_ROWS[COUNT_W-1:0] : {COUNT_W{1'b0}})
              - {{COUNT_W - 1{1'b0}}, pop[group]};
        end
      end

      dbf_ram_1r1w #(
          .WIDTH(ENTRY_W),
          .DEPTH(OUT_DEPTH)
      ) u_buffer (
          .clk(clk),
          .sleep(1'b0),
          .rd_en(load),
          .rd_addr(rd_ptr_reg),
          .rd_data(head_entry[group]),
          .wr_en(push),
          .wr_addr(wr_ptr_reg),
          .wr_data({
            tag_id, last, merge, half, write_on, write_row, s_out_data[group*COLUMNS_W+:COLUMNS_W]
          })
      );

      assign {
        head_entry_id[group],
        head_last[group],
        head_merge[group],
        head_half[group],
        head_wen[group],
        head_entry_row[group],
        head_data[group]
      } = head_entry[group];

      assign group_done[group] = pop[group] && head_last[group];
      assign group_done_id[group*ID_W+:ID_W] = head_entry_id[group];
      assign head_valid[group] = head_loaded_reg;
      assign head_write[group] = head_wen[group];
      assign head_id[group*ID_W+:ID_W] = head_entry_id[group];
      assign head_row[group*ROW_W+:ROW_W] = head_entry_row[group];
    end
  endgenerate

  // write selection: split rows at full size pair up into one whole row,
  // every other row is written on its own
  wire merge_ready = (head_loaded == 2'b11) && (head_merge == 2'b11);
  wire merge_write = merge_ready && head_wen[0];
  wire merge_drop = merge_ready && !head_wen[0];
  wire [1:0] single = head_loaded & ~head_merge;
  wire [1:0] candidate = single & head_wen;
  wire [1:0] drop = single & ~head_wen;

  reg prefer_reg;
  wire pick = candidate[1] && (!candidate[0] || prefer_reg);
  wire write_valid = merge_write || (candidate != 2'b00);
  wire granted = write_valid && m_wr_req_ready;

  always @(posedge clk) begin
    if (rst) begin
      prefer_reg <= 1'b0;
    end else if (write_valid && !merge_write) begin
      // hold the choice until it is granted, then turn to the other group
      prefer_reg <= granted ? !pick : pick;
    end
  end

  assign pop[0] = drop[0] || merge_drop || (granted && (merge_write || !pick));
  assign pop[1] = drop[1] || merge_drop || (granted && (merge_write || pick));

  wire [COLUMNS_W-1:0] single_data = pick ? head_data[1] : head_data[0];

  generate
    if (HALVES == 2) begin : g_half_rows
      wire single_half = pick ? head_half[1] : head_half[0];

      assign m_wr_req_data = merge_write ? {head_data[1], head_data[0]} : {single_data, single_data};
      assign m_wr_req_mask = merge_write ? {LANES{1'b1}} :
          single_half ? {{ARRAY_COLS{1'b1}}, {ARRAY_COLS{1'b0}}} :
          {{ARRAY_COLS{1'b0}}, {ARRAY_COLS{1'b1}}};
    end else begin : g_whole_rows
      assign m_wr_req_data = single_data;
      assign m_wr_req_mask = {LANES{1'b1}};
    end
  endgenerate

  assign m_wr_req_valid = write_valid;
  assign m_wr_req_row = (merge_write || !pick) ? head_entry_row[0] : head_entry_row[1];
  assign m_wr_req_mode = `DBF_SPM_MODE_ROW;
  assign m_wr_req_k = {LOG_L{1'b0}};
  assign m_wr_req_c = {LOG_L{1'b0}};

endmodule
