`include "dbf_defs.vh"

module dbf_axil_sva (
    input logic                       clk,
    input logic                       rst,
    input logic                       awvalid,
    input logic                       awready,
    input logic [`DBF_REG_ADDR_W-1:0] awaddr,
    input logic                       wvalid,
    input logic                       wready,
    input logic [               31:0] wdata,
    input logic [                3:0] wstrb,
    input logic                       bvalid,
    input logic                       bready,
    input logic [                1:0] bresp,
    input logic                       arvalid,
    input logic                       arready,
    input logic [`DBF_REG_ADDR_W-1:0] araddr,
    input logic                       rvalid,
    input logic                       rready,
    input logic [               31:0] rdata,
    input logic [                1:0] rresp
);

  // reset seen at the previous edge; registered outputs may take one cycle to clear
  bit rst_held = 1'b0;
  always @(posedge clk) rst_held <= rst;

  int aw_taken;
  int w_taken;
  int b_given;
  int ar_taken;
  int r_given;
  always @(posedge clk) begin
    if (rst) begin
      aw_taken <= 0;
      w_taken <= 0;
      b_given <= 0;
      ar_taken <= 0;
      r_given <= 0;
    end else begin
      aw_taken <= aw_taken + int'(awvalid && awready);
      w_taken <= w_taken + int'(wvalid && wready);
      b_given <= b_given + int'(bvalid && bready);
      ar_taken <= ar_taken + int'(arvalid && arready);
      r_given <= r_given + int'(rvalid && rready);
    end
  end

  // requests from the host
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst) awvalid && !awready |=> awvalid && $stable(awaddr));
  a_w_hold :
  assert property (@(posedge clk) disable iff (rst) wvalid && !wready |=> wvalid && $stable({wdata, wstrb}));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst) arvalid && !arready |=> arvalid && $stable(araddr));

  // responses from the cluster
  a_b_hold :
  assert property (@(posedge clk) disable iff (rst) bvalid && !bready |=> bvalid && $stable(bresp));
  a_r_hold :
  assert property (@(posedge clk) disable iff (rst) rvalid && !rready |=> rvalid && $stable({rdata, rresp}));
  a_b_okay :
  assert property (@(posedge clk) disable iff (rst) bvalid |-> bresp == 2'b00);
  a_r_okay :
  assert property (@(posedge clk) disable iff (rst) rvalid |-> rresp == 2'b00);
  a_b_after_request :
  assert property (@(posedge clk) disable iff (rst) bvalid |-> b_given < aw_taken && b_given < w_taken);
  a_r_after_request :
  assert property (@(posedge clk) disable iff (rst) rvalid |-> r_given < ar_taken);

  // no transfer while the slave is in reset
  a_reset_no_accept :
  assert property (@(posedge clk) rst && rst_held |-> !awready && !wready && !arready);
  a_reset_no_response :
  assert property (@(posedge clk) rst && rst_held |-> !bvalid && !rvalid);

  c_write_stall :
  cover property (@(posedge clk) disable iff (rst) awvalid && !awready);
  c_read :
  cover property (@(posedge clk) disable iff (rst) rvalid && rready);

endmodule
