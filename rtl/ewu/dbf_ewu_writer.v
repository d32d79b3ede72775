`include "dbf_defs.vh"

module dbf_ewu_writer #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter LOG_L = $clog2(LANES),
    parameter ROW_W = $clog2(BANK_DEPTH),
    parameter DATA_W = `DBF_WORD_W * LANES,
    parameter ID_W = 3,
    parameter PIPE_STAGES = 1 + `DBF_BARRETT_LATENCY,
    parameter OUT_DEPTH = 4
) (
    input wire clk,
    input wire rst,

    // row tags, carried beside the lanes
    input  wire              pipe_enable,
    input  wire [  ID_W-1:0] fire_id,
    input  wire [ LOG_L-1:0] fire_row,
    input  wire              fire_beat,
    input  wire              fire_last,
    input  wire              final_valid,
    input  wire [DATA_W-1:0] lane_result,
    output wire              advance,
    input  wire              second_beat_fire,

    // table entry of the oldest result
    output wire [ ID_W-1:0] out_id,
    input  wire             out_two_beats,
    input  wire             out_to_chain,
    input  wire             out_error,
    input  wire [ROW_W-1:0] out_base0,
    input  wire [ROW_W-1:0] out_base1,
    output wire             out_finished,
    output wire [ ID_W-1:0] chain_id,
    output wire             chain_finished,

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

  localparam OUT_W = ID_W + LOG_L + 2 + DATA_W;
  localparam OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam FINAL_STAGE = PIPE_STAGES - 1;
  localparam AHEAD_W = $clog2(PIPE_STAGES + OUT_DEPTH + 2);

  integer i;

  // tags of the rows in the lane stages
  reg [ID_W-1:0] stage_id_reg[0:PIPE_STAGES-1];
  reg [LOG_L-1:0] stage_row_reg[0:PIPE_STAGES-1];
  reg stage_beat_reg[0:PIPE_STAGES-1];
  reg stage_last_reg[0:PIPE_STAGES-1];

  always @(posedge clk) begin
    if (pipe_enable) begin
      stage_id_reg[0]   <= fire_id;
      stage_row_reg[0]  <= fire_row;
      stage_beat_reg[0] <= fire_beat;
      stage_last_reg[0] <= fire_last;
      for (i = 1; i < PIPE_STAGES; i = i + 1) begin
        stage_id_reg[i]   <= stage_id_reg[i-1];
        stage_row_reg[i]  <= stage_row_reg[i-1];
        stage_beat_reg[i] <= stage_beat_reg[i-1];
        stage_last_reg[i] <= stage_last_reg[i-1];
      end
    end
  end

  // the final row of a cycle reaches the queue one cycle later, with the lanes
  reg push_reg;
  reg [ID_W-1:0] push_id_reg;
  reg [LOG_L-1:0] push_row_reg;
  reg push_beat_reg;
  reg push_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      push_reg <= 1'b0;
    end else begin
      push_reg <= final_valid && pipe_enable;
    end
  end

  always @(posedge clk) begin
    push_id_reg   <= stage_id_reg[FINAL_STAGE];
    push_row_reg  <= stage_row_reg[FINAL_STAGE];
    push_beat_reg <= stage_beat_reg[FINAL_STAGE];
    push_last_reg <= stage_last_reg[FINAL_STAGE];
  end

  wire out_queued;
  wire out_valid;
  wire out_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // read only by the bound checker
  wire out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LOG_L-1:0] out_row;
  wire out_beat;
  wire out_last;
  wire [DATA_W-1:0] out_data;
  wire [OUT_COUNT_W-1:0] out_count;

  // the lanes move only while the queue has room for the row in flight to it
  assign advance = ({1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, push_reg}) < OUT_DEPTH[OUT_COUNT_W:0];

  dbf_ram_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_result_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(push_reg),
      .s_ready(out_in_ready),
      .s_data({push_id_reg, push_row_reg, push_beat_reg, push_last_reg, lane_result}),
      .m_valid(out_queued),
      .m_ready(out_pop),
      .m_data({out_id, out_row, out_beat, out_last, out_data}),
      .count(out_count)
  );

  // A first-beat KSIP row leaves only once its second beat has fired. That beat
  // needs c, so a DST0 row that is also SRC2 is never written before its own
  // read of c is granted. Beats fire and rows leave in order, so a count of
  // second beats not yet matched by a written first beat is enough.
  reg [AHEAD_W-1:0] second_ahead_reg;
  wire first_beat_out = out_queued && out_two_beats && !out_beat;
  wire first_beat_pop = out_pop && out_two_beats && !out_beat;

  assign out_valid = out_queued && !(first_beat_out && (second_ahead_reg == {AHEAD_W{1'b0}}));

  always @(posedge clk) begin
    if (rst) begin
      second_ahead_reg <= {AHEAD_W{1'b0}};
    end else begin
      second_ahead_reg <= second_ahead_reg + {{AHEAD_W - 1{1'b0}}, second_beat_fire}
          - {{AHEAD_W - 1{1'b0}}, first_beat_pop};
    end
  end

  // results go to the chain, to a buffer, or nowhere after a failure
  wire out_drop = out_error && !out_to_chain;
  wire out_write = !out_error && !out_to_chain;
  wire chain_in_ready;
  wire [ROW_W-1:0] out_base = out_beat ? out_base1 : out_base0;

  assign out_pop = out_valid && (out_drop || (out_to_chain && chain_in_ready)
      || (out_write && m_wr_req_ready));

  assign m_wr_req_valid = out_valid && out_write;
  assign m_wr_req_row = out_base + {{ROW_W - LOG_L{1'b0}}, out_row};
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
