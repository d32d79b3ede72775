`include "dbf_defs.vh"

module dbf_mem_rd #(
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
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [  `DBF_AXI_ID_W-1:0] m_axi_arid,
    output wire [    `DBF_ADDR_W-1:0] m_axi_araddr,
    output wire [ `DBF_AXI_LEN_W-1:0] m_axi_arlen,
    input  wire                       s_axi_rvalid,
    output wire                       s_axi_rready,
    input  wire [  `DBF_AXI_ID_W-1:0] s_axi_rid,
    input  wire [`DBF_AXI_DATA_W-1:0] s_axi_rdata,
    input  wire [                1:0] s_axi_rresp,
    input  wire                       s_axi_rlast,
    output wire                       m_wr_valid,
    input  wire                       m_wr_ready,
    output wire [          ROW_W-1:0] m_wr_row,
    output wire [  BEATS_PER_ROW-1:0] m_wr_mask,
    output wire [         DATA_W-1:0] m_wr_data,
    output wire                       m_burst_done,
    output wire [        INSTR_W-1:0] m_burst_instr,
    output wire                       m_error,
    output wire [        INSTR_W-1:0] m_error_instr,
    output wire [                1:0] m_error_resp
);

  localparam BEAT_W = `DBF_AXI_DATA_W;
  localparam LAST_SEG = BEATS_PER_ROW - 1;
  localparam SEG_W = (BEATS_PER_ROW > 1) ? $clog2(BEATS_PER_ROW) : 1;
  localparam LOG_BPR = $clog2(BEATS_PER_ROW);
  localparam IDS = `DBF_AXI_MAX_READS;
  localparam SLOT_W = $clog2(IDS);
  localparam ID_W = `DBF_AXI_ID_W;
  localparam DESC_W = `DBF_ADDR_W + 4 + ROW_W + INSTR_W;
  localparam R_W = ID_W + BEAT_W + 1;
  localparam BURST_BEATS = `DBF_AXI_BURST_BEATS;

  // burst descriptors
  wire                   desc_valid;
  wire                   desc_pop;
  wire [`DBF_ADDR_W-1:0] desc_addr;
  wire [            3:0] desc_len;
  wire [      ROW_W-1:0] desc_row;
  wire [    INSTR_W-1:0] desc_instr;
  wire [            1:0] desc_count;

  dbf_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(2)
  ) u_desc (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_desc_valid),
      .s_ready(s_desc_ready),
      .s_data ({s_desc_addr, s_desc_len, s_desc_row, s_desc_instr}),
      .m_valid(desc_valid),
      .m_ready(desc_pop),
      .m_data ({desc_addr, desc_len, desc_row, desc_instr}),
      .count  (desc_count)
  );

  // read id allocation
  reg     [        IDS-1:0] id_free_reg;
  reg     [     SLOT_W-1:0] free_slot;
  reg                       free_any;
  reg     [      ROW_W-1:0] slot_row_reg  [0:IDS-1];
  reg     [    INSTR_W-1:0] slot_instr_reg[0:IDS-1];
  reg     [            3:0] slot_beat_reg [0:IDS-1];
  reg                       ar_valid_reg;
  reg     [     SLOT_W-1:0] ar_slot_reg;
  reg     [`DBF_ADDR_W-1:0] ar_addr_reg;
  reg     [            3:0] ar_len_reg;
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

  wire ar_load = desc_valid && free_any && (!ar_valid_reg || m_axi_arready);
  assign desc_pop = ar_load;

  always @(posedge clk) begin
    if (rst) begin
      ar_valid_reg <= 1'b0;
    end else if (ar_load) begin
      ar_valid_reg <= 1'b1;
    end else if (m_axi_arready) begin
      ar_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_slot_reg <= free_slot;
      ar_addr_reg <= desc_addr;
      ar_len_reg  <= desc_len;
    end
  end

  // r input slice
  wire              r_valid;
  wire              r_ready;
  wire [  ID_W-1:0] r_id;
  wire [BEAT_W-1:0] r_data;
  wire              r_last;

  dbf_skid #(
      .WIDTH(R_W)
  ) u_r (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_axi_rvalid),
      .s_ready(s_axi_rready),
      .s_data ({s_axi_rid, s_axi_rdata, s_axi_rlast}),
      .m_valid(r_valid),
      .m_ready(r_ready),
      .m_data ({r_id, r_data, r_last})
  );

  // stage a: beat registered with its slot and beat index
  wire [ SLOT_W-1:0] rx_slot = s_axi_rid[SLOT_W-1:0];
  wire               rx_fire = s_axi_rvalid && s_axi_rready;
  wire [ SLOT_W-1:0] r_slot = r_id[SLOT_W-1:0];
  wire [        3:0] r_beat = slot_beat_reg[r_slot];
  wire               r_take;
  wire               a_ready;
  wire               row_free;
  wire [ SLOT_W-1:0] row_free_slot;

  reg                a_valid_reg;
  reg  [ SLOT_W-1:0] a_slot_reg;
  reg  [ BEAT_W-1:0] a_data_reg;
  reg                a_last_reg;
  reg                error_reg;
  reg  [INSTR_W-1:0] error_instr_reg;
  reg  [        1:0] error_resp_reg;
  reg                done_reg;
  reg  [INSTR_W-1:0] done_instr_reg;

  wire [  SEG_W-1:0] r_seg;

  generate
    if (BEATS_PER_ROW > 1) begin : g_seg
      assign r_seg = r_beat[SEG_W-1:0];
    end else begin : g_noseg
      assign r_seg = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      id_free_reg <= {IDS{1'b1}};
    end else begin
      if (ar_load) begin
        id_free_reg[free_slot] <= 1'b0;
      end
      if (row_free) begin
        id_free_reg[row_free_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      slot_row_reg[free_slot]   <= desc_row;
      slot_instr_reg[free_slot] <= desc_instr;
      slot_beat_reg[free_slot]  <= 4'd0;
    end
    if (r_take) begin
      slot_beat_reg[r_slot] <= r_beat + 4'd1;
    end
  end

  assign r_take  = r_valid && a_ready;
  assign r_ready = r_take;

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
      error_reg   <= 1'b0;
    end else begin
      if (r_take) begin
        a_valid_reg <= 1'b1;
      end else if (a_ready) begin
        a_valid_reg <= 1'b0;
      end
      error_reg <= rx_fire && s_axi_rresp[1];
    end
  end

  always @(posedge clk) begin
    if (r_take) begin
      a_slot_reg <= r_slot;
      a_data_reg <= r_data;
      a_last_reg <= r_last;
    end
  end

  // errors are reported in port order, ahead of the r slice
  always @(posedge clk) begin
    if (rx_fire) begin
      error_instr_reg <= slot_instr_reg[rx_slot];
      error_resp_reg  <= s_axi_rresp;
    end
  end

  generate
    if (BEATS_PER_ROW == BURST_BEATS) begin : g_buffer
      // burst buffer, one row slot per read id and one bank per beat of a row
      localparam BANK_CTRL_W = 1 + SEG_W + SLOT_W;
      localparam READ_CTRL_W = 1 + SLOT_W;

      reg [3:0] slot_len_reg[0:IDS-1];
      reg read_valid_reg;
      reg [SLOT_W-1:0] read_slot_reg;
      reg out_valid_reg;
      reg [SLOT_W-1:0] out_slot_reg;
      reg [ROW_W-1:0] out_row_reg;
      reg [INSTR_W-1:0] out_instr_reg;
      reg [BEATS_PER_ROW-1:0] out_mask_reg;
      wire finish_valid;
      wire [SLOT_W-1:0] finish_slot;
      wire [SLOT_W:0] finish_count;
      wire finish_ready;
      wire row_pop = finish_valid && !read_valid_reg && !out_valid_reg;
      wire row_grant = out_valid_reg && m_wr_ready;
      wire [DATA_W-1:0] row_data;
      wire [3:0] read_shift = LAST_SEG[3:0] - slot_len_reg[read_slot_reg];
      wire [BEATS_PER_ROW*BANK_CTRL_W-1:0] bank_ctrl;
      wire [BEATS_PER_ROW*READ_CTRL_W-1:0] read_ctrl;
      genvar bank;

      always @(posedge clk) begin
        if (ar_load) begin
          slot_len_reg[free_slot] <= desc_len;
        end
      end

      // Every bank gets its own copy of the write and read controls, because
      // a slot address reaches the macros of all 16 banks.
      dbf_copy_reg #(
          .WIDTH (BANK_CTRL_W),
          .COPIES(BEATS_PER_ROW)
      ) u_bank_ctrl (
          .clk(clk),
          .rst(rst),
          .d  ({r_take, r_seg, r_slot}),
          .q  (bank_ctrl)
      );

      dbf_copy_reg #(
          .WIDTH (READ_CTRL_W),
          .COPIES(BEATS_PER_ROW)
      ) u_read_ctrl (
          .clk(clk),
          .rst(rst),
          .d  ({row_pop, finish_slot}),
          .q  (read_ctrl)
      );

      // Beats land in their slot as they arrive, so rready never waits on the
      // scratchpad. A slot cannot finish twice, so the queue of finished slots
      // never fills.
      for (bank = 0; bank < BEATS_PER_ROW; bank = bank + 1) begin : g_bank
        localparam [SEG_W-1:0] BANK_INDEX = bank;
        wire              write_valid;
        wire [ SEG_W-1:0] write_seg;
        wire [SLOT_W-1:0] write_slot;
        wire              read_valid;
        wire [SLOT_W-1:0] read_slot;

        assign {write_valid, write_seg, write_slot} = bank_ctrl[bank*BANK_CTRL_W+:BANK_CTRL_W];
        assign {read_valid, read_slot} = read_ctrl[bank*READ_CTRL_W+:READ_CTRL_W];

        dbf_ram_1r1w #(
            .WIDTH(BEAT_W),
            .DEPTH(IDS)
        ) u_bank (
            .clk    (clk),
            .sleep  (1'b0),
            .rd_en  (read_valid),
            .rd_addr(read_slot),
            .rd_data(row_data[bank*BEAT_W+:BEAT_W]),
            .wr_en  (write_valid && (write_seg == BANK_INDEX)),
            .wr_addr(write_slot),
            .wr_data(a_data_reg)
        );
      end

      dbf_fifo #(
          .WIDTH(SLOT_W),
          .DEPTH(IDS)
      ) u_finish (
          .clk    (clk),
          .rst    (rst),
          .s_valid(a_valid_reg && a_last_reg),
          .s_ready(finish_ready),
          .s_data (a_slot_reg),
          .m_valid(finish_valid),
          .m_ready(row_pop),
          .m_data (finish_slot),
          .count  (finish_count)
      );

      // whole row out, read data held by the banks until the next read
      always @(posedge clk) begin
        if (rst) begin
          read_valid_reg <= 1'b0;
          out_valid_reg  <= 1'b0;
          done_reg       <= 1'b0;
        end else begin
          read_valid_reg <= row_pop;
          if (read_valid_reg) begin
            out_valid_reg <= 1'b1;
          end else if (m_wr_ready) begin
            out_valid_reg <= 1'b0;
          end
          done_reg <= row_grant;
        end
      end

      always @(posedge clk) begin
        if (row_pop) begin
          read_slot_reg <= finish_slot;
        end
        if (read_valid_reg) begin
          out_slot_reg  <= read_slot_reg;
          out_row_reg   <= slot_row_reg[read_slot_reg];
          out_instr_reg <= slot_instr_reg[read_slot_reg];
          out_mask_reg  <= {BEATS_PER_ROW{1'b1}} >> read_shift;
        end
        if (row_grant) begin
          done_instr_reg <= out_instr_reg;
        end
      end

      assign a_ready = 1'b1;
      assign row_free = row_grant;
      assign row_free_slot = out_slot_reg;
      assign m_wr_valid = out_valid_reg;
      assign m_wr_row = out_row_reg;
      assign m_wr_mask = out_mask_reg;
      assign m_wr_data = row_data;

      wire unused_buffer = &{finish_count, finish_ready};
    end else begin : g_collect
      // rows below one burst: beats of one row of one burst merge into a segment write
      reg [ROW_W-1:0] a_row_reg;
      reg [INSTR_W-1:0] a_instr_reg;
      reg [SEG_W-1:0] a_seg_reg;
      reg open_valid_reg;
      reg open_full_reg;
      reg [ROW_W-1:0] open_row_reg;
      reg [SLOT_W-1:0] open_slot_reg;
      reg [INSTR_W-1:0] open_instr_reg;
      reg [BEATS_PER_ROW-1:0] open_mask_reg;
      reg [DATA_W-1:0] open_data_reg;
      reg open_last_reg;
      reg out_valid_reg;
      reg [ROW_W-1:0] out_row_reg;
      reg [INSTR_W-1:0] out_instr_reg;
      reg [BEATS_PER_ROW-1:0] out_mask_reg;
      reg [DATA_W-1:0] out_data_reg;
      reg out_last_reg;
      integer s;

      wire [ROW_W-1:0] r_beat_rows = {{(ROW_W - 4) {1'b0}}, r_beat} >> LOG_BPR;
      wire same_row = open_valid_reg && (open_row_reg == a_row_reg) && (open_slot_reg == a_slot_reg);
      wire out_free = !out_valid_reg;
      wire close_open = open_valid_reg && (open_full_reg || (a_valid_reg && !same_row)) && out_free;
      wire open_empty = !open_valid_reg || close_open;
      wire merge = a_valid_reg && !open_empty && same_row && !open_full_reg;
      wire start = a_valid_reg && open_empty;
      wire b_accept = merge || start;
      wire [BEATS_PER_ROW-1:0] a_onehot = {{(BEATS_PER_ROW - 1) {1'b0}}, 1'b1} << a_seg_reg;
      wire a_row_end = (a_seg_reg == LAST_SEG[SEG_W-1:0]);

      always @(posedge clk) begin
        if (r_take) begin
          a_seg_reg   <= r_seg;
          a_row_reg   <= slot_row_reg[r_slot] + r_beat_rows;
          a_instr_reg <= slot_instr_reg[r_slot];
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          open_valid_reg <= 1'b0;
          open_full_reg  <= 1'b0;
          out_valid_reg  <= 1'b0;
          done_reg       <= 1'b0;
        end else begin
          if (b_accept) begin
            open_valid_reg <= 1'b1;
            open_full_reg  <= a_row_end;
          end else if (close_open) begin
            open_valid_reg <= 1'b0;
            open_full_reg  <= 1'b0;
          end
          if (close_open) begin
            out_valid_reg <= 1'b1;
          end else if (m_wr_ready) begin
            out_valid_reg <= 1'b0;
          end
          done_reg <= out_valid_reg && m_wr_ready && out_last_reg;
        end
      end

      always @(posedge clk) begin
        if (start) begin
          open_row_reg   <= a_row_reg;
          open_slot_reg  <= a_slot_reg;
          open_instr_reg <= a_instr_reg;
          open_mask_reg  <= a_onehot;
          open_last_reg  <= a_last_reg;
        end else if (merge) begin
          open_mask_reg <= open_mask_reg | a_onehot;
          open_last_reg <= a_last_reg;
        end
        for (s = 0; s < BEATS_PER_ROW; s = s + 1) begin
          if (b_accept && (a_seg_reg == s[SEG_W-1:0])) begin
            open_data_reg[s*BEAT_W+:BEAT_W] <= a_data_reg;
          end
        end
        if (close_open) begin
          out_row_reg   <= open_row_reg;
          out_instr_reg <= open_instr_reg;
          out_mask_reg  <= open_mask_reg;
          out_data_reg  <= open_data_reg;
          out_last_reg  <= open_last_reg;
        end
        if (out_valid_reg && m_wr_ready) begin
          done_instr_reg <= out_instr_reg;
        end
      end

      // an id returns to the pool at its last beat, because the beat is already held
      assign a_ready = !a_valid_reg || b_accept;
      assign row_free = r_take && r_last;
      assign row_free_slot = r_slot;
      assign m_wr_valid = out_valid_reg;
      assign m_wr_row = out_row_reg;
      assign m_wr_mask = out_mask_reg;
      assign m_wr_data = out_data_reg;
    end
  endgenerate

  assign m_axi_arvalid = ar_valid_reg;
  assign m_axi_arid = {{(ID_W - SLOT_W) {1'b0}}, ar_slot_reg};
  assign m_axi_araddr = ar_addr_reg;
  assign m_axi_arlen = {{(`DBF_AXI_LEN_W - 4) {1'b0}}, ar_len_reg};
  assign m_burst_done = done_reg;
  assign m_burst_instr = done_instr_reg;
  assign m_error = error_reg;
  assign m_error_instr = error_instr_reg;
  assign m_error_resp = error_resp_reg;

  wire unused_rd = &{desc_count, r_id[ID_W-1:SLOT_W]};

endmodule
