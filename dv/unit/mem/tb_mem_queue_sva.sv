module tb_mem_ring_queue_sva #(
    parameter int COUNT_W = 5
) (
    input logic               clk,
    input logic               rst,
    input logic               fetch_offered,
    input logic               fetch_ready,
    input logic [COUNT_W-1:0] fetch_count,
    input logic [COUNT_W-1:0] fetch_tag_count
);

  // a fetch is issued only with room for all its beats
  assert property (@(posedge clk) disable iff (rst) fetch_offered |-> fetch_ready)
  else $error("ring fetch beat refused by its buffer");

  // beats and their tags stay in step
  assert property (@(posedge clk) disable iff (rst) fetch_tag_count == fetch_count)
  else $error("ring fetch tags out of step with their beats");

endmodule

module tb_mem_wr_queue_sva #(
    parameter int COUNT_W = 2
) (
    input logic               clk,
    input logic               rst,
    input logic               row_offered,
    input logic               row_ready,
    input logic [COUNT_W-1:0] row_count,
    input logic [COUNT_W-1:0] last_count
);

  // read data has no back-pressure, so a full buffer would drop the row
  assert property (@(posedge clk) disable iff (rst) row_offered |-> row_ready)
  else $error("scratchpad row arrived at a full row buffer");

  // rows and their last flags stay in step
  assert property (@(posedge clk) disable iff (rst) last_count == row_count)
  else $error("row last flags out of step with their rows");

endmodule

bind dbf_mem_ring tb_mem_ring_queue_sva #(
    .COUNT_W(FETCH_COUNT_W)
) u_ring_queue_sva (
    .clk            (clk),
    .rst            (rst),
    .fetch_offered  (m_axi_rvalid && r_fetch),
    .fetch_ready    (fetch_ready),
    .fetch_count    (fetch_count),
    .fetch_tag_count(fetch_tag_count)
);

bind dbf_mem_wr tb_mem_wr_queue_sva #(
    .COUNT_W(BUF_COUNT_W)
) u_wr_queue_sva (
    .clk        (clk),
    .rst        (rst),
    .row_offered(rsp_arrive && s_rd_rsp_valid),
    .row_ready  (row_ready),
    .row_count  (row_count),
    .last_count (last_count)
);
