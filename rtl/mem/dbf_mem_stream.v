`include "dbf_defs.vh"

module dbf_mem_stream #(
    parameter STORE = 0,
    parameter DEPTH = 8,
    parameter TAG_W = 3,
    parameter ROW_W = 15,
    parameter COUNT_W = 17,
    parameter STEP_W = 32,
    parameter ROW_STEP_W = 5
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         s_enter_valid,
    input  wire [    `DBF_STATUS_W-1:0] s_enter_status,
    input  wire [      `DBF_ADDR_W-1:0] s_enter_start,
    input  wire [      `DBF_ADDR_W-1:0] s_enter_end,
    input  wire [      `DBF_SLOT_W-1:0] s_enter_slot,
    input  wire                         s_enter_mod,
    input  wire [ `DBF_MOD_INDEX_W-1:0] s_enter_mod_index,
    input  wire [            ROW_W-1:0] s_enter_row,
    input  wire [          COUNT_W-1:0] s_enter_count,
    input  wire [                  3:0] s_enter_len,
    input  wire [       ROW_STEP_W-1:0] s_enter_row_step,
    input  wire [           STEP_W-1:0] s_enter_addr_step,
    output wire [            DEPTH-1:0] m_entry_valid,
    output wire [DEPTH*`DBF_ADDR_W-1:0] m_entry_start,
    output wire [DEPTH*`DBF_ADDR_W-1:0] m_entry_end,
    output wire [            DEPTH-1:0] m_retire_mask,
    input  wire [            DEPTH-1:0] s_other_valid,
    input  wire [DEPTH*`DBF_ADDR_W-1:0] s_other_start,
    input  wire [DEPTH*`DBF_ADDR_W-1:0] s_other_end,
    input  wire [            DEPTH-1:0] s_other_retire_mask,
    input  wire [    `DBF_STATUS_W-1:0] s_other_retire_status,
    output wire [                  1:0] m_desc_valid,
    input  wire [                  1:0] m_desc_ready,
    output wire [      `DBF_ADDR_W-1:0] m_desc_addr,
    output wire [                  3:0] m_desc_len,
    output wire [            ROW_W-1:0] m_desc_row,
    output wire [            TAG_W-1:0] m_desc_tag,
    output wire                         m_mod_start,
    output wire [            TAG_W-1:0] m_mod_tag,
    output wire [      `DBF_ADDR_W-1:0] m_mod_addr,
    output wire [ `DBF_MOD_INDEX_W-1:0] m_mod_index,
    input  wire                         s_mod_idle,
    input  wire                         s_mod_finish,
    input  wire [            TAG_W-1:0] s_mod_tag,
    input  wire [    `DBF_STATUS_W-1:0] s_mod_status,
    input  wire [                  1:0] s_burst_done,
    input  wire [          2*TAG_W-1:0] s_burst_tag,
    input  wire [                  1:0] s_error,
    input  wire [          2*TAG_W-1:0] s_error_tag,
    input  wire [                  3:0] s_error_resp,
    output wire                         m_finished,
    output wire [      `DBF_SLOT_W-1:0] m_finished_slot,
    output wire [    `DBF_STATUS_W-1:0] m_finished_status,
    input  wire                         s_retire
);

  localparam ADDR_W = `DBF_ADDR_W;
  localparam SLOT_W = `DBF_SLOT_W;
  localparam STATUS_W = `DBF_STATUS_W;
  localparam MOD_W = `DBF_MOD_INDEX_W;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // instruction table, allocated, generated and retired in issue order
  reg     [     DEPTH-1:0] entry_valid_reg;
  reg     [     DEPTH-1:0] entry_mod_reg;
  reg     [     DEPTH-1:0] entry_gen_done_reg;
  reg     [     DEPTH-1:0] entry_wait_own_reg  [0:DEPTH-1];
  reg     [     DEPTH-1:0] entry_wait_other_reg[0:DEPTH-1];
  reg     [  STATUS_W-1:0] entry_status_reg    [0:DEPTH-1];
  reg     [   COUNT_W-1:0] entry_issued_reg    [0:DEPTH-1];
  reg     [   COUNT_W-1:0] entry_done_reg      [0:DEPTH-1];
  reg     [    ADDR_W-1:0] entry_start_reg     [0:DEPTH-1];
  reg     [    ADDR_W-1:0] entry_end_reg       [0:DEPTH-1];
  reg     [    SLOT_W-1:0] entry_slot_reg      [0:DEPTH-1];
  reg     [     MOD_W-1:0] entry_mod_index_reg [0:DEPTH-1];
  reg     [     ROW_W-1:0] entry_row_reg       [0:DEPTH-1];
  reg     [   COUNT_W-1:0] entry_count_reg     [0:DEPTH-1];
  reg     [           3:0] entry_len_reg       [0:DEPTH-1];
  reg     [ROW_STEP_W-1:0] entry_row_step_reg  [0:DEPTH-1];
  reg     [    STEP_W-1:0] entry_addr_step_reg [0:DEPTH-1];
  reg     [     TAG_W-1:0] head_reg;
  reg     [     TAG_W-1:0] tail_reg;
  reg     [     TAG_W-1:0] gen_ptr_reg;

  // memory order of a new entry
  reg     [     DEPTH-1:0] retire_mask;
  reg     [     DEPTH-1:0] own_overlap;
  reg     [     DEPTH-1:0] other_overlap;
  integer                  e;
  integer                  j;
  integer                  k;

  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      retire_mask[e] = s_retire && (head_reg == e[TAG_W-1:0]);
      own_overlap[e] = (STORE != 0) && entry_valid_reg[e] && !retire_mask[e]
          && (s_enter_start < entry_end_reg[e]) && (entry_start_reg[e] < s_enter_end);
      other_overlap[e] = s_other_valid[e]
          && (s_enter_start < s_other_end[e*ADDR_W+:ADDR_W])
          && (s_other_start[e*ADDR_W+:ADDR_W] < s_enter_end);
    end
  end

  wire [DEPTH-1:0] new_wait_other = other_overlap & ~s_other_retire_mask;
  wire other_failed = (s_other_retire_status != `DBF_ST_OK);

  // A load that meets a failed store as it retires takes the store's error, also on entry,
  // because the range it would read is undefined.
  wire enter_poisoned = (STORE == 0) && other_failed
      && ((other_overlap & s_other_retire_mask) != {DEPTH{1'b0}});

  // generator
  reg gen_active_reg;
  reg [TAG_W-1:0] gen_tag_reg;
  reg [ADDR_W-1:0] gen_addr_reg;
  reg [ROW_W-1:0] gen_row_reg;
  reg [COUNT_W-1:0] gen_left_reg;
  reg [3:0] gen_len_reg;
  reg [ROW_STEP_W-1:0] gen_row_step_reg;
  reg [STEP_W-1:0] gen_addr_step_reg;
  reg gen_master_reg;
  reg desc_valid_reg;
  reg desc_master_reg;
  reg [ADDR_W-1:0] desc_addr_reg;
  reg [3:0] desc_len_reg;
  reg [ROW_W-1:0] desc_row_reg;
  reg [TAG_W-1:0] desc_tag_reg;

  wire gen_entry_ready = entry_valid_reg[gen_ptr_reg] && !entry_gen_done_reg[gen_ptr_reg]
      && !gen_active_reg && ((entry_wait_own_reg[gen_ptr_reg] & entry_valid_reg) == {DEPTH{1'b0}})
      && ((entry_wait_other_reg[gen_ptr_reg] & s_other_valid) == {DEPTH{1'b0}});
  wire gen_entry_failed = (entry_status_reg[gen_ptr_reg] != `DBF_ST_OK);
  wire gen_entry_mod = entry_mod_reg[gen_ptr_reg];
  wire gen_skip = gen_entry_ready && gen_entry_failed;
  wire gen_start_mod = gen_entry_ready && !gen_entry_failed && gen_entry_mod && s_mod_idle;
  wire gen_start = gen_entry_ready && !gen_entry_failed && !gen_entry_mod;
  wire gen_empty = (entry_count_reg[gen_ptr_reg] == {COUNT_W{1'b0}});
  wire gen_failed = (entry_status_reg[gen_tag_reg] != `DBF_ST_OK);
  wire desc_accept = desc_valid_reg && m_desc_ready[desc_master_reg];
  wire desc_free = !desc_valid_reg || desc_accept;
  wire gen_emit = gen_active_reg && !gen_failed && desc_free;
  wire gen_last = (gen_left_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  wire gen_stop = gen_active_reg && (gen_failed || (gen_emit && gen_last));
  wire gen_next = gen_skip || gen_start_mod || (gen_start && gen_empty) || gen_stop;
  wire [TAG_W-1:0] gen_done_tag = gen_active_reg ? gen_tag_reg : gen_ptr_reg;

  always @(posedge clk) begin
    if (rst) begin
      gen_active_reg <= 1'b0;
      gen_ptr_reg    <= {TAG_W{1'b0}};
      gen_master_reg <= 1'b0;
      desc_valid_reg <= 1'b0;
    end else begin
      if (gen_start && !gen_empty) begin
        gen_active_reg <= 1'b1;
      end else if (gen_stop) begin
        gen_active_reg <= 1'b0;
      end
      if (gen_next) begin
        gen_ptr_reg <= gen_ptr_reg + 1'b1;
      end
      if (gen_emit) begin
        gen_master_reg <= !gen_master_reg;
        desc_valid_reg <= 1'b1;
      end else if (desc_accept) begin
        desc_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (gen_start) begin
      gen_tag_reg       <= gen_ptr_reg;
      gen_addr_reg      <= entry_start_reg[gen_ptr_reg];
      gen_row_reg       <= entry_row_reg[gen_ptr_reg];
      gen_left_reg      <= entry_count_reg[gen_ptr_reg];
      gen_len_reg       <= entry_len_reg[gen_ptr_reg];
      gen_row_step_reg  <= entry_row_step_reg[gen_ptr_reg];
      gen_addr_step_reg <= entry_addr_step_reg[gen_ptr_reg];
    end else if (gen_emit) begin
      gen_addr_reg <= gen_addr_reg + {{(ADDR_W - STEP_W) {1'b0}}, gen_addr_step_reg};
      gen_row_reg  <= gen_row_reg + {{(ROW_W - ROW_STEP_W) {1'b0}}, gen_row_step_reg};
      gen_left_reg <= gen_left_reg - 1'b1;
    end
    if (gen_emit) begin
      desc_master_reg <= gen_master_reg;
      desc_addr_reg   <= gen_addr_reg;
      desc_len_reg    <= gen_len_reg;
      desc_row_reg    <= gen_row_reg;
      desc_tag_reg    <= gen_tag_reg;
    end
  end

  // engine reports
  reg [STATUS_W-1:0] error_status[0:DEPTH-1];
  reg [         1:0] done_add    [0:DEPTH-1];

  always @(*) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      error_status[e] = `DBF_ST_OK;
      done_add[e] = 2'd0;
      for (k = 1; k >= 0; k = k - 1) begin
        if (s_error[k] && (s_error_tag[k*TAG_W+:TAG_W] == e[TAG_W-1:0])
            && (error_status[e] != `DBF_ST_AXI_SLVERR)) begin
          error_status[e] = (s_error_resp[k*2+:2] == RESP_SLVERR) ?
          `DBF_ST_AXI_SLVERR
          : `DBF_ST_AXI_DECERR;
        end
        if (s_burst_done[k] && (s_burst_tag[k*TAG_W+:TAG_W] == e[TAG_W-1:0])) begin
          done_add[e] = done_add[e] + 2'd1;
        end
      end
      if (s_mod_finish && (s_mod_tag == e[TAG_W-1:0])) begin
        error_status[e] = s_mod_status;
        done_add[e] = done_add[e] + 2'd1;
      end
      if ((STORE == 0) && other_failed
          && ((entry_wait_other_reg[e] & s_other_retire_mask) != {DEPTH{1'b0}})) begin
        error_status[e] = s_other_retire_status;
      end
    end
  end

  // table updates
  always @(posedge clk) begin
    if (rst) begin
      entry_valid_reg <= {DEPTH{1'b0}};
      entry_gen_done_reg <= {DEPTH{1'b0}};
      head_reg <= {TAG_W{1'b0}};
      tail_reg <= {TAG_W{1'b0}};
    end else begin
      if (s_enter_valid) begin
        entry_valid_reg[tail_reg] <= 1'b1;
        entry_gen_done_reg[tail_reg] <= 1'b0;
        tail_reg <= tail_reg + 1'b1;
      end
      if (gen_next) begin
        entry_gen_done_reg[gen_done_tag] <= 1'b1;
      end
      if (s_retire) begin
        entry_valid_reg[head_reg] <= 1'b0;
        head_reg <= head_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (s_enter_valid && (tail_reg == e[TAG_W-1:0])) begin
        entry_status_reg[e] <= (s_enter_status != `DBF_ST_OK) ? s_enter_status
            : enter_poisoned ? s_other_retire_status : `DBF_ST_OK;
        entry_issued_reg[e] <= {COUNT_W{1'b0}};
        entry_done_reg[e] <= {COUNT_W{1'b0}};
        entry_wait_own_reg[e] <= own_overlap;
        entry_wait_other_reg[e] <= new_wait_other;
      end else begin
        if (entry_status_reg[e] == `DBF_ST_OK) begin
          entry_status_reg[e] <= error_status[e];
        end
        if ((gen_emit && (gen_tag_reg == e[TAG_W-1:0]))
            || (gen_start_mod && (gen_ptr_reg == e[TAG_W-1:0]))) begin
          entry_issued_reg[e] <= entry_issued_reg[e] + 1'b1;
        end
        entry_done_reg[e] <= entry_done_reg[e] + {{(COUNT_W - 2) {1'b0}}, done_add[e]};
        for (j = 0; j < DEPTH; j = j + 1) begin
          if (retire_mask[j]) begin
            entry_wait_own_reg[e][j] <= 1'b0;
          end
          if (s_other_retire_mask[j]) begin
            entry_wait_other_reg[e][j] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s_enter_valid) begin
      entry_mod_reg[tail_reg]       <= s_enter_mod;
      entry_start_reg[tail_reg]     <= s_enter_start;
      entry_end_reg[tail_reg]       <= s_enter_end;
      entry_slot_reg[tail_reg]      <= s_enter_slot;
      entry_mod_index_reg[tail_reg] <= s_enter_mod_index;
      entry_row_reg[tail_reg]       <= s_enter_row;
      entry_count_reg[tail_reg]     <= s_enter_count;
      entry_len_reg[tail_reg]       <= s_enter_len;
      entry_row_step_reg[tail_reg]  <= s_enter_row_step;
      entry_addr_step_reg[tail_reg] <= s_enter_addr_step;
    end
  end

  // ranges seen by the other stream
  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_range
      assign m_entry_start[g*ADDR_W+:ADDR_W] = entry_start_reg[g];
      assign m_entry_end[g*ADDR_W+:ADDR_W]   = entry_end_reg[g];
    end
  endgenerate

  assign m_entry_valid = entry_valid_reg;
  assign m_retire_mask = retire_mask;
  assign m_finished = entry_valid_reg[head_reg] && entry_gen_done_reg[head_reg]
      && (entry_issued_reg[head_reg] == entry_done_reg[head_reg]);
  assign m_finished_slot = entry_slot_reg[head_reg];
  assign m_finished_status = entry_status_reg[head_reg];
  assign m_desc_valid = {desc_valid_reg && desc_master_reg, desc_valid_reg && !desc_master_reg};
  assign m_desc_addr = desc_addr_reg;
  assign m_desc_len = desc_len_reg;
  assign m_desc_row = desc_row_reg;
  assign m_desc_tag = desc_tag_reg;
  assign m_mod_start = gen_start_mod;
  assign m_mod_tag = gen_ptr_reg;
  assign m_mod_addr = entry_start_reg[gen_ptr_reg];
  assign m_mod_index = entry_mod_index_reg[gen_ptr_reg];

endmodule
