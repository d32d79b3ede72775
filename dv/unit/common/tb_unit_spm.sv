`include "dbf_defs.vh"

module tb_unit_spm #(
    parameter int LANES = 16,
    parameter int BANK_DEPTH = 256
) (
    tb_unit_if.scratchpad unit
);

  import tb_unit_pkg::*;

  localparam int LOG_L = $clog2(LANES);
  localparam int ROW_W = $clog2(BANK_DEPTH);
  localparam int DATA_W = 32 * LANES;
  localparam int RD_LATENCY = `DBF_SPM_RD_LATENCY;

  word_t mem[BANK_DEPTH][LANES];
  int read_grant_percent = 70;
  int write_grant_percent = 70;
  int read_grants = 0;
  logic [DATA_W-1:0] row_data;
  logic [DATA_W-1:0] read_pipe[RD_LATENCY];
  bit read_pipe_valid[RD_LATENCY];

  // the affine lane map b to (k b + c) mod L, or the plain row
  function automatic int bank_of(bit mode, int k, int c, int lane);
    return mode ? (((k | 1) * lane + c) % LANES) : lane;
  endfunction

  // The test calls this on every rising edge from one of its own blocks. A block
  // of this module would run after the test's blocks and reorder the draws from
  // the seeded random sequence.
  task automatic clock_edge();
    if (unit.m_rd_req_valid && unit.m_rd_req_ready) begin
      for (int b = 0; b < LANES; b++)
      row_data[32*b+:32] = mem[unit.m_rd_req_row][
          bank_of(unit.m_rd_req_mode, int'(unit.m_rd_req_k), int'(unit.m_rd_req_c), b)];
      read_grants++;
    end
    for (int s = RD_LATENCY - 1; s > 0; s--) begin
      read_pipe[s] <= read_pipe[s-1];
      read_pipe_valid[s] <= read_pipe_valid[s-1] && !unit.rst;
    end
    read_pipe[0] <= row_data;
    read_pipe_valid[0] <= unit.m_rd_req_valid && unit.m_rd_req_ready && !unit.rst;
    unit.m_rd_req_ready <= ($urandom_range(1, 100) <= read_grant_percent);
    unit.m_wr_req_ready <= ($urandom_range(1, 100) <= write_grant_percent);
  endtask

  assign unit.s_rd_rsp_valid = read_pipe_valid[RD_LATENCY-1];
  assign unit.s_rd_rsp_data  = read_pipe[RD_LATENCY-1];

  // a row write through the lane map, masked lanes left alone
  task automatic store(input logic [ROW_W-1:0] row, input bit mode, input logic [LOG_L-1:0] k,
                       input logic [LOG_L-1:0] c, input logic [LANES-1:0] mask,
                       input logic [DATA_W-1:0] data);
    for (int b = 0; b < LANES; b++)
      if (mask[b]) mem[row][bank_of(mode, int'(k), int'(c), b)] = data[32*b+:32];
  endtask

endmodule
