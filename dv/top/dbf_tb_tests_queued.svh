  function automatic longint unsigned first_write(int c, longint unsigned low, longint unsigned high);
    foreach (hbm_writes_seen[c][i]) begin
      if (hbm_writes_seen[c][i].addr < high && low < hbm_writes_seen[c][i].addr + 64 * hbm_writes_seen[c][i].beats)
        return hbm_writes_seen[c][i].cycle;
    end
    return 0;
  endfunction

  task automatic wait_first_write(int c, longint unsigned low, longint unsigned high, string what);
    longint unsigned start = cycle;
    while (first_write(c, low, high) == 0) begin
      @(posedge clk);
      if (cycle - start > 50000) begin
        check(0, $sformatf("cluster %0d %s puts a write burst on the bus", c, what));
        break;
      end
    end
  endtask

  function automatic bit [7:0] record_status(int c, int position);
    if (position < 0) return 8'hff;
    return rec_status(host[c].results[position].record);
  endfunction

  task automatic resume_after(int c, int ring, int index);
    host[c].write_reg(`DBF_R_IRQ_STATUS, 32'h2);
    host[c].resume(ring, (index + 1) & ((1 << host[c].ring_log2[ring]) - 1));
  endtask

  // Seven slow loads and a store fill the memory unit's table, so a load of the
  // store's range from ring 1 waits in front of the unit. The store's first
  // response is SLVERR. A marker on ring 3 that enters after the load and writes
  // its record before the store's last response shows that the load entered the
  // window before the store left it, which the model cannot see. The marker's
  // transform takes longer at the full size, so there the store answers later
  // and the slow loads later still, to keep both orders with a margin.
  task automatic failed_store_queued(int c, bit [7:0] opcode, int destination, output longint unsigned store_addr);
    int logn = LOGN_MIN;
    int span = buffers_of(logn);
    int rows = host[c].rows_of(logn);
    longint unsigned bytes = 64'd4 << logn;
    longint unsigned load_bytes = opcode == `DBF_OP_LOAD2D ? 64'd1024 * (rows - 1) + 4 * LANES : bytes;
    int unsigned read_latency = LANES >= 256 ? 7000 : 3000;
    int unsigned write_latency = LANES >= 256 ? 2400 : 800;
    string what = $sformatf("cluster %0d %s behind a failed store", c, op_name(opcode));
    int unsigned words[];
    longint unsigned slow_addr[7];
    instr_t waiting;
    int store_index;
    int load_index;
    int smul_index;
    int marker_index;
    int store_position;
    int load_position;
    int smul_position;
    int marker_position;
    longint unsigned store_first_write;
    longint unsigned store_last_response;
    longint unsigned marker_record;
    bit [31:0] value;

    store_addr = host[c].random_limb(logn, group_q[c][0], words);
    void'(alloc(c, 4096, 1024));
    for (int i = 0; i < 7; i++) begin
      slow_addr[i] = host[c].random_limb(logn, group_q[c][0], words);
      add_delay_region(c, slow_addr[i], bytes, read_latency, 200);
    end
    add_delay_region(c, store_addr, bytes, 200, write_latency);
    host[c].add_write_error_region(store_addr, 64, 2'b10);
    if (opcode == `DBF_OP_LOAD2D)
      waiting = make_instr(`DBF_OP_LOAD2D, .dst0(destination), .addr(store_addr), .imm(rows), .aux(1024));
    else waiting = make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(destination), .addr(store_addr));

    host[c].wait_quiet();
    host[c].replay();
    start_port_log(c);
    start_record_log(c);
    for (int i = 0; i < 7; i++)
      host[c].post(0, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0((1 + i) * span), .addr(slow_addr[i])));
    store_index = host[c].ring_tail[0];
    host[c].submit(0, make_instr(`DBF_OP_STORE, .logn(logn), .src0(0), .addr(store_addr)));
    wait_first_write(c, store_addr, store_addr + bytes, "failed store");
    store_first_write = first_write(c, store_addr, store_addr + bytes);

    // the marker uses the NTT, because the element-wise unit keeps window order behind the SMUL
    load_index = host[c].ring_tail[1];
    host[c].submit(1, waiting);
    repeat (40) @(posedge clk);
    marker_index = host[c].ring_tail[3];
    host[c].submit(3, make_instr(`DBF_OP_NTT, .logn(logn), .modulus(0), .src0(0), .dst0(10 * span)));
    repeat (40) @(posedge clk);
    smul_index = host[c].ring_tail[2];
    host[c].submit(2, make_instr(`DBF_OP_SMUL, .logn(logn), .modulus(0), .src0(destination), .dst0(destination + span),
                                 .imm(1 + $urandom() % (group_q[c][0] - 1))));
    host[c].wait_quiet();
    hbm_log[c] = 0;
    record_log[c] = 0;

    // the margin that places the load ahead of the store's departure
    store_position = record_position(c, 0, store_index);
    load_position = record_position(c, 1, load_index);
    smul_position = record_position(c, 2, smul_index);
    marker_position = record_position(c, 3, marker_index);
    check(store_position >= 0 && load_position >= 0 && smul_position >= 0 && marker_position >= 0,
          $sformatf("%s: the store, the load, the SMUL and the marker wrote records", what));
    if (store_position < 0 || load_position < 0 || smul_position < 0 || marker_position < 0) begin
      host[c].replay(0);
      return;
    end
    store_last_response = last_response(c, store_addr, store_addr + bytes);
    marker_record = record_cycle(c, marker_position);
    $display("%s: store write at %0d, last response at %0d, marker record at %0d, seq %0d %0d %0d %0d", what,
             store_first_write, store_last_response, marker_record, record_seq(c, store_position),
             record_seq(c, load_position), record_seq(c, smul_position), record_seq(c, marker_position));
    check(record_seq(c, store_position) < record_seq(c, load_position) &&
          record_seq(c, load_position) < record_seq(c, marker_position) &&
          record_seq(c, load_position) < record_seq(c, smul_position),
          $sformatf("%s: the load enters after the store and ahead of the marker and the SMUL", what));
    check(marker_record != 0 && store_last_response != 0 && marker_record < store_last_response,
          $sformatf("%s: marker record at cycle %0d is ahead of the store's last response at %0d", what,
                    marker_record, store_last_response));

    // the load's outcome
    check(!read_issued(c, store_addr, store_addr + load_bytes), $sformatf("%s issues no read burst", what));
    check(record_status(c, store_position) == `DBF_ST_AXI_SLVERR,
          $sformatf("%s: the store finishes with 0x%02x", what, record_status(c, store_position)));
    check(record_status(c, load_position) == `DBF_ST_AXI_SLVERR,
          $sformatf("%s finishes with 0x%02x (expected AXI_SLVERR)", what, record_status(c, load_position)));
    check(record_status(c, smul_position) == `DBF_ST_POISONED,
          $sformatf("%s: the SMUL of its destination finishes with 0x%02x (expected POISONED)", what,
                    record_status(c, smul_position)));
    dbf_model_mem_hold_failed_stores(host[c].model, 1);
    host[c].replay();
    dbf_model_mem_hold_failed_stores(host[c].model, 0);
    check(dbf_model_poisoned(host[c].model, destination) != 0, $sformatf("%s: model poisons the destination", what));
    expect_halted(c, 0, `DBF_ST_AXI_SLVERR, store_index, "failed store");
    expect_halted(c, 1, `DBF_ST_AXI_SLVERR, load_index, "load behind the failed store");
    expect_halted(c, 2, `DBF_ST_POISONED, smul_index, "SMUL of the poisoned buffer");
    host[c].read_reg(host[c].ring_reg(3, `DBF_RR_STATUS), value);
    check(!value[0], $sformatf("%s: ring 3 goes on", what));
    for (int i = 0; i < 7; i++) host[c].compare_buffer((1 + i) * span, logn, "slow load");
    host[c].compare_buffer(10 * span, logn, "marker");
    resume_after(c, 0, store_index);
    resume_after(c, 1, load_index);
    resume_after(c, 2, smul_index);
    clear_delay_regions(c);
  endtask

  // a load of the failed store's range that enters after the store's record was seen
  task automatic failed_store_after(int c, longint unsigned store_addr);
    int logn = LOGN_MIN;
    int span = buffers_of(logn);
    longint unsigned bytes = 64'd4 << logn;
    int index = host[c].ring_tail[3];
    int position;
    start_port_log(c);
    host[c].submit(3, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(11 * span), .addr(store_addr)));
    host[c].wait_quiet();
    hbm_log[c] = 0;
    position = record_position(c, 3, index);
    check(position >= 0 && record_status(c, position) == `DBF_ST_OK,
          $sformatf("cluster %0d load after the failed store's record finishes OK (0x%02x)", c,
                    record_status(c, position)));
    check(read_issued(c, store_addr, store_addr + bytes),
          $sformatf("cluster %0d load after the failed store's record reads memory", c));
    host[c].replay();
    host[c].compare_buffer(11 * span, logn, "load after the failed store's record");
  endtask

  task automatic test_mem_failed_store_queued(int c);
    longint unsigned store_addr;
    host[c].setup();
    load_moduli(c, 0, 0, 1);
    load_random(c, 0, 0, LOGN_MIN, 0);
    host[c].wait_quiet();
    host[c].replay();
    failed_store_queued(c, `DBF_OP_LOAD, 8 * buffers_of(LOGN_MIN), store_addr);
    failed_store_after(c, store_addr);
    failed_store_queued(c, `DBF_OP_LOAD2D, 12 * buffers_of(LOGN_MIN), store_addr);
    host[c].clear_error_regions();
    host[c].compare_memory("failed stores with queued loads");
    expect_all_ok(c);
  endtask
