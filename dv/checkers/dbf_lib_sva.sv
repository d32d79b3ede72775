module dbf_ref_queue #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input  logic             clk,
    input  logic             rst,
    input  logic             push,
    input  logic             pop,
    input  logic [WIDTH-1:0] push_data,
    output int               count,
    output logic [WIDTH-1:0] head,
    output bit               reset_seen
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] shadow[DEPTH];
  logic [PTR_W-1:0] shadow_head;
  logic [PTR_W-1:0] shadow_tail;

  initial reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) begin
      shadow_head <= '0;
      shadow_tail <= '0;
      count       <= 0;
      reset_seen  <= 1'b1;
    end else begin
      if (push) begin
        shadow[shadow_tail] <= push_data;
        shadow_tail <= (32'(shadow_tail) == DEPTH - 1) ? '0 : shadow_tail + 1'b1;
      end
      if (pop) begin
        shadow_head <= (32'(shadow_head) == DEPTH - 1) ? '0 : shadow_head + 1'b1;
      end
      count <= count + int'(push) - int'(pop);
    end
  end

  assign head = shadow[shadow_head];

endmodule

module dbf_fifo_sva #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst,
    input logic               s_valid,
    input logic               s_ready,
    input logic [  WIDTH-1:0] s_data,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [COUNT_W-1:0] count
);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // output handshake
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid);
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> $stable(m_data));

  // occupancy
  assert property (@(posedge clk) disable iff (rst) count <= COUNT_W'(DEPTH));
  assert property (@(posedge clk) disable iff (rst) count == COUNT_W'(DEPTH) |-> !s_ready);
  assert property (@(posedge clk) disable iff (rst) count == '0 |-> !m_valid);
  assert property (@(posedge clk) disable iff (rst) m_valid == (count != '0));
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )));

  // reference queue
  int shadow_count;
  logic [WIDTH-1:0] shadow_head_word;
  bit reset_seen;

  dbf_ref_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ref (
      .clk       (clk),
      .rst       (rst),
      .push      (push),
      .pop       (pop),
      .push_data (s_data),
      .count     (shadow_count),
      .head      (shadow_head_word),
      .reset_seen(reset_seen)
  );

  // same words in the same order, with exact full and empty
  assert property (@(posedge clk) disable iff (rst || !reset_seen) int'(count) == shadow_count)
  else $error("dbf_fifo %m: count differs from the words held");
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      s_ready == (shadow_count != DEPTH) && m_valid == (shadow_count != 0))
  else $error("dbf_fifo %m: full or empty wrong");
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_valid |-> m_data == shadow_head_word)
  else $error("dbf_fifo %m: word lost, repeated or out of order");

endmodule

module dbf_skid_sva #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic             m_valid_reg,
    input logic             skid_valid_reg
);

  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid);
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> $stable(m_data));

  // skid holds a word only behind a full output, and input stops then
  assert property (@(posedge clk) disable iff (rst) skid_valid_reg |-> m_valid_reg);
  assert property (@(posedge clk) disable iff (rst) skid_valid_reg |-> !s_ready);
  assert property (@(posedge clk) disable iff (rst) !$past(rst) && !skid_valid_reg |-> s_ready);
  assert property (@(posedge clk) rst |=> !s_ready && !m_valid);

  // reference queue of the two slots
  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  logic [WIDTH-1:0] shadow[2];
  int shadow_count;
  bit reset_seen = 1'b0;
  bit rst_past = 1'b1;

  always_ff @(posedge clk) begin
    rst_past <= rst;
    if (rst) begin
      shadow_count <= 0;
      reset_seen   <= 1'b1;
    end else begin
      if (pop) shadow[0] <= shadow[1];
      if (push) shadow[shadow_count-int'(pop)] <= s_data;
      shadow_count <= shadow_count + int'(push) - int'(pop);
    end
  end

  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      shadow_count <= 2 && m_valid == (shadow_count != 0)
      && s_ready == (shadow_count != 2 && !rst_past))
  else $error("dbf_skid %m: full or empty wrong");
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_valid |-> m_data == shadow[0])
  else $error("dbf_skid %m: word lost, repeated or out of order");

endmodule

module dbf_ram_1r1w_sva #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 256,
    parameter int ADDR_W = 8
) (
    input logic              clk,
    input logic              sleep,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr
);

  assert property (@(posedge clk) !(sleep && (rd_en || wr_en)))
  else $error("dbf_ram_1r1w %m: access while asleep");
  assert property (@(posedge clk) rd_en |-> 32'(rd_addr) < DEPTH);
  assert property (@(posedge clk) wr_en |-> 32'(wr_addr) < DEPTH);

endmodule

module dbf_reset_sync_sva #(
    parameter int COPIES = 1
) (
    input logic              clk,
    input logic              rst_in,
    input logic [COPIES-1:0] hold_next,
    input logic [COPIES-1:0] rst_out
);

  bit started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  assert property (@(posedge clk) rst_in |-> &rst_out);
  assert property (@(posedge clk) started && $past(rst_in) |-> &rst_out);

  // a held copy stays asserted, and copies not held in the last cycle agree
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    assert property (@(posedge clk) started && $past(hold_next[copy]) |-> rst_out[copy]);
    assert property (@(posedge clk) started && !rst_in && !$past(hold_next[copy] || hold_next[0])
        |-> rst_out[copy] == rst_out[0]);
  end

endmodule

bind dbf_fifo dbf_fifo_sva #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_sva (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .count(count)
);

module dbf_ram_fifo_sva #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst,
    input logic               s_valid,
    input logic               s_ready,
    input logic [  WIDTH-1:0] s_data,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [COUNT_W-1:0] count
);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // output handshake
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid);
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> $stable(m_data));

  // occupancy
  assert property (@(posedge clk) disable iff (rst) count <= COUNT_W'(DEPTH));
  assert property (@(posedge clk) disable iff (rst) s_ready == (count != COUNT_W'(DEPTH)));
  assert property (@(posedge clk) disable iff (rst) m_valid |-> count != '0);
  assert property (@(posedge clk) rst |=> !m_valid);

  // a word held for a cycle without a pop is at the output
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && $past(
      count != '0
  ) && !$past(
      pop
  ) && count != '0 |-> m_valid);

  // reference queue
  int shadow_count;
  logic [WIDTH-1:0] shadow_head_word;
  bit reset_seen;

  dbf_ref_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ref (
      .clk       (clk),
      .rst       (rst),
      .push      (push),
      .pop       (pop),
      .push_data (s_data),
      .count     (shadow_count),
      .head      (shadow_head_word),
      .reset_seen(reset_seen)
  );

  // same words in the same order
  assert property (@(posedge clk) disable iff (rst || !reset_seen) int'(count) == shadow_count)
  else $error("dbf_ram_fifo %m: count differs from the words held");
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      m_valid |-> m_data == shadow_head_word)
  else $error("dbf_ram_fifo %m: word lost, repeated or out of order");

endmodule

bind dbf_ram_fifo dbf_ram_fifo_sva #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_ram_fifo_sva (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .count(count)
);

bind dbf_skid dbf_skid_sva #(
    .WIDTH(WIDTH)
) u_skid_sva (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .m_valid_reg(m_valid_reg),
    .skid_valid_reg(skid_valid_reg)
);

bind dbf_wide_skid dbf_skid_sva #(
    .WIDTH(WIDTH)
) u_skid_sva (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .m_valid_reg(m_valid_reg),
    .skid_valid_reg(skid_valid_reg)
);

bind dbf_ram_1r1w dbf_ram_1r1w_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_sva (
    .clk(clk),
    .sleep(sleep),
    .rd_en(rd_en),
    .rd_addr(rd_addr),
    .wr_en(wr_en),
    .wr_addr(wr_addr)
);

bind dbf_reset_sync dbf_reset_sync_sva #(
    .COPIES(COPIES)
) u_reset_sync_sva (
    .clk(clk),
    .rst_in(rst_in),
    .hold_next(hold_next),
    .rst_out(rst_out)
);

module dbf_copy_reg_sva #(
    parameter int WIDTH  = 1,
    parameter int COPIES = 1
) (
    input logic                    clk,
    input logic                    rst,
    input logic [       WIDTH-1:0] d,
    input logic [COPIES*WIDTH-1:0] q
);

  // every copy follows its source one cycle later
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    assert property (@(posedge clk) disable iff (rst) !$past(
        rst
    ) |-> q[copy*WIDTH+:WIDTH] == $past(
        d
    ));
  end

endmodule

bind dbf_copy_reg dbf_copy_reg_sva #(
    .WIDTH (WIDTH),
    .COPIES(COPIES)
) u_copy_reg_sva (
    .clk(clk),
    .rst(rst),
    .d  (d),
    .q  (q)
);
