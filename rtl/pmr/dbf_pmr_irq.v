`include "dbf_defs.vh"

module dbf_pmr_irq (
    input wire clk,
    input wire rst,

    input wire                   evt_cpl_written,
    input wire                   evt_ring_halt,
    input wire                   evt_cpl_error,
    input wire [            1:0] evt_cpl_error_resp,
    input wire [`DBF_ADDR_W-1:0] evt_cpl_error_addr,

    input wire [ 7:0] coalesce_count,
    input wire [15:0] coalesce_time,
    input wire [ 2:0] irq_enable,
    input wire [ 2:0] irq_clear,
    input wire        err_clear,

    output wire [            2:0] irq_status,
    output wire                   err_valid,
    output wire [            1:0] err_resp,
    output wire [`DBF_ADDR_W-1:0] err_addr,
    output wire                   irq
);

  localparam IRQ_COMPLETION = 0;
  localparam IRQ_ERROR = 1;
  localparam IRQ_CPL_WRITE_ERROR = 2;

  reg [2:0] status_reg;
  reg [2:0] status_next;
  reg [7:0] pending_reg;
  reg [7:0] pending_next;
  reg [15:0] timer_reg;
  reg [15:0] timer_next;
  reg err_valid_reg;
  reg [1:0] err_resp_reg;
  reg [`DBF_ADDR_W-1:0] err_addr_reg;
  reg irq_reg;

  // coalescing
  wire [7:0] threshold = (coalesce_count == 8'd0) ? 8'd1 : coalesce_count;
  wire [8:0] pending_plus = {1'b0, pending_reg} + 9'd1;
  wire count_hit = evt_cpl_written && (pending_plus >= {1'b0, threshold});
  wire time_hit = (coalesce_time != 16'd0) && (pending_reg != 8'd0) && (timer_reg >= coalesce_time);
  wire completion_hit = count_hit || time_hit;

  // A new event wins over a clear in the same cycle, so no event is lost.
  always @* begin
    status_next  = status_reg & ~irq_clear;
    pending_next = pending_reg;
    timer_next   = timer_reg;

    if (completion_hit) begin
      status_next[IRQ_COMPLETION] = 1'b1;
      pending_next = 8'd0;
      timer_next = 16'd0;
    end else if (evt_cpl_written) begin
      pending_next = pending_plus[7:0];
      timer_next   = (pending_reg == 8'd0) ? 16'd1 : timer_reg + 1'b1;
    end else if (pending_reg != 8'd0 && timer_reg != 16'hffff) begin
      timer_next = timer_reg + 1'b1;
    end

    if (evt_ring_halt) begin
      status_next[IRQ_ERROR] = 1'b1;
    end
    if (evt_cpl_error) begin
      status_next[IRQ_CPL_WRITE_ERROR] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      status_reg  <= 3'd0;
      pending_reg <= 8'd0;
      timer_reg   <= 16'd0;
      irq_reg     <= 1'b0;
    end else begin
      status_reg  <= status_next;
      pending_reg <= pending_next;
      timer_reg   <= timer_next;
      irq_reg     <= |(status_reg & irq_enable);
    end
  end

  // first failed record write since the last clear
  wire err_capture = evt_cpl_error && (!err_valid_reg || err_clear);

  always @(posedge clk) begin
    if (rst) begin
      err_valid_reg <= 1'b0;
      err_resp_reg  <= 2'd0;
      err_addr_reg  <= {`DBF_ADDR_W{1'b0}};
    end else begin
      if (err_capture) begin
        err_valid_reg <= 1'b1;
        err_resp_reg  <= evt_cpl_error_resp;
        err_addr_reg  <= evt_cpl_error_addr;
      end else if (err_clear) begin
        err_valid_reg <= 1'b0;
        err_resp_reg  <= 2'd0;
      end
    end
  end

  assign irq_status = status_reg;
  assign err_valid = err_valid_reg;
  assign err_resp = err_resp_reg;
  assign err_addr = err_addr_reg;
  assign irq = irq_reg;

endmodule
