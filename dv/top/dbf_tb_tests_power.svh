  import dbf_tb_probe_pkg::*;

  task automatic power_request(int c, output bit accepted);
    if (c == 0) g_cluster[0].u_power.request(accepted);
    else g_cluster[1].u_power.request(accepted);
  endtask

  task automatic power_release(int c);
    if (c == 0) g_cluster[0].u_power.release_request();
    else g_cluster[1].u_power.release_request();
  endtask

  task automatic power_drop_request(int c);
    if (c == 0) g_cluster[0].u_power.drop_request();
    else g_cluster[1].u_power.drop_request();
  endtask

  task automatic power_wait_off(int c);
    if (c == 0) g_cluster[0].u_power.wait_off();
    else g_cluster[1].u_power.wait_off();
  endtask

  function automatic int reads_in_flight(int c);
    if (c == 0) return g_cluster[0].u_hbm0.reads_outstanding + g_cluster[0].u_hbm1.reads_outstanding;
    return g_cluster[1].u_hbm0.reads_outstanding + g_cluster[1].u_hbm1.reads_outstanding;
  endfunction

  function automatic int writes_in_flight(int c);
    if (c == 0) return g_cluster[0].u_hbm0.writes_outstanding + g_cluster[0].u_hbm1.writes_outstanding;
    return g_cluster[1].u_hbm0.writes_outstanding + g_cluster[1].u_hbm1.writes_outstanding;
  endfunction

  localparam int PIN_ACK = 0;
  localparam int PIN_DOWN = 1;
  localparam int PIN_RET = 2;
  localparam int PIN_ISO = 3;
  localparam int PIN_ACCEPTN = 4;

  function automatic bit [4:0] power_pins(int c);
    if (c == 0)
      return {g_cluster[0].qacceptn, g_cluster[0].pwr_iso_req, g_cluster[0].pwr_ret_req, g_cluster[0].pwr_down_req,
              g_cluster[0].pwr_down_ack};
    return {g_cluster[1].qacceptn, g_cluster[1].pwr_iso_req, g_cluster[1].pwr_ret_req, g_cluster[1].pwr_down_req,
            g_cluster[1].pwr_down_ack};
  endfunction

  // the cycle of every change of the power ports, until stopped
  longint unsigned pin_rise[NUM_CLUSTERS][5];
  longint unsigned pin_fall[NUM_CLUSTERS][5];
  bit pin_watch[NUM_CLUSTERS];

  task automatic watch_power_pins(int c);
    bit [4:0] previous = power_pins(c);
    foreach (pin_rise[c][i]) begin
      pin_rise[c][i] = 0;
      pin_fall[c][i] = 0;
    end
    pin_watch[c] = 1;
    while (pin_watch[c]) begin
      bit [4:0] now;
      @(posedge clk);
      now = power_pins(c);
      for (int i = 0; i < 5; i++) begin
        if (now[i] && !previous[i]) pin_rise[c][i] = cycle;
        if (!now[i] && previous[i]) pin_fall[c][i] = cycle;
      end
      previous = now;
    end
  endtask

  function automatic bit cluster_qactive(int c);
    if (c == 0) return g_cluster[0].qactive;
    return g_cluster[1].qactive;
  endfunction

  // what the power switch saw of the compute domain while it was isolated
  task automatic check_isolation(int c, int power_ups);
    longint unsigned noise_cycles;
    longint unsigned iso_cycles;
    int leaks[3];
    int lost;
    int not_reset;
    int seen_ups;
    if (c == 0) begin
      noise_cycles = g_cluster[0].u_power.noise_cycles;
      iso_cycles = g_cluster[0].u_power.iso_cycles;
      leaks = '{g_cluster[0].u_power.clamp_leaks, g_cluster[0].u_power.kept_leaks, g_cluster[0].u_power.port_leaks};
      lost = g_cluster[0].u_power.retained_lost;
      not_reset = g_cluster[0].u_power.not_reset;
      seen_ups = g_cluster[0].u_power.power_ups;
    end else begin
      noise_cycles = g_cluster[1].u_power.noise_cycles;
      iso_cycles = g_cluster[1].u_power.iso_cycles;
      leaks = '{g_cluster[1].u_power.clamp_leaks, g_cluster[1].u_power.kept_leaks, g_cluster[1].u_power.port_leaks};
      lost = g_cluster[1].u_power.retained_lost;
      not_reset = g_cluster[1].u_power.not_reset;
      seen_ups = g_cluster[1].u_power.power_ups;
    end
    check(seen_ups == power_ups && noise_cycles > 300 && iso_cycles > noise_cycles,
          $sformatf("cluster %0d compute domain driven with random values for %0d of %0d isolated cycles in %0d power-ups",
                    c, noise_cycles, iso_cycles, seen_ups));
    check(leaks[0] == 0, $sformatf("cluster %0d clamps hold their values while isolated (%0d cycles differ)", c,
                                   leaks[0]));
    check(leaks[1] == 0, $sformatf("cluster %0d register file sees the ring positions from before isolation (%0d cycles differ)",
                                   c, leaks[1]));
    check(leaks[2] == 0, $sformatf("cluster %0d memory ports hold still while isolated (%0d cycles differ)", c,
                                   leaks[2]));
    check(lost == 0, $sformatf("cluster %0d ring positions and halt status retained at power-up (%0d lost)", c, lost));
    check(not_reset == 0, $sformatf("cluster %0d compute-domain outputs at reset values when isolation ends (%0d not)",
                                    c, not_reset));
  endtask

  // packets through cluster 0 while it is off, absorbed past cluster 1
  function automatic xch_beat_t ring_beat(int p, int k);
    xch_beat_t beat;
    beat.data = {16{$urandom()}};
    beat.last = k == 2;
    beat.id = 2;
    beat.dest = 3;
    beat.user = 32'h5a00_0000 | 32'(p);
    return beat;
  endfunction

  // clock-gate share of the units an NTT stream does not use
  task automatic test_gate_share(int c);
    string idle_gates[4] = '{unit_gate(`DBF_UNIT_MSA), unit_gate(`DBF_UNIT_AUT), unit_gate(`DBF_UNIT_KXU),
                             unit_gate(`DBF_UNIT_P2U)};
    string unit_names[4] = '{"array", "automorphism", "key-expansion", "power-of-two"};
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    longint unsigned first;
    longint unsigned last;
    real share;
    host[c].setup();
    load_moduli(c, 0, 0, 3);
    for (int m = 0; m < 3; m++) load_random(c, 0, m * span, logn, m);
    host[c].wait_quiet();
    host[c].replay();

    gate_record[c] = 1;
    first = cycle;
    for (int i = 0; i < 32; i++)
      host[c].post(0, make_instr(i % 2 ? `DBF_OP_INTT : `DBF_OP_NTT, .logn(logn), .modulus(i % 3),
                                 .src0((i % 3) * span), .dst0((3 + i % 8) * span)));
    host[c].doorbell(0);
    host[c].wait_quiet();
    last = ntt_last_done[c];
    gate_record[c] = 0;
    host[c].replay();
    expect_all_ok(c);
    check(last > first, $sformatf("cluster %0d NTT stream spans %0d cycles", c, last - first));

    foreach (idle_gates[g]) begin
      longint unsigned enabled = enabled_between(c, idle_gates[g], first, last);
      share = 100.0 * real'(enabled) / real'(last - first);
      check(gate_present[c].exists(idle_gates[g]), $sformatf("cluster %0d has a clock gate %s", c, idle_gates[g]));
      if (c == 0)
        figure($sformatf("%s unit clock-enabled during an NTT-only stream of 32 limbs of 2^%0d, percent of cycles",
                         unit_names[g], logn), share, 1.0, "%");
      check(share < 1.0, $sformatf("cluster %0d %s enabled on %0.3f%% of %0d cycles", c, idle_gates[g], share,
                                   last - first));
    end
    share = 100.0 * real'(enabled_between(c, unit_gate(`DBF_UNIT_NTT), first, last)) / real'(last - first);
    check(share > 50.0, $sformatf("cluster %0d NTT gate open on %0.1f%% of the stream", c, share));
  endtask

  // Q-channel drain, power-down with retention, deny on time-out
  task automatic test_qchannel_drain(int c);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    int unsigned words[];
    longint unsigned bad_image;
    bit accepted;
    bit [31:0] value;
    bit [31:0] heads[4];
    bit [31:0] halted_status;
    int in_flight_at_request;
    int unfetched;
    int in_flight_at_accept = -1;
    int fail_index;
    bit [31:0] heads_off;
    xch_beat_t ring_sent[$];
    int ring_differ;
    host[c].setup();
    host[c].write_reg(`DBF_R_PM_CTRL, 1);
    load_moduli(c, 0, 0, 1);

    // a poisoned buffer and good data, both to survive the power-down
    load_random(c, 0, 0, logn, 0);
    load_random(c, 0, span, logn, 0);
    host[c].wait_quiet();
    host[c].replay();
    bad_image = host[c].random_limb(logn, group_q[c][0], words);
    host[c].add_error_region(bad_image, 1024, 2'b10);
    fail_index = host[c].ring_tail[3];
    host[c].submit(3, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(2 * span), .addr(bad_image)));
    host[c].wait_quiet();
    host[c].replay();
    host[c].clear_error_regions();
    host[c].read_reg(host[c].ring_reg(3, `DBF_RR_STATUS), halted_status);
    check(halted_status[0] && halted_status[15:8] == `DBF_ST_AXI_SLVERR,
          $sformatf("cluster %0d failed load halts ring 3 (0x%08x)", c, halted_status));
    host[c].write_reg(`DBF_R_IRQ_STATUS, 32'h2);

    // a request with loads in flight is accepted only after they finish
    for (int i = 0; i < 4; i++) load_random(c, i % 3, (3 + i) * span, logn, 0);
    while (reads_in_flight(c) == 0) @(posedge clk);
    in_flight_at_request = reads_in_flight(c);
    fork
      watch_power_pins(c);
    join_none
    power_request(c, accepted);
    in_flight_at_accept = reads_in_flight(c) + writes_in_flight(c);
    check(accepted, $sformatf("cluster %0d accepts a request made with %0d reads in flight", c,
                              in_flight_at_request));
    check(in_flight_at_accept == 0, $sformatf("cluster %0d has no AXI burst outstanding at the accept (%0d)", c,
                                              in_flight_at_accept));
    host[c].collect();
    host[c].read_reg(`DBF_R_STATUS, value);
    check(value[2] && value[14:8] == 0, $sformatf("cluster %0d quiesced with an empty window (0x%08x)", c, value));
    unfetched = 0;
    for (int r = 0; r < 4; r++) begin
      int behind;
      host[c].read_reg(host[c].ring_reg(r, `DBF_RR_HEAD), heads[r]);
      behind = (host[c].ring_tail[r] - int'(heads[r][15:0])) & ((1 << host[c].ring_log2[r]) - 1);
      if (r != 3) unfetched += behind;
      if (r != 3)
        check(host[c].pending[r].size() == behind,
              $sformatf("cluster %0d ring %0d has a record for every fetched instruction at the accept (%0d waiting, %0d unfetched)",
                        c, r, host[c].pending[r].size(), behind));
    end
    check(cluster_qactive(c) == (unfetched != 0),
          $sformatf("cluster %0d qactive is %0d while quiesced with %0d instructions unfetched", c, cluster_qactive(c),
                    unfetched));
    host[c].replay();

    // isolation, retention and power-off in that order, one cycle apart
    power_wait_off(c);
    host[c].read_reg(`DBF_R_PM_STATUS, value);
    check(value[2:0] == 3, $sformatf("cluster %0d PM_STATUS reads off (%0d)", c, value[2:0]));

    // the ring keeps forwarding through a cluster that is off
    if (c == 0) begin
      int absorbed_before = g_cluster[1].u_link.absorbed.size();
      for (int p = 0; p < 4; p++) begin
        for (int k = 0; k < 3; k++) begin
          xch_beat_t beat = ring_beat(p, k);
          g_cluster[1].u_link.inject(beat);
          ring_sent.push_back(beat);
        end
      end
      repeat (200) @(posedge clk);
      ring_differ = 0;
      for (int i = 0; i < ring_sent.size(); i++) begin
        if (absorbed_before + i >= g_cluster[1].u_link.absorbed.size() ||
            g_cluster[1].u_link.absorbed[absorbed_before+i] != ring_sent[i])
          ring_differ++;
      end
      check(ring_differ == 0, $sformatf("cluster 0 forwards %0d ring beats while off (%0d missing or changed)",
                                        ring_sent.size(), ring_differ));
    end

    // a doorbell while off raises qactive and fetches nothing until power-up
    heads_off = heads[2];
    host[c].post(2, make_instr(`DBF_OP_NTT, .logn(logn), .src0(0), .dst0(8 * span)));
    host[c].doorbell(2);
    repeat (20) @(posedge clk);
    check(cluster_qactive(c), $sformatf("cluster %0d qactive rises after a doorbell while off", c));
    host[c].read_reg(host[c].ring_reg(2, `DBF_RR_HEAD), value);
    check(value == heads_off, $sformatf("cluster %0d fetches nothing while off (HEAD %0d, was %0d)", c, value,
                                        heads_off));
    check(pin_rise[c][PIN_RET] == pin_rise[c][PIN_ISO] + 1 && pin_rise[c][PIN_DOWN] == pin_rise[c][PIN_RET] + 1,
          $sformatf("cluster %0d raises isolation, retention, power-off one cycle apart (%0d, %0d, %0d)", c,
                    pin_rise[c][PIN_ISO], pin_rise[c][PIN_RET], pin_rise[c][PIN_DOWN]));
    check(pin_fall[c][PIN_ACCEPTN] != 0 && pin_rise[c][PIN_ISO] > pin_fall[c][PIN_ACCEPTN],
          $sformatf("cluster %0d isolates after the accept (%0d, %0d)", c, pin_fall[c][PIN_ACCEPTN],
                    pin_rise[c][PIN_ISO]));
    repeat (300) @(posedge clk);
    power_release(c);
    pin_watch[c] = 0;
    host[c].read_reg(`DBF_R_ID, value);
    check(value == `DBF_ID_VALUE, $sformatf("cluster %0d register read right after power-up", c));
    check(pin_fall[c][PIN_DOWN] != 0 && pin_fall[c][PIN_ACK] > pin_fall[c][PIN_DOWN] &&
          pin_fall[c][PIN_RET] > pin_fall[c][PIN_ACK] && pin_fall[c][PIN_ISO] > pin_fall[c][PIN_RET] &&
          pin_rise[c][PIN_ACCEPTN] > pin_fall[c][PIN_ISO],
          $sformatf("cluster %0d powers up in order: down %0d, ack %0d, retention %0d, isolation %0d, accept %0d", c,
                    pin_fall[c][PIN_DOWN], pin_fall[c][PIN_ACK], pin_fall[c][PIN_RET], pin_fall[c][PIN_ISO],
                    pin_rise[c][PIN_ACCEPTN]));

    // ring positions, poison and scratchpad data are retained
    // the other rings may fetch again at once, and replay shows that none of them lost or repeated an instruction
    host[c].read_reg(host[c].ring_reg(3, `DBF_RR_HEAD), value);
    check(value == heads[3], $sformatf("cluster %0d halted ring HEAD %0d kept through power-down (%0d)", c, heads[3],
                                       value));
    host[c].read_reg(host[c].ring_reg(3, `DBF_RR_STATUS), value);
    check(value == halted_status, $sformatf("cluster %0d RING_STATUS kept through power-down (0x%08x)", c, value));
    host[c].compare_rows(0, 2 * span * host[c].rows_per_buffer(), "retained rows");
    host[c].compare_rows(3 * span * host[c].rows_per_buffer(), 4 * span * host[c].rows_per_buffer(),
                         "rows loaded before the accept");
    host[c].resume(3, (fail_index + 1) & ((1 << host[c].ring_log2[3]) - 1));
    expect_failure(c, 1, make_instr(`DBF_OP_SMUL, .logn(logn), .src0(2 * span), .dst0(7 * span), .imm(9)),
                   `DBF_ST_POISONED, "reader of a buffer poisoned before power-down");
    host[c].submit(2, make_instr(`DBF_OP_MUL, .logn(logn), .src0(span), .src1(3 * span), .dst0(9 * span)));
    finish_phase(c, '{8 * span, 9 * span}, '{logn, logn}, "after power-up");
    check_isolation(c, 1);

    // a drain that outlasts Q_TIMEOUT is denied and fetching resumes
    host[c].write_reg(`DBF_R_Q_TIMEOUT, 16);
    for (int i = 0; i < 4; i++) begin
      longint unsigned addr = alloc(c, 64'd4 << logn, 1024);
      host[c].post(i, make_instr(`DBF_OP_INTT, .logn(logn), .src0((3 + i) * span), .dst0((10 + i) * span)));
      host[c].post(i, make_instr(`DBF_OP_STORE, .logn(logn), .src0((10 + i) * span), .addr(addr)));
    end
    for (int r = 0; r < 4; r++) host[c].doorbell(r);
    power_request(c, accepted);
    check(!accepted, $sformatf("cluster %0d denies when the drain outlasts Q_TIMEOUT", c));
    host[c].read_reg(`DBF_R_PM_STATUS, value);
    check(value[2:0] == 5, $sformatf("cluster %0d PM_STATUS reads denied (%0d)", c, value[2:0]));
    power_release(c);
    host[c].write_reg(`DBF_R_Q_TIMEOUT, 32'h0001_0000);
    finish_phase(c, '{10 * span, 11 * span, 12 * span, 13 * span}, '{logn, logn, logn, logn}, "after deny");
    expect_all_ok(c);
  endtask

  // banks sleep after 1,024 idle cycles and are woken ahead of use
  task automatic test_bank_sleep(int c);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    int entries;
    int met;
    bit present;
    xch_beat_t clear_to_send = '{default: '0};
    host[c].setup();
    load_moduli(c, 0, 0, 1);
    load_random(c, 0, 0, logn, 0);
    load_random(c, 0, span, logn, 0);
    host[c].wait_quiet();
    host[c].replay();

    // idle, then an element-wise product and a transform
    sleep_stats_clear(c);
    repeat (1300) @(posedge clk);
    check(banks_asleep[c] == LANES, $sformatf("cluster %0d has every bank asleep after 1,300 idle cycles (%0d)", c,
                                              banks_asleep[c]));
    host[c].submit(1, make_instr(`DBF_OP_MUL, .logn(logn), .src0(0), .src1(span), .dst0(2 * span)));
    host[c].submit(1, make_instr(`DBF_OP_NTT, .logn(logn), .src0(2 * span), .dst0(3 * span)));
    finish_phase(c, '{2 * span, 3 * span}, '{logn, logn}, "after light sleep");

    // idle again, then a load, whose writes meet the sleeping banks
    repeat (1300) @(posedge clk);
    check(banks_asleep[c] == LANES, $sformatf("cluster %0d asleep again (%0d banks)", c, banks_asleep[c]));
    load_random(c, 2, 4 * span, logn, 0);
    finish_phase(c, '{4 * span}, '{logn}, "load after light sleep");

    // idle again, then an automorphism and a lift, whose units read at once
    repeat (1300) @(posedge clk);
    check(banks_asleep[c] == LANES, $sformatf("cluster %0d asleep a third time (%0d banks)", c, banks_asleep[c]));
    host[c].submit(3, make_instr(`DBF_OP_AUTO, .logn(logn), .src0(0), .dst0(6 * span), .imm(5)));
    host[c].submit(3, make_instr(`DBF_OP_P2LIFT, .logn(logn), .src0(span), .dst0(7 * span), .imm(8)));
    finish_phase(c, '{6 * span, 7 * span}, '{logn, logn}, "automorphism and lift after light sleep");
    check(sleep_entries[c] >= 2 * LANES, $sformatf("cluster %0d banks entered sleep %0d times", c, sleep_entries[c]));
    check(sleep_gap_min[c] >= 1024 && sleep_gap_max[c] <= 1026,
          $sformatf("cluster %0d banks sleep after 1,024 idle cycles (%0d to %0d)", c, sleep_gap_min[c],
                    sleep_gap_max[c]));
    check(requests_met_sleep[c] == 0,
          $sformatf("cluster %0d no request meets a sleeping or waking bank (%0d did, waiting up to %0d cycles)", c,
                    requests_met_sleep[c], wake_wait_max[c]));
    if (c == 0) begin
      figure("idle cycles before a bank enters light sleep", sleep_gap_min[c], 1024, " cycles");
      figure("cycles a scratchpad request waited for a bank wake", wake_wait_max[c], `DBF_WAKE_CYCLES, " cycles");
      figure("wakes started ahead of use by a unit's wake pulse", wakes_by_pulse[c], 1);
      figure("requests that met a sleeping or waking bank", requests_met_sleep[c], 0);
    end
    check(wakes_by_pulse[c] >= 1, $sformatf("cluster %0d units wake the banks ahead of use (%0d pulses)", c,
                                            wakes_by_pulse[c]));

    // A SEND whose clear-to-send comes 1,300 cycles after issue. The look-ahead
    // has long fallen, so only the exchange unit's busy flag keeps its banks awake.
    require_unit(c, `DBF_UNIT_XCH, "exchange", present);
    if (present) begin
      met = requests_met_sleep[c];
      host[c].submit(1, send_instr(logn, 0, 3, 200 + c));
      repeat (1300) @(posedge clk);
      clear_to_send.last = 1'b1;
      clear_to_send.id = 3;
      clear_to_send.dest = 2'(c);
      clear_to_send.user[`DBF_XU_KIND] = `DBF_XK_CTS;
      clear_to_send.user[`DBF_XU_XTAG] = 16'(200 + c);
      clear_to_send.user[`DBF_XU_RECV_NUM] = 8'd1;
      if (c == 0) g_cluster[1].u_link.inject(clear_to_send);
      else g_cluster[0].u_link.inject(clear_to_send);
      finish_phase(c, '{}, '{}, "send after a long wait for its clear-to-send");
      check(requests_met_sleep[c] == met,
            $sformatf("cluster %0d a send held 1,300 cycles finds its banks awake (%0d requests met sleep)", c,
                      requests_met_sleep[c] - met));
    end

    // no sleep with SLEEP_ENABLE clear
    host[c].write_reg(`DBF_R_CTRL, 32'h0000_0009);
    entries = sleep_entries[c];
    repeat (1500) @(posedge clk);
    check(banks_asleep[c] == 0 && sleep_entries[c] == entries,
          $sformatf("cluster %0d no bank sleeps with SLEEP_ENABLE clear (%0d asleep)", c, banks_asleep[c]));
    host[c].submit(0, make_instr(`DBF_OP_ADD, .logn(logn), .src0(0), .src1(span), .dst0(5 * span)));
    finish_phase(c, '{5 * span}, '{logn}, "with sleep disabled");
    host[c].write_reg(`DBF_R_CTRL, 32'h0000_000d);
    expect_all_ok(c);
  endtask

  // A cluster reset with qreqn held low, once while a request drains with
  // reads in flight and once while the domain is off. The switch is reset
  // with the cluster, so both resets end with the domain powered, and the
  // cluster must stay quiesced and power down again until qreqn rises.
  task automatic test_qchannel_reset(int c);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    string phases[2] = '{"a reset in a drain", "a reset while off"};
    bit accepted;
    bit [31:0] value;
    bit [4:0] pins;
    int cycles_down;
    int accept_rises;
    host[c].setup();
    foreach (phases[phase]) begin
      host[c].write_reg(`DBF_R_PM_CTRL, 1);
      load_moduli(c, 0, 0, 1);
      for (int i = 0; i < 4; i++) load_random(c, i, i * span, logn, 0);
      if (phase == 0) begin
        while (reads_in_flight(c) == 0) @(posedge clk);
        power_drop_request(c);
        repeat (8) @(posedge clk);
        pins = power_pins(c);
        check(pins[PIN_ACCEPTN] && reads_in_flight(c) != 0,
              $sformatf("cluster %0d still draining with reads in flight before the reset", c));
      end else begin
        host[c].wait_quiet();
        host[c].replay();
        power_request(c, accepted);
        check(accepted, $sformatf("cluster %0d accepts before the reset", c));
        power_wait_off(c);
      end

      reset_cluster(c, 24);
      pins = power_pins(c);
      check(!pins[PIN_ACK], $sformatf("cluster %0d switch on after %s", c, phases[phase]));

      // quiesced until the domain is off again
      cycles_down = 0;
      accept_rises = 0;
      pins = power_pins(c);
      while (!pins[PIN_ACK] && cycles_down < 1000) begin
        if (pins[PIN_ACCEPTN]) accept_rises++;
        cycles_down++;
        @(posedge clk);
        pins = power_pins(c);
      end
      check(accept_rises == 0 && pins[PIN_ACK],
            $sformatf("cluster %0d powers down after %s with qreqn low and qacceptn low (%0d cycles high in %0d)",
                      c, phases[phase], accept_rises, cycles_down));
      host[c].read_reg(`DBF_R_PM_STATUS, value);
      check(value[2:0] == 3, $sformatf("cluster %0d PM_STATUS reads off after %s (%0d)", c, phases[phase],
                                       value[2:0]));
      host[c].read_reg(`DBF_R_STATUS, value);
      check(value[2], $sformatf("cluster %0d STATUS.QUIESCED after %s", c, phases[phase]));

      // work runs again once qreqn rises
      power_release(c);
      host[c].forget();
      dbf_model_reset(host[c].model, 0);
      host[c].mem_sync_from_hbm();
      host[c].setup();
      load_moduli(c, 0, 0, 1);
      load_random(c, 0, 0, logn, 0);
      host[c].submit(1, make_instr(`DBF_OP_NTT, .logn(logn), .src0(0), .dst0(span)));
      finish_phase(c, '{span}, '{logn}, $sformatf("after %s with qreqn low", phases[phase]));
    end
  endtask

  // Power-downs whose compute domain comes back with random values in the
  // flops that are not retained. Transforms, array products, poison and a
  // completion ring that wraps must carry on as if the power had stayed on.
  task automatic test_power_retain(int c);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    int k = 64;
    int m = ARRAY_ROWS;
    int staging = 8 * span;
    int data = 9 * span;
    int product = data + buffers_of_rows(k);
    longint unsigned amax = 32'h7fff_ffff;
    longint unsigned bmax = bmax_below_bound(k, amax);
    int weight[];
    int unsigned words[];
    longint unsigned bad_image;
    longint unsigned scrambles_before;
    bit accepted;
    bit [31:0] value;
    host[c].setup(.cpl_size_log2(4));
    host[c].write_reg(`DBF_R_PM_CTRL, 1);
    load_moduli(c, 0, 0, 3);
    for (int i = 0; i < 3; i++) load_random(c, i, i * span, logn, i);

    // a poisoned limb, and weights and data for the array
    bad_image = host[c].random_limb(logn, group_q[c][0], words);
    host[c].add_error_region(bad_image, 1024, 2'b10);
    expect_failure(c, 3, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(3 * span), .addr(bad_image)),
                   `DBF_ST_AXI_SLVERR, "load of a limb that fails");
    host[c].clear_error_regions();
    random_weights(weight, k, m, bmax);
    stage_weights(c, 1, weight, k, m, 0, staging);
    load_rows(c, 1, data, k, data_bound(amax));
    host[c].doorbell(1);
    finish_phase(c, '{0, span, 2 * span}, '{logn, logn, logn}, "before the power-downs");

    // scramble the domain at every power-down of this test
    if (c == 0) g_cluster[0].u_power.scramble_enable = 1'b1;
    else g_cluster[1].u_power.scramble_enable = 1'b1;

    for (int cycle_index = 0; cycle_index < 2; cycle_index++) begin
      string what = $sformatf("after power-up %0d", cycle_index + 1);
      scrambles_before = c == 0 ? g_cluster[0].u_power.scrambles : g_cluster[1].u_power.scrambles;
      power_request(c, accepted);
      check(accepted, $sformatf("cluster %0d accepts power-down %0d", c, cycle_index + 1));
      power_wait_off(c);
      repeat (300) @(posedge clk);
      power_release(c);
      check((c == 0 ? g_cluster[0].u_power.scrambles : g_cluster[1].u_power.scrambles) == scrambles_before + 1,
            $sformatf("cluster %0d compute domain flops given random values while off", c));
      check_isolation(c, cycle_index + 1);

      // transforms with the retained moduli, and an entry never loaded
      for (int i = 0; i < 3; i++) begin
        host[c].post(i, make_instr(cycle_index ? `DBF_OP_INTT : `DBF_OP_NTT, .logn(logn), .modulus(i),
                                   .src0(i * span), .dst0((4 + i) * span)));
        host[c].doorbell(i);
      end
      finish_phase(c, '{4 * span, 5 * span, 6 * span}, '{logn, logn, logn}, {what, ", transforms"});
      expect_failure(c, 2, make_instr(`DBF_OP_NTT, .logn(logn), .modulus(3), .src0(0), .dst0(7 * span)),
                     `DBF_ST_MOD_NOT_LOADED, {what, ", transform with a modulus never loaded"});

      // array product from the retained row registers
      host[c].submit(1, array_instr(`DBF_OP_MATMUL, .src0(data), .dst0(product), .k(k), .m(m), .amax(amax),
                                    .bmax(bmax)));
      host[c].wait_quiet();
      host[c].replay();
      host[c].compare_rows(product * host[c].rows_per_buffer(), m, {what, ", array product"});

      // poison kept, clean buffers readable
      expect_failure(c, 0, make_instr(`DBF_OP_SMUL, .logn(logn), .src0(3 * span), .dst0(7 * span), .imm(5)),
                     `DBF_ST_POISONED, {what, ", reader of a poisoned limb"});
      host[c].submit(3, make_instr(`DBF_OP_MUL, .logn(logn), .src0(0), .src1(span), .dst0(7 * span)));
      finish_phase(c, '{7 * span}, '{logn}, {what, ", product of retained limbs"});
    end
`ifndef DBF_GATE_NETLIST
    check((c == 0 ? g_cluster[0].u_power.builds_frozen : g_cluster[1].u_power.builds_frozen) != 0,
          $sformatf("cluster %0d a power-down met a twiddle-table build frozen by the NTT clock gate", c));
`endif
    host[c].read_reg(`DBF_R_CPL_TAIL, value);
    check(host[c].records_total > (1 << host[c].cpl_log2) && value[15:0] == 16'(host[c].cpl_head),
          $sformatf("cluster %0d completion ring wrapped with CPL_TAIL %0d at the host head %0d (%0d records)", c,
                    value[15:0], host[c].cpl_head, host[c].records_total));
    expect_all_ok(c);
  endtask

  // RING_SIZE and CPL_SIZE written while off and during the power-up reset
  task automatic write_sizes(int c);
    for (int i = 0; i < (1 << host[c].cpl_log2); i += 4) host[c].mem_write_line(host[c].cpl_base + 16 * i, '0);
    host[c].write_reg(host[c].ring_reg(0, `DBF_RR_SIZE), host[c].ring_log2[0]);
    host[c].write_reg(`DBF_R_CPL_SIZE, host[c].cpl_log2);
    host[c].ring_tail[0] = 0;
    host[c].ring_copy[0].delete();
    host[c].cpl_head = 0;
    host[c].cpl_phase = 1;
  endtask

  task automatic ring_positions(int c, output bit [3:0][15:0] positions);
    bit [31:0] value;
    host[c].read_reg(host[c].ring_reg(0, `DBF_RR_HEAD), value);
    positions[0] = value[15:0];
    host[c].read_reg(host[c].ring_reg(0, `DBF_RR_TAIL), value);
    positions[1] = value[15:0];
    host[c].read_reg(`DBF_R_CPL_HEAD, value);
    positions[2] = value[15:0];
    host[c].read_reg(`DBF_R_CPL_TAIL, value);
    positions[3] = value[15:0];
  endtask

  task automatic test_power_size(int c);
    string phases[2] = '{"while off", "during the power-up reset"};
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    bit accepted;
    bit [3:0][15:0] positions;
    bit [4:0] pins;
    int records_before;
    int active_cycles;
    bit watching;
    host[c].setup();
    host[c].write_reg(`DBF_R_PM_CTRL, 1);
    load_moduli(c, 1, 0, 1);
    load_random(c, 1, 0, logn, 0);
    host[c].wait_quiet();
    host[c].replay();

    foreach (phases[phase]) begin
      string what = $sformatf("cluster %0d size writes %s", c, phases[phase]);

      // four records from ring 0, then fetching off and the power-down
      for (int i = 0; i < 4; i++) host[c].post(0, make_instr(`DBF_OP_FENCE));
      host[c].doorbell(0);
      host[c].wait_quiet();
      host[c].replay();
      ring_positions(c, positions);
      check(positions[0] == 16'(host[c].ring_tail[0]) && positions[0] != 0 && positions[3] != 0,
            $sformatf("%s: ring 0 HEAD %0d and CPL_TAIL %0d before", what, positions[0], positions[3]));
      host[c].write_reg(`DBF_R_CTRL, 32'h0000_000c);
      power_request(c, accepted);
      check(accepted, $sformatf("%s: power-down accepted", what));
      power_wait_off(c);

      active_cycles = 0;
      watching = 1;
      fork
        while (watching) begin
          @(posedge clk);
          if (cluster_qactive(c)) active_cycles++;
        end
      join_none

      if (phase == 0) begin
        write_sizes(c);
        ring_positions(c, positions);
        check(positions == '0, $sformatf("%s: HEAD %0d TAIL %0d CPL_HEAD %0d CPL_TAIL %0d read while off",
                                                     what, positions[0], positions[1], positions[2], positions[3]));
        repeat (50) @(posedge clk);
        power_release(c);
      end else begin
        fork
          power_release(c);
          begin
            do begin
              @(posedge clk);
              pins = power_pins(c);
            end while (pins[PIN_ACK]);
            write_sizes(c);
            pins = power_pins(c);
            check(pins[PIN_RET] && !pins[PIN_ACK], $sformatf("%s: written before the reset ended", what));
          end
        join
      end
      repeat (8) @(posedge clk);
      watching = 0;
      check(active_cycles == 0, $sformatf("%s: qactive low through the size writes (%0d cycles high)", what,
                                          active_cycles));

      // positions after the wake, then records from slot 0 with phase 1
      ring_positions(c, positions);
      check(positions == '0, $sformatf("%s: HEAD %0d TAIL %0d CPL_HEAD %0d CPL_TAIL %0d after the wake",
                                                   what, positions[0], positions[1], positions[2], positions[3]));
      if (positions != '0) return;
      records_before = host[c].records_total;
      host[c].write_reg(`DBF_R_CTRL, 32'h0000_000d);
      for (int i = 0; i < 3; i++) host[c].post(0, make_instr(`DBF_OP_FENCE));
      host[c].post(0, make_instr(`DBF_OP_NTT, .logn(logn), .src0(0), .dst0((1 + phase) * span)));
      host[c].doorbell(0);
      finish_phase(c, '{(1 + phase) * span}, '{logn}, what);
      ring_positions(c, positions);
      check(host[c].records_total == records_before + 4 && positions == {4{16'd4}},
            $sformatf("%s: %0d records from slot 0 with phase 1, then HEAD %0d TAIL %0d CPL_HEAD %0d CPL_TAIL %0d",
                      what, host[c].records_total - records_before, positions[0], positions[1], positions[2],
                      positions[3]));
    end
    expect_all_ok(c);
  endtask
