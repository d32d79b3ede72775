module dbf_spm_sleep_row7_formal #(
    parameter int LANES       = 2,
    parameter int IDLE_CYCLES = 16
) (
    input logic             clk,
    input logic             rst,
    input logic             sleep_enable,
    input logic [LANES-1:0] bank_claim,
    input logic [LANES-1:0] bank_wanted,
    input logic [LANES-1:0] bank_wake
);

  // the enable reaches the banks through its reset copy, as in dbf_spm
  logic             enable_1;
  logic [LANES-1:0] original_ready;
  logic [LANES-1:0] original_asleep;
  logic [LANES-1:0] mutant_ready;
  logic [LANES-1:0] mutant_asleep;

  dbf_copy_reg #(
      .WIDTH (1),
      .COPIES(1)
  ) u_enable (
      .clk(clk),
      .rst(rst),
      .d  (sleep_enable),
      .q  (enable_1)
  );

  dbf_spm_sleep #(
      .LANES      (LANES),
      .IDLE_CYCLES(IDLE_CYCLES)
  ) u_original (
      .clk        (clk),
      .rst        (rst),
      .bank_enable({LANES{enable_1}}),
      .bank_claim (bank_claim),
      .bank_wanted(bank_wanted),
      .bank_wake  (bank_wake),
      .bank_ready (original_ready),
      .bank_asleep(original_asleep)
  );

  dbf_spm_sleep_row7 #(
      .LANES      (LANES),
      .IDLE_CYCLES(IDLE_CYCLES)
  ) u_mutant (
      .clk        (clk),
      .rst        (rst),
      .bank_enable({LANES{enable_1}}),
      .bank_claim (bank_claim),
      .bank_wanted(bank_wanted),
      .bank_wake  (bank_wake),
      .bank_ready (mutant_ready),
      .bank_asleep(mutant_asleep)
  );

  // start in reset, and compare once both have left their power-up state
  logic started = 1'b0;
  logic compared = 1'b0;
  always_ff @(posedge clk) begin
    started  <= 1'b1;
    compared <= started;
  end
  always_comb if (!started) assume (rst);

  always_comb begin
    if (compared) begin
      assert (original_ready == mutant_ready);
      assert (original_asleep == mutant_asleep);
    end
  end

endmodule
