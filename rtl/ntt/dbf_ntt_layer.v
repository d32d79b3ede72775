`include "dbf_defs.vh"

module dbf_ntt_layer #(
    parameter LANES = 256,
    parameter LAYER = 0,
    parameter NUM_MODULI = 64,
    parameter REC_SLOTS = 9,
    parameter LOG_L = $clog2(LANES),
    parameter MOD_W = $clog2(NUM_MODULI),
    parameter SLOT_W = 4,
    parameter SLOTS = ((1 << LAYER) > (LANES >> (LAYER + 1))) ? (1 << LAYER) : (LANES >> (LAYER + 1))
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         launch_ahead,
    input  wire                         record_ahead,
    input  wire                         twiddle_ahead,
    input  wire                         butterfly_ahead,
    input  wire                         table_read,
    input  wire [            MOD_W-1:0] read_mod,
    input  wire                         read_inverse,
    input  wire                         read_lpoint,
    input  wire [                  1:0] read_size,
    input  wire [           SLOT_W-1:0] read_slot,
    input  wire                         cur_seed,
    input  wire [           SLOT_W-1:0] cur_slot,
    input  wire                         cur_active,
    input  wire [      `DBF_WORD_W-1:0] cur_one,
    input  wire [      `DBF_WORD_W-1:0] launch_q,
    input  wire [      `DBF_WORD_W-1:0] launch_q_inv_neg,
    input  wire                         emerge_valid,
    input  wire [           SLOT_W-1:0] emerge_slot,
    input  wire                         pre_gs,
    input  wire [      `DBF_WORD_W-1:0] pre_q,
    input  wire                         mid_inverse,
    input  wire                         mid_halve,
    input  wire [      `DBF_WORD_W-1:0] mid_q,
    input  wire [      `DBF_WORD_W-1:0] mid_q_inv_neg,
    input  wire                         post_ct,
    input  wire [      `DBF_WORD_W-1:0] post_q,
    input  wire [`DBF_WORD_W*LANES-1:0] data_in,
    output wire [`DBF_WORD_W*LANES-1:0] data_out,
    input  wire                         pos_wr_en,
    input  wire [`DBF_WORD_W*SLOTS-1:0] pos_wr_data,
    input  wire                         seed_wr_en,
    input  wire [            MOD_W-1:0] wr_mod,
    input  wire                         wr_inverse,
    input  wire                         wr_lpoint,
    input  wire [                  1:0] wr_size,
    input  wire [           SLOT_W-1:0] wr_slot,
    input  wire [      `DBF_WORD_W-1:0] factor_wr_data
);

  localparam WORD_W = `DBF_WORD_W;
  localparam HALF = LANES / 2;
  localparam STRIDE = LANES >> (LAYER + 1);
  localparam STRIDE_BIT = LOG_L - 1 - LAYER;

  localparam FORWARD_SIZES = (LAYER + 1 < 4) ? LAYER + 1 : 4;
  localparam INVERSE_SIZES = (LOG_L - LAYER < 4) ? LOG_L - LAYER : 4;
  localparam SEED_DEPTH = NUM_MODULI * (2 + REC_SLOTS * (FORWARD_SIZES + INVERSE_SIZES));
  localparam STEP_DEPTH = NUM_MODULI * (FORWARD_SIZES + INVERSE_SIZES);
  localparam SEED_AW = $clog2(SEED_DEPTH);
  localparam STEP_AW = $clog2(STEP_DEPTH);
  localparam [SLOT_W-1:0] STEP_SLOT = REC_SLOTS[SLOT_W-1:0];
  localparam COPY_LOADS = 32;
  localparam BUTTERFLY_GROUPS = (HALF + COPY_LOADS - 1) / COPY_LOADS;

  // enables of the next cycle, copied so that each drives one word, one
  // multiplier or one group of butterflies
  wire [SLOTS+1:0] launch_copy;
  wire [REC_SLOTS-1:0] record_copy;
  wire [SLOTS:0] twiddle_copy;
  wire [BUTTERFLY_GROUPS-1:0] butterfly_copy;

  dbf_copy_reg #(
      .COPIES(SLOTS + 2)
  ) u_launch_copy (
      .clk(clk),
      .rst(rst),
      .d  (launch_ahead),
      .q  (launch_copy)
  );

  dbf_copy_reg #(
      .COPIES(REC_SLOTS)
  ) u_record_copy (
      .clk(clk),
      .rst(rst),
      .d  (record_ahead),
      .q  (record_copy)
  );

  dbf_copy_reg #(
      .COPIES(SLOTS + 1)
  ) u_twiddle_copy (
      .clk(clk),
      .rst(rst),
      .d  (twiddle_ahead),
      .q  (twiddle_copy)
  );

  dbf_copy_reg #(
      .COPIES(BUTTERFLY_GROUPS)
  ) u_butterfly_copy (
      .clk(clk),
      .rst(rst),
      .d  (butterfly_ahead),
      .q  (butterfly_copy)
  );

  // table addresses
  wire               read_used;
  wire [SEED_AW-1:0] read_seed_addr;
  wire [STEP_AW-1:0] read_step_addr;
  wire               write_used;
  wire [SEED_AW-1:0] write_seed_addr;
  wire [STEP_AW-1:0] write_step_addr;

  dbf_ntt_seed_map #(
      .LANES     (LANES),
      .LAYER     (LAYER),
      .NUM_MODULI(NUM_MODULI),
      .REC_SLOTS (REC_SLOTS),
      .SLOT_W    (SLOT_W)
  ) u_read_map (
      .mod_index(read_mod),
      .inverse  (read_inverse),
      .lpoint   (read_lpoint),
      .size     (read_size),
      .slot     (read_slot),
      .used     (read_used),
      .seed_addr(read_seed_addr),
      .step_addr(read_step_addr)
  );

  dbf_ntt_seed_map #(
      .LANES     (LANES),
      .LAYER     (LAYER),
      .NUM_MODULI(NUM_MODULI),
      .REC_SLOTS (REC_SLOTS),
      .SLOT_W    (SLOT_W)
  ) u_write_map (
      .mod_index(wr_mod),
      .inverse  (wr_inverse),
      .lpoint   (wr_lpoint),
      .size     (wr_size),
      .slot     (wr_slot),
      .used     (write_used),
      .seed_addr(write_seed_addr),
      .step_addr(write_step_addr)
  );

  // factor tables
  wire [WORD_W*SLOTS-1:0] pos_data;
  wire [      WORD_W-1:0] seed_data;
  wire [      WORD_W-1:0] step_data;

  dbf_ram_1r1w #(
      .WIDTH(WORD_W * SLOTS),
      .DEPTH(NUM_MODULI)
  ) u_pos_table (
      .clk    (clk),
      .sleep  (1'b0),
      .rd_en  (!rst && table_read),
      .rd_addr(read_mod),
      .rd_data(pos_data),
      .wr_en  (!rst && pos_wr_en),
      .wr_addr(wr_mod),
      .wr_data(pos_wr_data)
  );

  dbf_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(SEED_DEPTH)
  ) u_seed_table (
      .clk    (clk),
      .sleep  (1'b0),
      .rd_en  (!rst && table_read && read_used),
      .rd_addr(read_seed_addr),
      .rd_data(seed_data),
      .wr_en  (!rst && seed_wr_en && write_used && (wr_slot < STEP_SLOT)),
      .wr_addr(write_seed_addr),
      .wr_data(factor_wr_data)
  );

  dbf_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(STEP_DEPTH)
  ) u_step_table (
      .clk    (clk),
      .sleep  (1'b0),
      .rd_en  (!rst && table_read && read_used && !read_lpoint),
      .rd_addr(read_step_addr),
      .rd_data(step_data),
      .wr_en  (!rst && seed_wr_en && write_used && !wr_lpoint && (wr_slot == STEP_SLOT)),
      .wr_addr(write_step_addr),
      .wr_data(factor_wr_data)
  );

  // beat factor from the seeds or from the recurrence
  wire [WORD_W-1:0] rec_product;
  reg [WORD_W-1:0] rec_reg[0:REC_SLOTS-1];
  wire rec_bypass = emerge_valid && (emerge_slot == cur_slot);
  wire [WORD_W-1:0] beat_factor = cur_seed ? seed_data : rec_bypass ? rec_product : rec_reg[cur_slot];

  genvar r;
  generate
    for (r = 0; r < REC_SLOTS; r = r + 1) begin : g_record
      localparam [SLOT_W-1:0] RECORD_SLOT = r;

      always @(posedge clk) begin
        if (record_copy[r] && emerge_slot == RECORD_SLOT) begin
          rec_reg[r] <= rec_product;
        end
      end
    end
  endgenerate

  // launch registers, montgomery one on bypassed layers
  reg [WORD_W-1:0] beat_reg;
  reg [WORD_W-1:0] step_reg;
  reg [WORD_W-1:0] pos_reg  [0:SLOTS-1];

  always @(posedge clk) begin
    if (launch_copy[SLOTS]) begin
      beat_reg <= cur_active ? beat_factor : cur_one;
    end
    if (launch_copy[SLOTS+1]) begin
      step_reg <= step_data;
    end
  end

  genvar p;
  generate
    for (p = 0; p < SLOTS; p = p + 1) begin : g_position
      always @(posedge clk) begin
        if (launch_copy[p]) begin
          pos_reg[p] <= cur_active ? pos_data[WORD_W*p+:WORD_W] : cur_one;
        end
      end
    end
  endgenerate

  // each twiddle multiplier runs on its own gated clock
  wire rec_clk;

  dbf_clock_gate u_rec_gate (
      .clk_in     (clk),
      .enable     (twiddle_copy[SLOTS]),
      .test_enable(1'b0),
      .clk_out    (rec_clk)
  );

  dbf_mont_mul u_rec_mul (
      .clk      (rec_clk),
      .enable   (1'b1),
      .a        (beat_reg),
      .b        (step_reg),
      .q        (launch_q),
      .q_inv_neg(launch_q_inv_neg),
      .p        (rec_product)
  );

  // twiddles of this beat
  wire [WORD_W-1:0] twiddle[0:SLOTS-1];

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_former
      wire former_clk;

      dbf_clock_gate u_gate (
          .clk_in     (clk),
          .enable     (twiddle_copy[s]),
          .test_enable(1'b0),
          .clk_out    (former_clk)
      );

      dbf_mont_mul u_mul (
          .clk      (former_clk),
          .enable   (1'b1),
          .a        (pos_reg[s]),
          .b        (beat_reg),
          .q        (launch_q),
          .q_inv_neg(launch_q_inv_neg),
          .p        (twiddle[s])
      );
    end
  endgenerate

  // butterflies: forward twiddles by block, inverse ones by offset. The inverse
  // twiddle omega^-(2^h o) equals -omega^(L/2 - 2^h o), the position factor of
  // block brv(L/2 - 2^h o), so it shares the forward table and the butterfly
  // negates the difference instead.
  function integer reverse(input integer value, input integer bits);
    integer i;
    begin
      reverse = 0;
      for (i = 0; i < bits; i = i + 1) begin
        reverse = (reverse << 1) | ((value >> i) & 1);
      end
    end
  endfunction

  genvar u;
  generate
    for (u = 0; u < HALF; u = u + 1) begin : g_bfly
      localparam integer BLOCK = u >> STRIDE_BIT;
      localparam integer OFFSET = u & (STRIDE - 1);
      localparam integer MIRROR = (OFFSET == 0) ? 0 : reverse(HALF - (OFFSET << LAYER), LOG_L - 1);
      localparam integer LO = BLOCK * 2 * STRIDE + OFFSET;
      localparam integer HI = LO + STRIDE;

      dbf_ntt_butterfly #(
          .SWAP((OFFSET == 0) ? 0 : 1)
      ) u_bfly (
          .clk          (clk),
          .enable       (butterfly_copy[u/COPY_LOADS]),
          .a            (data_in[WORD_W*LO+:WORD_W]),
          .b            (data_in[WORD_W*HI+:WORD_W]),
          .pre_gs       (pre_gs),
          .pre_q        (pre_q),
          .mid_halve    (mid_halve),
          .mid_q        (mid_q),
          .mid_q_inv_neg(mid_q_inv_neg),
          .twiddle      (mid_inverse ? twiddle[MIRROR] : twiddle[BLOCK]),
          .post_ct      (post_ct),
          .post_q       (post_q),
          .lo           (data_out[WORD_W*LO+:WORD_W]),
          .hi           (data_out[WORD_W*HI+:WORD_W])
      );
    end
  endgenerate

endmodule
