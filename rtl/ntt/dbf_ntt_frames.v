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
    input  wire                         advance,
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

  // group and bank copies, gathered for the bound checker
  wire [GROUPS-1:0] rd_valid_copy;
  wire [GROUPS*FRAME_W-1:0] rd_start_copy;
  wire [GROUPS*LOG_L-1:0] rd_beat_copy;
  wire [GROUPS*LOG_L-1:0] rd_span_copy;
  wire [GROUPS-1:0] wr_valid_copy;
  wire [GROUPS*FRAME_W-1:0] wr_start_copy;
  wire [GROUPS*LOG_L-1:0] wr_beat_copy;
  wire [GROUPS*LOG_L-1:0] wr_span_copy;
  wire [LANES-1:0] rd_bank_valid;
  wire [LANES-1:0] wr_bank_valid;
  wire [LANES-1:0] advanced_copy;

  genvar g;
  genvar b;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      reg               rd_valid_reg;
      reg [FRAME_W-1:0] rd_start_reg;
      reg [  LOG_L-1:0] rd_beat_reg;
      reg [  LOG_L-1:0] rd_span_reg;
      reg               wr_valid_reg;
      reg [FRAME_W-1:0] wr_start_reg;
      reg [  LOG_L-1:0] wr_beat_reg;
      reg [  LOG_L-1:0] wr_span_reg;

      // group copies, kept apart so that no address net leaves its group, with
      // the valid bits taken a stage earlier because they pass a bank copy too
      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          rd_valid_reg <= 1'b0;
          wr_valid_reg <= 1'b0;
        end else if (advance) begin
          rd_valid_reg <= rd_valid;
          wr_valid_reg <= wr_valid;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        if (advance) begin
          rd_start_reg <= rd_start;
          rd_beat_reg  <= rd_beat;
          rd_span_reg  <= rd_span;
          wr_start_reg <= wr_start;
          wr_beat_reg  <= wr_beat;
          wr_span_reg  <= wr_span;
        end
      end

      assign rd_valid_copy[g] = rd_valid_reg;
      assign rd_start_copy[g*FRAME_W+:FRAME_W] = rd_start_reg;
      assign rd_beat_copy[g*LOG_L+:LOG_L] = rd_beat_reg;
      assign rd_span_copy[g*LOG_L+:LOG_L] = rd_span_reg;
      assign wr_valid_copy[g] = wr_valid_reg;
      assign wr_start_copy[g*FRAME_W+:FRAME_W] = wr_start_reg;
      assign wr_beat_copy[g*LOG_L+:LOG_L] = wr_beat_reg;
      assign wr_span_copy[g*LOG_L+:LOG_L] = wr_span_reg;

      for (b = g * GROUP_LANES; b < (g + 1) * GROUP_LANES; b = b + 1) begin : g_bank
        localparam integer BANK_INDEX = b;
        wire [LOG_L-1:0] bank = BANK_INDEX[LOG_L-1:0];
        wire [LOG_L-1:0] rd_offset = (bank - rd_beat_copy[g*LOG_L+:LOG_L]) &
            rd_span_copy[g*LOG_L+:LOG_L];
        wire [LOG_L-1:0] wr_offset = (bank - wr_beat_copy[g*LOG_L+:LOG_L]) &
            wr_span_copy[g*LOG_L+:LOG_L];
        wire [FRAME_W:0] rd_sum = {1'b0, rd_start_copy[g*FRAME_W+:FRAME_W]} +
            {{FRAME_W - LOG_L + 1{1'b0}}, rd_offset};
        wire [FRAME_W:0] wr_sum = {1'b0, wr_start_copy[g*FRAME_W+:FRAME_W]} +
            {{FRAME_W - LOG_L + 1{1'b0}}, wr_offset};
        wire [FRAME_W-1:0] rd_wrap = rd_sum[FRAME_W-1:0] - FRAME_LIMIT;
        wire [FRAME_W-1:0] wr_wrap = wr_sum[FRAME_W-1:0] - FRAME_LIMIT;
        wire [FRAME_W-1:0] rd_row = (rd_sum >= {1'b0, FRAME_LIMIT}) ? rd_wrap : rd_sum[FRAME_W-1:0];
        wire [FRAME_W-1:0] wr_row = (wr_sum >= {1'b0, FRAME_LIMIT}) ? wr_wrap : wr_sum[FRAME_W-1:0];
        wire [WORD_W-1:0] ram_data;
        reg rd_bank_valid_reg;
        reg wr_bank_valid_reg;
        reg advanced_reg;
        reg [WORD_W-1:0] hold_reg;

        (* keep *)
        always @(posedge clk) begin
          if (rst) begin
            rd_bank_valid_reg <= 1'b0;
            wr_bank_valid_reg <= 1'b0;
          end else if (advance) begin
            rd_bank_valid_reg <= rd_valid_copy[g];
            wr_bank_valid_reg <= wr_valid_copy[g];
          end
        end

        assign rd_bank_valid[b] = rd_bank_valid_reg;
        assign wr_bank_valid[b] = wr_bank_valid_reg;

        // the write repeats while the pipe stands, which leaves the row unchanged
        dbf_ram_1r1w #(
            .WIDTH(WORD_W),
            .DEPTH(FRAME_ROWS)
        ) u_bank (
            .clk    (clk),
            .sleep  (1'b0),
            .rd_en  (rd_bank_valid[b]),
            .rd_addr(rd_row),
            .rd_data(ram_data),
            .wr_en  (wr_bank_valid[b]),
            .wr_addr(wr_row),
            .wr_data(wr_data[WORD_W*b+:WORD_W])
        );

        // word of a beat that waits at the join
        (* keep *)
        always @(posedge clk) begin
          if (rst) begin
            advanced_reg <= 1'b0;
          end else begin
            advanced_reg <= advance;
          end
        end

        always @(posedge clk) begin
          hold_reg <= rd_data[WORD_W*b+:WORD_W];
        end

        assign advanced_copy[b] = advanced_reg;
        assign rd_data[WORD_W*b+:WORD_W] = advanced_copy[b] ? ram_data : hold_reg;
      end
    end
  endgenerate

endmodule
