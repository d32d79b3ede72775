`include "dbf_defs.vh"

module tb_mem_report_order;

  localparam int LANES = 16;
  localparam int UNITS = `DBF_NUM_UNITS;
  localparam int MEM = int'(`DBF_UNIT_MEM);
  localparam int INSTR_W = `DBF_INSTR_W;
  localparam int SLOT_W = `DBF_SLOT_W;
  localparam int STATUS_W = `DBF_STATUS_W;
  // a 2^8 limb is 1 KiB in memory and eight buffers at this size
  localparam int LOGN = 8;
  localparam int LIMB_BYTES = 4 << LOGN;
  localparam int BUFFERS_PER_SLOT = 16;

  typedef struct {
    bit [7:0] opcode;
    longint unsigned addr;
    int rows;
    int stride;
  } transfer_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [UNITS-1:0] issue_valid = '0;
  logic [UNITS*INSTR_W-1:0] issue_instr = '0;
  logic [UNITS*SLOT_W-1:0] issue_slot = '0;
  logic [UNITS-1:0] done_valid = '0;
  logic [UNITS*SLOT_W-1:0] done_slot = '0;

  always #5 clk = !clk;

  dbf_invariants_sva #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_check (
      .clk              (clk),
      .rst              (rst),
      .m_issue_valid    (issue_valid),
      .m_issue_ready    (issue_valid),
      .m_issue_instr    (issue_instr),
      .m_issue_slot     (issue_slot),
      .m_issue_chain_in ('0),
      .m_issue_chain_out('0),
      .s_done_valid     (done_valid),
      .s_done_ready     (done_valid),
      .s_done_slot      (done_slot),
      .s_done_status    ({UNITS * STATUS_W{1'b0}})
  );

  int failures = 0;
  int cases = 0;
  int next_slot = 0;
  int other_errors = 0;

  // every other rule of the checker must stay quiet
  always @(negedge clk)
    if (u_check.hazard_error || u_check.pair_error || u_check.lost_error || u_check.repeat_error
        || u_check.serial_error)
      other_errors++;

  task automatic issue(transfer_t transfer, int slot);
    logic [INSTR_W-1:0] instr = '0;
    bit store = transfer.opcode == `DBF_OP_STORE || transfer.opcode == `DBF_OP_STORE2D;
    instr[`DBF_F_OPCODE] = transfer.opcode;
    instr[`DBF_F_LOGN] = 5'(LOGN);
    instr[`DBF_F_ADDR] = transfer.addr;
    instr[`DBF_F_IMM] = 32'(transfer.rows);
    instr[`DBF_F_AUX] = 32'(transfer.stride);

    // distinct buffers, so that only the memory ranges can meet
    if (store) instr[`DBF_F_SRC0] = 16'(BUFFERS_PER_SLOT * slot + BUFFERS_PER_SLOT / 2);
    else instr[`DBF_F_DST0] = 16'(BUFFERS_PER_SLOT * slot);
    @(negedge clk);
    issue_valid[MEM] = 1'b1;
    issue_instr[MEM*INSTR_W+:INSTR_W] = instr;
    issue_slot[MEM*SLOT_W+:SLOT_W] = SLOT_W'(slot);
    @(negedge clk);
    issue_valid[MEM] = 1'b0;
  endtask

  // one report, returning whether the order rule fired on it
  task automatic report(int slot, output bit fired);
    @(negedge clk);
    done_valid[MEM] = 1'b1;
    done_slot[MEM*SLOT_W+:SLOT_W] = SLOT_W'(slot);
    @(negedge clk);
    done_valid[MEM] = 1'b0;
    fired = u_check.order_error;
    @(negedge clk);
  endtask

  // Issues the transfers in order and reports them in the order given by index. The rule
  // must fire on the report at index forbidden and on no other, or on none when it is -1.
  task automatic run_case(string name, transfer_t transfers[$], int order[$], int forbidden);
    int slots[$];
    bit fired;
    bit ok = 1'b1;
    foreach (transfers[i]) begin
      slots.push_back(next_slot);
      issue(transfers[i], next_slot);
      next_slot = (next_slot + 1) % 64;
    end
    foreach (order[i]) begin
      report(slots[order[i]], fired);
      if (fired != (i == forbidden)) begin
        ok = 1'b0;
        if (fired) $display("case %s: report %0d stopped although allowed", name, i);
        else $display("case %s: report %0d let through although forbidden", name, i);
      end
    end
    cases++;
    if (!ok) failures++;
    else if (forbidden >= 0) $display("case %s: stopped at its forbidden report", name);
    else $display("case %s: let through", name);
  endtask

  function automatic transfer_t load(longint unsigned addr);
    return '{opcode: `DBF_OP_LOAD, addr: addr, rows: 0, stride: 0};
  endfunction

  function automatic transfer_t store(longint unsigned addr);
    return '{opcode: `DBF_OP_STORE, addr: addr, rows: 0, stride: 0};
  endfunction

  function automatic transfer_t load_2d(longint unsigned addr, int rows, int stride);
    return '{opcode: `DBF_OP_LOAD2D, addr: addr, rows: rows, stride: stride};
  endfunction

  function automatic transfer_t store_2d(longint unsigned addr, int rows, int stride);
    return '{opcode: `DBF_OP_STORE2D, addr: addr, rows: rows, stride: stride};
  endfunction

  initial begin
    repeat (4) @(negedge clk);
    rst = 1'b0;
    repeat (2) @(negedge clk);

    // orders the rule forbids
    run_case("overlapping load before its store", '{store(0), load(0)}, '{1, 0}, 0);
    run_case("load into the last row of a STORE2D", '{store_2d(0, 3, 2048), load(4096)},
             '{1, 0}, 0);
    run_case("load between the rows of a STORE2D", '{store_2d(0, 2, 4096), load(1024)}, '{1, 0}, 0);
    run_case("overlapping store before its load", '{load(8192), store(8192)}, '{1, 0}, 0);
    run_case("STORE2D before an overlapping LOAD2D",
             '{load_2d(0, 2, 1024), store_2d(1024, 2, 1024)}, '{1, 0}, 0);
    run_case("overlapping store before its store", '{store(8192), store(8192)}, '{1, 0}, 0);
    run_case("load before an older load", '{load(0), load(16384)}, '{1, 0}, 0);
    run_case("store before an older store", '{store(0), store(16384)}, '{1, 0}, 0);
    run_case("load ahead of an overlapping store behind a free one",
             '{store(0), store(8192), load(8192)}, '{0, 2, 1}, 1);

    // orders it allows
    run_case("load where a store ends", '{store(0), load(LIMB_BYTES)}, '{1, 0}, -1);
    run_case("load past the last row of a STORE2D", '{store_2d(0, 3, 2048), load(5120)},
             '{1, 0}, -1);
    run_case("store before a load elsewhere", '{load(0), store(16384)}, '{1, 0}, -1);
    run_case("overlapping load after its store", '{store(0), load(0)}, '{0, 1}, -1);
    run_case("load between two stores elsewhere", '{store(0), store(4096), load(16384)},
             '{2, 0, 1}, -1);

    repeat (4) @(negedge clk);
    if (other_errors != 0)
      $fatal(1, "tb_mem_report_order: other checker rules fired in %0d cycles", other_errors);
    if (failures != 0) $fatal(1, "tb_mem_report_order: %0d of %0d cases FAILED", failures, cases);
    $display("tb_mem_report_order: %0d cases passed", cases);
    $finish;
  end

endmodule
