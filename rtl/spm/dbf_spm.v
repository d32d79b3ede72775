`include "dbf_defs.vh"

module dbf_spm #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter LOG_L = $clog2(LANES),
    parameter ROW_W = $clog2(BANK_DEPTH),
    parameter CLIENTS = `DBF_SPM_CLIENTS,
    parameter DATA_W = `DBF_WORD_W * LANES
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      sleep_enable,
    input  wire [       CLIENTS-1:0] s_rd_req_valid,
    output wire [       CLIENTS-1:0] s_rd_req_ready,
    input  wire [ CLIENTS*ROW_W-1:0] s_rd_req_row,
    input  wire [       CLIENTS-1:0] s_rd_req_mode,
    input  wire [ CLIENTS*LOG_L-1:0] s_rd_req_k,
    input  wire [ CLIENTS*LOG_L-1:0] s_rd_req_c,
    input  wire [       CLIENTS-1:0] s_rd_req_boost,
    output wire [       CLIENTS-1:0] m_rd_rsp_valid,
    output wire [CLIENTS*DATA_W-1:0] m_rd_rsp_data,
    input  wire [       CLIENTS-1:0] s_wr_req_valid,
    output wire [       CLIENTS-1:0] s_wr_req_ready,
    input  wire [ CLIENTS*ROW_W-1:0] s_wr_req_row,
    input  wire [       CLIENTS-1:0] s_wr_req_mode,
    input  wire [ CLIENTS*LOG_L-1:0] s_wr_req_k,
    input  wire [ CLIENTS*LOG_L-1:0] s_wr_req_c,
    input  wire [ CLIENTS*LANES-1:0] s_wr_req_mask,
    input  wire [CLIENTS*DATA_W-1:0] s_wr_req_data,
    input  wire [       CLIENTS-1:0] s_wake,
    output wire [         LANES-1:0] bank_asleep
);

  localparam WORD_W = `DBF_WORD_W;
  localparam LANE_W = WORD_W + 1;
  localparam [LOG_L-1:0] K_ONE = 1;

  // network stages per pipeline cycle
  localparam RD_FIRST_STAGES = (LOG_L + 1) / 2;
  localparam RD_LAST_STAGES = LOG_L - RD_FIRST_STAGES;
  localparam WR_FIRST_STAGES = (LOG_L + 1) / 2;
  localparam WR_LAST_STAGES = LOG_L - WR_FIRST_STAGES;

  localparam GROUP_LANES = (LANES < 32) ? LANES : 32;
  localparam GROUPS = LANES / GROUP_LANES;

  wire [  LANES-1:0] bank_ready;
  wire [  LANES-1:0] bank_claim;
  wire [  LANES-1:0] bank_wanted;

  // read arbitration
  wire [CLIENTS-1:0] rd_grant;

  dbf_spm_rd_arb #(
      .CLIENTS  (CLIENTS),
      .AGE_LIMIT(`DBF_SPM_AGE_LIMIT)
  ) u_rd_arb (
      .clk        (clk),
      .rst        (rst),
      .req_valid  (s_rd_req_valid),
      .req_boost  (s_rd_req_boost),
      .banks_ready(&bank_ready),
      .grant      (rd_grant)
  );

  assign s_rd_req_ready = rd_grant;

  // an affine write claims every bank, so it holds the write network alone
  wire [CLIENTS*LANES-1:0] wr_banks;
  wire [      CLIENTS-1:0] wr_grant;

  genvar c;
  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_wr_banks
      assign wr_banks[c*LANES+:LANES] = (s_wr_req_mode[c] == `DBF_SPM_MODE_AFFINE) ?
          {LANES{1'b1}} : s_wr_req_mask[c*LANES+:LANES];
    end
  endgenerate

  dbf_spm_wr_arb #(
      .CLIENTS  (CLIENTS),
      .LANES    (LANES),
      .AGE_LIMIT(`DBF_SPM_AGE_LIMIT)
  ) u_wr_arb (
      .clk       (clk),
      .rst       (rst),
      .req_valid (s_wr_req_valid),
      .req_banks (wr_banks),
      .bank_ready(bank_ready),
      .grant     (wr_grant)
  );

  assign s_wr_req_ready = wr_grant;

  // bank use and wake demand
  reg     [LANES-1:0] wr_claim;
  reg     [LANES-1:0] wr_wanted;
  integer             claim_client;

  always @(*) begin
    wr_claim  = {LANES{1'b0}};
    wr_wanted = {LANES{1'b0}};
    for (claim_client = 0; claim_client < CLIENTS; claim_client = claim_client + 1) begin
      wr_claim = wr_claim | ({LANES{wr_grant[claim_client]}} & wr_banks[claim_client*LANES+:LANES]);
      wr_wanted = wr_wanted |
          ({LANES{s_wr_req_valid[claim_client]}} & wr_banks[claim_client*LANES+:LANES]);
    end
  end

  assign bank_claim  = wr_claim | {LANES{|rd_grant}};
  assign bank_wanted = wr_wanted | {LANES{|s_rd_req_valid}};

  dbf_spm_sleep #(
      .LANES      (LANES),
      .IDLE_CYCLES(`DBF_SLEEP_IDLE_CYCLES),
      .WAKE_CYCLES(`DBF_WAKE_CYCLES)
  ) u_sleep (
      .clk         (clk),
      .rst         (rst),
      .sleep_enable(sleep_enable),
      .bank_claim  (bank_claim),
      .bank_wanted (bank_wanted),
      .wake_all    (|s_wake),
      .bank_ready  (bank_ready),
      .bank_asleep (bank_asleep)
  );

  // read winner fields
  reg [ROW_W-1:0] rd_row;
  reg [LOG_L-1:0] rd_k;
  reg [LOG_L-1:0] rd_c;
  integer rd_client;

  always @(*) begin
    rd_row = {ROW_W{1'b0}};
    rd_k   = {LOG_L{1'b0}};
    rd_c   = {LOG_L{1'b0}};
    for (rd_client = 0; rd_client < CLIENTS; rd_client = rd_client + 1) begin
      if (rd_grant[rd_client]) begin
        rd_row = rd_row | s_rd_req_row[rd_client*ROW_W+:ROW_W];
        if (s_rd_req_mode[rd_client] == `DBF_SPM_MODE_AFFINE) begin
          rd_k = rd_k | s_rd_req_k[rd_client*LOG_L+:LOG_L];
          rd_c = rd_c | s_rd_req_c[rd_client*LOG_L+:LOG_L];
        end
      end
    end
  end

  // read pipeline: grant, bank access, ram output, two network halves
  reg  [     CLIENTS-1:0] rd_client_1_reg;
  reg  [     CLIENTS-1:0] rd_client_2_reg;
  reg  [     CLIENTS-1:0] rd_client_3_reg;
  reg  [     CLIENTS-1:0] rd_client_4_reg;
  reg  [     CLIENTS-1:0] rd_client_5_reg;
  reg  [     CLIENTS-1:0] rd_client_6_reg;
  reg  [       LOG_L-1:0] rd_k_1_reg;
  reg  [       LOG_L-1:0] rd_k_2_reg;
  reg  [       LOG_L-1:0] rd_k_3_reg;
  reg  [       LOG_L-1:0] rd_k_4_reg;
  reg  [       LOG_L-1:0] rd_k_5_reg;
  reg  [       LOG_L-1:0] rd_c_1_reg;
  reg  [       LOG_L-1:0] rd_c_2_reg;
  reg  [       LOG_L-1:0] rd_c_3_reg;
  reg  [       LOG_L-1:0] rd_c_4_reg;
  reg  [       LOG_L-1:0] rd_c_5_reg;
  wire [      GROUPS-1:0] rd_group_valid;
  wire [GROUPS*ROW_W-1:0] rd_group_row;
  wire [       LANES-1:0] rd_bank_en;
  wire [ LANES*ROW_W-1:0] rd_bank_row;

  always @(posedge clk) begin
    if (rst) begin
      rd_client_1_reg <= {CLIENTS{1'b0}};
      rd_client_2_reg <= {CLIENTS{1'b0}};
      rd_client_3_reg <= {CLIENTS{1'b0}};
      rd_client_4_reg <= {CLIENTS{1'b0}};
      rd_client_5_reg <= {CLIENTS{1'b0}};
      rd_client_6_reg <= {CLIENTS{1'b0}};
    end else begin
      rd_client_1_reg <= rd_grant;
      rd_client_2_reg <= rd_client_1_reg;
      rd_client_3_reg <= rd_client_2_reg;
      rd_client_4_reg <= rd_client_3_reg;
      rd_client_5_reg <= rd_client_4_reg;
      rd_client_6_reg <= rd_client_5_reg;
    end
  end

  // row mode is the affine map with k = 1 and c = 0, and bit 0 of k is taken as 1
  always @(posedge clk) begin
    if (|rd_grant) begin
      rd_k_1_reg <= rd_k | K_ONE;
      rd_c_1_reg <= rd_c;
    end
    if (|rd_client_1_reg) begin
      rd_k_2_reg <= rd_k_1_reg;
      rd_c_2_reg <= rd_c_1_reg;
    end
    if (|rd_client_2_reg) begin
      rd_k_3_reg <= rd_k_2_reg;
      rd_c_3_reg <= rd_c_2_reg;
    end
    if (|rd_client_3_reg) begin
      rd_k_4_reg <= rd_k_3_reg;
      rd_c_4_reg <= rd_c_3_reg;
    end
    if (|rd_client_4_reg) begin
      rd_k_5_reg <= rd_k_4_reg;
      rd_c_5_reg <= rd_c_4_reg;
    end
  end

  // read row and enable copies per group and per bank, kept apart in synthesis
  genvar g;
  genvar b;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_rd_group
      reg             valid_reg;
      reg [ROW_W-1:0] row_reg;

      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= |rd_grant;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        if (|rd_grant) begin
          row_reg <= rd_row;
        end
      end

      assign rd_group_valid[g] = valid_reg;
      assign rd_group_row[g*ROW_W+:ROW_W] = row_reg;
    end

    for (b = 0; b < LANES; b = b + 1) begin : g_rd_bank
      reg             valid_reg;
      reg [ROW_W-1:0] row_reg;

      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= rd_group_valid[b/GROUP_LANES];
        end
      end

      (* keep *)
      always @(posedge clk) begin
        row_reg <= rd_group_row[(b/GROUP_LANES)*ROW_W+:ROW_W];
      end

      // ram enables are held off in reset, so the first edge cannot write from
      // registers that have not been reset yet
      assign rd_bank_en[b] = valid_reg && !rst;
      assign rd_bank_row[b*ROW_W+:ROW_W] = row_reg;
    end
  endgenerate

  // write winners merged per lane
  reg     [     DATA_W-1:0] wr_data;
  reg     [      LANES-1:0] wr_mask;
  reg     [LANES*ROW_W-1:0] wr_row;
  reg     [      LOG_L-1:0] wr_k;
  reg     [      LOG_L-1:0] wr_c;
  reg                       wr_affine;
  integer                   wr_client;
  integer                   wr_lane;

  always @(*) begin
    wr_data   = {DATA_W{1'b0}};
    wr_mask   = {LANES{1'b0}};
    wr_row    = {LANES * ROW_W{1'b0}};
    wr_k      = {LOG_L{1'b0}};
    wr_c      = {LOG_L{1'b0}};
    wr_affine = 1'b0;
    for (wr_client = 0; wr_client < CLIENTS; wr_client = wr_client + 1) begin
      if (wr_grant[wr_client]) begin
        wr_mask = wr_mask | s_wr_req_mask[wr_client*LANES+:LANES];
        for (wr_lane = 0; wr_lane < LANES; wr_lane = wr_lane + 1) begin
          if (wr_banks[wr_client*LANES+wr_lane]) begin
            wr_data[wr_lane*WORD_W+:WORD_W] = wr_data[wr_lane*WORD_W+:WORD_W] |
                s_wr_req_data[wr_client*DATA_W+wr_lane*WORD_W+:WORD_W];
            wr_row[wr_lane*ROW_W+:ROW_W] = wr_row[wr_lane*ROW_W+:ROW_W] |
                s_wr_req_row[wr_client*ROW_W+:ROW_W];
          end
        end
        if (s_wr_req_mode[wr_client] == `DBF_SPM_MODE_AFFINE) begin
          wr_affine = 1'b1;
          wr_k      = wr_k | s_wr_req_k[wr_client*LOG_L+:LOG_L];
          wr_c      = wr_c | s_wr_req_c[wr_client*LOG_L+:LOG_L];
        end
      end
    end
  end

  // write pipeline: merge, two network halves, bank write
  reg  [       LANES-1:0] wr_mask_1_reg;
  reg  [       LANES-1:0] wr_mask_2_reg;
  reg  [       LANES-1:0] wr_mask_3_reg;
  reg  [      DATA_W-1:0] wr_data_1_reg;
  reg  [      DATA_W-1:0] wr_data_2_reg;
  reg  [      DATA_W-1:0] wr_data_3_reg;
  reg  [ LANES*ROW_W-1:0] wr_row_1_reg;
  reg  [ LANES*ROW_W-1:0] wr_row_2_reg;
  reg  [ LANES*ROW_W-1:0] wr_row_3_reg;
  reg  [       LOG_L-1:0] wr_k_1_reg;
  reg  [       LOG_L-1:0] wr_k_2_reg;
  reg  [       LOG_L-1:0] wr_c_1_reg;
  reg  [       LOG_L-1:0] wr_c_2_reg;

  wire [LANE_W*LANES-1:0] wr_net_in;
  wire [LANE_W*LANES-1:0] wr_net_mid;
  wire [LANE_W*LANES-1:0] wr_net_low_in;
  wire [LANE_W*LANES-1:0] wr_net_out;
  wire [       LANES-1:0] wr_mid_mask;
  wire [      DATA_W-1:0] wr_mid_data;
  wire [       LANES-1:0] wr_out_mask;
  wire [      DATA_W-1:0] wr_out_data;

  generate
    for (b = 0; b < LANES; b = b + 1) begin : g_wr_lane
      assign wr_net_in[b*LANE_W+:LANE_W] = {wr_mask_1_reg[b], wr_data_1_reg[b*WORD_W+:WORD_W]};
      assign wr_mid_mask[b] = wr_net_mid[b*LANE_W+WORD_W];
      assign wr_mid_data[b*WORD_W+:WORD_W] = wr_net_mid[b*LANE_W+:WORD_W];
      assign wr_net_low_in[b*LANE_W+:LANE_W] = {wr_mask_2_reg[b], wr_data_2_reg[b*WORD_W+:WORD_W]};
      assign wr_out_mask[b] = wr_net_out[b*LANE_W+WORD_W];
      assign wr_out_data[b*WORD_W+:WORD_W] = wr_net_out[b*LANE_W+:WORD_W];

      // a lane loads on its own claim, which also covers its network position
      // because an affine write claims every lane
      always @(posedge clk) begin
        if (wr_claim[b]) begin
          wr_data_1_reg[b*WORD_W+:WORD_W] <= wr_data[b*WORD_W+:WORD_W];
          wr_row_1_reg[b*ROW_W+:ROW_W] <= wr_row[b*ROW_W+:ROW_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      wr_mask_1_reg <= {LANES{1'b0}};
      wr_mask_2_reg <= {LANES{1'b0}};
      wr_mask_3_reg <= {LANES{1'b0}};
    end else begin
      wr_mask_1_reg <= wr_mask;
      wr_mask_2_reg <= wr_mid_mask;
      wr_mask_3_reg <= wr_out_mask;
    end
  end

  always @(posedge clk) begin
    if (|wr_grant) begin
      wr_k_1_reg <= wr_affine ? (wr_k | K_ONE) : K_ONE;
      wr_c_1_reg <= wr_affine ? wr_c : {LOG_L{1'b0}};
    end
  end

  // no enables, because these stages change only after a grant loads the first
  always @(posedge clk) begin
    wr_data_2_reg <= wr_mid_data;
    wr_row_2_reg  <= wr_row_1_reg;
    wr_k_2_reg    <= wr_k_1_reg;
    wr_c_2_reg    <= wr_c_1_reg;
    wr_data_3_reg <= wr_out_data;
    wr_row_3_reg  <= wr_row_2_reg;
  end

  dbf_spm_butterfly #(
      .LANES      (LANES),
      .LOG_L      (LOG_L),
      .WIDTH      (LANE_W),
      .FIRST_STAGE(LOG_L - 1),
      .NUM_STAGES (WR_FIRST_STAGES),
      .ASCENDING  (0)
  ) u_wr_net_high (
      .k       (wr_k_1_reg),
      .c       (wr_c_1_reg),
      .in_data (wr_net_in),
      .out_data(wr_net_mid)
  );

  dbf_spm_butterfly #(
      .LANES      (LANES),
      .LOG_L      (LOG_L),
      .WIDTH      (LANE_W),
      .FIRST_STAGE(WR_LAST_STAGES - 1),
      .NUM_STAGES (WR_LAST_STAGES),
      .ASCENDING  (0)
  ) u_wr_net_low (
      .k       (wr_k_2_reg),
      .c       (wr_c_2_reg),
      .in_data (wr_net_low_in),
      .out_data(wr_net_out)
  );

  // banks
  wire [ LANES-1:0] wr_bank_en = wr_mask_3_reg & {LANES{!rst}};
  wire [DATA_W-1:0] ram_rd_data;
  wire [ LANES-1:0] forward_hit;

  generate
    for (b = 0; b < LANES; b = b + 1) begin : g_bank
      dbf_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .clk    (clk),
          .sleep  (bank_asleep[b]),
          .rd_en  (rd_bank_en[b]),
          .rd_addr(rd_bank_row[b*ROW_W+:ROW_W]),
          .rd_data(ram_rd_data[b*WORD_W+:WORD_W]),
          .wr_en  (wr_bank_en[b]),
          .wr_addr(wr_row_3_reg[b*ROW_W+:ROW_W]),
          .wr_data(wr_data_3_reg[b*WORD_W+:WORD_W])
      );

      assign forward_hit[b] = rd_bank_en[b] && wr_bank_en[b] &&
          (wr_row_3_reg[b*ROW_W+:ROW_W] == rd_bank_row[b*ROW_W+:ROW_W]);
    end
  endgenerate

  // a read granted one cycle after a write meets it at the bank in the same
  // cycle, and the ram returns the old word, so the written word is forwarded
  reg [ LANES-1:0] forward_hit_reg;
  reg [DATA_W-1:0] forward_data_reg;
  reg [DATA_W-1:0] bank_data;
  reg [DATA_W-1:0] bank_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      forward_hit_reg <= {LANES{1'b0}};
    end else begin
      forward_hit_reg <= forward_hit;
    end
  end

  generate
    for (b = 0; b < LANES; b = b + 1) begin : g_forward
      always @(posedge clk) begin
        if (forward_hit[b]) begin
          forward_data_reg[b*WORD_W+:WORD_W] <= wr_data_3_reg[b*WORD_W+:WORD_W];
        end
      end
    end
  endgenerate

  integer fwd_lane;

  always @(*) begin
    for (fwd_lane = 0; fwd_lane < LANES; fwd_lane = fwd_lane + 1) begin
      bank_data[fwd_lane*WORD_W+:WORD_W] = forward_hit_reg[fwd_lane] ?
          forward_data_reg[fwd_lane*WORD_W+:WORD_W] : ram_rd_data[fwd_lane*WORD_W+:WORD_W];
    end
  end

  // read network, low stages first
  wire [DATA_W-1:0] rd_net_mid;
  wire [DATA_W-1:0] rd_net_out;
  reg  [DATA_W-1:0] rd_net_mid_reg;
  reg  [DATA_W-1:0] rd_rsp_data_reg;

  // no enables, because the ram output and the maps change only after a read
  always @(posedge clk) begin
    bank_data_reg   <= bank_data;
    rd_net_mid_reg  <= rd_net_mid;
    rd_rsp_data_reg <= rd_net_out;
  end

  dbf_spm_butterfly #(
      .LANES      (LANES),
      .LOG_L      (LOG_L),
      .WIDTH      (WORD_W),
      .FIRST_STAGE(0),
      .NUM_STAGES (RD_FIRST_STAGES),
      .ASCENDING  (1)
  ) u_rd_net_low (
      .k       (rd_k_4_reg),
      .c       (rd_c_4_reg),
      .in_data (bank_data_reg),
      .out_data(rd_net_mid)
  );

  dbf_spm_butterfly #(
      .LANES      (LANES),
      .LOG_L      (LOG_L),
      .WIDTH      (WORD_W),
      .FIRST_STAGE(RD_FIRST_STAGES),
      .NUM_STAGES (RD_LAST_STAGES),
      .ASCENDING  (1)
  ) u_rd_net_high (
      .k       (rd_k_5_reg),
      .c       (rd_c_5_reg),
      .in_data (rd_net_mid_reg),
      .out_data(rd_net_out)
  );

  // every client sees the same data bus
  assign m_rd_rsp_valid = rd_client_6_reg;
  assign m_rd_rsp_data  = {CLIENTS{rd_rsp_data_reg}};

endmodule
