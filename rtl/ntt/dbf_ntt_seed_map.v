`include "dbf_defs.vh"

module dbf_ntt_seed_map #(
    parameter LANES = 256,
    parameter LAYER = 0,
    parameter NUM_MODULI = 64,
    parameter REC_SLOTS = 9,
    parameter LOG_L = $clog2(LANES),
    parameter MOD_W = $clog2(NUM_MODULI),
    parameter FORWARD_SIZES = (LAYER + 1 < 4) ? LAYER + 1 : 4,
    parameter INVERSE_SIZES = (LOG_L - LAYER < 4) ? LOG_L - LAYER : 4,
    parameter SEED_WORDS = 2 + REC_SLOTS * (FORWARD_SIZES + INVERSE_SIZES),
    parameter STEP_WORDS = FORWARD_SIZES + INVERSE_SIZES,
    parameter SEED_AW = $clog2(NUM_MODULI * SEED_WORDS),
    parameter STEP_AW = $clog2(NUM_MODULI * STEP_WORDS),
    parameter SLOT_W = 4
) (
    input  wire [  MOD_W-1:0] mod_index,
    input  wire               inverse,
    input  wire               lpoint,
    input  wire [        1:0] size,
    input  wire [ SLOT_W-1:0] slot,
    output wire               used,
    output wire [SEED_AW-1:0] seed_addr,
    output wire [STEP_AW-1:0] step_addr
);

  // per modulus: the two L-point factors, then nine seeds for each R-point
  // configuration whose pass is active in this layer, forward sizes first
  localparam integer FIRST_FORWARD = 4 - FORWARD_SIZES;
  localparam integer FIRST_INVERSE = 4 - INVERSE_SIZES;
  localparam [SEED_AW-1:0] SEED_STRIDE = SEED_WORDS[SEED_AW-1:0];
  localparam [STEP_AW-1:0] STEP_STRIDE = STEP_WORDS[STEP_AW-1:0];
  localparam [2:0] FORWARD_BASE = FIRST_FORWARD[2:0];
  localparam [2:0] INVERSE_BASE = FIRST_INVERSE[2:0];
  localparam [2:0] FORWARD_COUNT = FORWARD_SIZES[2:0];
  localparam [3:0] SLOTS = REC_SLOTS[3:0];

  wire [2:0] size_wide = {1'b0, size};
  // in layers where every size is active the comparison is constant
  /* verilator lint_off UNSIGNED */
  wire active = inverse ? (size_wide >= INVERSE_BASE) : (size_wide >= FORWARD_BASE);
  /* verilator lint_on UNSIGNED */
  wire [2:0] block = inverse ? FORWARD_COUNT + size_wide - INVERSE_BASE : size_wide - FORWARD_BASE;
  wire [SEED_AW-1:0] block_words = {{SEED_AW - 3{1'b0}}, block} * SLOTS;
  wire [SEED_AW-1:0] seed_offset = lpoint ? {{SEED_AW - 1{1'b0}}, inverse}
                                          : block_words + {{SEED_AW - 2{1'b0}}, 2'd2} + {{SEED_AW - SLOT_W{1'b0}}, slot};

  assign used = lpoint || active;
  assign seed_addr = {{SEED_AW - MOD_W{1'b0}}, mod_index} * SEED_STRIDE + seed_offset;
  assign step_addr = {{STEP_AW - MOD_W{1'b0}}, mod_index} * STEP_STRIDE
                     + {{STEP_AW - 3{1'b0}}, block};

endmodule
