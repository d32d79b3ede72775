
module dbf_tb_unit_monitor (
    input logic clk,
    input logic s_issue_valid,
    input logic s_issue_ready,
    input logic m_done_valid,
    input logic m_done_ready
);

  import dbf_tb_pkg::*;

  localparam longint unsigned PERIOD = 2500;

  int cluster;

  initial cluster = cluster_of_path($sformatf("%m"));

  // the unit clock may be gated, so time comes from the simulator
  always @(posedge clk) begin
    if (s_issue_valid && s_issue_ready && ntt_first_issue[cluster] == 0) ntt_first_issue[cluster] = $time / PERIOD;
    if (m_done_valid && m_done_ready) ntt_last_done[cluster] = $time / PERIOD;
  end

endmodule
