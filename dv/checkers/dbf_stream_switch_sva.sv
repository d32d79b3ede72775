`include "dbf_defs.vh"

module dbf_stream_switch_sva #(
    parameter int LANES = 256,
    parameter int ROUTE_DEPTH = 8
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   chain_route_valid,
    input logic [`DBF_UNIT_W-1:0] chain_route_producer,
    input logic [`DBF_UNIT_W-1:0] chain_route_consumer,
    input logic [            3:0] s_chain_valid,
    input logic [            3:0] s_chain_ready,
    input logic [ 4*32*LANES-1:0] s_chain_data,
    input logic [            3:0] s_chain_last,
    input logic [            2:0] m_chain_valid,
    input logic [            2:0] m_chain_ready,
    input logic [ 3*32*LANES-1:0] m_chain_data,
    input logic [            2:0] m_chain_last,
    input logic                   route_overflow
);

  localparam int DATA_W = 32 * LANES;
  localparam int ROW_W = DATA_W + 1;
  localparam int PRODUCERS = 4;
  localparam int CONSUMERS = 3;
  localparam int SLOTS = 2;

  // producer order NTT, EWU, KXU, P2U and consumer order EWU, NTT, P2U
  function automatic int producer_index(logic [`DBF_UNIT_W-1:0] unit);
    case (unit)
      `DBF_UNIT_NTT: return 0;
      `DBF_UNIT_EWU: return 1;
      `DBF_UNIT_KXU: return 2;
      `DBF_UNIT_P2U: return 3;
      default: return -1;
    endcase
  endfunction

  function automatic int consumer_index(logic [`DBF_UNIT_W-1:0] unit);
    case (unit)
      `DBF_UNIT_EWU: return 0;
      `DBF_UNIT_NTT: return 1;
      `DBF_UNIT_P2U: return 2;
      default: return -1;
    endcase
  endfunction

  int route_producer;
  int route_consumer;
  always_comb begin
    route_producer = producer_index(chain_route_producer);
    route_consumer = consumer_index(chain_route_consumer);
  end

  // reference route queues and rows, heads at entry 0
  int producer_route[PRODUCERS][ROUTE_DEPTH];
  int producer_count[PRODUCERS];
  int consumer_route[CONSUMERS][ROUTE_DEPTH];
  int consumer_count[CONSUMERS];
  logic [ROW_W-1:0] rows[CONSUMERS][SLOTS];
  int row_count[CONSUMERS];
  bit reset_seen = 1'b0;
  bit rst_past = 1'b1;

  wire producer_full = route_producer >= 0 && producer_count[route_producer] == ROUTE_DEPTH;
  wire consumer_full = route_consumer >= 0 && consumer_count[route_consumer] == ROUTE_DEPTH;

  // routes that the reference holds live
  logic [PRODUCERS-1:0] live;
  logic [PRODUCERS-1:0] room;
  int target[PRODUCERS];
  always_comb begin
    for (int p = 0; p < PRODUCERS; p++) begin
      target[p] = producer_count[p] != 0 ? producer_route[p][0] : 0;
      live[p] = producer_count[p] != 0 && consumer_count[target[p]] != 0
          && consumer_route[target[p]][0] == p;
      room[p] = row_count[target[p]] != SLOTS;
    end
  end

  // transfers
  wire [3:0] taken = s_chain_valid & s_chain_ready;
  wire [2:0] row_out = m_chain_valid & m_chain_ready;
  logic [CONSUMERS-1:0] row_in;
  logic [ROW_W-1:0] row_in_data[CONSUMERS];
  logic [CONSUMERS-1:0] route_done;
  int row_in_count[CONSUMERS];
  always_comb begin
    for (int c = 0; c < CONSUMERS; c++) begin
      row_in[c] = 1'b0;
      row_in_data[c] = '0;
      route_done[c] = 1'b0;
      row_in_count[c] = 0;
      for (int p = 0; p < PRODUCERS; p++) begin
        if (taken[p] && target[p] == c) begin
          row_in[c] = 1'b1;
          row_in_data[c] = {s_chain_last[p], s_chain_data[p*DATA_W+:DATA_W]};
          route_done[c] = s_chain_last[p];
          row_in_count[c]++;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    rst_past <= rst;
    if (rst) begin
      reset_seen <= 1'b1;
      for (int p = 0; p < PRODUCERS; p++) producer_count[p] <= 0;
      for (int c = 0; c < CONSUMERS; c++) begin
        consumer_count[c] <= 0;
        row_count[c] <= 0;
      end
    end else begin
      for (int p = 0; p < PRODUCERS; p++) begin
        automatic bit pop = taken[p] && s_chain_last[p];
        automatic bit push = chain_route_valid && route_producer == p && !producer_full;
        for (int i = 0; i < ROUTE_DEPTH; i++) begin
          if (pop && i + 1 < ROUTE_DEPTH) producer_route[p][i] <= producer_route[p][i+1];
          if (push && i == producer_count[p] - int'(pop))
            producer_route[p][i] <= route_consumer < 0 ? 0 : route_consumer;
        end
        producer_count[p] <= producer_count[p] + int'(push) - int'(pop);
      end

      for (int c = 0; c < CONSUMERS; c++) begin
        automatic bit pop = route_done[c];
        automatic bit push = chain_route_valid && route_consumer == c && !consumer_full;
        for (int i = 0; i < ROUTE_DEPTH; i++) begin
          if (pop && i + 1 < ROUTE_DEPTH) consumer_route[c][i] <= consumer_route[c][i+1];
          if (push && i == consumer_count[c] - int'(pop))
            consumer_route[c][i] <= route_producer < 0 ? 0 : route_producer;
        end
        consumer_count[c] <= consumer_count[c] + int'(push) - int'(pop);

        if (row_out[c]) rows[c][0] <= rows[c][1];
        if (row_in[c]) rows[c][row_count[c]-int'(row_out[c])] <= row_in_data[c];
        row_count[c] <= row_count[c] + int'(row_in[c]) - int'(row_out[c]);
      end
    end
  end

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      chain_route_valid |-> route_producer >= 0 && route_consumer >= 0)
  else $error("dbf_stream_switch %m: route names a unit that is not on the switch");
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      route_overflow == (chain_route_valid && (producer_full || consumer_full)))
  else $error("dbf_stream_switch %m: route overflow flag wrong");

  for (genvar p = 0; p < PRODUCERS; p++) begin : g_producer
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        s_chain_ready[p] == (live[p] && room[p] && !rst_past))
    else $error("dbf_stream_switch %m: producer %0d ready off its live route", p);
  end

  for (genvar c = 0; c < CONSUMERS; c++) begin : g_consumer
    assert property (@(posedge clk) disable iff (rst || !reset_seen) row_in_count[c] <= 1)
    else $error("dbf_stream_switch %m: two producers into consumer %0d", c);
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_chain_valid[c] == (row_count[c] != 0))
    else $error("dbf_stream_switch %m: consumer %0d row lost or invented", c);
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        m_chain_valid[c] |-> {m_chain_last[c], m_chain_data[c*DATA_W+:DATA_W]} == rows[c][0])
    else $error("dbf_stream_switch %m: consumer %0d row out of route order", c);
  end

endmodule

bind dbf_stream_switch dbf_stream_switch_sva #(
    .LANES      (LANES),
    .ROUTE_DEPTH(ROUTE_DEPTH)
) u_stream_switch_sva (
    .clk                 (clk),
    .rst                 (rst),
    .chain_route_valid   (chain_route_valid),
    .chain_route_producer(chain_route_producer),
    .chain_route_consumer(chain_route_consumer),
    .s_chain_valid       (s_chain_valid),
    .s_chain_ready       (s_chain_ready),
    .s_chain_data        (s_chain_data),
    .s_chain_last        (s_chain_last),
    .m_chain_valid       (m_chain_valid),
    .m_chain_ready       (m_chain_ready),
    .m_chain_data        (m_chain_data),
    .m_chain_last        (m_chain_last),
    .route_overflow      (route_overflow)
);
