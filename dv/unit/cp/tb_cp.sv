`include "dbf_defs.vh"

module tb_cp;

  parameter int LANES = 16;
  parameter int BANK_DEPTH = 256;
  parameter int WINDOW_DEPTH = 64;
  parameter int NUM_MODULI = 64;
  parameter int ARRAY_ROWS = 4;
  parameter int ROWREG_DEPTH = 512;
  parameter logic [8:0] UNITS_PRESENT = 9'h1df;

  `include "tb_cp_ref.svh"

  localparam int RINGS = 4;
  localparam int UNITS = 9;
  localparam longint unsigned CPL_BASE = 64'h0000_0040_0000_0000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic   rst;
  logic   retained_rst;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int checks = 0;
  int errors = 0;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("[%0d] FAIL %s", cycle, what);
    end
  endtask

  // design under test
  logic cfg_fetch_enable;
  logic [RINGS*64-1:0] cfg_ring_base;
  logic [RINGS*5-1:0] cfg_ring_size;
  logic [RINGS*16-1:0] cfg_ring_tail;
  logic [RINGS-1:0] cfg_ring_enable;
  logic [RINGS-1:0] cfg_ring_size_write;
  logic [RINGS-1:0] ring_resume_valid;
  logic [RINGS*16-1:0] ring_resume_index;
  logic [63:0] cfg_cpl_base;
  logic [4:0] cfg_cpl_size;
  logic [15:0] cfg_cpl_head;
  logic cfg_cpl_size_write;
  logic [RINGS*16-1:0] ring_head;
  logic [RINGS-1:0] ring_halted;
  logic [RINGS*8-1:0] ring_fail_status;
  logic [RINGS*16-1:0] ring_fail_index;
  logic [RINGS-1:0] ring_in_window;
  logic [15:0] cpl_tail;
  logic evt_cpl_written;
  logic evt_ring_halt;
  logic evt_cpl_error;
  logic [1:0] evt_cpl_error_resp;
  logic [63:0] evt_cpl_error_addr;
  logic cp_idle;
  logic [6:0] window_count;
  logic [UNITS-1:0] unit_lookahead;
  logic [UNITS-1:0] unit_busy;
  logic [UNITS-1:0] unit_clock_ready;
  logic m_fetch_req_valid;
  logic m_fetch_req_ready;
  logic [63:0] m_fetch_req_addr;
  logic [3:0] m_fetch_req_beats;
  logic s_fetch_rsp_valid;
  logic s_fetch_rsp_ready;
  logic [511:0] s_fetch_rsp_data;
  logic s_fetch_rsp_last;
  logic [1:0] s_fetch_rsp_resp;
  logic m_cpl_req_valid;
  logic m_cpl_req_ready;
  logic [63:0] m_cpl_req_addr;
  logic [127:0] m_cpl_req_data;
  logic s_cpl_rsp_valid;
  logic [1:0] s_cpl_rsp_resp;
  logic [UNITS-1:0] m_issue_valid;
  logic [UNITS-1:0] m_issue_ready;
  logic [UNITS*256-1:0] m_issue_instr;
  logic [UNITS*6-1:0] m_issue_slot;
  logic [UNITS-1:0] m_issue_chain_in;
  logic [UNITS-1:0] m_issue_chain_out;
  logic m_preview_valid;
  logic [5:0] m_preview_slot;
  logic [255:0] m_preview_instr;
  bit previewed[64];
  logic [UNITS-1:0] s_done_valid;
  logic [UNITS-1:0] s_done_ready;
  logic [UNITS*6-1:0] s_done_slot;
  logic [UNITS*8-1:0] s_done_status;
  logic chain_route_valid;
  logic [3:0] chain_route_producer;
  logic [3:0] chain_route_consumer;
  logic [UNITS-1:0] chain_out_room;
  logic [UNITS-1:0] chain_in_room;
  logic [NUM_MODULI-1:0] mod_loaded;
  logic [5*NUM_MODULI-1:0] mod_valuation;

  dbf_cp #(
      .WINDOW_DEPTH(WINDOW_DEPTH),
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH),
      .NUM_MODULI(NUM_MODULI),
      .ARRAY_ROWS(ARRAY_ROWS),
      .ROWREG_DEPTH(ROWREG_DEPTH),
      .UNITS_PRESENT(UNITS_PRESENT)
  ) dut (
      .clk(clk),
      .rst(rst),
      .retained_rst(retained_rst),
      .cfg_fetch_enable(cfg_fetch_enable),
      .cfg_ring_base(cfg_ring_base),
      .cfg_ring_size(cfg_ring_size),
      .cfg_ring_tail(cfg_ring_tail),
      .cfg_ring_enable(cfg_ring_enable),
      .cfg_ring_size_write(cfg_ring_size_write),
      .ring_resume_valid(ring_resume_valid),
      .ring_resume_index(ring_resume_index),
      .cfg_cpl_base(cfg_cpl_base),
      .cfg_cpl_size(cfg_cpl_size),
      .cfg_cpl_head(cfg_cpl_head),
      .cfg_cpl_size_write(cfg_cpl_size_write),
      .ring_head(ring_head),
      .ring_halted(ring_halted),
      .ring_fail_status(ring_fail_status),
      .ring_fail_index(ring_fail_index),
      .ring_in_window(ring_in_window),
      .cpl_tail(cpl_tail),
      .evt_cpl_written(evt_cpl_written),
      .evt_ring_halt(evt_ring_halt),
      .evt_cpl_error(evt_cpl_error),
      .evt_cpl_error_resp(evt_cpl_error_resp),
      .evt_cpl_error_addr(evt_cpl_error_addr),
      .cp_idle(cp_idle),
      .window_count(window_count),
      .unit_lookahead(unit_lookahead),
      .unit_busy(unit_busy),
      .unit_clock_ready(unit_clock_ready),
      .m_fetch_req_valid(m_fetch_req_valid),
      .m_fetch_req_ready(m_fetch_req_ready),
      .m_fetch_req_addr(m_fetch_req_addr),
      .m_fetch_req_beats(m_fetch_req_beats),
      .s_fetch_rsp_valid(s_fetch_rsp_valid),
      .s_fetch_rsp_ready(s_fetch_rsp_ready),
      .s_fetch_rsp_data(s_fetch_rsp_data),
      .s_fetch_rsp_last(s_fetch_rsp_last),
      .s_fetch_rsp_resp(s_fetch_rsp_resp),
      .m_cpl_req_valid(m_cpl_req_valid),
      .m_cpl_req_ready(m_cpl_req_ready),
      .m_cpl_req_addr(m_cpl_req_addr),
      .m_cpl_req_data(m_cpl_req_data),
      .s_cpl_rsp_valid(s_cpl_rsp_valid),
      .s_cpl_rsp_resp(s_cpl_rsp_resp),
      .m_issue_valid(m_issue_valid),
      .m_issue_ready(m_issue_ready),
      .m_issue_instr(m_issue_instr),
      .m_issue_slot(m_issue_slot),
      .m_issue_chain_in(m_issue_chain_in),
      .m_issue_chain_out(m_issue_chain_out),
      .s_done_valid(s_done_valid),
      .s_done_ready(s_done_ready),
      .s_done_slot(s_done_slot),
      .s_done_status(s_done_status),
      .m_preview_valid(m_preview_valid),
      .m_preview_slot(m_preview_slot),
      .m_preview_instr(m_preview_instr),
      .chain_route_valid(chain_route_valid),
      .chain_route_producer(chain_route_producer),
      .chain_route_consumer(chain_route_consumer),
      .chain_out_room(chain_out_room),
      .chain_in_room(chain_in_room),
      .mod_loaded(mod_loaded),
      .mod_valuation(mod_valuation)
  );

  // knobs
  int seed = 1;
  int fetch_error_permille = 0;
  int cpl_error_permille = 0;
  int ready_percent = 70;
  int latency_max = 30;
  bit host_consume = 1;

  // instructions written by the host, by tag
  instr_t written[int];
  int tag_ring[int];
  int tag_index[int];
  int tag_status[int];
  int tag_latency[int];
  int next_tag = 1;

  // host rings
  longint unsigned ring_base[RINGS];
  int ring_log[RINGS];
  int ring_written[RINGS];
  instr_t queued_instrs[RINGS][$];
  int queued_tags[RINGS][$];
  int oldest_open[RINGS];
  int finals[int];
  int resume_list[RINGS][$];

  int written_order[RINGS][$];
  bit initial_loaded[NUM_MODULI];
  int initial_valuation[NUM_MODULI];

  // memory image of the rings
  instr_t ring_mem[longint unsigned];

  // executions seen on the issue and done ports
  typedef struct {
    int unit;
    int slot;
    int tag;
    longint issued;
    longint done;
    int status;
    bit chain_in;
    bit chain_out;
    longint offered;
  } run_t;
  run_t runs[$];

  // completion records in write order
  typedef struct {
    logic [127:0] data;
    longint at;
  } rec_t;
  rec_t records[$];
  int consumed = 0;
  int routes = 0;

  // modulus table model
  bit loaded_model[NUM_MODULI];
  int valuation_model[NUM_MODULI];

  always @(*) begin
    for (int n = 0; n < NUM_MODULI; n++) begin
      mod_loaded[n] = loaded_model[n];
      mod_valuation[5*n+:5] = 5'(valuation_model[n]);
    end
  end

  function automatic int modulus_valuation(int tag);
    // the model's modulus for a MODLOAD has 2-adic valuation 10 to 20
    return 10 + (tag * 7) % 11;
  endfunction

  // fetch memory
  typedef struct {
    longint unsigned addr;
    int beats;
    longint ready_at;
    int error_beat;
  } fetch_t;
  // every memory-unit load is previewed after its window entry and before its issue
  always @(posedge clk) begin
    if (rst) begin
      previewed = '{default: 1'b0};
    end else if (m_preview_valid) begin
      check(f_op(m_preview_instr) == `DBF_OP_LOAD || f_op(m_preview_instr) == `DBF_OP_LOAD2D
            || f_op(m_preview_instr) == `DBF_OP_MODLOAD, "preview of an instruction that is not a load");
      previewed[m_preview_slot] = 1'b1;
    end
  end

  fetch_t fetch_q[$];
  bit fetch_failed[longint unsigned];
  int fetch_beat = 0;

  always @(posedge clk) begin
    if (rst) begin
      m_fetch_req_ready <= 1'b0;
      s_fetch_rsp_valid <= 1'b0;
      fetch_q.delete();
      fetch_beat = 0;
    end else begin
      if (m_fetch_req_valid && m_fetch_req_ready) begin
        automatic fetch_t f;
        automatic int ring = -1;
        automatic longint unsigned first;
        for (int r = 0; r < RINGS; r++) begin
          if (m_fetch_req_addr >= ring_base[r]
              && m_fetch_req_addr < ring_base[r] + 32 * (longint'(1) << ring_log[r]))
            ring = r;
        end
        check(ring >= 0, $sformatf("fetch address %h outside every ring", m_fetch_req_addr));
        check(m_fetch_req_beats >= 1 && m_fetch_req_beats <= 8, "fetch burst length");
        check(m_fetch_req_addr[5:0] == 0, "fetch address beat aligned");
        if (ring >= 0) begin
          first = (m_fetch_req_addr - ring_base[ring]) / 32;
          check(first / 16 == (first + 2 * m_fetch_req_beats - 1) / 16,
                "fetch burst crosses a 16-instruction boundary");
        end
        f.addr = m_fetch_req_addr;
        f.beats = m_fetch_req_beats;
        f.ready_at = cycle + 2 + $urandom_range(latency_max);
        f.error_beat = -1;
        if (fetch_error_permille > 0 && !fetch_failed.exists(
                f.addr
            ) && $urandom_range(
                999
            ) < fetch_error_permille) begin
          f.error_beat = $urandom_range(f.beats - 1);
          fetch_failed[f.addr] = 1;
        end
        fetch_q.push_back(f);
      end
      m_fetch_req_ready <= ($urandom_range(99) < ready_percent);
      if (s_fetch_rsp_valid && s_fetch_rsp_ready) begin
        s_fetch_rsp_valid <= 1'b0;
        if (s_fetch_rsp_last) begin
          void'(fetch_q.pop_front());
          fetch_beat = 0;
        end else begin
          fetch_beat++;
        end
      end
      if ((!s_fetch_rsp_valid || s_fetch_rsp_ready) && fetch_q.size() > 0
          && fetch_q[0].ready_at <= cycle && $urandom_range(
              99
          ) < 80) begin
        automatic fetch_t f = fetch_q[0];
        automatic int beat = fetch_beat;
        if (s_fetch_rsp_valid && s_fetch_rsp_ready && s_fetch_rsp_last) begin
          beat = -1;
        end
        if (beat >= 0) begin
          automatic longint unsigned a = f.addr + 64 * beat;
          s_fetch_rsp_valid <= 1'b1;
          s_fetch_rsp_data <= {
            ring_mem.exists(a + 32) ? ring_mem[a+32] : 256'd0,
            ring_mem.exists(a) ? ring_mem[a] : 256'd0
          };
          s_fetch_rsp_last <= (beat == f.beats - 1);
          s_fetch_rsp_resp <= (beat == f.error_beat) ? 2'b10 : 2'b00;
        end
      end
    end
  end

  // cp_idle history and instruction deliveries
  bit idle_history[$];
  bit reset_history[$];
  longint delivered_at[int][$];

  always @(posedge clk) begin
    idle_history.push_back(cp_idle);
    reset_history.push_back(rst);
    if (!rst && s_fetch_rsp_valid && s_fetch_rsp_ready && s_fetch_rsp_resp == 2'b00) begin
      for (int h = 0; h < 2; h++) begin
        automatic instr_t bits = s_fetch_rsp_data[h*256+:256];
        automatic int tag = int'(bits[31:16]);
        if (written.exists(tag) && written[tag] == bits) delivered_at[tag].push_back(cycle);
      end
    end
  end

  // An instruction is inside the block from the beat that delivers it until its first
  // record, so cp_idle must stay low over that span. Spans that contain a reset are skipped.
  task automatic check_idle_spans();
    bit seen[int];
    foreach (records[k]) begin
      int tag = int'(records[k].data[15:0]);
      longint finish = records[k].at;
      longint start = -1;
      bit idle = 0;
      bit reset = 0;
      longint idle_cycle = -1;
      if (records[k].data[31:24] == 8'h14 || seen.exists(tag) || !delivered_at.exists(tag))
        continue;
      seen[tag] = 1;
      foreach (delivered_at[tag][n]) if (delivered_at[tag][n] < finish) start = delivered_at[tag][n];
      if (start < 0) continue;
      for (longint c = start; c <= finish; c++) if (reset_history[c]) reset = 1;
      if (reset) continue;
      for (longint c = start + 1; c <= finish && !idle; c++) begin
        if (idle_history[c]) begin
          idle = 1;
          idle_cycle = c;
        end
      end
      check(!idle, $sformatf("cp_idle in cycle %0d while tag %0d was in flight (%0d to %0d)",
                             idle_cycle, tag, start, finish));
    end
  endtask

  // completion memory
  longint cpl_resp_at[$];
  bit cpl_resp_err[$];
  longint unsigned cpl_resp_addr[$];
  int cpl_written = 0;
  int cpl_errors_seen = 0;
  int cpl_errors_made = 0;
  int max_outstanding = 0;

  always @(posedge clk) begin
    if (rst) begin
      m_cpl_req_ready <= 1'b0;
      s_cpl_rsp_valid <= 1'b0;
      cpl_resp_at.delete();
      cpl_resp_addr.delete();
      cpl_resp_err.delete();
    end else begin
      s_cpl_rsp_valid <= 1'b0;
      if (m_cpl_req_valid && m_cpl_req_ready) begin
        automatic rec_t rec;
        automatic int   size = 1 << cfg_cpl_size;
        automatic int   position = cpl_written % size;
        check(m_cpl_req_addr == cfg_cpl_base + 16 * position, $sformatf(
              "record %0d written at %h", cpl_written, m_cpl_req_addr));
        check(m_cpl_req_data[63] == ((cpl_written / size) % 2 == 0), $sformatf(
              "record %0d phase", cpl_written));
        check(cpl_written + 1 - consumed <= size - 1, $sformatf(
              "record %0d written into a full completion ring", cpl_written));
        if (cpl_written + 1 - consumed > max_outstanding)
          max_outstanding = cpl_written + 1 - consumed;
        if ($test$plusargs("records"))
          $display(
              "[%0d] record seq %0d ring %0d index %0d tag %0d op %h status %h",
              cycle,
              m_cpl_req_data[95:64],
              m_cpl_req_data[17:16],
              m_cpl_req_data[47:32],
              m_cpl_req_data[15:0],
              m_cpl_req_data[55:48],
              m_cpl_req_data[31:24]
          );
        rec.data = m_cpl_req_data;
        rec.at   = cycle;
        records.push_back(rec);
        cpl_written++;
        cpl_resp_at.push_back(cycle + 1 + $urandom_range(latency_max));
        cpl_resp_addr.push_back(m_cpl_req_addr);
        cpl_resp_err.push_back(cpl_error_permille > 0 && $urandom_range(999) < cpl_error_permille);
      end
      m_cpl_req_ready <= ($urandom_range(99) < ready_percent);
      if (cpl_resp_at.size() > 0 && cpl_resp_at[0] <= cycle) begin
        void'(cpl_resp_at.pop_front());
        void'(cpl_resp_addr.pop_front());
        s_cpl_rsp_valid <= 1'b1;
        s_cpl_rsp_resp  <= cpl_resp_err.pop_front() ? 2'b10 : 2'b00;
      end
    end
  end

  // a failed record write is reported with its address
  longint unsigned cpl_err_addr_q[$];
  always @(posedge clk) begin
    if (!rst && s_cpl_rsp_valid) begin
      if (s_cpl_rsp_resp[1]) cpl_errors_made++;
    end
    if (!rst && evt_cpl_error) begin
      cpl_errors_seen++;
      check(evt_cpl_error_resp == 2'b10, "record write error response");
    end
  end

  // execution units
  typedef struct {
    int slot;
    int tag;
    int status;
    longint done_at;
    int run;
  } job_t;
  job_t jobs[UNITS][$];
  int run_of_slot[int];
  longint offered_at[UNITS];

  for (genvar u = 0; u < UNITS; u++) begin : g_units
    always @(posedge clk) begin
      if (rst) begin
        m_issue_ready[u] <= 1'b0;
        s_done_valid[u]  <= 1'b0;
        foreach (jobs[u][n]) run_of_slot.delete(jobs[u][n].slot);
        jobs[u].delete();
        offered_at[u] = -1;
      end else begin
        if (m_issue_valid[u] && offered_at[u] < 0) offered_at[u] = cycle;
        check(!m_issue_valid[u] || UNITS_PRESENT[u], "issue to an absent unit");
        if (m_issue_valid[u] && m_issue_ready[u]) begin
          automatic run_t run;
          automatic job_t job;
          automatic instr_t bits = m_issue_instr[u*256+:256];
          automatic int tag = int'(bits[31:16]);
          check(unit_clock_ready[u], "issue while the unit clock is closed");
          check(unit_of(f_op(bits)) == u, $sformatf("opcode %h issued to unit %0d", f_op(bits), u));
          check(written.exists(tag) && written[tag] == bits, $sformatf(
                "issued instruction tag %0d differs from the ring", tag));
          check(!run_of_slot.exists(int'(m_issue_slot[u*6+:6])), "slot issued twice");
          if (u == `DBF_UNIT_MEM && (f_op(bits) == `DBF_OP_LOAD || f_op(bits) == `DBF_OP_LOAD2D
              || f_op(bits) == `DBF_OP_MODLOAD)) begin
            check(previewed[m_issue_slot[u*6+:6]], "memory-unit load issued without a preview");
            previewed[m_issue_slot[u*6+:6]] = 1'b0;
          end
          run.unit = u;
          run.slot = int'(m_issue_slot[u*6+:6]);
          run.tag = tag;
          run.issued = cycle;
          run.done = -1;
          run.chain_in = m_issue_chain_in[u];
          run.chain_out = m_issue_chain_out[u];
          run.offered = offered_at[u];
          runs.push_back(run);
          job.slot = run.slot;
          job.tag = tag;
          job.status = tag_status.exists(tag) ? tag_status[tag] : 0;
          job.done_at = cycle + 1 +
              (tag_latency.exists(tag) ? tag_latency[tag] : $urandom_range(latency_max));
          job.run = runs.size() - 1;
          run_of_slot[run.slot] = job.run;
          if (jobs[u].size() > 0 && jobs[u][$].done_at > job.done_at)
            job.done_at = jobs[u][$].done_at;
          jobs[u].push_back(job);
          offered_at[u] = -1;
        end
        m_issue_ready[u] <= ($urandom_range(99) < ready_percent);
        if (s_done_valid[u] && s_done_ready[u]) begin
          automatic job_t job = jobs[u].pop_front();
          runs[job.run].done   = cycle;
          runs[job.run].status = job.status;
          run_of_slot.delete(job.slot);
          s_done_valid[u] <= 1'b0;
        end else if (!s_done_valid[u] && jobs[u].size() > 0 && jobs[u][0].done_at <= cycle) begin
          automatic instr_t bits = written[jobs[u][0].tag];
          s_done_valid[u] <= 1'b1;
          s_done_slot[u*6+:6] <= 6'(jobs[u][0].slot);
          s_done_status[u*8+:8] <= 8'(jobs[u][0].status);
          // the table entry is written before the memory unit reports the MODLOAD
          if (f_op(bits) == 'h08 && jobs[u][0].status == 0) begin
            loaded_model[f_mod(bits)] = 1;
            valuation_model[f_mod(bits)] = modulus_valuation(jobs[u][0].tag);
          end
        end
      end
    end
  end

  // the stream switch's route queues, full now and then
  always @(posedge clk) begin
    for (int u = 0; u < UNITS; u++) begin
      chain_out_room[u] <= $urandom_range(3) != 0;
      chain_in_room[u]  <= $urandom_range(3) != 0;
    end
  end

  always @(posedge clk) begin
    if (!rst && chain_route_valid) begin
      routes++;
      check(UNITS_PRESENT[chain_route_producer] && UNITS_PRESENT[chain_route_consumer],
            "chain route names an absent unit");
    end
  end

  // unit clock gates open a few cycles after look-ahead and close when idle
  int gate_idle[UNITS];
  always @(posedge clk) begin
    for (int u = 0; u < UNITS; u++) begin
      if (rst) begin
        unit_clock_ready[u] <= 1'b0;
        gate_idle[u] = 0;
      end else if (unit_lookahead[u] || unit_busy[u] || m_issue_valid[u] || jobs[u].size() > 0) begin
        gate_idle[u] = 0;
        if (!unit_clock_ready[u] && $urandom_range(3) == 0) unit_clock_ready[u] <= 1'b1;
      end else begin
        gate_idle[u]++;
        if (gate_idle[u] > 4) unit_clock_ready[u] <= 1'b0;
      end
    end
  end

  // host
  task automatic write_ring(int r, instr_t bits, int status_at_unit = 0);
    bits[31:16] = 16'(next_tag);
    written[next_tag] = bits;
    tag_ring[next_tag] = r;
    if (status_at_unit != 0) tag_status[next_tag] = status_at_unit;
    queued_instrs[r].push_back(bits);
    queued_tags[r].push_back(next_tag);
    next_tag++;
  endtask

  // the host keeps fewer than a ring's worth of instructions without a final record
  always @(posedge clk) begin
    if (!rst) begin
      for (int r = 0; r < RINGS; r++) begin
        while (oldest_open[r] < ring_written[r] && finals.exists(
            written_tag_at(r, oldest_open[r])
        ))
        oldest_open[r]++;
        if (queued_instrs[r].size() > 0 && ring_written[r] - oldest_open[r] < (1 << ring_log[r]) - 1
            && (ring_written[r] + 1) % (1 << ring_log[r]) != int'(ring_head[r*16+:16])
            && $urandom_range(
                99
            ) < 60) begin
          automatic instr_t bits = queued_instrs[r].pop_front();
          automatic int tag = queued_tags[r].pop_front();
          automatic int index = ring_written[r] % (1 << ring_log[r]);
          ring_mem[ring_base[r]+32*index] = bits;
          tag_index[tag] = index;
          written_order[r].push_back(tag);
          ring_written[r]++;
          cfg_ring_tail[r*16+:16] <= 16'(ring_written[r] % (1 << ring_log[r]));
        end
      end
    end
  end


  function automatic int written_tag_at(int r, int n);
    return written_order[r][n];
  endfunction

  // completion ring reader
  always @(posedge clk) begin
    if (retained_rst) begin
      cfg_cpl_head <= 16'd0;
    end else if (!rst && host_consume && consumed < records.size() && $urandom_range(99) < 50) begin
      automatic logic [127:0] d = records[consumed].data;
      automatic int tag = int'(d[15:0]);
      if (d[31:24] != 8'h01 && d[31:24] != 8'h14) finals[tag] = 1;
      consumed++;
      cfg_cpl_head <= 16'(consumed % (1 << cfg_cpl_size));
    end
  end

  // a halted ring resumes at its oldest instruction without a final record
  int resumes = 0;
  always @(posedge clk) begin
    ring_resume_valid <= '0;
    if (!rst) begin
      for (int r = 0; r < RINGS; r++) begin
        if (ring_halted[r] && !ring_in_window[r] && !ring_resume_valid[r]
            && consumed == records.size() && !m_cpl_req_valid && $urandom_range(
                9
            ) == 0) begin
          automatic int index;
          while (oldest_open[r] < ring_written[r] && finals.exists(
              written_tag_at(r, oldest_open[r])
          ))
          oldest_open[r]++;
          index = oldest_open[r] % (1 << ring_log[r]);
          ring_resume_valid[r] <= 1'b1;
          ring_resume_index[r*16+:16] <= 16'(index);
          resume_list[r].push_back(index);
          resumes++;
        end
      end
    end
  end

  // the record of an execution is the first of its tag after its done
  function automatic int record_of_run(int n);
    for (int k = 0; k < records.size(); k++) begin
      if (int'(records[k].data[15:0]) == runs[n].tag && records[k].at > runs[n].done
          && records[k].data[31:24] != 8'h01)
        return k;
    end
    return -1;
  endfunction

  // scoreboard, run once the cluster is idle
  int seq_of_run[$];
  int pairs_seen = 0;

  task automatic score();
    int by_seq[int];
    int max_seq = -1;
    int record_run[int];
    int last_index[RINGS];
    int resume_pos[RINGS];
    bit ring_failed[RINGS];
    bit poison[int];
    bit loaded[] = new[NUM_MODULI];
    int valuation[] = new[NUM_MODULI];
    int producer_tag[RINGS];
    int producer_seq[RINGS];
    int status_count[int];
    int fetch_errors_at[int][$];
    int fetch_error_records = 0;
    int walk[$];
    ranges_t run_ranges[$];
    int fences[$];

    // every instruction record has its own SEQ and every SEQ up to the last has one, and a
    // fetch error record carries the SEQ of the next instruction to enter
    foreach (records[k]) begin
      int s = int'(records[k].data[95:64]);
      if (records[k].data[31:24] == 8'h14) begin
        fetch_errors_at[s].push_back(k);
        fetch_error_records++;
        continue;
      end
      check(!by_seq.exists(s), $sformatf("SEQ %0d repeated", s));
      by_seq[s] = k;
      if (s > max_seq) max_seq = s;
    end
    check(max_seq + 1 + fetch_error_records == records.size(), $sformatf(
          "%0d records for SEQ 0 to %0d", records.size(), max_seq));
    for (int s = 0; s <= max_seq + 1; s++) begin
      if (fetch_errors_at.exists(s)) begin
        foreach (fetch_errors_at[s][n]) walk.push_back(fetch_errors_at[s][n]);
      end
      if (by_seq.exists(s)) walk.push_back(by_seq[s]);
    end

    // executions to their records
    seq_of_run.delete();
    foreach (runs[n]) begin
      int k;
      check(runs[n].done >= 0, $sformatf("tag %0d issued but never done", runs[n].tag));
      k = record_of_run(n);
      check(k >= 0, $sformatf("tag %0d ran but has no record", runs[n].tag));
      seq_of_run.push_back(k >= 0 ? int'(records[k].data[95:64]) : -1);
      if (k >= 0) record_run[k] = n;
    end

    // units take their instructions in window order
    foreach (runs[a]) begin
      foreach (runs[b]) begin
        if (runs[a].unit == runs[b].unit && runs[a].issued < runs[b].issued)
          check(seq_of_run[a] < seq_of_run[b], $sformatf(
                "unit %0d took SEQ %0d after SEQ %0d", runs[a].unit, seq_of_run[b], seq_of_run[a]));
      end
    end

    // no instruction issues while an older conflicting one or an older fence is unfinished
    foreach (runs[n]) begin
      run_ranges.push_back(named_ranges(written[runs[n].tag], runs[n].chain_in, runs[n].chain_out));
    end
    foreach (records[k]) begin
      if (records[k].data[55:48] == 8'h01 && records[k].data[31:24] == 8'h00)
        fences.push_back(int'(records[k].data[95:64]));
    end
    foreach (runs[x]) begin
      foreach (runs[y]) begin
        bit barrier;
        if (seq_of_run[y] >= seq_of_run[x]) continue;
        if (runs[x].chain_in && runs[y].chain_out && seq_of_run[y] + 1 == seq_of_run[x]) continue;
        barrier = f_op(written[runs[y].tag]) == 'h08 || f_op(written[runs[x].tag]) == 'h08;
        foreach (fences[f]) begin
          if (fences[f] > seq_of_run[y] && fences[f] < seq_of_run[x]) barrier = 1;
        end
        if (barrier || ranges_conflict(run_ranges[x], run_ranges[y]))
          check(runs[y].done < runs[x].issued, $sformatf(
                "SEQ %0d issued at %0d before older conflicting SEQ %0d finished at %0d",
                seq_of_run[x],
                runs[x].issued,
                seq_of_run[y],
                runs[y].done
                ));
      end
    end

    // both halves of a pair transfer together
    foreach (runs[x]) begin
      if (runs[x].chain_in) begin
        bit found = 0;
        foreach (runs[y]) begin
          if (runs[y].chain_out && seq_of_run[y] + 1 == seq_of_run[x]) begin
            found = 1;
            check(runs[y].issued == runs[x].issued, "pair halves issued in different cycles");
          end
        end
        check(found, "consumer issued without its producer");
        pairs_seen++;
      end
    end
    check(routes == pairs_seen, $sformatf("%0d chain routes for %0d pairs", routes, pairs_seen));

    // statuses, walked in window order against the contract rules
    for (int n = 0; n < NUM_MODULI; n++) begin
      loaded[n] = initial_loaded[n];
      valuation[n] = initial_valuation[n];
    end
    for (int r = 0; r < RINGS; r++) begin
      last_index[r]   = -1;
      resume_pos[r]   = 0;
      ring_failed[r]  = 0;
      producer_tag[r] = -1;
    end
    foreach (walk[w]) begin
      logic [127:0] d;
      int ring, index, status, tag, op, s;
      instr_t bits;
      bit consumer, producer, ran;
      int expect_own;
      d = records[walk[w]].data;
      s = int'(d[95:64]);
      ring = int'(d[17:16]);
      index = int'(d[47:32]);
      status = int'(d[31:24]);
      tag = int'(d[15:0]);
      op = int'(d[55:48]);
      status_count[status] = status_count.exists(status) ? status_count[status] + 1 : 1;

      // ring order, with jumps only to a resume index; a resume that lands on the next index
      // leaves no mark, so the search may pass over resume entries
      if (last_index[ring] >= 0 && index != (last_index[ring] + 1) % (1 << ring_log[ring])) begin
        int found = -1;
        for (int p = resume_pos[ring]; p < resume_list[ring].size() && found < 0; p++) begin
          if (resume_list[ring][p] == index) found = p;
        end
        check(found >= 0, $sformatf("ring %0d index %0d follows %0d", ring, index, last_index[ring]
              ));
        if (found >= 0) resume_pos[ring] = found + 1;
        ring_failed[ring]  = 0;
        producer_tag[ring] = -1;
      end
      last_index[ring] = index;

      if (status == 'h14) begin
        check(tag == 0 && op == 0, "fetch error record has tag and opcode zero");
        ring_failed[ring]  = 1;
        producer_tag[ring] = -1;
        last_index[ring]   = index - 1;
        continue;
      end
      check(written.exists(tag) && tag_ring[tag] == ring && tag_index[tag] == index, $sformatf(
            "record SEQ %0d names tag %0d at ring %0d index %0d", s, tag, ring, index));
      if (!written.exists(tag)) continue;
      bits = written[tag];
      check(op == f_op(bits), "record opcode");
      ran = by_seq_ran(walk[w], record_run);
      consumer = (producer_tag[ring] >= 0);
      producer = bits[8] && !consumer;

      if (status == 'h01) begin
        check(ring_failed[ring], $sformatf("SEQ %0d cancelled without an older failure", s));
        check(!ran, $sformatf("SEQ %0d cancelled after it ran", s));
      end else begin
        expect_own = own_status(bits, consumer, producer, loaded, valuation);
        if (consumer) begin
          instr_t pb = written[producer_tag[ring]];
          int p_own = own_status(pb, 0, 1, loaded, valuation);
          int expect_c = expect_own;
          if (expect_c == 0) begin
            if (!pair_legal(pb, bits) || p_own != 0 || absent(f_op(pb))) expect_c = 'h12;
            else if (absent(op)) expect_c = 'h13;
          end
          expect_own = expect_c;
        end else if (!producer) begin
          if (expect_own == 0 && absent(op)) expect_own = 'h13;
        end else begin
          if (expect_own == 0) begin
            instr_t cb = next_of(tag);
            int c_own = own_status(cb, 1, 0, loaded, valuation);
            if (!pair_legal(bits, cb)) expect_own = 'h11;
            else if (c_own != 0 || absent(f_op(cb))) expect_own = 'h12;
            else if (absent(op)) expect_own = 'h13;
          end
        end
        if (expect_own > 0) begin
          check(status == expect_own, $sformatf(
                "SEQ %0d tag %0d op %h status %h, contract gives %h", s, tag, op, status, expect_own
                ));
          check(!ran, $sformatf("SEQ %0d ran although it fails decode", s));
        end else if (expect_own == 0) begin
          bit hit = reads_poisoned(bits, consumer, producer, poison);
          if (consumer || producer) hit = hit || partner_poisoned(tag, consumer, producer, poison);
          if (hit) begin
            check(status == 'h0c || status == 'h12, $sformatf(
                  "SEQ %0d reads a poisoned buffer but has status %h", s, status));
            check(!ran, "poisoned instruction ran");
          end else if (op == 'h01) begin
            check(status == 0, "fence status");
          end else begin
            int unit_status = tag_status.exists(tag) ? tag_status[tag] : 0;
            int other = (consumer || producer) ? partner_unit_status(tag, consumer) : 0;
            check(ran, $sformatf("SEQ %0d tag %0d status %h did not run", s, tag, status));
            if (unit_status != 0) check(status == unit_status, "unit failure status");
            else if (other != 0) check(status == 'h12, "partner failure gives CHAIN_PARTNER");
            else check(status == 0, $sformatf("SEQ %0d status %h, expected OK", s, status));
          end
        end
      end

      // poison and modulus table follow the walk
      if (status == 0 && !producer) begin
        ranges_t wr = named_ranges(bits, consumer, producer);
        for (int n = 0; n < 2; n++)
        for (int b = wr.start[n]; b < wr.start[n] + wr.length[n]; b++) poison.delete(b);
      end
      if (ran && status != 0 && status != 'h12 && op inside {'h02, 'h04, 'h71}) begin
        ranges_t wr = named_ranges(bits, 0, 0);
        for (int b = wr.start[0]; b < wr.start[0] + wr.length[0]; b++) poison[b] = 1;
      end
      if (op == 'h08 && status == 0) begin
        loaded[f_mod(bits)] = 1;
        valuation[f_mod(bits)] = modulus_valuation(tag);
      end
      if (status != 0 && status != 'h01) ring_failed[ring] = 1;
      producer_tag[ring] = producer ? tag : -1;
    end

    // nothing written is lost
    foreach (written[t]) begin
      check(finals.exists(t), $sformatf("tag %0d never finished", t));
    end
    foreach (status_count[c]) $display("status %h: %0d records", c, status_count[c]);
  endtask

  function automatic bit by_seq_ran(int k, int record_run[int]);
    return record_run.exists(k);
  endfunction

  function automatic instr_t next_of(int tag);
    int r = tag_ring[tag];
    foreach (written_order[r][n]) begin
      if (written_order[r][n] == tag && n + 1 < written_order[r].size())
        return written[written_order[r][n+1]];
    end
    return '0;
  endfunction

  function automatic instr_t prev_of(int tag);
    int r = tag_ring[tag];
    foreach (written_order[r][n]) begin
      if (written_order[r][n] == tag && n > 0) return written[written_order[r][n-1]];
    end
    return '0;
  endfunction

  // sources, and the destinations of a KSIP with ACC
  function automatic bit reads_poisoned(instr_t bits, bit consumer, bit producer, bit poison[int]);
    ranges_t rr = named_ranges(bits, consumer, producer);
    int first = (f_op(bits) == 'h26 && bits[9]) ? 0 : 2;
    for (int n = first; n < 5; n++)
    for (int b = rr.start[n]; b < rr.start[n] + rr.length[n]; b++) if (poison.exists(b)) return 1;
    return 0;
  endfunction

  function automatic bit partner_poisoned(int tag, bit consumer, bit producer, bit poison[int]);
    if (consumer) return reads_poisoned(prev_of(tag), 0, 1, poison);
    return reads_poisoned(next_of(tag), 1, 0, poison);
  endfunction

  function automatic int partner_unit_status(int tag, bit consumer);
    int r = tag_ring[tag];
    foreach (written_order[r][n]) begin
      if (written_order[r][n] == tag) begin
        int other = consumer ? n - 1 : n + 1;
        if (other >= 0 && other < written_order[r].size() && tag_status.exists(
                written_order[r][other]
            ))
          return tag_status[written_order[r][other]];
      end
    end
    return 0;
  endfunction

  `include "tb_cp_program.svh"

  initial begin
    string test = "random";
    int count = 200;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("count=%d", count));
    void'($urandom(seed));
    rst = 1'b1;
    retained_rst = 1'b1;
    cfg_fetch_enable = 1'b0;
    cfg_ring_enable = '0;
    cfg_ring_size_write = '0;
    cfg_cpl_size_write = 1'b0;
    ring_resume_valid = '0;
    ring_resume_index = '0;
    cfg_cpl_base = CPL_BASE;
    cfg_cpl_size = 5'd6;
    cfg_ring_tail = '0;
    for (int r = 0; r < RINGS; r++) begin
      ring_base[r] = 64'h0000_0010_0000_0000 + 64'h0100_0000 * r;
      ring_log[r] = 6;
      ring_written[r] = 0;
      oldest_open[r] = 0;
      cfg_ring_base[r*64+:64] = ring_base[r];
      cfg_ring_size[r*5+:5] = 5'(ring_log[r]);
    end
    for (int n = 0; n < NUM_MODULI; n++) begin
      loaded_model[n] = (n < 8);
      valuation_model[n] = (n == 1) ? LOGN_HI : 20;
      initial_loaded[n] = loaded_model[n];
      initial_valuation[n] = valuation_model[n];
    end
    run_test(test, count);
    check(checks > 0, "no checks ran");
    $display(
        "cp %s seed %0d: %0d records, %0d runs, %0d pairs, %0d resumes, %0d checks, %0d errors",
        test, seed, records.size(), runs.size(), pairs_seen, resumes, checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "tb_cp failed");
    $finish;
  end

  initial begin
    if ($test$plusargs("progress")) begin
      forever begin
        repeat (5000) @(posedge clk);
        $display("cycle %0d records %0d consumed %0d window %0d idle %0b halted %b", cycle,
                 records.size(), consumed, window_count, cp_idle, ring_halted);
      end
    end
  end

  // the run ends when every instruction has a final record and the design is idle
  task automatic drain(int limit);
    longint start = cycle;
    bit done = 0;
    while (!done) begin
      @(posedge clk);
      done = cp_idle && (records.size() == consumed || !host_consume);
      for (int r = 0; r < RINGS; r++) begin
        if (queued_instrs[r].size() > 0 || oldest_open[r] < ring_written[r] || ring_halted[r])
          done = 0;
      end
      if (cycle - start > limit) begin
        check(0, "run did not drain");
        for (int r = 0; r < RINGS; r++)
        $display(
            "ring %0d: left %0d open %0d written %0d halted %0b head %0d",
            r,
            queued_instrs[r].size(),
            oldest_open[r],
            ring_written[r],
            ring_halted[r],
            ring_head[r*16+:16]
        );
        $display("window %0d idle %0b records %0d consumed %0d", window_count, cp_idle,
                 records.size(), consumed);
        done = 1;
      end
    end
    repeat (50) @(posedge clk);
  endtask

endmodule
