`include "dbf_defs.vh"

module dbf_tb_cp_monitor #(
    parameter int UNITS = `DBF_NUM_UNITS
) (
    input logic                              clk,
    input logic                              rst,
    input logic [                 UNITS-1:0] m_issue_valid,
    input logic [                 UNITS-1:0] m_issue_ready,
    input logic [  UNITS*`DBF_INSTR_W-1:0]   m_issue_instr,
    input logic [   UNITS*`DBF_SLOT_W-1:0]   m_issue_slot,
    input logic [                 UNITS-1:0] s_done_valid,
    input logic [                 UNITS-1:0] s_done_ready,
    input logic [   UNITS*`DBF_SLOT_W-1:0]   s_done_slot,
    input logic [ UNITS*`DBF_STATUS_W-1:0]   s_done_status,
    input logic                              m_preview_valid,
    input logic [           `DBF_INSTR_W-1:0] m_preview_instr
);

  import dbf_tb_pkg::*;

  localparam longint unsigned PERIOD = 2500;
  localparam int MEM = int'(`DBF_UNIT_MEM);
  localparam int MSA = int'(`DBF_UNIT_MSA);
  localparam int P2U = int'(`DBF_UNIT_P2U);
  localparam int KXU = int'(`DBF_UNIT_KXU);

  int cluster;
  bit [(1<<`DBF_SLOT_W)-1:0] compute_slot;
  unit_span_t array_slot_span[1<<`DBF_SLOT_W];
  unit_span_t mem_slot_span[1<<`DBF_SLOT_W];
  longint unsigned mem_slot_addr[1<<`DBF_SLOT_W];

  initial cluster = cluster_of_path($sformatf("%m"));

  // the compute clock may be gated, so time comes from the simulator
  always @(posedge clk) begin
    if (rst) begin
      compute_slot <= '0;
    end else begin
      if (s_done_valid[MSA] && s_done_ready[MSA]) begin
        int slot;
        slot = int'(s_done_slot[MSA*`DBF_SLOT_W+:`DBF_SLOT_W]);
        if (compute_slot[slot]) begin
          array_last_done[cluster] = $time / PERIOD;
          array_done[cluster]++;
          compute_slot[slot] <= 1'b0;
          array_slot_span[slot].done = $time / PERIOD;
          array_spans[cluster].push_back(array_slot_span[slot]);
        end
      end
      if (m_issue_valid[MSA] && m_issue_ready[MSA]) begin
        bit [7:0] opcode;
        opcode = m_issue_instr[MSA*`DBF_INSTR_W+:8];
        if (opcode == `DBF_OP_BCONV || opcode == `DBF_OP_MATMUL) begin
          if (array_issued[cluster] == 0) array_first_issue[cluster] = $time / PERIOD;
          array_issued[cluster]++;
          compute_slot[int'(m_issue_slot[MSA*`DBF_SLOT_W+:`DBF_SLOT_W])] <= 1'b1;
          array_slot_span[int'(m_issue_slot[MSA*`DBF_SLOT_W+:`DBF_SLOT_W])] = '{opcode, $time / PERIOD, 0};
        end
      end
      if (s_done_valid[MEM] && s_done_ready[MEM]) begin
        int slot;
        slot = int'(s_done_slot[MEM*`DBF_SLOT_W+:`DBF_SLOT_W]);
        mem_slot_span[slot].done = $time / PERIOD;
        mem_spans[cluster].push_back(mem_slot_span[slot]);
        mem_reports[cluster].push_back('{mem_slot_span[slot].opcode, mem_slot_addr[slot], mem_slot_span[slot].issued,
                                         mem_slot_span[slot].done,
                                         s_done_status[MEM*`DBF_STATUS_W+:`DBF_STATUS_W]});
      end
      if (m_preview_valid)
        mem_previews[cluster].push_back('{m_preview_instr[`DBF_F_OPCODE], m_preview_instr[`DBF_F_ADDR], $time / PERIOD});
      if (m_issue_valid[MEM] && m_issue_ready[MEM]) begin
        mem_slot_span[int'(m_issue_slot[MEM*`DBF_SLOT_W+:`DBF_SLOT_W])] = '{m_issue_instr[MEM*`DBF_INSTR_W+:8],
                                                                        $time / PERIOD, 0};
        mem_slot_addr[int'(m_issue_slot[MEM*`DBF_SLOT_W+:`DBF_SLOT_W])] = m_issue_instr[MEM*`DBF_INSTR_W+128+:64];
      end
      if (m_issue_valid[KXU] && m_issue_ready[KXU]) begin
        if (kxu_issued[cluster] == 0) kxu_first_issue[cluster] = $time / PERIOD;
        kxu_issued[cluster]++;
      end
      if (s_done_valid[KXU] && s_done_ready[KXU]) begin
        kxu_last_done[cluster] = $time / PERIOD;
        kxu_done[cluster]++;
      end
      if (m_issue_valid[P2U] && m_issue_ready[P2U]) p2u_issued[cluster]++;
      if (s_done_valid[P2U] && s_done_ready[P2U]) p2u_done[cluster]++;
    end
  end

endmodule
