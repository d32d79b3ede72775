`include "dbf_defs.vh"

module tb_ntt #(
    parameter int LANES = 16,
    parameter int BANK_DEPTH = 256,
    parameter int NUM_MODULI = 64,
    parameter int STREAM_JOBS = 60,
    parameter int FIGURES = 0,
    parameter int WATCHDOG_CYCLES = 2000000
);

  import "DPI-C" function void ntt_ref_put(
    input int index,
    input int value
  );
  import "DPI-C" function int ntt_ref_get(input int index);
  import "DPI-C" function void ntt_ref_run(
    input int naive_form,
    input int log_n,
    input int inverse,
    input int q,
    input int psi
  );

  localparam int LOG_L = $clog2(LANES);
  localparam int ROW_W = $clog2(BANK_DEPTH);
  localparam int DATA_W = 32 * LANES;
  localparam int LOG_N_MIN = 2 * LOG_L - 3;
  localparam int LOG_N_MAX = 2 * LOG_L;
  localparam int ROWS_PER_BUFFER = LANES / 8;
  localparam int REGION_ROWS = LANES;
  localparam int REGIONS = BANK_DEPTH / REGION_ROWS;
  localparam int SPM_LAT = `DBF_SPM_RD_LATENCY;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic retained_rst = 1'b1;
  always #1 clk = ~clk;

  // cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no finish within %0d cycles", WATCHDOG_CYCLES);
  end

  // ports
  logic s_issue_valid;
  logic s_issue_ready;
  logic [`DBF_INSTR_W-1:0] s_issue_instr;
  logic [`DBF_SLOT_W-1:0] s_issue_slot;
  logic s_issue_chain_in;
  logic s_issue_chain_out;
  logic m_done_valid;
  logic m_done_ready;
  logic [`DBF_SLOT_W-1:0] m_done_slot;
  logic [`DBF_STATUS_W-1:0] m_done_status;
  logic m_rd_req_valid;
  logic m_rd_req_ready;
  logic [ROW_W-1:0] m_rd_req_row;
  logic m_rd_req_mode;
  logic [LOG_L-1:0] m_rd_req_k;
  logic [LOG_L-1:0] m_rd_req_c;
  logic m_rd_req_boost;
  logic s_rd_rsp_valid;
  logic [DATA_W-1:0] s_rd_rsp_data;
  logic m_wr_req_valid;
  logic m_wr_req_ready;
  logic [ROW_W-1:0] m_wr_req_row;
  logic m_wr_req_mode;
  logic [LOG_L-1:0] m_wr_req_k;
  logic [LOG_L-1:0] m_wr_req_c;
  logic [LANES-1:0] m_wr_req_mask;
  logic [DATA_W-1:0] m_wr_req_data;
  logic s_chain_valid;
  logic s_chain_ready;
  logic [DATA_W-1:0] s_chain_data;
  logic s_chain_last;
  logic m_chain_valid;
  logic m_chain_ready;
  logic [DATA_W-1:0] m_chain_data;
  logic m_chain_last;
  logic s_ntt_mod_valid;
  logic s_ntt_mod_ready;
  logic [`DBF_MOD_INDEX_W-1:0] s_ntt_mod_index;
  logic [31:0] s_ntt_mod_q;
  logic [31:0] s_ntt_mod_q_inv_neg;
  logic [31:0] s_ntt_mod_r2;
  logic [31:0] s_ntt_mod_root;
  logic [31:0] s_ntt_mod_root_inv;
  logic [4:0] s_ntt_mod_valuation;

  dbf_ntt #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH),
      .NUM_MODULI(NUM_MODULI)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .retained_rst       (retained_rst),
      .s_issue_valid      (s_issue_valid),
      .s_issue_ready      (s_issue_ready),
      .s_issue_instr      (s_issue_instr),
      .s_issue_slot       (s_issue_slot),
      .s_issue_chain_in   (s_issue_chain_in),
      .s_issue_chain_out  (s_issue_chain_out),
      .m_done_valid       (m_done_valid),
      .m_done_ready       (m_done_ready),
      .m_done_slot        (m_done_slot),
      .m_done_status      (m_done_status),
      .m_rd_req_valid     (m_rd_req_valid),
      .m_rd_req_ready     (m_rd_req_ready),
      .m_rd_req_row       (m_rd_req_row),
      .m_rd_req_mode      (m_rd_req_mode),
      .m_rd_req_k         (m_rd_req_k),
      .m_rd_req_c         (m_rd_req_c),
      .m_rd_req_boost     (m_rd_req_boost),
      .s_rd_rsp_valid     (s_rd_rsp_valid),
      .s_rd_rsp_data      (s_rd_rsp_data),
      .m_wr_req_valid     (m_wr_req_valid),
      .m_wr_req_ready     (m_wr_req_ready),
      .m_wr_req_row       (m_wr_req_row),
      .m_wr_req_mode      (m_wr_req_mode),
      .m_wr_req_k         (m_wr_req_k),
      .m_wr_req_c         (m_wr_req_c),
      .m_wr_req_mask      (m_wr_req_mask),
      .m_wr_req_data      (m_wr_req_data),
      .s_chain_valid      (s_chain_valid),
      .s_chain_ready      (s_chain_ready),
      .s_chain_data       (s_chain_data),
      .s_chain_last       (s_chain_last),
      .m_chain_valid      (m_chain_valid),
      .m_chain_ready      (m_chain_ready),
      .m_chain_data       (m_chain_data),
      .m_chain_last       (m_chain_last),
      .s_ntt_mod_valid    (s_ntt_mod_valid),
      .s_ntt_mod_ready    (s_ntt_mod_ready),
      .s_ntt_mod_index    (s_ntt_mod_index),
      .s_ntt_mod_q        (s_ntt_mod_q),
      .s_ntt_mod_q_inv_neg(s_ntt_mod_q_inv_neg),
      .s_ntt_mod_r2       (s_ntt_mod_r2),
      .s_ntt_mod_root     (s_ntt_mod_root),
      .s_ntt_mod_root_inv (s_ntt_mod_root_inv),
      .s_ntt_mod_valuation(s_ntt_mod_valuation)
  );

  // checks
  int checks = 0;
  int failures = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $display("FAIL %s", what);
      if (failures > 20) $fatal(1, "too many failures");
    end
  endfunction

  // modular arithmetic
  function automatic longint unsigned pow_mod(longint unsigned base, longint unsigned e,
                                              longint unsigned q);
    longint unsigned r = 1;
    base = base % q;
    while (e != 0) begin
      if (e[0]) r = (r * base) % q;
      base = (base * base) % q;
      e = e >> 1;
    end
    return r;
  endfunction

  // moduli pushed to the unit
  int unsigned mod_q[NUM_MODULI];
  int unsigned mod_psi[NUM_MODULI];
  int mod_order[NUM_MODULI];

  function automatic int valuation(int unsigned q);
    int v = 0;
    int unsigned x = q - 1;
    while (x[0] == 1'b0) begin
      v++;
      x = x >> 1;
    end
    return v;
  endfunction

  // psi of exact order 2^w, found by search
  function automatic int unsigned find_root(int unsigned q, int w);
    for (int unsigned g = 2; g < q; g++) begin
      longint unsigned x = pow_mod(g, (q - 1) >> w, q);
      if (pow_mod(x, 64'd1 << (w - 1), q) == q - 1) return x;
    end
    return 0;
  endfunction

  task automatic push_modulus(input int index, input int unsigned q, input bit now = 1'b0);
    int v = valuation(q);
    int w = (v > 2 * LOG_L + 1) ? 2 * LOG_L + 1 : v;
    int unsigned psi = find_root(q, w);
    int unsigned inv = 1;
    for (int i = 0; i < 5; i++) inv = inv * (2 - q * inv);
    mod_q[index] = q;
    mod_psi[index] = psi;
    mod_order[index] = w;
    if (!now) @(negedge clk);
    s_ntt_mod_valid = 1'b1;
    s_ntt_mod_index = index[`DBF_MOD_INDEX_W-1:0];
    s_ntt_mod_q = q;
    s_ntt_mod_q_inv_neg = -inv;
    s_ntt_mod_r2 = 32'(pow_mod(2, 64, q));
    s_ntt_mod_root = psi;
    s_ntt_mod_root_inv = 32'(pow_mod(psi, (64'd1 << w) - 1, q));
    s_ntt_mod_valuation = v[4:0];
    do @(posedge clk); while (!s_ntt_mod_ready);
    @(negedge clk);
    s_ntt_mod_valid = 1'b0;
  endtask

  function automatic int unsigned psi_n(int index, int log_n);
    return 32'(pow_mod(mod_psi[index], 64'd1 << (mod_order[index] - log_n - 1), mod_q[index]));
  endfunction

  function automatic bit legal(int index, int log_n);
    return valuation(mod_q[index]) >= log_n + 1;
  endfunction

  // expected values from the reference model; small sizes also against the definition
  task automatic reference(input int log_n, input bit inverse, input int index,
                           input int unsigned data_in[], output int unsigned data_out[]);
    int n = 1 << log_n;
    data_out = new[n];
    for (int i = 0; i < n; i++) ntt_ref_put(i, data_in[i]);
    ntt_ref_run(0, log_n, inverse, mod_q[index], psi_n(index, log_n));
    for (int i = 0; i < n; i++) data_out[i] = ntt_ref_get(i);
    if (log_n <= 8) begin
      int bad = 0;
      ntt_ref_run(1, log_n, inverse, mod_q[index], psi_n(index, log_n));
      for (int i = 0; i < n; i++) if (ntt_ref_get(i) != data_out[i]) bad++;
      check(bad == 0, $sformatf("reference models disagree at log N %0d", log_n));
    end
  endtask

  // behavioral scratchpad: fixed read latency, random grants
  logic [DATA_W-1:0] spm[BANK_DEPTH];
  logic [DATA_W-1:0] rsp_data_pipe[SPM_LAT];
  logic rsp_valid_pipe[SPM_LAT];
  int grant_percent = 100;
  int chain_percent = 100;
  int done_percent = 100;

  always @(posedge clk) begin
    for (int i = SPM_LAT - 1; i > 0; i--) begin
      rsp_valid_pipe[i] <= rsp_valid_pipe[i-1];
      rsp_data_pipe[i]  <= rsp_data_pipe[i-1];
    end
    rsp_valid_pipe[0] <= !rst && m_rd_req_valid && m_rd_req_ready;
    rsp_data_pipe[0]  <= spm[m_rd_req_row];
    if (!rst && m_wr_req_valid && m_wr_req_ready) begin
      check(m_wr_req_mask == '1 && m_wr_req_mode == `DBF_SPM_MODE_ROW, "write request form");
      spm[m_wr_req_row] <= m_wr_req_data;
    end
    m_rd_req_ready <= ($urandom_range(99) < grant_percent);
    m_wr_req_ready <= ($urandom_range(99) < grant_percent);
    m_chain_ready  <= ($urandom_range(99) < chain_percent);
    m_done_ready   <= ($urandom_range(99) < done_percent);
    if (rst) begin
      for (int i = 0; i < SPM_LAT; i++) rsp_valid_pipe[i] <= 1'b0;
    end
  end

  assign s_rd_rsp_valid = rsp_valid_pipe[SPM_LAT-1];
  assign s_rd_rsp_data  = rsp_data_pipe[SPM_LAT-1];

  // chain input rows
  logic [DATA_W-1:0] chain_in_rows[$];
  bit chain_in_last[$];
  bit chain_hold = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      s_chain_valid <= 1'b0;
    end else if (!s_chain_valid || s_chain_ready) begin
      if (chain_in_rows.size() != 0 && !chain_hold && $urandom_range(99) < chain_percent) begin
        s_chain_valid <= 1'b1;
        s_chain_data  <= chain_in_rows.pop_front();
        s_chain_last  <= chain_in_last.pop_front();
      end else begin
        s_chain_valid <= 1'b0;
      end
    end
  end

  // chain output rows
  logic [DATA_W-1:0] chain_out_rows[$];
  bit chain_out_last[$];

  always @(posedge clk) begin
    if (!rst && m_chain_valid && m_chain_ready) begin
      chain_out_rows.push_back(m_chain_data);
      chain_out_last.push_back(m_chain_last);
    end
  end

  // jobs in flight
  class job;
    int slot;
    int log_n;
    bit inverse;
    int index;
    int src;
    int dst;
    bit chain_in;
    bit chain_out;
    int unsigned data_in[];
    int unsigned expected[];
  endclass

  job pending[$];
  bit region_busy[REGIONS];
  int next_slot = 0;
  int jobs_done = 0;
  longint last_done_cycle = 0;
  longint cycle = 0;

  always @(posedge clk) cycle++;

  function automatic logic [DATA_W-1:0] pack_row(int unsigned values[], int log_n, int row);
    logic [DATA_W-1:0] r;
    int rows = 1 << (log_n - LOG_L);
    for (int lane = 0; lane < LANES; lane++) r[32*lane+:32] = values[lane*rows+row];
    return r;
  endfunction

  task automatic start_job(job j);
    int rows = 1 << (j.log_n - LOG_L);
    reference(j.log_n, j.inverse, j.index, j.data_in, j.expected);
    if (j.chain_in) begin
      for (int r = 0; r < rows; r++) begin
        chain_in_rows.push_back(pack_row(j.data_in, j.log_n, r));
        chain_in_last.push_back(r == rows - 1);
      end
    end else begin
      for (int r = 0; r < rows; r++) spm[j.src*REGION_ROWS+r] = pack_row(j.data_in, j.log_n, r);
    end
    j.slot = next_slot;
    next_slot = (next_slot + 1) % 64;
    @(negedge clk);
    s_issue_valid = 1'b1;
    s_issue_instr = '0;
    s_issue_instr[`DBF_F_OPCODE] = j.inverse ? `DBF_OP_INTT : `DBF_OP_NTT;
    s_issue_instr[`DBF_F_LOGN] = j.log_n[`DBF_LOGN_W-1:0];
    s_issue_instr[`DBF_F_MOD] = j.index[`DBF_MOD_INDEX_W-1:0];
    s_issue_instr[`DBF_F_SRC0] = 16'(j.src * REGION_ROWS / ROWS_PER_BUFFER);
    s_issue_instr[`DBF_F_DST0] = 16'(j.dst * REGION_ROWS / ROWS_PER_BUFFER);
    s_issue_slot = j.slot[`DBF_SLOT_W-1:0];
    s_issue_chain_in = j.chain_in;
    s_issue_chain_out = j.chain_out;
    pending.push_back(j);
    do @(posedge clk); while (!s_issue_ready);
    @(negedge clk);
    s_issue_valid = 1'b0;
  endtask

  function automatic void finish_job(job j);
    int rows = 1 << (j.log_n - LOG_L);
    int bad = 0;
    for (int r = 0; r < rows; r++) begin
      logic [DATA_W-1:0] got;
      if (j.chain_out) begin
        got = chain_out_rows.pop_front();
        check(chain_out_last.pop_front() == (r == rows - 1), "chain output last flag");
      end else begin
        got = spm[j.dst*REGION_ROWS+r];
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (got[32*lane+:32] != j.expected[lane*rows+r]) bad++;
      end
    end
    check(bad == 0, $sformatf(
          "%s log N %0d q %0d slot %0d: %0d wrong words",
          j.inverse ? "INTT" : "NTT",
          j.log_n,
          mod_q[j.index],
          j.slot,
          bad
          ));
    region_busy[j.src] = 0;
    region_busy[j.dst] = 0;
  endfunction

  // done reports in issue order
  always @(posedge clk) begin
    if (!rst && m_done_valid && m_done_ready) begin
      job j;
      check(pending.size() != 0, "done without a job");
      if (pending.size() != 0) begin
        j = pending.pop_front();
        check(m_done_slot == j.slot[`DBF_SLOT_W-1:0], "done slot in issue order");
        check(m_done_status == `DBF_ST_OK, "done status");
        if (j.chain_out) begin
          check(chain_out_rows.size() >= (1 << (j.log_n - LOG_L)), "chain rows before done");
        end
        finish_job(j);
        jobs_done++;
        last_done_cycle = cycle;
      end
    end
  end

  function automatic job make_job(int log_n, bit inverse, int index, bit in_place, bit chain_in,
                                  bit chain_out);
    job j = new();
    int n = 1 << log_n;
    j.log_n = log_n;
    j.inverse = inverse;
    j.index = index;
    j.chain_in = chain_in;
    j.chain_out = chain_out;
    j.data_in = new[n];
    for (int i = 0; i < n; i++) begin
      case ($urandom_range(
          9
      ))
        0: j.data_in[i] = 0;
        1: j.data_in[i] = mod_q[index] - 1;
        default: j.data_in[i] = $urandom_range(mod_q[index] - 1);
      endcase
    end
    return j;
  endfunction

  // regions are claimed before issue and released at done
  task automatic claim(job j, bit in_place);
    forever begin
      int a = -1;
      int b = -1;
      for (int r = 0; r < REGIONS; r++) begin
        if (!region_busy[r]) begin
          if (a < 0) a = r;
          else if (b < 0) b = r;
        end
      end
      if (a >= 0 && (in_place || b >= 0)) begin
        j.src = a;
        j.dst = in_place ? a : b;
        region_busy[j.src] = 1;
        region_busy[j.dst] = 1;
        return;
      end
      @(posedge clk);
    end
  endtask

  task automatic run_job(job j, bit in_place);
    claim(j, in_place);
    start_job(j);
  endtask

  task automatic wait_idle(int limit);
    int waited = 0;
    while (pending.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) $fatal(1, "timeout with %0d jobs pending", pending.size());
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic reset_unit(input bit retained = 1'b1);
    @(negedge clk);
    rst = 1'b1;
    retained_rst = retained;
    s_issue_valid = 1'b0;
    s_ntt_mod_valid = 1'b0;
    repeat (5) @(posedge clk);
    pending.delete();
    chain_in_rows.delete();
    chain_in_last.delete();
    chain_out_rows.delete();
    chain_out_last.delete();
    foreach (region_busy[r]) region_busy[r] = 0;
    @(negedge clk);
    rst = 1'b0;
    retained_rst = 1'b0;
  endtask

  int unsigned test_moduli[4] = '{786433, 1179649, 65537, 2013265921};

  // returns once the unit has built its tables for the last modulus
  task automatic push_all();
    longint start;
    for (int i = 0; i < 4; i++) push_modulus(i, test_moduli[i]);
    start = cycle;
    do @(posedge clk); while (!s_ntt_mod_ready);
    $display("table build of one modulus: %0d cycles", cycle - start);
  endtask

  // direction and modulus change on every limb, size at random
  bit last_inverse = 1'b0;
  int last_index = 0;

  task automatic random_job(output job j, output bit in_place);
    int log_n;
    int index;
    do begin
      log_n = $urandom_range(LOG_N_MAX, LOG_N_MIN);
      index = $urandom_range(3);
    end while (!legal(
        index, log_n
    ) || index == last_index);
    last_index = index;
    last_inverse = !last_inverse;
    in_place = $urandom_range(1);
    j = make_job(log_n, last_inverse, index, in_place, $urandom_range(4) == 0,
                 $urandom_range(4) == 0);
  endtask

  // limb sizes whose rows add up to the frame ring, then wrap past it
  int ring_mix[8] = '{
      LOG_N_MAX,
      LOG_N_MAX - 1,
      LOG_N_MAX - 2,
      LOG_N_MIN,
      LOG_N_MIN,
      LOG_N_MAX,
      LOG_N_MAX - 1,
      LOG_N_MIN
  };

  // throughput of a stream of limbs issued back to back
  task automatic stream_cycles(input int count, input bit alternate, output longint cycles,
                               output int beats);
    longint start;
    beats = 0;
    grant_percent = 100;
    chain_percent = 100;
    done_percent = 100;
    start = cycle;
    for (int k = 0; k < count; k++) begin
      job j;
      int log_n = (alternate && k % 2 == 0) ? LOG_N_MIN : LOG_N_MAX;
      int index = (k % 3 == 2) ? 3 : k % 3;
      j = make_job(log_n, k % 2 == 1 || (alternate && k % 4 == 1), index, 1'b0, 1'b0, 1'b0);
      beats += 2 << (log_n - LOG_L);
      run_job(j, 1'b0);
    end
    wait_idle(2000000);
    cycles = last_done_cycle - start;
  endtask

  initial begin
    job j;
    bit in_place;
    int unsigned back[];
    s_issue_valid = 1'b0;
    s_ntt_mod_valid = 1'b0;
    s_issue_instr = '0;
    s_issue_slot = '0;
    s_issue_chain_in = 1'b0;
    s_issue_chain_out = 1'b0;
    s_ntt_mod_index = '0;
    s_ntt_mod_q = '0;
    s_ntt_mod_q_inv_neg = '0;
    s_ntt_mod_r2 = '0;
    s_ntt_mod_root = '0;
    s_ntt_mod_root_inv = '0;
    s_ntt_mod_valuation = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    retained_rst = 1'b0;
    push_all();

    // every size, both directions, every legal modulus, one at a time
    grant_percent = 60;
    chain_percent = 60;
    done_percent  = 70;
    for (int log_n = LOG_N_MIN; log_n <= LOG_N_MAX; log_n++) begin
      for (int inverse = 0; inverse < 2; inverse++) begin
        for (int index = 0; index < 4; index++) begin
          if (legal(index, log_n)) begin
            run_job(make_job(log_n, inverse[0], index, 1'b0, 1'b0, 1'b0), 1'b0);
            wait_idle(200000);
          end
        end
      end
    end
    check(!legal(2, LOG_N_MAX + 1) || LOG_L != 8, "65537 is not legal at 2^16");
    $display("directed transforms done, %0d checks", checks);

    // round trips through the scratchpad
    for (int log_n = LOG_N_MIN; log_n <= LOG_N_MAX; log_n++) begin
      job f;
      job i;
      f = make_job(log_n, 1'b0, 3, 1'b0, 1'b0, 1'b0);
      run_job(f, 1'b1);
      wait_idle(200000);
      i = make_job(log_n, 1'b1, 3, 1'b0, 1'b0, 1'b0);
      i.data_in = f.expected;
      run_job(i, 1'b1);
      wait_idle(200000);
      check(i.expected == f.data_in, $sformatf(
            "round trip returns the input (%0d %0d, %0d %0d)",
            i.expected[0],
            f.data_in[0],
            i.expected[1],
            f.data_in[1]
            ));
    end
    $display("round trips done, %0d checks", checks);

    // a chained pass one must not start before its producer's first row, so an
    // earlier limb finishes while the chained one waits
    for (int inverse = 0; inverse < 2; inverse++) begin
      int waited = 0;
      chain_hold = 1'b1;
      run_job(make_job(LOG_N_MAX, inverse[0], 0, 1'b0, 1'b0, 1'b0), 1'b0);
      run_job(make_job(LOG_N_MIN, !inverse[0], 1, 1'b0, 1'b1, 1'b0), 1'b0);
      while (pending.size() > 1 && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      check(pending.size() == 1, "earlier limb done while the chained pass one waits for rows");
      chain_hold = 1'b0;
      wait_idle(200000);
    end
    $display("chained start done, %0d checks", checks);

    // mixed stream with back-pressure and chained ends
    for (int k = 0; k < STREAM_JOBS; k++) begin
      random_job(j, in_place);
      run_job(j, in_place);
    end
    wait_idle(2000000);
    $display("random stream done, %0d checks", checks);

    // reset in mid-transform, then a clean transform issued as soon as tables are back
    for (int k = 0; k < 6; k++) begin
      random_job(j, in_place);
      run_job(j, in_place);
    end
    repeat (40) @(posedge clk);
    reset_unit();
    push_modulus(0, test_moduli[0], 1'b1);
    run_job(make_job(LOG_N_MAX, 1'b0, 0, 1'b0, 1'b0, 1'b0), 1'b0);
    run_job(make_job(LOG_N_MIN, 1'b1, 0, 1'b0, 1'b1, 1'b1), 1'b0);
    wait_idle(200000);
    push_all();
    $display("reset in mid-transform done, %0d checks", checks);

    // compute reset alone keeps built tables and reruns a build it cuts short
    reset_unit(1'b0);
    check(s_issue_ready && s_ntt_mod_ready, "idle after a compute reset with tables built");
    run_job(make_job(LOG_N_MAX, 1'b0, 0, 1'b0, 1'b0, 1'b0), 1'b0);
    run_job(make_job(LOG_N_MAX, 1'b1, 3, 1'b0, 1'b0, 1'b0), 1'b0);
    wait_idle(200000);
    push_modulus(1, test_moduli[3]);
    repeat (200) @(posedge clk);
    check(!s_ntt_mod_ready, "build still running at the compute reset");
    reset_unit(1'b0);
    check(!s_issue_ready && !s_ntt_mod_ready, "build restarts after a compute reset");
    run_job(make_job(LOG_N_MAX, 1'b0, 1, 1'b0, 1'b0, 1'b0), 1'b0);
    run_job(make_job(LOG_N_MAX, 1'b1, 1, 1'b0, 1'b0, 1'b0), 1'b0);
    run_job(make_job(LOG_N_MIN, 1'b0, 2, 1'b0, 1'b0, 1'b0), 1'b0);
    wait_idle(200000);
    push_modulus(1, test_moduli[1]);
    repeat (200) @(posedge clk);
    reset_unit(1'b1);
    check(s_issue_ready && s_ntt_mod_ready, "retained reset abandons the build");
    push_all();
    $display("compute reset with retained tables done, %0d checks", checks);

    // frame ring filled to exactly its 3 L rows, by full-size limbs and then by a mix
    reset_unit(1'b0);
    for (int k = 0; k < 4; k++) begin
      run_job(make_job(LOG_N_MAX, k[0], (k % 3 == 2) ? 3 : k % 3, 1'b0, 1'b0, 1'b0), 1'b0);
    end
    wait_idle(200000);
    reset_unit(1'b0);
    foreach (ring_mix[k]) begin
      run_job(make_job(ring_mix[k], !k[0], (k % 3 == 2) ? 3 : k % 3, 1'b0, 1'b0, 1'b0), 1'b0);
    end
    wait_idle(200000);
    $display("frame ring end done, %0d checks", checks);

    if (FIGURES != 0) begin
      longint cycles_uniform;
      longint cycles_alt;
      longint cycles_one;
      int beats;
      int beats_alt;
      real efficiency;
      real loss;
      stream_cycles(1, 1'b0, cycles_one, beats);
      stream_cycles(32, 1'b0, cycles_uniform, beats);
      efficiency = 100.0 * beats / cycles_uniform;
      $display(
          "FIGURE NTT throughput, 32 limbs of 2^%0d over three moduli (%%): measured %0.1f, target 95",
          LOG_N_MAX, efficiency);
      check(efficiency >= 95.0, "throughput target");
      stream_cycles(32, 1'b1, cycles_alt, beats_alt);
      loss = real'(cycles_alt - beats_alt - (cycles_one - (2 << LOG_L))) / 31.0;
      $display("FIGURE NTT cycles lost per size change: measured %0.1f, target 16", loss);
      check(loss <= 16.0, "size change target");
    end

    check(jobs_done > 0, "jobs completed");
    if (failures != 0 || checks == 0) $fatal(1, "%0d of %0d checks failed", failures, checks);
    $display("PASS %0d checks, %0d jobs", checks, jobs_done);
    $finish;
  end

endmodule
