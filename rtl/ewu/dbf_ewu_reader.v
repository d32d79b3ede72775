`include "dbf_defs.vh"

module dbf_ewu_reader #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter LOG_L = $clog2(LANES),
    parameter ROW_W = $clog2(BANK_DEPTH),
    parameter DATA_W = `DBF_WORD_W * LANES,
    parameter ID_W = 3,
    parameter SLOTS = 5,
    parameter SLOT_W = 3,
    parameter OPERAND_DEPTH = `DBF_SPM_RD_LATENCY + 5
) (
    input wire clk,
    input wire rst,

    // table entry of the instruction being read
    output wire [       ID_W-1:0] read_id,
    input  wire                   read_active,
    input  wire [      SLOTS-1:0] read_mask,
    input  wire [      LOG_L-1:0] read_last_row,
    input  wire [SLOTS*ROW_W-1:0] read_bases,
    input  wire                   read_boost,
    output wire                   read_instr_done,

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

    // operand words in read order
    output wire              m_operand_valid,
    input  wire              m_operand_ready,
    output wire [SLOT_W-1:0] m_operand_slot,
    output wire [  ID_W-1:0] m_operand_id,
    output wire [DATA_W-1:0] m_operand_data,
    output wire              tag_oldest_valid,
    output wire              operand_in_ready
);

  integer i;

  // read sequencer
  reg [ID_W-1:0] read_id_reg;
  reg [LOG_L-1:0] read_row_reg;
  reg [SLOTS-1:0] read_left_reg;
  reg read_fresh_reg;

  wire [SLOTS-1:0] read_left = read_fresh_reg ? read_mask : read_left_reg;
  wire [SLOTS-1:0] read_pick = read_left & (~read_left + 1'b1);
  wire [SLOTS-1:0] read_rest = read_left & ~read_pick;
  wire read_row_done = (read_rest == {SLOTS{1'b0}});
  wire read_row_last = (read_row_reg == read_last_row);
  wire read_skip = read_active && (read_left == {SLOTS{1'b0}});
  wire request_ready;
  wire request_load = read_active && !read_skip && request_ready;
  assign read_instr_done = read_skip || (request_load && read_row_done && read_row_last);

  reg [SLOT_W-1:0] read_slot;

  always @(*) begin
    read_slot = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (read_pick[i]) begin
        read_slot = i[SLOT_W-1:0];
      end
    end
  end

  wire [ROW_W-1:0] read_base = read_bases[read_slot*ROW_W+:ROW_W];

  always @(posedge clk) begin
    if (rst) begin
      read_id_reg <= {ID_W{1'b0}};
      read_row_reg <= {LOG_L{1'b0}};
      read_fresh_reg <= 1'b1;
    end else begin
      if (read_instr_done) begin
        read_id_reg <= read_id_reg + 1'b1;
        read_row_reg <= {LOG_L{1'b0}};
        read_fresh_reg <= 1'b1;
      end else if (request_load && read_row_done) begin
        read_row_reg   <= read_row_reg + 1'b1;
        read_fresh_reg <= 1'b1;
      end else if (request_load) begin
        read_fresh_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (request_load) begin
      read_left_reg <= read_rest;
    end
  end

  // requests and credits
  wire [SLOT_W-1:0] rsp_slot;
  wire [  ID_W-1:0] rsp_id;

  dbf_row_reader #(
      .ROW_W  (ROW_W),
      .LOG_L  (LOG_L),
      .TAG_W  (SLOT_W + ID_W),
      .CREDITS(OPERAND_DEPTH)
  ) u_row_reader (
      .clk(clk),
      .rst(rst),
      .s_valid(read_active && !read_skip),
      .s_ready(request_ready),
      .s_row(read_base + {{ROW_W - LOG_L{1'b0}}, read_row_reg}),
      .s_mode(`DBF_SPM_MODE_ROW),
      .s_k({LOG_L{1'b0}}),
      .s_c({LOG_L{1'b0}}),
      .s_boost(read_boost),
      .s_tag({read_slot, read_id_reg}),
      .credit_take(1'b0),
      .credit_return(m_operand_ready),
      .credit_free(),
      .quiet(),
      .m_rd_req_valid(m_rd_req_valid),
      .m_rd_req_ready(m_rd_req_ready),
      .m_rd_req_row(m_rd_req_row),
      .m_rd_req_mode(m_rd_req_mode),
      .m_rd_req_k(m_rd_req_k),
      .m_rd_req_c(m_rd_req_c),
      .m_rd_req_boost(m_rd_req_boost),
      .early_valid(),
      .early_tag(),
      .rsp_valid(tag_oldest_valid),
      .rsp_tag({rsp_slot, rsp_id})
  );

  // operand queue, sized by the read credits
  // count is not needed beside the credits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(OPERAND_DEPTH+1)-1:0] operand_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dbf_ram_fifo #(
      .WIDTH(SLOT_W + ID_W + DATA_W),
      .DEPTH(OPERAND_DEPTH)
  ) u_operand_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_rd_rsp_valid),
      .s_ready(operand_in_ready),
      .s_data({rsp_slot, rsp_id, s_rd_rsp_data}),
      .m_valid(m_operand_valid),
      .m_ready(m_operand_ready),
      .m_data({m_operand_slot, m_operand_id, m_operand_data}),
      .count(operand_count)
  );

  assign read_id = read_id_reg;

endmodule
