module dbf_spm_rd_arb #(
    parameter CLIENTS   = 8,
    parameter AGE_LIMIT = 64
) (
    input  wire               clk,
    input  wire               rst,
    input  wire [CLIENTS-1:0] req_valid,
    input  wire [CLIENTS-1:0] req_boost,
    input  wire               banks_ready,
    output wire [CLIENTS-1:0] grant
);

  wire [CLIENTS-1:0] aged;

  dbf_spm_age #(
      .CLIENTS  (CLIENTS),
      .AGE_LIMIT(AGE_LIMIT)
  ) u_age (
      .clk      (clk),
      .rst      (rst),
      .req_valid(req_valid),
      .grant    (grant),
      .aged     (aged)
  );

  // priority classes, most urgent first
  wire [CLIENTS-1:0] aged_boosted = req_valid & aged & req_boost;
  wire [CLIENTS-1:0] aged_plain = req_valid & aged & ~req_boost;
  wire [CLIENTS-1:0] fresh_boosted = req_valid & ~aged & req_boost;
  wire [CLIENTS-1:0] fresh_plain = req_valid & ~aged & ~req_boost;

  wire [CLIENTS-1:0] candidates = (|aged_boosted) ? aged_boosted :
                                  (|aged_plain) ? aged_plain :
                                  (|fresh_boosted) ? fresh_boosted : fresh_plain;

  // every read takes all banks, so one read at most is granted
  wire [CLIENTS-1:0] winner = candidates & (~candidates + 1'b1);

  assign grant = (banks_ready && !rst) ? winner : {CLIENTS{1'b0}};

endmodule
