`include "dbf_defs.vh"

module tb_unit_driver (
    tb_unit_if.control unit
);

  import tb_unit_pkg::*;

  localparam int SLOTS = 64;

  typedef struct {
    int slot;
    int status;
  } report_t;

  report_t reports[$];
  report_t last_report;
  int next_slot = 0;
  int done_ready_percent = 70;
  int dones = 0;

  // Set while an offer made during reset must stand in the first cycle after
  // it. Otherwise reset withdraws the offer.
  bit hold_offer = 0;

  // The test calls the edge tasks on every rising edge from its own blocks, as
  // it does for the scratchpad model, so that the seeded random draws keep
  // their order.
  task automatic issue_edge(output bit taken, output bit free);
    taken = !unit.rst && unit.s_issue_valid && unit.s_issue_ready;
    free  = 1'b0;
    if (unit.rst) begin
      if (!hold_offer) unit.s_issue_valid <= 1'b0;
    end else if (!unit.s_issue_valid || unit.s_issue_ready) begin
      unit.s_issue_valid <= 1'b0;
      free = 1'b1;
    end
  endtask

  // offered from the next rising edge under the next slot, with a negative
  // status leaving the status of its report unchecked
  task automatic offer(input logic [`DBF_INSTR_W-1:0] instr, input int status, input bit chain_in,
                       input bit chain_out);
    unit.s_issue_valid <= 1'b1;
    unit.s_issue_instr <= instr;
    unit.s_issue_slot <= 6'(next_slot);
    unit.s_issue_chain_in <= chain_in;
    unit.s_issue_chain_out <= chain_out;
    reports.push_back('{next_slot, status});
    next_slot = (next_slot + 1) % SLOTS;
  endtask

  task automatic done_ready_edge();
    unit.m_done_ready <= ($urandom_range(1, 100) <= done_ready_percent);
  endtask

  // reports come in issue order, and the one taken stays in last_report
  task automatic done_edge(output bit taken);
    report_t report;
    taken = 1'b0;
    if (unit.rst || !unit.m_done_valid || !unit.m_done_ready) return;
    dones++;
    if (reports.size() == 0) begin
      check(0, "done report with nothing in flight");
      return;
    end
    report = reports.pop_front();
    check(int'(unit.m_done_slot) == report.slot, $sformatf(
          "done slot %0d, expected %0d", unit.m_done_slot, report.slot));
    if (report.status >= 0)
      check(int'(unit.m_done_status) == report.status, $sformatf(
            "slot %0d status %0h, expected %0h", report.slot, unit.m_done_status, report.status));
    last_report = report;
    taken = 1'b1;
  endtask

  function automatic bit busy();
    return reports.size() != 0 || unit.s_issue_valid;
  endfunction

  function automatic void clear();
    reports.delete();
  endfunction

endmodule
