`include "dbf_defs.vh"

module dbf_stream_switch_formal #(
    parameter int LANES       = 1,
    parameter int ROUTE_DEPTH = 2
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  chain_route_valid,
    input logic [           1:0] route_producer,
    input logic [           1:0] route_consumer,
    input logic [           3:0] s_chain_valid,
    input logic [4*32*LANES-1:0] s_chain_data,
    input logic [           3:0] s_chain_last,
    input logic [           2:0] m_chain_ready
);

  localparam int DATA_W = 32 * LANES;
  localparam int ROW_W = DATA_W + 1;
  localparam int PRODUCERS = 4;
  localparam int CONSUMERS = 3;
  localparam int SLOTS = 2;
  localparam int ROUTE_COUNT_W = $clog2(ROUTE_DEPTH + 1);

  // producer order NTT, EWU, KXU, P2U and consumer order EWU, NTT, P2U
  localparam logic [`DBF_UNIT_W-1:0] PRODUCER_UNIT[PRODUCERS] = '{
      `DBF_UNIT_NTT,
      `DBF_UNIT_EWU,
      `DBF_UNIT_KXU,
      `DBF_UNIT_P2U
  };
  localparam logic [`DBF_UNIT_W-1:0] CONSUMER_UNIT[CONSUMERS] = '{
      `DBF_UNIT_EWU,
      `DBF_UNIT_NTT,
      `DBF_UNIT_P2U
  };

  logic [3:0] s_chain_ready;
  logic [2:0] m_chain_valid;
  logic [3*DATA_W-1:0] m_chain_data;
  logic [2:0] m_chain_last;
  logic route_overflow;

  dbf_stream_switch #(
      .LANES      (LANES),
      .ROUTE_DEPTH(ROUTE_DEPTH)
  ) dut (
      .clk                 (clk),
      .rst                 (rst),
      .chain_route_valid   (chain_route_valid),
      .chain_route_producer(PRODUCER_UNIT[route_producer]),
      .chain_route_consumer(CONSUMER_UNIT[route_consumer]),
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

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (rst);

  logic rst_past = 1'b1;
  always_ff @(posedge clk) rst_past <= rst;

  // reference route queues, head at entry 0
  logic [1:0] producer_route[PRODUCERS][ROUTE_DEPTH];
  logic [ROUTE_COUNT_W-1:0] producer_count[PRODUCERS];
  logic [1:0] consumer_route[CONSUMERS][ROUTE_DEPTH];
  logic [ROUTE_COUNT_W-1:0] consumer_count[CONSUMERS];

  // reference rows between the switch and each consumer
  logic [ROW_W-1:0] rows[CONSUMERS][SLOTS];
  logic [1:0] row_count[CONSUMERS];

  always_comb assume (route_consumer < 2'(CONSUMERS));

  // a route into a full queue is flagged and dropped by that queue alone
  wire producer_full = producer_count[route_producer] == ROUTE_COUNT_W'(ROUTE_DEPTH);
  wire consumer_full = consumer_count[route_consumer] == ROUTE_COUNT_W'(ROUTE_DEPTH);

  // routes that the reference holds live
  logic [PRODUCERS-1:0] live;
  logic [1:0] target[PRODUCERS];
  always_comb begin
    for (int p = 0; p < PRODUCERS; p++) begin
      target[p] = producer_route[p][0];
      live[p] = producer_count[p] != '0 && target[p] < 2'(CONSUMERS)
          && consumer_count[target[p]] != '0 && consumer_route[target[p]][0] == 2'(p);
    end
  end

  // transfers
  logic [PRODUCERS-1:0] taken;
  logic [CONSUMERS-1:0] row_in;
  logic [ROW_W-1:0] row_in_data[CONSUMERS];
  logic [CONSUMERS-1:0] route_done;
  logic [CONSUMERS-1:0] row_out;
  always_comb begin
    taken   = s_chain_valid & s_chain_ready;
    row_out = m_chain_valid & m_chain_ready;
    for (int c = 0; c < CONSUMERS; c++) begin
      row_in[c] = 1'b0;
      row_in_data[c] = '0;
      route_done[c] = 1'b0;
      for (int p = 0; p < PRODUCERS; p++) begin
        if (taken[p] && target[p] == 2'(c)) begin
          row_in[c] = 1'b1;
          row_in_data[c] = {s_chain_last[p], s_chain_data[p*DATA_W+:DATA_W]};
          route_done[c] = s_chain_last[p];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int p = 0; p < PRODUCERS; p++) producer_count[p] <= '0;
      for (int c = 0; c < CONSUMERS; c++) begin
        consumer_count[c] <= '0;
        row_count[c] <= '0;
      end
    end else begin
      for (int p = 0; p < PRODUCERS; p++) begin
        automatic logic pop = taken[p] && s_chain_last[p];
        automatic logic push = chain_route_valid && route_producer == 2'(p) && !producer_full;
        for (int i = 0; i < ROUTE_DEPTH; i++) begin
          if (pop && i + 1 < ROUTE_DEPTH) producer_route[p][i] <= producer_route[p][i+1];
          if (push && i == int'(producer_count[p]) - int'(pop))
            producer_route[p][i] <= route_consumer;
        end
        producer_count[p] <= producer_count[p] + ROUTE_COUNT_W'(push) - ROUTE_COUNT_W'(pop);
      end

      for (int c = 0; c < CONSUMERS; c++) begin
        automatic logic pop = route_done[c];
        automatic logic push = chain_route_valid && route_consumer == 2'(c) && !consumer_full;
        for (int i = 0; i < ROUTE_DEPTH; i++) begin
          if (pop && i + 1 < ROUTE_DEPTH) consumer_route[c][i] <= consumer_route[c][i+1];
          if (push && i == int'(consumer_count[c]) - int'(pop))
            consumer_route[c][i] <= route_producer;
        end
        consumer_count[c] <= consumer_count[c] + ROUTE_COUNT_W'(push) - ROUTE_COUNT_W'(pop);

        if (row_out[c]) rows[c][0] <= rows[c][1];
        if (row_in[c]) rows[c][int'(row_count[c])-int'(row_out[c])] <= row_in_data[c];
        row_count[c] <= row_count[c] + 2'(row_in[c]) - 2'(row_out[c]);
      end
    end
  end

  always_comb begin
    if (!rst) begin
      assert (route_overflow == (chain_route_valid && (producer_full || consumer_full)));

      // a producer moves only on its live route, while the consumer side has room
      for (int p = 0; p < PRODUCERS; p++) begin
        assert (s_chain_ready[p] == (live[p] && row_count[target[p]] != 2'(SLOTS) && !rst_past));
      end

      // each consumer sees exactly the reference rows, in order
      for (int c = 0; c < CONSUMERS; c++) begin
        assert (row_count[c] <= 2'(SLOTS));
        assert (m_chain_valid[c] == (row_count[c] != '0));
        assert (!m_chain_valid[c] || {m_chain_last[c], m_chain_data[c*DATA_W+:DATA_W]} == rows[c][0]);
      end
    end
  end

endmodule
