`include "dbf_defs.vh"

module dbf_p2u_lanes #(
    parameter LANES = `DBF_LANES_FULL,
    parameter DATA_W = `DBF_WORD_W * LANES,
    parameter CONTROL_W = 5,
    parameter CONSTANT_W = 22 * `DBF_WORD_W + 1
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire [ CONTROL_W-1:0] control,
    input  wire [CONSTANT_W-1:0] constants,
    input  wire [    DATA_W-1:0] load_data,
    output wire [    DATA_W-1:0] result
);

  localparam WORD_W = `DBF_WORD_W;
  localparam FANOUT = 32;
  localparam GROUPS = (LANES + FANOUT - 1) / FANOUT;

  // Every lane input is driven from a registered copy that serves at most
  // FANOUT lanes, so the lanes run one cycle behind the beat control. The
  // operand words are registered with them to keep each beat intact.
  wire [ GROUPS*CONTROL_W-1:0] control_copy;
  wire [GROUPS*CONSTANT_W-1:0] constant_copy;

  dbf_copy_reg #(
      .WIDTH (CONTROL_W),
      .COPIES(GROUPS)
  ) u_control_copy (
      .clk(clk),
      .rst(rst),
      .d  (control),
      .q  (control_copy)
  );

  dbf_copy_reg #(
      .WIDTH (CONSTANT_W),
      .COPIES(GROUPS),
      .RESET (0)
  ) u_constant_copy (
      .clk(clk),
      .rst(rst),
      .d  (constants),
      .q  (constant_copy)
  );

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam GROUP = lane / FANOUT;

      wire [CONTROL_W-1:0] lane_control = control_copy[GROUP*CONTROL_W+:CONTROL_W];
      wire [CONSTANT_W-1:0] lane_constant = constant_copy[GROUP*CONSTANT_W+:CONSTANT_W];
      reg [WORD_W-1:0] load_word_reg;

      always @(posedge clk) begin
        load_word_reg <= load_data[lane*WORD_W+:WORD_W];
      end

      dbf_p2u_lane u_lane (
          .clk(clk),
          .enable(lane_control[4]),
          .load_slot(lane_control[2:0]),
          .load_word(load_word_reg),
          .fire(lane_control[3]),
          .lift(lane_constant[CONSTANT_W-1]),
          .half(lane_constant[21*WORD_W+:WORD_W]),
          .full(lane_constant[20*WORD_W+:WORD_W]),
          .low_mask(lane_constant[19*WORD_W+:WORD_W]),
          .a_constant(lane_constant[18*WORD_W+:WORD_W]),
          .a_q(lane_constant[17*WORD_W+:WORD_W]),
          .a_q_inv_neg(lane_constant[16*WORD_W+:WORD_W]),
          .b_constant(lane_constant[15*WORD_W+:WORD_W]),
          .b_q(lane_constant[14*WORD_W+:WORD_W]),
          .b_q_inv_neg(lane_constant[13*WORD_W+:WORD_W]),
          .a_q8(lane_constant[12*WORD_W+:WORD_W]),
          .b_q8(lane_constant[11*WORD_W+:WORD_W]),
          .c_constant9(lane_constant[10*WORD_W+:WORD_W]),
          .c_q9(lane_constant[9*WORD_W+:WORD_W]),
          .c_q_inv_neg9(lane_constant[8*WORD_W+:WORD_W]),
          .radix0_9(lane_constant[7*WORD_W+:WORD_W]),
          .half0_9(lane_constant[6*WORD_W+:WORD_W]),
          .half1_9(lane_constant[5*WORD_W+:WORD_W]),
          .c_q17(lane_constant[4*WORD_W+:WORD_W]),
          .radix01_18(lane_constant[3*WORD_W+:WORD_W]),
          .half2_18(lane_constant[2*WORD_W+:WORD_W]),
          .product_low22(lane_constant[WORD_W+:WORD_W]),
          .mask22(lane_constant[WORD_W-1:0]),
          .result(result[lane*WORD_W+:WORD_W])
      );
    end
  endgenerate

endmodule
