`include "dbf_defs.vh"

module dbf_msa_feed #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter ARRAY_ROWS = `DBF_ARRAY_ROWS_FULL,
    parameter ARRAY_COLS = `DBF_ARRAY_COLS_FULL,
    parameter ROWREG_DEPTH = `DBF_ROWREG_DEPTH_FULL,
    parameter LOG_L = $clog2(LANES),
    parameter ROW_W = $clog2(BANK_DEPTH),
    parameter DATA_W = `DBF_WORD_W * LANES,
    parameter ID_W = 3,
    parameter K_W = 13,
    parameter M_W = 16,
    parameter SHIFT_W = 4,
    parameter WORD_ADDR_W = $clog2(ROWREG_DEPTH),
    parameter VALID_W = $clog2(ARRAY_ROWS) + 1,
    parameter FEED_DEPTH = `DBF_SPM_RD_LATENCY + 4
) (
    input wire clk,
    input wire rst,

    // table entry of the instruction being read
    output wire [       ID_W-1:0] feed_id,
    input  wire                   feed_active,
    input  wire                   feed_rowload,
    input  wire                   feed_split,
    input  wire [        K_W-1:0] feed_k,
    input  wire [        M_W-1:0] feed_m,
    input  wire [    SHIFT_W-1:0] feed_shift,
    input  wire [      ROW_W-1:0] feed_src,
    input  wire [      ROW_W-1:0] feed_dst,
    input  wire [WORD_ADDR_W-1:0] feed_word,
    output wire                   feed_instr_done,

    // scratchpad read port
    output wire              m_rd_req_valid,
    input  wire              m_rd_req_ready,
    output wire [ ROW_W-1:0] m_rd_req_row,
    output wire              m_rd_req_mode,
    output wire [ LOG_L-1:0] m_rd_req_k,
    output wire [ LOG_L-1:0] m_rd_req_c,
    output wire              m_rd_req_boost,
    input  wire              s_rd_rsp_valid,
    input  wire [DATA_W-1:0] s_rd_rsp_data,

    // rows in read order, with what the sequencer does with each
    output wire                   m_row_valid,
    input  wire                   m_row_ready,
    output wire [     DATA_W-1:0] m_row_data,
    output wire                   m_row_rowload,
    output wire                   m_row_first,
    output wire                   m_row_last,
    output wire                   m_row_block_end,
    output wire                   m_row_instr_end,
    output wire                   m_row_pair_first,
    output wire                   m_row_split,
    output wire                   m_row_half,
    output wire                   m_row_group1_on,
    output wire [       ID_W-1:0] m_row_id,
    output wire [WORD_ADDR_W-1:0] m_row_word,
    output wire [      ROW_W-1:0] m_row_base,
    output wire [    SHIFT_W-1:0] m_row_shift,
    output wire [    VALID_W-1:0] m_row_rows_valid,

    // observed by the bound checker
    output wire tag_oldest_valid,
    output wire row_in_ready
);

  localparam HALVES = LANES / ARRAY_COLS;
  localparam GROUP_ROWS = ARRAY_ROWS / 2;
  localparam GROUP_W = LANES / ARRAY_ROWS;
  localparam POS_W = LOG_L + 1;
  localparam META_W = 9 + ID_W + WORD_ADDR_W + ROW_W + SHIFT_W + VALID_W;
  localparam QUEUE_W = $clog2(FEED_DEPTH);
  localparam COUNT_W = $clog2(FEED_DEPTH + 1);
  localparam [QUEUE_W-1:0] LAST_ENTRY = FEED_DEPTH - 1;
  localparam [COUNT_W-1:0] ONE_ROW = 1;

  // row data slices of 32 macros, each with its own port registers
  localparam SLICE_W = (DATA_W < 2048) ? DATA_W : 2048;
  localparam SLICES = DATA_W / SLICE_W;

  // walk state
  reg [ID_W-1:0] feed_id_reg;
  reg running_reg;
  reg [K_W-1:0] step_reg;
  reg [POS_W-1:0] position_reg;
  reg half_reg;
  reg second_reg;
  reg [M_W-1:0] block_first_reg;
  reg [WORD_ADDR_W-1:0] block_word_reg;
  reg [ROW_W-1:0] block_dst_reg;
  reg [ROW_W-1:0] column_src_reg;
  reg [ROW_W-1:0] read_src_reg;
  reg [M_W-1:0] load_left_reg;

  // one column pass at a time, or two row positions at once where a row
  // holds only one group of columns
  wire [POS_W-1:0] positions = {{POS_W - 1{1'b0}}, 1'b1} << feed_shift;
  wire [ROW_W-1:0] stride = {{ROW_W - 1{1'b0}}, 1'b1} << feed_shift;
  wire split_pairs = feed_split && (HALVES == 1);
  wire [POS_W-1:0] position_step = split_pairs ? 2 : 1;
  wire pair = split_pairs && (position_reg + 1'b1 < positions);
  wire group1_on = !split_pairs || pair;
  wire [M_W-1:0] block_rows = feed_split ? GROUP_ROWS[M_W-1:0] : ARRAY_ROWS[M_W-1:0];
  wire [M_W-1:0] rows_left = feed_m - block_first_reg;
  wire block_full = (rows_left >= block_rows);
  wire [VALID_W-1:0] rows_valid = block_full ? block_rows[VALID_W-1:0] : rows_left[VALID_W-1:0];

  wire step_end = !pair || second_reg;
  wire tile_last = (step_reg == feed_k - 1'b1);
  wire pass_end = feed_split || (HALVES == 1) || half_reg;
  wire position_end = (position_reg + position_step >= positions);
  wire block_end = tile_last && pass_end && position_end;
  wire instr_end_rowload = (load_left_reg == {{M_W - 1{1'b0}}, 1'b1});

  // read requests
  wire request_ready;
  wire request_load = feed_active && running_reg && request_ready;
  wire row_pop = m_row_valid && m_row_ready;
  wire product_step_end = request_load && !feed_rowload && step_end;
  wire instr_end = feed_rowload ? instr_end_rowload : (block_end && step_end
      && (block_first_reg + block_rows >= feed_m));
  assign feed_instr_done = request_load && instr_end;

  wire [ROW_W-1:0] read_row = read_src_reg + {{ROW_W - 1{1'b0}}, second_reg};
  wire [WORD_ADDR_W-1:0] read_word = feed_rowload ? block_word_reg
      : block_word_reg + step_reg[WORD_ADDR_W-1:0];
  wire [ROW_W-1:0] row_base = block_dst_reg + {{ROW_W - POS_W{1'b0}}, position_reg};

  wire [META_W-1:0] read_meta = {
    feed_rowload,
    (step_reg == {K_W{1'b0}}),
    feed_rowload ? instr_end_rowload : tile_last,
    block_end,
    instr_end,
    pair && !second_reg,
    feed_split,
    half_reg,
    group1_on,
    feed_id_reg,
    read_word,
    row_base,
    feed_shift,
    rows_valid
  };

  assign feed_id = feed_id_reg;

  always @(posedge clk) begin
    if (rst) begin
      feed_id_reg <= {ID_W{1'b0}};
      running_reg <= 1'b0;
    end else begin
      if (feed_instr_done) begin
        feed_id_reg <= feed_id_reg + 1'b1;
        running_reg <= 1'b0;
      end else if (feed_active) begin
        running_reg <= 1'b1;
      end
    end
  end

  // counters start in the cycle before the first read of an instruction
  always @(posedge clk) begin
    if (!running_reg) begin
      step_reg <= {K_W{1'b0}};
      position_reg <= {POS_W{1'b0}};
      half_reg <= 1'b0;
      second_reg <= 1'b0;
      block_first_reg <= {M_W{1'b0}};
      block_word_reg <= feed_word;
      block_dst_reg <= feed_dst;
      column_src_reg <= feed_src;
      read_src_reg <= feed_src;
      load_left_reg <= feed_m;
    end else if (request_load && feed_rowload) begin
      read_src_reg   <= read_src_reg + 1'b1;
      block_word_reg <= block_word_reg + GROUP_W[WORD_ADDR_W-1:0];
      load_left_reg  <= load_left_reg - 1'b1;
    end else if (request_load && !step_end) begin
      second_reg <= 1'b1;
    end else if (product_step_end) begin
      second_reg <= 1'b0;
      if (!tile_last) begin
        step_reg <= step_reg + 1'b1;
        read_src_reg <= read_src_reg + stride;
      end else begin
        step_reg <= {K_W{1'b0}};
        if (!pass_end) begin
          half_reg <= 1'b1;
          read_src_reg <= column_src_reg;
        end else if (!position_end) begin
          half_reg <= 1'b0;
          position_reg <= position_reg + position_step;
          column_src_reg <= column_src_reg + {{ROW_W - POS_W{1'b0}}, position_step};
          read_src_reg <= column_src_reg + {{ROW_W - POS_W{1'b0}}, position_step};
        end else begin
          half_reg <= 1'b0;
          position_reg <= {POS_W{1'b0}};
          block_first_reg <= block_first_reg + block_rows;
          block_word_reg <= block_word_reg + feed_k[WORD_ADDR_W-1:0];
          block_dst_reg <= block_dst_reg + (block_rows[ROW_W-1:0] << feed_shift);
          column_src_reg <= feed_src;
          read_src_reg <= feed_src;
        end
      end
    end
  end

  wire [META_W-1:0] rsp_meta;
  wire              rsp_early;

  dbf_row_reader #(
      .ROW_W  (ROW_W),
      .LOG_L  (LOG_L),
      .TAG_W  (META_W),
      .CREDITS(FEED_DEPTH)
  ) u_row_reader (
      .clk(clk),
      .rst(rst),
      .s_valid(feed_active && running_reg),
      .s_ready(request_ready),
      .s_row(read_row),
      .s_mode(`DBF_SPM_MODE_ROW),
      .s_k({LOG_L{1'b0}}),
      .s_c({LOG_L{1'b0}}),
      .s_boost(1'b0),
      .s_tag(read_meta),
      .credit_take(1'b0),
      .credit_return(row_pop),
      .credit_free(),
      .quiet(),
      .m_rd_req_valid(m_rd_req_valid),
      .m_rd_req_ready(m_rd_req_ready),
      .m_rd_req_row(m_rd_req_row),
      .m_rd_req_mode(m_rd_req_mode),
      .m_rd_req_k(m_rd_req_k),
      .m_rd_req_c(m_rd_req_c),
      .m_rd_req_boost(m_rd_req_boost),
      .early_valid(rsp_early),
      .early_tag(),
      .rsp_valid(tag_oldest_valid),
      .rsp_tag(rsp_meta)
  );

  // row queue, sized by the read credits: the tags stay in flops, because
  // the head tag starts the step path of the sequencer, and the row data are
  // read from the ram when their row reaches the head, one cycle behind its tag
  wire [ META_W-1:0] row_meta;
  wire [COUNT_W-1:0] row_count;

  dbf_fifo #(
      .WIDTH(META_W),
      .DEPTH(FEED_DEPTH)
  ) u_row_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_rd_rsp_valid),
      .s_ready(row_in_ready),
      .s_data(rsp_meta),
      .m_valid(m_row_valid),
      .m_ready(m_row_ready),
      .m_data(row_meta),
      .count(row_count)
  );

  // data pointers, decided a cycle ahead so that every slice takes registered copies
  reg [QUEUE_W-1:0] data_wr_ptr_reg;
  reg [QUEUE_W-1:0] data_rd_ptr_reg;
  wire row_push = s_rd_rsp_valid && row_in_ready;
  wire [QUEUE_W-1:0] data_wr_ptr_next = !row_push ? data_wr_ptr_reg :
      (data_wr_ptr_reg == LAST_ENTRY) ? {QUEUE_W{1'b0}} : data_wr_ptr_reg + 1'b1;
  wire [QUEUE_W-1:0] data_rd_ptr_next = !row_pop ? data_rd_ptr_reg :
      (data_rd_ptr_reg == LAST_ENTRY) ? {QUEUE_W{1'b0}} : data_rd_ptr_reg + 1'b1;

  // a row is read in the first cycle it is at the head
  wire head_next = m_row_valid ? (row_pop && (row_push || (row_count != ONE_ROW))) : row_push;

  always @(posedge clk) begin
    if (rst) begin
      data_wr_ptr_reg <= {QUEUE_W{1'b0}};
      data_rd_ptr_reg <= {QUEUE_W{1'b0}};
    end else begin
      data_wr_ptr_reg <= data_wr_ptr_next;
      data_rd_ptr_reg <= data_rd_ptr_next;
    end
  end

  wire [SLICES-1:0] data_wr_en;
  wire [SLICES-1:0] data_rd_en;
  wire [SLICES*QUEUE_W-1:0] data_wr_addr;
  wire [SLICES*QUEUE_W-1:0] data_rd_addr;

  dbf_copy_reg #(
      .WIDTH (1),
      .COPIES(SLICES)
  ) u_data_wr_en (
      .clk(clk),
      .rst(rst),
      .d  (rsp_early),
      .q  (data_wr_en)
  );

  dbf_copy_reg #(
      .WIDTH (1),
      .COPIES(SLICES)
  ) u_data_rd_en (
      .clk(clk),
      .rst(rst),
      .d  (head_next),
      .q  (data_rd_en)
  );

  dbf_copy_reg #(
      .WIDTH (QUEUE_W),
      .COPIES(SLICES)
  ) u_data_wr_addr (
      .clk(clk),
      .rst(rst),
      .d  (data_wr_ptr_next),
      .q  (data_wr_addr)
  );

  dbf_copy_reg #(
      .WIDTH (QUEUE_W),
      .COPIES(SLICES)
  ) u_data_rd_addr (
      .clk(clk),
      .rst(rst),
      .d  (data_rd_ptr_next),
      .q  (data_rd_addr)
  );

  // the copies are random until the reset has cleared them, so the RAM is
  // kept quiet while rst is high
  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      dbf_ram_1r1w #(
          .WIDTH(SLICE_W),
          .DEPTH(FEED_DEPTH)
      ) u_ram (
          .clk(clk),
          .sleep(1'b0),
          .rd_en(data_rd_en[slice] && !rst),
          .rd_addr(data_rd_addr[slice*QUEUE_W+:QUEUE_W]),
          .rd_data(m_row_data[slice*SLICE_W+:SLICE_W]),
          .wr_en(data_wr_en[slice] && !rst),
          .wr_addr(data_wr_addr[slice*QUEUE_W+:QUEUE_W]),
          .wr_data(s_rd_rsp_data[slice*SLICE_W+:SLICE_W])
      );
    end
  endgenerate

  assign {
    m_row_rowload,
    m_row_first,
    m_row_last,
    m_row_block_end,
    m_row_instr_end,
    m_row_pair_first,
    m_row_split,
    m_row_half,
    m_row_group1_on,
    m_row_id,
    m_row_word,
    m_row_base,
    m_row_shift,
    m_row_rows_valid
  } = row_meta;

endmodule
