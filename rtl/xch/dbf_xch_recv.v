`include "dbf_defs.vh"

module dbf_xch_recv #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter LOG_L = $clog2(LANES),
    parameter ROW_W = $clog2(BANK_DEPTH),
    parameter DATA_W = `DBF_WORD_W * LANES
) (
    input wire clk,
    input wire rst,

    input wire                     start,
    input wire [`DBF_XCH_ID_W-1:0] start_peer,
    input wire [   `DBF_TAG_W-1:0] start_tag,
    input wire [  `DBF_LOGN_W-1:0] start_logn,
    input wire [        ROW_W-1:0] start_row,
    input wire [             31:0] cfg_timeout,

    output wire                     idle,
    output wire                     finished,
    output wire [`DBF_STATUS_W-1:0] status,
    input  wire                     retire,

    // receive number
    input  wire [`DBF_XCH_RECV_NUM_W-1:0] recv_number,
    output wire                           recv_number_step,

    // clear-to-send packet
    output wire                       m_cts_valid,
    input  wire                       m_cts_ready,
    output wire [  `DBF_XCH_ID_W-1:0] m_cts_dest,
    output wire [`DBF_XCH_USER_W-1:0] m_cts_user,

    // packets for this cluster
    input  wire                       s_local_tvalid,
    output wire                       s_local_tready,
    input  wire [`DBF_XCH_DATA_W-1:0] s_local_tdata,
    input  wire                       s_local_tlast,
    input  wire [  `DBF_XCH_ID_W-1:0] s_local_tid,
    input  wire [`DBF_XCH_USER_W-1:0] s_local_tuser,

    // scratchpad writes
    output wire              m_wr_req_valid,
    input  wire              m_wr_req_ready,
    output wire [ ROW_W-1:0] m_wr_req_row,
    output wire [DATA_W-1:0] m_wr_req_data
);

  localparam BEATS = DATA_W / `DBF_XCH_DATA_W;
  localparam BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam COUNT_W = LOG_L + 1;
  localparam NUM_W = `DBF_XCH_RECV_NUM_W;
  localparam integer LAST_BEAT_INDEX = BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[BEAT_W-1:0];
  localparam PAD_W = ROW_W - COUNT_W;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_POST = 3'd1;
  localparam [2:0] ST_WAIT = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [`DBF_STATUS_W-1:0] status_reg;
  reg [`DBF_STATUS_W-1:0] status_next;
  reg [31:0] timer_reg;
  reg [COUNT_W-1:0] row_count_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg write_valid_reg;
  reg [ROW_W-1:0] write_row_reg;
  reg [DATA_W-1:0] write_data_reg;

  reg [`DBF_XCH_ID_W-1:0] peer_reg;
  reg [`DBF_TAG_W-1:0] tag_reg;
  reg [`DBF_LOGN_W-1:0] logn_reg;
  reg [ROW_W-1:0] row_reg;
  reg [COUNT_W-1:0] rows_reg;
  reg [NUM_W-1:0] number_reg;

  wire [`DBF_LOGN_W-1:0] row_shift = start_logn - LOG_L[`DBF_LOGN_W-1:0];
  wire [COUNT_W-1:0] start_rows = {{COUNT_W - 1{1'b0}}, 1'b1} << row_shift;

  // match against the posted receive
  wire is_data = s_local_tuser[`DBF_XU_KIND] == `DBF_XK_DATA;
  wire same_source = s_local_tid == peer_reg;
  wire same_tag = s_local_tuser[`DBF_XU_XTAG] == tag_reg;
  wire same_number = s_local_tuser[`DBF_XU_RECV_NUM] == number_reg;
  wire match = state_reg == ST_WAIT && s_local_tvalid && is_data && same_source && same_tag
      && same_number;
  wire write_free = !write_valid_reg || m_wr_req_ready;
  wire row_end = beat_reg == LAST_BEAT;
  wire bad_logn = s_local_tuser[`DBF_XU_LOGN] != logn_reg;
  wire bad_last = s_local_tlast != row_end;
  wire bad_cut = s_local_tuser[`DBF_XU_CUT];

  // a beat that is not matched is discarded at once
  assign s_local_tready = !match || write_free;

  wire accept = match && write_free;
  wire protocol_error = accept && (bad_logn || bad_last || bad_cut);
  wire row_done = accept && !protocol_error && row_end;
  wire last_row = row_count_reg == rows_reg - 1'b1;
  wire expired = timer_reg >= cfg_timeout;

  always @(*) begin
    state_next  = state_reg;
    status_next = status_reg;
    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          state_next = ST_POST;
        end
      end
      ST_POST: begin
        if (m_cts_ready) begin
          state_next = ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (protocol_error) begin
          state_next  = ST_DRAIN;
          status_next = `DBF_ST_XCH_PROTOCOL;
        end else if (row_done && last_row) begin
          state_next  = ST_DRAIN;
          status_next = `DBF_ST_OK;
        end else if (!accept && !write_valid_reg && expired) begin
          state_next  = ST_DONE;
          status_next = `DBF_ST_XCH_TIMEOUT;
        end
      end
      ST_DRAIN: begin
        if (write_free) begin
          state_next = ST_DONE;
        end
      end
      default: begin
        if (retire) begin
          state_next = ST_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg       <= ST_IDLE;
      status_reg      <= `DBF_ST_OK;
      timer_reg       <= 32'd0;
      row_count_reg   <= {COUNT_W{1'b0}};
      beat_reg        <= {BEAT_W{1'b0}};
      write_valid_reg <= 1'b0;
    end else begin
      state_reg  <= state_next;
      status_reg <= status_next;

      if (state_reg != ST_WAIT || accept) begin
        timer_reg <= 32'd0;
      end else if (!expired) begin
        timer_reg <= timer_reg + 1'b1;
      end

      if (start) begin
        row_count_reg <= {COUNT_W{1'b0}};
        beat_reg      <= {BEAT_W{1'b0}};
      end else if (accept) begin
        beat_reg <= row_end ? {BEAT_W{1'b0}} : beat_reg + 1'b1;
        if (row_done) begin
          row_count_reg <= row_count_reg + 1'b1;
        end
      end

      if (row_done) begin
        write_valid_reg <= 1'b1;
      end else if (m_wr_req_ready) begin
        write_valid_reg <= 1'b0;
      end
    end
  end

  // instruction fields and row assembly
  always @(posedge clk) begin
    if (start) begin
      peer_reg   <= start_peer;
      tag_reg    <= start_tag;
      logn_reg   <= start_logn;
      row_reg    <= start_row;
      rows_reg   <= start_rows;
      number_reg <= recv_number + 1'b1;
    end
    if (row_done) begin
      write_row_reg <= row_reg + {{PAD_W{1'b0}}, row_count_reg};
    end
  end

  generate
    if (BEATS > 1) begin : g_beats
      always @(posedge clk) begin
        if (accept) begin
          write_data_reg[beat_reg*`DBF_XCH_DATA_W+:`DBF_XCH_DATA_W] <= s_local_tdata;
        end
      end
    end else begin : g_one_beat
      always @(posedge clk) begin
        if (accept) begin
          write_data_reg <= s_local_tdata;
        end
      end
    end
  endgenerate

  assign recv_number_step = start;

  assign m_cts_valid = state_reg == ST_POST;
  assign m_cts_dest = peer_reg;
  assign m_cts_user = {6'd0, number_reg, tag_reg, `DBF_XK_CTS};

  assign m_wr_req_valid = write_valid_reg;
  assign m_wr_req_row = write_row_reg;
  assign m_wr_req_data = write_data_reg;

  assign idle = state_reg == ST_IDLE;
  assign finished = state_reg == ST_DONE;
  assign status = status_reg;

endmodule
