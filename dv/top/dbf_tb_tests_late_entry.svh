  // window entry of a load against the report of a failed store, seen at the memory unit
  typedef struct {
    bit seen;
    bit in_time;
    bit [7:0] status;
    longint unsigned entry;
    longint unsigned report;
    longint unsigned next_report;
  } late_entry_t;

  // A load enters the window in the cycle before its preview, and the report is
  // the cycle the done port takes it.
  function automatic late_entry_t late_entry_timing(int c, longint unsigned store_addr, bit [7:0] load_opcode);
    late_entry_t timing = '{0, 0, 8'h00, 0, 0, 0};
    int store_report = report_of(c, `DBF_OP_STORE2D, store_addr);
    bit previewed = 0;
    foreach (mem_previews[c][i]) begin
      if (mem_previews[c][i].opcode == load_opcode && mem_previews[c][i].addr == store_addr) begin
        previewed = 1;
        timing.entry = mem_previews[c][i].cycle - 1;
        break;
      end
    end
    if (store_report >= 0) begin
      timing.report = mem_reports[c][store_report].done;
      timing.status = mem_reports[c][store_report].status;
      if (store_report + 1 < mem_reports[c].size()) timing.next_report = mem_reports[c][store_report+1].done;
    end
    timing.seen = previewed && store_report >= 0;
    timing.in_time = timing.seen && timing.entry <= timing.report;
    return timing;
  endfunction

  task automatic expect_running(int c, int ring, string what);
    bit [31:0] value;
    host[c].read_reg(host[c].ring_reg(ring, `DBF_RR_STATUS), value);
    check(!value[0], $sformatf("cluster %0d %s: ring %0d goes on (0x%08x)", c, what, ring, value));
  endtask

  // memory at addr against the model, which must hold it
  function automatic void expect_memory(int c, longint unsigned addr, longint unsigned bytes, string what);
    int mismatches = 0;
    check(dbf_model_mem_defined(host[c].model, addr, bytes) != 0,
          $sformatf("cluster %0d %s: the model holds the range", c, what));
    for (longint unsigned offset = 0; offset < bytes; offset += 4) begin
      if (hbm_word(addr + offset) != dbf_tb_mem_word(host[c].model, addr + offset)) mismatches++;
    end
    check(mismatches == 0, $sformatf("cluster %0d %s: memory matches the model (%0d words differ)", c, what,
                                     mismatches));
  endfunction

  // One round: a STORE2D to store_addr whose first 64 bytes answer SLVERR
  // write_latency cycles after its last W beat, a STORE2D to a range of its own
  // behind it on ring 0, and a load of store_addr from ring 1 once the failed
  // write is at the port. A STORE2D of the load's buffer on ring 2 shows
  // whether the buffer is poisoned.
  task automatic late_entry_round(int c, bit [7:0] opcode, int destination, int unsigned write_latency,
                                  output late_entry_t timing);
    int logn = LOGN_MIN;
    longint unsigned row_bytes = 64'd4 * LANES;
    longint unsigned load_bytes = opcode == `DBF_OP_LOAD2D ? row_bytes : 64'd4 << logn;
    longint unsigned store_addr;
    longint unsigned other_addr;
    longint unsigned reader_addr;
    int unsigned words[];
    int store_index;
    int other_index;
    int load_index;
    int reader_index;
    int store_position;
    int other_position;
    int load_position;
    int reader_position;
    bit [7:0] load_expected;
    bit [7:0] reader_expected;
    instr_t load;
    string what;
    string side;

    store_addr = host[c].random_limb(logn, group_q[c][0], words);
    other_addr = alloc(c, row_bytes, 1024);
    reader_addr = alloc(c, row_bytes, 1024);
    clear_delay_regions(c);
    add_delay_region(c, store_addr, 64'd4 << logn, 10, write_latency);

    // The younger STORE2D is answered at once, so it has finished when the
    // failed one reports and is reported right behind it. With 16-beat rows on
    // the other master it would otherwise report up to 11 cycles later.
    add_delay_region(c, other_addr, row_bytes, 10, 0);
    add_delay_region(c, CLUSTER_REGION * (c + 1), CLUSTER_REGION, 10, 10);
    host[c].add_write_error_region(store_addr, 64, 2'b10);
    if (opcode == `DBF_OP_LOAD2D)
      load = make_instr(`DBF_OP_LOAD2D, .dst0(destination), .addr(store_addr), .imm(1), .aux(1024));
    else load = make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(destination), .addr(store_addr));
    what = $sformatf("cluster %0d %s, store answered %0d cycles late", c, op_name(opcode), write_latency);

    // the round
    start_port_log(c);
    store_index = host[c].ring_tail[0];
    host[c].post(0, make_instr(`DBF_OP_STORE2D, .src0(0), .addr(store_addr), .imm(1), .aux(1024)));
    other_index = host[c].ring_tail[0];
    host[c].post(0, make_instr(`DBF_OP_STORE2D, .src0(0), .addr(other_addr), .imm(1), .aux(1024)));
    host[c].doorbell(0);
    wait_first_write(c, store_addr, store_addr + row_bytes, "failed STORE2D");
    load_index = host[c].ring_tail[1];
    host[c].submit(1, load);
    repeat (40) @(posedge clk);
    reader_index = host[c].ring_tail[2];
    host[c].submit(2, make_instr(`DBF_OP_STORE2D, .src0(destination), .addr(reader_addr), .imm(1), .aux(1024)));
    host[c].wait_quiet();
    hbm_log[c] = 0;

    // window entry against the failed report
    timing = late_entry_timing(c, store_addr, opcode);
    side = timing.in_time ? "in time" : "late";
    $display("%s: load entry at %0d, failed report at %0d, next report at %0d, %s", what, timing.entry,
             timing.report, timing.next_report, side);
    check(timing.seen, $sformatf("%s: the store's report and the load's preview are seen at the memory unit", what));
    store_position = record_position(c, 0, store_index);
    other_position = record_position(c, 0, other_index);
    load_position = record_position(c, 1, load_index);
    reader_position = record_position(c, 2, reader_index);
    check(store_position >= 0 && other_position >= 0 && load_position >= 0 && reader_position >= 0,
          $sformatf("%s: both STORE2Ds, the load and the reader wrote records", what));
    if (!timing.seen || store_position < 0 || other_position < 0 || load_position < 0 || reader_position < 0) begin
      host[c].replay(0);
      timing.seen = 0;
      return;
    end
    check(record_seq(c, store_position) < record_seq(c, load_position),
          $sformatf("%s: the load enters the window after the failed STORE2D", what));

    // outcome by the rule
    load_expected = timing.in_time ? `DBF_ST_AXI_SLVERR : `DBF_ST_OK;
    reader_expected = timing.in_time ? `DBF_ST_POISONED : `DBF_ST_OK;
    check(timing.status == `DBF_ST_AXI_SLVERR,
          $sformatf("%s: the memory unit reports the STORE2D with 0x%02x", what, timing.status));
    check(record_status(c, store_position) == `DBF_ST_AXI_SLVERR,
          $sformatf("%s: the STORE2D finishes with 0x%02x", what, record_status(c, store_position)));
    check(record_status(c, other_position) == `DBF_ST_OK,
          $sformatf("%s: the younger STORE2D finishes with 0x%02x", what, record_status(c, other_position)));
    check(read_issued(c, store_addr, store_addr + load_bytes) == !timing.in_time,
          $sformatf("%s: the load %s", what, timing.in_time ? "issues no read burst" : "reads memory"));
    check(record_status(c, load_position) == load_expected,
          $sformatf("%s: the load finishes with 0x%02x (expected 0x%02x)", what, record_status(c, load_position),
                    load_expected));
    check(record_status(c, reader_position) == reader_expected,
          $sformatf("%s: the reader of the load's buffer finishes with 0x%02x (expected 0x%02x)", what,
                    record_status(c, reader_position), reader_expected));

    // outcome by the model
    dbf_model_mem_hold_failed_stores(host[c].model, int'(timing.in_time));
    host[c].replay();
    dbf_model_mem_hold_failed_stores(host[c].model, 0);
    check((dbf_model_poisoned(host[c].model, destination) != 0) == timing.in_time,
          $sformatf("%s: the model %s the load's buffer", what, timing.in_time ? "poisons" : "does not poison"));
    if (!timing.in_time) begin
      if (opcode == `DBF_OP_LOAD2D)
        host[c].compare_rows(destination * host[c].rows_per_buffer(), 1, $sformatf("%s row", what));
      else host[c].compare_buffer(destination, logn, what);
      expect_memory(c, reader_addr, row_bytes, {what, ", row stored from the load's buffer"});
    end
    expect_memory(c, other_addr, row_bytes, {what, ", younger STORE2D"});

    // rings
    expect_halted(c, 0, `DBF_ST_AXI_SLVERR, store_index, "failed STORE2D");
    if (timing.in_time) begin
      expect_halted(c, 1, `DBF_ST_AXI_SLVERR, load_index, "load behind the failed STORE2D");
      expect_halted(c, 2, `DBF_ST_POISONED, reader_index, "reader of the poisoned buffer");
    end else begin
      expect_running(c, 1, what);
      expect_running(c, 2, what);
    end
    resume_after(c, 0, other_index);
    if (timing.in_time) begin
      resume_after(c, 1, load_index);
      resume_after(c, 2, reader_index);
    end
  endtask

  // The store's write response comes one cycle later each round until the load
  // has entered no later than the failed report in ten rounds.
  task automatic late_entry_sweep(int c, bit [7:0] opcode, int destination);
    int unsigned first_latency = LANES >= 256 ? 0 : 10;
    int late = 0;
    int in_time = 0;
    int close = 0;
    late_entry_t timing;
    for (int round = 0; round < 80 && in_time < 10; round++) begin
      late_entry_round(c, opcode, destination, first_latency + round, timing);
      if (!timing.seen) continue;
      if (timing.in_time) in_time++;
      else late++;
      if (timing.in_time && timing.report - timing.entry <= 4) close++;
    end
    $display("cluster %0d %s: %0d rounds with the load entering after the failed report, %0d no later than it (%0d of them in the last five cycles)",
             c, op_name(opcode), late, in_time, close);
    check(late != 0 && in_time != 0,
          $sformatf("cluster %0d %s: rounds on both sides of the failed report", c, op_name(opcode)));
    check(close != 0, $sformatf("cluster %0d %s: a load enters within five cycles of the failed report", c,
                                op_name(opcode)));
  endtask

  task automatic test_mem_late_entry(int c);
    hbm_read_ready_pct = 100;
    hbm_write_ready_pct = 100;
    hbm_valid_pct = 100;
    host[c].setup();
    load_moduli(c, 0, 0, 1);
    load_random(c, 0, 0, LOGN_MIN, 0);
    host[c].wait_quiet();
    host[c].replay();
    late_entry_sweep(c, `DBF_OP_LOAD, 8 * buffers_of(LOGN_MIN));
    late_entry_sweep(c, `DBF_OP_LOAD2D, 12 * buffers_of(LOGN_MIN));
    clear_delay_regions(c);
    host[c].clear_error_regions();
    host[c].compare_memory("failed STORE2Ds with late loads");
    expect_all_ok(c);
  endtask
