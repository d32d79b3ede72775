`include "dbf_defs.vh"

module dbf_tcu #(
    parameter NUM_MODULI  = `DBF_NUM_MODULI_FULL,
    parameter NUM_LOOKUPS = 4
) (
    input wire clk,
    input wire rst,
    input wire retained_rst,

    // modulus records from the memory unit
    input  wire                        s_mod_valid,
    output wire                        s_mod_ready,
    input  wire [`DBF_MOD_INDEX_W-1:0] s_mod_index,
    input  wire [     `DBF_WORD_W-1:0] s_mod_q,
    input  wire [     `DBF_WORD_W-1:0] s_mod_root,
    input  wire [     `DBF_WORD_W-1:0] s_mod_root_inv,
    output wire                        m_mod_done,
    output wire [   `DBF_STATUS_W-1:0] m_mod_status,

    // entries to the NTT
    output wire                        m_ntt_mod_valid,
    input  wire                        m_ntt_mod_ready,
    output wire [`DBF_MOD_INDEX_W-1:0] m_ntt_mod_index,
    output wire [     `DBF_WORD_W-1:0] m_ntt_mod_q,
    output wire [     `DBF_WORD_W-1:0] m_ntt_mod_q_inv_neg,
    output wire [     `DBF_WORD_W-1:0] m_ntt_mod_r2,
    output wire [     `DBF_WORD_W-1:0] m_ntt_mod_root,
    output wire [     `DBF_WORD_W-1:0] m_ntt_mod_root_inv,
    output wire [                 4:0] m_ntt_mod_valuation,

    // decode
    output wire [  NUM_MODULI-1:0] mod_loaded,
    output wire [5*NUM_MODULI-1:0] mod_valuation,

    // lookup ports
    input  wire [`DBF_MOD_INDEX_W*NUM_LOOKUPS-1:0] lookup_index,
    output wire [     `DBF_WORD_W*NUM_LOOKUPS-1:0] lookup_q,
    output wire [     `DBF_WORD_W*NUM_LOOKUPS-1:0] lookup_q_inv_neg,
    output wire [     `DBF_WORD_W*NUM_LOOKUPS-1:0] lookup_r2,
    output wire [     `DBF_WORD_W*NUM_LOOKUPS-1:0] lookup_mu,
    output wire [                 NUM_LOOKUPS-1:0] lookup_loaded
);

  localparam MOD_W = `DBF_MOD_INDEX_W;
  localparam WORD_W = `DBF_WORD_W;
  localparam VAL_W = 5;
  localparam TABLE_ADDR_W = (NUM_MODULI > 1) ? $clog2(NUM_MODULI) : 1;
  localparam ENTRY_W = 4 * WORD_W;
  localparam [MOD_W:0] MODULI_LIMIT = NUM_MODULI[MOD_W:0];

  // load sequence
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_CHECK = 3'd1;
  localparam [2:0] S_CALC = 3'd2;
  localparam [2:0] S_PUSH = 3'd3;
  localparam [2:0] S_STORE = 3'd4;

  // record limits
  localparam MIN_Q_BIT = 16;
  localparam MAX_Q_BIT = 31;

  reg [2:0] state_reg;
  reg done_reg;
  reg [`DBF_STATUS_W-1:0] status_reg;
  reg ntt_valid_reg;
  reg [MOD_W-1:0] index_reg;
  reg [WORD_W-1:0] q_reg;
  reg [WORD_W-1:0] root_reg;
  reg [WORD_W-1:0] root_inv_reg;
  reg [NUM_MODULI-1:0] loaded_reg;
  reg [VAL_W*NUM_MODULI-1:0] valuation_reg;
  reg [NUM_LOOKUPS-1:0] lookup_loaded_reg;

  wire const_valid;
  wire [WORD_W-1:0] const_q_inv_neg;
  wire [WORD_W-1:0] const_r2;
  wire [WORD_W-1:0] const_mu;
  wire [VAL_W-1:0] const_valuation;

  wire record_take = s_mod_valid && s_mod_ready;
  wire ntt_take = ntt_valid_reg && m_ntt_mod_ready;

  // The store is held off in reset, because the state register may hold any
  // value at the first edge after power returns while the table is retained.
  wire store = (state_reg == S_STORE) && !rst;

  // record checks
  wire q_in_range = q_reg[0] && !q_reg[MAX_Q_BIT] && (|q_reg[MAX_Q_BIT-1:MIN_Q_BIT]);
  wire roots_in_range = (root_reg < q_reg) && (root_inv_reg < q_reg);
  wire index_in_range = {1'b0, index_reg} < MODULI_LIMIT;
  wire record_legal = q_in_range && roots_in_range && index_in_range;

  // sequencer
  always @(posedge clk) begin
    if (rst) begin
      state_reg     <= S_IDLE;
      done_reg      <= 1'b0;
      status_reg    <= `DBF_ST_OK;
      ntt_valid_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        S_IDLE: begin
          if (record_take) begin
            state_reg <= S_CHECK;
          end
        end
        S_CHECK: begin
          if (record_legal) begin
            state_reg <= S_CALC;
          end else begin
            state_reg  <= S_IDLE;
            done_reg   <= 1'b1;
            status_reg <= `DBF_ST_ILLEGAL_FIELD;
          end
        end
        S_CALC: begin
          if (const_valid) begin
            state_reg     <= S_PUSH;
            ntt_valid_reg <= 1'b1;
          end
        end
        S_PUSH: begin
          if (ntt_take) begin
            state_reg     <= S_STORE;
            ntt_valid_reg <= 1'b0;
          end
        end
        S_STORE: begin
          state_reg  <= S_IDLE;
          done_reg   <= 1'b1;
          status_reg <= `DBF_ST_OK;
        end
        default: begin
          state_reg <= S_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (record_take) begin
      index_reg    <= s_mod_index;
      q_reg        <= s_mod_q;
      root_reg     <= s_mod_root;
      root_inv_reg <= s_mod_root_inv;
    end
  end

  dbf_tcu_const u_const (
      .clk         (clk),
      .rst         (rst),
      .start       (state_reg == S_CHECK && record_legal),
      .q           (q_reg),
      .result_valid(const_valid),
      .q_inv_neg   (const_q_inv_neg),
      .r2          (const_r2),
      .mu          (const_mu),
      .valuation   (const_valuation)
  );

  // retained state
  wire    [TABLE_ADDR_W-1:0] store_addr = index_reg[TABLE_ADDR_W-1:0];
  wire    [     ENTRY_W-1:0] store_entry = {const_mu, const_r2, const_q_inv_neg, q_reg};

  integer                    m;

  always @(posedge clk) begin
    if (retained_rst) begin
      loaded_reg    <= {NUM_MODULI{1'b0}};
      valuation_reg <= {VAL_W * NUM_MODULI{1'b0}};
    end else if (store) begin
      for (m = 0; m < NUM_MODULI; m = m + 1) begin
        if (store_addr == m[TABLE_ADDR_W-1:0]) begin
          loaded_reg[m] <= 1'b1;
          valuation_reg[m*VAL_W+:VAL_W] <= const_valuation;
        end
      end
    end
  end

  // a store forces one more read on every port so that no port keeps stale data
  reg stored_reg;

  always @(posedge clk) begin
    if (rst) begin
      stored_reg <= 1'b1;
    end else begin
      stored_reg <= store;
    end
  end

  // One copy of the table per lookup port. Data and loaded flag are taken at
  // the same edge, so a lookup that meets the store cycle sees the old entry
  // and the old flag together. A port reads only when its index changes.
  genvar p;
  generate
    for (p = 0; p < NUM_LOOKUPS; p = p + 1) begin : g_lookup
      wire [MOD_W-1:0] index = lookup_index[p*MOD_W+:MOD_W];
      wire [ENTRY_W-1:0] entry;
      reg [MOD_W-1:0] last_index_reg;
      wire read = stored_reg || index != last_index_reg;

      always @(posedge clk) begin
        if (read) begin
          last_index_reg <= index;
        end
      end

      dbf_ram_1r1w #(
          .WIDTH(ENTRY_W),
          .DEPTH(NUM_MODULI)
      ) u_table (
          .clk    (clk),
          .sleep  (1'b0),
          .rd_en  (read),
          .rd_addr(index[TABLE_ADDR_W-1:0]),
          .rd_data(entry),
          .wr_en  (store),
          .wr_addr(store_addr),
          .wr_data(store_entry)
      );

      always @(posedge clk) begin
        if (rst) begin
          lookup_loaded_reg[p] <= 1'b0;
        end else begin
          lookup_loaded_reg[p] <= ({1'b0, index} < MODULI_LIMIT) && loaded_reg[index[TABLE_ADDR_W-1:0]];
        end
      end

      assign lookup_q[p*WORD_W+:WORD_W] = entry[0+:WORD_W];
      assign lookup_q_inv_neg[p*WORD_W+:WORD_W] = entry[WORD_W+:WORD_W];
      assign lookup_r2[p*WORD_W+:WORD_W] = entry[2*WORD_W+:WORD_W];
      assign lookup_mu[p*WORD_W+:WORD_W] = entry[3*WORD_W+:WORD_W];
    end
  endgenerate

  assign s_mod_ready = !rst && state_reg == S_IDLE;
  assign m_mod_done = done_reg;
  assign m_mod_status = status_reg;

  assign m_ntt_mod_valid = ntt_valid_reg;
  assign m_ntt_mod_index = index_reg;
  assign m_ntt_mod_q = q_reg;
  assign m_ntt_mod_q_inv_neg = const_q_inv_neg;
  assign m_ntt_mod_r2 = const_r2;
  assign m_ntt_mod_root = root_reg;
  assign m_ntt_mod_root_inv = root_inv_reg;
  assign m_ntt_mod_valuation = const_valuation;

  assign mod_loaded = loaded_reg;
  assign mod_valuation = valuation_reg;
  assign lookup_loaded = lookup_loaded_reg;

endmodule
