`include "dbf_defs.vh"

// issue order against the hazard rules, bound to the command processor
module dbf_invariants_sva #(
    parameter int LANES = `DBF_LANES_FULL,
    parameter int UNITS = `DBF_NUM_UNITS
) (
    input logic                                clk,
    input logic                                rst,
    input logic [                   UNITS-1:0] m_issue_valid,
    input logic [                   UNITS-1:0] m_issue_ready,
    input logic [    UNITS*`DBF_INSTR_W-1:0]   m_issue_instr,
    input logic [     UNITS*`DBF_SLOT_W-1:0]   m_issue_slot,
    input logic [                   UNITS-1:0] m_issue_chain_in,
    input logic [                   UNITS-1:0] m_issue_chain_out,
    input logic [                   UNITS-1:0] s_done_valid,
    input logic [                   UNITS-1:0] s_done_ready,
    input logic [     UNITS*`DBF_SLOT_W-1:0]   s_done_slot,
    input logic [   UNITS*`DBF_STATUS_W-1:0]   s_done_status
);

  localparam int LOG_L = $clog2(LANES);
  localparam int LOGN_MIN = 2 * LOG_L - 3;

  typedef struct {
    int unit_index;
    int slot;
    int pair;
    bit [7:0] opcode;
    int read_first[$];
    int read_count[$];
    int write_first[$];
    int write_count[$];
    bit store;
    longint unsigned memory_low;
    longint unsigned memory_high;
  } flight_t;

  flight_t flight[$];
  int pair_next;
  int lone_pair = -1;
  bit pair_error;
  bit hazard_error;
  bit lost_error;
  bit repeat_error;
  bit order_error;
  bit serial_error;
  longint unsigned issued;
  longint unsigned finished;
  longint unsigned pairs_issued;
  longint unsigned overlapped;

  function automatic int span_of(bit [`DBF_INSTR_W-1:0] instr);
    int logn = int'(instr[`DBF_F_LOGN]);
    if (logn < LOGN_MIN) logn = LOGN_MIN;
    return 1 << (logn - LOGN_MIN);
  endfunction

  function automatic int scratch_count(int beta, int logn);
    int count = 1;
    while (31 * count <= 2 * beta + logn + 1) count++;
    return count;
  endfunction

  function automatic flight_t describe(bit [`DBF_INSTR_W-1:0] instr, int unit_index, int slot,
                                       bit chain_in, bit chain_out);
    flight_t f;
    int span = span_of(instr);
    int csel = int'(instr[`DBF_F_CSEL]);
    int sources[$];
    f.unit_index = unit_index;
    f.slot = slot;
    f.pair = -1;
    f.opcode = instr[`DBF_F_OPCODE];
    f.store = f.opcode == `DBF_OP_STORE || f.opcode == `DBF_OP_STORE2D;
    f.memory_low = instr[`DBF_F_ADDR];
    case (f.opcode)
      `DBF_OP_LOAD, `DBF_OP_STORE: f.memory_high = f.memory_low + (64'd4 << instr[`DBF_F_LOGN]);
      `DBF_OP_LOAD2D, `DBF_OP_STORE2D:
      f.memory_high = instr[207:192] == 0 ? f.memory_low :
          f.memory_low + 64'(instr[207:192] - 1) * 64'(instr[`DBF_F_AUX]) + 64'(4 * LANES);
      `DBF_OP_MODLOAD: f.memory_high = f.memory_low + 64;
      default: f.memory_high = f.memory_low;
    endcase
    case (f.opcode)
      `DBF_OP_LOAD: begin
        f.write_first.push_back(int'(instr[`DBF_F_DST0]));
        f.write_count.push_back(span);
      end
      `DBF_OP_STORE: begin
        f.read_first.push_back(int'(instr[`DBF_F_SRC0]));
        f.read_count.push_back(span);
      end
      `DBF_OP_LOAD2D: begin
        f.write_first.push_back(int'(instr[`DBF_F_DST0]));
        f.write_count.push_back((int'(instr[207:192]) + LANES / 8 - 1) / (LANES / 8));
      end
      `DBF_OP_STORE2D: begin
        f.read_first.push_back(int'(instr[`DBF_F_SRC0]));
        f.read_count.push_back((int'(instr[207:192]) + LANES / 8 - 1) / (LANES / 8));
      end
      `DBF_OP_ROWLOAD: begin
        f.read_first.push_back(int'(instr[`DBF_F_SRC0]));
        f.read_count.push_back((int'(instr[207:192]) + LANES / 8 - 1) / (LANES / 8));
      end
      `DBF_OP_BCONV: begin
        f.read_first.push_back(int'(instr[`DBF_F_SRC0]));
        f.read_count.push_back(int'(instr[207:192]) * span);
        f.write_first.push_back(int'(instr[`DBF_F_DST0]));
        f.write_count.push_back(int'(instr[223:208]) * span);
      end
      `DBF_OP_MATMUL: begin
        f.read_first.push_back(int'(instr[`DBF_F_SRC0]));
        f.read_count.push_back((int'(instr[207:192]) + LANES / 8 - 1) / (LANES / 8));
        f.write_first.push_back(int'(instr[`DBF_F_DST0]));
        f.write_count.push_back((int'(instr[223:208]) + LANES / 8 - 1) / (LANES / 8));
      end
      // at beta 0 neither half touches the scratchpad
      `DBF_OP_P2LIFT: begin
        if (instr[197:192] != 0) begin
          f.read_first.push_back(int'(instr[`DBF_F_SRC0]));
          f.read_count.push_back(span);
          if (!chain_out) begin
            f.write_first.push_back(int'(instr[`DBF_F_DST0]));
            f.write_count.push_back(scratch_count(int'(instr[197:192]), int'(instr[`DBF_F_LOGN])) * span);
          end
        end
      end
      `DBF_OP_P2RECOVER: begin
        if (instr[197:192] != 0) begin
          if (!chain_in) begin
            f.read_first.push_back(int'(instr[`DBF_F_SRC0]));
            f.read_count.push_back(scratch_count(int'(instr[197:192]), int'(instr[`DBF_F_LOGN])) * span);
          end
          f.write_first.push_back(int'(instr[`DBF_F_DST0]));
          f.write_count.push_back(span);
        end
      end
      `DBF_OP_NTT, `DBF_OP_INTT, `DBF_OP_SMUL: sources = '{0};
      `DBF_OP_ADD, `DBF_OP_SUB, `DBF_OP_MUL, `DBF_OP_RESCALE: sources = '{0, 1};
      `DBF_OP_MAC: sources = '{0, 1, 2};
      `DBF_OP_KSIP: begin
        sources = '{0, 1, 2};
        if (instr[`DBF_F_ACC]) begin
          f.read_first.push_back(int'(instr[`DBF_F_DST0]));
          f.read_count.push_back(span);
          f.read_first.push_back(int'(instr[`DBF_F_DST1]));
          f.read_count.push_back(span);
        end
        if (!chain_out) begin
          f.write_first.push_back(int'(instr[`DBF_F_DST1]));
          f.write_count.push_back(span);
        end
      end
      default: ;
    endcase
    foreach (sources[i]) begin
      if (chain_in && sources[i] == csel) continue;
      case (sources[i])
        0: f.read_first.push_back(int'(instr[`DBF_F_SRC0]));
        1: f.read_first.push_back(int'(instr[`DBF_F_SRC1]));
        default: f.read_first.push_back(int'(instr[`DBF_F_SRC2]));
      endcase
      f.read_count.push_back(span);
    end
    if (sources.size() != 0 && !chain_out) begin
      f.write_first.push_back(int'(instr[`DBF_F_DST0]));
      f.write_count.push_back(span);
    end
    return f;
  endfunction

  function automatic bit ranges_meet(int first_a[$], int count_a[$], int first_b[$], int count_b[$]);
    foreach (first_a[i]) begin
      foreach (first_b[j]) begin
        if (first_a[i] < first_b[j] + count_b[j] && first_b[j] < first_a[i] + count_a[i]) return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit conflicts(flight_t a, flight_t b);
    if (ranges_meet(a.write_first, a.write_count, b.read_first, b.read_count)) return 1;
    if (ranges_meet(a.read_first, a.read_count, b.write_first, b.write_count)) return 1;
    if (ranges_meet(a.write_first, a.write_count, b.write_first, b.write_count)) return 1;
    return 0;
  endfunction

  function automatic int open_pairs();
    bit seen[int];
    foreach (flight[i]) if (flight[i].pair >= 0) seen[flight[i].pair] = 1'b1;
    return seen.num();
  endfunction

  function automatic bit error_reported();
    for (int u = 1; u < UNITS; u++) begin
      if (s_done_valid[u] && s_done_ready[u] &&
          s_done_status[u*`DBF_STATUS_W+:`DBF_STATUS_W] != `DBF_ST_OK)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    hazard_error <= 1'b0;
    pair_error <= 1'b0;
    lost_error <= 1'b0;
    repeat_error <= 1'b0;
    order_error <= 1'b0;
    serial_error <= 1'b0;
    if (rst) begin
      flight.delete();
      lone_pair = -1;
    end else begin
      flight_t arriving[$];
      int producer;
      int consumer;
      arriving.delete();
      producer = -1;
      consumer = -1;

      // Reports come in issue order per unit. The memory unit's loads and stores are two
      // streams, each in order, and only transfers that overlap in memory keep their order.
      for (int u = 1; u < UNITS; u++) begin
        if (s_done_valid[u] && s_done_ready[u]) begin
          int slot;
          int found;
          slot = int'(s_done_slot[u*`DBF_SLOT_W+:`DBF_SLOT_W]);
          found = -1;
          foreach (flight[i]) begin
            if (flight[i].unit_index == u && (u != int'(`DBF_UNIT_MEM) || flight[i].slot == slot)) begin
              found = i;
              break;
            end
          end
          if (found >= 0 && u == int'(`DBF_UNIT_MEM)) begin
            for (int i = 0; i < found; i++) begin
              if (flight[i].unit_index == u && (flight[i].store == flight[found].store ||
                  (flight[i].memory_low < flight[found].memory_high &&
                   flight[found].memory_low < flight[i].memory_high))) begin
                order_error <= 1'b1;
                $error("memory unit reports slot %0d before the older slot %0d", slot, flight[i].slot);
              end
            end
          end
          if (found < 0) begin
            lost_error <= 1'b1;
            $error("unit %0d reports slot %0d with nothing in flight", u, slot);
          end else if (flight[found].slot != slot) begin
            order_error <= 1'b1;
            $error("unit %0d reports slot %0d before slot %0d", u, slot, flight[found].slot);
          end else begin
            flight.delete(found);
            finished++;
          end
        end
      end

      // offers taken this cycle
      for (int u = 1; u < UNITS; u++) begin
        if (m_issue_valid[u] && m_issue_ready[u]) begin
          flight_t f;
          f = describe(m_issue_instr[u*`DBF_INSTR_W+:`DBF_INSTR_W], u,
                                int'(m_issue_slot[u*`DBF_SLOT_W+:`DBF_SLOT_W]), m_issue_chain_in[u],
                                m_issue_chain_out[u]);
          if (dbf_tb_pkg::verbose)
            $display("[%0t] %m: unit %0d slot %0d opcode 0x%02x chain in %0d out %0d", $time, u, f.slot, f.opcode,
                     m_issue_chain_in[u], m_issue_chain_out[u]);
          if (m_issue_chain_out[u]) producer = arriving.size();
          if (m_issue_chain_in[u]) consumer = arriving.size();
          arriving.push_back(f);
        end
      end
      if (producer >= 0 || consumer >= 0) begin
        if (producer < 0 || consumer < 0) begin
          // pair it with the other half when that arrives, so the halves are not checked against each other
          pair_error <= 1'b1;
          $error("a chained half issued without its partner (producer %0d, consumer %0d, %0d offers)", producer,
                 consumer, arriving.size());
          if (lone_pair >= 0) begin
            arriving[producer >= 0 ? producer : consumer].pair = lone_pair;
            lone_pair = -1;
          end else begin
            lone_pair = pair_next;
            arriving[producer >= 0 ? producer : consumer].pair = pair_next;
            pair_next++;
          end
        end else begin
          arriving[producer].pair = pair_next;
          arriving[consumer].pair = pair_next;
          pair_next++;
          pairs_issued++;
        end
      end

      foreach (arriving[a]) begin
        foreach (flight[i]) begin
          if (flight[i].slot == arriving[a].slot) begin
            repeat_error <= 1'b1;
            $error("slot %0d issued again while in flight", arriving[a].slot);
          end
          if (conflicts(flight[i], arriving[a])) begin
            hazard_error <= 1'b1;
            $error("opcode 0x%02x issued to unit %0d while conflicting opcode 0x%02x runs on unit %0d",
                   arriving[a].opcode, arriving[a].unit_index, flight[i].opcode, flight[i].unit_index);
          end
          if (flight[i].opcode == `DBF_OP_MODLOAD || arriving[a].opcode == `DBF_OP_MODLOAD) begin
            serial_error <= 1'b1;
            $error("opcode 0x%02x issued beside a MODLOAD", arriving[a].opcode);
          end
        end
        foreach (arriving[b]) begin
          if (b > a && arriving[b].pair != arriving[a].pair && conflicts(arriving[a], arriving[b])) begin
            hazard_error <= 1'b1;
            $error("conflicting opcodes 0x%02x and 0x%02x issued in one cycle", arriving[a].opcode,
                   arriving[b].opcode);
          end
        end
      end
      if (flight.size() != 0 && arriving.size() != 0) overlapped++;
      foreach (arriving[a]) begin
        flight.push_back(arriving[a]);
        issued++;
      end
    end
  end

  a_no_hazard :
  assert property (@(posedge clk) disable iff (rst) !hazard_error);
  a_pair_together :
  assert property (@(posedge clk) disable iff (rst) !pair_error);
  a_none_lost :
  assert property (@(posedge clk) disable iff (rst) !lost_error);
  a_none_repeated :
  assert property (@(posedge clk) disable iff (rst) !repeat_error);
  a_unit_order :
  assert property (@(posedge clk) disable iff (rst) !order_error);
  a_modload_alone :
  assert property (@(posedge clk) disable iff (rst) !serial_error);

  c_pair :
  cover property (@(posedge clk) disable iff (rst) m_issue_chain_out != 0);
  c_overlap :
  cover property (@(posedge clk) disable iff (rst) flight.size() >= 2);
  c_pairs_back_to_back :
  cover property (@(posedge clk) disable iff (rst) open_pairs() >= 2);
  c_error_beside_work :
  cover property (@(posedge clk) disable iff (rst) error_reported() && flight.size() >= 2);

  final begin
    if (flight.size() != 0) $display("invariants: %0d instructions still in flight at the end", flight.size());
  end

endmodule

// every word a unit writes or streams lies in [0, q) of its instruction's modulus
module dbf_residue_sva #(
    parameter int LANES = `DBF_LANES_FULL,
    parameter bit IS_NTT = 0
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       s_issue_valid,
    input logic                       s_issue_ready,
    input logic [  `DBF_INSTR_W-1:0]  s_issue_instr,
    input logic                       s_issue_chain_out,
    input logic                       m_wr_req_valid,
    input logic                       m_wr_req_ready,
    input logic [          LANES-1:0] m_wr_req_mask,
    input logic [ `DBF_WORD_W*LANES-1:0] m_wr_req_data,
    input logic                       m_chain_valid,
    input logic                       m_chain_ready,
    input logic [ `DBF_WORD_W*LANES-1:0] m_chain_data,
    input logic                       m_done_valid,
    input logic                       m_done_ready
);

  import dbf_tb_pkg::*;

  localparam int LOG_L = $clog2(LANES);

  typedef struct {
    int unsigned q;
    int rows;
    int seen;
    bit chain_out;
    bit done;
  } job_t;

  job_t jobs[$];
  int cluster;
  bit range_error;
  longint unsigned words_checked;

  initial cluster = cluster_of_path($sformatf("%m"));

  function automatic int rows_written(bit [`DBF_INSTR_W-1:0] instr);
    int rows = (1 << int'(instr[`DBF_F_LOGN])) / LANES;
    if (!IS_NTT && instr[`DBF_F_OPCODE] == `DBF_OP_KSIP) rows = 2 * rows;
    return rows;
  endfunction

  always @(posedge clk) begin
    range_error <= 1'b0;
    if (rst) begin
      jobs.delete();
    end else begin
      if (m_wr_req_valid && m_wr_req_ready) begin
        int target;
        target = -1;
        foreach (jobs[i]) begin
          if (!jobs[i].chain_out && !jobs[i].done && jobs[i].seen < jobs[i].rows) begin
            target = i;
            break;
          end
        end
        if (target >= 0) begin
          jobs[target].seen++;
          for (int b = 0; b < LANES; b++) begin
            if (m_wr_req_mask[b]) begin
              words_checked++;
              if (m_wr_req_data[32*b+:32] >= jobs[target].q) begin
                range_error <= 1'b1;
                $error("lane %0d writes 0x%08x, not below q = %0d", b, m_wr_req_data[32*b+:32],
                       jobs[target].q);
              end
            end
          end
        end
      end
      if (m_chain_valid && m_chain_ready) begin
        int target;
        target = -1;
        foreach (jobs[i]) begin
          if (jobs[i].chain_out && jobs[i].seen < jobs[i].rows) begin
            target = i;
            break;
          end
        end
        if (target >= 0) begin
          jobs[target].seen++;
          for (int b = 0; b < LANES; b++) begin
            words_checked++;
            if (m_chain_data[32*b+:32] >= jobs[target].q) begin
              range_error <= 1'b1;
              $error("lane %0d streams 0x%08x, not below q = %0d", b, m_chain_data[32*b+:32],
                     jobs[target].q);
            end
          end
        end
      end
      if (m_done_valid && m_done_ready) begin
        foreach (jobs[i]) begin
          if (!jobs[i].done) begin
            jobs[i].done = 1'b1;
            break;
          end
        end
      end

      // A chained producer may report done while its last rows still sit in its
      // output skid buffer, so its job stays until every row has been taken.
      while (jobs.size() != 0 && jobs[0].done && (!jobs[0].chain_out || jobs[0].seen >= jobs[0].rows))
        void'(jobs.pop_front());
      if (s_issue_valid && s_issue_ready) begin
        job_t job;
        job.q = tb_mod_q[cluster][s_issue_instr[`DBF_F_MOD]];
        job.rows = rows_written(s_issue_instr);
        job.seen = 0;
        job.chain_out = s_issue_chain_out;
        job.done = 1'b0;
        if (job.q == 0) job.q = 32'hffff_ffff;
        jobs.push_back(job);
      end
    end
  end

  a_residue_range :
  assert property (@(posedge clk) disable iff (rst) !range_error);

endmodule
