module dbf_skid_formal #(
    parameter int WIDTH = 2
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready
);

  localparam int SLOTS = 2;

  logic s_ready;
  logic m_valid;
  logic [WIDTH-1:0] m_data;

  dbf_skid #(
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (rst);

  logic rst_past = 1'b1;
  always_ff @(posedge clk) rst_past <= rst;

  // reference queue, head at entry 0
  logic [WIDTH-1:0] shadow[SLOTS];
  logic [1:0] shadow_count;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      shadow_count <= '0;
    end else begin
      if (pop) shadow[0] <= shadow[1];
      if (push) shadow[int'(shadow_count)-int'(pop)] <= s_data;
      shadow_count <= shadow_count + 2'(push) - 2'(pop);
    end
  end

  // same words in the same order, ready registered so closed for a cycle after reset
  always_comb begin
    if (!rst) begin
      assert (shadow_count <= 2'(SLOTS));
      assert (s_ready == (shadow_count != 2'(SLOTS) && !rst_past));
      assert (m_valid == (shadow_count != '0));
      assert (!m_valid || m_data == shadow[0]);
    end
  end

endmodule
