module dbf_tcu_const (
    input wire clk,
    input wire rst,

    input wire        start,
    input wire [31:0] q,

    output wire        result_valid,
    output wire [31:0] q_inv_neg,
    output wire [31:0] r2,
    output wire [31:0] mu,
    output wire [ 4:0] valuation
);

  // Newton-Hensel phases
  localparam [1:0] NEWTON_IDLE = 2'd0;
  localparam [1:0] NEWTON_PRODUCT = 2'd1;
  localparam [1:0] NEWTON_UPDATE = 2'd2;
  localparam [1:0] NEWTON_DONE = 2'd3;

  // -q^-1 is right to 3 bits at the start and doubles per iteration, so four
  // iterations reach 32 bits
  localparam [1:0] NEWTON_LAST = 2'd3;

  // 2^64 mod q by doubling from 1
  localparam [5:0] R2_LAST = 6'd63;

  reg  [31:0] q_reg;
  reg  [ 1:0] newton_phase_reg;
  reg  [ 1:0] newton_iter_reg;
  reg         issue_reg;
  reg  [31:0] y_reg;
  reg  [31:0] u_reg;
  reg         r2_busy_reg;
  reg  [ 5:0] r2_count_reg;
  reg  [31:0] r2_reg;
  reg  [ 4:0] valuation_reg;
  reg         valuation_pending_reg;

  wire        mul_valid;
  wire [31:0] mul_p;

  // y <- y (2 + q y) keeps y = -q^-1 mod 2^(3 2^k)
  wire        update_phase = newton_phase_reg == NEWTON_UPDATE;
  wire [31:0] mul_a = update_phase ? y_reg : q_reg;
  wire [31:0] mul_b = update_phase ? u_reg : y_reg;

  dbf_tcu_mul_lo u_mul (
      .clk      (clk),
      .rst      (rst),
      .in_valid (issue_reg),
      .a        (mul_a),
      .b        (mul_b),
      .out_valid(mul_valid),
      .p        (mul_p)
  );

  always @(posedge clk) begin
    if (rst) begin
      newton_phase_reg <= NEWTON_IDLE;
      newton_iter_reg  <= 2'd0;
      issue_reg        <= 1'b0;
    end else begin
      issue_reg <= 1'b0;
      if (start) begin
        newton_phase_reg <= NEWTON_PRODUCT;
        newton_iter_reg  <= 2'd0;
        issue_reg        <= 1'b1;
      end else if (mul_valid) begin
        case (newton_phase_reg)
          NEWTON_PRODUCT: begin
            newton_phase_reg <= NEWTON_UPDATE;
            issue_reg        <= 1'b1;
          end
          NEWTON_UPDATE: begin
            newton_iter_reg <= newton_iter_reg + 1'b1;
            if (newton_iter_reg == NEWTON_LAST) begin
              newton_phase_reg <= NEWTON_DONE;
            end else begin
              newton_phase_reg <= NEWTON_PRODUCT;
              issue_reg        <= 1'b1;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      q_reg <= q;
      y_reg <= ~q + 1'b1;
    end else if (mul_valid && newton_phase_reg == NEWTON_PRODUCT) begin
      u_reg <= mul_p + 32'd2;
    end else if (mul_valid && newton_phase_reg == NEWTON_UPDATE) begin
      y_reg <= mul_p;
    end
  end

  // R^2 mod q, one doubling per cycle
  wire [31:0] r2_double = {r2_reg[30:0], 1'b0};
  wire [32:0] r2_trial = {1'b0, r2_double} - {1'b0, q_reg};
  wire        r2_carry = !r2_trial[32];

  always @(posedge clk) begin
    if (rst) begin
      r2_busy_reg  <= 1'b0;
      r2_count_reg <= 6'd0;
    end else begin
      if (start) begin
        r2_busy_reg  <= 1'b1;
        r2_count_reg <= 6'd0;
      end else if (r2_busy_reg) begin
        r2_count_reg <= r2_count_reg + 1'b1;
        if (r2_count_reg == R2_LAST) begin
          r2_busy_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      r2_reg <= 32'd1;
    end else if (r2_busy_reg) begin
      r2_reg <= r2_trial[32] ? r2_double : r2_trial[31:0];
    end
  end

  // Barrett constant floor(2^(n + 32) / q) for q of n bits
  //
  // The carries of the doubling are the quotient bits of 2^k / q. They are
  // clear up to k = n - 1, and the shift stops when the first set one reaches
  // bit 32 at step n + 32, never later than step 63. Bit 32 is not stored.
  reg [32:0] mu_reg;

  always @(posedge clk) begin
    if (start) begin
      mu_reg <= 33'd0;
    end else if (r2_busy_reg && !mu_reg[32]) begin
      mu_reg <= {mu_reg[31:0], r2_carry};
    end
  end

  // 2-adic valuation of q - 1, taken from the bits of q above bit 0
  integer i;

  reg [4:0] trailing;

  always @* begin
    trailing = 5'd0;
    for (i = 30; i >= 1; i = i - 1) begin
      if (q_reg[i]) begin
        trailing = i[4:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valuation_pending_reg <= 1'b0;
    end else begin
      valuation_pending_reg <= start;
    end
  end

  always @(posedge clk) begin
    if (valuation_pending_reg) begin
      valuation_reg <= trailing;
    end
  end

  assign result_valid = (newton_phase_reg == NEWTON_DONE) && !r2_busy_reg && !start
      && !valuation_pending_reg;
  assign q_inv_neg = y_reg;
  assign r2 = r2_reg;
  assign mu = mu_reg[31:0];
  assign valuation = valuation_reg;

endmodule
