module dbf_spm_wr_arb_formal #(
    parameter int CLIENTS   = 3,
    parameter int LANES     = 2,
    parameter int AGE_LIMIT = 2
) (
    input logic                     clk,
    input logic                     rst,
    input logic [      CLIENTS-1:0] req_valid,
    input logic [      CLIENTS-1:0] req_affine,
    input logic [CLIENTS*LANES-1:0] req_mask,
    input logic [        LANES-1:0] bank_ready
);

  localparam int WAIT_BOUND = AGE_LIMIT + CLIENTS - 1;
  localparam int WAIT_W = $clog2(WAIT_BOUND + 2);

  logic [CLIENTS-1:0] grant;

  // banks each request claims
  logic [CLIENTS*LANES-1:0] req_banks;
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      req_banks[c*LANES+:LANES] = req_affine[c] ? '1 : req_mask[c*LANES+:LANES];
    end
  end

  dbf_spm_wr_arb #(
      .CLIENTS  (CLIENTS),
      .LANES    (LANES),
      .AGE_LIMIT(AGE_LIMIT)
  ) dut (
      .clk       (clk),
      .rst       (rst),
      .req_valid (req_valid),
      .req_affine(req_affine),
      .req_mask  (req_mask),
      .bank_ready(bank_ready),
      .grant     (grant)
  );

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (rst);

  for (genvar i = 0; i < CLIENTS; i++) begin : g_client
    wire [LANES-1:0] banks = req_banks[i*LANES+:LANES];
    wire eligible = req_valid[i] && (banks & ~bank_ready) == '0;

    // cycles waited, and cycles waited with every bank awake
    logic [WAIT_W-1:0] wait_any;
    logic [WAIT_W-1:0] wait_ready;
    always_ff @(posedge clk) begin
      if (rst || !req_valid[i] || grant[i]) wait_any <= '0;
      else if (wait_any != WAIT_W'(AGE_LIMIT)) wait_any <= wait_any + 1'b1;
      if (rst || !eligible || grant[i]) wait_ready <= '0;
      else if (wait_ready != WAIT_W'(WAIT_BOUND + 1)) wait_ready <= wait_ready + 1'b1;
    end

    always_comb begin
      assert (!rst || !grant[i]);
      assert (!grant[i] || eligible);
      if (!rst) begin
        assert (dut.aged[i] == (wait_any == WAIT_W'(AGE_LIMIT)));
        assert (wait_ready <= WAIT_W'(WAIT_BOUND));
      end
    end

    // no two grants on one bank
    for (genvar j = i + 1; j < CLIENTS; j++) begin : g_pair
      always_comb begin
        assert (!(grant[i] && grant[j]) || (banks & req_banks[j*LANES+:LANES]) == '0);
      end
    end
  end

endmodule
