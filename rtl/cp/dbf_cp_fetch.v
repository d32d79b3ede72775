`include "dbf_defs.vh"

module dbf_cp_fetch #(
    parameter WINDOW_DEPTH = `DBF_WINDOW_DEPTH_FULL
) (
    input wire clk,
    input wire rst,
    input wire retained_rst,

    input wire                                        cfg_fetch_enable,
    input wire [      `DBF_NUM_RINGS*`DBF_ADDR_W-1:0] cfg_ring_base,
    input wire [                `DBF_NUM_RINGS*5-1:0] cfg_ring_size,
    input wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] cfg_ring_tail,
    input wire [                  `DBF_NUM_RINGS-1:0] cfg_ring_enable,
    input wire [                  `DBF_NUM_RINGS-1:0] cfg_ring_size_write,
    input wire [                  `DBF_NUM_RINGS-1:0] ring_resume_valid,
    input wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] ring_resume_index,

    output wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] ring_head,
    output wire [                  `DBF_NUM_RINGS-1:0] ring_halted,
    output wire [    `DBF_NUM_RINGS*`DBF_STATUS_W-1:0] ring_fail_status,
    output wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] ring_fail_index,
    output wire [                  `DBF_NUM_RINGS-1:0] ring_pending,
    input  wire [                  `DBF_NUM_RINGS-1:0] ring_in_window,
    output wire                                        fetch_idle,

    input wire [6:0] window_count,

    input wire                         enter_valid,
    input wire [                  1:0] enter_ring,
    input wire [                  1:0] enter_count,
    input wire                         enter_head_valid,
    input wire [`DBF_RING_INDEX_W-1:0] enter_head_next,

    input wire                         halt_valid,
    input wire [                  1:0] halt_ring,
    input wire [    `DBF_STATUS_W-1:0] halt_status,
    input wire [`DBF_RING_INDEX_W-1:0] halt_index,
    input wire                         modload_left,

    output wire                   m_fetch_req_valid,
    input  wire                   m_fetch_req_ready,
    output wire [`DBF_ADDR_W-1:0] m_fetch_req_addr,
    output wire [            3:0] m_fetch_req_beats,

    input  wire                       s_fetch_rsp_valid,
    output wire                       s_fetch_rsp_ready,
    input  wire [`DBF_AXI_DATA_W-1:0] s_fetch_rsp_data,
    input  wire                       s_fetch_rsp_last,
    input  wire [                1:0] s_fetch_rsp_resp,

    output wire                         dec_valid,
    output wire [     `DBF_INSTR_W-1:0] dec_instr,
    output wire [                  1:0] dec_ring,
    output wire [`DBF_RING_INDEX_W-1:0] dec_index,
    output wire [                 31:0] dec_seq,
    output wire                         dec_consumer,
    output wire                         dec_producer,
    output wire                         dec_fetch_error
);

  localparam RINGS = `DBF_NUM_RINGS;
  localparam IDX_W = `DBF_RING_INDEX_W;
  localparam INSTR_W = `DBF_INSTR_W;
  localparam BURST_INSTRS = 2 * `DBF_FETCH_BURST_BEATS;
  localparam HALF_DEPTH = BURST_INSTRS;
  localparam BUFFER_INSTRS = 2 * HALF_DEPTH;
  localparam CREDIT_W = 6;
  localparam COUNT_W = 5;
  localparam RES_W = 8;
  localparam DESC_W = 2 + IDX_W + COUNT_W;
  localparam BURST_W = DESC_W + 1;
  localparam BURST_DEPTH = 8;
  localparam [RES_W-1:0] WINDOW_SLOTS = WINDOW_DEPTH;

  genvar g;
  integer r;

  // ring state
  reg [IDX_W-1:0] head_reg[0:RINGS-1];
  reg [IDX_W-1:0] fptr_reg[0:RINGS-1];
  reg [RINGS-1:0] halted_reg;
  reg [`DBF_STATUS_W-1:0] fail_status_reg[0:RINGS-1];
  reg [IDX_W-1:0] fail_index_reg[0:RINGS-1];
  reg [RINGS-1:0] stop_reg;
  reg [RINGS-1:0] outstanding_reg;
  reg [RES_W-1:0] reserved_reg[0:RINGS-1];
  reg [RES_W-1:0] reserved_total_reg;
  reg [CREDIT_W-1:0] credit_reg;
  reg [RINGS-1:0] expect_consumer_reg;
  reg [RINGS-1:0] hold_valid_reg;
  reg [INSTR_W-1:0] hold_instr_reg[0:RINGS-1];
  reg [IDX_W-1:0] hold_index_reg[0:RINGS-1];
  reg [1:0] rr_reg;
  reg [7:0] modload_pending_reg;
  reg [31:0] seq_reg;
  reg [3:0] bursts_reg;

  wire [IDX_W-1:0] tail[0:RINGS-1];
  wire [IDX_W-1:0] ring_mask[0:RINGS-1];
  wire [IDX_W-1:0] resume_index[0:RINGS-1];
  wire [`DBF_ADDR_W-1:0] base[0:RINGS-1];

  generate
    for (g = 0; g < RINGS; g = g + 1) begin : g_ring_cfg
      wire [4:0] size = cfg_ring_size[g*5+:5];
      assign tail[g] = cfg_ring_tail[g*IDX_W+:IDX_W];
      assign resume_index[g] = ring_resume_index[g*IDX_W+:IDX_W];
      assign base[g] = cfg_ring_base[g*`DBF_ADDR_W+:`DBF_ADDR_W];
      assign ring_mask[g] = (size >= 5'd16) ? {IDX_W{1'b1}} : ~({IDX_W{1'b1}} << size);
      assign ring_head[g*IDX_W+:IDX_W] = head_reg[g];
      assign ring_halted[g] = halted_reg[g];
      assign ring_fail_status[g*`DBF_STATUS_W+:`DBF_STATUS_W] = fail_status_reg[g];
      assign ring_fail_index[g*IDX_W+:IDX_W] = fail_index_reg[g];
      assign ring_pending[g] = (reserved_reg[g] != {7'd0, hold_valid_reg[g]}) || ring_in_window[g];
    end
  endgenerate

  // burst request choice
  reg [RINGS-1:0] eligible;
  reg [COUNT_W-1:0] ring_count[0:RINGS-1];
  reg [RES_W-1:0] window_free;
  reg pick_valid;
  reg [1:0] pick_ring;
  reg [IDX_W-1:0] avail;
  reg [COUNT_W-1:0] to_boundary;
  reg [RES_W-1:0] limit;

  always @(*) begin
    window_free = WINDOW_SLOTS - {1'b0, window_count} - reserved_total_reg;
    limit = (window_free < {2'd0, credit_reg}) ? window_free : {2'd0, credit_reg};
    for (r = 0; r < RINGS; r = r + 1) begin
      avail = (tail[r] - fptr_reg[r]) & ring_mask[r];
      to_boundary = BURST_INSTRS[COUNT_W-1:0] - {1'b0, fptr_reg[r][3:0]};
      ring_count[r] = to_boundary;
      if (avail < {{(IDX_W - COUNT_W) {1'b0}}, ring_count[r]}) begin
        ring_count[r] = avail[COUNT_W-1:0];
      end
      if (limit < {3'd0, ring_count[r]}) begin
        ring_count[r] = limit[COUNT_W-1:0];
      end
      eligible[r] = cfg_fetch_enable && cfg_ring_enable[r] && !halted_reg[r] && !stop_reg[r]
          && (bursts_reg != BURST_DEPTH[3:0])
          && !outstanding_reg[r] && (ring_count[r] != {COUNT_W{1'b0}});
    end
    pick_valid = 1'b0;
    pick_ring  = rr_reg;
    for (r = RINGS - 1; r >= 0; r = r - 1) begin
      if (eligible[(rr_reg+r[1:0])&2'd3]) begin
        pick_valid = 1'b1;
        pick_ring  = (rr_reg + r[1:0]) & 2'd3;
      end
    end
  end

  // request pipeline
  reg choose_valid_reg;
  reg [1:0] choose_ring_reg;
  reg [IDX_W-1:0] choose_index_reg;
  reg [COUNT_W-1:0] choose_count_reg;
  reg req_valid_reg;
  reg [`DBF_ADDR_W-1:0] req_addr_reg;
  reg [3:0] req_beats_reg;

  wire req_free = !req_valid_reg || m_fetch_req_ready;
  wire choose_load = pick_valid && !choose_valid_reg;
  wire choose_move = choose_valid_reg && req_free;
  wire [IDX_W-1:0] choose_beat_index = {choose_index_reg[IDX_W-1:1], 1'b0};
  wire [COUNT_W:0] choose_span = {1'b0, choose_count_reg} + {{COUNT_W{1'b0}}, choose_index_reg[0]};
  wire [COUNT_W-1:0] beat_count = choose_span[COUNT_W:1] + {{(COUNT_W - 1) {1'b0}}, choose_span[0]};
  wire beat_count_unused = beat_count[COUNT_W-1];

  always @(posedge clk) begin
    if (rst) begin
      choose_valid_reg <= 1'b0;
      req_valid_reg <= 1'b0;
      rr_reg <= 2'd0;
    end else begin
      if (choose_load) begin
        choose_valid_reg <= 1'b1;
        rr_reg <= pick_ring + 2'd1;
      end else if (choose_move) begin
        choose_valid_reg <= 1'b0;
      end
      if (choose_move) begin
        req_valid_reg <= 1'b1;
      end else if (m_fetch_req_ready) begin
        req_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (choose_load) begin
      choose_ring_reg  <= pick_ring;
      choose_index_reg <= fptr_reg[pick_ring];
      choose_count_reg <= ring_count[pick_ring];
    end
    if (choose_move) begin
      req_addr_reg  <= base[choose_ring_reg] + {{(`DBF_ADDR_W - IDX_W - 5) {1'b0}}, choose_beat_index, 5'd0};
      req_beats_reg <= beat_count[3:0];
    end
  end

  assign m_fetch_req_valid = req_valid_reg;
  assign m_fetch_req_addr  = req_addr_reg;
  assign m_fetch_req_beats = req_beats_reg;

  // outstanding bursts, in request order
  wire desc_valid;
  wire [DESC_W-1:0] desc_data;
  wire desc_ready_unused;
  wire [2:0] desc_count_unused;
  wire [1:0] rsp_ring = desc_data[DESC_W-1-:2];
  wire rsp_odd = desc_data[COUNT_W];
  wire [COUNT_W-1:0] rsp_count = desc_data[COUNT_W-1:0];
  wire rsp_beat = s_fetch_rsp_valid && s_fetch_rsp_ready;
  wire rsp_done = rsp_beat && s_fetch_rsp_last;

  dbf_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(RINGS)
  ) u_desc (
      .clk(clk),
      .rst(rst),
      .s_valid(choose_load),
      .s_ready(desc_ready_unused),
      .s_data({pick_ring, fptr_reg[pick_ring], ring_count[pick_ring]}),
      .m_valid(desc_valid),
      .m_ready(rsp_done),
      .m_data(desc_data),
      .count(desc_count_unused)
  );

  // beats to instruction buffers
  reg [2:0] beat_reg;
  reg error_reg;
  reg push_toggle_reg;
  reg [COUNT_W:0] pos_even;
  reg [COUNT_W:0] pos_odd;
  reg [COUNT_W:0] keep_first;
  reg [COUNT_W:0] keep_end;
  reg keep_even;
  reg keep_odd;
  wire beat_error = (s_fetch_rsp_resp == 2'b10) || (s_fetch_rsp_resp == 2'b11);

  always @(*) begin
    pos_even = {{(COUNT_W - 3) {1'b0}}, beat_reg, 1'b0};
    pos_odd = {{(COUNT_W - 3) {1'b0}}, beat_reg, 1'b1};
    keep_first = {{COUNT_W{1'b0}}, rsp_odd};
    keep_end = keep_first + {1'b0, rsp_count};
    keep_even = rsp_beat && (pos_even >= keep_first) && (pos_even < keep_end);
    keep_odd = rsp_beat && (pos_odd < keep_end);
  end

  wire push_a = (keep_even && !push_toggle_reg) || (keep_odd && (keep_even == push_toggle_reg));
  wire push_b = (keep_even && push_toggle_reg) || (keep_odd && (keep_even != push_toggle_reg));
  wire [INSTR_W-1:0] even_instr = s_fetch_rsp_data[INSTR_W-1:0];
  wire [INSTR_W-1:0] odd_instr = s_fetch_rsp_data[2*INSTR_W-1:INSTR_W];
  wire [INSTR_W-1:0] push_a_data = (keep_even && !push_toggle_reg) ? even_instr : odd_instr;
  wire [INSTR_W-1:0] push_b_data = (keep_even && push_toggle_reg) ? even_instr : odd_instr;

  always @(posedge clk) begin
    if (rst) begin
      beat_reg <= 3'd0;
      error_reg <= 1'b0;
      push_toggle_reg <= 1'b0;
    end else begin
      if (rsp_done) begin
        beat_reg  <= 3'd0;
        error_reg <= 1'b0;
      end else if (rsp_beat) begin
        beat_reg  <= beat_reg + 3'd1;
        error_reg <= error_reg || beat_error;
      end
      if (keep_even != keep_odd) begin
        push_toggle_reg <= !push_toggle_reg;
      end
    end
  end

  // the beat space is reserved at request, so the buffers never refuse a push
  assign s_fetch_rsp_ready = !rst;

  wire buf_a_valid;
  wire buf_b_valid;
  wire buf_a_ready_unused;
  wire buf_b_ready_unused;
  wire [INSTR_W-1:0] buf_a_data;
  wire [INSTR_W-1:0] buf_b_data;
  wire [4:0] buf_a_count_unused;
  wire [4:0] buf_b_count_unused;
  reg pop_toggle_reg;
  wire buf_pop;

  dbf_fifo #(
      .WIDTH(INSTR_W),
      .DEPTH(HALF_DEPTH)
  ) u_buf_a (
      .clk(clk),
      .rst(rst),
      .s_valid(push_a),
      .s_ready(buf_a_ready_unused),
      .s_data(push_a_data),
      .m_valid(buf_a_valid),
      .m_ready(buf_pop && !pop_toggle_reg),
      .m_data(buf_a_data),
      .count(buf_a_count_unused)
  );

  dbf_fifo #(
      .WIDTH(INSTR_W),
      .DEPTH(HALF_DEPTH)
  ) u_buf_b (
      .clk(clk),
      .rst(rst),
      .s_valid(push_b),
      .s_ready(buf_b_ready_unused),
      .s_data(push_b_data),
      .m_valid(buf_b_valid),
      .m_ready(buf_pop && pop_toggle_reg),
      .m_data(buf_b_data),
      .count(buf_b_count_unused)
  );

  // finished bursts
  wire burst_valid;
  wire [BURST_W-1:0] burst_data;
  wire burst_ready_unused;
  wire burst_pop;
  wire [3:0] burst_count_unused;

  dbf_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(BURST_DEPTH)
  ) u_burst (
      .clk(clk),
      .rst(rst),
      .s_valid(rsp_done),
      .s_ready(burst_ready_unused),
      .s_data({desc_data, error_reg || beat_error}),
      .m_valid(burst_valid),
      .m_ready(burst_pop),
      .m_data(burst_data),
      .count(burst_count_unused)
  );

  wire [1:0] burst_ring = burst_data[BURST_W-1-:2];
  wire [IDX_W-1:0] burst_index = burst_data[COUNT_W+1+:IDX_W];
  wire [COUNT_W-1:0] burst_count = burst_data[COUNT_W:1];
  wire burst_error = burst_data[0];

  // splitter
  reg [COUNT_W-1:0] split_pos_reg;
  reg error_sent_reg;
  wire [INSTR_W-1:0] buf_instr = pop_toggle_reg ? buf_b_data : buf_a_data;
  wire buf_has = pop_toggle_reg ? buf_b_valid : buf_a_valid;
  wire gate = (modload_pending_reg != 8'd0);
  wire split_consumer = expect_consumer_reg[burst_ring];
  wire split_producer = buf_instr[`DBF_F_CHAIN] && !split_consumer;
  wire split_last = (split_pos_reg == burst_count - 1'b1);
  wire hold_first = hold_valid_reg[burst_ring] && (split_pos_reg == {COUNT_W{1'b0}});

  reg emit;
  reg emit_error;
  reg emit_hold;
  reg to_hold;
  reg pop_instr;
  reg [RES_W-1:0] drop_count;

  always @(*) begin
    emit = 1'b0;
    emit_error = 1'b0;
    emit_hold = 1'b0;
    to_hold = 1'b0;
    pop_instr = 1'b0;
    drop_count = {RES_W{1'b0}};
    if (burst_valid && buf_has) begin
      if (burst_error) begin
        if (!error_sent_reg) begin
          if (!gate) begin
            emit = 1'b1;
            emit_error = 1'b1;
            pop_instr = 1'b1;
            drop_count = {3'd0, burst_count} - 1'b1 + {7'd0, hold_valid_reg[burst_ring]};
          end
        end else begin
          pop_instr = 1'b1;
        end
      end else if (hold_first) begin
        if (!gate) begin
          emit = 1'b1;
          emit_hold = 1'b1;
        end
      end else if (split_producer && split_last) begin
        to_hold   = 1'b1;
        pop_instr = 1'b1;
      end else if (!gate || split_consumer) begin
        emit = 1'b1;
        pop_instr = 1'b1;
      end
    end
  end

  assign buf_pop   = pop_instr;
  assign burst_pop = pop_instr && split_last;

  always @(posedge clk) begin
    if (rst) begin
      split_pos_reg  <= {COUNT_W{1'b0}};
      error_sent_reg <= 1'b0;
      pop_toggle_reg <= 1'b0;
    end else begin
      if (pop_instr) begin
        pop_toggle_reg <= !pop_toggle_reg;
      end
      if (burst_pop) begin
        split_pos_reg  <= {COUNT_W{1'b0}};
        error_sent_reg <= 1'b0;
      end else begin
        if (pop_instr) begin
          split_pos_reg <= split_pos_reg + 1'b1;
        end
        if (emit_error) begin
          error_sent_reg <= 1'b1;
        end
      end
    end
  end

  // decode input register
  reg d0_valid_reg;
  reg [INSTR_W-1:0] d0_instr_reg;
  reg [1:0] d0_ring_reg;
  reg [IDX_W-1:0] d0_index_reg;
  reg [31:0] d0_seq_reg;
  reg d0_consumer_reg;
  reg d0_producer_reg;
  reg d0_error_reg;

  always @(posedge clk) begin
    if (rst) begin
      d0_valid_reg <= 1'b0;
    end else begin
      d0_valid_reg <= emit;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      d0_ring_reg <= burst_ring;
      d0_seq_reg  <= seq_reg;
      if (emit_error) begin
        d0_instr_reg <= {INSTR_W{1'b0}};
        d0_index_reg <= hold_valid_reg[burst_ring] ? hold_index_reg[burst_ring] : burst_index;
        d0_consumer_reg <= 1'b0;
        d0_producer_reg <= 1'b0;
        d0_error_reg <= 1'b1;
      end else if (emit_hold) begin
        d0_instr_reg <= hold_instr_reg[burst_ring];
        d0_index_reg <= hold_index_reg[burst_ring];
        d0_consumer_reg <= 1'b0;
        d0_producer_reg <= 1'b1;
        d0_error_reg <= 1'b0;
      end else begin
        d0_instr_reg <= buf_instr;
        d0_index_reg <= (burst_index + {{(IDX_W - COUNT_W) {1'b0}}, split_pos_reg}) & ring_mask[burst_ring];
        d0_consumer_reg <= split_consumer;
        d0_producer_reg <= split_producer;
        d0_error_reg <= 1'b0;
      end
    end
  end

  assign dec_valid = d0_valid_reg;
  assign dec_instr = d0_instr_reg;
  assign dec_ring = d0_ring_reg;
  assign dec_index = d0_index_reg;
  assign dec_seq = d0_seq_reg;
  assign dec_consumer = d0_consumer_reg;
  assign dec_producer = d0_producer_reg;
  assign dec_fetch_error = d0_error_reg;

  wire emit_modload = emit && !emit_error
      && ((emit_hold ? hold_instr_reg[burst_ring][`DBF_F_OPCODE] : buf_instr[`DBF_F_OPCODE])
          == `DBF_OP_MODLOAD);

  always @(posedge clk) begin
    if (rst) begin
      modload_pending_reg <= 8'd0;
    end else begin
      modload_pending_reg <= modload_pending_reg + {7'd0, emit_modload} - {7'd0, modload_left};
    end
  end

  // slot reservations and buffer credit
  reg [RES_W-1:0] reserved_next[0:RINGS-1];
  reg [RES_W-1:0] reserved_total_next;
  reg [RINGS-1:0] resume_accept;
  reg [RINGS-1:0] hold_drop;

  always @(*) begin
    reserved_total_next = reserved_total_reg;
    for (r = 0; r < RINGS; r = r + 1) begin
      resume_accept[r] = ring_resume_valid[r] && halted_reg[r] && !ring_pending[r];
      hold_drop[r] = hold_valid_reg[r] && (resume_accept[r] || cfg_ring_size_write[r]
          || (emit_error && burst_ring == r[1:0]));
      reserved_next[r] = reserved_reg[r];
      if (choose_load && pick_ring == r[1:0]) begin
        reserved_next[r] = reserved_next[r] + {3'd0, ring_count[r]};
      end
      if (enter_valid && enter_ring == r[1:0]) begin
        reserved_next[r] = reserved_next[r] - {6'd0, enter_count};
      end
      if (emit_error && burst_ring == r[1:0]) begin
        reserved_next[r] = reserved_next[r] - drop_count;
      end else if (hold_drop[r]) begin
        reserved_next[r] = reserved_next[r] - 1'b1;
      end
    end
    if (choose_load) begin
      reserved_total_next = reserved_total_next + {3'd0, ring_count[pick_ring]};
    end
    if (enter_valid) begin
      reserved_total_next = reserved_total_next - {6'd0, enter_count};
    end
    if (emit_error) begin
      reserved_total_next = reserved_total_next - drop_count;
    end
    for (r = 0; r < RINGS; r = r + 1) begin
      if (hold_drop[r] && !(emit_error && burst_ring == r[1:0])) begin
        reserved_total_next = reserved_total_next - 1'b1;
      end
    end
  end

  // every burst from request to its last instruction holds a place in the burst queue
  always @(posedge clk) begin
    if (rst) begin
      bursts_reg <= 4'd0;
    end else begin
      bursts_reg <= bursts_reg + {3'd0, choose_load} - {3'd0, burst_pop};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      reserved_total_reg <= {RES_W{1'b0}};
      credit_reg <= BUFFER_INSTRS[CREDIT_W-1:0];
      for (r = 0; r < RINGS; r = r + 1) begin
        reserved_reg[r] <= {RES_W{1'b0}};
      end
    end else begin
      reserved_total_reg <= reserved_total_next;
      credit_reg <= credit_reg - (choose_load ? {1'b0, ring_count[pick_ring]} : {CREDIT_W{1'b0}})
          + {5'd0, pop_instr};
      for (r = 0; r < RINGS; r = r + 1) begin
        reserved_reg[r] <= reserved_next[r];
      end
    end
  end

  // per-ring control
  always @(posedge clk) begin
    if (rst) begin
      stop_reg <= {RINGS{1'b0}};
      outstanding_reg <= {RINGS{1'b0}};
      expect_consumer_reg <= {RINGS{1'b0}};
      hold_valid_reg <= {RINGS{1'b0}};
    end else begin
      for (r = 0; r < RINGS; r = r + 1) begin
        if (choose_load && pick_ring == r[1:0]) begin
          outstanding_reg[r] <= 1'b1;
        end else if (rsp_done && rsp_ring == r[1:0]) begin
          outstanding_reg[r] <= 1'b0;
        end
        if (rsp_done && rsp_ring == r[1:0] && (error_reg || beat_error)) begin
          stop_reg[r] <= 1'b1;
        end else if (resume_accept[r] || cfg_ring_size_write[r]) begin
          stop_reg[r] <= 1'b0;
        end
        if (hold_drop[r]) begin
          hold_valid_reg[r] <= 1'b0;
        end else if (to_hold && burst_ring == r[1:0]) begin
          hold_valid_reg[r] <= 1'b1;
        end else if (emit_hold && burst_ring == r[1:0]) begin
          hold_valid_reg[r] <= 1'b0;
        end
        if (resume_accept[r] || cfg_ring_size_write[r] || (emit_error && burst_ring == r[1:0])) begin
          expect_consumer_reg[r] <= 1'b0;
        end else if (burst_ring == r[1:0] && ((emit && !emit_hold) || to_hold)) begin
          expect_consumer_reg[r] <= split_producer;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (to_hold) begin
      hold_instr_reg[burst_ring] <= buf_instr;
      hold_index_reg[burst_ring] <= (burst_index + {{(IDX_W - COUNT_W) {1'b0}}, split_pos_reg})
          & ring_mask[burst_ring];
    end
  end

  // Retained ring positions and halt status. They change only outside reset,
  // because at the first edge after power returns the fetch and window state
  // that drives them has not been reset yet.
  always @(posedge clk) begin
    if (retained_rst) begin
      halted_reg <= {RINGS{1'b0}};
      seq_reg <= 32'd0;
      for (r = 0; r < RINGS; r = r + 1) begin
        head_reg[r] <= {IDX_W{1'b0}};
        fail_status_reg[r] <= `DBF_ST_OK;
        fail_index_reg[r] <= {IDX_W{1'b0}};
      end
    end else if (!rst) begin
      if (emit && !emit_error) begin
        seq_reg <= seq_reg + 32'd1;
      end
      for (r = 0; r < RINGS; r = r + 1) begin
        if (resume_accept[r]) begin
          head_reg[r]   <= resume_index[r] & ring_mask[r];
          halted_reg[r] <= 1'b0;
        end else if (cfg_ring_size_write[r]) begin
          head_reg[r] <= {IDX_W{1'b0}};
        end else if (enter_head_valid && enter_ring == r[1:0]) begin
          head_reg[r] <= enter_head_next & ring_mask[r];
        end
        if (halt_valid && halt_ring == r[1:0] && !halted_reg[r]) begin
          halted_reg[r] <= 1'b1;
          fail_status_reg[r] <= halt_status;
          fail_index_reg[r] <= halt_index;
        end
      end
    end
  end

  // the fetch pointer restarts from HEAD after any compute reset
  always @(posedge clk) begin
    for (r = 0; r < RINGS; r = r + 1) begin
      if (retained_rst || cfg_ring_size_write[r]) begin
        fptr_reg[r] <= {IDX_W{1'b0}};
      end else if (rst) begin
        fptr_reg[r] <= head_reg[r];
      end else if (resume_accept[r]) begin
        fptr_reg[r] <= resume_index[r] & ring_mask[r];
      end else if (choose_load && pick_ring == r[1:0]) begin
        fptr_reg[r] <= (fptr_reg[r] + {{(IDX_W - COUNT_W) {1'b0}}, ring_count[r]}) & ring_mask[r];
      end
    end
  end

  assign fetch_idle = !choose_valid_reg && !req_valid_reg && !desc_valid && !burst_valid
      && !d0_valid_reg;

endmodule
