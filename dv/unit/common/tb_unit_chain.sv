`include "dbf_defs.vh"

module tb_unit_chain #(
    parameter int LANES = 16
) (
    tb_unit_if.chain unit
);

  import tb_unit_pkg::*;

  typedef struct {
    word_t data[LANES];
    bit last;
    bit compare;
    int slot;
  } row_t;

  row_t in_rows[$];
  row_t out_rows[$];
  int valid_percent = 70;
  int ready_percent = 70;
  int in_taken = 0;
  int out_seen = 0;

  // keeps ready low while the last expected row is offered
  bit hold_last_row = 0;

  function automatic void add_input(input word_t data[LANES], input bit last);
    row_t row;
    row.data = data;
    row.last = last;
    in_rows.push_back(row);
  endfunction

  // a row the unit must send, compared only when compare is set
  function automatic void add_output(input word_t data[LANES], input bit last, input bit compare,
                                     input int slot);
    row_t row;
    row.data = data;
    row.last = last;
    row.compare = compare;
    row.slot = slot;
    out_rows.push_back(row);
  endfunction

  // an expected row of the slot has not yet left the unit
  function automatic bit holds(input int slot);
    return out_rows.size() != 0 && out_rows[0].slot == slot;
  endfunction

  function automatic bit busy();
    return in_rows.size() != 0 || out_rows.size() != 0;
  endfunction

  function automatic void clear();
    in_rows.delete();
    out_rows.delete();
  endfunction

  // called on every rising edge from a block of the test, as for the driver
  task automatic in_edge();
    if (unit.rst) begin
      unit.s_chain_valid <= 1'b0;
      return;
    end
    if (unit.s_chain_valid && unit.s_chain_ready) begin
      void'(in_rows.pop_front());
      in_taken++;
    end
    if (!unit.s_chain_valid || unit.s_chain_ready) begin
      if (in_rows.size() > 0 && $urandom_range(1, 100) <= valid_percent) begin
        unit.s_chain_valid <= 1'b1;
        for (int b = 0; b < LANES; b++) unit.s_chain_data[32*b+:32] <= in_rows[0].data[b];
        unit.s_chain_last <= in_rows[0].last;
      end else begin
        unit.s_chain_valid <= 1'b0;
      end
    end
  endtask

  task automatic out_edge();
    if (!unit.rst && unit.m_chain_valid && unit.m_chain_ready) begin
      out_seen++;
      if (out_rows.size() == 0) begin
        check(0, "chained row with none expected");
      end else begin
        row_t expected;
        expected = out_rows.pop_front();
        check(unit.m_chain_last == expected.last, "chained row last flag");
        if (expected.compare) begin
          for (int b = 0; b < LANES; b++) begin
            check(unit.m_chain_data[32*b+:32] == expected.data[b], $sformatf(
                  "chained lane %0d: seen %0d expected %0d",
                  b,
                  unit.m_chain_data[32*b+:32],
                  expected.data[b]
                  ));
          end
        end
      end
    end
    if (hold_last_row && out_rows.size() == 1) unit.m_chain_ready <= 1'b0;
    else unit.m_chain_ready <= ($urandom_range(1, 100) <= ready_percent);
  endtask

  // One chained instruction, just offered to an idle unit, has its last row
  // refused for the given cycles once the unit presents it. No done report may
  // be taken before that row leaves, and the unit must keep the row offered.
  task automatic hold_last(input int rows, input int cycles, input int limit);
    int seen_before = out_seen;
    int dones = 0;
    int waited = 0;
    hold_last_row = 1;
    while (!(unit.m_chain_valid && unit.m_chain_last) && waited < limit) begin
      @(posedge unit.clk);
      dones += (unit.m_done_valid && unit.m_done_ready);
      waited++;
    end
    check(waited < limit, "no last chained row offered");
    repeat (cycles) begin
      @(posedge unit.clk);
      dones += (unit.m_done_valid && unit.m_done_ready);
    end
    check(dones == 0, "chained instruction reported while its last row was held");
    check(unit.m_chain_valid && unit.m_chain_last, "held chained row withdrawn");

    hold_last_row = 0;
    waited = 0;
    while ((busy() || dones == 0) && waited < limit) begin
      @(posedge unit.clk);
      dones += (unit.m_done_valid && unit.m_done_ready);
      waited++;
    end
    check(!busy() && dones == 1, "held chained instruction did not finish");
    repeat (50) @(posedge unit.clk);
    check(out_seen - seen_before == rows, $sformatf(
          "%0d chained rows left the unit, expected %0d", out_seen - seen_before, rows));
  endtask

endmodule
