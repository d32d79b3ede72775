`include "dbf_defs.vh"

package dbf_tb_pkg;

  typedef bit [255:0] instr_t;
  typedef bit [127:0] cpl_t;
  typedef bit [511:0] line_t;

  localparam int NUM_CLUSTERS = 2;
  // command processor, memory, NTT, element-wise, array, automorphism, key-expansion, power-of-two and exchange units
  localparam bit [31:0] BUILD_UNITS = 32'h0000_01ff;
  localparam longint unsigned CLUSTER_REGION = 64'h1_0000_0000;

  // reference model
  import "DPI-C" function chandle dbf_model_new(
    int lanes,
    int bank_depth,
    int array_rows,
    int array_cols,
    int rowreg_depth,
    int num_moduli
  );
  import "DPI-C" function void dbf_model_set_cluster_id(chandle m, int cluster_id);
  import "DPI-C" function void dbf_model_set_units(chandle m, int unsigned units_present);
  import "DPI-C" function int unsigned dbf_tb_mem_word(chandle m, longint unsigned addr);
  import "DPI-C" function void dbf_tb_mem_write_word(chandle m, longint unsigned addr, int unsigned word);
  import "DPI-C" function int dbf_model_mem_defined(chandle m, longint unsigned addr, longint unsigned len);
  import "DPI-C" function void dbf_model_mem_error(chandle m, longint unsigned base, longint unsigned len, int resp);
  import "DPI-C" function void dbf_model_mem_write_error(chandle m, longint unsigned base, longint unsigned len, int resp);
  import "DPI-C" function void dbf_model_mem_error_clear(chandle m);
  import "DPI-C" function void dbf_model_mem_hold_failed_stores(chandle m, int hold);
  import "DPI-C" function int unsigned dbf_model_spm_read(chandle m, int unsigned row, int unsigned lane);
  import "DPI-C" function void dbf_model_spm_write(chandle m, int unsigned row, int unsigned lane, int unsigned word);
  import "DPI-C" function int dbf_model_spm_word_defined(chandle m, int unsigned row, int unsigned lane);
  import "DPI-C" function int dbf_model_mod_loaded(chandle m, int unsigned index);
  import "DPI-C" function int unsigned dbf_model_mod_q(chandle m, int unsigned index);
  import "DPI-C" function int dbf_tb_exec(chandle m, input bit [255:0] instr, int ring, output int statuses);
  import "DPI-C" function void dbf_model_reset(chandle m, int soft_reset);
  import "DPI-C" function int dbf_model_poisoned(chandle m, int unsigned buffer);
  import "DPI-C" function void dbf_model_xch_fail(chandle m, int unsigned peer, int unsigned tag, int status);
  import "DPI-C" function real dbf_tb_wall_seconds();

  bit verbose;

  // check accounting
  int unsigned checks_passed;
  int unsigned checks_failed;

  function automatic void check(bit condition, string what);
    if (condition) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $display("[%0t] CHECK FAILED: %s", $time, what);
    end
  endfunction

  function automatic void figure(string what, real measured, real target, string unit_name = "");
    $display("FIGURE %s: measured %0.2f%s, target %0.2f%s", what, measured, unit_name, target, unit_name);
    $fflush();
  endfunction

  // a long run's log is read while it runs, so these lines are flushed at once
  function automatic void progress(string what);
    $display("[%0t] %s", $time, what);
    $fflush();
  endfunction

  // shared memory behind every master
  line_t hbm_line[longint unsigned];
  int unsigned hbm_read_ready_pct = 70;
  int unsigned hbm_write_ready_pct = 70;
  int unsigned hbm_valid_pct = 80;
  int unsigned hbm_read_latency = 200;
  int unsigned hbm_write_latency = 200;
  bit hbm_interleave = 1;

  typedef struct {
    longint unsigned base;
    longint unsigned len;
    bit [1:0] resp;
    bit write_only;
  } err_region_t;
  err_region_t hbm_errors[$];

  // read bursts and write responses seen at each cluster's ports, kept while hbm_log is set
  typedef struct {
    longint unsigned addr;
    int beats;
    longint unsigned cycle;
  } hbm_event_t;
  bit hbm_log[NUM_CLUSTERS];
  hbm_event_t hbm_reads_seen[NUM_CLUSTERS][$];
  hbm_event_t hbm_responses_seen[NUM_CLUSTERS][$];
  hbm_event_t hbm_writes_seen[NUM_CLUSTERS][$];

  // latencies of one cluster's bursts that start in a range, in place of the global ones
  typedef struct {
    int cluster;
    longint unsigned base;
    longint unsigned len;
    int unsigned read_latency;
    int unsigned write_latency;
  } delay_region_t;
  delay_region_t hbm_delays[$];

  function automatic void add_delay_region(int cluster, longint unsigned base, longint unsigned len,
                                           int unsigned read_latency, int unsigned write_latency);
    hbm_delays.push_back('{cluster, base, len, read_latency, write_latency});
  endfunction

  function automatic void clear_delay_regions(int cluster);
    hbm_delays = hbm_delays.find() with (item.cluster != cluster);
  endfunction

  function automatic int unsigned hbm_latency(int cluster, longint unsigned addr, bit write);
    foreach (hbm_delays[i]) begin
      if (hbm_delays[i].cluster == cluster && addr >= hbm_delays[i].base
          && addr < hbm_delays[i].base + hbm_delays[i].len)
        return write ? hbm_delays[i].write_latency : hbm_delays[i].read_latency;
    end
    return write ? hbm_write_latency : hbm_read_latency;
  endfunction

  function automatic line_t hbm_fill_pattern(longint unsigned line_index);
    line_t value;
    for (int w = 0; w < 16; w++) begin
      value[32*w+:32] = 32'hdead_0000 ^ 32'(line_index * 16 + w);
    end
    return value;
  endfunction

  function automatic line_t hbm_peek(longint unsigned addr);
    longint unsigned index = addr >> 6;
    if (hbm_line.exists(index)) return hbm_line[index];
    return hbm_fill_pattern(index);
  endfunction

  function automatic void hbm_poke(longint unsigned addr, line_t value, bit [63:0] strobe = '1);
    line_t current = hbm_peek(addr);
    for (int b = 0; b < 64; b++) begin
      if (strobe[b]) current[8*b+:8] = value[8*b+:8];
    end
    hbm_line[addr>>6] = current;
  endfunction

  function automatic bit [31:0] hbm_word(longint unsigned addr);
    line_t value = hbm_peek(addr);
    return value[32*addr[5:2]+:32];
  endfunction

  // response of the 64-byte beat at addr
  function automatic bit [1:0] hbm_resp(longint unsigned addr, bit write = 1'b0);
    bit [1:0] resp = 2'b00;
    foreach (hbm_errors[i]) begin
      if (hbm_errors[i].write_only && !write) continue;
      if (addr < hbm_errors[i].base + hbm_errors[i].len && hbm_errors[i].base < addr + 64) begin
        if (hbm_errors[i].resp == 2'b10 || resp == 2'b00) resp = hbm_errors[i].resp;
      end
    end
    return resp;
  endfunction

  typedef struct {
    bit [`DBF_XCH_DATA_W-1:0] data;
    bit last;
    bit [`DBF_XCH_ID_W-1:0] id;
    bit [`DBF_XCH_ID_W-1:0] dest;
    bit [`DBF_XCH_USER_W-1:0] user;
  } xch_beat_t;

  // per-cluster allocation
  longint unsigned alloc_next[NUM_CLUSTERS];

  function automatic longint unsigned alloc(int cluster, longint unsigned bytes, longint unsigned align = 4096);
    longint unsigned addr;
    if (alloc_next[cluster] == 0) alloc_next[cluster] = CLUSTER_REGION * (cluster + 1);
    addr = (alloc_next[cluster] + align - 1) & ~(align - 1);
    alloc_next[cluster] = addr + bytes;
    return addr;
  endfunction

  // scratchpad backdoor, filled by the bound peek modules on request
  int peek_row_first[NUM_CLUSTERS];
  int peek_row_count[NUM_CLUSTERS];
  bit [31:0] peek_words[NUM_CLUSTERS][int];
  event peek_request[NUM_CLUSTERS];
  int peek_present[NUM_CLUSTERS];

  // which cluster instance a bound module sits in
  function automatic int cluster_of_path(string path);
    for (int i = 0; i + 10 <= path.len(); i++) begin
      if (path.substr(i, i + 9) == "cluster[1]") return 1;
    end
    return 0;
  endfunction

  // NTT unit activity, in clock periods of simulated time
  longint unsigned ntt_first_issue[NUM_CLUSTERS];
  longint unsigned ntt_last_done[NUM_CLUSTERS];

  // array products and power-of-two instructions, seen on the command processor's ports
  longint unsigned array_first_issue[NUM_CLUSTERS];
  longint unsigned array_last_done[NUM_CLUSTERS];
  int unsigned array_issued[NUM_CLUSTERS];
  int unsigned array_done[NUM_CLUSTERS];
  int unsigned p2u_issued[NUM_CLUSTERS];
  int unsigned p2u_done[NUM_CLUSTERS];

  // issue and done cycles of array products and memory-unit instructions, for stall reports
  typedef struct {
    bit [7:0] opcode;
    longint unsigned issued;
    longint unsigned done;
  } unit_span_t;
  unit_span_t array_spans[NUM_CLUSTERS][$];
  unit_span_t mem_spans[NUM_CLUSTERS][$];

  // memory-unit done reports in the order taken, with each instruction's ADDR
  typedef struct {
    bit [7:0] opcode;
    longint unsigned addr;
    longint unsigned issued;
    longint unsigned done;
    bit [7:0] status;
  } mem_report_t;
  mem_report_t mem_reports[NUM_CLUSTERS][$];

  // loads previewed to the memory unit, a cycle after their window entry
  typedef struct {
    bit [7:0] opcode;
    longint unsigned addr;
    longint unsigned cycle;
  } mem_preview_t;
  mem_preview_t mem_previews[NUM_CLUSTERS][$];

  // key expansions, seen on the same ports
  longint unsigned kxu_first_issue[NUM_CLUSTERS];
  longint unsigned kxu_last_done[NUM_CLUSTERS];
  int unsigned kxu_issued[NUM_CLUSTERS];
  int unsigned kxu_done[NUM_CLUSTERS];

  // moduli the host has loaded, for the bound residue checkers
  int unsigned tb_mod_q[NUM_CLUSTERS][64];

  // moduli
  function automatic longint unsigned mod_pow(longint unsigned base, longint unsigned exponent, longint unsigned q);
    longint unsigned result = 1;
    base = base % q;
    while (exponent != 0) begin
      if (exponent[0]) result = (result * base) % q;
      base = (base * base) % q;
      exponent >>= 1;
    end
    return result;
  endfunction

  function automatic bit is_prime(longint unsigned n);
    longint unsigned d;
    int s;
    int unsigned bases[3] = '{2, 7, 61};
    if (n < 2) return 0;
    if (n % 2 == 0) return n == 2;
    d = n - 1;
    s = 0;
    while (d % 2 == 0) begin
      d >>= 1;
      s++;
    end
    foreach (bases[i]) begin
      longint unsigned x;
      bit composite = 1;
      if (bases[i] % n == 0) continue;
      x = mod_pow(bases[i], d, n);
      if (x == 1 || x == n - 1) continue;
      for (int r = 1; r < s; r++) begin
        x = (x * x) % n;
        if (x == n - 1) begin
          composite = 0;
          break;
        end
      end
      if (composite) return 0;
    end
    return 1;
  endfunction

  function automatic int valuation(longint unsigned q);
    int v = 0;
    longint unsigned m = q - 1;
    while (m[0] == 0 && m != 0) begin
      m >>= 1;
      v++;
    end
    return v;
  endfunction

  typedef struct {
    int unsigned q;
    int unsigned root;
    int unsigned root_inv;
  } modulus_t;

  // root of exact order 2^w with w = min(v, root_log2)
  function automatic modulus_t make_modulus(int unsigned q, int root_log2);
    modulus_t m;
    int w = valuation(q);
    longint unsigned x;
    longint unsigned y;
    if (w > root_log2) w = root_log2;
    m.q = q;
    for (x = 2; x < q; x++) begin
      y = mod_pow(x, (q - 1) >> w, q);
      if (mod_pow(y, 64'd1 << (w - 1), q) == q - 1) break;
    end
    m.root = 32'(y);
    m.root_inv = 32'(mod_pow(y, q - 2, q));
    return m;
  endfunction

  // a random NTT-friendly prime with 2^min_log2 dividing q - 1
  function automatic int unsigned random_prime(int min_log2);
    int unsigned q;
    do begin
      q = ($urandom() & 32'h7fff_ffff) | 32'h0002_0000;
      q = (q >> min_log2 << min_log2) | 1;
    end while (q <= 32'h0001_0000 || !is_prime(q));
    return q;
  endfunction

  // instructions
  function automatic instr_t make_instr(
    bit [7:0] opcode,
    int logn = 0,
    int modulus = 0,
    int dst0 = 0,
    int src0 = 0,
    int src1 = 0,
    int src2 = 0,
    longint unsigned addr = 0,
    int unsigned imm = 0,
    int unsigned aux = 0,
    int dst1 = 0,
    bit chain = 0,
    bit acc = 0,
    int csel = 0
  );
    instr_t instr = '0;
    instr[`DBF_F_OPCODE] = opcode;
    instr[`DBF_F_CHAIN] = chain;
    instr[`DBF_F_ACC] = acc;
    instr[`DBF_F_CSEL] = 2'(csel);
    instr[`DBF_F_LOGN] = 5'(logn);
    instr[`DBF_F_MOD] = 6'(modulus);
    instr[`DBF_F_DST0] = 16'(dst0);
    instr[`DBF_F_DST1] = 16'(dst1);
    instr[`DBF_F_SRC0] = 16'(src0);
    instr[`DBF_F_SRC1] = 16'(src1);
    instr[`DBF_F_SRC2] = 16'(src2);
    instr[`DBF_F_ADDR] = addr;
    instr[`DBF_F_IMM] = imm;
    instr[`DBF_F_AUX] = aux;
    return instr;
  endfunction

  function automatic string op_name(bit [7:0] opcode);
    case (opcode)
      `DBF_OP_FENCE: return "FENCE";
      `DBF_OP_LOAD: return "LOAD";
      `DBF_OP_STORE: return "STORE";
      `DBF_OP_LOAD2D: return "LOAD2D";
      `DBF_OP_STORE2D: return "STORE2D";
      `DBF_OP_MODLOAD: return "MODLOAD";
      `DBF_OP_NTT: return "NTT";
      `DBF_OP_INTT: return "INTT";
      `DBF_OP_ADD: return "ADD";
      `DBF_OP_SUB: return "SUB";
      `DBF_OP_MUL: return "MUL";
      `DBF_OP_MAC: return "MAC";
      `DBF_OP_SMUL: return "SMUL";
      `DBF_OP_RESCALE: return "RESCALE";
      `DBF_OP_KSIP: return "KSIP";
      default: return $sformatf("op%02x", opcode);
    endcase
  endfunction

  function automatic bit is_failure(bit [7:0] status);
    return status != `DBF_ST_OK && status != `DBF_ST_CANCELLED;
  endfunction

  typedef struct {
    cpl_t record;
    instr_t instr;
    int ring;
    int order;
  } result_t;

  function automatic int unsigned rec_seq(cpl_t record);
    return record[`DBF_C_SEQ];
  endfunction

  function automatic bit [7:0] rec_status(cpl_t record);
    return record[`DBF_C_STATUS];
  endfunction

endpackage
