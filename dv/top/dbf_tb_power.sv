module dbf_tb_power (
    input  logic clk,
    input  logic rst,
    output logic qreqn,
    input  logic qacceptn,
    input  logic qdeny,
    input  logic qactive,
    input  logic pwr_iso_req,
    input  logic pwr_ret_req,
    input  logic pwr_down_req,
    output logic pwr_down_ack
);

  import dbf_tb_pkg::*;

  int unsigned switch_delay = 24;
  int unsigned switch_count;
  longint unsigned off_cycles;
  longint unsigned power_downs;

  // power switch
  always @(posedge clk) begin
    if (rst) begin
      pwr_down_ack <= 1'b0;
      switch_count = 0;
    end else begin
      if (pwr_down_req != pwr_down_ack) begin
        switch_count++;
        if (switch_count >= switch_delay) begin
          pwr_down_ack <= pwr_down_req;
          if (pwr_down_req) power_downs++;
          switch_count = 0;
        end
      end else begin
        switch_count = 0;
      end
      if (pwr_down_ack) off_cycles++;
    end
  end

  initial qreqn = 1'b1;

  // returns 1 on accept, 0 on deny
  task automatic request(output bit accepted, input int unsigned limit = 1000000);
    int unsigned waited = 0;
    @(posedge clk);
    qreqn <= 1'b0;
    do begin
      @(posedge clk);
      if (++waited > limit) $fatal(1, "Q-channel request answered neither accept nor deny");
    end while (qacceptn && !qdeny);
    accepted = !qacceptn;
  endtask

  task automatic release_request(input int unsigned limit = 1000000);
    int unsigned waited = 0;
    @(posedge clk);
    qreqn <= 1'b1;
    do begin
      @(posedge clk);
      if (++waited > limit) $fatal(1, "Q-channel exit did not complete");
    end while (!qacceptn || qdeny);
  endtask

  task automatic wait_off(input int unsigned limit = 100000);
    int unsigned waited = 0;
    while (!pwr_down_ack) begin
      @(posedge clk);
      if (++waited > limit) $fatal(1, "compute domain did not power down");
    end
  endtask

endmodule
