`include "dbf_defs.vh"

module dbf_gate_window (
    input logic clk,
    input logic ntt_issue,
    input logic ntt_done,
    input logic power_off,
    input logic [`DBF_NUM_UNITS-1:0] unit_enable
);

  import dbf_tb_pkg::*;

  localparam longint unsigned PERIOD = 2500;

  // The simulator writes one activity file for the whole run, so a window is
  // taken as the difference of two runs of the same seed, one stopped at its
  // start and one at its end. Handshakes are sampled on the falling edge,
  // because the units' gated clocks rise in the same time step as clk.
  string window;
  string edge_name;
  string saif_path;
  int unsigned window_limit;
  bit enabled;
  bit started;
  bit armed;
  int unsigned count;
  longint unsigned start_cycle;
  longint unsigned enabled_cycles[`DBF_NUM_UNITS];

  initial begin
    enabled = cluster_of_path($sformatf("%m")) == 0 && $value$plusargs("window=%s", window);
    if (!$value$plusargs("window_edge=%s", edge_name)) edge_name = "end";
    if (!$value$plusargs("window_limit=%d", window_limit)) window_limit = 400;
    if (enabled) begin
      if (!$value$plusargs("saif=%s", saif_path))
        $fatal(1, "no +saif= given for the activity window");
      $dumpfile(saif_path);
      $dumpvars;
    end
  end

  task automatic stop(string where);
    longint unsigned length = $time / PERIOD - start_cycle;
    $display("activity window %s %s at cycle %0d", window, where, $time / PERIOD);
    if (where == "end") begin
      for (int unit = 0; unit < `DBF_NUM_UNITS; unit++) begin
        $display("activity window %s unit %0d clock enabled on %0d of %0d cycles", window, unit,
                 enabled_cycles[unit], length);
      end
    end
    $finish;
  endtask

  // unit clock enables inside the window
  always @(negedge clk) begin
    if (enabled && started) begin
      for (int unit = 0; unit < `DBF_NUM_UNITS; unit++) begin
        if (unit_enable[unit]) enabled_cycles[unit]++;
      end
    end
  end

  // NTT-busy: from the first NTT issue until the NTT clock gate closes again
  int unsigned issues;
  int unsigned dones;

  always @(negedge clk) begin
    if (enabled && window == "busy") begin
      if (!started && ntt_issue) begin
        started = 1;
        start_cycle = $time / PERIOD;
        if (edge_name == "start") stop("start");
      end
      if (started) begin
        if (ntt_issue) issues++;
        if (ntt_done) dones++;
        if (!unit_enable[`DBF_UNIT_NTT]) begin
          $display("activity window busy held %0d NTT issues and %0d reports", issues, dones);
          stop("end");
        end
      end
    end
  end

  // quiesced: a fixed number of cycles from the switch-off acknowledge
  always @(negedge clk) begin
    if (enabled && window == "quiesced") begin
      if (!power_off) armed = 1;
      if (armed && !started && power_off) begin
        started = 1;
        start_cycle = $time / PERIOD;
        if (edge_name == "start") stop("start");
      end else if (started) begin
        if (!power_off) $fatal(1, "the compute domain was switched on inside the quiesced window");
        count++;
        if (count == window_limit) stop("end");
      end
    end
  end

endmodule
