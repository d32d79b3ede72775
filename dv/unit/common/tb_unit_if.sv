`include "dbf_defs.vh"

interface tb_unit_if #(
    parameter int LANES = 16,
    parameter int BANK_DEPTH = 256
) (
    input logic clk,
    input logic rst
);

  localparam int LOG_L = $clog2(LANES);
  localparam int ROW_W = $clog2(BANK_DEPTH);
  localparam int DATA_W = 32 * LANES;

  // issue and completion
  logic s_issue_valid;
  logic s_issue_ready;
  logic [`DBF_INSTR_W-1:0] s_issue_instr;
  logic [5:0] s_issue_slot;
  logic s_issue_chain_in;
  logic s_issue_chain_out;
  logic m_done_valid;
  logic m_done_ready;
  logic [5:0] m_done_slot;
  logic [7:0] m_done_status;

  // scratchpad reads
  logic m_rd_req_valid;
  logic m_rd_req_ready;
  logic [ROW_W-1:0] m_rd_req_row;
  logic m_rd_req_mode;
  logic [LOG_L-1:0] m_rd_req_k;
  logic [LOG_L-1:0] m_rd_req_c;
  logic m_rd_req_boost;
  logic s_rd_rsp_valid;
  logic [DATA_W-1:0] s_rd_rsp_data;

  // scratchpad writes
  logic m_wr_req_valid;
  logic m_wr_req_ready;
  logic [ROW_W-1:0] m_wr_req_row;
  logic m_wr_req_mode;
  logic [LOG_L-1:0] m_wr_req_k;
  logic [LOG_L-1:0] m_wr_req_c;
  logic [LANES-1:0] m_wr_req_mask;
  logic [DATA_W-1:0] m_wr_req_data;

  // chained rows
  logic s_chain_valid;
  logic s_chain_ready;
  logic [DATA_W-1:0] s_chain_data;
  logic s_chain_last;
  logic m_chain_valid;
  logic m_chain_ready;
  logic [DATA_W-1:0] m_chain_data;
  logic m_chain_last;

  // modulus table
  logic [5:0] lookup_index;
  logic [31:0] lookup_q;
  logic [31:0] lookup_q_inv_neg;
  logic [31:0] lookup_r2;
  logic [31:0] lookup_mu;
  logic lookup_loaded;

  modport control(
      input clk,
      input rst,
      output s_issue_valid,
      input s_issue_ready,
      output s_issue_instr,
      output s_issue_slot,
      output s_issue_chain_in,
      output s_issue_chain_out,
      input m_done_valid,
      output m_done_ready,
      input m_done_slot,
      input m_done_status
  );

  modport chain(
      input clk,
      input rst,
      input m_done_valid,
      input m_done_ready,
      output s_chain_valid,
      input s_chain_ready,
      output s_chain_data,
      output s_chain_last,
      input m_chain_valid,
      output m_chain_ready,
      input m_chain_data,
      input m_chain_last
  );

  modport scratchpad(
      input clk,
      input rst,
      input m_rd_req_valid,
      output m_rd_req_ready,
      input m_rd_req_row,
      input m_rd_req_mode,
      input m_rd_req_k,
      input m_rd_req_c,
      output s_rd_rsp_valid,
      output s_rd_rsp_data,
      input m_wr_req_valid,
      output m_wr_req_ready
  );

endinterface
