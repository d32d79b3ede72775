module dbf_msa_delay #(
    parameter WIDTH = 32,
    parameter DELAY = 1,
    parameter PTR_W = 8,
    parameter RAM_MIN_DELAY = 16,
    parameter LINE_W = (DELAY > 0) ? DELAY : 1
) (
    input  wire              clk,
    input  wire [ PTR_W-1:0] time_ptr,
    input  wire [LINE_W-1:0] valid_line,
    input  wire [ WIDTH-1:0] in_data,
    output wire [ WIDTH-1:0] out_data
);

  // the RAM is kept at 128 words or more so that synthesis maps it to a
  // register-file macro rather than to flops
  localparam RAM_MIN_DEPTH = 128;
  localparam USE_RAM = (DELAY >= RAM_MIN_DELAY);
  localparam POW2_DEPTH = (DELAY > 1) ? (1 << $clog2(DELAY)) : 1;
  localparam DEPTH = (POW2_DEPTH > RAM_MIN_DEPTH) ? POW2_DEPTH : RAM_MIN_DEPTH;
  localparam ADDR_W = $clog2(DEPTH);
  localparam integer READ_OFFSET_INDEX = DELAY - 1;
  localparam [PTR_W-1:0] READ_OFFSET = READ_OFFSET_INDEX[PTR_W-1:0];

  generate
    if (DELAY == 0) begin : g_wire
      /* verilator lint_off UNUSEDSIGNAL */
      // a zero delay needs no clock, time or valid line
      wire unused = ^{clk, time_ptr, valid_line};
      /* verilator lint_on UNUSEDSIGNAL */

      assign out_data = in_data;
    end else if (USE_RAM) begin : g_ram
      /* verilator lint_off UNUSEDSIGNAL */
      // a shallower RAM than the time counter uses only its low bits, and
      // the stages between write and read carry no register of their own
      wire [PTR_W-1:0] read_ptr = time_ptr - READ_OFFSET;
      wire unused = ^valid_line[LINE_W-2:1];
      /* verilator lint_on UNUSEDSIGNAL */

      dbf_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk(clk),
          .sleep(1'b0),
          .rd_en(valid_line[DELAY-1]),
          .rd_addr(read_ptr[ADDR_W-1:0]),
          .rd_data(out_data),
          .wr_en(valid_line[0]),
          .wr_addr(time_ptr[ADDR_W-1:0]),
          .wr_data(in_data)
      );
    end else begin : g_flops
      /* verilator lint_off UNUSEDSIGNAL */
      // flop stages follow the valid line, not the time
      wire unused = ^time_ptr;
      /* verilator lint_on UNUSEDSIGNAL */

      reg [WIDTH-1:0] stage_reg[0:DELAY-1];

      always @(posedge clk) begin
        if (valid_line[0]) begin
          stage_reg[0] <= in_data;
        end
      end

      genvar d;
      for (d = 1; d < DELAY; d = d + 1) begin : g_stage
        always @(posedge clk) begin
          if (valid_line[d]) begin
            stage_reg[d] <= stage_reg[d-1];
          end
        end
      end

      assign out_data = stage_reg[DELAY-1];
    end
  endgenerate

endmodule
