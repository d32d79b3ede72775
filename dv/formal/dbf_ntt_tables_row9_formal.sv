`include "dbf_defs.vh"

module dbf_ntt_tables_row9_shadow (
    input  logic clk,
    input  logic rst,
    input  logic original_next,
    input  logic mutant_next,
    output logic original_write,
    output logic mutant_write
);

  always_ff @(posedge clk) begin
    if (rst) begin
      original_write <= 1'b0;
      mutant_write   <= 1'b0;
    end else begin
      original_write <= original_next;
      mutant_write   <= mutant_next;
    end
  end

endmodule

module dbf_ntt_tables_row9_formal #(
    parameter int LANES      = 16,
    parameter int NUM_MODULI = 2,
    parameter int CONFIGS    = 10
) (
    input logic                          clk,
    input logic                          rst,
    input logic                          retained_rst,
    input logic                          s_mod_valid,
    input logic [  `DBF_MOD_INDEX_W-1:0] s_mod_index,
    input logic [       `DBF_WORD_W-1:0] s_mod_q,
    input logic [       `DBF_WORD_W-1:0] s_mod_q_inv_neg,
    input logic [       `DBF_WORD_W-1:0] s_mod_r2,
    input logic [       `DBF_WORD_W-1:0] s_mod_root,
    input logic [                   4:0] s_mod_valuation,
    input logic [$clog2(NUM_MODULI)-1:0] lookup_index
);

  localparam int MOD_W = $clog2(NUM_MODULI);
  localparam int LOG_L = $clog2(LANES);
  localparam int ROW_W = `DBF_WORD_W * LANES / 2;
  localparam int PIPE = `DBF_MONT_LATENCY + 2;
  localparam int HALF = LANES / 2;

  // builder states and entry kinds
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_ONE = 3'd1;
  localparam logic [2:0] ST_ROOT = 3'd2;
  localparam logic [2:0] ST_POWER = 3'd3;
  localparam logic [2:0] ST_FACTOR = 3'd5;
  localparam logic [2:0] ST_DRAIN = 3'd6;
  localparam logic [1:0] KIND_POS = 2'd0;
  localparam logic [1:0] KIND_SEED = 2'd2;

  logic                   s_mod_ready;
  logic                   busy;
  logic [`DBF_WORD_W-1:0] lookup_q;
  logic [`DBF_WORD_W-1:0] lookup_q_inv_neg;
  logic [`DBF_WORD_W-1:0] lookup_one;
  logic                   pos_wr_en;
  logic [      ROW_W-1:0] pos_wr_data;
  logic [      LOG_L-1:0] seed_wr_en;
  logic [      MOD_W-1:0] wr_mod;
  logic                   wr_inverse;
  logic                   wr_lpoint;
  logic [            1:0] wr_size;
  logic [            3:0] wr_slot;
  logic [`DBF_WORD_W-1:0] factor_wr_data;

  dbf_ntt_tables #(
      .LANES     (LANES),
      .NUM_MODULI(NUM_MODULI),
      .CONFIGS   (CONFIGS)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .retained_rst    (retained_rst),
      .s_mod_valid     (s_mod_valid),
      .s_mod_ready     (s_mod_ready),
      .s_mod_index     (s_mod_index),
      .s_mod_q         (s_mod_q),
      .s_mod_q_inv_neg (s_mod_q_inv_neg),
      .s_mod_r2        (s_mod_r2),
      .s_mod_root      (s_mod_root),
      .s_mod_valuation (s_mod_valuation),
      .busy            (busy),
      .lookup_index    (lookup_index),
      .lookup_q        (lookup_q),
      .lookup_q_inv_neg(lookup_q_inv_neg),
      .lookup_one      (lookup_one),
      .pos_wr_en       (pos_wr_en),
      .pos_wr_data     (pos_wr_data),
      .seed_wr_en      (seed_wr_en),
      .wr_mod          (wr_mod),
      .wr_inverse      (wr_inverse),
      .wr_lpoint       (wr_lpoint),
      .wr_size         (wr_size),
      .wr_slot         (wr_slot),
      .factor_wr_data  (factor_wr_data)
  );

  // start in reset, and the retained reset only comes with the reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    if (!started) assume (rst);
    if (retained_rst) assume (rst);
  end

  // the shadow rebuilds the real enable from the original text
  always_comb if (started) assert (dut.u_row9.original_write == pos_wr_en);

  wire  mod_take = s_mod_valid && s_mod_ready;
  wire  build_start = dut.state_reg == ST_IDLE && !rst && (s_mod_valid || dut.pending_reg);
  wire  mutant_write = dut.u_row9.mutant_write;

  // the last position write of the build under way has been made
  logic written = 1'b0;
  always_ff @(posedge clk) begin
    if (!started || mod_take || build_start) written <= 1'b0;
    else if (pos_wr_en) written <= 1'b1;
  end

  // each index's position row as the design and as the mutant leave it, and
  // whether its last build has ended since its push
  logic [     ROW_W-1:0] design_row [NUM_MODULI];
  logic [     ROW_W-1:0] mutant_row [NUM_MODULI];
  logic [NUM_MODULI-1:0] built = '0;

  for (genvar m = 0; m < NUM_MODULI; m++) begin : g_index
    always_ff @(posedge clk) begin
      if (pos_wr_en && wr_mod == MOD_W'(m)) design_row[m] <= pos_wr_data;
      if (mutant_write && wr_mod == MOD_W'(m)) mutant_row[m] <= pos_wr_data;
      if (retained_rst || (mod_take && s_mod_index[MOD_W-1:0] == MOD_W'(m))) begin
        built[m] <= 1'b0;
      end else if (!rst && dut.build_end && dut.mod_reg == MOD_W'(m)) begin
        built[m] <= 1'b1;
      end
    end

    // a built index holds the same row in both
    always_comb if (started && built[m]) assert (design_row[m] == mutant_row[m]);

    // invariants that make the property inductive
    always_comb
      if (started) begin
        if (written && dut.mod_reg == MOD_W'(m)) assert (design_row[m] == mutant_row[m]);
        if (built[m] && dut.mod_reg == MOD_W'(m)) assert (written && !dut.pending_reg);
      end
  end

  wire factor = dut.state_reg == ST_FACTOR;
  wire seed = factor && dut.kind_reg == KIND_SEED;
  wire seed_start = seed && dut.layer_reg == 0 && int'(dut.index_reg) <= PIPE;

  always_comb
    if (started) begin
      assert (!pos_wr_en || mutant_write);
      assert (dut.kind_reg == KIND_POS || dut.kind_reg == KIND_SEED);
      if (factor && dut.kind_reg == KIND_POS)
        assert (dut.layer_reg == 0 && int'(dut.index_reg) < HALF);
      if (seed) assert (int'(dut.index_reg) < CONFIGS * 16);
      if (seed_start && int'(dut.index_reg) < PIPE) begin
        assert (dut.entry_valid_reg[dut.index_reg] && dut.entry_kind_reg[dut.index_reg] == KIND_POS
              && int'(dut.entry_index_reg[dut.index_reg]) == HALF - 1);
      end
      assert (pos_wr_en == (seed_start && int'(dut.index_reg) == PIPE));
      if (seed && !seed_start) assert (written);
      if (dut.state_reg == ST_DRAIN) assert (written);
      if (written) begin
        assert (dut.state_reg != ST_ONE && dut.state_reg != ST_ROOT && dut.state_reg != ST_POWER);
        if (factor) assert (dut.kind_reg == KIND_SEED);
        assert (pos_wr_data == design_row[dut.mod_reg]);
      end
    end

  for (genvar s = 0; s < PIPE; s++) begin : g_stage
    always_comb
      if (started) begin
        if (seed_start && s < int'(dut.index_reg)) assert (dut.entry_kind_reg[s] == KIND_SEED);
        if (written) assert (!(dut.entry_valid_reg[s] && dut.entry_kind_reg[s] == KIND_POS));
        if (dut.entry_valid_reg[s] && dut.entry_kind_reg[s] == KIND_POS
          && int'(dut.entry_index_reg[s]) == HALF - 1) begin
          assert (seed && dut.layer_reg == 0 && int'(dut.index_reg) == s);
        end
      end
  end

endmodule
