`include "dbf_defs.vh"

module tb_stream_switch;

  localparam LANES = 2;
  localparam DATA_W = 32 * LANES;
  localparam PAIRS = 400;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic chain_route_valid;
  logic [`DBF_UNIT_W-1:0] chain_route_producer;
  logic [`DBF_UNIT_W-1:0] chain_route_consumer;
  logic [3:0] s_chain_valid;
  logic [3:0] s_chain_ready;
  logic [4*DATA_W-1:0] s_chain_data;
  logic [3:0] s_chain_last;
  logic [2:0] m_chain_valid;
  logic [2:0] m_chain_ready;
  logic [3*DATA_W-1:0] m_chain_data;
  logic [2:0] m_chain_last;
  logic route_overflow;
  logic [`DBF_NUM_UNITS-1:0] chain_out_room;
  logic [`DBF_NUM_UNITS-1:0] chain_in_room;

  dbf_stream_switch #(
      .LANES(LANES)
  ) dut (
      .clk                 (clk),
      .rst                 (rst),
      .chain_route_valid   (chain_route_valid),
      .chain_route_producer(chain_route_producer),
      .chain_route_consumer(chain_route_consumer),
      .chain_out_room      (chain_out_room),
      .chain_in_room       (chain_in_room),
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

  // unit numbers of the producers and consumers
  localparam logic [`DBF_UNIT_W-1:0] PROD_UNIT[4] = '{`DBF_UNIT_NTT, `DBF_UNIT_EWU,
                                                     `DBF_UNIT_KXU, `DBF_UNIT_P2U};
  localparam logic [`DBF_UNIT_W-1:0] CONS_UNIT[3] = '{`DBF_UNIT_EWU, `DBF_UNIT_NTT,
                                                     `DBF_UNIT_P2U};

  int pair_producer[PAIRS];
  int pair_consumer[PAIRS];
  int pair_rows[PAIRS];
  int prod_queue[4][$];
  int cons_queue[3][$];
  int prod_row[4];
  int cons_row[3];
  int routes_pushed;
  int rows_checked;
  int pairs_done;
  int errors;

  function automatic logic [DATA_W-1:0] payload(int pair, int row);
    return {pair[31:0], row[31:0]};
  endfunction

  // route pushes while both queues show room, as the command processor sends them
  int full_cycles;

  always @(posedge clk) begin
    if (rst) begin
      chain_route_valid <= 1'b0;
    end else begin
      chain_route_valid <= 1'b0;
      if (!chain_out_room[PROD_UNIT[0]] || !chain_out_room[PROD_UNIT[1]] || !chain_out_room[PROD_UNIT[2]]
          || !chain_out_room[PROD_UNIT[3]] || !chain_in_room[CONS_UNIT[0]] || !chain_in_room[CONS_UNIT[1]]
          || !chain_in_room[CONS_UNIT[2]])
        full_cycles++;
      if (routes_pushed < PAIRS && $urandom_range(0, 2) != 0 && !chain_route_valid
          && chain_out_room[PROD_UNIT[pair_producer[routes_pushed]]]
          && chain_in_room[CONS_UNIT[pair_consumer[routes_pushed]]]) begin
        chain_route_valid <= 1'b1;
        chain_route_producer <= PROD_UNIT[pair_producer[routes_pushed]];
        chain_route_consumer <= CONS_UNIT[pair_consumer[routes_pushed]];
        prod_queue[pair_producer[routes_pushed]].push_back(routes_pushed);
        cons_queue[pair_consumer[routes_pushed]].push_back(routes_pushed);
        routes_pushed <= routes_pushed + 1;
      end
    end
  end

  // producers
  always @(posedge clk) begin
    for (int p = 0; p < 4; p++) begin
      if (rst) begin
        s_chain_valid[p] <= 1'b0;
        prod_row[p] <= 0;
      end else begin
        if (s_chain_valid[p] && s_chain_ready[p]) begin
          if (s_chain_last[p]) begin
            void'(prod_queue[p].pop_front());
            prod_row[p] <= 0;
          end else begin
            prod_row[p] <= prod_row[p] + 1;
          end
          s_chain_valid[p] <= 1'b0;
        end else if (!s_chain_valid[p] && prod_queue[p].size() > 0 && $urandom_range(0, 3) != 0)
        begin
          s_chain_valid[p] <= 1'b1;
          s_chain_data[p*DATA_W+:DATA_W] <= payload(prod_queue[p][0], prod_row[p]);
          s_chain_last[p] <= prod_row[p] == pair_rows[prod_queue[p][0]] - 1;
        end
      end
    end
  end

  // consumers
  always @(posedge clk) begin
    for (int c = 0; c < 3; c++) begin
      if (rst) begin
        m_chain_ready[c] <= 1'b0;
        cons_row[c] <= 0;
      end else begin
        m_chain_ready[c] <= $urandom_range(0, 2) != 0;
        if (m_chain_valid[c] && m_chain_ready[c]) begin
          int pair;
          pair = cons_queue[c].size() > 0 ? cons_queue[c][0] : -1;
          rows_checked++;
          if (pair < 0 || m_chain_data[c*DATA_W+:DATA_W] !== payload(pair, cons_row[c])
              || m_chain_last[c] !== (cons_row[c] == pair_rows[pair] - 1)) begin
            errors++;
            $error("consumer %0d: got %h last %b, expected pair %0d row %0d", c,
                   m_chain_data[c*DATA_W+:DATA_W], m_chain_last[c], pair, cons_row[c]);
          end
          if (m_chain_last[c]) begin
            void'(cons_queue[c].pop_front());
            cons_row[c] <= 0;
            pairs_done++;
          end else begin
            cons_row[c] <= cons_row[c] + 1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst && route_overflow) begin
      errors++;
      $error("route queue overflow");
    end
  end

  initial begin
    for (int i = 0; i < PAIRS; i++) begin
      pair_producer[i] = $urandom_range(0, 3);
      pair_consumer[i] = $urandom_range(0, 2);
      pair_rows[i] = $urandom_range(1, 5);
    end
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    fork
      wait (pairs_done == PAIRS);
      begin
        repeat (200000) @(posedge clk);
        $fatal(1, "watchdog: %0d of %0d pairs done", pairs_done, PAIRS);
      end
    join_any
    repeat (10) @(posedge clk);
    if (errors != 0 || rows_checked == 0 || full_cycles == 0) begin
      $fatal(1, "stream switch: %0d errors in %0d rows, %0d cycles with a full route queue", errors,
             rows_checked, full_cycles);
    end
    $display("stream switch: %0d pairs, %0d rows checked, %0d cycles with a full route queue", pairs_done,
             rows_checked, full_cycles);
    $finish;
  end

endmodule
