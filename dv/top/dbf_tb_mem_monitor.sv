`include "dbf_defs.vh"

module dbf_tb_mem_monitor (
    input logic                     clk,
    input logic                     rst,
    input logic                     s_issue_valid,
    input logic                     s_issue_ready,
    input logic [ `DBF_SLOT_W-1:0]  s_issue_slot,
    input logic [`DBF_INSTR_W-1:0]  s_issue_instr,
    input logic                     s_preview_valid,
    input logic [ `DBF_SLOT_W-1:0]  s_preview_slot,
    input logic [`DBF_INSTR_W-1:0]  s_preview_instr,
    input logic                     m_done_valid,
    input logic                     m_done_ready,
    input logic [ `DBF_SLOT_W-1:0]  m_done_slot,
    input logic [`DBF_STATUS_W-1:0] m_done_status
);

  import dbf_tb_pkg::*;
  import dbf_tb_probe_pkg::*;

  localparam longint unsigned PERIOD = 2500;

  int cluster;

  initial cluster = cluster_of_path($sformatf("%m"));

  always @(posedge clk) begin
    if (!rst && mem_port_log[cluster]) begin
      if (s_issue_valid && s_issue_ready)
        mem_port_events[cluster].push_back('{MEM_ISSUE, int'(s_issue_slot), s_issue_instr[`DBF_F_OPCODE],
                                             s_issue_instr[`DBF_F_ADDR], 8'h00, $time / PERIOD});
      if (s_preview_valid)
        mem_port_events[cluster].push_back('{MEM_PREVIEW, int'(s_preview_slot), s_preview_instr[`DBF_F_OPCODE],
                                             s_preview_instr[`DBF_F_ADDR], 8'h00, $time / PERIOD});
      if (m_done_valid && m_done_ready)
        mem_port_events[cluster].push_back('{MEM_DONE, int'(m_done_slot), 8'h00, 64'd0, m_done_status,
                                             $time / PERIOD});
    end
  end

endmodule
