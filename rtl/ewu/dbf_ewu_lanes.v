`include "dbf_defs.vh"

module dbf_ewu_lanes #(
    parameter LANES = `DBF_LANES_FULL,
    parameter SLOTS = 5,
    parameter DATA_W = `DBF_WORD_W * LANES,
    parameter CONTROL_W = 2 + 2 * SLOTS,
    parameter SELECT_W = 6
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire [    CONTROL_W-1:0] control,
    input  wire [     SELECT_W-1:0] select,
    input  wire [4*`DBF_WORD_W-1:0] constants,
    input  wire [  `DBF_WORD_W-1:0] product_q,
    input  wire [  `DBF_WORD_W-1:0] product_mu,
    input  wire [       DATA_W-1:0] scratch_data,
    input  wire [       DATA_W-1:0] chain_data,
    output wire [       DATA_W-1:0] result
);

  localparam WORD_W = `DBF_WORD_W;
  localparam FANOUT = 32;
  localparam GROUPS = (LANES + FANOUT - 1) / FANOUT;

  // Every lane input is driven from a registered copy that serves at most
  // FANOUT lanes, so the lanes run one cycle behind the row control. The
  // operand words are registered with them to keep each row intact.
  wire [GROUPS*CONTROL_W-1:0] control_copy;
  wire [ GROUPS*SELECT_W-1:0] select_copy;
  wire [ GROUPS*4*WORD_W-1:0] constant_copy;
  wire [ GROUPS*2*WORD_W-1:0] modulus_copy;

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
      .WIDTH (SELECT_W),
      .COPIES(GROUPS),
      .RESET (0)
  ) u_select_copy (
      .clk(clk),
      .rst(rst),
      .d  (select),
      .q  (select_copy)
  );

  dbf_copy_reg #(
      .WIDTH (4 * WORD_W),
      .COPIES(GROUPS),
      .RESET (0)
  ) u_constant_copy (
      .clk(clk),
      .rst(rst),
      .d  (constants),
      .q  (constant_copy)
  );

  // product_q and product_mu change only when a row fires, so their
  // copies load in every cycle without an enable of their own
  dbf_copy_reg #(
      .WIDTH (2 * WORD_W),
      .COPIES(GROUPS),
      .RESET (0)
  ) u_modulus_copy (
      .clk(clk),
      .rst(rst),
      .d  ({product_q, product_mu}),
      .q  (modulus_copy)
  );

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam GROUP = lane / FANOUT;

      wire [CONTROL_W-1:0] lane_control = control_copy[GROUP*CONTROL_W+:CONTROL_W];
      wire [SELECT_W-1:0] lane_select = select_copy[GROUP*SELECT_W+:SELECT_W];
      wire [4*WORD_W-1:0] lane_constant = constant_copy[GROUP*4*WORD_W+:4*WORD_W];
      wire [2*WORD_W-1:0] lane_modulus = modulus_copy[GROUP*2*WORD_W+:2*WORD_W];
      reg [WORD_W-1:0] scratch_word_reg;
      reg [WORD_W-1:0] chain_word_reg;

      always @(posedge clk) begin
        scratch_word_reg <= scratch_data[lane*WORD_W+:WORD_W];
        chain_word_reg   <= chain_data[lane*WORD_W+:WORD_W];
      end

      dbf_ewu_lane u_lane (
          .clk(clk),
          .enable(lane_control[CONTROL_W-1]),
          .load_scratch(lane_control[2*SLOTS-1:SLOTS]),
          .scratch_word(scratch_word_reg),
          .load_chain(lane_control[SLOTS-1:0]),
          .chain_word(chain_word_reg),
          .fire(lane_control[2*SLOTS]),
          .x_select(lane_select[5]),
          .sum_subtract(lane_select[4]),
          .y_select(lane_select[3:2]),
          .z_select(lane_select[1:0]),
          .constant(lane_constant[3*WORD_W+:WORD_W]),
          .offset_low(lane_constant[2*WORD_W+:WORD_W]),
          .offset_high(lane_constant[WORD_W+:WORD_W]),
          .drop_half(lane_constant[WORD_W-1:0]),
          .product_q(lane_modulus[WORD_W+:WORD_W]),
          .product_mu(lane_modulus[WORD_W-1:0]),
          .result(result[lane*WORD_W+:WORD_W])
      );
    end
  endgenerate

endmodule
