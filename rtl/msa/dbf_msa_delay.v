module dbf_msa_delay #(
    parameter WIDTH = 32,
    parameter DELAY = 1,
    parameter PTR_W = 8,
    parameter RAM_MIN_DELAY = 16,
    parameter RAM_MAX_DELAY = 128
) (
    input wire clk,
    input wire rst,

    // valid one cycle before the write, and in the cycle of a RAM read,
    // which is RAM_MAX_DELAY - 1 cycles after the write for a longer line
    input wire early_valid,
    input wire read_valid,

    input  wire [PTR_W-1:0] time_ptr,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  localparam WORD_W = 32;
  localparam WORDS = (WIDTH + WORD_W - 1) / WORD_W;

  /* verilator lint_off UNUSEDSIGNAL */
  // valid copies at the write and at the read, observed by the bound checker
  wire [WORDS-1:0] write_valid;
  wire [WORDS-1:0] final_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // the RAM is kept at 128 words or more so that synthesis maps it to a
  // register-file macro rather than to flops
  localparam RAM_MIN_DEPTH = 128;
  localparam USE_RAM = (DELAY >= RAM_MIN_DELAY);
  localparam RAM_DELAY = (DELAY > RAM_MAX_DELAY) ? RAM_MAX_DELAY : DELAY;
  localparam TAIL = DELAY - RAM_DELAY;
  localparam POW2_DEPTH = (RAM_DELAY > 1) ? (1 << $clog2(RAM_DELAY)) : 1;
  localparam DEPTH = (POW2_DEPTH > RAM_MIN_DEPTH) ? POW2_DEPTH : RAM_MIN_DEPTH;
  localparam ADDR_W = $clog2(DEPTH);
  localparam integer READ_OFFSET_INDEX = RAM_DELAY - 1;
  localparam [PTR_W-1:0] READ_OFFSET = READ_OFFSET_INDEX[PTR_W-1:0];

  generate
    if (DELAY == 0) begin : g_wire
      /* verilator lint_off UNUSEDSIGNAL */
      // a zero delay needs no clock, time or valid
      wire unused = ^{clk, rst, early_valid, read_valid, time_ptr};
      /* verilator lint_on UNUSEDSIGNAL */

      assign out_data = in_data;
      assign write_valid = {WORDS{1'b0}};
      assign final_valid = {WORDS{1'b0}};
    end else if (USE_RAM) begin : g_ram
      /* verilator lint_off UNUSEDSIGNAL */
      // a shallower RAM than the time counter uses only its low bits
      wire [PTR_W-1:0] read_ptr = time_ptr - READ_OFFSET;
      /* verilator lint_on UNUSEDSIGNAL */
      reg write_valid_reg;

      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          write_valid_reg <= 1'b0;
        end else begin
          write_valid_reg <= early_valid;
        end
      end

      wire [WIDTH-1:0] ram_data;

      dbf_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk(clk),
          .sleep(1'b0),
          .rd_en(read_valid),
          .rd_addr(read_ptr[ADDR_W-1:0]),
          .rd_data(ram_data),
          .wr_en(write_valid_reg),
          .wr_addr(time_ptr[ADDR_W-1:0]),
          .wr_data(in_data)
      );

      assign write_valid = {WORDS{write_valid_reg}};

      // a line longer than one macro ends in flops, so that no line needs
      // a second macro and the wrapper's select between them
      if (TAIL == 0) begin : g_no_tail
        assign out_data = ram_data;
        assign final_valid = {WORDS{read_valid}};
      end else begin : g_tail
        genvar word;
        genvar d;

        for (word = 0; word < WORDS; word = word + 1) begin : g_word
          localparam LOW = word * WORD_W;
          localparam WORD_BITS = (WIDTH - LOW < WORD_W) ? WIDTH - LOW : WORD_W;

          reg [TAIL-1:0] tail_valid_reg;
          reg [WORD_BITS-1:0] tail_reg[0:TAIL-1];

          (* keep *)
          always @(posedge clk) begin
            if (rst) begin
              tail_valid_reg[0] <= 1'b0;
            end else begin
              tail_valid_reg[0] <= read_valid;
            end
          end

          always @(posedge clk) begin
            if (tail_valid_reg[0]) begin
              tail_reg[0] <= ram_data[LOW+:WORD_BITS];
            end
          end

          for (d = 1; d < TAIL; d = d + 1) begin : g_stage
            (* keep *)
            always @(posedge clk) begin
              if (rst) begin
                tail_valid_reg[d] <= 1'b0;
              end else begin
                tail_valid_reg[d] <= tail_valid_reg[d-1];
              end
            end

            always @(posedge clk) begin
              if (tail_valid_reg[d]) begin
                tail_reg[d] <= tail_reg[d-1];
              end
            end
          end

          assign out_data[LOW+:WORD_BITS] = tail_reg[TAIL-1];
          assign final_valid[word] = tail_valid_reg[TAIL-1];
        end
      end
    end else begin : g_flops
      /* verilator lint_off UNUSEDSIGNAL */
      // flop stages follow their own valid lines, not the time
      wire unused = ^{read_valid, time_ptr};
      /* verilator lint_on UNUSEDSIGNAL */

      genvar word;
      genvar d;

      // one valid line per 32-bit word, each loading one word of every stage
      for (word = 0; word < WORDS; word = word + 1) begin : g_word
        localparam LOW = word * WORD_W;
        localparam WORD_BITS = (WIDTH - LOW < WORD_W) ? WIDTH - LOW : WORD_W;

        reg [DELAY-1:0] stage_valid_reg;
        reg [WORD_BITS-1:0] stage_reg[0:DELAY-1];

        (* keep *)
        always @(posedge clk) begin
          if (rst) begin
            stage_valid_reg[0] <= 1'b0;
          end else begin
            stage_valid_reg[0] <= early_valid;
          end
        end

        always @(posedge clk) begin
          if (stage_valid_reg[0]) begin
            stage_reg[0] <= in_data[LOW+:WORD_BITS];
          end
        end

        for (d = 1; d < DELAY; d = d + 1) begin : g_stage
          (* keep *)
          always @(posedge clk) begin
            if (rst) begin
              stage_valid_reg[d] <= 1'b0;
            end else begin
              stage_valid_reg[d] <= stage_valid_reg[d-1];
            end
          end

          always @(posedge clk) begin
            if (stage_valid_reg[d]) begin
              stage_reg[d] <= stage_reg[d-1];
            end
          end
        end

        assign out_data[LOW+:WORD_BITS] = stage_reg[DELAY-1];
        assign write_valid[word] = stage_valid_reg[0];
        assign final_valid[word] = stage_valid_reg[DELAY-1];
      end
    end
  endgenerate

endmodule
