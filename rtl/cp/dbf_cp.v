`include "dbf_defs.vh"

module dbf_cp #(
    parameter WINDOW_DEPTH = `DBF_WINDOW_DEPTH_FULL,
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter NUM_MODULI = `DBF_NUM_MODULI_FULL,
    parameter ARRAY_ROWS = `DBF_ARRAY_ROWS_FULL,
    parameter ROWREG_DEPTH = `DBF_ROWREG_DEPTH_FULL,
    parameter [`DBF_NUM_UNITS-1:0] UNITS_PRESENT = {`DBF_NUM_UNITS{1'b1}}
) (
    input wire clk,
    input wire rst,
    input wire retained_rst,

    input  wire                                        cfg_fetch_enable,
    input  wire [      `DBF_NUM_RINGS*`DBF_ADDR_W-1:0] cfg_ring_base,
    input  wire [                `DBF_NUM_RINGS*5-1:0] cfg_ring_size,
    input  wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] cfg_ring_tail,
    input  wire [                  `DBF_NUM_RINGS-1:0] cfg_ring_enable,
    input  wire [                  `DBF_NUM_RINGS-1:0] cfg_ring_size_write,
    input  wire [                  `DBF_NUM_RINGS-1:0] ring_resume_valid,
    input  wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] ring_resume_index,
    input  wire [                     `DBF_ADDR_W-1:0] cfg_cpl_base,
    input  wire [                                 4:0] cfg_cpl_size,
    input  wire [               `DBF_RING_INDEX_W-1:0] cfg_cpl_head,
    input  wire                                        cfg_cpl_size_write,
    output wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] ring_head,
    output wire [                  `DBF_NUM_RINGS-1:0] ring_halted,
    output wire [    `DBF_NUM_RINGS*`DBF_STATUS_W-1:0] ring_fail_status,
    output wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] ring_fail_index,
    output wire [                  `DBF_NUM_RINGS-1:0] ring_in_window,
    output wire [               `DBF_RING_INDEX_W-1:0] cpl_tail,
    output wire                                        evt_cpl_written,
    output wire                                        evt_ring_halt,
    output wire                                        evt_cpl_error,
    output wire [                                 1:0] evt_cpl_error_resp,
    output wire [                     `DBF_ADDR_W-1:0] evt_cpl_error_addr,
    output wire                                        cp_idle,
    output wire [                                 6:0] window_count,
    output wire [                  `DBF_NUM_UNITS-1:0] unit_lookahead,
    output wire [                  `DBF_NUM_UNITS-1:0] unit_busy,
    input  wire [                  `DBF_NUM_UNITS-1:0] unit_clock_ready,

    output wire                   m_fetch_req_valid,
    input  wire                   m_fetch_req_ready,
    output wire [`DBF_ADDR_W-1:0] m_fetch_req_addr,
    output wire [            3:0] m_fetch_req_beats,

    input  wire                       s_fetch_rsp_valid,
    output wire                       s_fetch_rsp_ready,
    input  wire [`DBF_AXI_DATA_W-1:0] s_fetch_rsp_data,
    input  wire                       s_fetch_rsp_last,
    input  wire [                1:0] s_fetch_rsp_resp,

    output wire                   m_cpl_req_valid,
    input  wire                   m_cpl_req_ready,
    output wire [`DBF_ADDR_W-1:0] m_cpl_req_addr,
    output wire [ `DBF_CPL_W-1:0] m_cpl_req_data,
    input  wire                   s_cpl_rsp_valid,
    input  wire [            1:0] s_cpl_rsp_resp,

    output wire [              `DBF_NUM_UNITS-1:0] m_issue_valid,
    input  wire [              `DBF_NUM_UNITS-1:0] m_issue_ready,
    output wire [ `DBF_NUM_UNITS*`DBF_INSTR_W-1:0] m_issue_instr,
    output wire [  `DBF_NUM_UNITS*`DBF_SLOT_W-1:0] m_issue_slot,
    output wire [              `DBF_NUM_UNITS-1:0] m_issue_chain_in,
    output wire [              `DBF_NUM_UNITS-1:0] m_issue_chain_out,
    input  wire [              `DBF_NUM_UNITS-1:0] s_done_valid,
    output wire [              `DBF_NUM_UNITS-1:0] s_done_ready,
    input  wire [  `DBF_NUM_UNITS*`DBF_SLOT_W-1:0] s_done_slot,
    input  wire [`DBF_NUM_UNITS*`DBF_STATUS_W-1:0] s_done_status,

    output wire                    m_preview_valid,
    output wire [ `DBF_SLOT_W-1:0] m_preview_slot,
    output wire [`DBF_INSTR_W-1:0] m_preview_instr,

    output wire                      chain_route_valid,
    output wire [   `DBF_UNIT_W-1:0] chain_route_producer,
    output wire [   `DBF_UNIT_W-1:0] chain_route_consumer,
    input  wire [`DBF_NUM_UNITS-1:0] chain_out_room,
    input  wire [`DBF_NUM_UNITS-1:0] chain_in_room,

    input wire [  NUM_MODULI-1:0] mod_loaded,
    input wire [5*NUM_MODULI-1:0] mod_valuation
);

  localparam NUM_BUFFERS = 8 * BANK_DEPTH / LANES;
  localparam RANGE_W = $clog2(NUM_BUFFERS) + 1;
  localparam W = WINDOW_DEPTH;
  localparam SLOT_W = `DBF_SLOT_W;
  localparam IDX_W = `DBF_RING_INDEX_W;

  // fetch to decode
  wire dec_valid;
  wire [`DBF_INSTR_W-1:0] dec_instr;
  wire [1:0] dec_ring;
  wire [IDX_W-1:0] dec_index;
  wire [31:0] dec_seq;
  wire dec_consumer;
  wire dec_producer;
  wire dec_fetch_error;
  wire fetch_idle;
  wire [`DBF_NUM_RINGS-1:0] window_rings;

  // window to fetch
  wire enter_valid;
  wire [1:0] enter_ring;
  wire [1:0] enter_count;
  wire enter_head_valid;
  wire [IDX_W-1:0] enter_head_next;
  wire halt_valid;
  wire [1:0] halt_ring;
  wire [`DBF_STATUS_W-1:0] halt_status;
  wire [IDX_W-1:0] halt_index;
  wire modload_left;

  dbf_cp_fetch #(
      .WINDOW_DEPTH(W)
  ) u_fetch (
      .clk(clk),
      .rst(rst),
      .retained_rst(retained_rst),
      .cfg_fetch_enable(cfg_fetch_enable),
      .cfg_ring_base(cfg_ring_base),
      .cfg_ring_size(cfg_ring_size),
      .cfg_ring_tail(cfg_ring_tail),
      .cfg_ring_enable(cfg_ring_enable),
      .cfg_ring_size_write(cfg_ring_size_write),
      .ring_resume_valid(ring_resume_valid),
      .ring_resume_index(ring_resume_index),
      .ring_head(ring_head),
      .ring_halted(ring_halted),
      .ring_fail_status(ring_fail_status),
      .ring_fail_index(ring_fail_index),
      .ring_pending(ring_in_window),
      .ring_in_window(window_rings),
      .fetch_idle(fetch_idle),
      .window_count(window_count),
      .enter_valid(enter_valid),
      .enter_ring(enter_ring),
      .enter_count(enter_count),
      .enter_head_valid(enter_head_valid),
      .enter_head_next(enter_head_next),
      .halt_valid(halt_valid),
      .halt_ring(halt_ring),
      .halt_status(halt_status),
      .halt_index(halt_index),
      .modload_left(modload_left),
      .m_fetch_req_valid(m_fetch_req_valid),
      .m_fetch_req_ready(m_fetch_req_ready),
      .m_fetch_req_addr(m_fetch_req_addr),
      .m_fetch_req_beats(m_fetch_req_beats),
      .s_fetch_rsp_valid(s_fetch_rsp_valid),
      .s_fetch_rsp_ready(s_fetch_rsp_ready),
      .s_fetch_rsp_data(s_fetch_rsp_data),
      .s_fetch_rsp_last(s_fetch_rsp_last),
      .s_fetch_rsp_resp(s_fetch_rsp_resp),
      .dec_valid(dec_valid),
      .dec_instr(dec_instr),
      .dec_ring(dec_ring),
      .dec_index(dec_index),
      .dec_seq(dec_seq),
      .dec_consumer(dec_consumer),
      .dec_producer(dec_producer),
      .dec_fetch_error(dec_fetch_error)
  );

  // decode
  wire chk_valid;
  wire [`DBF_INSTR_W-1:0] chk_instr;
  wire [1:0] chk_ring;
  wire [IDX_W-1:0] chk_index;
  wire [31:0] chk_seq;
  wire chk_consumer;
  wire chk_producer;
  wire [`DBF_UNIT_W-1:0] chk_unit;
  wire [`DBF_STATUS_W-1:0] chk_status;
  wire chk_absent;
  wire chk_fence;
  wire chk_modload;
  wire chk_poisonable;
  wire [10*RANGE_W-1:0] chk_ranges;
  wire decode_busy;

  dbf_cp_decode #(
      .LANES(LANES),
      .BANK_DEPTH(BANK_DEPTH),
      .NUM_MODULI(NUM_MODULI),
      .ARRAY_ROWS(ARRAY_ROWS),
      .ROWREG_DEPTH(ROWREG_DEPTH),
      .UNITS_PRESENT(UNITS_PRESENT),
      .RANGE_W(RANGE_W)
  ) u_decode (
      .clk(clk),
      .rst(rst),
      .in_valid(dec_valid),
      .in_instr(dec_instr),
      .in_ring(dec_ring),
      .in_index(dec_index),
      .in_seq(dec_seq),
      .in_consumer(dec_consumer),
      .in_producer(dec_producer),
      .in_fetch_error(dec_fetch_error),
      .mod_loaded(mod_loaded),
      .mod_valuation(mod_valuation),
      .out_valid(chk_valid),
      .out_instr(chk_instr),
      .out_ring(chk_ring),
      .out_index(chk_index),
      .out_seq(chk_seq),
      .out_consumer(chk_consumer),
      .out_producer(chk_producer),
      .out_unit(chk_unit),
      .out_status(chk_status),
      .out_absent(chk_absent),
      .out_fence(chk_fence),
      .out_modload(chk_modload),
      .out_poisonable(chk_poisonable),
      .out_ranges(chk_ranges),
      .busy(decode_busy)
  );

  // pair assembly
  wire ent_valid;
  wire ent_pair;
  wire [1:0] ent_ring;
  wire ent_head_advance;
  wire [IDX_W-1:0] ent_head_next;
  wire [`DBF_INSTR_W-1:0] ent_a_instr;
  wire [IDX_W-1:0] ent_a_index;
  wire [31:0] ent_a_seq;
  wire [`DBF_UNIT_W-1:0] ent_a_unit;
  wire [`DBF_STATUS_W-1:0] ent_a_status;
  wire ent_a_fence;
  wire ent_a_modload;
  wire ent_a_poisonable;
  wire [10*RANGE_W-1:0] ent_a_ranges;
  wire [`DBF_INSTR_W-1:0] ent_b_instr;
  wire [IDX_W-1:0] ent_b_index;
  wire [31:0] ent_b_seq;
  wire [`DBF_UNIT_W-1:0] ent_b_unit;
  wire [`DBF_STATUS_W-1:0] ent_b_status;
  wire [10*RANGE_W-1:0] ent_b_ranges;
  wire pair_busy;

  dbf_cp_pair #(
      .RANGE_W(RANGE_W)
  ) u_pair (
      .clk(clk),
      .rst(rst),
      .in_valid(chk_valid),
      .in_instr(chk_instr),
      .in_ring(chk_ring),
      .in_index(chk_index),
      .in_seq(chk_seq),
      .in_consumer(chk_consumer),
      .in_producer(chk_producer),
      .in_unit(chk_unit),
      .in_status(chk_status),
      .in_absent(chk_absent),
      .in_fence(chk_fence),
      .in_modload(chk_modload),
      .in_poisonable(chk_poisonable),
      .in_ranges(chk_ranges),
      .ent_valid(ent_valid),
      .ent_pair(ent_pair),
      .ent_ring(ent_ring),
      .ent_head_advance(ent_head_advance),
      .ent_head_next(ent_head_next),
      .ent_a_instr(ent_a_instr),
      .ent_a_index(ent_a_index),
      .ent_a_seq(ent_a_seq),
      .ent_a_unit(ent_a_unit),
      .ent_a_status(ent_a_status),
      .ent_a_fence(ent_a_fence),
      .ent_a_modload(ent_a_modload),
      .ent_a_poisonable(ent_a_poisonable),
      .ent_a_ranges(ent_a_ranges),
      .ent_b_instr(ent_b_instr),
      .ent_b_index(ent_b_index),
      .ent_b_seq(ent_b_seq),
      .ent_b_unit(ent_b_unit),
      .ent_b_status(ent_b_status),
      .ent_b_ranges(ent_b_ranges),
      .busy(pair_busy)
  );

  // window and scoreboard
  wire [`DBF_NUM_UNITS-1:0] queue_push;
  wire [`DBF_NUM_UNITS*SLOT_W-1:0] queue_push_slot;
  wire [`DBF_NUM_UNITS*(SLOT_W+`DBF_UNIT_W)-1:0] queue_push_partner;
  wire [W-1:0] queue_pop;
  wire ram_a_write;
  wire [SLOT_W-1:0] ram_a_slot;
  wire [`DBF_INSTR_W-1:0] ram_a_instr;
  wire ram_b_write;
  wire [SLOT_W-1:0] ram_b_slot;
  wire [`DBF_INSTR_W-1:0] ram_b_instr;
  wire [W-1:0] slot_ready;
  wire [W-1:0] slot_finished;
  wire [W-1:0] slot_pair;
  wire [W-1:0] slot_producer;
  wire [W*SLOT_W-1:0] slot_partner;
  wire [W*`DBF_UNIT_W-1:0] slot_unit;
  wire [W*2-1:0] slot_ring;
  wire [W*10*RANGE_W-1:0] slot_ranges;
  wire [`DBF_NUM_RINGS-1:0] ring_block;
  wire mark_valid;
  wire [SLOT_W-1:0] mark_slot;
  wire mark_pair_valid;
  wire [SLOT_W-1:0] mark_pair_slot;
  wire done_valid;
  wire [SLOT_W-1:0] done_slot;
  wire [`DBF_STATUS_W-1:0] done_status;
  wire [1:0] poison_valid;
  wire [2*SLOT_W-1:0] poison_slot;
  wire [2*`DBF_STATUS_W-1:0] poison_status;
  wire update_valid;
  wire update_set;
  wire [4*RANGE_W-1:0] update_ranges;
  wire [1:0] cpl_room;
  wire rec_valid;
  wire [`DBF_TAG_W-1:0] rec_tag;
  wire [1:0] rec_ring;
  wire [`DBF_STATUS_W-1:0] rec_status;
  wire [IDX_W-1:0] rec_index;
  wire [`DBF_OP_W-1:0] rec_opcode;
  wire [31:0] rec_seq;

  dbf_cp_window #(
      .WINDOW_DEPTH(W),
      .RANGE_W(RANGE_W)
  ) u_window (
      .clk(clk),
      .rst(rst),
      .ent_valid(ent_valid),
      .ent_pair(ent_pair),
      .ent_ring(ent_ring),
      .ent_head_advance(ent_head_advance),
      .ent_head_next(ent_head_next),
      .ent_a_instr(ent_a_instr),
      .ent_a_index(ent_a_index),
      .ent_a_seq(ent_a_seq),
      .ent_a_unit(ent_a_unit),
      .ent_a_status(ent_a_status),
      .ent_a_fence(ent_a_fence),
      .ent_a_modload(ent_a_modload),
      .ent_a_poisonable(ent_a_poisonable),
      .ent_a_ranges(ent_a_ranges),
      .ent_b_instr(ent_b_instr),
      .ent_b_index(ent_b_index),
      .ent_b_seq(ent_b_seq),
      .ent_b_unit(ent_b_unit),
      .ent_b_status(ent_b_status),
      .ent_b_ranges(ent_b_ranges),
      .ring_halted(ring_halted),
      .enter_valid(enter_valid),
      .enter_ring(enter_ring),
      .enter_count(enter_count),
      .enter_head_valid(enter_head_valid),
      .enter_head_next(enter_head_next),
      .halt_valid(halt_valid),
      .halt_ring(halt_ring),
      .halt_status(halt_status),
      .halt_index(halt_index),
      .modload_left(modload_left),
      .queue_push(queue_push),
      .queue_push_slot(queue_push_slot),
      .queue_push_partner(queue_push_partner),
      .queue_pop(queue_pop),
      .ram_a_write(ram_a_write),
      .ram_a_slot(ram_a_slot),
      .ram_a_instr(ram_a_instr),
      .ram_b_write(ram_b_write),
      .ram_b_slot(ram_b_slot),
      .ram_b_instr(ram_b_instr),
      .slot_ready(slot_ready),
      .slot_finished(slot_finished),
      .slot_pair(slot_pair),
      .slot_producer(slot_producer),
      .slot_partner(slot_partner),
      .slot_unit(slot_unit),
      .slot_ring(slot_ring),
      .slot_ranges(slot_ranges),
      .ring_block(ring_block),
      .mark_valid(mark_valid),
      .mark_slot(mark_slot),
      .mark_pair_valid(mark_pair_valid),
      .mark_pair_slot(mark_pair_slot),
      .done_valid(done_valid),
      .done_slot(done_slot),
      .done_status(done_status),
      .poison_valid(poison_valid),
      .poison_slot(poison_slot),
      .poison_status(poison_status),
      .update_valid(update_valid),
      .update_set(update_set),
      .update_ranges(update_ranges),
      .cpl_room(cpl_room),
      .rec_valid(rec_valid),
      .rec_tag(rec_tag),
      .rec_ring(rec_ring),
      .rec_status(rec_status),
      .rec_index(rec_index),
      .rec_opcode(rec_opcode),
      .rec_seq(rec_seq),
      .window_count(window_count),
      .ring_in_window(window_rings)
  );

  // memory-unit loads as they enter the window
  reg preview_valid_reg;
  reg [SLOT_W-1:0] preview_slot_reg;
  reg [`DBF_INSTR_W-1:0] preview_instr_reg;

  wire [SLOT_W-1:0] mem_push_slot = queue_push_slot[`DBF_UNIT_MEM*SLOT_W+:SLOT_W];
  wire [`DBF_INSTR_W-1:0] mem_push_instr = (ram_b_write && ram_b_slot == mem_push_slot)
      ? ram_b_instr : ram_a_instr;
  wire [`DBF_OP_W-1:0] mem_push_opcode = mem_push_instr[`DBF_F_OPCODE];
  wire mem_push_load = (mem_push_opcode == `DBF_OP_LOAD) || (mem_push_opcode == `DBF_OP_LOAD2D)
      || (mem_push_opcode == `DBF_OP_MODLOAD);

  always @(posedge clk) begin
    if (rst) begin
      preview_valid_reg <= 1'b0;
    end else begin
      preview_valid_reg <= queue_push[`DBF_UNIT_MEM] && mem_push_load;
    end
  end

  always @(posedge clk) begin
    preview_slot_reg  <= mem_push_slot;
    preview_instr_reg <= mem_push_instr;
  end

  assign m_preview_valid = preview_valid_reg;
  assign m_preview_slot  = preview_slot_reg;
  assign m_preview_instr = preview_instr_reg;

  // issue
  wire [20*RANGE_W-1:0] check_ranges;
  wire [9:0] check_hit;
  wire issue_idle;

  dbf_cp_issue #(
      .WINDOW_DEPTH(W),
      .RANGE_W(RANGE_W),
      .UNITS_PRESENT(UNITS_PRESENT)
  ) u_issue (
      .clk(clk),
      .rst(rst),
      .queue_push(queue_push),
      .queue_push_slot(queue_push_slot),
      .queue_push_partner(queue_push_partner),
      .queue_pop(queue_pop),
      .ram_a_write(ram_a_write),
      .ram_a_slot(ram_a_slot),
      .ram_a_instr(ram_a_instr),
      .ram_b_write(ram_b_write),
      .ram_b_slot(ram_b_slot),
      .ram_b_instr(ram_b_instr),
      .slot_ready(slot_ready),
      .slot_finished(slot_finished),
      .slot_pair(slot_pair),
      .slot_producer(slot_producer),
      .slot_partner(slot_partner),
      .slot_unit(slot_unit),
      .slot_ring(slot_ring),
      .slot_ranges(slot_ranges),
      .ring_block(ring_block),
      .mark_valid(mark_valid),
      .mark_slot(mark_slot),
      .mark_pair_valid(mark_pair_valid),
      .mark_pair_slot(mark_pair_slot),
      .check_ranges(check_ranges),
      .check_hit(check_hit),
      .poison_valid(poison_valid),
      .poison_slot(poison_slot),
      .poison_status(poison_status),
      .done_valid(done_valid),
      .done_slot(done_slot),
      .done_status(done_status),
      .m_issue_valid(m_issue_valid),
      .m_issue_ready(m_issue_ready),
      .m_issue_instr(m_issue_instr),
      .m_issue_slot(m_issue_slot),
      .m_issue_chain_in(m_issue_chain_in),
      .m_issue_chain_out(m_issue_chain_out),
      .s_done_valid(s_done_valid),
      .s_done_ready(s_done_ready),
      .s_done_slot(s_done_slot),
      .s_done_status(s_done_status),
      .chain_route_valid(chain_route_valid),
      .chain_route_producer(chain_route_producer),
      .chain_route_consumer(chain_route_consumer),
      .chain_out_room(chain_out_room),
      .chain_in_room(chain_in_room),
      .unit_clock_ready(unit_clock_ready),
      .unit_lookahead(unit_lookahead),
      .unit_busy(unit_busy),
      .issue_idle(issue_idle)
  );

  // poison bits
  dbf_cp_poison #(
      .NUM_BUFFERS(NUM_BUFFERS),
      .RANGE_W(RANGE_W)
  ) u_poison (
      .clk(clk),
      .rst(rst),
      .retained_rst(retained_rst),
      .update_valid(update_valid),
      .update_set(update_set),
      .update_ranges(update_ranges),
      .check_ranges(check_ranges),
      .check_hit(check_hit)
  );

  // completion records
  wire cpl_idle;

  dbf_cp_cpl u_cpl (
      .clk(clk),
      .rst(rst),
      .retained_rst(retained_rst),
      .cfg_cpl_base(cfg_cpl_base),
      .cfg_cpl_size(cfg_cpl_size),
      .cfg_cpl_head(cfg_cpl_head),
      .cfg_cpl_size_write(cfg_cpl_size_write),
      .rec_valid(rec_valid),
      .rec_tag(rec_tag),
      .rec_ring(rec_ring),
      .rec_status(rec_status),
      .rec_index(rec_index),
      .rec_opcode(rec_opcode),
      .rec_seq(rec_seq),
      .room(cpl_room),
      .m_cpl_req_valid(m_cpl_req_valid),
      .m_cpl_req_ready(m_cpl_req_ready),
      .m_cpl_req_addr(m_cpl_req_addr),
      .m_cpl_req_data(m_cpl_req_data),
      .s_cpl_rsp_valid(s_cpl_rsp_valid),
      .s_cpl_rsp_resp(s_cpl_rsp_resp),
      .cpl_tail(cpl_tail),
      .evt_cpl_written(evt_cpl_written),
      .evt_cpl_error(evt_cpl_error),
      .evt_cpl_error_resp(evt_cpl_error_resp),
      .evt_cpl_error_addr(evt_cpl_error_addr),
      .cpl_idle(cpl_idle)
  );

  // a halt pulse marks the first failure of a ring only
  reg halt_event_reg;

  always @(posedge clk) begin
    if (rst) begin
      halt_event_reg <= 1'b0;
    end else begin
      halt_event_reg <= halt_valid && !ring_halted[halt_ring];
    end
  end

  assign evt_ring_halt = halt_event_reg;
  assign cp_idle = (window_count == 7'd0) && fetch_idle && !decode_busy && !pair_busy
      && issue_idle && cpl_idle;

endmodule
