module dbf_fifo_formal #(
    parameter int WIDTH = 2,
    parameter int DEPTH = 3
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic s_ready;
  logic m_valid;
  logic [WIDTH-1:0] m_data;
  logic [COUNT_W-1:0] count;

  dbf_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (rst);

  // reference queue, head at entry 0
  logic [WIDTH-1:0] shadow[DEPTH];
  logic [COUNT_W-1:0] shadow_count;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      shadow_count <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (pop && i + 1 < DEPTH) shadow[i] <= shadow[i+1];
        if (push && i == int'(shadow_count) - int'(pop)) shadow[i] <= s_data;
      end
      shadow_count <= shadow_count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // same words in the same order, with exact full and empty
  always_comb begin
    if (!rst) begin
      assert (count == shadow_count);
      assert (s_ready == (shadow_count != COUNT_W'(DEPTH)));
      assert (m_valid == (shadow_count != '0));
      assert (!m_valid || m_data == shadow[0]);
    end
  end

endmodule
