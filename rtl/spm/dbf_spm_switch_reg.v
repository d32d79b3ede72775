module dbf_spm_switch_reg #(
    parameter LANES = 256,
    parameter LOG_L = 8,
    parameter FIRST_STAGE = 0,
    parameter NUM_STAGES = 4,
    parameter ASCENDING = 1
) (
    input  wire                          clk,
    input  wire                          rst,
    /* verilator lint_off UNUSEDSIGNAL */
    // one map {k, c} per stage, of which stages short of the top one ignore the high bits
    input  wire [NUM_STAGES*2*LOG_L-1:0] map,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [NUM_STAGES*LANES/2-1:0] swap
);

  localparam PAIRS = LANES / 2;

  genvar i;
  genvar j;
  generate
    for (i = 0; i < NUM_STAGES; i = i + 1) begin : g_stage
      localparam integer S = ASCENDING ? FIRST_STAGE + i : FIRST_STAGE - i;
      localparam integer SPAN = 1 << S;

      wire [     S:0] k = map[(2*i+1)*LOG_L+:S+1];
      wire [     S:0] c = map[2*i*LOG_L+:S+1];
      wire [SPAN-1:0] setting;

      // one setting per pair position below bit S
      for (j = 0; j < SPAN; j = j + 1) begin : g_setting
        localparam [S:0] OFFSET = j;
        /* verilator lint_off UNUSEDSIGNAL */
        // only the top bit of the sum is a setting
        wire [S:0] target = k * OFFSET + c;
        /* verilator lint_on UNUSEDSIGNAL */
        assign setting[j] = target[S];
      end

      // pair p takes setting p mod SPAN from copy p / SPAN
      dbf_copy_reg #(
          .WIDTH (SPAN),
          .COPIES(PAIRS / SPAN),
          .RESET (0)
      ) u_copy (
          .clk(clk),
          .rst(rst),
          .d  (setting),
          .q  (swap[i*PAIRS+:PAIRS])
      );
    end
  endgenerate

endmodule
