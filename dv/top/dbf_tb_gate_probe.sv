module dbf_tb_gate_probe (
    input logic clk_in,
    input logic enable
);

  import dbf_tb_pkg::*;
  import dbf_tb_probe_pkg::*;

  localparam longint unsigned PERIOD = 2500;

  int cluster;
  string gate;

  initial begin
    cluster = cluster_of_path($sformatf("%m"));
    gate = gate_name($sformatf("%m"));
    gate_present[cluster][gate] = 1;
  end

  always @(posedge clk_in) begin
    if (gate_record[cluster] && enable) gate_stamps[cluster][gate].push_back($time / PERIOD);
  end

endmodule
