module dbf_spm_wr_arb #(
    parameter CLIENTS = 8,
    parameter LANES = 256,
    parameter AGE_LIMIT = 64
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire [      CLIENTS-1:0] req_valid,
    input  wire [      CLIENTS-1:0] req_affine,
    input  wire [CLIENTS*LANES-1:0] req_mask,
    input  wire [        LANES-1:0] bank_ready,
    output wire [      CLIENTS-1:0] grant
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

  // requests whose banks are all awake, where an affine request claims every bank
  wire [CLIENTS-1:0] eligible;
  wire [CLIENTS-1:0] claims_any;

  // pairwise bank overlap, row i column j
  wire [CLIENTS*CLIENTS-1:0] overlap;

  genvar i;
  genvar j;
  generate
    for (i = 0; i < CLIENTS; i = i + 1) begin : g_request
      wire [LANES-1:0] mask = req_mask[i*LANES+:LANES];
      wire             masked_ready = ((mask & ~bank_ready) == {LANES{1'b0}});

      assign claims_any[i] = req_affine[i] || (|mask);
      assign eligible[i]   = req_valid[i] && !rst && (req_affine[i] ? (&bank_ready) : masked_ready);

      for (j = 0; j < CLIENTS; j = j + 1) begin : g_other
        if (j < i) begin : g_compare
          assign overlap[i*CLIENTS+j] = (req_affine[i] && claims_any[j]) ||
              (req_affine[j] && claims_any[i]) || (|(mask & req_mask[j*LANES+:LANES]));
        end else if (j == i) begin : g_self
          assign overlap[i*CLIENTS+j] = claims_any[i];
        end else begin : g_mirror
          assign overlap[i*CLIENTS+j] = overlap[j*CLIENTS+i];
        end
      end
    end
  endgenerate

  // aged requests first, then the rest, each pass in rank order
  reg     [CLIENTS-1:0] grant_aged;
  reg     [CLIENTS-1:0] grant_fresh;
  reg                   blocked;
  integer               m;
  integer               n;

  always @(*) begin
    grant_aged = {CLIENTS{1'b0}};
    for (m = 0; m < CLIENTS; m = m + 1) begin
      blocked = 1'b0;
      for (n = 0; n < m; n = n + 1) begin
        blocked = blocked | (grant_aged[n] & overlap[m*CLIENTS+n]);
      end
      grant_aged[m] = eligible[m] & aged[m] & ~blocked;
    end

    grant_fresh = {CLIENTS{1'b0}};
    for (m = 0; m < CLIENTS; m = m + 1) begin
      blocked = 1'b0;
      for (n = 0; n < CLIENTS; n = n + 1) begin
        blocked = blocked | (grant_aged[n] & overlap[m*CLIENTS+n]);
        if (n < m) begin
          blocked = blocked | (grant_fresh[n] & overlap[m*CLIENTS+n]);
        end
      end
      grant_fresh[m] = eligible[m] & ~aged[m] & ~blocked;
    end
  end

  assign grant = grant_aged | grant_fresh;

endmodule
