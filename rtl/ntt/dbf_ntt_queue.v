module dbf_ntt_queue #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] count
);

  // the head sits in the read register of the RAM, which holds until the
  // next read, so the RAM keeps one entry fewer than the queue
  localparam RAM_DEPTH = DEPTH - 1;
  localparam PTR_W = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;
  localparam integer LAST_ENTRY = RAM_DEPTH - 1;
  localparam integer FULL_COUNT = DEPTH;

  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [COUNT_W-1:0] stored_reg;
  reg                head_valid_reg;
  reg  [COUNT_W-1:0] count_reg;

  // the counts are stale, or random after power-up, until the first reset
  // edge, so the RAM is kept quiet while rst is high
  wire               push = !rst && s_valid && s_ready;
  wire               pop = m_valid && m_ready;
  wire               stored_any = (stored_reg != {COUNT_W{1'b0}});
  wire               read = !rst && stored_any && (!head_valid_reg || pop);

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      stored_reg <= {COUNT_W{1'b0}};
      head_valid_reg <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST_ENTRY[PTR_W-1:0]) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (read) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST_ENTRY[PTR_W-1:0]) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (push && !read) begin
        stored_reg <= stored_reg + 1'b1;
      end else if (read && !push) begin
        stored_reg <= stored_reg - 1'b1;
      end
      if (read) begin
        head_valid_reg <= 1'b1;
      end else if (pop) begin
        head_valid_reg <= 1'b0;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  dbf_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk    (clk),
      .sleep  (1'b0),
      .rd_en  (read),
      .rd_addr(rd_ptr_reg),
      .rd_data(m_data),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data)
  );

  assign s_ready = (count_reg != FULL_COUNT[COUNT_W-1:0]);
  assign m_valid = head_valid_reg;
  assign count   = count_reg;

endmodule
