`include "dbf_defs.vh"

module dbf_p2u_reader #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter LOG_L = $clog2(LANES),
    parameter ROW_W = $clog2(BANK_DEPTH),
    parameter DATA_W = `DBF_WORD_W * LANES,
    parameter ID_W = 2,
    parameter SHIFT_W = $clog2(LOG_L + 1),
    parameter ELEMENT_W = 3 + ID_W + 2 + LOG_L + 1,
    parameter OPERAND_DEPTH = `DBF_SPM_RD_LATENCY + 5,
    parameter GROUP_W = 64
) (
    input wire clk,
    input wire rst,
    input wire running,

    // table entry of the instruction being read
    output wire [   ID_W-1:0] read_id,
    input  wire               read_active,
    input  wire               read_skip_flag,
    input  wire               read_recover,
    input  wire               read_chain_in,
    input  wire               read_chain_out,
    input  wire               read_error,
    input  wire [        1:0] read_m,
    input  wire [  LOG_L-1:0] read_last_row,
    input  wire [  ROW_W-1:0] read_src_row,
    input  wire [SHIFT_W-1:0] read_row_shift,
    output wire               read_skip,
    output wire               read_instr_done,

    // scratchpad read port
    output wire              m_rd_req_valid,
    input  wire              m_rd_req_ready,
    output wire [ ROW_W-1:0] m_rd_req_row,
    output wire              m_rd_req_mode,
    output wire [ LOG_L-1:0] m_rd_req_k,
    output wire [ LOG_L-1:0] m_rd_req_c,
    output wire              m_rd_req_boost,
    input  wire              s_rd_rsp_valid,
    input  wire [DATA_W-1:0] s_rd_rsp_data,

    // chained rows
    input  wire              s_chain_valid,
    output wire              s_chain_ready,
    input  wire [DATA_W-1:0] s_chain_data,

    // operand words in beat order
    output wire                 m_operand_valid,
    input  wire                 m_operand_ready,
    output wire [ELEMENT_W-1:0] m_operand_tag,
    output wire [   DATA_W-1:0] m_operand_data,
    output wire                 tag_oldest_valid,
    output wire                 operand_in_ready,
    output wire                 direct_push
);

  // element sequencer: reads, chained rows or filler rows, in beat order
  reg [ID_W-1:0] read_id_reg;
  reg [LOG_L-1:0] read_row_reg;
  reg [1:0] read_slot_reg;

  wire operand_pop = m_operand_valid && m_operand_ready;
  wire read_filler = read_chain_out && read_error;
  wire read_direct = read_chain_in || read_filler;
  wire [1:0] read_last_slot = (read_recover && !read_direct) ? read_m - 1'b1 : 2'd0;
  wire [1:0] read_last_limb = (!read_recover && !read_direct) ? read_m - 1'b1 : 2'd0;
  wire read_slot_last = (read_slot_reg == read_last_slot);
  wire read_row_last = (read_row_reg == read_last_row);
  wire read_final = read_slot_last && read_row_last;
  wire credit_free;
  wire reads_quiet;
  wire request_ready;

  assign read_skip = read_active && read_skip_flag;

  wire element_read = read_active && !read_skip && !read_direct && request_ready;
  wire element_direct = read_active && !read_skip && read_direct && credit_free && reads_quiet
      && (read_filler || s_chain_valid);
  wire element_take = element_read || element_direct;

  assign read_instr_done = read_skip || (element_take && read_final);
  assign read_id = read_id_reg;

  assign s_chain_ready = running && read_active && !read_skip && read_chain_in
      && credit_free && reads_quiet;

  // A lift source row is read once and its beat fires once for every limb, so
  // the limb field carries the last limb rather than the limb.
  wire [ELEMENT_W-1:0] element_tag = {
    read_slot_reg, read_slot_last, read_id_reg, read_last_limb, read_row_reg, read_final
  };
  wire [ROW_W-1:0] read_offset = {{ROW_W - LOG_L{1'b0}}, read_row_reg}
      + ({{ROW_W - 2{1'b0}}, read_slot_reg} << read_row_shift);

  always @(posedge clk) begin
    if (rst) begin
      read_id_reg   <= {ID_W{1'b0}};
      read_row_reg  <= {LOG_L{1'b0}};
      read_slot_reg <= 2'd0;
    end else begin
      if (read_instr_done) begin
        read_id_reg   <= read_id_reg + 1'b1;
        read_row_reg  <= {LOG_L{1'b0}};
        read_slot_reg <= 2'd0;
      end else if (element_take) begin
        if (!read_slot_last) begin
          read_slot_reg <= read_slot_reg + 1'b1;
        end else begin
          read_slot_reg <= 2'd0;
          read_row_reg  <= read_row_reg + 1'b1;
        end
      end
    end
  end

  // requests and credits, a direct row taking a credit without a read
  wire early_valid;
  wire [ELEMENT_W-1:0] rsp_tag;

  dbf_row_reader #(
      .ROW_W  (ROW_W),
      .LOG_L  (LOG_L),
      .TAG_W  (ELEMENT_W),
      .CREDITS(OPERAND_DEPTH)
  ) u_row_reader (
      .clk(clk),
      .rst(rst),
      .s_valid(read_active && !read_skip && !read_direct),
      .s_ready(request_ready),
      .s_row(read_src_row + read_offset),
      .s_mode(`DBF_SPM_MODE_ROW),
      .s_k({LOG_L{1'b0}}),
      .s_c({LOG_L{1'b0}}),
      .s_boost(1'b0),
      .s_tag(element_tag),
      .credit_take(element_direct),
      .credit_return(operand_pop),
      .credit_free(credit_free),
      .quiet(reads_quiet),
      .m_rd_req_valid(m_rd_req_valid),
      .m_rd_req_ready(m_rd_req_ready),
      .m_rd_req_row(m_rd_req_row),
      .m_rd_req_mode(m_rd_req_mode),
      .m_rd_req_k(m_rd_req_k),
      .m_rd_req_c(m_rd_req_c),
      .m_rd_req_boost(m_rd_req_boost),
      .early_valid(early_valid),
      .early_tag(),
      .rsp_valid(tag_oldest_valid),
      .rsp_tag(rsp_tag)
  );

  assign direct_push = element_direct;

  // The queue input selects read data on copies of early_valid, which runs one
  // cycle ahead of s_rd_rsp_valid, so the port does not reach every data bit.
  // A filler row takes whatever the chain input holds, since its contents are
  // undefined.
  localparam GROUPS = (DATA_W + GROUP_W - 1) / GROUP_W;

  wire [GROUPS:0] response_select;
  wire [ELEMENT_W+DATA_W-1:0] operand_in;

  dbf_copy_reg #(
      .WIDTH (1),
      .COPIES(GROUPS + 1)
  ) u_response_copies (
      .clk(clk),
      .rst(rst),
      .d  (early_valid),
      .q  (response_select)
  );

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam LOW = group * GROUP_W;
      localparam SIZE = (LOW + GROUP_W > DATA_W) ? DATA_W - LOW : GROUP_W;

      assign operand_in[LOW+:SIZE] = response_select[group] ? s_rd_rsp_data[LOW+:SIZE] :
          s_chain_data[LOW+:SIZE];
    end
  endgenerate

  assign operand_in[DATA_W+:ELEMENT_W] = response_select[GROUPS] ? rsp_tag : element_tag;

  dbf_ram_fifo #(
      .WIDTH(ELEMENT_W + DATA_W),
      .DEPTH(OPERAND_DEPTH)
  ) u_operand_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_rd_rsp_valid || element_direct),
      .s_ready(operand_in_ready),
      .s_data(operand_in),
      .m_valid(m_operand_valid),
      .m_ready(operand_pop),
      .m_data({m_operand_tag, m_operand_data}),
      .count()
  );

endmodule
