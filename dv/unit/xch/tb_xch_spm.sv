`include "dbf_defs.vh"

module tb_xch_spm #(
    parameter int LANES  = 16,
    parameter int ROW_W  = 8,
    parameter int DATA_W = 32 * LANES
) (
    input  logic              clk,
    input  logic              rst,
    input  logic              rd_req_valid,
    output logic              rd_req_ready,
    input  logic [ ROW_W-1:0] rd_req_row,
    output logic              rd_rsp_valid,
    output logic [DATA_W-1:0] rd_rsp_data,
    input  logic              wr_req_valid,
    output logic              wr_req_ready,
    input  logic [ ROW_W-1:0] wr_req_row,
    input  logic [DATA_W-1:0] wr_req_data
);

  localparam int RD_LATENCY = `DBF_SPM_RD_LATENCY;

  logic [DATA_W-1:0] mem[int];
  int writes[int];
  int unsigned read_pct = 100;
  int unsigned write_pct = 100;
  longint unsigned write_count;

  logic [RD_LATENCY-1:0] pipe_valid;
  logic [DATA_W-1:0] pipe_data[RD_LATENCY];

  function automatic logic [DATA_W-1:0] peek(int row);
    return mem.exists(row) ? mem[row] : 'x;
  endfunction

  function automatic int writes_in(int first, int count);
    int n = 0;
    for (int r = first; r < first + count; r++) if (writes.exists(r)) n += writes[r];
    return n;
  endfunction

  // grants are random and independent of the request, as the arbiter's are
  always @(posedge clk) begin
    rd_req_ready <= ($urandom() % 100) < read_pct;
    wr_req_ready <= ($urandom() % 100) < write_pct;
  end

  always @(posedge clk) begin
    if (rst) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid   <= {pipe_valid[RD_LATENCY-2:0], rd_req_valid && rd_req_ready};
      pipe_data[0] <= peek(int'(rd_req_row));
      for (int i = 1; i < RD_LATENCY; i++) pipe_data[i] <= pipe_data[i-1];
      if (wr_req_valid && wr_req_ready) begin
        mem[int'(wr_req_row)] = wr_req_data;
        writes[int'(wr_req_row)] = writes.exists(int'(wr_req_row)) ? writes[int'(wr_req_row)] + 1 :
            1;
        write_count++;
      end
    end
  end

  assign rd_rsp_valid = pipe_valid[RD_LATENCY-1];
  assign rd_rsp_data  = pipe_data[RD_LATENCY-1];

endmodule
