`include "dbf_defs.vh"

module dbf_ntt_butterfly #(
    parameter SWAP = 0
) (
    input  wire                   clk,
    input  wire                   enable,
    input  wire [`DBF_WORD_W-1:0] a,
    input  wire [`DBF_WORD_W-1:0] b,
    input  wire                   pre_gs,
    input  wire [`DBF_WORD_W-1:0] pre_q,
    input  wire                   mid_halve,
    input  wire [`DBF_WORD_W-1:0] mid_q,
    input  wire [`DBF_WORD_W-1:0] mid_q_inv_neg,
    input  wire [`DBF_WORD_W-1:0] twiddle,
    input  wire                   post_ct,
    input  wire [`DBF_WORD_W-1:0] post_q,
    output wire [`DBF_WORD_W-1:0] lo,
    output wire [`DBF_WORD_W-1:0] hi
);

  localparam WORD_W = `DBF_WORD_W;
  localparam DELAY = `DBF_MONT_LATENCY;

  // the stages run on a gated clock, so the enable reaches one cell rather
  // than every register of the butterfly
  wire stage_clk;

  dbf_clock_gate u_gate (
      .clk_in     (clk),
      .enable     (enable),
      .test_enable(1'b0),
      .clk_out    (stage_clk)
  );

  // pre stage: sum and difference for gentleman-sande, pass-through otherwise;
  // a swapped butterfly forms b - a because its twiddle is stored negated
  wire [WORD_W-1:0] sum;
  wire [WORD_W-1:0] difference;

  dbf_mod_add u_pre_add (
      .clk   (stage_clk),
      .enable(1'b1),
      .a     (a),
      .b     (pre_gs ? b : {WORD_W{1'b0}}),
      .q     (pre_q),
      .s     (sum)
  );

  dbf_mod_sub u_pre_sub (
      .clk   (stage_clk),
      .enable(1'b1),
      .a     ((pre_gs && SWAP == 0) ? a : b),
      .b     (pre_gs ? ((SWAP != 0) ? a : b) : {WORD_W{1'b0}}),
      .q     (pre_q),
      .s     (difference)
  );

  // twiddle product
  wire [WORD_W-1:0] product;

  dbf_mont_mul u_mul (
      .clk      (stage_clk),
      .enable   (1'b1),
      .a        (difference),
      .b        (twiddle),
      .q        (mid_q),
      .q_inv_neg(mid_q_inv_neg),
      .p        (product)
  );

  // upper input alongside the multiplier, halved for the inverse
  wire [WORD_W-1:0] q_half_up = {1'b0, mid_q[WORD_W-1:1]} + 1'b1;
  wire [WORD_W-1:0] sum_half = {1'b0, sum[WORD_W-1:1]} + (sum[0] ? q_half_up : {WORD_W{1'b0}});

  reg [WORD_W-1:0] delay_reg[0:DELAY-1];
  integer i;

  always @(posedge stage_clk) begin
    delay_reg[0] <= mid_halve ? sum_half : sum;
    for (i = 1; i < DELAY; i = i + 1) begin
      delay_reg[i] <= delay_reg[i-1];
    end
  end

  // post stage: cooley-tukey sum and difference, pass-through otherwise
  dbf_mod_add u_post_add (
      .clk   (stage_clk),
      .enable(1'b1),
      .a     (delay_reg[DELAY-1]),
      .b     (post_ct ? product : {WORD_W{1'b0}}),
      .q     (post_q),
      .s     (lo)
  );

  dbf_mod_sub u_post_sub (
      .clk   (stage_clk),
      .enable(1'b1),
      .a     (post_ct ? delay_reg[DELAY-1] : product),
      .b     (post_ct ? product : {WORD_W{1'b0}}),
      .q     (post_q),
      .s     (hi)
  );

endmodule
