module dbf_kxu_ring #(
    parameter KECCAK_STAGES = 6,
    parameter STAGE_ROUNDS = 4,
    parameter STATE_W = 1600,
    parameter BLOCK_W = 1344,
    parameter TAIL_W = 34,
    parameter ID_W = 2,
    parameter ENTRY_W = 4,
    parameter FILL_W = 10
) (
    input wire clk,
    input wire rst,

    // new pairs
    input  wire               start_ring,
    input  wire [STATE_W-1:0] start_state,
    input  wire [   ID_W-1:0] start_id,
    input  wire [ENTRY_W-1:0] start_entry,
    output wire               slot_free,
    output wire               enable,

    // sampler counts of the block leaving the stages
    input wire [FILL_W-1:0] count_fill,
    input wire [       5:0] count_tail_count,
    input wire              count_pair_done,

    // finished permutations
    output wire               block_valid,
    output wire [BLOCK_W-1:0] block_state,
    output wire [ TAIL_W-1:0] block_tail,
    output wire [        5:0] block_tail_count,
    output wire [ FILL_W-1:0] block_fill,
    output wire [   ID_W-1:0] block_id,
    output wire [ENTRY_W-1:0] block_entry
);

  localparam KECCAK_ROUNDS = 24;
  localparam PASSES = KECCAK_ROUNDS / (KECCAK_STAGES * STAGE_ROUNDS);
  localparam PASS_W = (PASSES > 1) ? $clog2(PASSES) : 1;
  localparam DELAY = 4;
  localparam RING = KECCAK_STAGES + DELAY;
  localparam BLOCK_POS = KECCAK_STAGES;
  localparam RETURN_POS = RING - 1;

  integer i;

  // a context per position, the state in the stages
  reg [RING-1:0] ctx_valid_reg;
  reg [PASS_W-1:0] ctx_pass[0:RING-1];
  reg [ID_W-1:0] ctx_id[0:RING-1];
  reg [ENTRY_W-1:0] ctx_entry[0:RING-1];
  reg [FILL_W-1:0] ctx_fill[0:RING-1];
  reg [5:0] ctx_tail_count[0:RING-1];
  reg [TAIL_W-1:0] ctx_tail[0:RING-1];

  reg [STATE_W-1:0] ring_in_reg;
  reg [(DELAY-1)*STATE_W-1:0] delay_reg;
  wire [STATE_W-1:0] stage_state[0:KECCAK_STAGES];

  wire ring_enable = (ctx_valid_reg != {RING{1'b0}}) || start_ring;
  wire return_final = (ctx_pass[RETURN_POS] == PASSES[PASS_W-1:0] - 1'b1);
  wire return_continue = ctx_valid_reg[RETURN_POS] && (!return_final || !count_pair_done);
  wire [STATE_W-1:0] return_state = delay_reg[(DELAY-1)*STATE_W-1-:STATE_W];
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire return_valid = ctx_valid_reg[RETURN_POS];
  /* verilator lint_on UNUSEDSIGNAL */

  assign slot_free = !return_continue;

  always @(posedge clk) begin
    if (rst) begin
      ctx_valid_reg <= {RING{1'b0}};
    end else if (ring_enable) begin
      ctx_valid_reg <= {ctx_valid_reg[RING-2:0], return_continue || start_ring};
    end
  end

  always @(posedge clk) begin
    if (ring_enable) begin
      for (i = 1; i < RING; i = i + 1) begin
        ctx_pass[i] <= ctx_pass[i-1];
        ctx_id[i] <= ctx_id[i-1];
        ctx_entry[i] <= ctx_entry[i-1];
        ctx_fill[i] <= ctx_fill[i-1];
        ctx_tail_count[i] <= ctx_tail_count[i-1];
        ctx_tail[i] <= ctx_tail[i-1];
      end
      delay_reg <= {delay_reg[(DELAY-2)*STATE_W-1:0], stage_state[KECCAK_STAGES]};
      if (return_continue) begin
        ring_in_reg <= return_state;
        ctx_pass[0] <= return_final ? {PASS_W{1'b0}} : ctx_pass[RETURN_POS] + 1'b1;
        ctx_id[0] <= ctx_id[RETURN_POS];
        ctx_entry[0] <= ctx_entry[RETURN_POS];
        ctx_fill[0] <= return_final ? count_fill : ctx_fill[RETURN_POS];
        ctx_tail_count[0] <= return_final ? count_tail_count : ctx_tail_count[RETURN_POS];
        ctx_tail[0] <= return_final ? return_state[BLOCK_W-1-:TAIL_W] : ctx_tail[RETURN_POS];
      end else begin
        ring_in_reg <= start_state;
        ctx_pass[0] <= {PASS_W{1'b0}};
        ctx_id[0] <= start_id;
        ctx_entry[0] <= start_entry;
        ctx_fill[0] <= {FILL_W{1'b0}};
        ctx_tail_count[0] <= 6'd0;
        ctx_tail[0] <= {TAIL_W{1'b0}};
      end
    end
  end

  assign stage_state[0] = ring_in_reg;

  genvar stage;
  generate
    for (stage = 0; stage < KECCAK_STAGES; stage = stage + 1) begin : g_stage
      localparam [4:0] FIRST_ROUND = stage * STAGE_ROUNDS;
      localparam [4:0] PASS_ROUNDS = KECCAK_STAGES * STAGE_ROUNDS;
      wire [4:0] pass_base;

      if (PASSES > 1) begin : g_passes
        assign pass_base = ctx_pass[stage] * PASS_ROUNDS;
      end else begin : g_single
        assign pass_base = 5'd0;
      end

      dbf_kxu_stage #(
          .ROUNDS(STAGE_ROUNDS)
      ) u_stage (
          .clk       (clk),
          .enable    (ring_enable),
          .round_base(pass_base + FIRST_ROUND),
          .state_in  (stage_state[stage]),
          .state_out (stage_state[stage+1])
      );
    end
  endgenerate

  wire block_final = (ctx_pass[BLOCK_POS] == PASSES[PASS_W-1:0] - 1'b1);
  assign block_valid = ring_enable && ctx_valid_reg[BLOCK_POS] && block_final;
  assign block_id = ctx_id[BLOCK_POS];

  assign enable = ring_enable;
  assign block_state = stage_state[KECCAK_STAGES][BLOCK_W-1:0];
  assign block_tail = ctx_tail[BLOCK_POS];
  assign block_tail_count = ctx_tail_count[BLOCK_POS];
  assign block_fill = ctx_fill[BLOCK_POS];
  assign block_entry = ctx_entry[BLOCK_POS];

endmodule
