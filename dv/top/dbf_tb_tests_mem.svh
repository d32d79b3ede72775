  // read bursts and write responses logged at a cluster's ports
  function automatic bit read_issued(int c, longint unsigned low, longint unsigned high);
    foreach (hbm_reads_seen[c][i]) begin
      if (hbm_reads_seen[c][i].addr < high && low < hbm_reads_seen[c][i].addr + 64 * hbm_reads_seen[c][i].beats)
        return 1;
    end
    return 0;
  endfunction

  function automatic longint unsigned last_response(int c, longint unsigned low, longint unsigned high);
    longint unsigned last = 0;
    foreach (hbm_responses_seen[c][i]) begin
      if (hbm_responses_seen[c][i].addr < high && low < hbm_responses_seen[c][i].addr + 64 * hbm_responses_seen[c][i].beats
          && hbm_responses_seen[c][i].cycle > last)
        last = hbm_responses_seen[c][i].cycle;
    end
    return last;
  endfunction

  function automatic longint unsigned first_read(int c, longint unsigned low, longint unsigned high);
    foreach (hbm_reads_seen[c][i]) begin
      if (hbm_reads_seen[c][i].addr < high && low < hbm_reads_seen[c][i].addr + 64 * hbm_reads_seen[c][i].beats)
        return hbm_reads_seen[c][i].cycle;
    end
    return 0;
  endfunction

  function automatic void start_port_log(int c);
    hbm_reads_seen[c].delete();
    hbm_responses_seen[c].delete();
    hbm_writes_seen[c].delete();
    mem_reports[c].delete();
    mem_previews[c].delete();
    hbm_log[c] = 1;
  endfunction

  // position of a memory-unit done report, by opcode and ADDR
  function automatic int report_of(int c, bit [7:0] opcode, longint unsigned addr);
    foreach (mem_reports[c][i]) begin
      if (mem_reports[c][i].opcode == opcode && mem_reports[c][i].addr == addr) return i;
    end
    return -1;
  endfunction

  // completion records, before the replay empties them
  function automatic int record_position(int c, int ring, int index);
    foreach (host[c].results[i]) begin
      if (host[c].results[i].ring == ring && int'(host[c].results[i].record[`DBF_C_INDEX]) == index) return i;
    end
    return -1;
  endfunction

  function automatic int unsigned record_seq(int c, int position);
    return rec_seq(host[c].results[position].record);
  endfunction

  task automatic expect_halted(int c, int ring, bit [7:0] status, int index, string what);
    bit [31:0] value;
    host[c].read_reg(host[c].ring_reg(ring, `DBF_RR_STATUS), value);
    check(value[0] && value[15:8] == status && value[31:16] == 16'(index),
          $sformatf("cluster %0d %s halts ring %0d at %0d with 0x%02x (0x%08x)", c, what, ring, index, status, value));
  endtask

  // a store that fails with SLVERR releases a younger overlapping load of another ring
  task automatic test_mem_failed_store(int c);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    longint unsigned store_addr;
    longint unsigned load_end;
    longint unsigned other_addr;
    int unsigned words[];
    int store_index;
    int load_index;
    int reader_index;
    int store_report;
    int load_report;
    bit [31:0] value;
    host[c].setup();
    load_moduli(c, 0, 0, 1);
    load_random(c, 0, 0, logn, 0);
    host[c].wait_quiet();
    host[c].replay();

    // the error is in the store's last beat, clear of the load's range
    store_addr = alloc(c, 64'd4 << logn, 1024);
    load_end = store_addr + (64'd4 << LOGN_MIN);
    other_addr = host[c].random_limb(logn, group_q[c][0], words);
    host[c].add_error_region(store_addr + (64'd4 << logn) - 64, 64, 2'b10);
    dbf_model_mem_hold_failed_stores(host[c].model, 1);
    hbm_write_latency = 1500;
    start_port_log(c);
    store_index = host[c].ring_tail[0];
    load_index = host[c].ring_tail[1];
    host[c].post(0, make_instr(`DBF_OP_STORE, .logn(logn), .src0(0), .addr(store_addr)));
    host[c].post(1, make_instr(`DBF_OP_LOAD, .logn(LOGN_MIN), .dst0(span), .addr(store_addr)));
    host[c].post(1, make_instr(`DBF_OP_NTT, .logn(LOGN_MIN), .modulus(0), .src0(span), .dst0(2 * span)));
    host[c].post(2, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(3 * span), .addr(other_addr)));
    for (int r = 0; r < 3; r++) host[c].doorbell(r);
    host[c].wait_quiet();
    hbm_log[c] = 0;
    hbm_write_latency = 200;

    check(!read_issued(c, store_addr, load_end),
          $sformatf("cluster %0d load released by a failed store reads no memory", c));
    store_report = report_of(c, `DBF_OP_STORE, store_addr);
    load_report = report_of(c, `DBF_OP_LOAD, store_addr);
    check(store_report >= 0 && load_report > store_report,
          $sformatf("cluster %0d released load reports after the failed store (reports %0d and %0d)", c,
                    store_report, load_report));
    host[c].replay();
    dbf_model_mem_hold_failed_stores(host[c].model, 0);
    host[c].clear_error_regions();
    expect_halted(c, 0, `DBF_ST_AXI_SLVERR, store_index, "failed store");
    expect_halted(c, 1, `DBF_ST_AXI_SLVERR, load_index, "released load");
    host[c].read_reg(host[c].ring_reg(2, `DBF_RR_STATUS), value);
    check(!value[0], $sformatf("cluster %0d ring 2 goes on", c));
    check(dbf_model_poisoned(host[c].model, span) != 0, "model poisons the released load's buffer");
    host[c].compare_buffer(3 * span, logn, "load beside the failed store");

    // a later reader of the poisoned buffer
    reader_index = host[c].ring_tail[3];
    host[c].submit(3, make_instr(`DBF_OP_STORE, .logn(LOGN_MIN), .src0(span), .addr(alloc(c, 64'd4 << logn, 1024))));
    host[c].wait_quiet();
    host[c].replay();
    expect_halted(c, 3, `DBF_ST_POISONED, reader_index, "reader of the poisoned buffer");
  endtask

  // a load that overlaps nothing passes a slow store, one that overlaps waits
  task automatic test_mem_overtake(int c);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    longint unsigned store_addr;
    longint unsigned load_addr;
    int unsigned words[];
    int store_index;
    int load_index;
    int overlap_index;
    int store_position;
    int load_position;
    int overlap_position;
    int store_report;
    int load_report;
    int overlap_report;
    host[c].setup();
    load_moduli(c, 0, 0, 1);
    load_random(c, 0, 0, logn, 0);
    host[c].wait_quiet();
    host[c].replay();

    store_addr = alloc(c, 64'd4 << logn, 1024);
    load_addr = host[c].random_limb(logn, group_q[c][0], words);
    hbm_write_latency = 2000;
    start_port_log(c);
    store_index = host[c].ring_tail[0];
    load_index = host[c].ring_tail[1];
    overlap_index = host[c].ring_tail[2];
    host[c].submit(0, make_instr(`DBF_OP_STORE, .logn(logn), .src0(0), .addr(store_addr)));
    // the store is fetched first, so both loads are younger
    repeat (100) @(posedge clk);
    host[c].post(1, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(span), .addr(load_addr)));
    host[c].post(2, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(2 * span), .addr(store_addr)));
    // the load that overlaps nothing enters ahead of the one that waits, which would hold it
    host[c].doorbell(1);
    repeat (100) @(posedge clk);
    host[c].doorbell(2);
    host[c].wait_quiet();
    hbm_log[c] = 0;
    hbm_write_latency = 200;

    store_position = record_position(c, 0, store_index);
    load_position = record_position(c, 1, load_index);
    overlap_position = record_position(c, 2, overlap_index);
    check(store_position >= 0 && load_position >= 0 && overlap_position >= 0,
          $sformatf("cluster %0d every transfer wrote a record", c));
    if (store_position >= 0 && load_position >= 0 && overlap_position >= 0) begin
      check(record_seq(c, store_position) < record_seq(c, load_position) &&
            record_seq(c, load_position) < record_seq(c, overlap_position),
            $sformatf("cluster %0d the store, the lone load and the overlapping load entered in turn", c));
    end

    // the memory unit's reports, since records of finished instructions may leave in any order
    store_report = report_of(c, `DBF_OP_STORE, store_addr);
    load_report = report_of(c, `DBF_OP_LOAD, load_addr);
    overlap_report = report_of(c, `DBF_OP_LOAD, store_addr);
    check(store_report >= 0 && load_report >= 0 && load_report < store_report,
          $sformatf("cluster %0d load that overlaps nothing reports before the slow store (reports %0d and %0d)", c,
                    load_report, store_report));
    check(overlap_report > store_report,
          $sformatf("cluster %0d overlapping load reports after the store (reports %0d and %0d)", c, overlap_report,
                    store_report));
    check(first_read(c, store_addr, store_addr + (64'd4 << logn)) > last_response(c, store_addr, store_addr + (64'd4 << logn)),
          $sformatf("cluster %0d overlapping load reads after the store's last response", c));
    host[c].replay();
    host[c].compare_buffer(span, logn, "load beside a slow store");
    host[c].compare_buffer(2 * span, logn, "load behind an overlapping store");
    host[c].compare_memory("slow store");
    expect_all_ok(c);
  endtask

  // a compute-domain reset and a quiescence request with read bursts outstanding
  task automatic wait_reads_in_flight(int c, int at_least);
    longint unsigned start = cycle;
    while (reads_in_flight(c) < at_least) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        check(0, $sformatf("cluster %0d has %0d read bursts in flight", c, at_least));
        break;
      end
    end
  endtask

  task automatic test_mem_reset_drain(int c);
    int logn = LOGN_MAX;
    int span = buffers_of(logn);
    int unsigned words[];
    longint unsigned addr;
    longint unsigned store_addr;
    bit accepted;
    bit [31:0] value;
    host[c].setup();
    load_moduli(c, 0, 0, 1);

    // SOFT_RESET while loads have bursts outstanding
    for (int i = 0; i < 4; i++) load_random(c, i, i * span, logn, 0);
    wait_reads_in_flight(c, 2);
    host[c].write_reg(`DBF_R_CTRL, 32'h0000_000e);
    host[c].read_reg(`DBF_R_STATUS, value);
    check(value[1] == 1, $sformatf("cluster %0d STATUS.COMPUTE_RESET during SOFT_RESET", c));
    // a doorbell written during the reset is taken in the first cycle after it
    host[c].write_reg(host[c].ring_reg(0, `DBF_RR_TAIL), 0);
    host[c].read_reg(`DBF_R_STATUS, value);
    check(value[1] == 0, $sformatf("cluster %0d doorbell held until the reset ends", c));
    host[c].forget();
    dbf_model_reset(host[c].model, 1);
    host[c].mem_sync_from_hbm();
    host[c].setup();
    host[c].write_reg(`DBF_R_PM_CTRL, 1);
    load_moduli(c, 0, 0, 1);
    load_random(c, 0, 0, logn, 0);
    load_random(c, 1, span, logn, 0);
    store_limb(c, 2, 0, logn, store_addr);
    finish_phase(c, '{0, span}, '{logn, logn}, "after a reset with reads in flight");

    // quiescence with loads in flight
    for (int i = 0; i < 3; i++) load_random(c, i, (2 + i) * span, logn, 0);
    wait_reads_in_flight(c, 2);
    power_request(c, accepted);
    check(accepted, $sformatf("cluster %0d accepts a request made with read bursts in flight", c));
    check(reads_in_flight(c) + writes_in_flight(c) == 0,
          $sformatf("cluster %0d has no burst outstanding at the accept", c));
    host[c].collect();
    host[c].read_reg(`DBF_R_STATUS, value);
    check(value[14:8] == 0, $sformatf("cluster %0d window empty at the accept", c));
    host[c].replay();
    for (int i = 0; i < 3; i++) host[c].compare_buffer((2 + i) * span, logn, "load drained by quiescence");
    power_wait_off(c);

    // a doorbell written as the compute domain comes back is served after its reset
    addr = host[c].random_limb(logn, group_q[c][0], words);
    host[c].post(3, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(5 * span), .addr(addr)));
    fork
      power_release(c);
      begin
        bit [4:0] pins = power_pins(c);
        while (pins[PIN_ACK]) begin
          @(posedge clk);
          pins = power_pins(c);
        end
        host[c].doorbell(3);
      end
    join
    finish_phase(c, '{5 * span}, '{logn}, "load after quiescence");
    expect_all_ok(c);
  endtask

  // completion record writes at master 0, by the cycle their address was taken
  bit record_log[NUM_CLUSTERS];
  longint unsigned record_low[NUM_CLUSTERS];
  longint unsigned record_high[NUM_CLUSTERS];
  longint unsigned record_writes[NUM_CLUSTERS][$];

  for (genvar g = 0; g < NUM_CLUSTERS; g++) begin : g_record_log
    always @(posedge clk) begin
      if (record_log[g] && g_cluster[g].m0_awvalid && g_cluster[g].m0_awready
          && g_cluster[g].m0_awaddr >= record_low[g] && g_cluster[g].m0_awaddr < record_high[g])
        record_writes[g].push_back($time / 2500);
    end
  end

  // records are written in the order the host collects them, so record i of the log is
  // results[i] once the earlier ones have been replayed
  function automatic void start_record_log(int c);
    record_low[c] = host[c].cpl_base;
    record_high[c] = host[c].cpl_base + (64'd16 << host[c].cpl_log2);
    record_writes[c].delete();
    record_log[c] = 1;
  endfunction

  function automatic longint unsigned record_cycle(int c, int position);
    if (position < 0 || position >= record_writes[c].size()) return 0;
    return record_writes[c][position];
  endfunction

  function automatic longint unsigned first_response(int c, longint unsigned low, longint unsigned high);
    longint unsigned first = 0;
    foreach (hbm_responses_seen[c][i]) begin
      if (hbm_responses_seen[c][i].addr < high && low < hbm_responses_seen[c][i].addr + 64 * hbm_responses_seen[c][i].beats
          && (first == 0 || hbm_responses_seen[c][i].cycle < first))
        first = hbm_responses_seen[c][i].cycle;
    end
    return first;
  endfunction

  // a load right behind a slow store on one ring, over another range, finishes first
  task automatic test_mem_load_overtakes(int c);
    int logn = LOGN_MIN;
    int span = buffers_of(logn);
    longint unsigned bytes = 64'd4 << logn;
    longint unsigned store_addr;
    longint unsigned load_addr;
    int unsigned words[];
    int store_index;
    int load_index;
    int store_position;
    int load_position;
    int store_report;
    int load_report;
    longint unsigned store_record;
    longint unsigned load_record;
    longint unsigned store_response;
    host[c].setup();
    load_moduli(c, 0, 0, 1);
    load_random(c, 0, 0, logn, 0);
    host[c].wait_quiet();
    host[c].replay();

    store_addr = alloc(c, bytes, 1024);
    load_addr = host[c].random_limb(logn, group_q[c][0], words);
    hbm_write_latency = LANES >= 256 ? 1500 : 2000;
    hbm_read_latency = 10;
    start_port_log(c);
    start_record_log(c);
    store_index = host[c].ring_tail[0];
    host[c].post(0, make_instr(`DBF_OP_STORE, .logn(logn), .src0(0), .addr(store_addr)));
    load_index = host[c].ring_tail[0];
    host[c].post(0, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(span), .addr(load_addr)));
    host[c].doorbell(0);
    host[c].wait_quiet();
    hbm_log[c] = 0;
    record_log[c] = 0;
    hbm_write_latency = 200;
    hbm_read_latency = 200;

    store_position = record_position(c, 0, store_index);
    load_position = record_position(c, 0, load_index);
    check(store_position >= 0 && load_position >= 0, $sformatf("cluster %0d both transfers wrote a record", c));
    store_record = record_cycle(c, store_position);
    load_record = record_cycle(c, load_position);
    store_response = first_response(c, store_addr, store_addr + bytes);
    $display("cluster %0d LOAD record written at cycle %0d, STORE record at %0d, first STORE response at %0d", c,
             load_record, store_record, store_response);
    check(load_record != 0 && store_record != 0 && store_response != 0,
          $sformatf("cluster %0d both records and the store's responses were seen at the port", c));
    check(load_position < store_position && load_record < store_response,
          $sformatf("cluster %0d LOAD record written before the STORE's first response (cycles %0d and %0d)", c,
                    load_record, store_response));
    store_report = report_of(c, `DBF_OP_STORE, store_addr);
    load_report = report_of(c, `DBF_OP_LOAD, load_addr);
    check(store_report >= 0 && load_report >= 0 && load_report < store_report,
          $sformatf("cluster %0d LOAD reported before the STORE (reports %0d and %0d)", c, load_report,
                    store_report));
    host[c].replay();
    host[c].compare_buffer(span, logn, "load behind a slow store");
    host[c].compare_memory("slow store");
    expect_all_ok(c);
  endtask

  // a load that waits for an overlapping store whose first write response is SLVERR takes
  // that status without a read, and a SMUL of its buffer then fails on the poison
  task automatic test_mem_poisoned_load(int c);
    int logn = LOGN_MIN;
    int span = buffers_of(logn);
    longint unsigned bytes = 64'd4 << logn;
    longint unsigned store_addr;
    int store_index;
    int load_index;
    int smul_index;
    int store_position;
    int load_position;
    int smul_position;
    int store_report;
    int load_report;
    host[c].setup();
    load_moduli(c, 0, 0, 1);
    load_random(c, 0, 0, logn, 0);
    host[c].wait_quiet();
    host[c].replay();

    store_addr = alloc(c, bytes, 1024);
    host[c].add_write_error_region(store_addr, 64, 2'b10);
    dbf_model_mem_hold_failed_stores(host[c].model, 1);
    hbm_write_latency = LANES >= 256 ? 1000 : 1500;
    start_port_log(c);
    store_index = host[c].ring_tail[0];
    load_index = host[c].ring_tail[1];
    smul_index = host[c].ring_tail[2];
    host[c].submit(0, make_instr(`DBF_OP_STORE, .logn(logn), .src0(0), .addr(store_addr)));
    repeat (100) @(posedge clk);
    host[c].submit(1, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(span), .addr(store_addr)));
    repeat (100) @(posedge clk);
    host[c].submit(2, make_instr(`DBF_OP_SMUL, .logn(logn), .modulus(0), .src0(span), .dst0(2 * span),
                                 .imm(1 + $urandom() % (group_q[c][0] - 1))));
    host[c].wait_quiet();
    hbm_log[c] = 0;
    hbm_write_latency = 200;

    check(!read_issued(c, store_addr, store_addr + bytes),
          $sformatf("cluster %0d load behind the failed store issues no read burst", c));
    store_position = record_position(c, 0, store_index);
    load_position = record_position(c, 1, load_index);
    smul_position = record_position(c, 2, smul_index);
    check(store_position >= 0 && load_position >= 0 && smul_position >= 0,
          $sformatf("cluster %0d the store, the load and the SMUL wrote records", c));
    if (store_position >= 0 && load_position >= 0 && smul_position >= 0)
      check(record_seq(c, store_position) < record_seq(c, load_position) &&
            record_seq(c, load_position) < record_seq(c, smul_position),
            $sformatf("cluster %0d the store, the load and the SMUL entered in turn", c));
    store_report = report_of(c, `DBF_OP_STORE, store_addr);
    load_report = report_of(c, `DBF_OP_LOAD, store_addr);
    check(store_report >= 0 && load_report > store_report,
          $sformatf("cluster %0d load reports after the failed store (reports %0d and %0d)", c, store_report,
                    load_report));
    host[c].replay();
    dbf_model_mem_hold_failed_stores(host[c].model, 0);
    host[c].clear_error_regions();
    expect_halted(c, 0, `DBF_ST_AXI_SLVERR, store_index, "failed store");
    expect_halted(c, 1, `DBF_ST_AXI_SLVERR, load_index, "load behind the failed store");
    expect_halted(c, 2, `DBF_ST_POISONED, smul_index, "SMUL of the poisoned buffer");
    check(dbf_model_poisoned(host[c].model, span) != 0, "model poisons the load's buffer");
  endtask
