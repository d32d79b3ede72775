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

  // the instance name that holds a bound probe, from its own path
  function automatic string parent_name(string path);
    int last = -1;
    int previous = -1;
    for (int i = 0; i < path.len(); i++) begin
      if (path[i] == ".") begin
        previous = last;
        last = i;
      end
    end
    if (last < 0) return path;
    return path.substr(previous + 1, last - 1);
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
