`include "dbf_defs.vh"

module dbf_mem_pending #(
    parameter LANES = `DBF_LANES_FULL,
    parameter WINDOW_DEPTH = `DBF_WINDOW_DEPTH_FULL
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     s_preview_valid,
    input  wire [  `DBF_SLOT_W-1:0] s_preview_slot,
    input  wire [ `DBF_INSTR_W-1:0] s_preview_instr,
    input  wire                     s_take_valid,
    input  wire [  `DBF_SLOT_W-1:0] s_take_slot,
    output wire [`DBF_STATUS_W-1:0] m_take_status,
    input  wire                     s_fail_valid,
    input  wire [  `DBF_ADDR_W-1:0] s_fail_start,
    input  wire [  `DBF_ADDR_W-1:0] s_fail_end,
    input  wire [`DBF_STATUS_W-1:0] s_fail_status,
    output wire                     m_busy
);

  localparam W = WINDOW_DEPTH;
  localparam ADDR_W = `DBF_ADDR_W;
  localparam SLOT_W = `DBF_SLOT_W;
  localparam STATUS_W = `DBF_STATUS_W;
  localparam STAGES = 5;
  localparam LEAD = 1;
  localparam COPIES = (W + 15) / 16;
  localparam FAIL_W = 2 * ADDR_W + STATUS_W;
  localparam [2:0] FAIL_CYCLES = STAGES + LEAD;

  integer                   i;

  // range of a previewed load, as the intake forms it
  wire    [  `DBF_OP_W-1:0] opcode = s_preview_instr[`DBF_F_OPCODE];
  wire    [           31:0] imm = s_preview_instr[`DBF_F_IMM];

  reg                       q1_two_d_reg;
  reg                       q1_mod_reg;
  reg     [     ADDR_W-1:0] q1_addr_reg;
  reg     [`DBF_LOGN_W-1:0] q1_logn_reg;
  reg     [           15:0] q1_rows_less_reg;
  reg     [           31:0] q1_aux_reg;

  always @(posedge clk) begin
    q1_two_d_reg     <= (opcode == `DBF_OP_LOAD2D);
    q1_mod_reg       <= (opcode == `DBF_OP_MODLOAD);
    q1_addr_reg      <= s_preview_instr[`DBF_F_ADDR];
    q1_logn_reg      <= s_preview_instr[`DBF_F_LOGN];
    q1_rows_less_reg <= imm[15:0] - 16'd1;
    q1_aux_reg       <= s_preview_instr[`DBF_F_AUX];
  end

  wire [ADDR_W-1:0] range_start;
  wire [ADDR_W-1:0] range_end;

  dbf_mem_range #(
      .LANES (LANES),
      .STEP_W(32)
  ) u_range (
      .clk        (clk),
      .s_two_d    (q1_two_d_reg),
      .s_mod      (q1_mod_reg),
      .s_addr     (q1_addr_reg),
      .s_logn     (q1_logn_reg),
      .s_rows_less(q1_rows_less_reg),
      .s_aux      (q1_aux_reg),
      .m_start    (range_start),
      .m_end      (range_end)
  );

  // A preview in flight is dropped when its slot is taken or previewed again, so a pending
  // bit always belongs to a load that has not been taken.
  reg [STAGES-1:0] stage_valid_reg;
  reg [SLOT_W-1:0] stage_slot_reg[0:STAGES-1];
  reg [STAGES-1:0] stage_drop;
  wire fresh_take = s_take_valid && s_preview_valid && (s_take_slot == s_preview_slot);
  wire preview_kept = s_preview_valid && !fresh_take;

  always @(*) begin
    for (i = 0; i < STAGES; i = i + 1) begin
      stage_drop[i] = (s_take_valid && (stage_slot_reg[i] == s_take_slot))
          || (s_preview_valid && (stage_slot_reg[i] == s_preview_slot));
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg <= {STAGES{1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[STAGES-2:0] & ~stage_drop[STAGES-2:0], preview_kept};
    end
  end

  always @(posedge clk) begin
    stage_slot_reg[0] <= s_preview_slot;
    for (i = 1; i < STAGES; i = i + 1) begin
      stage_slot_reg[i] <= stage_slot_reg[i-1];
    end
  end

  wire                     arrive = stage_valid_reg[STAGES-1] && !stage_drop[STAGES-1];
  wire [       SLOT_W-1:0] arrive_slot = stage_slot_reg[STAGES-1];

  // A preview reaches this port a cycle after its window entry. The failed store is therefore
  // held for the stages and that cycle, so that every load that entered the window no later
  // than its report arrives while the store is still held. Its range and status are loaded in
  // the report cycle and kept until the next failed report, since the done registers they come
  // from change at the next retire. The controller holds a second failed store back until
  // this count has run out.
  reg  [              2:0] fail_count_reg;
  wire [COPIES*FAIL_W-1:0] fail_copy;
  wire [       COPIES-1:0] fail_first_copy;
  // every copy holds the same value, so the first one feeds the hold
  wire [       FAIL_W-1:0] fail_next = s_fail_valid ? {s_fail_status, s_fail_end, s_fail_start}
      : fail_copy[0+:FAIL_W];

  always @(posedge clk) begin
    if (rst) begin
      fail_count_reg <= 3'd0;
    end else if (s_fail_valid) begin
      fail_count_reg <= FAIL_CYCLES;
    end else if (fail_count_reg != 3'd0) begin
      fail_count_reg <= fail_count_reg - 3'd1;
    end
  end

  dbf_copy_reg #(
      .WIDTH (FAIL_W),
      .COPIES(COPIES),
      .RESET (0)
  ) u_fail_copy (
      .clk(clk),
      .rst(rst),
      .d  (fail_next),
      .q  (fail_copy)
  );

  dbf_copy_reg #(
      .WIDTH (1),
      .COPIES(COPIES),
      .RESET (1)
  ) u_first_copy (
      .clk(clk),
      .rst(rst),
      .d  (s_fail_valid),
      .q  (fail_first_copy)
  );

  wire [ADDR_W-1:0] arrive_fail_start = fail_copy[0+:ADDR_W];
  wire [ADDR_W-1:0] arrive_fail_end = fail_copy[ADDR_W+:ADDR_W];
  wire [STATUS_W-1:0] arrive_fail_status = fail_copy[2*ADDR_W+:STATUS_W];
  wire arrive_marked = (fail_count_reg != 3'd0) && (range_start < arrive_fail_end)
      && (arrive_fail_start < range_end);

  // slot table
  reg [W-1:0] pending_reg;
  reg [W-1:0] marked_reg;
  reg [STATUS_W-1:0] status_reg[0:W-1];
  reg [ADDR_W-1:0] start_reg[0:W-1];
  reg [ADDR_W-1:0] end_reg[0:W-1];
  reg [W-1:0] hit;

  always @(*) begin
    for (i = 0; i < W; i = i + 1) begin
      hit[i] = fail_first_copy[i/16] && pending_reg[i] && !marked_reg[i]
          && (start_reg[i] < fail_copy[(i/16)*FAIL_W+ADDR_W+:ADDR_W])
          && (fail_copy[(i/16)*FAIL_W+:ADDR_W] < end_reg[i]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= {W{1'b0}};
      marked_reg  <= {W{1'b0}};
    end else begin
      for (i = 0; i < W; i = i + 1) begin
        if (s_preview_valid && (s_preview_slot == i[SLOT_W-1:0])) begin
          pending_reg[i] <= 1'b0;
          marked_reg[i]  <= 1'b0;
        end else if (arrive && (arrive_slot == i[SLOT_W-1:0])) begin
          pending_reg[i] <= 1'b1;
          marked_reg[i]  <= arrive_marked;
        end else if (s_take_valid && (s_take_slot == i[SLOT_W-1:0])) begin
          pending_reg[i] <= 1'b0;
        end else if (hit[i]) begin
          marked_reg[i] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < W; i = i + 1) begin
      if (arrive && (arrive_slot == i[SLOT_W-1:0])) begin
        start_reg[i]  <= range_start;
        end_reg[i]    <= range_end;
        status_reg[i] <= arrive_fail_status;
      end else if (hit[i]) begin
        status_reg[i] <= fail_copy[(i/16)*FAIL_W+2*ADDR_W+:STATUS_W];
      end
    end
  end

  // A load taken in the cycle of its own preview entered the window after any report whose
  // marks could still be pending, so the slot's older mark does not apply to it.
  assign m_take_status = (marked_reg[s_take_slot] && !fresh_take) ? status_reg[s_take_slot]
      : `DBF_ST_OK;
  assign m_busy = (fail_count_reg != 3'd0);

  wire unused_pending = &{s_preview_instr[127:37], s_preview_instr[31:8], imm[31:16]};

endmodule
