`include "dbf_defs.vh"

module dbf_cluster_sva #(
    parameter int WINDOW_DEPTH = `DBF_WINDOW_DEPTH_FULL
) (
    input logic                     clk,
    input logic                     clk_compute,
    input logic                     rst,
    input logic                     compute_rst,
    input logic [              6:0] window_count,
    input logic [              1:0] cpl_room,
    input logic                     cpl_valid,
    input logic                     cpl_ready,
    input logic [`DBF_CPL_W-1:0]    cpl_data,
    input logic                     register_access,
    input logic                     axi_busy,

    input logic [`DBF_SPM_CLIENTS-1:0] spm_rd_req_valid,
    input logic [`DBF_SPM_CLIENTS-1:0] spm_wr_req_valid,
    input logic [`DBF_SPM_CLIENTS-1:0] spm_wake
);

  logic [`DBF_STATUS_W-1:0] status;
  logic                     record;
  logic                     compute_rst_q;
  logic                     rst_q;

  assign status = cpl_data[`DBF_C_STATUS];
  assign record = cpl_valid && cpl_ready;

  always_ff @(posedge clk) begin
    rst_q <= rst;
    compute_rst_q <= compute_rst;
  end

  // completion status codes
  c_status_ok :
  cover property (@(posedge clk_compute) disable iff (compute_rst) record && status == `DBF_ST_OK);
  c_status_cancelled :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_CANCELLED);
  c_status_illegal_opcode :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_ILLEGAL_OPCODE);
  c_status_illegal_field :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_ILLEGAL_FIELD);
  c_status_buffer_range :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_BUFFER_RANGE);
  c_status_logn_range :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_LOGN_RANGE);
  c_status_mod_not_loaded :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_MOD_NOT_LOADED);
  c_status_mod_root :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_MOD_ROOT);
  c_status_k_range :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_K_RANGE);
  c_status_overflow_bound :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_OVERFLOW_BOUND);
  c_status_beta_range :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_BETA_RANGE);
  c_status_overlap :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_OVERLAP);
  c_status_poisoned :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_POISONED);
  c_status_axi_slverr :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_AXI_SLVERR);
  c_status_axi_decerr :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_AXI_DECERR);
  c_status_xch_timeout :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_XCH_TIMEOUT);
  c_status_xch_protocol :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_XCH_PROTOCOL);
  c_status_chain :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_CHAIN);
  c_status_chain_partner :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_CHAIN_PARTNER);
  c_status_fetch_error :
  cover property (@(posedge clk_compute) disable iff (compute_rst)
      record && status == `DBF_ST_FETCH_ERROR);

  // full queues
  c_window_full :
  cover property (@(posedge clk_compute) disable iff (compute_rst) int'(window_count) == WINDOW_DEPTH);
  c_completion_ring_full :
  cover property (@(posedge clk_compute) disable iff (compute_rst) cpl_room == 2'd0 && window_count != 0);

  // a scratchpad request comes only while the wake bit of its client is up
  a_request_awake :
  assert property (@(posedge clk_compute) disable iff (compute_rst)
      ((spm_rd_req_valid | spm_wr_req_valid) & ~spm_wake) == '0);

  // resets in mid-traffic and the first cycle after them
  c_reset_in_traffic :
  cover property (@(posedge clk) rst && !rst_q && (window_count != 0 || axi_busy));
  c_soft_reset_in_traffic :
  cover property (@(posedge clk) disable iff (rst) compute_rst && !compute_rst_q && window_count != 0);
  c_access_after_reset :
  cover property (@(posedge clk) !rst && rst_q && register_access);
  c_access_after_soft_reset :
  cover property (@(posedge clk) disable iff (rst) !compute_rst && compute_rst_q && register_access);

endmodule

// Every block takes its reset from a copy of its own, and each copy must carry
// the reset in the cycles that the power manager's registers give it.
module dbf_reset_tree_sva (
    input logic                            clk,
    input logic                            rst_in,
    input logic                            rst_sync,
    input logic                            rst_kept,
    input logic                            rst_pmr,
    input logic                            rst_shim0,
    input logic                            rst_shim1,
    input logic                            rst_fwd,
    input logic                            compute_rst_shim0,
    input logic                            compute_rst_shim1,
    input logic                            compute_rst_local,
    input logic                            compute_rst_gates,
    input logic [ `DBF_COMPUTE_RESETS-1:0] compute_rst,
    input logic [`DBF_RETAINED_RESETS-1:0] retained_rst,
    input logic                            soft_rst,
    input logic                            wake_rst,
    input logic                            wake_clear
);

  wire [5:0] cluster_copies = {rst_sync, rst_kept, rst_pmr, rst_shim0, rst_shim1, rst_fwd};
  wire [`DBF_COMPUTE_RESETS+3:0] compute_copies = {
    compute_rst, compute_rst_shim0, compute_rst_shim1, compute_rst_local, compute_rst_gates
  };
  wire compute_expected = rst_sync || soft_rst || wake_rst;
  wire retained_expected = rst_sync || soft_rst || wake_clear;

  a_reset_input : assert property (@(posedge clk) rst_in |-> &cluster_copies);
  a_cluster_copies : assert property (@(posedge clk) cluster_copies == {6{rst_sync}});
  a_compute_copies :
  assert property (@(posedge clk) compute_copies == {(`DBF_COMPUTE_RESETS + 4) {compute_expected}});
  a_retained_copies :
  assert property (@(posedge clk) retained_rst == {`DBF_RETAINED_RESETS{retained_expected}});

endmodule

`ifndef DBF_GATE_NETLIST
bind dbf_cluster_aon dbf_reset_tree_sva u_reset_tree_sva (
    .clk              (clk),
    .rst_in           (rst),
    .rst_sync         (rst_sync),
    .rst_kept         (rst_kept),
    .rst_pmr          (rst_pmr),
    .rst_shim0        (rst_shim0),
    .rst_shim1        (rst_shim1),
    .rst_fwd          (rst_fwd),
    .compute_rst_shim0(compute_rst_shim0),
    .compute_rst_shim1(compute_rst_shim1),
    .compute_rst_local(compute_rst_local),
    .compute_rst_gates(compute_rst_gates),
    .compute_rst      (compute_rst),
    .retained_rst     (retained_rst),
    .soft_rst         (u_pmr.u_power.soft_rst_reg),
    .wake_rst         (u_pmr.u_power.wake_rst_reg),
    .wake_clear       (u_pmr.u_power.wake_clear_reg)
);
`endif
