  // status of the record at one ring index, among the records not yet replayed
  function automatic int status_at(int c, int ring, int index);
    foreach (host[c].results[i]) begin
      if (host[c].results[i].ring == ring && int'(host[c].results[i].record[`DBF_C_INDEX]) == index)
        return int'(rec_status(host[c].results[i].record));
    end
    return -1;
  endfunction

  function automatic int ring_step(int c, int ring, int index, int steps);
    return (index + steps) & ((1 << host[c].ring_log2[ring]) - 1);
  endfunction

  // eight clean limbs in the first eight limb positions
  task automatic load_clean_limbs(int c, int ring, int logn);
    int span = buffers_of(logn);
    for (int b = 0; b < 8; b++) load_random(c, ring, b * span, logn, 0, 0);
    host[c].doorbell(ring);
    host[c].wait_quiet();
    host[c].replay();
    expect_all_ok(c, 1 << ring);
  endtask

  // a LOAD from an address that answers DECERR fails, poisons its buffer and is resumed past
  task automatic poison_by_load(int c, int ring, int buffer, int logn);
    int unsigned words[];
    longint unsigned image = host[c].random_limb(logn, group_q[c][0], words);
    int index = host[c].ring_tail[ring];
    host[c].add_error_region(image, host[c].limb_bytes(logn), 2'b11);
    host[c].submit(ring, make_instr(`DBF_OP_LOAD, .logn(logn), .dst0(buffer), .addr(image)));
    host[c].wait_quiet();
    host[c].replay();
    host[c].clear_error_regions();
    expect_halted(c, ring, `DBF_ST_AXI_DECERR, index, "LOAD from a DECERR address");
    check(dbf_model_poisoned(host[c].model, buffer) != 0,
          $sformatf("cluster %0d model poisons buffer %0d after the failed LOAD", c, buffer));
    host[c].write_reg(`DBF_R_IRQ_STATUS, 32'h2);
    host[c].resume(ring, ring_step(c, ring, index, 1));
  endtask

  // KSIP with ACC over a poisoned DST0 or DST1, alone or fed by a chained NTT: it fails with
  // POISONED without running, its partner with CHAIN_PARTNER, and the buffer stays poisoned
  task automatic ksip_over_poison(int c, int logn, int poisoned_dst, bit paired);
    int ring = 0;
    int span = buffers_of(logn);
    int dst[2] = '{2 * span, 3 * span};
    int target = dst[poisoned_dst];
    int clean = dst[1-poisoned_dst];
    int index;
    int ksip_index;
    int seen;
    bit [31:0] value;
    string what = $sformatf("cluster %0d %sKSIP with ACC over a poisoned DST%0d at 2^%0d", c,
                            paired ? "chained " : "", poisoned_dst, logn);
    instr_t ksip = make_instr(`DBF_OP_KSIP, .logn(logn), .dst0(dst[0]), .dst1(dst[1]), .src0(5 * span),
                              .src1(6 * span), .src2(7 * span), .acc(1), .csel(paired ? `DBF_CSEL_SRC1 : 0));

    load_clean_limbs(c, ring, logn);
    poison_by_load(c, ring, target, logn);

    index = host[c].ring_tail[ring];
    if (paired)
      host[c].post(ring, make_instr(`DBF_OP_NTT, .logn(logn), .src0(4 * span), .chain(1)));
    ksip_index = host[c].ring_tail[ring];
    host[c].submit(ring, ksip);
    host[c].wait_quiet();
    seen = status_at(c, ring, ksip_index);
    check(seen == `DBF_ST_POISONED, $sformatf("%s: status 0x%02x, expected POISONED", what, seen));
    if (paired) begin
      seen = status_at(c, ring, index);
      check(seen == `DBF_ST_CHAIN_PARTNER, $sformatf("%s: producer status 0x%02x, expected CHAIN_PARTNER", what,
                                                     seen));
    end
    host[c].replay();
    host[c].read_reg(host[c].ring_reg(ring, `DBF_RR_STATUS), value);
    check(value[0] && (value[15:8] == `DBF_ST_POISONED || (paired && value[15:8] == `DBF_ST_CHAIN_PARTNER)),
          $sformatf("%s: ring %0d halts (RING_STATUS 0x%08x)", what, ring, value));
    check(dbf_model_poisoned(host[c].model, target) != 0, {what, ": model keeps the buffer poisoned"});
    host[c].compare_buffer(clean, logn, {what, ": other destination"});
    host[c].write_reg(`DBF_R_IRQ_STATUS, 32'h2);
    host[c].resume(ring, ring_step(c, ring, ksip_index, 1));

    // the next reader of the buffer fails too
    expect_failure(c, ring, make_instr(`DBF_OP_STORE, .logn(logn), .src0(target), .addr(alloc(c, 64'd4 << logn, 1024))),
                   `DBF_ST_POISONED, {what, ": later STORE of the buffer"});
  endtask

  // with ACC clear the destinations are written only, so the KSIP runs and clears the poison
  task automatic ksip_plain_over_poison(int c, int logn);
    int ring = 0;
    int span = buffers_of(logn);
    longint unsigned addr;
    string what = $sformatf("cluster %0d KSIP without ACC over a poisoned DST0 at 2^%0d", c, logn);

    load_clean_limbs(c, ring, logn);
    poison_by_load(c, ring, 2 * span, logn);
    host[c].submit(ring, make_instr(`DBF_OP_KSIP, .logn(logn), .dst0(2 * span), .dst1(3 * span), .src0(5 * span),
                                    .src1(6 * span), .src2(7 * span)));
    store_limb(c, ring, 2 * span, logn, addr);
    host[c].wait_quiet();
    host[c].replay();
    expect_all_ok(c, 1 << ring);
    check(dbf_model_poisoned(host[c].model, 2 * span) == 0, {what, ": model clears the poison"});
    host[c].compare_buffer(2 * span, logn, {what, ": DST0"});
    host[c].compare_buffer(3 * span, logn, {what, ": DST1"});
    host[c].compare_memory(what);
  endtask

  task automatic test_ksip_poison(int c);
    int sizes[2] = '{LOGN_MIN, LOGN_MAX};
    host[c].setup();
    load_moduli(c, 0, 0, 1);
    foreach (sizes[s]) begin
      for (int paired = 0; paired < 2; paired++) begin
        ksip_over_poison(c, sizes[s], 0, paired);
        ksip_over_poison(c, sizes[s], 1, paired);
      end
      ksip_plain_over_poison(c, sizes[s]);
    end
  endtask
