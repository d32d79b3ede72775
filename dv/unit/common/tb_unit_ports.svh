`ifndef TB_UNIT_PORTS_SVH
`define TB_UNIT_PORTS_SVH

// issue and completion ports of a unit, by name to a tb_unit_if
`define TB_UNIT_ISSUE_PORTS(unit) \
      .s_issue_valid(unit.s_issue_valid), \
      .s_issue_ready(unit.s_issue_ready), \
      .s_issue_instr(unit.s_issue_instr), \
      .s_issue_slot(unit.s_issue_slot), \
      .m_done_valid(unit.m_done_valid), \
      .m_done_ready(unit.m_done_ready), \
      .m_done_slot(unit.m_done_slot), \
      .m_done_status(unit.m_done_status)

// scratchpad client ports
`define TB_UNIT_SPM_PORTS(unit) \
      .m_rd_req_valid(unit.m_rd_req_valid), \
      .m_rd_req_ready(unit.m_rd_req_ready), \
      .m_rd_req_row(unit.m_rd_req_row), \
      .m_rd_req_mode(unit.m_rd_req_mode), \
      .m_rd_req_k(unit.m_rd_req_k), \
      .m_rd_req_c(unit.m_rd_req_c), \
      .m_rd_req_boost(unit.m_rd_req_boost), \
      .s_rd_rsp_valid(unit.s_rd_rsp_valid), \
      .s_rd_rsp_data(unit.s_rd_rsp_data), \
      .m_wr_req_valid(unit.m_wr_req_valid), \
      .m_wr_req_ready(unit.m_wr_req_ready), \
      .m_wr_req_row(unit.m_wr_req_row), \
      .m_wr_req_mode(unit.m_wr_req_mode), \
      .m_wr_req_k(unit.m_wr_req_k), \
      .m_wr_req_c(unit.m_wr_req_c), \
      .m_wr_req_mask(unit.m_wr_req_mask), \
      .m_wr_req_data(unit.m_wr_req_data)

// chained rows in and out
`define TB_UNIT_CHAIN_PORTS(unit) \
      .s_chain_valid(unit.s_chain_valid), \
      .s_chain_ready(unit.s_chain_ready), \
      .s_chain_data(unit.s_chain_data), \
      .s_chain_last(unit.s_chain_last), \
      .m_chain_valid(unit.m_chain_valid), \
      .m_chain_ready(unit.m_chain_ready), \
      .m_chain_data(unit.m_chain_data), \
      .m_chain_last(unit.m_chain_last)

// modulus table with the Montgomery constants
`define TB_UNIT_LOOKUP_PORTS(unit) \
      .lookup_index(unit.lookup_index), \
      .lookup_q(unit.lookup_q), \
      .lookup_q_inv_neg(unit.lookup_q_inv_neg), \
      .lookup_r2(unit.lookup_r2), \
      .lookup_loaded(unit.lookup_loaded)

`endif
