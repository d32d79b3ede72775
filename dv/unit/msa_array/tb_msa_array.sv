`include "dbf_defs.vh"

module tb_msa_array #(
    parameter int ROWS  = 4,
    parameter int COLS  = 16,
    parameter int TILES = 240,
    parameter int SEED  = 1
);

  localparam int G = ROWS / 2;
  localparam int TAG_W = 16;
  localparam int ROW_IDX_W = (G > 1) ? $clog2(G) : 1;
  localparam int WORD_DATA_W = 2 * COLS * 32;

  // the step controls lead the step data by LEAD cycles, and row 0 of
  // group 0 leaves LATENCY cycles after the controls of the last step;
  // group 1 follows G later
  localparam int LEAD = 2;
  localparam int LATENCY = LEAD + COLS + G + 13;

  typedef logic signed [31:0] word_t;
  typedef logic signed [127:0] wide_t;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst;

  logic s_step_valid;
  logic s_step_first;
  logic s_step_last;
  logic s_step_split;
  logic [ROWS*32-1:0] s_step_weight;
  logic [WORD_DATA_W-1:0] s_step_data;
  logic [TAG_W-1:0] s_step_tag;
  logic [ROWS*32-1:0] s_step_mod_q;
  logic [ROWS*32-1:0] s_step_mod_q_inv_neg;
  logic [ROWS*32-1:0] step_weight;
  logic [WORD_DATA_W-1:0] step_data;
  logic [TAG_W-1:0] step_tag;
  logic [ROWS*32-1:0] step_mod_q;
  logic [ROWS*32-1:0] step_mod_q_inv_neg;
  logic [1:0] m_out_valid;
  logic [2*ROW_IDX_W-1:0] m_out_row;
  logic [WORD_DATA_W-1:0] m_out_data;
  logic [2*TAG_W-1:0] m_out_tag;
  logic busy;

  dbf_msa_array #(
      .ROWS (ROWS),
      .COLS (COLS),
      .TAG_W(TAG_W)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .s_step_valid(s_step_valid),
      .s_step_first(s_step_first),
      .s_step_last(s_step_last),
      .s_step_split(s_step_split),
      .s_step_weight(s_step_weight),
      .s_step_data(s_step_data),
      .s_step_tag(s_step_tag),
      .s_step_mod_q(s_step_mod_q),
      .s_step_mod_q_inv_neg(s_step_mod_q_inv_neg),
      .m_out_valid(m_out_valid),
      .m_out_row(m_out_row),
      .m_out_data(m_out_data),
      .m_out_tag(m_out_tag),
      .busy(busy)
  );

  // the step data follow their controls through LEAD registers
  logic [ROWS*32-1:0] weight_pipe[LEAD];
  logic [WORD_DATA_W-1:0] data_pipe[LEAD];
  logic [TAG_W-1:0] tag_pipe[LEAD];
  logic [ROWS*32-1:0] mod_q_pipe[LEAD];
  logic [ROWS*32-1:0] mod_q_inv_pipe[LEAD];

  always @(posedge clk) begin
    weight_pipe[0] <= step_weight;
    data_pipe[0] <= step_data;
    tag_pipe[0] <= step_tag;
    mod_q_pipe[0] <= step_mod_q;
    mod_q_inv_pipe[0] <= step_mod_q_inv_neg;
    for (int n = 1; n < LEAD; n++) begin
      weight_pipe[n] <= weight_pipe[n-1];
      data_pipe[n] <= data_pipe[n-1];
      tag_pipe[n] <= tag_pipe[n-1];
      mod_q_pipe[n] <= mod_q_pipe[n-1];
      mod_q_inv_pipe[n] <= mod_q_inv_pipe[n-1];
    end
  end

  assign s_step_weight = weight_pipe[LEAD-1];
  assign s_step_data = data_pipe[LEAD-1];
  assign s_step_tag = tag_pipe[LEAD-1];
  assign s_step_mod_q = mod_q_pipe[LEAD-1];
  assign s_step_mod_q_inv_neg = mod_q_inv_pipe[LEAD-1];

  int checks = 0;
  int errors = 0;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 20) $display("[%0t] %s", $time, what);
    end
  endtask

  int edge_count = 0;
  always @(posedge clk) edge_count <= edge_count + 1;

  function automatic bit [31:0] inverse_neg(bit [31:0] q);
    bit [31:0] inverse = q;
    repeat (5) inverse = inverse * (32'd2 - q * inverse);
    return -inverse;
  endfunction

  function automatic bit [31:0] random_modulus();
    case ($urandom_range(
        0, 7
    ))
      0: return 32'd65537;
      1: return 32'd786433;
      2: return 32'd1179649;
      3: return 32'h7fff_ffff;
      4: return $urandom_range(32'h0001_0001, 32'h0002_0000) | 32'd1;
      5: return $urandom_range(32'h7f00_0000, 32'h7fff_ffff) | 32'd1;
      default: return $urandom_range(32'h0001_0001, 32'h7fff_ffff) | 32'd1;
    endcase
  endfunction

  function automatic word_t random_operand(int extreme_percent);
    if ($urandom_range(1, 100) <= extreme_percent) begin
      case ($urandom_range(
          0, 3
      ))
        0: return word_t'(32'h8000_0000);
        1: return word_t'(32'h7fff_ffff);
        2: return word_t'(32'hffff_ffff);
        default: return word_t'(0);
      endcase
    end
    case ($urandom_range(
        0, 2
    ))
      0: return word_t'($urandom_range(0, 65535)) - 32768;
      default: return word_t'($urandom());
    endcase
  endfunction

  class tile_t;
    int k;
    bit split;
    bit [TAG_W-1:0] tag;
    word_t weight[][];
    word_t data[][];
    bit [31:0] q[ROWS];
    bit [31:0] q_inv_neg[ROWS];

    function new(int k_steps, bit split_mode, int extreme_percent);
      k = k_steps;
      split = split_mode;
      tag = TAG_W'($urandom());
      weight = new[ROWS];
      foreach (weight[r]) begin
        weight[r] = new[k];
        foreach (weight[r][j]) weight[r][j] = random_operand(extreme_percent);
      end
      data = new[k];
      foreach (data[j]) begin
        data[j] = new[2 * COLS];
        foreach (data[j][c]) data[j][c] = random_operand(extreme_percent);
      end
      foreach (q[r]) begin
        q[r] = random_modulus();
        q_inv_neg[r] = inverse_neg(q[r]);
      end
    endfunction

    // reference: exact sum, then sum 2^-64 mod q by 64 halvings
    static function bit [31:0] reduce(wide_t sum, bit [31:0] q);
      wide_t rest;
      bit [63:0] x;
      rest = sum % wide_t'(q);
      if (rest < 0) rest = rest + wide_t'(q);
      x = 64'(rest);
      for (int n = 0; n < 64; n++) x = x[0] ? (x + 64'(q)) >> 1 : x >> 1;
      return x[31:0];
    endfunction

    function bit [31:0] residue(int g, int i, int c, ref int sum_bits);
      wide_t sum = 0;
      int r = g * G + i;
      int column = (split && g == 1) ? COLS + c : c;
      for (int j = 0; j < k; j++) sum += wide_t'(weight[r][j]) * wide_t'(data[j][column]);
      for (int b = 126; b >= 0; b--) begin
        if (sum[b] != sum[127]) begin
          if (b + 1 > sum_bits) sum_bits = b + 1;
          break;
        end
      end
      return reduce(sum, q[r]);
    endfunction

    // every product at one extreme, so the sum sits just inside 72 bits
    function void make_extreme(bit negative);
      for (int r = 0; r < ROWS; r++) begin
        for (int j = 0; j < k; j++) weight[r][j] = word_t'(32'h8000_0000);
      end
      for (int j = 0; j < k; j++) begin
        for (int c = 0; c < 2 * COLS; c++) begin
          data[j][c] = negative ? word_t'(32'h7fff_ffff) : word_t'(32'h8000_0000);
        end
      end
    endfunction
  endclass

  typedef struct {
    bit [TAG_W-1:0] tag;
    int last_edge;
    bit [31:0] residue[G][COLS];
  } expect_t;

  expect_t expected[2][$];
  int rows_seen[2];
  int tiles_done = 0;
  int split_tiles = 0;
  int max_extreme_sum_bits = 0;

  function automatic void push_expected(tile_t tile, int last_edge);
    for (int g = 0; g < 2; g++) begin
      expect_t entry;
      entry.tag = tile.tag;
      entry.last_edge = last_edge;
      for (int i = 0; i < G; i++) begin
        for (int c = 0; c < COLS; c++)
        entry.residue[i][c] = tile.residue(g, i, c, max_extreme_sum_bits);
      end
      expected[g].push_back(entry);
    end
  endfunction

  // output monitor
  always @(posedge clk) begin
    if (!rst) begin
      for (int g = 0; g < 2; g++) begin
        if (m_out_valid[g]) begin
          int row;
          expect_t entry;
          row = int'(m_out_row[g*ROW_IDX_W+:ROW_IDX_W]);
          if (expected[g].size() == 0) begin
            check(0, $sformatf("group %0d row %0d with no tile outstanding", g, row));
          end else begin
            entry = expected[g][0];
            check(row == rows_seen[g], $sformatf(
                  "group %0d row %0d, expected row %0d", g, row, rows_seen[g]));
            check(edge_count - entry.last_edge == LATENCY + g * G + rows_seen[g], $sformatf(
                  "group %0d row %0d after %0d cycles, expected %0d",
                  g,
                  row,
                  edge_count - entry.last_edge,
                  LATENCY + g * G + rows_seen[g]
                  ));
            check(m_out_tag[g*TAG_W+:TAG_W] == entry.tag, $sformatf(
                  "group %0d tag %0h, expected %0h", g, m_out_tag[g*TAG_W+:TAG_W], entry.tag));
            for (int c = 0; c < COLS; c++) begin
              check(m_out_data[32*(g*COLS+c)+:32] == entry.residue[rows_seen[g]][c], $sformatf(
                    "group %0d row %0d column %0d: seen %0d expected %0d",
                    g,
                    rows_seen[g],
                    c,
                    m_out_data[32*(g*COLS+c)+:32],
                    entry.residue[rows_seen[g]][c]
                    ));
            end
            if (rows_seen[g] == G - 1) begin
              rows_seen[g] = 0;
              void'(expected[g].pop_front());
              if (g == 1) tiles_done++;
            end else begin
              rows_seen[g]++;
            end
          end
        end
      end
    end
  end

  // busy covers every tile whose last step the array has taken
  always @(posedge clk) begin
    if (!rst && expected[1].size() > 0 && expected[1][0].last_edge < edge_count) begin
      check(busy, "busy low while rows are outstanding");
    end
  end

  // sender
  int last_step_edge = -1000;
  int bubble_percent = 0;

  task automatic drive_idle();
    logic [ROWS*32-1:0] weight;
    logic [ROWS*32-1:0] mod_q;
    logic [ROWS*32-1:0] mod_q_inv;
    logic [WORD_DATA_W-1:0] data;
    for (int r = 0; r < ROWS; r++) begin
      weight[32*r+:32] = $urandom();
      mod_q[32*r+:32] = $urandom();
      mod_q_inv[32*r+:32] = $urandom();
    end
    for (int c = 0; c < 2 * COLS; c++) data[32*c+:32] = $urandom();
    s_step_valid <= 1'b0;
    s_step_first <= ($urandom_range(0, 1) == 1);
    s_step_last <= ($urandom_range(0, 1) == 1);
    s_step_split <= ($urandom_range(0, 1) == 1);
    step_weight <= weight;
    step_mod_q <= mod_q;
    step_mod_q_inv_neg <= mod_q_inv;
    step_data <= data;
    step_tag <= TAG_W'($urandom());
  endtask

  task automatic drive_step(tile_t tile, int j);
    logic [ROWS*32-1:0] weight;
    logic [ROWS*32-1:0] mod_q;
    logic [ROWS*32-1:0] mod_q_inv;
    logic [WORD_DATA_W-1:0] data;
    bit last = (j == tile.k - 1);
    for (int r = 0; r < ROWS; r++) begin
      weight[32*r+:32] = tile.weight[r][j];
      mod_q[32*r+:32] = last ? tile.q[r] : $urandom();
      mod_q_inv[32*r+:32] = last ? tile.q_inv_neg[r] : $urandom();
    end
    for (int c = 0; c < 2 * COLS; c++) data[32*c+:32] = tile.data[j][c];
    s_step_valid <= 1'b1;
    s_step_first <= (j == 0);
    s_step_last <= last;
    s_step_split <= tile.split;
    step_weight <= weight;
    step_mod_q <= mod_q;
    step_mod_q_inv_neg <= mod_q_inv;
    step_data <= data;
    step_tag <= last ? tile.tag : TAG_W'($urandom());
  endtask

  // sends steps 0 to stop - 1 of a tile, one per edge, with random bubbles
  // and the spacing of last steps kept. Inputs are driven once per edge at
  // most, because Verilator may commit two writes of one edge out of order.
  task automatic send_tile(tile_t tile, int stop);
    for (int j = 0; j < stop; j++) begin
      while ($urandom_range(
          1, 100
      ) <= bubble_percent || (j == tile.k - 1 && edge_count + 1 - last_step_edge < G)) begin
        drive_idle();
        @(posedge clk);
      end
      drive_step(tile, j);
      if (j == tile.k - 1) begin
        last_step_edge = edge_count + 1;
        push_expected(tile, last_step_edge);
        if (tile.split) split_tiles++;
      end
      @(posedge clk);
    end
  endtask

  function automatic tile_t random_tile();
    tile_t tile;
    int k;
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2: k = $urandom_range(1, G + 1);
      3, 4: k = $urandom_range(2, 16);
      5, 6: k = $urandom_range(17, 64);
      default: k = $urandom_range(65, 300);
    endcase
    tile = new(k, ($urandom_range(0, 1) == 1), $urandom_range(0, 3) == 0 ? 40 : 5);
    return tile;
  endfunction

  task automatic wait_drained(int limit);
    int waited = 0;
    drive_idle();
    while ((expected[0].size() > 0 || expected[1].size() > 0 || busy) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, "array did not drain");
  endtask

  task automatic reset_now(int cycles);
    drive_idle();
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    expected[0].delete();
    expected[1].delete();
    rows_seen[0]   = 0;
    rows_seen[1]   = 0;
    last_step_edge = -1000;
  endtask

  initial begin
    static int seed = SEED;
    tile_t tile;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    drive_idle();
    rst = 1'b1;
    repeat (5) @(posedge clk);
    rst <= 1'b0;

    // random tiles under three bubble rates
    for (int n = 0; n < TILES; n++) begin
      bubble_percent = (n < TILES / 3) ? 0 : (n < 2 * TILES / 3) ? 30 : 70;
      tile = random_tile();
      send_tile(tile, tile.k);
    end

    // one-step and G-step tiles back to back at the minimum spacing
    bubble_percent = 0;
    for (int n = 0; n < 24; n++) begin
      tile = new((n % 3 == 0) ? G : 1, (n % 2 == 1), 10);
      send_tile(tile, tile.k);
    end

    // sums just inside the signed 72-bit range, both signs
    for (int n = 0; n < 4; n++) begin
      tile = new(511, (n % 2 == 1), 0);
      tile.make_extreme(n >= 2);
      send_tile(tile, tile.k);
    end
    wait_drained(20 * (COLS + ROWS) + 2000);
    check(busy == 1'b0, "busy still high after the last row");

    // reset in mid-tile with rows draining, then a tile whose first step
    // comes in the first cycle after the reset
    for (int n = 0; n < 6; n++) begin
      bubble_percent = 20;
      tile = new($urandom_range(1, 40), ($urandom_range(0, 1) == 1), 5);
      send_tile(tile, tile.k);
      tile = new($urandom_range(20, 80), ($urandom_range(0, 1) == 1), 5);
      send_tile(tile, $urandom_range(1, tile.k - 1));
      reset_now($urandom_range(1, 4));
      bubble_percent = 0;
      tile = new($urandom_range(1, 30), ($urandom_range(0, 1) == 1), 5);
      rst <= 1'b0;
      drive_step(tile, 0);
      if (tile.k == 1) begin
        last_step_edge = edge_count + 1;
        push_expected(tile, last_step_edge);
      end
      @(posedge clk);
      for (int j = 1; j < tile.k; j++) begin
        drive_step(tile, j);
        if (j == tile.k - 1) begin
          last_step_edge = edge_count + 1;
          push_expected(tile, last_step_edge);
        end
        @(posedge clk);
      end
      wait_drained(20 * (COLS + ROWS) + 2000);
    end

    repeat (20) @(posedge clk);
    check(tiles_done >= TILES + 28 + 6, $sformatf("only %0d tiles finished", tiles_done));
    check(split_tiles > 0, "no split tile sent");
    check(max_extreme_sum_bits >= 71, $sformatf(
          "largest sum used %0d bits, no sum near the 72-bit limit", max_extreme_sum_bits));
    $display("msa_array %0dx%0d: %0d tiles, %0d split, %0d checks, %0d errors", ROWS, COLS,
             tiles_done, split_tiles, checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "msa_array test failed");
    $finish;
  end

  initial begin
    repeat (TILES * 400 + 100000) @(posedge clk);
    $fatal(1, "msa_array test timed out");
  end

endmodule
