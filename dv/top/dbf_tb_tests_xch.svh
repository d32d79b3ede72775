  import "DPI-C" function void dbf_tb_xch_copy(
    chandle from_model,
    chandle to_model,
    int from_id,
    int tag,
    int first_row,
    int rows,
    int lanes
  );
  import "DPI-C" function void dbf_model_xch_fail(chandle m, int unsigned peer, int unsigned tag, int status);

  function automatic instr_t send_instr(int logn, int src, int peer, int tag);
    return make_instr(`DBF_OP_SEND, .logn(logn), .src0(src), .aux(peer), .imm(tag));
  endfunction

  function automatic instr_t recv_instr(int logn, int dst, int peer, int tag);
    return make_instr(`DBF_OP_RECV, .logn(logn), .dst0(dst), .aux(peer), .imm(tag));
  endfunction

  // the receiver's model gets the rows that the sender's model holds now
  function automatic void expect_transfer(int sender, int src, int logn, int tag);
    dbf_tb_xch_copy(host[sender].model, host[1-sender].model, sender, tag, src * host[sender].rows_per_buffer(),
                    host[sender].rows_of(logn), LANES);
  endfunction

  task automatic set_link_ready(int pct0, int pct1);
    g_cluster[0].u_link.ready_pct = pct0;
    g_cluster[1].u_link.ready_pct = pct1;
  endtask

  task automatic settle_both(int buffers0[$], int logns0[$], int buffers1[$], int logns1[$], string what);
    fork
      finish_phase(0, buffers0, logns0, {what, " receiver 0"});
      finish_phase(1, buffers1, logns1, {what, " receiver 1"});
    join
  endtask

  // packets from cluster 2 to cluster 3 that pass through both clusters
  task automatic inject_neighbor(int packets, ref xch_beat_t sent[$]);
    xch_beat_t beat;
    for (int p = 0; p < packets; p++) begin
      for (int k = 0; k < 3; k++) begin
        beat.data = {16{$urandom()}};
        beat.last = k == 2;
        beat.id = 2;
        beat.dest = 3;
        beat.user = 32'(sent.size());
        g_cluster[1].u_link.inject(beat);
        sent.push_back(beat);
      end
    end
  endtask

  // one direction at one size, two transfers in flight, receives posted first
  task automatic xch_one_way(int sender, int logn, int tag);
    int receiver = 1 - sender;
    int span = buffers_of(logn);
    load_random(sender, 0, 0, logn, 0, 0);
    load_random(sender, 0, span, logn, 0);
    host[sender].wait_quiet();
    host[sender].replay();
    host[receiver].post(2, recv_instr(logn, 2 * span, sender, tag));
    host[receiver].post(2, recv_instr(logn, 3 * span, sender, tag + 1));
    host[receiver].doorbell(2);
    host[sender].post(1, send_instr(logn, 0, receiver, tag));
    host[sender].post(1, send_instr(logn, span, receiver, tag + 1));
    host[sender].doorbell(1);
    expect_transfer(sender, 0, logn, tag);
    expect_transfer(sender, span, logn, tag + 1);
    finish_phase(receiver, '{2 * span, 3 * span}, '{logn, logn}, $sformatf("transfer %0d to %0d at 2^%0d", sender,
                                                                           receiver, logn));
    host[sender].wait_quiet();
    host[sender].replay();
  endtask

  // whether a ring index has its completion record by now
  task automatic answered(int c, int ring, int index, output bit done);
    host[c].collect();
    done = 1;
    foreach (host[c].pending[ring][i]) if (host[c].pending[ring][i].index == index) done = 0;
  endtask

  task automatic recv_times_out(int c, int ring, string what);
    bit [7:0] seen;
    host[c].wait_quiet();
    seen = 8'(host[c].last_status(ring));
    check(seen == `DBF_ST_XCH_TIMEOUT, $sformatf("cluster %0d %s ends with XCH_TIMEOUT (0x%02x)", c, what, seen));
    host[c].replay();
    host[c].write_reg(`DBF_R_IRQ_STATUS, 32'h2);
  endtask

  // the last instruction of a ring failed with the code given, and the ring goes on after it
  task automatic expect_failure_seen(int c, int ring, bit [7:0] expected, string what);
    bit [7:0] seen;
    host[c].wait_quiet();
    seen = 8'(host[c].last_status(ring));
    host[c].replay();
    check(seen == expected, $sformatf("cluster %0d %s fails with 0x%02x (expected 0x%02x)", c, what, seen, expected));
    host[c].write_reg(`DBF_R_IRQ_STATUS, 32'h2);
    host[c].resume(ring, host[c].ring_tail[ring]);
  endtask

  // data beats accepted at a cluster's ring input
  task automatic wait_data_beats(int c, int count);
    int seen = 0;
    int waited = 0;
    while (seen < count) begin
      @(posedge clk);
      if (link_in_valid[c] && link_in_ready[c] && link_in_dest[c] == 2'(c) &&
          link_in_user[c][`DBF_XU_KIND] == `DBF_XK_DATA)
        seen++;
      if (++waited > 200000) $fatal(1, "no data reached cluster %0d", c);
    end
  endtask

  // SOFT_RESET in mid-traffic, with a doorbell held through it and taken in its first cycle
  task automatic soft_reset_mid(int c);
    bit [31:0] value;
    host[c].write_reg(`DBF_R_CTRL, 32'h0000_000e);
    host[c].read_reg(`DBF_R_STATUS, value);
    check(value[1] == 1, $sformatf("cluster %0d STATUS.COMPUTE_RESET during the soft reset", c));
    host[c].write_reg(host[c].ring_reg(0, `DBF_RR_TAIL), 0);
    host[c].read_reg(`DBF_R_STATUS, value);
    check(value[1] == 0, $sformatf("cluster %0d doorbell written during the reset completes after it", c));
    host[c].forget();
    dbf_model_reset(host[c].model, 1);
    host[c].mem_sync_from_hbm();
  endtask

  // the redistributed limbs feed a base conversion of four limbs onto moduli 0 and 1
  task automatic redistribution_bconv(int c, int logn);
    int span = buffers_of(logn);
    int weights = 8 * span;
    int unsigned words[];
    longint unsigned addr = host[c].random_limb(LOGN_MIN, 32'h4000_0000, words);
    host[c].post(0, make_instr(`DBF_OP_LOAD, .logn(LOGN_MIN), .dst0(weights), .addr(addr)));
    host[c].post(0, make_instr(`DBF_OP_ROWLOAD, .src0(weights), .imm(1)));
    host[c].post(0, make_instr(`DBF_OP_BCONV, .logn(logn), .modulus(0), .src0(0), .dst0(4 * span),
                               .imm(32'h0002_0004), .addr({32'h4000_0000, 32'h7fff_ffff})));
    host[c].doorbell(0);
    finish_phase(c, '{4 * span, 5 * span}, '{logn, logn}, "base conversion after the redistribution");
  endtask

  // the sender's compute domain is reset while it sends, and then while it waits
  task automatic xch_sender_reset(int logn, int span, ref xch_beat_t neighbor[$]);
    int index;
    host[0].write_reg(`DBF_R_XCH_TIMEOUT, 3000);
    set_link_ready(80, 8);
    index = host[0].ring_tail[0];
    host[0].submit(0, recv_instr(logn, 3 * span, 1, 130));
    host[1].submit(1, send_instr(logn, 0, 0, 130));
    wait_data_beats(0, 3);
    soft_reset_mid(1);
    recv_times_out(0, 0, "RECV whose sender is reset");
    host[0].resume(0, (index + 1) & ((1 << host[0].ring_log2[0]) - 1));
    host[0].write_reg(`DBF_R_XCH_TIMEOUT, 32'h0010_0000);
    set_link_ready(80, 80);
    host[1].setup();
    host[0].submit(0, recv_instr(logn, 3 * span, 1, 131));
    repeat (400) @(posedge clk);
    soft_reset_mid(1);
    host[1].setup();
    load_random(1, 0, 0, logn, 0);
    host[1].wait_quiet();
    host[1].replay();
    expect_transfer(1, 0, logn, 131);
    host[1].submit(1, send_instr(logn, 0, 0, 131));
    settle_both('{3 * span}, '{logn}, '{}, '{}, "SEND on a clear-to-send kept through the sender's reset");
  endtask

  // the receiver's compute domain is reset in mid-transfer
  task automatic xch_receiver_reset(int logn, int span, ref xch_beat_t neighbor[$]);
    load_random(1, 0, 0, logn, 0, 0);
    load_random(1, 0, span, logn, 0);
    host[1].wait_quiet();
    host[1].replay();
    set_link_ready(80, 8);
    host[0].submit(0, recv_instr(logn, 2 * span, 1, 120));
    host[1].submit(1, send_instr(logn, 0, 0, 120));
    wait_data_beats(0, 3);
    inject_neighbor(16, neighbor);
    soft_reset_mid(0);
    host[1].wait_quiet();
    check(host[1].last_status(1) == `DBF_ST_OK,
          $sformatf("a SEND cut off by the receiver's reset still puts every row on the ring (0x%02x)",
                    host[1].last_status(1)));
    host[1].replay();
    host[0].setup();
    load_moduli(0, 0, 0, 1);
    host[0].submit(0, recv_instr(logn, 2 * span, 1, 120));
    expect_transfer(1, span, logn, 120);
    host[1].submit(1, send_instr(logn, span, 0, 120));
    settle_both('{2 * span}, '{logn}, '{}, '{}, "RECV reissued after the receiver's reset");
    set_link_ready(80, 80);
  endtask

  task automatic test_xch_transfer(bit receiver_reset_first);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    int index;
    bit [31:0] value;
    xch_beat_t neighbor[$];
    int differ;
    bit present[2];
    bit done;

    fork
      host[0].setup();
      host[1].setup();
    join
    require_unit(0, `DBF_UNIT_XCH, "exchange", present[0]);
    require_unit(1, `DBF_UNIT_XCH, "exchange", present[1]);
    if (!present[0] || !present[1]) return;
    fork
      load_moduli(0, 0, 0, 2);
      load_moduli(1, 0, 0, 2);
    join

    // every size in both directions under random ring back-pressure
    for (int size = LOGN_MIN; size <= LOGN_MAX; size++) begin
      for (int sender = 0; sender < 2; sender++) begin
        set_link_ready(20 + $urandom() % 70, 20 + $urandom() % 70);
        xch_one_way(sender, size, 16 * size + 4 * sender);
      end
    end
    set_link_ready(80, 80);
    fork
      expect_all_ok(0);
      expect_all_ok(1);
    join

    // redistribution: each cluster holds two of four limbs and sends them to the other
    for (int c = 0; c < 2; c++) begin
      for (int j = 0; j < 2; j++) load_random(c, 0, (2 * c + j) * span, logn, j, j == 1);
    end
    fork
      begin
        host[0].wait_quiet();
        host[0].replay();
      end
      begin
        host[1].wait_quiet();
        host[1].replay();
      end
    join
    for (int c = 0; c < 2; c++) begin
      for (int j = 0; j < 2; j++) begin
        host[c].post(1, recv_instr(logn, (2 * (1 - c) + j) * span, 1 - c, 64 + 2 * (1 - c) + j));
        host[c].post(1, send_instr(logn, (2 * c + j) * span, 1 - c, 64 + 2 * c + j));
        expect_transfer(c, (2 * c + j) * span, logn, 64 + 2 * c + j);
      end
    end
    set_link_ready(50, 50);
    host[0].doorbell(1);
    host[1].doorbell(1);
    settle_both('{2 * span, 3 * span}, '{logn, logn}, '{0, span}, '{logn, logn}, "redistribution");
    set_link_ready(80, 80);
    fork
      redistribution_bconv(0, logn);
      redistribution_bconv(1, logn);
    join
    fork
      expect_all_ok(0);
      expect_all_ok(1);
    join

    // a receive times out, a SEND takes its stale clear-to-send, and only a later SEND completes the retry
    load_random(0, 0, 0, logn, 0, 0);
    load_random(0, 0, span, logn, 1);
    host[0].wait_quiet();
    host[0].replay();
    host[1].write_reg(`DBF_R_XCH_TIMEOUT, 1500);
    index = host[1].ring_tail[1];
    host[1].submit(1, recv_instr(logn, 4 * span, 0, 90));
    recv_times_out(1, 1, "RECV with no send yet");
    host[0].submit(1, send_instr(logn, 0, 1, 90));
    host[0].wait_quiet();
    host[0].replay();
    host[1].write_reg(`DBF_R_XCH_TIMEOUT, 32'h0010_0000);
    host[1].resume(1, index);
    repeat (2000) @(posedge clk);
    answered(1, 1, index, done);
    check(!done, "the retried RECV ignores rows sent on the stale clear-to-send");
    expect_transfer(0, span, logn, 90);
    host[0].submit(1, send_instr(logn, span, 1, 90));
    settle_both('{}, '{}, '{4 * span}, '{logn}, "retried RECV completed by a later SEND");

    // a retry whose clear-to-send replaces the stale one before the SEND starts
    host[1].write_reg(`DBF_R_XCH_TIMEOUT, 1500);
    index = host[1].ring_tail[1];
    host[1].submit(1, recv_instr(logn, 5 * span, 0, 93));
    recv_times_out(1, 1, "RECV before its SEND");
    host[1].write_reg(`DBF_R_XCH_TIMEOUT, 32'h0010_0000);
    host[1].resume(1, index);
    repeat (400) @(posedge clk);
    expect_transfer(0, 0, logn, 93);
    host[0].submit(1, send_instr(logn, 0, 1, 93));
    settle_both('{}, '{}, '{5 * span}, '{logn}, "SEND after a retried RECV");

    // a second SEND of the same tag waits for a new receive
    index = host[0].ring_tail[1];
    host[0].submit(1, send_instr(logn, span, 1, 93));
    repeat (3000) @(posedge clk);
    answered(0, 1, index, done);
    check(!done, "a SEND with no new clear-to-send waits");
    expect_transfer(0, span, logn, 93);
    host[1].submit(1, recv_instr(logn, 6 * span, 0, 93));
    settle_both('{}, '{}, '{6 * span}, '{logn}, "SEND released by a new RECV");

    // a newer clear-to-send of another tag replaces the kept one, and a SEND of the old tag times out
    host[1].write_reg(`DBF_R_XCH_TIMEOUT, 1500);
    expect_failure(1, 2, recv_instr(logn, 7 * span, 0, 94), `DBF_ST_XCH_TIMEOUT, "RECV of tag 94 with no send");
    host[1].write_reg(`DBF_R_XCH_TIMEOUT, 32'h0010_0000);
    host[1].submit(2, recv_instr(logn, 7 * span, 0, 95));
    repeat (400) @(posedge clk);
    host[0].write_reg(`DBF_R_XCH_TIMEOUT, 1500);
    dbf_model_xch_fail(host[0].model, 1, 94, `DBF_ST_XCH_TIMEOUT);
    expect_failure(0, 2, send_instr(logn, 0, 1, 94), `DBF_ST_XCH_TIMEOUT, "SEND of a replaced tag");
    host[0].write_reg(`DBF_R_XCH_TIMEOUT, 32'h0010_0000);
    expect_transfer(0, span, logn, 95);
    host[0].submit(2, send_instr(logn, span, 1, 95));
    settle_both('{}, '{}, '{7 * span}, '{logn}, "SEND of the newer tag");
    fork
      expect_all_ok(0, 4'b0010);
      expect_all_ok(1, 4'b0110);
    join

    // a receive that times out poisons its destination
    host[0].write_reg(`DBF_R_XCH_TIMEOUT, 1500);
    expect_failure(0, 2, recv_instr(logn, 4 * span, 1, 91), `DBF_ST_XCH_TIMEOUT, "RECV with no sender");
    check(dbf_model_poisoned(host[0].model, 4 * span) != 0, "model poisons the timed-out RECV's buffer");
    expect_failure(0, 3, make_instr(`DBF_OP_SMUL, .logn(logn), .src0(4 * span), .dst0(5 * span), .imm(3)),
                   `DBF_ST_POISONED, "reader of a timed-out RECV");
    load_random(0, 0, 4 * span, logn, 0);
    host[0].submit(3, make_instr(`DBF_OP_SMUL, .logn(logn), .src0(4 * span), .dst0(5 * span), .imm(3)));
    finish_phase(0, '{4 * span, 5 * span}, '{logn, logn}, "reader after the buffer is reloaded");
    host[0].write_reg(`DBF_R_XCH_TIMEOUT, 32'h0010_0000);

    // a send that never gets its clear-to-send
    host[1].write_reg(`DBF_R_XCH_TIMEOUT, 1500);
    dbf_model_xch_fail(host[1].model, 0, 92, `DBF_ST_XCH_TIMEOUT);
    expect_failure(1, 2, send_instr(LOGN_MIN, 0, 0, 92), `DBF_ST_XCH_TIMEOUT, "SEND with no receiver");
    host[1].write_reg(`DBF_R_XCH_TIMEOUT, 32'h0010_0000);

    // rows of another size fail the receive with XCH_PROTOCOL
    load_random(1, 0, 0, logn - 1, 0);
    host[1].wait_quiet();
    host[1].replay();
    expect_transfer(1, 0, logn - 1, 96);
    host[0].post(2, recv_instr(logn, 6 * span, 1, 96));
    host[0].doorbell(2);
    host[1].submit(2, send_instr(logn - 1, 0, 0, 96));
    host[1].wait_quiet();
    host[1].replay();
    expect_failure_seen(0, 2, `DBF_ST_XCH_PROTOCOL, "RECV of a limb of another size");
    check(dbf_model_poisoned(host[0].model, 6 * span) != 0, "model poisons the RECV that saw another size");

    // compute-domain resets of either side, with neighbor traffic passing both clusters
    g_cluster[1].u_link.absorbed.delete();
    inject_neighbor(16, neighbor);
    if (receiver_reset_first) xch_receiver_reset(logn, span, neighbor);
    xch_sender_reset(logn, span, neighbor);

    // clean transfers both ways
    xch_one_way(1, logn, 140);
    xch_one_way(0, logn, 142);

    // the receiver reset once more after clean traffic, which passes where the same case right after the
    // XCH_PROTOCOL case does not
    if (!receiver_reset_first) xch_receiver_reset(logn, span, neighbor);
    xch_one_way(0, logn, 144);

    // a SEND to the cluster itself finishes beside the RECV behind it in its ring, and times out alone
    load_random(0, 0, 0, logn, 0);
    host[0].wait_quiet();
    host[0].replay();
    dbf_tb_xch_copy(host[0].model, host[0].model, 0, 150, 0, host[0].rows_of(logn), LANES);
    host[0].post(1, send_instr(logn, 0, 0, 150));
    host[0].post(1, recv_instr(logn, 2 * span, 0, 150));
    host[0].doorbell(1);
    finish_phase(0, '{2 * span}, '{logn}, "SEND to the cluster itself beside its RECV");
    host[0].write_reg(`DBF_R_XCH_TIMEOUT, 1500);
    dbf_model_xch_fail(host[0].model, 0, 151, `DBF_ST_XCH_TIMEOUT);
    expect_failure(0, 2, send_instr(logn, 0, 0, 151), `DBF_ST_XCH_TIMEOUT, "SEND to the cluster itself alone");
    host[0].write_reg(`DBF_R_XCH_TIMEOUT, 32'h0010_0000);

    // every neighbor packet came through
    repeat (3000) @(posedge clk);
    differ = 0;
    foreach (neighbor[i]) begin
      if (i >= g_cluster[1].u_link.absorbed.size() || g_cluster[1].u_link.absorbed[i] != neighbor[i]) differ++;
    end
    check(g_cluster[1].u_link.absorbed.size() == neighbor.size() && differ == 0,
          $sformatf("neighbor packets pass the reset cluster unchanged and in order (%0d of %0d beats, %0d differ)",
                    g_cluster[1].u_link.absorbed.size(), neighbor.size(), differ));
    fork
      expect_all_ok(0);
      expect_all_ok(1);
    join
  endtask
