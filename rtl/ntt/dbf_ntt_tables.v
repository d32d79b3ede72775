`include "dbf_defs.vh"

module dbf_ntt_tables #(
    parameter LANES = 256,
    parameter NUM_MODULI = 64,
    parameter CONFIGS = 10,
    parameter REC_SLOTS = 9,
    parameter LOG_L = $clog2(LANES),
    parameter MOD_W = $clog2(NUM_MODULI),
    parameter SLOT_W = 4
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire                           retained_rst,
    input  wire                           s_mod_valid,
    output wire                           s_mod_ready,
    // decode keeps the index below the table size, so builds with fewer moduli ignore the top bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `DBF_MOD_INDEX_W-1:0] s_mod_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [        `DBF_WORD_W-1:0] s_mod_q,
    input  wire [        `DBF_WORD_W-1:0] s_mod_q_inv_neg,
    input  wire [        `DBF_WORD_W-1:0] s_mod_r2,
    input  wire [        `DBF_WORD_W-1:0] s_mod_root,
    input  wire [                    4:0] s_mod_valuation,
    output wire                           busy,
    input  wire [              MOD_W-1:0] lookup_index,
    output wire [        `DBF_WORD_W-1:0] lookup_q,
    output wire [        `DBF_WORD_W-1:0] lookup_q_inv_neg,
    output wire [        `DBF_WORD_W-1:0] lookup_one,
    output wire                           pos_wr_en,
    output wire [`DBF_WORD_W*LANES/2-1:0] pos_wr_data,
    output wire [              LOG_L-1:0] seed_wr_en,
    output wire [              MOD_W-1:0] wr_mod,
    output wire                           wr_inverse,
    output wire                           wr_lpoint,
    output wire [                    1:0] wr_size,
    output wire [             SLOT_W-1:0] wr_slot,
    output wire [        `DBF_WORD_W-1:0] factor_wr_data
);

  localparam WORD_W = `DBF_WORD_W;
  localparam HALF = LANES / 2;
  localparam EXP_W = 2 * LOG_L + 1;
  localparam MONT = `DBF_MONT_LATENCY;
  localparam PIPE = MONT + 2;
  localparam SEED_ENTRIES = CONFIGS * 16;
  localparam IDX_W = $clog2(SEED_ENTRIES);
  localparam LAYER_W = (LOG_L > 1) ? $clog2(LOG_L) : 1;
  localparam LOG_N_MIN = 2 * LOG_L - 3;
  localparam CLASSES = CONFIGS / 2;
  localparam ROUND_W = $clog2(LOG_L + 1);
  localparam integer LOW_ROUNDS_VALUE = LOG_L - 1;
  localparam [ROUND_W-1:0] LOW_LAST_ROUND = LOW_ROUNDS_VALUE[ROUND_W-1:0];
  localparam integer HIGH_ROUNDS_VALUE = LOG_L;
  localparam [ROUND_W-1:0] HIGH_LAST_ROUND = HIGH_ROUNDS_VALUE[ROUND_W-1:0];
  localparam integer DRAIN_WAIT_VALUE = MONT + 1;
  localparam [3:0] DRAIN_WAIT = DRAIN_WAIT_VALUE[3:0];
  localparam [LOG_L+1:0] DRAIN_COUNT = PIPE + 1;
  localparam [IDX_W-1:0] SEED_LAST = SEED_ENTRIES - 1;
  localparam integer ROW_LAST_VALUE = HALF - 1;
  localparam [IDX_W-1:0] ROW_LAST = ROW_LAST_VALUE[IDX_W-1:0];
  localparam integer LAYER_LAST_VALUE = LOG_L - 1;
  localparam [LAYER_W-1:0] LAYER_LAST = LAYER_LAST_VALUE[LAYER_W-1:0];
  localparam integer ORDER_MAX_VALUE = EXP_W;
  localparam [4:0] ORDER_MAX = ORDER_MAX_VALUE[4:0];
  localparam integer SLOT_STEP_VALUE = REC_SLOTS;
  localparam [3:0] SLOT_STEP = SLOT_STEP_VALUE[3:0];
  localparam [IDX_W-5:0] CONFIG_LIMIT = CONFIGS;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ONE = 3'd1;
  localparam [2:0] ST_ROOT = 3'd2;
  localparam [2:0] ST_POWER = 3'd3;
  localparam [2:0] ST_FACTOR = 3'd5;
  localparam [2:0] ST_DRAIN = 3'd6;

  localparam [1:0] PH_ONE = 2'd0;
  localparam [1:0] PH_ISSUE = 2'd1;
  localparam [1:0] PH_DRAIN = 2'd2;

  localparam [1:0] KIND_POS = 2'd0;
  localparam [1:0] KIND_SEED = 2'd2;

  reg  [        2:0] state_reg;
  reg  [        2:0] state_next;
  reg  [        3:0] wait_reg;
  reg  [        3:0] wait_next;
  reg                launch_reg;
  reg                launch_next;
  reg  [  LOG_L+1:0] count_reg;
  reg  [  LOG_L+1:0] count_next;
  reg  [LAYER_W-1:0] layer_reg;
  reg  [LAYER_W-1:0] layer_next;
  reg  [        1:0] kind_reg;
  reg  [        1:0] kind_next;
  reg  [  IDX_W-1:0] index_reg;
  reg  [  IDX_W-1:0] index_next;

  reg  [  MOD_W-1:0] mod_reg;
  reg  [ WORD_W-1:0] q_reg;
  reg  [ WORD_W-1:0] q_inv_reg;
  reg  [ WORD_W-1:0] r2_reg;
  reg  [ WORD_W-1:0] root_reg;
  reg  [        4:0] order_reg;
  reg  [ WORD_W-1:0] one_reg;
  reg  [ WORD_W-1:0] ratio_reg;
  reg  [ WORD_W-1:0] ratio_square_reg;
  reg  [        1:0] phase_reg;
  reg  [        1:0] phase_next;
  reg                high_reg;
  reg                high_next;
  reg  [ROUND_W-1:0] round_reg;
  reg  [ROUND_W-1:0] round_next;

  wire [ WORD_W-1:0] product;
  wire               capture = (wait_reg == 4'd1);

  // per-modulus constants
  reg  [ WORD_W-1:0] q_table                      [0:NUM_MODULI-1];
  reg  [ WORD_W-1:0] q_inv_table                  [0:NUM_MODULI-1];
  reg  [ WORD_W-1:0] one_table                    [0:NUM_MODULI-1];

  always @(posedge clk) begin
    if (!rst && state_reg == ST_ROOT && capture) begin
      q_table[mod_reg] <= q_reg;
      q_inv_table[mod_reg] <= q_inv_reg;
      one_table[mod_reg] <= one_reg;
    end
  end

  assign lookup_q = q_table[lookup_index];
  assign lookup_q_inv_neg = q_inv_table[lookup_index];
  assign lookup_one = one_table[lookup_index];

  // The held entry and the pending flag are retained, so a compute-domain
  // reset in mid-build restarts the build rather than leave the tables half
  // written. The modulus table never pushes the entry again.
  reg  pending_reg;
  wire mod_take = s_mod_valid && s_mod_ready;
  wire build_end = (state_reg == ST_DRAIN) && (count_reg == 0);

  always @(posedge clk) begin
    if (retained_rst) begin
      pending_reg <= 1'b0;
    end else if (!rst && mod_take) begin
      pending_reg <= 1'b1;
    end else if (!rst && build_end) begin
      pending_reg <= 1'b0;
    end
  end

  // power tables psi^k and psi^(L k), doubled each round: round j multiplies
  // entries 0 .. 2^j - 1 by the base^(2^j) into entries 2^j .. 2^(j+1) - 1
  wire [WORD_W-1:0] low_data;
  wire [WORD_W-1:0] high_data;
  reg [EXP_W-1:0] exp_reg;
  wire power = (state_reg == ST_POWER);
  wire power_read = power && (phase_reg == PH_ISSUE);
  wire square_launch = power_read && (count_reg == 0);
  wire [LOG_L+1:0] round_size = {{LOG_L + 1{1'b0}}, 1'b1} << round_reg;
  wire factor_read = (state_reg == ST_FACTOR) || (state_reg == ST_DRAIN);

  reg entry_launch_reg;
  reg [LOG_L:0] entry_addr_reg;
  reg [MONT-1:0] power_valid_reg;
  reg [MONT-1:0] power_square_reg;
  reg [LOG_L:0] power_addr_reg[0:MONT-1];
  integer p;

  always @(posedge clk) begin
    if (rst) begin
      entry_launch_reg <= 1'b0;
      power_valid_reg  <= {MONT{1'b0}};
    end else begin
      entry_launch_reg <= power_read;
      power_valid_reg  <= {power_valid_reg[MONT-2:0], square_launch || entry_launch_reg};
    end
  end

  always @(posedge clk) begin
    entry_addr_reg <= round_size[LOG_L:0] + count_reg[LOG_L:0];
    power_square_reg <= {power_square_reg[MONT-2:0], square_launch};
    power_addr_reg[0] <= entry_addr_reg;
    for (p = 1; p < MONT; p = p + 1) begin
      power_addr_reg[p] <= power_addr_reg[p-1];
    end
  end

  wire power_emerge = power_valid_reg[MONT-1] && !power_square_reg[MONT-1];
  wire power_first = power && (phase_reg == PH_ONE);
  wire [LOG_L:0] power_wr_addr = power_first ? {LOG_L + 1{1'b0}} : power_addr_reg[MONT-1];
  wire [WORD_W-1:0] power_wr_data = power_first ? one_reg : product;

  dbf_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(LANES)
  ) u_low (
      .clk    (clk),
      .sleep  (1'b0),
      .rd_en  (!rst && (factor_read || (power_read && !high_reg))),
      .rd_addr(power ? count_reg[LOG_L-1:0] : exp_reg[LOG_L-1:0]),
      .rd_data(low_data),
      .wr_en  (!rst && power && !high_reg && (power_first || power_emerge)),
      .wr_addr(power_wr_addr[LOG_L-1:0]),
      .wr_data(power_wr_data)
  );

  dbf_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(2 * LANES)
  ) u_high (
      .clk    (clk),
      .sleep  (1'b0),
      .rd_en  (!rst && (factor_read || (power_read && high_reg))),
      .rd_addr(power ? count_reg[LOG_L:0] : exp_reg[EXP_W-1:LOG_L]),
      .rd_data(high_data),
      .wr_en  (!rst && power && high_reg && (power_first || power_emerge)),
      .wr_addr(power_wr_addr),
      .wr_data(power_wr_data)
  );

  // shared multiplier
  reg [WORD_W-1:0] mul_a;
  reg [WORD_W-1:0] mul_b;

  always @(*) begin
    case (state_reg)
      ST_ONE: begin
        mul_a = {{WORD_W - 1{1'b0}}, 1'b1};
        mul_b = r2_reg;
      end
      ST_ROOT: begin
        mul_a = root_reg;
        mul_b = r2_reg;
      end
      ST_POWER: begin
        mul_a = square_launch ? ratio_reg : high_reg ? high_data : low_data;
        mul_b = ratio_reg;
      end
      default: begin
        mul_a = high_data;
        mul_b = low_data;
      end
    endcase
  end

  dbf_mont_mul u_mul (
      .clk      (clk),
      .enable   (state_reg != ST_IDLE),
      .a        (mul_a),
      .b        (mul_b),
      .q        (q_reg),
      .q_inv_neg(q_inv_reg),
      .p        (product)
  );

  // sequencer
  wire last_slot = (kind_reg == KIND_SEED) ? (index_reg == SEED_LAST) : (index_reg == ROW_LAST);
  wire last_entry = last_slot && (kind_reg == KIND_SEED) && (layer_reg == LAYER_LAST);

  always @(*) begin
    state_next  = state_reg;
    wait_next   = (wait_reg != 4'd0) ? wait_reg - 4'd1 : 4'd0;
    launch_next = 1'b0;
    count_next  = count_reg;
    layer_next  = layer_reg;
    kind_next   = kind_reg;
    index_next  = index_reg;
    phase_next  = phase_reg;
    high_next   = high_reg;
    round_next  = round_reg;
    if (launch_reg) begin
      wait_next = MONT;
    end
    case (state_reg)
      ST_IDLE: begin
        if (s_mod_valid || pending_reg) begin
          state_next  = ST_ONE;
          launch_next = 1'b1;
        end
      end
      ST_ONE: begin
        if (capture) begin
          state_next  = ST_ROOT;
          launch_next = 1'b1;
        end
      end
      ST_ROOT: begin
        if (capture) begin
          state_next = ST_POWER;
          phase_next = PH_ONE;
          high_next  = 1'b0;
          round_next = 0;
        end
      end
      ST_POWER: begin
        case (phase_reg)
          PH_ONE: begin
            phase_next = PH_ISSUE;
            count_next = 0;
          end
          PH_ISSUE: begin
            if (count_reg == round_size - 1'b1) begin
              phase_next = PH_DRAIN;
              wait_next  = DRAIN_WAIT;
            end else begin
              count_next = count_reg + 1'b1;
            end
          end
          default: begin
            if (wait_reg == 4'd1) begin
              count_next = 0;
              if (round_reg == (high_reg ? HIGH_LAST_ROUND : LOW_LAST_ROUND)) begin
                round_next = 0;
                if (high_reg) begin
                  state_next = ST_FACTOR;
                  layer_next = 0;
                  kind_next  = KIND_POS;
                  index_next = 0;
                end else begin
                  high_next  = 1'b1;
                  phase_next = PH_ONE;
                end
              end else begin
                round_next = round_reg + 1'b1;
                phase_next = PH_ISSUE;
              end
            end
          end
        endcase
      end
      ST_FACTOR: begin
        if (last_entry) begin
          state_next = ST_DRAIN;
          count_next = DRAIN_COUNT;
        end else if (last_slot) begin
          index_next = 0;
          kind_next  = KIND_SEED;
          if (kind_reg == KIND_SEED) begin
            layer_next = layer_reg + 1'b1;
          end
        end else begin
          index_next = index_reg + 1'b1;
        end
      end
      ST_DRAIN: begin
        if (count_reg == 0) begin
          state_next = ST_IDLE;
        end else begin
          count_next = count_reg - 1'b1;
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg  <= ST_IDLE;
      wait_reg   <= 4'd0;
      launch_reg <= 1'b0;
      count_reg  <= 0;
      layer_reg  <= 0;
      kind_reg   <= KIND_POS;
      index_reg  <= 0;
      phase_reg  <= PH_ONE;
      high_reg   <= 1'b0;
      round_reg  <= 0;
    end else begin
      state_reg  <= state_next;
      wait_reg   <= wait_next;
      launch_reg <= launch_next;
      count_reg  <= count_next;
      layer_reg  <= layer_next;
      kind_reg   <= kind_next;
      index_reg  <= index_next;
      phase_reg  <= phase_next;
      high_reg   <= high_next;
      round_reg  <= round_next;
    end
  end

  always @(posedge clk) begin
    if (mod_take) begin
      mod_reg   <= s_mod_index[MOD_W-1:0];
      q_reg     <= s_mod_q;
      q_inv_reg <= s_mod_q_inv_neg;
      r2_reg    <= s_mod_r2;
      root_reg  <= s_mod_root;
      order_reg <= (s_mod_valuation > ORDER_MAX) ? ORDER_MAX : s_mod_valuation;
    end
    if (state_reg == ST_ONE && capture) begin
      one_reg <= product;
    end
    if (state_reg == ST_ROOT && capture) begin
      ratio_reg <= product;
    end
    if (power_valid_reg[MONT-1] && power_square_reg[MONT-1]) begin
      ratio_square_reg <= product;
    end
    if (power && phase_reg == PH_DRAIN && wait_reg == 4'd1) begin
      ratio_reg <= ratio_square_reg;
    end
  end

  // exponent of each table entry, in powers of psi modulo 2^order
  reg [31:0] exponent;
  integer order;
  integer layer;
  integer index;
  integer config_index;
  integer class_index;
  integer slot;
  integer log_n;
  integer shift;
  integer bit_index;
  reg inverse;
  reg [LOG_L-2:0] reversed;

  always @(*) begin
    order = {27'd0, order_reg};
    layer = {{32 - LAYER_W{1'b0}}, layer_reg};
    index = {{32 - IDX_W{1'b0}}, index_reg};
    config_index = index >> 4;
    slot = index & 15;
    inverse = (config_index >= CLASSES);
    class_index = inverse ? config_index - CLASSES : config_index;
    log_n = LOG_N_MIN + class_index - 1;
    exponent = 32'd0;
    for (bit_index = 0; bit_index < LOG_L - 1; bit_index = bit_index + 1) begin
      reversed[bit_index] = index_reg[LOG_L-2-bit_index];
    end
    shift = 0;
    case (kind_reg)
      KIND_POS: begin
        exponent = {{32 - LOG_L + 1{1'b0}}, reversed} << (order - LOG_L);
      end
      default: begin
        if (class_index == 0) begin
          if (slot < REC_SLOTS) begin
            exponent = inverse ? 32'd0 - (32'd1 << (order - LOG_L - 1 + layer))
                               : 32'd1 << (order - 2 - layer);
          end
        end else if (order >= log_n + 1) begin
          shift = inverse ? layer + order - log_n - 1 : LOG_L - 1 - layer + order - log_n - 1;
          if (slot < REC_SLOTS) begin
            exponent = (32'd2 * slot + 32'd1) << shift;
          end else begin
            exponent = (32'd2 * REC_SLOTS) << shift;
          end
          if (inverse) begin
            exponent = 32'd0 - exponent;
          end
        end
      end
    endcase
    exponent = exponent & ((32'd1 << order) - 32'd1);
  end

  always @(posedge clk) begin
    exp_reg <= exponent[EXP_W-1:0];
  end

  // entry pipeline: exponent, table read, multiply
  reg [PIPE-1:0] entry_valid_reg;
  reg [1:0] entry_kind_reg[0:PIPE-1];
  reg [LAYER_W-1:0] entry_layer_reg[0:PIPE-1];
  reg [IDX_W-1:0] entry_index_reg[0:PIPE-1];
  integer stage;

  always @(posedge clk) begin
    if (rst) begin
      entry_valid_reg <= {PIPE{1'b0}};
    end else begin
      entry_valid_reg <= {entry_valid_reg[PIPE-2:0], state_reg == ST_FACTOR};
    end
  end

  always @(posedge clk) begin
    entry_kind_reg[0]  <= kind_reg;
    entry_layer_reg[0] <= layer_reg;
    entry_index_reg[0] <= index_reg;
    for (stage = 1; stage < PIPE; stage = stage + 1) begin
      entry_kind_reg[stage]  <= entry_kind_reg[stage-1];
      entry_layer_reg[stage] <= entry_layer_reg[stage-1];
      entry_index_reg[stage] <= entry_index_reg[stage-1];
    end
  end

  // results: position rows are assembled, seeds and steps written singly
  wire done_valid = entry_valid_reg[PIPE-1];
  wire [1:0] done_kind = entry_kind_reg[PIPE-1];
  wire [LAYER_W-1:0] done_layer = entry_layer_reg[PIPE-1];
  wire [IDX_W-1:0] done_index = entry_index_reg[PIPE-1];
  wire [3:0] done_slot = done_index[3:0];
  wire [IDX_W-5:0] done_config = done_index[IDX_W-1:4];
  wire [WORD_W-1:0] q_half_up = {1'b0, q_reg[WORD_W-1:1]} + 1'b1;
  wire [WORD_W-1:0] product_half = {1'b0, product[WORD_W-1:1]} + (product[0] ? q_half_up : {WORD_W{1'b0}});

  wire [IDX_W-5:0] done_class = (done_config >= CLASSES) ? done_config - CLASSES : done_config;
  wire done_inverse = (done_config >= CLASSES);

  reg [WORD_W-1:0] row_reg[0:HALF-1];
  reg row_write_reg;

  always @(posedge clk) begin
    if (done_valid && done_kind == KIND_POS) begin
      row_reg[done_index[LOG_L-2:0]] <= product;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      row_write_reg <= 1'b0;
    end else begin
      row_write_reg <= done_valid && (done_kind == KIND_POS) && (done_index == ROW_LAST);
    end
  end

  wire [LOG_L-1:0] seed_write;

  genvar w;
  generate
    for (w = 0; w < HALF; w = w + 1) begin : g_row
      assign pos_wr_data[WORD_W*w+:WORD_W] = row_reg[w];
    end
    for (w = 0; w < LOG_L; w = w + 1) begin : g_layer_write
      localparam [LAYER_W-1:0] THIS_LAYER = w;
      assign seed_write[w] = done_valid && (done_kind == KIND_SEED) && (done_layer == THIS_LAYER)
                             && (done_slot <= SLOT_STEP) && (done_config < CONFIG_LIMIT);
    end
  endgenerate

  // Seed and step writes leave through one more register, because the halving
  // adder and the fan-out into every layer's tables do not fit one cycle. The
  // last write still lands before the drain count ends the build.
  reg [ LOG_L-1:0] seed_write_reg;
  reg              write_inverse_reg;
  reg              write_lpoint_reg;
  reg [       1:0] write_size_reg;
  reg [SLOT_W-1:0] write_slot_reg;
  reg [WORD_W-1:0] write_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      seed_write_reg <= {LOG_L{1'b0}};
    end else begin
      seed_write_reg <= seed_write;
    end
  end

  // inverse beat factors carry the halving of the gentleman-sande difference
  always @(posedge clk) begin
    write_inverse_reg <= done_inverse;
    write_lpoint_reg  <= (done_class == 0);
    write_size_reg    <= done_class[1:0] - 2'd1;
    write_slot_reg    <= done_slot;
    write_data_reg    <= (done_inverse && done_slot < SLOT_STEP) ? product_half : product;
  end

  assign pos_wr_en = row_write_reg;
  assign wr_mod = mod_reg;
  assign seed_wr_en = seed_write_reg;
  assign wr_inverse = write_inverse_reg;
  assign wr_lpoint = write_lpoint_reg;
  assign wr_size = write_size_reg;
  assign wr_slot = write_slot_reg;
  assign factor_wr_data = write_data_reg;

  assign s_mod_ready = (state_reg == ST_IDLE) && !pending_reg;
  assign busy = (state_reg != ST_IDLE) || pending_reg;

endmodule
