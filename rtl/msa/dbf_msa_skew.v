`include "dbf_defs.vh"

module dbf_msa_skew #(
    parameter COLS   = 16,
    parameter BASE   = 0,
    parameter DESKEW = 0,
    parameter PTR_W  = 8,
    parameter LINE_W = DESKEW ? COLS - 1 : BASE + COLS - 1,
    parameter DATA_W = `DBF_WORD_W * COLS
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              early_valid,
    input  wire [LINE_W-1:0] valid_line,
    input  wire [DATA_W-1:0] in_data,
    output wire [DATA_W-1:0] out_data
);

  localparam WORD_W = `DBF_WORD_W;
  localparam PAIR_W = 2 * WORD_W;
  localparam PAIRS = COLS / 2;

  // pairs served by one copy of the valid or the time
  localparam ROOT_PAIRS = 16;
  localparam READ_PAIRS = 32;
  localparam TIME_PAIRS = 8;
  localparam RAM_MAX_DELAY = 128;
  localparam ROOTS = (PAIRS + ROOT_PAIRS - 1) / ROOT_PAIRS;
  localparam READ_COPIES = (PAIRS + READ_PAIRS - 1) / READ_PAIRS;
  localparam TIME_COPIES = (PAIRS + TIME_PAIRS - 1) / TIME_PAIRS;

  genvar pair;
  genvar copy;

  /* verilator lint_off UNUSEDSIGNAL */
  // a skew reads only the roots and a deskew only the read copies
  wire [ROOTS-1:0] root;
  wire [READ_COPIES-1:0] read_copy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TIME_COPIES*PTR_W-1:0] time_copy;

  // columns go in pairs so that each shared delay line is 64 bits wide
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam EVEN = 2 * pair;
      localparam ODD = 2 * pair + 1;
      localparam SHARED = DESKEW ? COLS - 2 - EVEN : BASE + EVEN;
      localparam READ_DELAY = (SHARED > RAM_MAX_DELAY) ? RAM_MAX_DELAY : SHARED;
      localparam READ_INDEX = (DESKEW || SHARED == 0) ? 0 : READ_DELAY - 1;

      wire [PAIR_W-1:0] pair_in;
      wire [PAIR_W-1:0] pair_out;
      wire pair_early;
      wire shared_line;
      reg [WORD_W-1:0] extra_reg;

      if (SHARED > 0) begin : g_line
        assign shared_line = DESKEW ? read_copy[pair/READ_PAIRS] : valid_line[READ_INDEX];
      end else begin : g_no_line
        assign shared_line = 1'b0;
      end

      dbf_msa_delay #(
          .WIDTH(PAIR_W),
          .DELAY(SHARED),
          .PTR_W(PTR_W),
          .RAM_MAX_DELAY(RAM_MAX_DELAY)
      ) u_delay (
          .clk(clk),
          .rst(rst),
          .early_valid(pair_early),
          .read_valid(shared_line),
          .time_ptr(time_copy[(pair/TIME_PAIRS)*PTR_W+:PTR_W]),
          .in_data(pair_in),
          .out_data(pair_out)
      );

      if (DESKEW) begin : g_deskew
        // the even column waits one cycle for its odd neighbour, and its
        // valid is one cycle early for the shared line
        assign pair_early = valid_line[EVEN];

        always @(posedge clk) begin
          if (valid_line[EVEN]) begin
            extra_reg <= in_data[EVEN*WORD_W+:WORD_W];
          end
        end

        assign pair_in = {in_data[ODD*WORD_W+:WORD_W], extra_reg};
        assign out_data[EVEN*WORD_W+:WORD_W] = pair_out[WORD_W-1:0];
        assign out_data[ODD*WORD_W+:WORD_W] = pair_out[PAIR_W-1:WORD_W];
      end else begin : g_skew
        // the odd column takes one cycle more than its even neighbour
        assign pair_early = root[pair/ROOT_PAIRS];

        always @(posedge clk) begin
          if (valid_line[BASE+EVEN]) begin
            extra_reg <= pair_out[PAIR_W-1:WORD_W];
          end
        end

        assign pair_in = in_data[EVEN*WORD_W+:PAIR_W];
        assign out_data[EVEN*WORD_W+:WORD_W] = pair_out[WORD_W-1:0];
        assign out_data[ODD*WORD_W+:WORD_W] = extra_reg;
      end
    end

    if (DESKEW) begin : g_deskew_copies
      /* verilator lint_off UNUSEDSIGNAL */
      // deskew lines start from the valid of their own column, and the odd
      // positions of the valid line only carry it along
      wire unused = ^{early_valid, valid_line};
      /* verilator lint_on UNUSEDSIGNAL */

      assign root = {ROOTS{1'b0}};

      // the RAMs all read in the same cycle, through their own copies
      for (copy = 0; copy < READ_COPIES; copy = copy + 1) begin : g_read
        reg read_reg;

        (* keep *)
        always @(posedge clk) begin
          if (rst) begin
            read_reg <= 1'b0;
          end else begin
            read_reg <= valid_line[COLS-3];
          end
        end

        assign read_copy[copy] = read_reg;
      end
    end else begin : g_skew_copies
      if (BASE > 1) begin : g_early_line
        /* verilator lint_off UNUSEDSIGNAL */
        // the line before the first read belongs to the caller
        wire unused = ^valid_line[BASE-2:0];
        /* verilator lint_on UNUSEDSIGNAL */
      end

      assign read_copy = {READ_COPIES{1'b0}};

      // write valid roots, one cycle ahead of the pair lines they feed
      for (copy = 0; copy < ROOTS; copy = copy + 1) begin : g_root
        reg root_reg;

        (* keep *)
        always @(posedge clk) begin
          if (rst) begin
            root_reg <= 1'b0;
          end else begin
            root_reg <= early_valid;
          end
        end

        assign root[copy] = root_reg;
      end
    end

    // time copies, reset together so they stay equal
    for (copy = 0; copy < TIME_COPIES; copy = copy + 1) begin : g_time
      reg [PTR_W-1:0] time_reg;

      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          time_reg <= {PTR_W{1'b0}};
        end else begin
          time_reg <= time_reg + 1'b1;
        end
      end

      assign time_copy[copy*PTR_W+:PTR_W] = time_reg;
    end
  endgenerate

endmodule
