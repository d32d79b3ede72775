module dbf_spm_switch_reg #(
    parameter LANES = 256,
    parameter LOG_L = 8,
    parameter FIRST_STAGE = 0,
    parameter NUM_STAGES = 4,
    parameter ASCENDING = 1,
    parameter MAP_GROUPS = 4,
    parameter SOURCES = 1
) (
    input  wire                                             clk,
    input  wire                                             rst,
    /* verilator lint_off UNUSEDSIGNAL */
    // one map {k, c} per stage, group of pairs and source, of which stages
    // short of the top one ignore the high bits
    input  wire [NUM_STAGES*MAP_GROUPS*SOURCES*2*LOG_L-1:0] map,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                              SOURCES-1:0] pick,
    output wire [                   NUM_STAGES*LANES/2-1:0] swap
);

  localparam PAIRS = LANES / 2;
  localparam GROUP_PAIRS = PAIRS / MAP_GROUPS;

  genvar i;
  genvar g;
  genvar j;
  genvar source;
  generate
    for (i = 0; i < NUM_STAGES; i = i + 1) begin : g_stage
      localparam integer S = ASCENDING ? FIRST_STAGE + i : FIRST_STAGE - i;
      localparam integer SPAN = 1 << S;
      localparam integer WIDTH = (SPAN < GROUP_PAIRS) ? SPAN : GROUP_PAIRS;

      for (g = 0; g < MAP_GROUPS; g = g + 1) begin : g_group
        localparam integer BASE = (g * GROUP_PAIRS) % SPAN;
        wire [WIDTH-1:0] setting;

        // the settings of the pair positions below bit S that this group uses
        for (j = 0; j < WIDTH; j = j + 1) begin : g_setting
          localparam integer POSITION = BASE + j;
          localparam [S:0] OFFSET = POSITION[S:0];
          wire [SOURCES-1:0] candidate;

          // every source computes its setting before the pick arrives, and
          // the pick, one-hot or zero, selects it with an and-or
          for (source = 0; source < SOURCES; source = source + 1) begin : g_source
            localparam integer MAP_AT = ((i * MAP_GROUPS + g) * SOURCES + source) * 2 * LOG_L;

            wire [S:0] k = map[MAP_AT+LOG_L+:S+1];
            wire [S:0] c = map[MAP_AT+:S+1];
            /* verilator lint_off UNUSEDSIGNAL */
            // only the top bit of the sum is a setting
            wire [S:0] target = k * OFFSET + c;
            /* verilator lint_on UNUSEDSIGNAL */
            assign candidate[source] = target[S];
          end

          assign setting[j] = |(pick & candidate);
        end

        // pair p takes setting p mod SPAN
        dbf_copy_reg #(
            .WIDTH (WIDTH),
            .COPIES(GROUP_PAIRS / WIDTH),
            .RESET (0)
        ) u_copy (
            .clk(clk),
            .rst(rst),
            .d  (setting),
            .q  (swap[i*PAIRS+g*GROUP_PAIRS+:GROUP_PAIRS])
        );
      end
    end
  endgenerate

endmodule
