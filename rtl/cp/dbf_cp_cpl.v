`include "dbf_defs.vh"

module dbf_cp_cpl (
    input wire clk,
    input wire rst,
    input wire retained_rst,

    input wire [      `DBF_ADDR_W-1:0] cfg_cpl_base,
    input wire [                  4:0] cfg_cpl_size,
    input wire [`DBF_RING_INDEX_W-1:0] cfg_cpl_head,
    input wire                         cfg_cpl_size_write,

    input  wire                         rec_valid,
    input  wire [       `DBF_TAG_W-1:0] rec_tag,
    input  wire [                  1:0] rec_ring,
    input  wire [    `DBF_STATUS_W-1:0] rec_status,
    input  wire [`DBF_RING_INDEX_W-1:0] rec_index,
    input  wire [        `DBF_OP_W-1:0] rec_opcode,
    input  wire [                 31:0] rec_seq,
    output wire [                  1:0] room,

    output wire                   m_cpl_req_valid,
    input  wire                   m_cpl_req_ready,
    output wire [`DBF_ADDR_W-1:0] m_cpl_req_addr,
    output wire [ `DBF_CPL_W-1:0] m_cpl_req_data,
    input  wire                   s_cpl_rsp_valid,
    input  wire [            1:0] s_cpl_rsp_resp,

    output wire [`DBF_RING_INDEX_W-1:0] cpl_tail,
    output wire                         evt_cpl_written,
    output wire                         evt_cpl_error,
    output wire [                  1:0] evt_cpl_error_resp,
    output wire [      `DBF_ADDR_W-1:0] evt_cpl_error_addr,
    output wire                         cpl_idle
);

  localparam IDX_W = `DBF_RING_INDEX_W;
  localparam REQ_W = `DBF_ADDR_W + `DBF_CPL_W;
  localparam REQ_DEPTH = 4;
  localparam OUTSTANDING = 16;

  // retained ring position, moved only outside reset because the record
  // strobe comes from the window, which is not reset yet at the first edge
  // after power returns
  reg [IDX_W-1:0] tail_reg;
  reg phase_reg;

  wire [IDX_W-1:0] mask = (cfg_cpl_size >= 5'd16) ? {IDX_W{1'b1}} : ~({IDX_W{1'b1}} << cfg_cpl_size);
  wire [IDX_W-1:0] tail_step = (tail_reg + 1'b1) & mask;
  wire [IDX_W-1:0] free = (cfg_cpl_head - tail_reg - 1'b1) & mask;

  always @(posedge clk) begin
    if (retained_rst || cfg_cpl_size_write) begin
      tail_reg  <= {IDX_W{1'b0}};
      phase_reg <= 1'b1;
    end else if (rec_valid && !rst) begin
      tail_reg <= tail_step;
      if (tail_step == {IDX_W{1'b0}}) begin
        phase_reg <= !phase_reg;
      end
    end
  end

  // record format
  reg [`DBF_CPL_W-1:0] record;

  always @(*) begin
    record = {`DBF_CPL_W{1'b0}};
    record[`DBF_C_TAG] = rec_tag;
    record[`DBF_C_RING] = rec_ring;
    record[`DBF_C_STATUS] = rec_status;
    record[`DBF_C_INDEX] = rec_index;
    record[`DBF_C_OPCODE] = rec_opcode;
    record[`DBF_C_PHASE] = phase_reg;
    record[`DBF_C_SEQ] = rec_seq;
  end

  wire [`DBF_ADDR_W-1:0] record_addr = cfg_cpl_base + {{(`DBF_ADDR_W - IDX_W - 4) {1'b0}}, tail_reg, 4'd0};

  wire req_valid;
  wire req_ready_unused;
  wire [REQ_W-1:0] req_data;
  wire [2:0] req_count;
  wire wait_ready;
  wire wait_valid;
  wire [`DBF_ADDR_W-1:0] wait_addr;
  wire [4:0] wait_count_unused;

  dbf_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(REQ_DEPTH)
  ) u_request (
      .clk(clk),
      .rst(rst),
      .s_valid(rec_valid),
      .s_ready(req_ready_unused),
      .s_data({record_addr, record}),
      .m_valid(req_valid),
      .m_ready(m_cpl_req_ready && wait_ready),
      .m_data(req_data),
      .count(req_count)
  );

  // addresses of writes still owed a response
  dbf_fifo #(
      .WIDTH(`DBF_ADDR_W),
      .DEPTH(OUTSTANDING)
  ) u_wait (
      .clk(clk),
      .rst(rst),
      .s_valid(req_valid && m_cpl_req_ready),
      .s_ready(wait_ready),
      .s_data(req_data[REQ_W-1-:`DBF_ADDR_W]),
      .m_valid(wait_valid),
      .m_ready(s_cpl_rsp_valid),
      .m_data(wait_addr),
      .count(wait_count_unused)
  );

  assign m_cpl_req_valid = req_valid && wait_ready;
  assign m_cpl_req_addr  = req_data[REQ_W-1-:`DBF_ADDR_W];
  assign m_cpl_req_data  = req_data[`DBF_CPL_W-1:0];

  // response events
  reg written_reg;
  reg error_reg;
  reg [1:0] error_resp_reg;
  reg [`DBF_ADDR_W-1:0] error_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      written_reg <= 1'b0;
      error_reg   <= 1'b0;
    end else begin
      written_reg <= s_cpl_rsp_valid;
      error_reg   <= s_cpl_rsp_valid && s_cpl_rsp_resp[1];
    end
  end

  always @(posedge clk) begin
    if (s_cpl_rsp_valid) begin
      error_resp_reg <= s_cpl_rsp_resp;
      error_addr_reg <= wait_addr;
    end
  end

  wire [2:0] queue_free = REQ_DEPTH[2:0] - req_count;

  assign room = (free == {IDX_W{1'b0}} || queue_free == 3'd0) ? 2'd0
      : (free == {{(IDX_W - 1) {1'b0}}, 1'b1} || queue_free == 3'd1) ? 2'd1 : 2'd2;
  assign cpl_tail = tail_reg;
  assign evt_cpl_written = written_reg;
  assign evt_cpl_error = error_reg;
  assign evt_cpl_error_resp = error_resp_reg;
  assign evt_cpl_error_addr = error_addr_reg;
  assign cpl_idle = !req_valid && !wait_valid && !written_reg;

endmodule
