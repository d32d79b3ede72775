`include "dbf_defs.vh"

module dbf_mem_wr #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter INSTR_W = 2,
    parameter ROW_W = $clog2(BANK_DEPTH),
    parameter DATA_W = `DBF_WORD_W * LANES,
    parameter BEATS_PER_ROW = DATA_W / `DBF_AXI_DATA_W
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       s_desc_valid,
    output wire                       s_desc_ready,
    input  wire [    `DBF_ADDR_W-1:0] s_desc_addr,
    input  wire [                3:0] s_desc_len,
    input  wire [          ROW_W-1:0] s_desc_row,
    input  wire [        INSTR_W-1:0] s_desc_instr,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [  `DBF_AXI_ID_W-1:0] m_axi_awid,
    output wire [    `DBF_ADDR_W-1:0] m_axi_awaddr,
    output wire [ `DBF_AXI_LEN_W-1:0] m_axi_awlen,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    output wire [`DBF_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`DBF_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    input  wire                       s_axi_bvalid,
    output wire                       s_axi_bready,
    input  wire [  `DBF_AXI_ID_W-1:0] s_axi_bid,
    input  wire [                1:0] s_axi_bresp,
    output wire                       m_rd_valid,
    input  wire                       m_rd_ready,
    output wire [          ROW_W-1:0] m_rd_row,
    input  wire                       s_rd_rsp_valid,
    input  wire [         DATA_W-1:0] s_rd_rsp_data,
    output wire                       m_burst_done,
    output wire [        INSTR_W-1:0] m_burst_instr,
    output wire                       m_error,
    output wire [        INSTR_W-1:0] m_error_instr,
    output wire [                1:0] m_error_resp
);

  localparam BEAT_W = `DBF_AXI_DATA_W;
  localparam SEG_W = (BEATS_PER_ROW > 1) ? $clog2(BEATS_PER_ROW) : 1;
  localparam LOG_BPR = $clog2(BEATS_PER_ROW);
  localparam LAST_SEG = BEATS_PER_ROW - 1;
  localparam IDS = `DBF_AXI_MAX_WRITES;
  localparam SLOT_W = $clog2(IDS);
  localparam ID_W = `DBF_AXI_ID_W;
  localparam LATENCY = `DBF_SPM_RD_LATENCY;
  // A 64-byte row drains in one beat, so a row is kept for each cycle from a
  // row read to the pop of its buffer, which is the read latency and three.
  localparam ROW_BUFFERS = (BEATS_PER_ROW > 1) ? 2 : LATENCY + 3;
  localparam BUF_COUNT_W = $clog2(ROW_BUFFERS + 1);
  localparam AW_W = `DBF_ADDR_W + 4 + INSTR_W;
  localparam WALK_W = ROW_W + 4;

  // descriptors split into address and row-read queues
  wire                   aw_q_valid;
  wire                   aw_q_ready;
  wire                   aw_q_pop;
  wire [`DBF_ADDR_W-1:0] aw_q_addr;
  wire [            3:0] aw_q_len;
  wire [    INSTR_W-1:0] aw_q_instr;
  wire [            2:0] aw_q_count;
  wire                   walk_valid;
  wire                   walk_ready;
  wire                   walk_pop;
  wire [      ROW_W-1:0] walk_row;
  wire [            3:0] walk_len;
  wire [            2:0] walk_q_count;

  assign s_desc_ready = aw_q_ready && walk_ready;

  dbf_fifo #(
      .WIDTH(AW_W),
      .DEPTH(4)
  ) u_aw_q (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_desc_valid && walk_ready),
      .s_ready(aw_q_ready),
      .s_data ({s_desc_addr, s_desc_len, s_desc_instr}),
      .m_valid(aw_q_valid),
      .m_ready(aw_q_pop),
      .m_data ({aw_q_addr, aw_q_len, aw_q_instr}),
      .count  (aw_q_count)
  );

  dbf_fifo #(
      .WIDTH(WALK_W),
      .DEPTH(4)
  ) u_walk_q (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_desc_valid && aw_q_ready),
      .s_ready(walk_ready),
      .s_data ({s_desc_row, s_desc_len}),
      .m_valid(walk_valid),
      .m_ready(walk_pop),
      .m_data ({walk_row, walk_len}),
      .count  (walk_q_count)
  );

  // write id allocation
  reg     [        IDS-1:0] id_free_reg;
  reg     [     SLOT_W-1:0] free_slot;
  reg                       free_any;
  reg     [    INSTR_W-1:0] slot_instr_reg[0:IDS-1];
  reg                       aw_valid_reg;
  reg     [     SLOT_W-1:0] aw_slot_reg;
  reg     [`DBF_ADDR_W-1:0] aw_addr_reg;
  reg     [            3:0] aw_len_reg;
  integer                   i;

  always @(*) begin
    free_slot = {SLOT_W{1'b0}};
    free_any  = 1'b0;
    for (i = IDS - 1; i >= 0; i = i - 1) begin
      if (id_free_reg[i]) begin
        free_slot = i[SLOT_W-1:0];
        free_any  = 1'b1;
      end
    end
  end

  wire aw_load = aw_q_valid && free_any && (!aw_valid_reg || m_axi_awready);
  wire [SLOT_W-1:0] b_slot = s_axi_bid[SLOT_W-1:0];
  wire b_fire = s_axi_bvalid && s_axi_bready;
  assign aw_q_pop = aw_load;

  always @(posedge clk) begin
    if (rst) begin
      aw_valid_reg <= 1'b0;
      id_free_reg  <= {IDS{1'b1}};
    end else begin
      if (aw_load) begin
        aw_valid_reg <= 1'b1;
      end else if (m_axi_awready) begin
        aw_valid_reg <= 1'b0;
      end
      if (aw_load) begin
        id_free_reg[free_slot] <= 1'b0;
      end
      if (b_fire) begin
        id_free_reg[b_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      aw_slot_reg <= free_slot;
      aw_addr_reg <= aw_q_addr;
      aw_len_reg <= aw_q_len;
      slot_instr_reg[free_slot] <= aw_q_instr;
    end
  end

  // b responses
  reg               bready_reg;
  reg               done_reg;
  reg [INSTR_W-1:0] done_instr_reg;
  reg               error_reg;
  reg [        1:0] error_resp_reg;

  always @(posedge clk) begin
    if (rst) begin
      bready_reg <= 1'b0;
      done_reg   <= 1'b0;
      error_reg  <= 1'b0;
    end else begin
      bready_reg <= 1'b1;
      done_reg   <= b_fire;
      error_reg  <= b_fire && s_axi_bresp[1];
    end
  end

  always @(posedge clk) begin
    if (b_fire) begin
      done_instr_reg <= slot_instr_reg[b_slot];
      error_resp_reg <= s_axi_bresp;
    end
  end

  // scratchpad row reads, with room reserved for every read in flight
  reg  [            3:0] walk_count_reg;
  reg  [BUF_COUNT_W-1:0] in_flight_reg;
  reg  [    LATENCY-1:0] pipe_valid_reg;
  reg  [    LATENCY-1:0] pipe_last_reg;
  wire [BUF_COUNT_W-1:0] row_count;
  wire [            7:0] walk_rows = {4'd0, walk_len} >> LOG_BPR;
  wire [            3:0] walk_last = walk_rows[3:0];
  wire                   walk_end = (walk_count_reg == walk_last);
  wire [  BUF_COUNT_W:0] reserved = {1'b0, in_flight_reg} + {1'b0, row_count};
  wire                   room = (reserved < ROW_BUFFERS[BUF_COUNT_W:0]);
  wire                   rd_fire = m_rd_valid && m_rd_ready;
  wire                   rsp_arrive = pipe_valid_reg[LATENCY-1];

  assign m_rd_valid = walk_valid && room;
  assign m_rd_row   = walk_row + {{(ROW_W - 4) {1'b0}}, walk_count_reg};
  assign walk_pop   = rd_fire && walk_end;

  always @(posedge clk) begin
    if (rst) begin
      walk_count_reg <= 4'd0;
      in_flight_reg  <= {BUF_COUNT_W{1'b0}};
      pipe_valid_reg <= {LATENCY{1'b0}};
    end else begin
      if (walk_pop) begin
        walk_count_reg <= 4'd0;
      end else if (rd_fire) begin
        walk_count_reg <= walk_count_reg + 4'd1;
      end
      in_flight_reg <= in_flight_reg + {{(BUF_COUNT_W - 1) {1'b0}}, rd_fire}
          - {{(BUF_COUNT_W - 1) {1'b0}}, rsp_arrive};
      pipe_valid_reg <= {pipe_valid_reg[LATENCY-2:0], rd_fire};
    end
  end

  always @(posedge clk) begin
    pipe_last_reg <= {pipe_last_reg[LATENCY-2:0], walk_end};
  end

  // row buffers
  wire                   row_valid;
  wire                   row_pop;
  wire [     DATA_W-1:0] row_data;
  wire                   row_last;
  wire                   row_ready;
  wire                   last_valid;
  wire                   last_ready;
  wire [BUF_COUNT_W-1:0] last_count;

  // Rows go to a RAM and their last flags to flops beside it, which keeps the
  // RAM one row wide. The RAM shows a row two cycles after its read data.
  dbf_ram_fifo #(
      .WIDTH  (DATA_W),
      .DEPTH  (ROW_BUFFERS),
      .COUNT_W(BUF_COUNT_W)
  ) u_rows (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rsp_arrive && s_rd_rsp_valid),
      .s_ready(row_ready),
      .s_data (s_rd_rsp_data),
      .m_valid(row_valid),
      .m_ready(row_pop),
      .m_data (row_data),
      .count  (row_count)
  );

  dbf_fifo #(
      .WIDTH  (1),
      .DEPTH  (ROW_BUFFERS),
      .COUNT_W(BUF_COUNT_W)
  ) u_row_last (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rsp_arrive && s_rd_rsp_valid && row_ready),
      .s_ready(last_ready),
      .s_data (pipe_last_reg[LATENCY-1]),
      .m_valid(last_valid),
      .m_ready(row_pop),
      .m_data (row_last),
      .count  (last_count)
  );

  // w beats
  reg                  w_valid_reg;
  reg     [BEAT_W-1:0] w_data_reg;
  reg                  w_last_reg;
  reg     [ SEG_W-1:0] seg_reg;
  reg     [BEAT_W-1:0] seg_data;
  integer              s;

  wire                 w_load = row_valid && (!w_valid_reg || m_axi_wready);
  wire                 seg_end = (seg_reg == LAST_SEG[SEG_W-1:0]);
  assign row_pop = w_load && seg_end;

  always @(*) begin
    seg_data = row_data[BEAT_W-1:0];
    for (s = 0; s < BEATS_PER_ROW; s = s + 1) begin
      if (seg_reg == s[SEG_W-1:0]) begin
        seg_data = row_data[s*BEAT_W+:BEAT_W];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      w_valid_reg <= 1'b0;
      seg_reg <= {SEG_W{1'b0}};
    end else begin
      if (w_load) begin
        w_valid_reg <= 1'b1;
        seg_reg <= seg_end ? {SEG_W{1'b0}} : seg_reg + 1'b1;
      end else if (m_axi_wready) begin
        w_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      w_data_reg <= seg_data;
      w_last_reg <= row_last && seg_end;
    end
  end

  assign m_axi_awvalid = aw_valid_reg;
  assign m_axi_awid = {{(ID_W - SLOT_W) {1'b0}}, aw_slot_reg};
  assign m_axi_awaddr = aw_addr_reg;
  assign m_axi_awlen = {{(`DBF_AXI_LEN_W - 4) {1'b0}}, aw_len_reg};
  assign m_axi_wvalid = w_valid_reg;
  assign m_axi_wdata = w_data_reg;
  assign m_axi_wstrb = {`DBF_AXI_STRB_W{1'b1}};
  assign m_axi_wlast = w_last_reg;
  assign s_axi_bready = bready_reg;
  assign m_burst_done = done_reg;
  assign m_burst_instr = done_instr_reg;
  assign m_error = error_reg;
  assign m_error_instr = done_instr_reg;
  assign m_error_resp = error_resp_reg;

  wire unused_wr = &{
    walk_rows[7:4],
    aw_q_count,
    walk_q_count,
    row_ready,
    last_valid,
    last_ready,
    last_count,
    s_axi_bid[ID_W-1:SLOT_W]
  };

endmodule
