`include "dbf_defs.vh"

module dbf_mem_ctrl #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter WINDOW_DEPTH = `DBF_WINDOW_DEPTH_FULL,
    parameter INSTR_DEPTH = 8,
    parameter INSTR_W = 3,
    parameter ROW_W = $clog2(BANK_DEPTH),
    parameter BEATS_PER_ROW = `DBF_WORD_W * LANES / `DBF_AXI_DATA_W
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        s_issue_valid,
    output wire                        s_issue_ready,
    input  wire [    `DBF_INSTR_W-1:0] s_issue_instr,
    input  wire [     `DBF_SLOT_W-1:0] s_issue_slot,
    input  wire                        s_preview_valid,
    input  wire [     `DBF_SLOT_W-1:0] s_preview_slot,
    input  wire [    `DBF_INSTR_W-1:0] s_preview_instr,
    output wire                        m_done_valid,
    input  wire                        m_done_ready,
    output wire [     `DBF_SLOT_W-1:0] m_done_slot,
    output wire [   `DBF_STATUS_W-1:0] m_done_status,
    output wire [                 1:0] m_rdesc_valid,
    input  wire [                 1:0] m_rdesc_ready,
    output wire [     `DBF_ADDR_W-1:0] m_rdesc_addr,
    output wire [                 3:0] m_rdesc_len,
    output wire [           ROW_W-1:0] m_rdesc_row,
    output wire [         INSTR_W-1:0] m_rdesc_instr,
    output wire [                 1:0] m_wdesc_valid,
    input  wire [                 1:0] m_wdesc_ready,
    output wire [     `DBF_ADDR_W-1:0] m_wdesc_addr,
    output wire [                 3:0] m_wdesc_len,
    output wire [           ROW_W-1:0] m_wdesc_row,
    output wire [         INSTR_W-1:0] m_wdesc_instr,
    input  wire [                 3:0] s_burst_done,
    input  wire [       4*INSTR_W-1:0] s_burst_instr,
    input  wire [                 3:0] s_error,
    input  wire [       4*INSTR_W-1:0] s_error_instr,
    input  wire [                 7:0] s_error_resp,
    output wire                        m_rec_valid,
    input  wire                        m_rec_ready,
    output wire [     `DBF_ADDR_W-1:0] m_rec_addr,
    input  wire                        s_rec_valid,
    input  wire [ `DBF_AXI_DATA_W-1:0] s_rec_data,
    input  wire [                 1:0] s_rec_resp,
    output wire                        m_mod_valid,
    input  wire                        m_mod_ready,
    output wire [`DBF_MOD_INDEX_W-1:0] m_mod_index,
    output wire [     `DBF_WORD_W-1:0] m_mod_q,
    output wire [     `DBF_WORD_W-1:0] m_mod_root,
    output wire [     `DBF_WORD_W-1:0] m_mod_root_inv,
    input  wire                        s_mod_done,
    input  wire [   `DBF_STATUS_W-1:0] s_mod_status
);

  localparam ADDR_W = `DBF_ADDR_W;
  localparam SLOT_W = `DBF_SLOT_W;
  localparam STATUS_W = `DBF_STATUS_W;
  localparam MOD_W = `DBF_MOD_INDEX_W;
  localparam WORD_W = `DBF_WORD_W;
  localparam LOG_L = $clog2(LANES);
  localparam LOG_BPR = $clog2(BEATS_PER_ROW);
  localparam COUNT_W = 17;
  localparam STEP_W = 32;
  localparam ROW_STEP_W = 5;
  localparam RESERVE_W = $clog2(INSTR_DEPTH + 1);
  localparam [ROW_STEP_W-1:0] ROWS_PER_BURST = `DBF_AXI_BURST_BEATS >> LOG_BPR;
  localparam integer ROW_LAST = BEATS_PER_ROW - 1;
  localparam [3:0] ROW_LEN = ROW_LAST[3:0];
  localparam ADDRS_W = INSTR_DEPTH * ADDR_W;
  localparam [2:0] MOD_IDLE = 3'd0;
  localparam [2:0] MOD_READ = 3'd1;
  localparam [2:0] MOD_WAIT = 3'd2;
  localparam [2:0] MOD_CHECK = 3'd3;
  localparam [2:0] MOD_SEND = 3'd4;
  localparam [2:0] MOD_TABLE = 3'd5;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // Intake takes one instruction a cycle and reserves a table entry at accept. Each stream has
  // INSTR_DEPTH entries and at most INSTR_DEPTH are held in all, so a stream never runs out
  // of entries while the other one is held up.
  reg  [RESERVE_W-1:0] reserved_reg;
  reg                  intake_hold_reg;
  wire                 retire;
  wire                 failed_store_waits;
  wire                 failed_report_waits;
  wire                 marks_busy;
  wire                 issue_fire = s_issue_valid && s_issue_ready;

  assign s_issue_ready = !rst && !intake_hold_reg && !marks_busy
      && (reserved_reg < INSTR_DEPTH[RESERVE_W-1:0]);

  // A failed store retires only with the intake empty (below), and its report may then wait
  // for the done port. Intake pauses until the report is taken and the loads that entered the
  // window before it are marked, because a load taken in that span would meet the store neither
  // in the table nor in its mark.
  always @(posedge clk) begin
    if (rst) begin
      reserved_reg    <= {RESERVE_W{1'b0}};
      intake_hold_reg <= 1'b0;
    end else begin
      reserved_reg <= reserved_reg + {{(RESERVE_W - 1) {1'b0}}, issue_fire}
          - {{(RESERVE_W - 1) {1'b0}}, retire};
      intake_hold_reg <= failed_store_waits || failed_report_waits;
    end
  end

  wire [    `DBF_OP_W-1:0] opcode = s_issue_instr[`DBF_F_OPCODE];
  wire                     op_store = (opcode == `DBF_OP_STORE) || (opcode == `DBF_OP_STORE2D);
  wire                     op_two_d = (opcode == `DBF_OP_LOAD2D) || (opcode == `DBF_OP_STORE2D);
  wire                     op_mod = (opcode == `DBF_OP_MODLOAD);
  wire [             31:0] imm = s_issue_instr[`DBF_F_IMM];

  // stage 1: fields
  reg                      p1_valid_reg;
  reg                      p1_store_reg;
  reg                      p1_two_d_reg;
  reg                      p1_mod_reg;
  reg  [       ADDR_W-1:0] p1_addr_reg;
  reg  [       SLOT_W-1:0] p1_slot_reg;
  reg  [        MOD_W-1:0] p1_mod_index_reg;
  reg  [  `DBF_LOGN_W-1:0] p1_logn_reg;
  reg  [             15:0] p1_rows_reg;
  reg  [             15:0] p1_rows_less_reg;
  reg  [       STEP_W-1:0] p1_aux_reg;
  reg  [   `DBF_BUF_W-1:0] p1_buffer_reg;
  reg  [`DBF_STATUS_W-1:0] p1_status_reg;
  wire [`DBF_STATUS_W-1:0] take_status;

  always @(posedge clk) begin
    if (issue_fire) begin
      p1_store_reg     <= op_store;
      p1_two_d_reg     <= op_two_d;
      p1_mod_reg       <= op_mod;
      p1_addr_reg      <= s_issue_instr[`DBF_F_ADDR];
      p1_slot_reg      <= s_issue_slot;
      p1_mod_index_reg <= s_issue_instr[`DBF_F_MOD];
      p1_logn_reg      <= s_issue_instr[`DBF_F_LOGN];
      p1_rows_reg      <= imm[15:0];
      p1_rows_less_reg <= imm[15:0] - 16'd1;
      p1_aux_reg       <= s_issue_instr[`DBF_F_AUX];
      p1_buffer_reg    <= op_store ? s_issue_instr[`DBF_F_SRC0] : s_issue_instr[`DBF_F_DST0];
      p1_status_reg    <= op_store ? `DBF_ST_OK : take_status;
    end
  end

  // stage 2: burst plan
  reg                         p2_store_reg;
  reg                         p2_two_d_reg;
  reg                         p2_mod_reg;
  reg  [          ADDR_W-1:0] p2_addr_reg;
  reg  [          SLOT_W-1:0] p2_slot_reg;
  reg  [           MOD_W-1:0] p2_mod_index_reg;
  reg  [           ROW_W-1:0] p2_row_reg;
  reg  [         COUNT_W-1:0] p2_count_reg;
  reg  [                 3:0] p2_len_reg;
  reg  [      ROW_STEP_W-1:0] p2_row_step_reg;
  reg  [          STEP_W-1:0] p2_addr_step_reg;
  reg  [        STATUS_W-1:0] p2_status_reg;

  wire [ROW_W+`DBF_BUF_W-1:0] first_row = {{ROW_W{1'b0}}, p1_buffer_reg} << (LOG_L - 3);
  wire                        p1_long = (p1_logn_reg >= 5'd8);
  wire [                 4:0] p1_shift_long = p1_logn_reg - 5'd8;
  wire [                 4:0] p1_shift_short = p1_logn_reg - 5'd4;
  reg  [         COUNT_W-1:0] p1_count;
  reg  [                 3:0] p1_len;

  always @(*) begin
    if (p1_mod_reg) begin
      p1_count = {{(COUNT_W - 1) {1'b0}}, 1'b1};
      p1_len   = 4'd0;
    end else if (p1_two_d_reg) begin
      p1_count = {1'b0, p1_rows_reg};
      p1_len   = ROW_LEN;
    end else if (p1_long) begin
      p1_count = {{(COUNT_W - 1) {1'b0}}, 1'b1} << p1_shift_long;
      p1_len   = 4'd15;
    end else begin
      p1_count = {{(COUNT_W - 1) {1'b0}}, 1'b1};
      p1_len   = (4'd1 << p1_shift_short[1:0]) - 4'd1;
    end
  end

  always @(posedge clk) begin
    p2_store_reg     <= p1_store_reg;
    p2_two_d_reg     <= p1_two_d_reg;
    p2_mod_reg       <= p1_mod_reg;
    p2_addr_reg      <= p1_addr_reg;
    p2_slot_reg      <= p1_slot_reg;
    p2_mod_index_reg <= p1_mod_index_reg;
    p2_row_reg       <= first_row[ROW_W-1:0];
    p2_count_reg     <= p1_count;
    p2_len_reg       <= p1_len;
    p2_row_step_reg  <= p1_two_d_reg ? {{(ROW_STEP_W - 1) {1'b0}}, 1'b1} : ROWS_PER_BURST;
    p2_addr_step_reg <= p1_two_d_reg ? p1_aux_reg : `DBF_LIMB_ALIGN_BYTES;
    p2_status_reg    <= p1_status_reg;
  end

  // stages 2 to 5: byte range
  wire [ADDR_W-1:0] range_start_unused;
  wire [ADDR_W-1:0] p5_end;

  dbf_mem_range #(
      .LANES (LANES),
      .STEP_W(STEP_W)
  ) u_range (
      .clk        (clk),
      .s_two_d    (p1_two_d_reg),
      .s_mod      (p1_mod_reg),
      .s_addr     (p1_addr_reg),
      .s_logn     (p1_logn_reg),
      .s_rows_less(p1_rows_less_reg),
      .s_aux      (p1_aux_reg),
      .m_start    (range_start_unused),
      .m_end      (p5_end)
  );

  localparam BUNDLE_W = 3 + ADDR_W + SLOT_W + MOD_W + ROW_W + COUNT_W + 4 + ROW_STEP_W + STEP_W
      + STATUS_W;
  reg [BUNDLE_W-1:0] p3_bundle_reg;
  reg [BUNDLE_W-1:0] p4_bundle_reg;
  reg [BUNDLE_W-1:0] p5_bundle_reg;
  reg [3:0] pipe_valid_reg;

  wire [BUNDLE_W-1:0] p2_bundle = {
    p2_store_reg,
    p2_two_d_reg,
    p2_mod_reg,
    p2_addr_reg,
    p2_slot_reg,
    p2_mod_index_reg,
    p2_row_reg,
    p2_count_reg,
    p2_len_reg,
    p2_row_step_reg,
    p2_addr_step_reg,
    p2_status_reg
  };

  wire n_store;
  wire n_two_d;
  wire n_mod;
  wire [ADDR_W-1:0] n_addr;
  wire [SLOT_W-1:0] n_slot;
  wire [MOD_W-1:0] n_mod_index;
  wire [ROW_W-1:0] n_row;
  wire [COUNT_W-1:0] n_count;
  wire [3:0] n_len;
  wire [ROW_STEP_W-1:0] n_row_step;
  wire [STEP_W-1:0] n_addr_step;
  wire [STATUS_W-1:0] n_status;

  assign {n_store, n_two_d, n_mod, n_addr, n_slot, n_mod_index, n_row, n_count, n_len, n_row_step,
          n_addr_step, n_status} = p5_bundle_reg;

  always @(posedge clk) begin
    p3_bundle_reg <= p2_bundle;
    p4_bundle_reg <= p3_bundle_reg;
    p5_bundle_reg <= p4_bundle_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      pipe_valid_reg <= 4'd0;
      p1_valid_reg   <= 1'b0;
    end else begin
      p1_valid_reg   <= issue_fire;
      pipe_valid_reg <= {pipe_valid_reg[2:0], p1_valid_reg};
    end
  end

  wire                   enter = pipe_valid_reg[3];

  wire                   intake_busy = issue_fire || p1_valid_reg || (pipe_valid_reg != 4'd0);

  // load and store streams
  wire [INSTR_DEPTH-1:0] load_valid;
  wire [    ADDRS_W-1:0] load_start;
  wire [    ADDRS_W-1:0] load_end;
  wire [INSTR_DEPTH-1:0] load_retire_mask;
  wire                   load_finished;
  wire [     SLOT_W-1:0] load_finished_slot;
  wire [   STATUS_W-1:0] load_finished_status;
  wire                   load_retire;
  wire [INSTR_DEPTH-1:0] store_valid;
  wire [    ADDRS_W-1:0] store_start;
  wire [    ADDRS_W-1:0] store_end;
  wire [INSTR_DEPTH-1:0] store_retire_mask;
  wire                   store_finished;
  wire [     SLOT_W-1:0] store_finished_slot;
  wire [   STATUS_W-1:0] store_finished_status;
  wire                   store_retire;
  wire [   STATUS_W-1:0] load_retire_status;
  wire [   STATUS_W-1:0] store_retire_status;
  wire                   mod_start;
  wire [    INSTR_W-1:0] mod_start_tag;
  wire [     ADDR_W-1:0] mod_start_addr;
  wire [      MOD_W-1:0] mod_start_index;
  reg  [            2:0] mod_state_reg;
  reg  [    INSTR_W-1:0] mod_instr_reg;
  reg                    mod_finish_reg;
  reg  [   STATUS_W-1:0] mod_status_reg;

  assign load_retire_status  = load_finished_status;
  assign store_retire_status = store_finished_status;

  dbf_mem_stream #(
      .STORE     (0),
      .DEPTH     (INSTR_DEPTH),
      .TAG_W     (INSTR_W),
      .ROW_W     (ROW_W),
      .COUNT_W   (COUNT_W),
      .STEP_W    (STEP_W),
      .ROW_STEP_W(ROW_STEP_W)
  ) u_load (
      .clk                  (clk),
      .rst                  (rst),
      .s_enter_valid        (enter && !n_store),
      .s_enter_status       (n_status),
      .s_enter_start        (n_addr),
      .s_enter_end          (p5_end),
      .s_enter_slot         (n_slot),
      .s_enter_mod          (n_mod),
      .s_enter_mod_index    (n_mod_index),
      .s_enter_row          (n_row),
      .s_enter_count        (n_count),
      .s_enter_len          (n_len),
      .s_enter_row_step     (n_row_step),
      .s_enter_addr_step    (n_addr_step),
      .m_entry_valid        (load_valid),
      .m_entry_start        (load_start),
      .m_entry_end          (load_end),
      .m_retire_mask        (load_retire_mask),
      .s_other_valid        (store_valid),
      .s_other_start        (store_start),
      .s_other_end          (store_end),
      .s_other_retire_mask  (store_retire_mask),
      .s_other_retire_status(store_retire_status),
      .m_desc_valid         (m_rdesc_valid),
      .m_desc_ready         (m_rdesc_ready),
      .m_desc_addr          (m_rdesc_addr),
      .m_desc_len           (m_rdesc_len),
      .m_desc_row           (m_rdesc_row),
      .m_desc_tag           (m_rdesc_instr),
      .m_mod_start          (mod_start),
      .m_mod_tag            (mod_start_tag),
      .m_mod_addr           (mod_start_addr),
      .m_mod_index          (mod_start_index),
      .s_mod_idle           (mod_state_reg == MOD_IDLE),
      .s_mod_finish         (mod_finish_reg),
      .s_mod_tag            (mod_instr_reg),
      .s_mod_status         (mod_status_reg),
      .s_burst_done         (s_burst_done[1:0]),
      .s_burst_tag          (s_burst_instr[0+:2*INSTR_W]),
      .s_error              (s_error[1:0]),
      .s_error_tag          (s_error_instr[0+:2*INSTR_W]),
      .s_error_resp         (s_error_resp[3:0]),
      .m_finished           (load_finished),
      .m_finished_slot      (load_finished_slot),
      .m_finished_status    (load_finished_status),
      .s_retire             (load_retire)
  );

  dbf_mem_stream #(
      .STORE     (1),
      .DEPTH     (INSTR_DEPTH),
      .TAG_W     (INSTR_W),
      .ROW_W     (ROW_W),
      .COUNT_W   (COUNT_W),
      .STEP_W    (STEP_W),
      .ROW_STEP_W(ROW_STEP_W)
  ) u_store (
      .clk                  (clk),
      .rst                  (rst),
      .s_enter_valid        (enter && n_store),
      .s_enter_status       (`DBF_ST_OK),
      .s_enter_start        (n_addr),
      .s_enter_end          (p5_end),
      .s_enter_slot         (n_slot),
      .s_enter_mod          (1'b0),
      .s_enter_mod_index    (n_mod_index),
      .s_enter_row          (n_row),
      .s_enter_count        (n_count),
      .s_enter_len          (n_len),
      .s_enter_row_step     (n_row_step),
      .s_enter_addr_step    (n_addr_step),
      .m_entry_valid        (store_valid),
      .m_entry_start        (store_start),
      .m_entry_end          (store_end),
      .m_retire_mask        (store_retire_mask),
      .s_other_valid        (load_valid),
      .s_other_start        (load_start),
      .s_other_end          (load_end),
      .s_other_retire_mask  (load_retire_mask),
      .s_other_retire_status(load_retire_status),
      .m_desc_valid         (m_wdesc_valid),
      .m_desc_ready         (m_wdesc_ready),
      .m_desc_addr          (m_wdesc_addr),
      .m_desc_len           (m_wdesc_len),
      .m_desc_row           (m_wdesc_row),
      .m_desc_tag           (m_wdesc_instr),
      .m_mod_start          (),
      .m_mod_tag            (),
      .m_mod_addr           (),
      .m_mod_index          (),
      .s_mod_idle           (1'b0),
      .s_mod_finish         (1'b0),
      .s_mod_tag            ({INSTR_W{1'b0}}),
      .s_mod_status         (`DBF_ST_OK),
      .s_burst_done         (s_burst_done[3:2]),
      .s_burst_tag          (s_burst_instr[2*INSTR_W+:2*INSTR_W]),
      .s_error              (s_error[3:2]),
      .s_error_tag          (s_error_instr[2*INSTR_W+:2*INSTR_W]),
      .s_error_resp         (s_error_resp[7:4]),
      .m_finished           (store_finished),
      .m_finished_slot      (store_finished_slot),
      .m_finished_status    (store_finished_status),
      .s_retire             (store_retire)
  );

  // modulus record
  reg [ADDR_W-1:0] mod_addr_reg;
  reg [MOD_W-1:0] mod_index_reg;
  reg [WORD_W-1:0] mod_q_reg;
  reg [WORD_W-1:0] mod_root_reg;
  reg [WORD_W-1:0] mod_root_inv_reg;
  reg mod_rest_reg;
  reg [1:0] mod_resp_reg;

  wire                mod_bad = mod_rest_reg || !mod_q_reg[0] || mod_q_reg[WORD_W-1]
      || (mod_q_reg[WORD_W-1:16] == 16'd0) || (mod_root_reg >= mod_q_reg)
      || (mod_root_inv_reg >= mod_q_reg);

  always @(posedge clk) begin
    if (rst) begin
      mod_state_reg  <= MOD_IDLE;
      mod_finish_reg <= 1'b0;
    end else begin
      mod_finish_reg <= 1'b0;
      case (mod_state_reg)
        MOD_IDLE: begin
          if (mod_start) begin
            mod_state_reg <= MOD_READ;
          end
        end
        MOD_READ: begin
          if (m_rec_ready) begin
            mod_state_reg <= MOD_WAIT;
          end
        end
        MOD_WAIT: begin
          if (s_rec_valid) begin
            mod_state_reg <= MOD_CHECK;
          end
        end
        MOD_CHECK: begin
          if (mod_resp_reg[1] || mod_bad) begin
            mod_state_reg  <= MOD_IDLE;
            mod_finish_reg <= 1'b1;
          end else begin
            mod_state_reg <= MOD_SEND;
          end
        end
        MOD_SEND: begin
          if (m_mod_ready) begin
            mod_state_reg <= MOD_TABLE;
          end
        end
        MOD_TABLE: begin
          if (s_mod_done) begin
            mod_state_reg  <= MOD_IDLE;
            mod_finish_reg <= 1'b1;
          end
        end
        default: begin
          mod_state_reg <= MOD_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (mod_start) begin
      mod_instr_reg <= mod_start_tag;
      mod_addr_reg  <= mod_start_addr;
      mod_index_reg <= mod_start_index;
    end
    if (mod_state_reg == MOD_WAIT && s_rec_valid) begin
      mod_q_reg        <= s_rec_data[`DBF_MREC_Q];
      mod_root_reg     <= s_rec_data[`DBF_MREC_ROOT];
      mod_root_inv_reg <= s_rec_data[`DBF_MREC_ROOT_INV];
      mod_rest_reg     <= |s_rec_data[`DBF_AXI_DATA_W-1:3*WORD_W];
      mod_resp_reg     <= s_rec_resp;
    end
    if (mod_state_reg == MOD_CHECK) begin
      if (mod_resp_reg == RESP_SLVERR) begin
        mod_status_reg <= `DBF_ST_AXI_SLVERR;
      end else if (mod_resp_reg[1]) begin
        mod_status_reg <= `DBF_ST_AXI_DECERR;
      end else begin
        mod_status_reg <= `DBF_ST_ILLEGAL_FIELD;
      end
    end else if (mod_state_reg == MOD_TABLE && s_mod_done) begin
      mod_status_reg <= s_mod_status;
    end
  end


  // Reports leave one a cycle, in turns when both streams have one. A failed store waits until
  // the intake is empty, so that a load taken before its report still meets it and takes its
  // error. It also waits while the report and marks of an earlier failed store are under way,
  // because the slot table marks for one store at a time.
  reg done_valid_reg;
  reg [SLOT_W-1:0] done_slot_reg;
  reg [STATUS_W-1:0] done_status_reg;
  reg done_turn_reg;
  reg done_store_failed_reg;
  reg [ADDR_W-1:0] done_start_reg;
  reg [ADDR_W-1:0] done_end_reg;
  reg [ADDR_W-1:0] retire_start;
  reg [ADDR_W-1:0] retire_end;
  integer e;

  wire done_free = !done_valid_reg || m_done_ready;
  wire store_failed = (store_finished_status != `DBF_ST_OK);
  wire fail_report_pending = done_valid_reg && done_store_failed_reg;
  wire store_ready = store_finished
      && (!store_failed || (!intake_busy && !marks_busy && !fail_report_pending));
  assign failed_store_waits = store_finished && store_failed && !store_retire;
  wire pick_store = store_ready && (!load_finished || done_turn_reg);
  assign load_retire = done_free && load_finished && !pick_store;
  assign store_retire = done_free && pick_store;
  assign retire = load_retire || store_retire;
  assign failed_report_waits = (store_retire && store_failed)
      || (done_valid_reg && done_store_failed_reg && !m_done_ready);

  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg        <= 1'b0;
      done_turn_reg         <= 1'b0;
      done_store_failed_reg <= 1'b0;
    end else begin
      if (retire) begin
        done_valid_reg        <= 1'b1;
        done_turn_reg         <= load_retire;
        done_store_failed_reg <= store_retire && store_failed;
      end else if (m_done_ready) begin
        done_valid_reg <= 1'b0;
      end
    end
  end

  always @(*) begin
    retire_start = {ADDR_W{1'b0}};
    retire_end   = {ADDR_W{1'b0}};
    for (e = 0; e < INSTR_DEPTH; e = e + 1) begin
      if (store_retire_mask[e]) begin
        retire_start = retire_start | store_start[e*ADDR_W+:ADDR_W];
        retire_end   = retire_end | store_end[e*ADDR_W+:ADDR_W];
      end
    end
  end

  always @(posedge clk) begin
    if (retire) begin
      done_slot_reg   <= store_retire ? store_finished_slot : load_finished_slot;
      done_status_reg <= store_retire ? store_finished_status : load_finished_status;
    end
    if (store_retire) begin
      done_start_reg <= retire_start;
      done_end_reg   <= retire_end;
    end
  end

  // loads that entered the window before a failed store's report
  dbf_mem_pending #(
      .LANES       (LANES),
      .WINDOW_DEPTH(WINDOW_DEPTH)
  ) u_pending (
      .clk            (clk),
      .rst            (rst),
      .s_preview_valid(s_preview_valid && !rst),
      .s_preview_slot (s_preview_slot),
      .s_preview_instr(s_preview_instr),
      .s_take_valid   (issue_fire && !op_store),
      .s_take_slot    (s_issue_slot),
      .m_take_status  (take_status),
      .s_fail_valid   (m_done_valid && m_done_ready && done_store_failed_reg),
      .s_fail_start   (done_start_reg),
      .s_fail_end     (done_end_reg),
      .s_fail_status  (done_status_reg),
      .m_busy         (marks_busy)
  );

  assign m_done_valid = done_valid_reg;
  assign m_done_slot = done_slot_reg;
  assign m_done_status = done_status_reg;
  assign m_rec_valid = (mod_state_reg == MOD_READ);
  assign m_rec_addr = mod_addr_reg;
  assign m_mod_valid = (mod_state_reg == MOD_SEND);
  assign m_mod_index = mod_index_reg;
  assign m_mod_q = mod_q_reg;
  assign m_mod_root = mod_root_reg;
  assign m_mod_root_inv = mod_root_inv_reg;

  wire unused_ctrl = &{n_two_d, imm[31:16], s_issue_instr[127:96], s_issue_instr[79:64],
      s_issue_instr[47:46], s_issue_instr[39:37], s_issue_instr[31:8], first_row[ROW_W+`DBF_BUF_W-1:ROW_W],
      p1_shift_short[4:2]};

endmodule
