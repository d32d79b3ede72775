module dbf_spm_sleep #(
    parameter LANES = 256,
    parameter IDLE_CYCLES = 1024,
    parameter WAKE_CYCLES = 4
) (
    input  wire             clk,
    input  wire             rst,
    input  wire [LANES-1:0] bank_enable,
    input  wire [LANES-1:0] bank_claim,
    input  wire [LANES-1:0] bank_wanted,
    input  wire [LANES-1:0] bank_wake,
    output wire [LANES-1:0] bank_ready,
    output wire [LANES-1:0] bank_asleep
);

  localparam IDLE_W = $clog2(IDLE_CYCLES);
  localparam WAKE_W = $clog2(WAKE_CYCLES + 1);
  localparam integer IDLE_LAST = IDLE_CYCLES - 1;
  localparam integer WAKE_START = WAKE_CYCLES - 1;
  localparam [WAKE_W-1:0] WAKE_LAST = 1;

  // every input is registered one cycle earlier, so each bank keeps its state
  // one cycle behind and drives asleep from the next state
  genvar b;
  generate
    for (b = 0; b < LANES; b = b + 1) begin : g_bank
      reg  [IDLE_W-1:0] idle_reg;
      reg  [IDLE_W-1:0] idle_next;
      reg               asleep_reg;
      reg               asleep_next;
      reg  [WAKE_W-1:0] wake_count_reg;
      reg  [WAKE_W-1:0] wake_count_next;
      reg               ready_reg;

      wire              waking = (wake_count_reg != {WAKE_W{1'b0}});
      wire              wake_start = bank_wake[b] || bank_wanted[b] || !bank_enable[b];
      wire              busy = bank_claim[b] || bank_wake[b] || !bank_enable[b];

      always @(*) begin
        idle_next       = idle_reg;
        asleep_next     = asleep_reg;
        wake_count_next = wake_count_reg;
        if (asleep_reg) begin
          if (wake_start) begin
            asleep_next     = 1'b0;
            wake_count_next = WAKE_START[WAKE_W-1:0];
          end
        end else if (waking) begin
          wake_count_next = wake_count_reg - 1'b1;
        end else if (busy) begin
          idle_next = {IDLE_W{1'b0}};
        end else if (idle_reg == IDLE_LAST[IDLE_W-1:0]) begin
          idle_next   = {IDLE_W{1'b0}};
          asleep_next = 1'b1;
        end else begin
          idle_next = idle_reg + 1'b1;
        end
      end

      // Ready is registered and cannot see the grants or wakes of its own
      // cycle, so it drops for one cycle after the last idle cycle even when
      // that cycle claims the bank. The claim still keeps the bank awake.
      wire ready_next = !asleep_next && ((wake_count_next == WAKE_LAST) ||
          ((wake_count_next == {WAKE_W{1'b0}}) && (idle_next != IDLE_LAST[IDLE_W-1:0])));

      always @(posedge clk) begin
        if (rst) begin
          idle_reg       <= {IDLE_W{1'b0}};
          asleep_reg     <= 1'b0;
          wake_count_reg <= {WAKE_W{1'b0}};
          ready_reg      <= 1'b1;
        end else begin
          idle_reg       <= idle_next;
          asleep_reg     <= asleep_next;
          wake_count_reg <= wake_count_next;
          ready_reg      <= ready_next;
        end
      end

      assign bank_ready[b]  = ready_reg;
      assign bank_asleep[b] = asleep_next;
    end
  endgenerate

endmodule
