`include "dbf_defs.vh"

module dbf_tb_sleep_probe #(
    parameter int LANES = 16
) (
    input logic                                  clk,
    input logic                                  rst,
    input logic                                  sleep_enable,
    input logic [    `DBF_SPM_CLIENTS-1:0]       s_rd_req_valid,
    input logic [    `DBF_SPM_CLIENTS-1:0]       s_rd_req_ready,
    input logic [    `DBF_SPM_CLIENTS-1:0]       s_wr_req_valid,
    input logic [    `DBF_SPM_CLIENTS-1:0]       s_wr_req_ready,
    input logic [    `DBF_SPM_CLIENTS-1:0]       s_wr_req_mode,
    input logic [`DBF_SPM_CLIENTS*LANES-1:0]     s_wr_req_mask,
    input logic [    `DBF_SPM_CLIENTS-1:0]       s_wake,
    input logic [               LANES-1:0]       bank_asleep
);

  import dbf_tb_pkg::*;
  import dbf_tb_probe_pkg::*;

  localparam int CLIENTS = `DBF_SPM_CLIENTS;

  int cluster;
  longint unsigned cycle;
  longint unsigned last_use[LANES];
  longint unsigned woken_at[LANES];
  logic [LANES-1:0] asleep_before;
  bit rd_waiting[CLIENTS];
  bit wr_waiting[CLIENTS];
  bit rd_met[CLIENTS];
  bit wr_met[CLIENTS];
  longint unsigned rd_since[CLIENTS];
  longint unsigned wr_since[CLIENTS];

  initial begin
    cluster = cluster_of_path($sformatf("%m"));
    sleep_stats_clear(cluster);
  end

  function automatic logic [LANES-1:0] write_claim(int k);
    if (s_wr_req_mode[k]) return '1;
    return s_wr_req_mask[k*LANES+:LANES];
  endfunction

  // a bank counts as asleep until its wake time has passed
  function automatic bit meets_sleep(logic [LANES-1:0] claim);
    for (int b = 0; b < LANES; b++) begin
      if (claim[b] && (bank_asleep[b] || cycle < woken_at[b] + `DBF_WAKE_CYCLES - 1)) return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (rst) begin
      for (int b = 0; b < LANES; b++) begin
        last_use[b] = cycle;
        woken_at[b] = 0;
      end
      asleep_before = '0;
      for (int k = 0; k < CLIENTS; k++) begin
        rd_waiting[k] = 0;
        wr_waiting[k] = 0;
      end
    end else begin
      for (int b = 0; b < LANES; b++) begin
        if (bank_asleep[b] && !asleep_before[b]) begin
          longint unsigned gap;
          gap = cycle - last_use[b];
          sleep_entries[cluster]++;
          if (gap < sleep_gap_min[cluster]) sleep_gap_min[cluster] = gap;
          if (gap > sleep_gap_max[cluster]) sleep_gap_max[cluster] = gap;
        end
        if (!bank_asleep[b] && asleep_before[b]) woken_at[b] = cycle;
      end
      if (|s_wake && |bank_asleep) wakes_by_pulse[cluster]++;

      // requests that find a bank asleep, and how long they wait
      for (int k = 0; k < CLIENTS; k++) begin
        if (s_rd_req_valid[k] && !rd_waiting[k]) begin
          rd_waiting[k] = 1;
          rd_since[k] = cycle;
          rd_met[k] = meets_sleep('1);
        end
        if (s_wr_req_valid[k] && !wr_waiting[k]) begin
          wr_waiting[k] = 1;
          wr_since[k] = cycle;
          wr_met[k] = meets_sleep(write_claim(k));
        end
        if (s_rd_req_valid[k] && s_rd_req_ready[k]) begin
          rd_waiting[k] = 0;
          if (rd_met[k]) begin
            requests_met_sleep[cluster]++;
            if (cycle - rd_since[k] > wake_wait_max[cluster]) wake_wait_max[cluster] = cycle - rd_since[k];
          end
          for (int b = 0; b < LANES; b++) last_use[b] = cycle;
        end
        if (s_wr_req_valid[k] && s_wr_req_ready[k]) begin
          logic [LANES-1:0] claim;
          claim = write_claim(k);
          wr_waiting[k] = 0;
          if (wr_met[k]) begin
            requests_met_sleep[cluster]++;
            if (cycle - wr_since[k] > wake_wait_max[cluster]) wake_wait_max[cluster] = cycle - wr_since[k];
          end
          for (int b = 0; b < LANES; b++) if (claim[b]) last_use[b] = cycle;
        end
      end
      if (|s_wake || !sleep_enable) begin
        for (int b = 0; b < LANES; b++) last_use[b] = cycle;
      end
      asleep_before = bank_asleep;
      banks_asleep[cluster] = $countones(bank_asleep);
    end
  end

endmodule
