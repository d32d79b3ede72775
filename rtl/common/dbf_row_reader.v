`include "dbf_defs.vh"

module dbf_row_reader #(
    parameter ROW_W   = 15,
    parameter LOG_L   = 8,
    parameter TAG_W   = 8,
    parameter CREDITS = `DBF_SPM_RD_LATENCY + 4
) (
    input wire clk,
    input wire rst,

    // next read from the sequencer
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [ROW_W-1:0] s_row,
    input  wire             s_mode,
    input  wire [LOG_L-1:0] s_k,
    input  wire [LOG_L-1:0] s_c,
    input  wire             s_boost,
    input  wire [TAG_W-1:0] s_tag,

    // credits for the entries of the queue behind the reads
    input  wire credit_take,
    input  wire credit_return,
    output wire credit_free,
    output wire quiet,

    // scratchpad read request
    output wire             m_rd_req_valid,
    input  wire             m_rd_req_ready,
    output wire [ROW_W-1:0] m_rd_req_row,
    output wire             m_rd_req_mode,
    output wire [LOG_L-1:0] m_rd_req_k,
    output wire [LOG_L-1:0] m_rd_req_c,
    output wire             m_rd_req_boost,

    // tags of the returning data, the early one a cycle ahead of it
    output wire             early_valid,
    output wire [TAG_W-1:0] early_tag,
    output wire             rsp_valid,
    output wire [TAG_W-1:0] rsp_tag
);

  localparam RD_LATENCY = `DBF_SPM_RD_LATENCY;
  localparam CREDIT_W = $clog2(CREDITS + 1);

  integer i;

  // request register, held until granted
  reg request_valid_reg;
  reg [ROW_W-1:0] request_row_reg;
  reg request_mode_reg;
  reg [LOG_L-1:0] request_k_reg;
  reg [LOG_L-1:0] request_c_reg;
  reg request_boost_reg;
  reg [TAG_W-1:0] request_tag_reg;
  reg [CREDIT_W-1:0] credit_reg;
  reg [RD_LATENCY-1:0] tag_valid_reg;
  reg [TAG_W-1:0] tag_reg[0:RD_LATENCY-1];

  wire request_free = !request_valid_reg || m_rd_req_ready;
  wire request_load = s_valid && s_ready;
  wire read_granted = request_valid_reg && m_rd_req_ready;

  assign credit_free = (credit_reg != CREDITS[CREDIT_W-1:0]);
  assign s_ready = request_free && credit_free;
  assign quiet = !request_valid_reg && (tag_valid_reg == {RD_LATENCY{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      request_valid_reg <= 1'b0;
      credit_reg <= {CREDIT_W{1'b0}};
    end else begin
      if (request_load) begin
        request_valid_reg <= 1'b1;
      end else if (m_rd_req_ready) begin
        request_valid_reg <= 1'b0;
      end
      credit_reg <= credit_reg + {{CREDIT_W - 1{1'b0}}, request_load || credit_take}
          - {{CREDIT_W - 1{1'b0}}, credit_return};
    end
  end

  always @(posedge clk) begin
    if (request_load) begin
      request_row_reg <= s_row;
      request_mode_reg <= s_mode;
      request_k_reg <= s_k;
      request_c_reg <= s_c;
      request_boost_reg <= s_boost;
      request_tag_reg <= s_tag;
    end
  end

  assign m_rd_req_valid = request_valid_reg;
  assign m_rd_req_row = request_row_reg;
  assign m_rd_req_mode = request_mode_reg;
  assign m_rd_req_k = request_k_reg;
  assign m_rd_req_c = request_c_reg;
  assign m_rd_req_boost = request_boost_reg;

  // tags, matched to the data by the fixed read latency
  always @(posedge clk) begin
    if (rst) begin
      tag_valid_reg <= {RD_LATENCY{1'b0}};
    end else begin
      tag_valid_reg <= {tag_valid_reg[RD_LATENCY-2:0], read_granted};
    end
  end

  always @(posedge clk) begin
    tag_reg[0] <= request_tag_reg;
    for (i = 1; i < RD_LATENCY; i = i + 1) begin
      tag_reg[i] <= tag_reg[i-1];
    end
  end

  assign early_valid = tag_valid_reg[RD_LATENCY-2];
  assign early_tag = tag_reg[RD_LATENCY-2];
  assign rsp_valid = tag_valid_reg[RD_LATENCY-1];
  assign rsp_tag = tag_reg[RD_LATENCY-1];

endmodule
