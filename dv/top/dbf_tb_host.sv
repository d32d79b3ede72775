`include "dbf_defs.vh"

package dbf_tb_env_pkg;

  import dbf_tb_pkg::*;

  typedef struct {
    int index;
    int order;
    instr_t instr;
  } posted_t;

  class dbf_host;
    int cluster;
    virtual dbf_tb_axil_if bus;
    chandle model;
    int lanes;
    int bank_depth;
    int num_moduli;
    int log_l;
    int logn_min;
    int logn_max;

    longint unsigned ring_base[4];
    int ring_log2[4];
    int ring_tail[4];
    instr_t ring_copy[4][int];
    posted_t pending[4][$];

    longint unsigned cpl_base;
    int cpl_log2;
    int cpl_head;
    bit cpl_phase;

    result_t results[$];
    int seq_base;
    bit seq_known;
    int fail_seq[4];
    bit collect_enable = 1;
    int unsigned tag_next;
    int unsigned records_total;
    int post_order;

    modulus_t moduli[int];
    semaphore bus_lock = new(1);

    function new(int cluster, virtual dbf_tb_axil_if bus, int lanes, int bank_depth, int array_rows,
                 int array_cols, int rowreg_depth, int num_moduli);
      this.cluster = cluster;
      this.bus = bus;
      this.lanes = lanes;
      this.bank_depth = bank_depth;
      this.num_moduli = num_moduli;
      log_l = $clog2(lanes);
      logn_max = 2 * log_l;
      logn_min = logn_max - 3;
      model = dbf_model_new(lanes, bank_depth, array_rows, array_cols, rowreg_depth, num_moduli);
      dbf_model_set_cluster_id(model, cluster);
      forget();
    endfunction

    // geometry
    function int rows_per_buffer();
      return lanes / 8;
    endfunction

    function int num_buffers();
      return 8 * bank_depth / lanes;
    endfunction

    function int buffers_of(int logn);
      return 1 << (logn - logn_min);
    endfunction

    function int rows_of(int logn);
      return (1 << logn) / lanes;
    endfunction

    function longint unsigned limb_bytes(int logn);
      return 64'd4 << logn;
    endfunction

    // registers
    task write_reg(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
      bit [1:0] resp;
      if (verbose) $display("[%0t] cluster %0d write 0x%03x = 0x%08x", $time, cluster, addr, data);
      bus_lock.get();
      bus.write(addr, data, strb, resp);
      bus_lock.put();
      check(resp == 2'b00, $sformatf("cluster %0d write 0x%03x answered OKAY", cluster, addr));
    endtask

    task read_reg(bit [11:0] addr, output bit [31:0] data);
      bit [1:0] resp;
      bus_lock.get();
      bus.read(addr, data, resp);
      bus_lock.put();
      check(resp == 2'b00, $sformatf("cluster %0d read 0x%03x answered OKAY", cluster, addr));
    endtask

    function bit [11:0] ring_reg(int ring, bit [11:0] offset);
      return `DBF_R_RING_BASE + 12'(ring) * `DBF_R_RING_STRIDE + offset;
    endfunction

    // memory image, kept equal in the memory model and the reference model
    function void mem_write_line(longint unsigned addr, line_t value);
      addr = addr & ~64'h3f;
      hbm_poke(addr, value);
      for (int w = 0; w < 16; w++) dbf_tb_mem_write_word(model, addr + 4 * w, value[32*w+:32]);
    endfunction

    function void mem_write_words(longint unsigned addr, int unsigned words[]);
      line_t value;
      for (int w = 0; w < words.size(); w += 16) begin
        value = hbm_peek(addr + 4 * w);
        for (int k = 0; k < 16 && w + k < words.size(); k++) value[32*k+:32] = words[w+k];
        mem_write_line(addr + 4 * w, value);
      end
    endfunction

    function void mem_sync_from_hbm();
      longint unsigned base = CLUSTER_REGION * (cluster + 1);
      foreach (hbm_line[index]) begin
        if ((index << 6) >= base && (index << 6) < base + CLUSTER_REGION)
          mem_write_line(index << 6, hbm_line[index]);
      end
    endfunction

    function void add_error_region(longint unsigned base, longint unsigned len, bit [1:0] resp);
      err_region_t region;
      region.base = base;
      region.len = len;
      region.resp = resp;
      region.write_only = 1'b0;
      hbm_errors.push_back(region);
      dbf_model_mem_error(model, base, len, int'(resp));
    endfunction

    function void add_write_error_region(longint unsigned base, longint unsigned len, bit [1:0] resp);
      err_region_t region;
      region.base = base;
      region.len = len;
      region.resp = resp;
      region.write_only = 1'b1;
      hbm_errors.push_back(region);
      dbf_model_mem_write_error(model, base, len, int'(resp));
    endfunction

    function void clear_error_regions();
      err_region_t kept[$];
      longint unsigned base = CLUSTER_REGION * (cluster + 1);
      foreach (hbm_errors[i]) begin
        if (hbm_errors[i].base < base || hbm_errors[i].base >= base + CLUSTER_REGION)
          kept.push_back(hbm_errors[i]);
      end
      hbm_errors = kept;
      dbf_model_mem_error_clear(model);
    endfunction

    // random limb in [0, q) placed in memory
    function longint unsigned random_limb(int logn, int unsigned q, ref int unsigned words[]);
      longint unsigned addr = alloc(cluster, limb_bytes(logn), 1024);
      words = new[1 << logn];
      foreach (words[i]) words[i] = $urandom() % q;
      mem_write_words(addr, words);
      return addr;
    endfunction

    function longint unsigned modulus_record(modulus_t m);
      longint unsigned addr = alloc(cluster, 64, 64);
      line_t value = '0;
      value[31:0] = m.q;
      value[63:32] = m.root;
      value[95:64] = m.root_inv;
      mem_write_line(addr, value);
      return addr;
    endfunction

    // rings
    function void forget();
      foreach (pending[r]) pending[r].delete();
      foreach (ring_copy[r]) ring_copy[r].delete();
      foreach (ring_tail[r]) ring_tail[r] = 0;
      foreach (fail_seq[r]) fail_seq[r] = -1;
      results.delete();
      cpl_head = 0;
      cpl_phase = 1;
      seq_known = 0;
      moduli.delete();
    endfunction

    task setup(int cpl_size_log2 = 8, int ring_size_log2 = 8, bit enable_fetch = 1);
      bit [31:0] value;
      forget();
      cpl_log2 = cpl_size_log2;
      cpl_base = alloc(cluster, 64'd16 << cpl_log2, 4096);
      for (int i = 0; i < (1 << cpl_log2); i += 4) mem_write_line(cpl_base + 16 * i, '0);
      read_reg(`DBF_R_ID, value);
      check(value == `DBF_ID_VALUE, $sformatf("cluster %0d ID reads 0x%08x", cluster, value));
      read_reg(`DBF_R_UNIT_ENABLED, value);
      // optional units join the build one at a time, so the model takes the set the register reports
      check((value & BUILD_UNITS) == BUILD_UNITS && (value >> `DBF_NUM_UNITS) == 0,
            $sformatf("cluster %0d UNITS reads 0x%03x (at least 0x%03x)", cluster, value, BUILD_UNITS));
      dbf_model_set_units(model, value);
      read_reg(`DBF_R_CLUSTER, value);
      check(value[1:0] == 2'(cluster), $sformatf("cluster %0d CLUSTER reads %0d", cluster, value));
      write_reg(`DBF_R_CTRL, 32'h0000_000c);
      write_reg(`DBF_R_CPL_BASE_LO, cpl_base[31:0]);
      write_reg(`DBF_R_CPL_BASE_HI, cpl_base[63:32]);
      write_reg(`DBF_R_CPL_SIZE, cpl_log2);
      for (int r = 0; r < 4; r++) begin
        ring_log2[r] = ring_size_log2;
        ring_base[r] = alloc(cluster, 64'd32 << ring_log2[r], 4096);
        write_reg(ring_reg(r, `DBF_RR_BASE_LO), ring_base[r][31:0]);
        write_reg(ring_reg(r, `DBF_RR_BASE_HI), ring_base[r][63:32]);
        write_reg(ring_reg(r, `DBF_RR_SIZE), ring_log2[r]);
        write_reg(ring_reg(r, `DBF_RR_CTRL), 1);
      end
      write_reg(`DBF_R_IRQ_ENABLE, 32'h7);
      if (enable_fetch) write_reg(`DBF_R_CTRL, 32'h0000_000d);
    endtask

    function int ring_space(int ring, int head);
      int size = 1 << ring_log2[ring];
      return size - 1 - ((ring_tail[ring] - head) & (size - 1));
    endfunction

    // writes one instruction into the ring without a doorbell
    task post(int ring, instr_t instr);
      bit [31:0] head;
      longint unsigned addr;
      line_t value;
      posted_t entry;
      if (instr[`DBF_F_TAG] == 0) begin
        tag_next = tag_next % 65535 + 1;
        instr[`DBF_F_TAG] = 16'(tag_next);
      end
      read_reg(ring_reg(ring, `DBF_RR_HEAD), head);
      while (ring_space(ring, int'(head[15:0])) == 0) begin
        doorbell(ring);
        collect();
        repeat (50) @(posedge bus.clk);
        read_reg(ring_reg(ring, `DBF_RR_HEAD), head);
      end
      addr = ring_base[ring] + 32 * ring_tail[ring];
      value = hbm_peek(addr);
      value[256*addr[5]+:256] = instr;
      mem_write_line(addr, value);
      ring_copy[ring][ring_tail[ring]] = instr;
      entry.index = ring_tail[ring];
      entry.order = post_order++;
      entry.instr = instr;
      pending[ring].push_back(entry);
      ring_tail[ring] = (ring_tail[ring] + 1) & ((1 << ring_log2[ring]) - 1);
    endtask

    task doorbell(int ring);
      write_reg(ring_reg(ring, `DBF_RR_TAIL), ring_tail[ring]);
    endtask

    task submit(int ring, instr_t instr);
      post(ring, instr);
      doorbell(ring);
    endtask

    // reads every new record from the completion ring
    task collect();
      bit progressed = 0;
      if (!collect_enable) return;
      forever begin
        longint unsigned addr = cpl_base + 16 * cpl_head;
        line_t value = hbm_peek(addr);
        cpl_t record = value[128*addr[5:4]+:128];
        if (record[`DBF_C_PHASE] != cpl_phase) break;
        take_record(record);
        cpl_head = (cpl_head + 1) & ((1 << cpl_log2) - 1);
        if (cpl_head == 0) cpl_phase = !cpl_phase;
        progressed = 1;
      end
      if (progressed) write_reg(`DBF_R_CPL_HEAD, cpl_head);
    endtask

    function void take_record(cpl_t record);
      result_t result;
      int ring = record[`DBF_C_RING];
      int index = record[`DBF_C_INDEX];
      bit [7:0] status = record[`DBF_C_STATUS];
      int found = -1;
      records_total++;
      if (verbose)
        $display("[%0t] cluster %0d record ring %0d index %0d seq %0d opcode 0x%02x status 0x%02x", $time, cluster,
                 ring, index, rec_seq(record), record[`DBF_C_OPCODE], status);
      result.record = record;
      result.ring = ring;
      check(record[`DBF_C_RSVD0] == 0 && record[`DBF_C_RSVD1] == 0 && record[`DBF_C_RSVD2] == 0,
            $sformatf("cluster %0d record reserved bits are zero", cluster));
      if (status == `DBF_ST_FETCH_ERROR) begin
        check(record[`DBF_C_TAG] == 0 && record[`DBF_C_OPCODE] == 0,
              $sformatf("cluster %0d fetch error record has TAG and OPCODE zero", cluster));
        result.instr = '0;
        results.push_back(result);
        return;
      end
      // records leave in completion order, so match by index and check ring order by SEQ later
      foreach (pending[ring][i]) begin
        if (pending[ring][i].index == index) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        check(0, $sformatf("cluster %0d ring %0d record index %0d seq %0d matches a posted instruction",
                           cluster, ring, index, rec_seq(record)));
        return;
      end
      result.instr = pending[ring][found].instr;
      result.order = pending[ring][found].order;
      pending[ring].delete(found);
      check(record[`DBF_C_TAG] == result.instr[`DBF_F_TAG] &&
            record[`DBF_C_OPCODE] == result.instr[`DBF_F_OPCODE],
            $sformatf("cluster %0d ring %0d index %0d record TAG and OPCODE match the instruction",
                      cluster, ring, index));
      results.push_back(result);
    endfunction

    // true when every ring has drained or halted and the window is empty
    task quiet(output bit done);
      bit [31:0] status;
      bit [31:0] head;
      bit [31:0] ring_status;
      collect();
      read_reg(`DBF_R_STATUS, status);
      done = status[0];
      for (int r = 0; r < 4 && done; r++) begin
        read_reg(ring_reg(r, `DBF_RR_HEAD), head);
        read_reg(ring_reg(r, `DBF_RR_STATUS), ring_status);
        if (!ring_status[0] && head[15:0] != ring_tail[r]) done = 0;
        if (!ring_status[0] && pending[r].size() != 0) done = 0;
      end
      if (done) collect();
    endtask

    task wait_quiet(int unsigned limit_cycles = 200000, int unsigned poll = 256, bit use_irq = 0);
      bit done;
      longint unsigned start = $time;
      forever begin
        quiet(done);
        if (done) break;
        if (use_irq) begin
          fork
            wait (bus.irq === 1'b1);
            repeat (poll * 8) @(posedge bus.clk);
          join_any
          disable fork;
          write_reg(`DBF_R_IRQ_STATUS, 32'h3);
        end else begin
          repeat (poll) @(posedge bus.clk);
        end
        if (($time - start) / 2500 > limit_cycles) begin
          check(0, $sformatf("cluster %0d drains within %0d cycles", cluster, limit_cycles));
          report();
          dump_pending();
          $fatal(1, "cluster %0d hung", cluster);
        end
      end
    endtask

    task report();
      bit [31:0] value;
      read_reg(`DBF_R_STATUS, value);
      $display("cluster %0d STATUS 0x%08x", cluster, value);
      read_reg(`DBF_R_CPL_TAIL, value);
      $display("cluster %0d CPL_TAIL %0d, host head %0d, phase %0d, first line 0x%0128x", cluster, value, cpl_head,
               cpl_phase, hbm_peek(cpl_base));
      for (int r = 0; r < 4; r++) begin
        bit [31:0] head;
        read_reg(ring_reg(r, `DBF_RR_HEAD), head);
        read_reg(ring_reg(r, `DBF_RR_STATUS), value);
        $display("cluster %0d ring %0d HEAD %0d TAIL %0d STATUS 0x%08x", cluster, r, head, ring_tail[r], value);
      end
    endtask

    function void dump_pending();
      foreach (pending[r]) begin
        foreach (pending[r][i])
          $display("cluster %0d ring %0d index %0d %s waits for a record", cluster, r,
                   pending[r][i].index, op_name(pending[r][i].instr[`DBF_F_OPCODE]));
      end
    endfunction

    // a halted ring: every fetched instruction has a record, the rest never entered
    task account_halted(int ring);
      bit [31:0] head;
      int fetched;
      read_reg(ring_reg(ring, `DBF_RR_HEAD), head);
      fetched = pending[ring].size() - ((ring_tail[ring] - int'(head[15:0])) & ((1 << ring_log2[ring]) - 1));
      check(fetched == 0, $sformatf("cluster %0d ring %0d has a record for every fetched instruction (%0d missing)",
                                   cluster, ring, fetched));
      pending[ring].delete();
    endtask

    task resume(int ring, int index);
      posted_t entry;
      account_halted(ring);
      write_reg(ring_reg(ring, `DBF_RR_RESUME), index);
      fail_seq[ring] = -1;
      for (int i = index; i != ring_tail[ring]; i = (i + 1) & ((1 << ring_log2[ring]) - 1)) begin
        entry.index = i;
        entry.order = post_order++;
        entry.instr = ring_copy[ring][i];
        pending[ring].push_back(entry);
      end
    endtask

    // replay in window order against the reference model
    function void replay(bit exec_model = 1);
      result_t ordered[$];
      int held = -1;
      int unsigned expected_seq;
      ordered = results.find() with (item.record[`DBF_C_STATUS] != `DBF_ST_FETCH_ERROR);
      ordered.sort() with (rec_seq(item.record));
      if (ordered.size() != 0) begin
        if (!seq_known) begin
          seq_base = rec_seq(ordered[0].record);
          seq_known = 1;
        end
        expected_seq = seq_base;
        foreach (ordered[i]) begin
          check(rec_seq(ordered[i].record) == expected_seq,
                $sformatf("cluster %0d SEQ %0d follows %0d with no gap or repeat", cluster,
                          rec_seq(ordered[i].record), expected_seq - 1));
          expected_seq = rec_seq(ordered[i].record) + 1;
        end
        seq_base = expected_seq;
      end
      for (int r = 0; r < 4; r++) begin
        int last_order = -1;
        foreach (ordered[i]) begin
          if (ordered[i].ring != r) continue;
          check(ordered[i].order > last_order,
                $sformatf("cluster %0d ring %0d index %0d entered the window in ring order", cluster, r,
                          ordered[i].record[`DBF_C_INDEX]));
          last_order = ordered[i].order;
        end
      end
      foreach (ordered[i]) begin
        int ring = ordered[i].ring;
        bit [7:0] status = rec_status(ordered[i].record);
        bit [7:0] model_status[2];
        int statuses;
        int count;
        string what = $sformatf("cluster %0d seq %0d ring %0d index %0d %s", cluster,
                                rec_seq(ordered[i].record), ring, ordered[i].record[`DBF_C_INDEX],
                                op_name(ordered[i].instr[`DBF_F_OPCODE]));
        if (status == `DBF_ST_CANCELLED) begin
          check(fail_seq[ring] >= 0 && fail_seq[ring] < int'(rec_seq(ordered[i].record)),
                {what, " is CANCELLED only after an older failure of its ring"});
          continue;
        end
        if (!exec_model) begin
          if (is_failure(status)) fail_seq[ring] = rec_seq(ordered[i].record);
          continue;
        end
        count = dbf_tb_exec(model, ordered[i].instr, ring, statuses);
        model_status[0] = statuses[7:0];
        model_status[1] = statuses[15:8];
        if (count == 0) begin
          check(held < 0, {what, " is the only held producer"});
          held = i;
          continue;
        end
        if (count == 2) begin
          if (held < 0) begin
            check(0, {what, " has a held producer"});
          end else begin
            check(rec_status(ordered[held].record) == model_status[0],
                  $sformatf("%s producer status 0x%02x, model 0x%02x", what,
                            rec_status(ordered[held].record), model_status[0]));
            if (is_failure(rec_status(ordered[held].record))) fail_seq[ring] = rec_seq(ordered[held].record);
          end
          held = -1;
          check(status == model_status[1],
                $sformatf("%s status 0x%02x, model 0x%02x", what, status, model_status[1]));
        end else begin
          check(status == model_status[0],
                $sformatf("%s status 0x%02x, model 0x%02x", what, status, model_status[0]));
        end
        if (is_failure(status)) fail_seq[ring] = rec_seq(ordered[i].record);
      end
      check(held < 0, $sformatf("cluster %0d no producer left without its consumer", cluster));
      results.delete();
    endfunction

    // scratchpad rows against the model, through the backdoor
    task compare_rows(int first_row, int row_count, string what);
      int mismatches = 0;
      int compared = 0;
      check(peek_present[cluster] != 0, $sformatf("cluster %0d scratchpad backdoor present", cluster));
      peek_row_first[cluster] = first_row;
      peek_row_count[cluster] = row_count;
      peek_words[cluster].delete();
      ->peek_request[cluster];
      #0;
      @(posedge bus.clk);
      for (int row = first_row; row < first_row + row_count; row++) begin
        for (int lane = 0; lane < lanes; lane++) begin
          if (dbf_model_spm_word_defined(model, row, lane) == 0) continue;
          compared++;
          if (!peek_words[cluster].exists(row * lanes + lane) ||
              peek_words[cluster][row*lanes+lane] != dbf_model_spm_read(model, row, lane)) begin
            if (mismatches < 8)
              $display("cluster %0d %s row %0d lane %0d: seen 0x%08x, model 0x%08x", cluster, what,
                       row, lane, peek_words[cluster][row*lanes+lane], dbf_model_spm_read(model, row, lane));
            mismatches++;
          end
        end
      end
      check(compared != 0, $sformatf("cluster %0d %s has defined words to compare", cluster, what));
      check(mismatches == 0, $sformatf("cluster %0d %s matches the model (%0d of %0d words differ)",
                                       cluster, what, mismatches, compared));
    endtask

    task compare_buffer(int buffer, int logn, string what);
      compare_rows(buffer * rows_per_buffer(), rows_of(logn), what);
    endtask

    // memory image against the model over this cluster's region
    function void compare_memory(string what);
      longint unsigned base = CLUSTER_REGION * (cluster + 1);
      int mismatches = 0;
      int compared = 0;
      foreach (hbm_line[index]) begin
        longint unsigned addr = index << 6;
        line_t expected;
        if (addr < base || addr >= base + CLUSTER_REGION) continue;
        if (addr >= cpl_base && addr < cpl_base + (64'd16 << cpl_log2)) continue;
        if (dbf_model_mem_defined(model, addr, 64) == 0) continue;
        for (int w = 0; w < 16; w++) expected[32*w+:32] = dbf_tb_mem_word(model, addr + 4 * w);
        compared++;
        if (expected != hbm_line[index]) begin
          if (mismatches < 4)
            $display("cluster %0d %s line 0x%0x differs: seen 0x%0128x, model 0x%0128x", cluster, what, addr,
                     hbm_line[index], expected);
          mismatches++;
        end
      end
      check(mismatches == 0, $sformatf("cluster %0d %s memory matches the model (%0d of %0d lines differ)",
                                       cluster, what, mismatches, compared));
    endfunction

    // common sequences
    task load_modulus(int ring, int index, modulus_t m);
      longint unsigned addr = modulus_record(m);
      moduli[index] = m;
      tb_mod_q[cluster][index] = m.q;
      submit(ring, make_instr(`DBF_OP_MODLOAD, .modulus(index), .addr(addr)));
    endtask

    function bit has_fetch_error(int ring, int index);
      foreach (results[i]) begin
        if (results[i].ring == ring && rec_status(results[i].record) == `DBF_ST_FETCH_ERROR &&
            int'(results[i].record[`DBF_C_INDEX]) == index)
          return 1;
      end
      return 0;
    endfunction

    function int unsigned last_status(int ring);
      for (int i = results.size() - 1; i >= 0; i--)
        if (results[i].ring == ring) return rec_status(results[i].record);
      return 32'hffff_ffff;
    endfunction

  endclass

endpackage
