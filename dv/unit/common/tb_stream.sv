// kind 0 is dbf_fifo, kind 1 is dbf_skid
module tb_stream_core #(
    parameter int KIND   = 0,
    parameter int DEPTH  = 4,
    parameter int WIDTH  = 24,
    parameter int SEED   = 1,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output bit   done,
    output int   checks,
    output int   errors
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic rst;
  logic s_valid;
  logic s_ready;
  logic [WIDTH-1:0] s_data;
  logic m_valid;
  logic m_ready;
  logic [WIDTH-1:0] m_data;
  logic [COUNT_W-1:0] count;

  if (KIND == 0) begin : g_fifo
    dbf_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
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
  end else begin : g_skid
    dbf_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk(clk),
        .rst(rst),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data(s_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data(m_data)
    );
    assign count = '0;
  end

  logic [WIDTH-1:0] model[$];
  int valid_percent;
  int ready_percent;
  int stream_transfers;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 10) $display("stream kind %0d depth %0d: %s", KIND, DEPTH, what);
    end
  endtask

  // one cycle of traffic, sampled just before the edge
  bit reset_before;

  task automatic step(input bit in_reset);
    bit push;
    bit pop;
    #4;
    push = s_valid && s_ready;
    pop  = m_valid && m_ready;
    if (in_reset) begin
      if (reset_before) check(!(KIND == 1 && s_ready), "s_ready high in reset");
      push = 0;
      pop  = 0;
    end
    if (pop) begin
      check(model.size() != 0, "output with nothing queued");
      if (model.size() != 0) check(m_data === model.pop_front(), "data out of order");
      stream_transfers++;
    end
    if (push) model.push_back(s_data);
    if (KIND == 0 && !in_reset) begin
      check(count == COUNT_W'(model.size() - (push ? 1 : 0) + (pop ? 1 : 0)), "count");
    end
    if (KIND == 1 && !in_reset) begin
      check(model.size() <= 2, "skid holds more than two words");
    end
    reset_before = in_reset;
    @(posedge clk);
    #1;
    if (!s_valid || push) begin
      s_valid = ($urandom_range(1, 100) <= valid_percent);
      s_data  = WIDTH'($urandom());
    end
    m_ready = ($urandom_range(1, 100) <= ready_percent);
  endtask

  initial begin
    void'($urandom(SEED));
    checks = 0;
    errors = 0;
    done = 0;
    rst = 1'b1;
    s_valid = 1'b0;
    s_data = '0;
    m_ready = 1'b0;
    valid_percent = 50;
    ready_percent = 50;
    repeat (3) step(1'b1);
    rst = 1'b0;

    for (int phase = 0; phase < 10; phase++) begin
      int rates[5][2] = '{'{90, 30}, '{30, 90}, '{100, 100}, '{50, 50}, '{100, 60}};
      valid_percent = rates[phase%5][0];
      ready_percent = rates[phase%5][1];
      repeat (CYCLES / 10) step(1'b0);

      // reset in mid-traffic, then offer a word in the first cycle after
      if (phase == 4) begin
        rst = 1'b1;
        step(1'b1);
        step(1'b1);
        model.delete();
        rst = 1'b0;
        s_valid = 1'b1;
        s_data = WIDTH'($urandom());
      end
    end

    // full rate with both sides always willing
    valid_percent = 100;
    ready_percent = 100;
    repeat (10) step(1'b0);
    stream_transfers = 0;
    repeat (200) step(1'b0);
    if (DEPTH > 1) check(stream_transfers == 200, "not one word per cycle at full rate");

    // drain
    valid_percent = 0;
    repeat (DEPTH + 4) step(1'b0);
    check(model.size() == 0, "words left behind");
    done = 1;
  end

endmodule

module tb_fifo;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  bit done  [3];
  int checks[3];
  int errors[3];

  tb_stream_core #(
      .KIND (0),
      .DEPTH(4),
      .SEED (11)
  ) u_depth4 (
      .clk(clk),
      .done(done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  tb_stream_core #(
      .KIND (0),
      .DEPTH(5),
      .SEED (12)
  ) u_depth5 (
      .clk(clk),
      .done(done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  tb_stream_core #(
      .KIND (0),
      .DEPTH(1),
      .SEED (13)
  ) u_depth1 (
      .clk(clk),
      .done(done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );

  initial begin
    int total_checks;
    int total_errors;
    wait (done[0] && done[1] && done[2]);
    total_checks = checks[0] + checks[1] + checks[2];
    total_errors = errors[0] + errors[1] + errors[2];
    $display("fifo: %0d checks, %0d errors", total_checks, total_errors);
    if (total_errors != 0 || checks[0] == 0 || checks[1] == 0 || checks[2] == 0)
      $fatal(1, "fifo test failed");
    $finish;
  end

endmodule

module tb_skid;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  bit done;
  int checks;
  int errors;

  tb_stream_core #(
      .KIND (1),
      .DEPTH(2),
      .SEED (21)
  ) u_skid (
      .clk(clk),
      .done(done),
      .checks(checks),
      .errors(errors)
  );

  initial begin
    wait (done);
    $display("skid: %0d checks, %0d errors", checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "skid test failed");
    $finish;
  end

endmodule
