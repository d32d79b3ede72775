`include "dbf_defs.vh"

module dbf_xch_send #(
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

    // kept clear-to-send
    output wire [      `DBF_XCH_ID_W-1:0] cts_peer,
    output wire [         `DBF_TAG_W-1:0] cts_tag,
    input  wire                           cts_hit,
    input  wire [`DBF_XCH_RECV_NUM_W-1:0] cts_number,
    output wire                           cts_take,

    // scratchpad reads
    output wire              m_rd_req_valid,
    input  wire              m_rd_req_ready,
    output wire [ ROW_W-1:0] m_rd_req_row,
    input  wire              s_rd_rsp_valid,
    input  wire [DATA_W-1:0] s_rd_rsp_data,

    // data packets
    output wire                       m_pkt_valid,
    input  wire                       m_pkt_ready,
    output wire [`DBF_XCH_DATA_W-1:0] m_pkt_data,
    output wire                       m_pkt_last,
    output wire [  `DBF_XCH_ID_W-1:0] m_pkt_dest,
    output wire [`DBF_XCH_USER_W-1:0] m_pkt_user
);

  localparam BEATS = DATA_W / `DBF_XCH_DATA_W;
  localparam BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam COUNT_W = LOG_L + 1;
  localparam NUM_W = `DBF_XCH_RECV_NUM_W;

  // rows in flight cover the read latency at one beat a row
  localparam ROW_DEPTH = 1 + (`DBF_SPM_RD_LATENCY + 3 + BEATS) / BEATS;
  localparam DEPTH_W = $clog2(ROW_DEPTH + 1);
  localparam [DEPTH_W-1:0] ROW_DEPTH_COUNT = ROW_DEPTH[DEPTH_W-1:0];
  localparam integer LAST_BEAT_INDEX = BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_INDEX[BEAT_W-1:0];
  localparam PAD_W = ROW_W - COUNT_W;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_SEND = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [`DBF_STATUS_W-1:0] status_reg;
  reg [`DBF_STATUS_W-1:0] status_next;
  reg [31:0] timer_reg;
  reg [COUNT_W-1:0] read_count_reg;
  reg [COUNT_W-1:0] sent_count_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg [DEPTH_W-1:0] outstanding_reg;

  reg [`DBF_XCH_ID_W-1:0] peer_reg;
  reg [`DBF_TAG_W-1:0] tag_reg;
  reg [`DBF_LOGN_W-1:0] logn_reg;
  reg [ROW_W-1:0] row_reg;
  reg [COUNT_W-1:0] rows_reg;
  reg [NUM_W-1:0] number_reg;

  wire [`DBF_LOGN_W-1:0] row_shift = start_logn - LOG_L[`DBF_LOGN_W-1:0];
  wire [COUNT_W-1:0] start_rows = {{COUNT_W - 1{1'b0}}, 1'b1} << row_shift;

  // Row buffer in flops. A row array this wide would be inferred as a memory,
  // which the synthesis flow does not take below the macro size.
  localparam PTR_W = $clog2(ROW_DEPTH);
  localparam integer LAST_SLOT_INDEX = ROW_DEPTH - 1;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_SLOT_INDEX[PTR_W-1:0];

  reg [ROW_DEPTH*DATA_W-1:0] buffer_reg;
  reg [PTR_W-1:0] row_write_reg;
  reg [PTR_W-1:0] row_read_reg;
  reg [DEPTH_W-1:0] row_count_reg;

  wire row_valid = row_count_reg != {DEPTH_W{1'b0}};
  wire [DATA_W-1:0] row_data = buffer_reg[row_read_reg*DATA_W+:DATA_W];
  wire row_pop = m_pkt_valid && m_pkt_ready && m_pkt_last;

  always @(posedge clk) begin
    if (rst) begin
      row_write_reg <= {PTR_W{1'b0}};
      row_read_reg  <= {PTR_W{1'b0}};
      row_count_reg <= {DEPTH_W{1'b0}};
    end else begin
      if (s_rd_rsp_valid) begin
        row_write_reg <= (row_write_reg == LAST_SLOT) ? {PTR_W{1'b0}} : row_write_reg + 1'b1;
      end
      if (row_pop) begin
        row_read_reg <= (row_read_reg == LAST_SLOT) ? {PTR_W{1'b0}} : row_read_reg + 1'b1;
      end
      case ({
        s_rd_rsp_valid, row_pop
      })
        2'b10:   row_count_reg <= row_count_reg + 1'b1;
        2'b01:   row_count_reg <= row_count_reg - 1'b1;
        default: row_count_reg <= row_count_reg;
      endcase
    end
  end

  always @(posedge clk) begin
    if (s_rd_rsp_valid) begin
      buffer_reg[row_write_reg*DATA_W+:DATA_W] <= s_rd_rsp_data;
    end
  end

  // reads only while the buffer has room for every row in flight
  wire room = outstanding_reg + row_count_reg < ROW_DEPTH_COUNT;
  wire read_grant = m_rd_req_valid && m_rd_req_ready;

  assign m_rd_req_valid = state_reg == ST_SEND && read_count_reg != rows_reg && room;
  assign m_rd_req_row   = row_reg + {{PAD_W{1'b0}}, read_count_reg};

  // clear-to-send wait
  wire expired = timer_reg >= cfg_timeout;
  wire take = state_reg == ST_WAIT && cts_hit;
  wire last_row_out = row_pop && sent_count_reg == rows_reg - 1'b1;

  always @(*) begin
    state_next  = state_reg;
    status_next = status_reg;
    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          state_next = ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (cts_hit) begin
          state_next = ST_SEND;
        end else if (expired) begin
          state_next  = ST_DONE;
          status_next = `DBF_ST_XCH_TIMEOUT;
        end
      end
      ST_SEND: begin
        if (last_row_out) begin
          state_next  = ST_DONE;
          status_next = `DBF_ST_OK;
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
      read_count_reg  <= {COUNT_W{1'b0}};
      sent_count_reg  <= {COUNT_W{1'b0}};
      beat_reg        <= {BEAT_W{1'b0}};
      outstanding_reg <= {DEPTH_W{1'b0}};
    end else begin
      state_reg  <= state_next;
      status_reg <= status_next;

      if (start) begin
        timer_reg <= 32'd0;
      end else if (state_reg == ST_WAIT && !expired) begin
        timer_reg <= timer_reg + 1'b1;
      end

      if (start) begin
        read_count_reg <= {COUNT_W{1'b0}};
      end else if (read_grant) begin
        read_count_reg <= read_count_reg + 1'b1;
      end

      if (start) begin
        sent_count_reg <= {COUNT_W{1'b0}};
      end else if (row_pop) begin
        sent_count_reg <= sent_count_reg + 1'b1;
      end

      if (m_pkt_valid && m_pkt_ready) begin
        beat_reg <= m_pkt_last ? {BEAT_W{1'b0}} : beat_reg + 1'b1;
      end

      case ({
        read_grant, s_rd_rsp_valid
      })
        2'b10:   outstanding_reg <= outstanding_reg + 1'b1;
        2'b01:   outstanding_reg <= outstanding_reg - 1'b1;
        default: outstanding_reg <= outstanding_reg;
      endcase
    end
  end

  // instruction fields
  always @(posedge clk) begin
    if (start) begin
      peer_reg <= start_peer;
      tag_reg  <= start_tag;
      logn_reg <= start_logn;
      row_reg  <= start_row;
      rows_reg <= start_rows;
    end
    if (take) begin
      number_reg <= cts_number;
    end
  end

  assign cts_peer = peer_reg;
  assign cts_tag  = tag_reg;
  assign cts_take = take;

  // one packet a row
  wire [`DBF_XCH_DATA_W-1:0] beat_data;

  generate
    if (BEATS > 1) begin : g_beats
      assign beat_data = row_data[beat_reg*`DBF_XCH_DATA_W+:`DBF_XCH_DATA_W];
    end else begin : g_one_beat
      assign beat_data = row_data[`DBF_XCH_DATA_W-1:0];
    end
  endgenerate

  assign m_pkt_valid = state_reg == ST_SEND && row_valid;
  assign m_pkt_data = beat_data;
  assign m_pkt_last = beat_reg == LAST_BEAT;
  assign m_pkt_dest = peer_reg;
  assign m_pkt_user = {1'b0, logn_reg, number_reg, tag_reg, `DBF_XK_DATA};

  assign idle = state_reg == ST_IDLE;
  assign finished = state_reg == ST_DONE;
  assign status = status_reg;

endmodule
