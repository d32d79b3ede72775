`include "dbf_defs.vh"

module dbf_p2u_setup (
    input wire clk,
    input wire rst,

    // one modulus set at a time
    input  wire                        start,
    input  wire [`DBF_MOD_INDEX_W-1:0] start_mod,
    input  wire [                 1:0] start_m,
    input  wire                        start_recover,
    output wire                        idle,
    output wire                        done,

    // modulus table lookup port
    output wire [`DBF_MOD_INDEX_W-1:0] lookup_index,
    input  wire [     `DBF_WORD_W-1:0] lookup_q,
    input  wire [     `DBF_WORD_W-1:0] lookup_q_inv_neg,
    input  wire [     `DBF_WORD_W-1:0] lookup_r2,
    input  wire                        lookup_loaded,

    // constants, held from done until the next start
    output wire                     loaded,
    output wire [3*`DBF_WORD_W-1:0] q,
    output wire [3*`DBF_WORD_W-1:0] q_inv_neg,
    output wire [3*`DBF_WORD_W-1:0] r1,
    output wire [  `DBF_WORD_W-1:0] inverse01,
    output wire [  `DBF_WORD_W-1:0] inverse012,
    output wire [  `DBF_WORD_W-1:0] inverse1,
    output wire [  `DBF_WORD_W-1:0] radix01,
    output wire [  `DBF_WORD_W-1:0] product
);

  localparam WORD_W = `DBF_WORD_W;
  localparam MOD_W = `DBF_MOD_INDEX_W;
  localparam MONT_LATENCY = `DBF_MONT_LATENCY;
  localparam EXP_BITS = 31;
  localparam ROUND_CYCLES = 4 + MONT_LATENCY;

  // states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOOKUP = 3'd1;
  localparam [2:0] ST_ROUND = 3'd2;
  localparam [2:0] ST_DONE = 3'd3;

  // rounds of up to four products, issued one per cycle
  localparam [2:0] RD_FIRST = 3'd0;
  localparam [2:0] RD_SHIFT = 3'd1;
  localparam [2:0] RD_PRODUCT = 3'd2;
  localparam [2:0] RD_BASE = 3'd3;
  localparam [2:0] RD_EXP = 3'd4;
  localparam [2:0] RD_LAST = 3'd5;

  // product destinations
  localparam [3:0] DST_NONE = 4'd0;
  localparam [3:0] DST_R1_0 = 4'd1;
  localparam [3:0] DST_R1_1 = 4'd2;
  localparam [3:0] DST_R1_2 = 4'd3;
  localparam [3:0] DST_BASE1 = 4'd4;
  localparam [3:0] DST_SHIFT2 = 4'd5;
  localparam [3:0] DST_PRODUCT2 = 4'd6;
  localparam [3:0] DST_BASE2 = 4'd7;
  localparam [3:0] DST_ACC1 = 4'd8;
  localparam [3:0] DST_ACC2 = 4'd9;
  localparam [3:0] DST_INV1 = 4'd10;

  integer i;

  reg [2:0] state_reg;
  reg [2:0] round_reg;
  reg [3:0] cycle_reg;
  reg [4:0] bit_reg;
  reg [1:0] lookup_count_reg;
  reg lookup_capture_reg;
  reg [MOD_W-1:0] mod_reg;
  reg [1:0] m_reg;
  reg recover_reg;
  reg done_reg;

  reg [WORD_W-1:0] q_reg[0:2];
  reg [WORD_W-1:0] q_inv_reg[0:2];
  reg [WORD_W-1:0] r2_reg[0:2];
  reg [2:0] loaded_reg;
  reg [WORD_W-1:0] r1_reg[0:2];
  reg [WORD_W-1:0] base1_reg;
  reg [WORD_W-1:0] base2_reg;
  reg [WORD_W-1:0] acc1_reg;
  reg [WORD_W-1:0] acc2_reg;
  reg [WORD_W-1:0] shift2_reg;
  reg [WORD_W-1:0] product2_reg;
  reg [WORD_W-1:0] inverse1_reg;

  // inverses of the last modulus set
  reg cache_valid_reg;
  reg [1:0] cache_m_reg;
  reg [WORD_W-1:0] cache_q_reg[0:2];
  reg [WORD_W-1:0] cache_inverse01_reg;
  reg [WORD_W-1:0] cache_inverse012_reg;
  reg [WORD_W-1:0] cache_inverse1_reg;

  wire needs_inverse = recover_reg && (m_reg != 2'd1);
  wire cache_hit = cache_valid_reg && (cache_m_reg == m_reg) && (cache_q_reg[0] == q_reg[0])
      && (cache_q_reg[1] == q_reg[1]) && ((m_reg != 2'd3) || (cache_q_reg[2] == q_reg[2]));
  wire round_end = (state_reg == ST_ROUND) && (cycle_reg == ROUND_CYCLES[3:0] - 1'b1);
  wire exp_end = (bit_reg == EXP_BITS[4:0] - 1'b1);
  wire [WORD_W-1:0] exponent1 = q_reg[1] - 32'd2;
  wire [WORD_W-1:0] exponent2 = q_reg[2] - 32'd2;

  assign idle = (state_reg == ST_IDLE);
  assign done = done_reg;
  assign lookup_index = mod_reg + {{MOD_W - 2{1'b0}}, lookup_count_reg};

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      lookup_capture_reg <= 1'b0;
      done_reg <= 1'b0;
      cache_valid_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      lookup_capture_reg <= (state_reg == ST_LOOKUP);
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_LOOKUP;
          end
        end
        ST_LOOKUP: begin
          if (lookup_count_reg == 2'd2) begin
            state_reg <= ST_ROUND;
          end
        end
        ST_ROUND: begin
          if (round_end) begin
            if (round_reg == RD_FIRST && (!needs_inverse || cache_hit)) begin
              state_reg <= ST_DONE;
            end else if (round_reg == RD_LAST) begin
              state_reg <= ST_DONE;
              cache_valid_reg <= 1'b1;
            end
          end
        end
        default: begin
          state_reg <= ST_IDLE;
          done_reg  <= 1'b1;
        end
      endcase
    end
  end

  // round sequencing
  always @(posedge clk) begin
    if (start && state_reg == ST_IDLE) begin
      mod_reg <= start_mod;
      m_reg <= start_m;
      recover_reg <= start_recover;
      lookup_count_reg <= 2'd0;
    end else if (state_reg == ST_LOOKUP && lookup_count_reg != 2'd2) begin
      lookup_count_reg <= lookup_count_reg + 1'b1;
    end
    if (state_reg == ST_LOOKUP) begin
      round_reg <= RD_FIRST;
      cycle_reg <= 4'd0;
      bit_reg   <= 5'd0;
    end else if (state_reg == ST_ROUND) begin
      cycle_reg <= round_end ? 4'd0 : cycle_reg + 1'b1;
      if (round_end) begin
        case (round_reg)
          RD_FIRST: round_reg <= RD_SHIFT;
          RD_SHIFT: round_reg <= RD_PRODUCT;
          RD_PRODUCT: round_reg <= RD_BASE;
          RD_BASE: round_reg <= RD_EXP;
          RD_EXP: begin
            bit_reg <= bit_reg + 1'b1;
            if (exp_end) begin
              round_reg <= RD_LAST;
            end
          end
          default: round_reg <= RD_FIRST;
        endcase
      end
    end
  end

  // looked-up entries arrive one cycle after their index
  reg [1:0] capture_index_reg;

  always @(posedge clk) begin
    capture_index_reg <= lookup_count_reg;
    if (lookup_capture_reg) begin
      q_reg[capture_index_reg] <= lookup_q;
      q_inv_reg[capture_index_reg] <= lookup_q_inv_neg;
      r2_reg[capture_index_reg] <= lookup_r2;
      loaded_reg[capture_index_reg] <= lookup_loaded;
    end
  end

  // product issue: montgomery operands, modulus and destination
  reg [WORD_W-1:0] issue_a;
  reg [WORD_W-1:0] issue_b;
  reg [1:0] issue_modulus;
  reg [3:0] issue_dst;

  always @(*) begin
    issue_a = {WORD_W{1'b0}};
    issue_b = {WORD_W{1'b0}};
    issue_modulus = 2'd0;
    issue_dst = DST_NONE;
    if (state_reg == ST_ROUND && cycle_reg < 4'd4) begin
      case (round_reg)
        // 2^32 mod p_i, and p0 2^32 mod p1
        RD_FIRST: begin
          case (cycle_reg[1:0])
            2'd0: begin
              issue_a = {{WORD_W - 1{1'b0}}, 1'b1};
              issue_b = r2_reg[0];
              issue_modulus = 2'd0;
              issue_dst = DST_R1_0;
            end
            2'd1: begin
              issue_a = {{WORD_W - 1{1'b0}}, 1'b1};
              issue_b = r2_reg[1];
              issue_modulus = 2'd1;
              issue_dst = DST_R1_1;
            end
            2'd2: begin
              issue_a = {{WORD_W - 1{1'b0}}, 1'b1};
              issue_b = r2_reg[2];
              issue_modulus = 2'd2;
              issue_dst = DST_R1_2;
            end
            default: begin
              issue_a = q_reg[0];
              issue_b = r2_reg[1];
              issue_modulus = 2'd1;
              issue_dst = DST_BASE1;
            end
          endcase
        end
        // p0 2^32 mod p2
        RD_SHIFT: begin
          if (cycle_reg == 4'd0) begin
            issue_a = q_reg[0];
            issue_b = r2_reg[2];
            issue_modulus = 2'd2;
            issue_dst = DST_SHIFT2;
          end
        end
        // p0 p1 mod p2
        RD_PRODUCT: begin
          if (cycle_reg == 4'd0) begin
            issue_a = q_reg[1];
            issue_b = shift2_reg;
            issue_modulus = 2'd2;
            issue_dst = DST_PRODUCT2;
          end
        end
        // p0 p1 2^32 mod p2
        RD_BASE: begin
          if (cycle_reg == 4'd0) begin
            issue_a = product2_reg;
            issue_b = r2_reg[2];
            issue_modulus = 2'd2;
            issue_dst = DST_BASE2;
          end
        end
        // square and multiply towards base^(p - 2), both chains side by side
        RD_EXP: begin
          case (cycle_reg[1:0])
            2'd0: begin
              issue_a = acc1_reg;
              issue_b = base1_reg;
              issue_modulus = 2'd1;
              issue_dst = exponent1[bit_reg] ? DST_ACC1 : DST_NONE;
            end
            2'd1: begin
              issue_a = base1_reg;
              issue_b = base1_reg;
              issue_modulus = 2'd1;
              issue_dst = DST_BASE1;
            end
            2'd2: begin
              issue_a = acc2_reg;
              issue_b = base2_reg;
              issue_modulus = 2'd2;
              issue_dst = exponent2[bit_reg] ? DST_ACC2 : DST_NONE;
            end
            default: begin
              issue_a = base2_reg;
              issue_b = base2_reg;
              issue_modulus = 2'd2;
              issue_dst = DST_BASE2;
            end
          endcase
        end
        // p1^-1 2^32 = (p0 p1)^-1 2^32 times p0 2^32, reduced once
        RD_LAST: begin
          if (cycle_reg == 4'd0) begin
            issue_a = acc2_reg;
            issue_b = shift2_reg;
            issue_modulus = 2'd2;
            issue_dst = DST_INV1;
          end
        end
        default: begin
          issue_dst = DST_NONE;
        end
      endcase
    end
  end

  wire busy = (state_reg != ST_IDLE);
  wire [WORD_W-1:0] mont_p;
  reg [3:0] dst_pipe_reg[0:MONT_LATENCY-1];

  dbf_mont_mul u_mont (
      .clk(clk),
      .enable(busy),
      .a(issue_a),
      .b(issue_b),
      .q(q_reg[issue_modulus]),
      .q_inv_neg(q_inv_reg[issue_modulus]),
      .p(mont_p)
  );

  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < MONT_LATENCY; i = i + 1) begin
        dst_pipe_reg[i] <= DST_NONE;
      end
    end else if (busy) begin
      dst_pipe_reg[0] <= issue_dst;
      for (i = 1; i < MONT_LATENCY; i = i + 1) begin
        dst_pipe_reg[i] <= dst_pipe_reg[i-1];
      end
    end
  end

  // results, and the start values of both exponent chains
  wire [3:0] result_dst = dst_pipe_reg[MONT_LATENCY-1];

  always @(posedge clk) begin
    if (busy) begin
      case (result_dst)
        DST_R1_0: r1_reg[0] <= mont_p;
        DST_R1_1: begin
          r1_reg[1] <= mont_p;
          acc1_reg  <= mont_p;
        end
        DST_R1_2: begin
          r1_reg[2] <= mont_p;
          acc2_reg  <= mont_p;
        end
        DST_BASE1: base1_reg <= mont_p;
        DST_SHIFT2: shift2_reg <= mont_p;
        DST_PRODUCT2: product2_reg <= mont_p;
        DST_BASE2: base2_reg <= mont_p;
        DST_ACC1: acc1_reg <= mont_p;
        DST_ACC2: acc2_reg <= mont_p;
        DST_INV1: inverse1_reg <= mont_p;
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_ROUND && round_end && round_reg == RD_LAST) begin
      cache_m_reg <= m_reg;
      cache_q_reg[0] <= q_reg[0];
      cache_q_reg[1] <= q_reg[1];
      cache_q_reg[2] <= q_reg[2];
      cache_inverse01_reg <= acc1_reg;
      cache_inverse012_reg <= acc2_reg;
      cache_inverse1_reg <= inverse1_reg;
    end
  end

  // low words of p0 p1 and p0 p1 p2 settle within the first round
  wire [WORD_W-1:0] low01;
  wire [WORD_W-1:0] low012;

  dbf_p2u_mul_lo u_low01 (
      .clk(clk),
      .enable(busy),
      .a(q_reg[0]),
      .b(q_reg[1]),
      .p(low01)
  );

  dbf_p2u_mul_lo u_low012 (
      .clk(clk),
      .enable(busy),
      .a(low01),
      .b(q_reg[2]),
      .p(low012)
  );

  // outputs
  wire recover2 = recover_reg && (m_reg == 2'd2);
  wire recover3 = recover_reg && (m_reg == 2'd3);
  wire [2:0] used = (m_reg == 2'd1) ? 3'b001 : (m_reg == 2'd2) ? 3'b011 : 3'b111;

  assign loaded = ((loaded_reg & used) == used);
  assign q = {q_reg[2], q_reg[1], q_reg[0]};
  assign q_inv_neg = {q_inv_reg[2], q_inv_reg[1], q_inv_reg[0]};
  assign r1 = {r1_reg[2], r1_reg[1], r1_reg[0]};
  assign inverse01 = (recover2 || recover3) ? cache_inverse01_reg : {WORD_W{1'b0}};
  assign inverse012 = recover3 ? cache_inverse012_reg : {WORD_W{1'b0}};
  assign inverse1 = recover3 ? cache_inverse1_reg : {WORD_W{1'b0}};
  assign radix01 = low01;
  assign product = (m_reg == 2'd1) ? q_reg[0] : (m_reg == 2'd2) ? low01 : low012;

endmodule
