`include "dbf_defs.vh"

module dbf_pmr_gate #(
    parameter [`DBF_NUM_UNITS-1:0] UNITS_PRESENT = {`DBF_NUM_UNITS{1'b1}},
    parameter HOLD_CYCLES = 8
) (
    input wire clk,
    input wire rst,

    input wire                      gate_enable,
    input wire                      force_open,
    input wire [`DBF_NUM_UNITS-1:0] unit_lookahead,
    input wire [`DBF_NUM_UNITS-1:0] unit_busy,

    output wire [`DBF_NUM_UNITS-1:0] unit_clock_enable,
    output wire [`DBF_NUM_UNITS-1:0] unit_clock_ready
);

  localparam NUM_UNITS = `DBF_NUM_UNITS;
  localparam IDLE_W = $clog2(HOLD_CYCLES + 1);
  localparam [IDLE_W-1:0] IDLE_LIMIT = HOLD_CYCLES;

  reg     [NUM_UNITS*IDLE_W-1:0] idle_count_reg;
  reg     [NUM_UNITS*IDLE_W-1:0] idle_count_next;
  reg     [       NUM_UNITS-1:0] enable_reg;
  reg     [       NUM_UNITS-1:0] enable_next;
  reg     [       NUM_UNITS-1:0] ready_reg;

  integer                        u;

  // The NTT takes its copy of a modulus entry during a MODLOAD, which runs on
  // the memory unit, so its gate also follows the memory unit. The table
  // pushes the entry at least 65 cycles after the MODLOAD issues, long after
  // the gate has opened.
  reg     [       NUM_UNITS-1:0] active;

  always @* begin
    active = unit_lookahead | unit_busy;
    active[`DBF_UNIT_NTT] = active[`DBF_UNIT_NTT] || active[`DBF_UNIT_MEM];
  end

  // idle counters
  always @* begin
    for (u = 0; u < NUM_UNITS; u = u + 1) begin
      if (active[u]) begin
        idle_count_next[u*IDLE_W+:IDLE_W] = {IDLE_W{1'b0}};
      end else if (idle_count_reg[u*IDLE_W+:IDLE_W] != IDLE_LIMIT) begin
        idle_count_next[u*IDLE_W+:IDLE_W] = idle_count_reg[u*IDLE_W+:IDLE_W] + 1'b1;
      end else begin
        idle_count_next[u*IDLE_W+:IDLE_W] = IDLE_LIMIT;
      end

      enable_next[u] = UNITS_PRESENT[u]
          && (force_open || !gate_enable || idle_count_next[u*IDLE_W+:IDLE_W] != IDLE_LIMIT);
    end

    // the command processor runs on the cluster gate alone
    enable_next[`DBF_UNIT_CP] = 1'b1;
  end

  // A gate counts as ready only once it has been enabled for a whole cycle,
  // so the unit has seen a clock edge before the first issue.
  always @(posedge clk) begin
    if (rst) begin
      idle_count_reg <= {NUM_UNITS * IDLE_W{1'b0}};
      enable_reg     <= {NUM_UNITS{1'b1}};
      ready_reg      <= {NUM_UNITS{1'b0}};
    end else begin
      idle_count_reg <= idle_count_next;
      enable_reg     <= enable_next;
      ready_reg      <= enable_next & enable_reg;
    end
  end

  assign unit_clock_enable = enable_reg;
  assign unit_clock_ready  = ready_reg;

endmodule
