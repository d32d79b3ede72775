module dbf_spm_butterfly #(
    parameter LANES = 256,
    parameter WIDTH = 32,
    parameter FIRST_STAGE = 0,
    parameter NUM_STAGES = 4,
    parameter ASCENDING = 1
) (
    input  wire [NUM_STAGES*LANES/2-1:0] swap,
    input  wire [       WIDTH*LANES-1:0] in_data,
    output wire [       WIDTH*LANES-1:0] out_data
);

  localparam LEVEL_W = WIDTH * LANES;
  localparam PAIRS = LANES / 2;

  wire [LEVEL_W*(NUM_STAGES+1)-1:0] level;

  assign level[LEVEL_W-1:0] = in_data;

  genvar i;
  genvar p;
  generate
    for (i = 0; i < NUM_STAGES; i = i + 1) begin : g_stage
      localparam integer S = ASCENDING ? FIRST_STAGE + i : FIRST_STAGE - i;
      localparam integer SPAN = 1 << S;
      localparam integer IN_BASE = LEVEL_W * i;
      localparam integer OUT_BASE = LEVEL_W * (i + 1);

      // lane pairs that differ in bit S, each with its own setting
      for (p = 0; p < PAIRS; p = p + 1) begin : g_pair
        localparam integer LOW = (p / SPAN) * 2 * SPAN + p % SPAN;
        localparam integer HIGH = LOW + SPAN;

        wire             exchange = swap[i*PAIRS+p];
        wire [WIDTH-1:0] low_in = level[IN_BASE+WIDTH*LOW+:WIDTH];
        wire [WIDTH-1:0] high_in = level[IN_BASE+WIDTH*HIGH+:WIDTH];

        assign level[OUT_BASE+WIDTH*LOW+:WIDTH]  = exchange ? high_in : low_in;
        assign level[OUT_BASE+WIDTH*HIGH+:WIDTH] = exchange ? low_in : high_in;
      end
    end
  endgenerate

  assign out_data = level[LEVEL_W*NUM_STAGES+:LEVEL_W];

endmodule
