`include "dbf_defs.vh"

module dbf_p2u_writer #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter LOG_L = $clog2(LANES),
    parameter ROW_W = $clog2(BANK_DEPTH),
    parameter DATA_W = `DBF_WORD_W * LANES,
    parameter ID_W = 2,
    parameter SHIFT_W = $clog2(LOG_L + 1),
    parameter ROW_TAG_W = ID_W + 2 + LOG_L + 1,
    parameter OUT_DEPTH = 4
) (
    input wire clk,
    input wire rst,

    // last lane stage
    input  wire                 pipe_enable,
    input  wire                 final_valid,
    input  wire [ROW_TAG_W-1:0] final_tag,
    input  wire [   DATA_W-1:0] lane_result,
    output wire                 advance,

    // table entry of the oldest result
    output wire [   ID_W-1:0] out_id,
    output wire [        1:0] out_limb,
    input  wire               out_to_chain,
    input  wire               out_error,
    input  wire [  ROW_W-1:0] out_dst_row,
    input  wire [SHIFT_W-1:0] out_row_shift,
    output wire               out_finished,
    output wire [   ID_W-1:0] chain_id,
    output wire               chain_finished,

    // scratchpad write port
    output wire              m_wr_req_valid,
    input  wire              m_wr_req_ready,
    output wire [ ROW_W-1:0] m_wr_req_row,
    output wire              m_wr_req_mode,
    output wire [ LOG_L-1:0] m_wr_req_k,
    output wire [ LOG_L-1:0] m_wr_req_c,
    output wire [ LANES-1:0] m_wr_req_mask,
    output wire [DATA_W-1:0] m_wr_req_data,

    // chain stream
    output wire              m_chain_valid,
    input  wire              m_chain_ready,
    output wire [DATA_W-1:0] m_chain_data,
    output wire              m_chain_last
);

  localparam OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // the final beat of a cycle reaches the queue one cycle later, with the lanes
  reg push_reg;
  reg [ROW_TAG_W-1:0] push_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      push_reg <= 1'b0;
    end else begin
      push_reg <= final_valid && pipe_enable;
    end
  end

  always @(posedge clk) begin
    push_tag_reg <= final_tag;
  end

  wire out_valid;
  wire out_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // read only by the bound checker
  wire out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROW_TAG_W-1:0] out_tag;
  wire [DATA_W-1:0] out_data;
  wire [OUT_COUNT_W-1:0] out_count;

  // the lanes move only while the queue has room for the beat in flight to it
  assign advance = ({1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, push_reg}) < OUT_DEPTH[OUT_COUNT_W:0];

  dbf_ram_fifo #(
      .WIDTH(ROW_TAG_W + DATA_W),
      .DEPTH(OUT_DEPTH)
  ) u_result_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(push_reg),
      .s_ready(out_in_ready),
      .s_data({push_tag_reg, lane_result}),
      .m_valid(out_valid),
      .m_ready(out_pop),
      .m_data({out_tag, out_data}),
      .count(out_count)
  );

  // results go to the chain, to a buffer, or nowhere after a failure
  wire [LOG_L-1:0] out_row = out_tag[LOG_L:1];
  wire out_last = out_tag[0];
  wire out_drop = out_error && !out_to_chain;
  wire out_write = !out_error && !out_to_chain;
  wire chain_in_ready;
  wire [ROW_W-1:0] out_limb_offset = {{ROW_W - 2{1'b0}}, out_limb} << out_row_shift;

  assign out_id = out_tag[ROW_TAG_W-1-:ID_W];
  assign out_limb = out_tag[LOG_L+2:LOG_L+1];

  assign out_pop = out_valid && (out_drop || (out_to_chain && chain_in_ready)
      || (out_write && m_wr_req_ready));

  assign m_wr_req_valid = out_valid && out_write;
  assign m_wr_req_row = out_dst_row + out_limb_offset + {{ROW_W - LOG_L{1'b0}}, out_row};
  assign m_wr_req_mode = `DBF_SPM_MODE_ROW;
  assign m_wr_req_k = {LOG_L{1'b0}};
  assign m_wr_req_c = {LOG_L{1'b0}};
  assign m_wr_req_mask = {LANES{1'b1}};
  assign m_wr_req_data = out_data;

  // A chained instruction is finished only when its last row leaves the skid
  // buffer. The unit clock can be gated once every instruction is reported, and
  // a row still held would then be taken again in every cycle.
  dbf_wide_skid #(
      .WIDTH(ID_W + DATA_W + 1)
  ) u_chain_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(out_valid && out_to_chain),
      .s_ready(chain_in_ready),
      .s_data({out_id, out_last, out_data}),
      .m_valid(m_chain_valid),
      .m_ready(m_chain_ready),
      .m_data({chain_id, m_chain_last, m_chain_data})
  );

  assign out_finished   = out_pop && out_last && !out_to_chain;
  assign chain_finished = m_chain_valid && m_chain_ready && m_chain_last;

endmodule
