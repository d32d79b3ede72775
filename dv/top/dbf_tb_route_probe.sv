`include "dbf_defs.vh"

module dbf_tb_route_probe (
    input logic                      clk,
    input logic                      rst,
    input logic [`DBF_NUM_UNITS-1:0] chain_out_room,
    input logic [`DBF_NUM_UNITS-1:0] chain_in_room
);

  import dbf_tb_pkg::*;
  import dbf_tb_probe_pkg::*;

  localparam logic [`DBF_NUM_UNITS-1:0] PRODUCERS =
      (1 << `DBF_UNIT_NTT) | (1 << `DBF_UNIT_EWU) | (1 << `DBF_UNIT_KXU) | (1 << `DBF_UNIT_P2U);
  localparam logic [`DBF_NUM_UNITS-1:0] CONSUMERS =
      (1 << `DBF_UNIT_EWU) | (1 << `DBF_UNIT_NTT) | (1 << `DBF_UNIT_P2U);

  int cluster;

  initial cluster = cluster_of_path($sformatf("%m"));

  // the switch clock may be gated, but a full queue only changes on its edges
  always @(posedge clk) begin
    if (!rst && ((chain_out_room & PRODUCERS) != PRODUCERS || (chain_in_room & CONSUMERS) != CONSUMERS))
      route_full_cycles[cluster]++;
  end

endmodule
