`include "dbf_defs.vh"

module dbf_ntt_frames #(
    parameter LANES = 256,
    parameter LOG_L = $clog2(LANES),
    parameter FRAME_ROWS = 3 * LANES,
    parameter FRAME_W = $clog2(FRAME_ROWS),
    parameter GROUP_LANES = (LANES < 8) ? LANES : 8
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         advance_ahead,
    input  wire                         rd_valid,
    input  wire [          FRAME_W-1:0] rd_base,
    input  wire [            LOG_L-1:0] rd_beat,
    input  wire                         rd_uniform,
    input  wire [                  1:0] rd_size,
    output wire [`DBF_WORD_W*LANES-1:0] rd_data,
    input  wire                         wr_valid,
    input  wire [          FRAME_W-1:0] wr_base,
    input  wire [            LOG_L-1:0] wr_beat,
    input  wire                         wr_uniform,
    input  wire [                  1:0] wr_size,
    input  wire [`DBF_WORD_W*LANES-1:0] wr_data
);

  localparam WORD_W = `DBF_WORD_W;
  localparam ROW_SHIFT = LOG_L - 3;
  localparam GROUPS = LANES / GROUP_LANES;
  localparam ADDRESS_W = FRAME_W + 2 * LOG_L;
  localparam ADVANCE_BANKS = (LANES < 4) ? LANES : 4;
  localparam ADVANCE_COPIES = LANES / ADVANCE_BANKS;

  localparam integer FRAME_LIMIT_VALUE = FRAME_ROWS;
  localparam [FRAME_W-1:0] FRAME_LIMIT = FRAME_LIMIT_VALUE[FRAME_W-1:0];

  // bank b reads row start + ((b - beat) & span), where a uniform beat carries
  // its beat in the start row and a zero span, and R = L wraps to a zero count
  // that gives the full span
  wire [LOG_L-1:0] rd_rows = {{LOG_L - 1{1'b0}}, 1'b1} << ROW_SHIFT << rd_size;
  wire [LOG_L-1:0] wr_rows = {{LOG_L - 1{1'b0}}, 1'b1} << ROW_SHIFT << wr_size;
  wire [FRAME_W-1:0] rd_start = rd_base +
      (rd_uniform ? {{FRAME_W - LOG_L{1'b0}}, rd_beat} : {FRAME_W{1'b0}});
  wire [FRAME_W-1:0] wr_start = wr_base +
      (wr_uniform ? {{FRAME_W - LOG_L{1'b0}}, wr_beat} : {FRAME_W{1'b0}});
  wire [LOG_L-1:0] rd_span = rd_uniform ? {LOG_L{1'b0}} : rd_rows - 1'b1;
  wire [LOG_L-1:0] wr_span = wr_uniform ? {LOG_L{1'b0}} : wr_rows - 1'b1;

  // copies of the advance, the valid bits and the addresses, taken one
  // cycle ahead. The valid bits arrive two cycles ahead because they pass
  // a bank copy too.
  wire [ADVANCE_COPIES-1:0] bank_advance;
  wire [GROUPS-1:0] rd_valid_copy;
  wire [GROUPS-1:0] wr_valid_copy;
  wire [GROUPS*ADDRESS_W-1:0] rd_address_copy;
  wire [GROUPS*ADDRESS_W-1:0] wr_address_copy;
  wire [LANES-1:0] rd_bank_valid;
  wire [LANES-1:0] wr_bank_valid;

  // a bank's enables reach every tile of its RAM, so one advance copy
  // serves four banks rather than a whole group
  dbf_copy_reg #(
      .COPIES(ADVANCE_COPIES)
  ) u_advance_copy (
      .clk(clk),
      .rst(rst),
      .d  (advance_ahead),
      .q  (bank_advance)
  );

  dbf_copy_reg #(
      .COPIES(GROUPS)
  ) u_rd_valid_copy (
      .clk(clk),
      .rst(rst),
      .d  (rd_valid),
      .q  (rd_valid_copy)
  );

  dbf_copy_reg #(
      .COPIES(GROUPS)
  ) u_wr_valid_copy (
      .clk(clk),
      .rst(rst),
      .d  (wr_valid),
      .q  (wr_valid_copy)
  );

  dbf_copy_reg #(
      .WIDTH (ADDRESS_W),
      .COPIES(GROUPS)
  ) u_rd_address_copy (
      .clk(clk),
      .rst(rst),
      .d  ({rd_start, rd_beat, rd_span}),
      .q  (rd_address_copy)
  );

  dbf_copy_reg #(
      .WIDTH (ADDRESS_W),
      .COPIES(GROUPS)
  ) u_wr_address_copy (
      .clk(clk),
      .rst(rst),
      .d  ({wr_start, wr_beat, wr_span}),
      .q  (wr_address_copy)
  );

  genvar g;
  genvar b;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [ADDRESS_W-1:0] rd_address = rd_address_copy[ADDRESS_W*g+:ADDRESS_W];
      wire [ADDRESS_W-1:0] wr_address = wr_address_copy[ADDRESS_W*g+:ADDRESS_W];
      wire [FRAME_W-1:0] rd_group_start = rd_address[2*LOG_L+:FRAME_W];
      wire [LOG_L-1:0] rd_group_beat = rd_address[LOG_L+:LOG_L];
      wire [LOG_L-1:0] rd_group_span = rd_address[0+:LOG_L];
      wire [FRAME_W-1:0] wr_group_start = wr_address[2*LOG_L+:FRAME_W];
      wire [LOG_L-1:0] wr_group_beat = wr_address[LOG_L+:LOG_L];
      wire [LOG_L-1:0] wr_group_span = wr_address[0+:LOG_L];

      dbf_copy_reg #(
          .COPIES(GROUP_LANES)
      ) u_rd_bank_valid (
          .clk(clk),
          .rst(rst),
          .d  (rd_valid_copy[g]),
          .q  (rd_bank_valid[GROUP_LANES*g+:GROUP_LANES])
      );

      dbf_copy_reg #(
          .COPIES(GROUP_LANES)
      ) u_wr_bank_valid (
          .clk(clk),
          .rst(rst),
          .d  (wr_valid_copy[g]),
          .q  (wr_bank_valid[GROUP_LANES*g+:GROUP_LANES])
      );

      for (b = g * GROUP_LANES; b < (g + 1) * GROUP_LANES; b = b + 1) begin : g_bank
        localparam integer BANK_INDEX = b;
        wire [LOG_L-1:0] bank = BANK_INDEX[LOG_L-1:0];
        wire [LOG_L-1:0] rd_offset = (bank - rd_group_beat) & rd_group_span;
        wire [LOG_L-1:0] wr_offset = (bank - wr_group_beat) & wr_group_span;
        wire [FRAME_W:0] rd_sum = {1'b0, rd_group_start} + {{FRAME_W - LOG_L + 1{1'b0}}, rd_offset};
        wire [FRAME_W:0] wr_sum = {1'b0, wr_group_start} + {{FRAME_W - LOG_L + 1{1'b0}}, wr_offset};
        wire [FRAME_W-1:0] rd_wrap = rd_sum[FRAME_W-1:0] - FRAME_LIMIT;
        wire [FRAME_W-1:0] wr_wrap = wr_sum[FRAME_W-1:0] - FRAME_LIMIT;
        wire [FRAME_W-1:0] rd_row = (rd_sum >= {1'b0, FRAME_LIMIT}) ? rd_wrap : rd_sum[FRAME_W-1:0];
        wire [FRAME_W-1:0] wr_row = (wr_sum >= {1'b0, FRAME_LIMIT}) ? wr_wrap : wr_sum[FRAME_W-1:0];

        // a bank reads and writes only as its beat moves on, so the read
        // register holds the word of a beat that waits at the join
        dbf_ram_1r1w #(
            .WIDTH(WORD_W),
            .DEPTH(FRAME_ROWS)
        ) u_bank (
            .clk    (clk),
            .sleep  (1'b0),
            .rd_en  (!rst && rd_bank_valid[b] && bank_advance[b/ADVANCE_BANKS]),
            .rd_addr(rd_row),
            .rd_data(rd_data[WORD_W*b+:WORD_W]),
            .wr_en  (!rst && wr_bank_valid[b] && bank_advance[b/ADVANCE_BANKS]),
            .wr_addr(wr_row),
            .wr_data(wr_data[WORD_W*b+:WORD_W])
        );
      end
    end
  endgenerate

endmodule
