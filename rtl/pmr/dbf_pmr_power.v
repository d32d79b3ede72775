module dbf_pmr_power (
    input wire clk,
    input wire rst,

    input wire        soft_reset_request,
    input wire        fetch_enable,
    input wire        q_enable,
    input wire [31:0] q_timeout,
    input wire        cp_idle,
    input wire [ 1:0] axi_idle,
    input wire [ 1:0] shim_clear,

    input  wire qreqn,
    output wire qacceptn,
    output wire qdeny,
    output wire pwr_iso_req,
    output wire pwr_ret_req,
    output wire pwr_down_req,
    input  wire pwr_down_ack,

    output wire       compute_hold_next,
    output wire       retained_hold_next,
    output wire       cluster_clock_enable,
    output wire       cfg_fetch_enable,
    output wire       soft_reset_start,
    output wire       soft_reset_busy,
    output wire       compute_reset_status,
    output wire       compute_running,
    output wire       quiesced,
    output wire [2:0] pm_state
);

  // power states, numbered as PM_STATUS reports them
  localparam [2:0] PM_RUN = 3'd0;
  localparam [2:0] PM_DRAIN = 3'd1;
  localparam [2:0] PM_ACCEPTED = 3'd2;
  localparam [2:0] PM_OFF = 3'd3;
  localparam [2:0] PM_WAKE = 3'd4;
  localparam [2:0] PM_DENIED = 3'd5;

  // steps inside PM_ACCEPTED
  localparam [2:0] DOWN_ISO = 3'd0;
  localparam [2:0] DOWN_RET = 3'd1;
  localparam [2:0] DOWN_SWITCH = 3'd2;
  localparam [2:0] DOWN_WAIT = 3'd3;

  // steps inside PM_WAKE
  localparam [2:0] WAKE_SWITCH = 3'd0;
  localparam [2:0] WAKE_RESET = 3'd1;
  localparam [2:0] WAKE_RET = 3'd2;
  localparam [2:0] WAKE_ISO = 3'd3;
  localparam [2:0] WAKE_ACCEPT = 3'd4;

  // soft reset steps
  localparam [1:0] SOFT_IDLE = 2'd0;
  localparam [1:0] SOFT_RESET = 2'd1;
  localparam [1:0] SOFT_SHIMS = 2'd2;

  localparam RESET_CYCLES = 16;
  localparam RESET_COUNT_W = 5;
  localparam [RESET_COUNT_W-1:0] RESET_LAST = RESET_CYCLES - 1;

  // The command processor may have started a fetch in the cycle before it saw
  // fetch enable fall, so cp_idle is not trusted for the first cycles of a
  // drain.
  localparam [31:0] DRAIN_SETTLE = 32'd4;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [2:0] step_reg;
  reg [2:0] step_next;
  reg [31:0] drain_count_reg;
  reg [31:0] drain_count_next;
  reg [RESET_COUNT_W-1:0] wake_count_reg;
  reg [RESET_COUNT_W-1:0] wake_count_next;
  reg wake_rst_reg;
  reg wake_rst_next;
  reg wake_clear_reg;
  reg wake_clear_next;
  reg reset_wake_reg;
  reg reset_wake_next;
  reg qacceptn_reg;
  reg qacceptn_next;
  reg qdeny_reg;
  reg qdeny_next;
  reg iso_reg;
  reg iso_next;
  reg ret_reg;
  reg ret_next;
  reg down_reg;
  reg down_next;
  reg clock_enable_reg;
  reg clock_enable_next;
  reg fetch_enable_reg;

  reg [1:0] soft_state_reg;
  reg [1:0] soft_state_next;
  reg [RESET_COUNT_W-1:0] soft_count_reg;
  reg [RESET_COUNT_W-1:0] soft_count_next;
  reg soft_rst_reg;
  reg soft_rst_next;

  wire soft_busy = soft_state_reg != SOFT_IDLE;
  wire domain_up = (state_reg == PM_RUN) || (state_reg == PM_DRAIN) || (state_reg == PM_DENIED);
  wire soft_start = soft_reset_request && !soft_busy && domain_up;
  wire drained = cp_idle && (&axi_idle) && !soft_busy && !soft_start;

  // soft reset
  always @* begin
    soft_state_next = soft_state_reg;
    soft_count_next = soft_count_reg;
    soft_rst_next   = soft_rst_reg;

    case (soft_state_reg)
      SOFT_IDLE: begin
        if (soft_start) begin
          soft_state_next = SOFT_RESET;
          soft_count_next = {RESET_COUNT_W{1'b0}};
          soft_rst_next   = 1'b1;
        end
      end
      SOFT_RESET: begin
        soft_count_next = soft_count_reg + 1'b1;
        if (soft_count_reg == RESET_LAST) begin
          soft_state_next = SOFT_SHIMS;
          soft_rst_next   = 1'b0;
        end
      end
      SOFT_SHIMS: begin
        if (&shim_clear) begin
          soft_state_next = SOFT_IDLE;
        end
      end
      default: begin
        soft_state_next = SOFT_IDLE;
        soft_rst_next   = 1'b0;
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      soft_state_reg <= SOFT_IDLE;
      soft_count_reg <= {RESET_COUNT_W{1'b0}};
      soft_rst_reg   <= 1'b0;
    end else begin
      soft_state_reg <= soft_state_next;
      soft_count_reg <= soft_count_next;
      soft_rst_reg   <= soft_rst_next;
    end
  end

  // quiescence and power switch
  always @* begin
    state_next        = state_reg;
    step_next         = step_reg;
    drain_count_next  = drain_count_reg;
    wake_count_next   = wake_count_reg;
    wake_rst_next     = wake_rst_reg;
    wake_clear_next   = wake_clear_reg;
    reset_wake_next   = reset_wake_reg;
    qacceptn_next     = qacceptn_reg;
    qdeny_next        = qdeny_reg;
    iso_next          = iso_reg;
    ret_next          = ret_reg;
    down_next         = down_reg;
    clock_enable_next = clock_enable_reg;

    case (state_reg)
      PM_RUN: begin
        if (!qreqn) begin
          if (q_enable) begin
            state_next       = PM_DRAIN;
            drain_count_next = 32'd0;
          end else begin
            state_next = PM_DENIED;
            qdeny_next = 1'b1;
          end
        end
      end

      PM_DRAIN: begin
        if (drain_count_reg != 32'hffffffff) begin
          drain_count_next = drain_count_reg + 1'b1;
        end
        if (drained && drain_count_reg >= DRAIN_SETTLE) begin
          state_next        = PM_ACCEPTED;
          step_next         = DOWN_ISO;
          qacceptn_next     = 1'b0;
          clock_enable_next = 1'b0;
        end else if (drain_count_reg >= q_timeout && drain_count_reg >= DRAIN_SETTLE) begin
          state_next = PM_DENIED;
          qdeny_next = 1'b1;
        end
      end

      PM_DENIED: begin
        if (qreqn) begin
          state_next = PM_RUN;
          qdeny_next = 1'b0;
        end
      end

      // The switch handshake is four-phase, so a request raised here is
      // always acknowledged before the wake-up may drop it.
      PM_ACCEPTED: begin
        case (step_reg)
          DOWN_ISO: begin
            iso_next          = 1'b1;
            step_next         = DOWN_RET;
            clock_enable_next = 1'b0;
          end
          DOWN_RET: begin
            ret_next  = 1'b1;
            step_next = DOWN_SWITCH;
          end
          DOWN_SWITCH: begin
            down_next = 1'b1;
            step_next = DOWN_WAIT;
          end
          default: begin
            if (pwr_down_ack) begin
              state_next = PM_OFF;
            end
          end
        endcase
      end

      PM_OFF: begin
        if (qreqn) begin
          state_next = PM_WAKE;
          step_next  = WAKE_SWITCH;
          down_next  = 1'b0;
        end
      end

      // The compute reset is synchronous, so the cluster clock runs while it
      // is applied, behind isolation.
      PM_WAKE: begin
        case (step_reg)
          WAKE_SWITCH: begin
            clock_enable_next = 1'b0;
            if (!pwr_down_ack) begin
              step_next         = WAKE_RESET;
              wake_count_next   = {RESET_COUNT_W{1'b0}};
              wake_rst_next     = 1'b1;
              wake_clear_next   = reset_wake_reg;
              clock_enable_next = 1'b1;
            end
          end
          WAKE_RESET: begin
            wake_count_next = wake_count_reg + 1'b1;
            if (wake_count_reg == RESET_LAST) begin
              step_next       = WAKE_RET;
              wake_rst_next   = 1'b0;
              wake_clear_next = 1'b0;
            end
          end
          WAKE_RET: begin
            ret_next  = 1'b0;
            step_next = WAKE_ISO;
          end
          WAKE_ISO: begin
            iso_next  = 1'b0;
            step_next = WAKE_ACCEPT;
          end
          // After a cluster reset qreqn may still be low, and the accept
          // must not rise then, so the domain is taken down again instead.
          default: begin
            reset_wake_next = 1'b0;
            if (qreqn) begin
              qacceptn_next = 1'b1;
              state_next    = PM_RUN;
            end else begin
              state_next        = PM_ACCEPTED;
              step_next         = DOWN_ISO;
              clock_enable_next = 1'b0;
            end
          end
        endcase
      end

      default: begin
        state_next = PM_RUN;
      end
    endcase
  end

  // A reset that meets the switch still off leaves the sequencer waking, and
  // that power-up reset also clears the retained state. The gate is open
  // through the reset so that power returning in its last cycle still gets the
  // domain reset. The synchronizer's two-cycle minimum catches an acknowledge
  // that rises just after the reset withdrew pwr_down_req.
  //
  // The Q-channel controller is not reset with the cluster, so qacceptn takes
  // the level of qreqn at every edge of the reset. A request held low across
  // the reset is thereby accepted, and the domain is taken down after it.
  // qacceptn stays low at the edge that withdraws pwr_down_req, because the
  // switch may still acknowledge it in the next cycle and the accept would
  // then have to fall again with qreqn high.
  always @(posedge clk) begin
    if (rst) begin
      state_reg        <= pwr_down_ack ? PM_WAKE : (qreqn ? PM_RUN : PM_ACCEPTED);
      step_reg         <= pwr_down_ack ? WAKE_SWITCH : DOWN_ISO;
      drain_count_reg  <= 32'd0;
      wake_count_reg   <= {RESET_COUNT_W{1'b0}};
      wake_rst_reg     <= 1'b0;
      wake_clear_reg   <= 1'b0;
      reset_wake_reg   <= pwr_down_ack;
      qacceptn_reg     <= qreqn && !pwr_down_ack && !down_reg;
      qdeny_reg        <= 1'b0;
      iso_reg          <= pwr_down_ack;
      ret_reg          <= pwr_down_ack;
      down_reg         <= 1'b0;
      clock_enable_reg <= 1'b1;
      fetch_enable_reg <= 1'b0;
    end else begin
      state_reg        <= state_next;
      step_reg         <= step_next;
      drain_count_reg  <= drain_count_next;
      wake_count_reg   <= wake_count_next;
      wake_rst_reg     <= wake_rst_next;
      wake_clear_reg   <= wake_clear_next;
      reset_wake_reg   <= reset_wake_next;
      qacceptn_reg     <= qacceptn_next;
      qdeny_reg        <= qdeny_next;
      iso_reg          <= iso_next;
      ret_reg          <= ret_next;
      down_reg         <= down_next;
      clock_enable_reg <= clock_enable_next;
      fetch_enable_reg <= fetch_enable && ((state_next == PM_RUN) || (state_next == PM_DENIED));
    end
  end

  // The domain resets are the cluster reset or these registers, and they are
  // driven from copies in the reset synchronizer. Each copy loads the next
  // state below, so it follows both registers without a cycle of delay and
  // both domains leave the cluster reset in the same cycle.
  assign compute_hold_next = !rst && (soft_rst_next || wake_rst_next);
  assign retained_hold_next = !rst && (soft_rst_next || wake_clear_next);

  assign qacceptn = qacceptn_reg;
  assign qdeny = qdeny_reg;
  assign pwr_iso_req = iso_reg;
  assign pwr_ret_req = ret_reg;
  assign pwr_down_req = down_reg;
  assign cluster_clock_enable = clock_enable_reg;
  assign cfg_fetch_enable = fetch_enable_reg;
  assign soft_reset_start = soft_start;
  assign soft_reset_busy = soft_busy;
  assign compute_reset_status = soft_busy || wake_rst_reg;
  assign compute_running = clock_enable_reg && !compute_reset_status && domain_up;
  assign quiesced = !qacceptn_reg;
  assign pm_state = state_reg;

endmodule
