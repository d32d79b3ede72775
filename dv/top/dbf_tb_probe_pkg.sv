package dbf_tb_probe_pkg;

  import dbf_tb_pkg::*;

  // clock-gate enables, as cycle stamps of every enabled cycle
  longint unsigned gate_stamps[NUM_CLUSTERS][string][$];
  bit gate_present[NUM_CLUSTERS][string];
  bit gate_record[NUM_CLUSTERS];

  // scratchpad light sleep
  int sleep_entries[NUM_CLUSTERS];
  longint unsigned sleep_gap_min[NUM_CLUSTERS];
  longint unsigned sleep_gap_max[NUM_CLUSTERS];
  int banks_asleep[NUM_CLUSTERS];
  int wakes_by_pulse[NUM_CLUSTERS];
  int requests_met_sleep[NUM_CLUSTERS];
  longint unsigned wake_wait_max[NUM_CLUSTERS];

  function automatic void sleep_stats_clear(int c);
    sleep_entries[c] = 0;
    sleep_gap_min[c] = '1;
    sleep_gap_max[c] = 0;
    wakes_by_pulse[c] = 0;
    requests_met_sleep[c] = 0;
    wake_wait_max[c] = 0;
  endfunction

  // switch cycles with a full route queue
  longint unsigned route_full_cycles[NUM_CLUSTERS];

  // a clock gate by its instance path below the cluster, from the path of its bound probe
  function automatic string gate_name(string path);
    int first = 0;
    int last = path.len();
    for (int i = 0; i + 10 <= path.len(); i++) begin
      if (path.substr(i, i + 9) == "u_cluster.") first = i + 10;
    end
    for (int i = path.len() - 1; i >= first; i--) begin
      if (path[i] == ".") begin
        last = i;
        break;
      end
    end
    return path.substr(first, last - 1);
  endfunction

  // the gate of a unit, by unit number
  function automatic string unit_gate(int unit);
    return $sformatf("u_core.g_unit_gate[%0d].u_gate", unit);
  endfunction

  function automatic longint unsigned enabled_between(int c, string gate, longint unsigned first,
                                                      longint unsigned last);
    longint unsigned count = 0;
    if (!gate_stamps[c].exists(gate)) return 0;
    foreach (gate_stamps[c][gate][i]) begin
      if (gate_stamps[c][gate][i] >= first && gate_stamps[c][gate][i] <= last) count++;
    end
    return count;
  endfunction

endpackage
