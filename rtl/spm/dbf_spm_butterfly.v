module dbf_spm_butterfly #(
    parameter LANES = 256,
    parameter LOG_L = 8,
    parameter WIDTH = 32,
    parameter FIRST_STAGE = 0,
    parameter NUM_STAGES = 4,
    parameter ASCENDING = 1
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // a network that stops short of the top stage ignores the high bits
    input  wire [      LOG_L-1:0] k,
    input  wire [      LOG_L-1:0] c,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [WIDTH*LANES-1:0] in_data,
    output wire [WIDTH*LANES-1:0] out_data
);

  localparam LEVEL_W = WIDTH * LANES;

  wire [LEVEL_W*(NUM_STAGES+1)-1:0] level;

  assign level[LEVEL_W-1:0] = in_data;

  genvar i;
  genvar j;
  genvar p;
  generate
    for (i = 0; i < NUM_STAGES; i = i + 1) begin : g_stage
      localparam integer S = ASCENDING ? FIRST_STAGE + i : FIRST_STAGE - i;
      localparam integer SPAN = 1 << S;
      localparam integer IN_BASE = LEVEL_W * i;
      localparam integer OUT_BASE = LEVEL_W * (i + 1);

      wire [SPAN-1:0] swap;

      // switch settings
      for (j = 0; j < SPAN; j = j + 1) begin : g_switch
        localparam [S:0] OFFSET = j;
        /* verilator lint_off UNUSEDSIGNAL */
        // only the top bit of the sum sets the switch
        wire [S:0] target = k[S:0] * OFFSET + c[S:0];
        /* verilator lint_on UNUSEDSIGNAL */
        assign swap[j] = target[S];
      end

      // lane pairs that differ in bit S
      for (p = 0; p < LANES / 2; p = p + 1) begin : g_pair
        localparam integer LOW = (p / SPAN) * 2 * SPAN + p % SPAN;
        localparam integer HIGH = LOW + SPAN;
        localparam integer SWITCH = p % SPAN;

        wire [WIDTH-1:0] low_in = level[IN_BASE+WIDTH*LOW+:WIDTH];
        wire [WIDTH-1:0] high_in = level[IN_BASE+WIDTH*HIGH+:WIDTH];

        assign level[OUT_BASE+WIDTH*LOW+:WIDTH]  = swap[SWITCH] ? high_in : low_in;
        assign level[OUT_BASE+WIDTH*HIGH+:WIDTH] = swap[SWITCH] ? low_in : high_in;
      end
    end
  endgenerate

  assign out_data = level[LEVEL_W*NUM_STAGES+:LEVEL_W];

endmodule
