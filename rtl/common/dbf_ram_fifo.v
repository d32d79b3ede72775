module dbf_ram_fifo #(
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

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_ENTRY = DEPTH - 1;
  localparam integer FULL_COUNT = DEPTH;

  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] unread_reg;
  reg head_valid_reg;

  // the counts are random until the reset has cleared them, so the RAM is
  // kept quiet while rst is high
  wire push = !rst && s_valid && s_ready;
  wire pop = head_valid_reg && m_ready;

  // The head is the word in the read register of the RAM, so a word is
  // fetched only once its write has landed, and a push reaches m_valid two
  // cycles later.
  wire fetch = !rst && (unread_reg != {COUNT_W{1'b0}}) && (!head_valid_reg || pop);

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      unread_reg <= {COUNT_W{1'b0}};
      head_valid_reg <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST_ENTRY[PTR_W-1:0]) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (fetch) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST_ENTRY[PTR_W-1:0]) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      count_reg  <= count_reg + {{COUNT_W - 1{1'b0}}, push} - {{COUNT_W - 1{1'b0}}, pop};
      unread_reg <= unread_reg + {{COUNT_W - 1{1'b0}}, push} - {{COUNT_W - 1{1'b0}}, fetch};
      if (fetch) begin
        head_valid_reg <= 1'b1;
      end else if (pop) begin
        head_valid_reg <= 1'b0;
      end
    end
  end

  // storage
  dbf_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(PTR_W)
  ) u_ram (
      .clk(clk),
      .sleep(1'b0),
      .rd_en(fetch),
      .rd_addr(rd_ptr_reg),
      .rd_data(m_data),
      .wr_en(push),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data)
  );

  assign s_ready = (count_reg != FULL_COUNT[COUNT_W-1:0]);
  assign m_valid = head_valid_reg;
  assign count   = count_reg;

endmodule
