module tb_lib_misc;

  localparam int WIDTH = 20;
  localparam int DEPTH = 48;
  localparam int ADDR_W = $clog2(DEPTH);

  logic clk = 1'b0;
  always #5 clk = ~clk;

  int checks = 0;
  int errors = 0;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 10) $display("%s", what);
    end
  endtask

  // ram
  logic sleep;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;

  dbf_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk(clk),
      .sleep(sleep),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // clock gate
  logic gate_enable;
  logic test_enable;
  logic gated_clk;
  int   gated_edges = 0;

  dbf_clock_gate u_gate (
      .clk_in(clk),
      .enable(gate_enable),
      .test_enable(test_enable),
      .clk_out(gated_clk)
  );

  always @(posedge gated_clk) gated_edges++;

  // reset synchronizer
  logic rst_in;
  logic rst_out;

  dbf_reset_sync u_sync (
      .clk(clk),
      .rst_in(rst_in),
      .hold_next(1'b0),
      .rst_out(rst_out)
  );

  task automatic test_ram();
    logic [WIDTH-1:0] model[DEPTH];
    bit known[DEPTH];
    logic [WIDTH-1:0] expected;
    sleep = 1'b0;
    for (int i = 0; i < DEPTH; i++) known[i] = 0;
    for (int cycle = 0; cycle < 20000; cycle++) begin
      rd_en   = $urandom_range(0, 1);
      wr_en   = $urandom_range(0, 1);
      rd_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      wr_addr = ($urandom_range(0, 3) == 0) ? rd_addr : ADDR_W'($urandom_range(0, DEPTH - 1));
      wr_data = WIDTH'($urandom());
      @(posedge clk);
      #1;
      if (rd_en && known[rd_addr]) check(rd_data === model[rd_addr], "ram read data");
      if (wr_en) begin
        model[wr_addr] = wr_data;
        known[wr_addr] = 1;
      end
    end

    // contents and read data hold through sleep
    rd_en = 1'b0;
    wr_en = 1'b0;
    @(posedge clk);
    #1;
    expected = rd_data;
    sleep = 1'b1;
    repeat (20) @(posedge clk);
    #1;
    check(rd_data === expected, "read data moved during sleep");
    sleep = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      rd_en   = 1'b1;
      rd_addr = ADDR_W'(i);
      @(posedge clk);
      #1;
      if (known[i]) check(rd_data === model[i], "ram word lost over sleep");
    end
    rd_en = 1'b0;
  endtask

  task automatic test_clock_gate();
    int edges_before;
    test_enable = 1'b0;
    for (int i = 0; i < 2000; i++) begin
      bit gate_open;
      @(negedge clk);
      gate_open = $urandom_range(0, 1);
      gate_enable = gate_open;
      test_enable = ($urandom_range(0, 7) == 0);
      edges_before = gated_edges;
      // an enable change while the clock is high must not reach clk_out
      @(posedge clk);
      #2;
      gate_enable = !gate_open;
      #1;
      check(gated_clk === (gate_open || test_enable), "gated clock level");
      check(gated_edges == edges_before + ((gate_open || test_enable) ? 1 : 0),
            "gated clock edge count");
    end
  endtask

  task automatic test_reset_sync();
    rst_in = 1'b1;
    #1;
    check(rst_out === 1'b1, "reset not asserted at once");
    repeat (3) @(posedge clk);
    for (int i = 0; i < 50; i++) begin
      int hold_cycles = $urandom_range(1, 5);
      @(negedge clk);
      rst_in = 1'b0;
      @(posedge clk);
      #1;
      check(rst_out === 1'b1, "reset released after one edge");
      @(posedge clk);
      #1;
      check(rst_out === 1'b0, "reset not released after two edges");
      repeat (hold_cycles) @(posedge clk);
      #2;
      rst_in = 1'b1;
      #1;
      check(rst_out === 1'b1, "reset not asserted between edges");
    end
    @(negedge clk);
    rst_in = 1'b0;
  endtask

  initial begin
    void'($urandom(32'h5eed_0003));
    sleep = 1'b0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    gate_enable = 1'b0;
    test_enable = 1'b0;
    rst_in = 1'b0;
    repeat (2) @(posedge clk);
    test_ram();
    test_clock_gate();
    test_reset_sync();
    $display("lib_misc: %0d checks, %0d errors", checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "lib_misc test failed");
    $finish;
  end

endmodule
