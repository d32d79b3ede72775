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
  localparam MAP_GROUPS = (LANES < 64) ? 1 : LANES / 64;
  localparam MAP_W = 2 * LOG_L;

  // one read row copy per 32 tile groups
  localparam TILE_GROUP_DEPTH = (BANK_DEPTH < `DBF_SPM_TILE_GROUP_DEPTH) ? BANK_DEPTH :
      `DBF_SPM_TILE_GROUP_DEPTH;
  localparam TILE_GROUPS = BANK_DEPTH / TILE_GROUP_DEPTH;
  localparam READ_GROUP_BANKS = (GROUP_LANES > TILE_GROUPS) ? GROUP_LANES / TILE_GROUPS : 1;
  localparam READ_GROUPS = LANES / READ_GROUP_BANKS;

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
  wire [CLIENTS-1:0] wr_affine;
  wire [CLIENTS-1:0] wr_grant;

  genvar c;
  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_wr_mode
      assign wr_affine[c] = (s_wr_req_mode[c] == `DBF_SPM_MODE_AFFINE);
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
      .req_affine(wr_affine),
      .req_mask  (s_wr_req_mask),
      .bank_ready(bank_ready),
      .grant     (wr_grant)
  );

  assign s_wr_req_ready = wr_grant;

  // sleep inputs, registered per group of banks
  wire [GROUPS-1:0] enable_1;
  wire [GROUPS-1:0] wake_1;
  wire [GROUPS-1:0] rd_claim_1;
  wire [GROUPS-1:0] rd_wanted_1;
  wire [ LANES-1:0] wr_claim_1;
  wire [ LANES-1:0] wr_wanted_1;
  wire [ LANES-1:0] bank_enable;
  wire [ LANES-1:0] bank_wake;

  dbf_copy_reg #(
      .WIDTH (1),
      .COPIES(GROUPS)
  ) u_enable (
      .clk(clk),
      .rst(rst),
      .d  (sleep_enable),
      .q  (enable_1)
  );

  dbf_copy_reg #(
      .WIDTH (1),
      .COPIES(GROUPS)
  ) u_wake (
      .clk(clk),
      .rst(rst),
      .d  (|s_wake),
      .q  (wake_1)
  );

  dbf_copy_reg #(
      .WIDTH (1),
      .COPIES(GROUPS)
  ) u_rd_claim (
      .clk(clk),
      .rst(rst),
      .d  (|rd_grant),
      .q  (rd_claim_1)
  );

  dbf_copy_reg #(
      .WIDTH (1),
      .COPIES(GROUPS)
  ) u_rd_wanted (
      .clk(clk),
      .rst(rst),
      .d  (|s_rd_req_valid),
      .q  (rd_wanted_1)
  );

  genvar b;
  generate
    for (b = 0; b < LANES; b = b + 1) begin : g_sleep_input
      assign bank_enable[b] = enable_1[b/GROUP_LANES];
      assign bank_wake[b]   = wake_1[b/GROUP_LANES];
      assign bank_claim[b]  = wr_claim_1[b] || rd_claim_1[b/GROUP_LANES];
      assign bank_wanted[b] = wr_wanted_1[b] || rd_wanted_1[b/GROUP_LANES];
    end
  endgenerate

  dbf_spm_sleep #(
      .LANES      (LANES),
      .IDLE_CYCLES(`DBF_SLEEP_IDLE_CYCLES),
      .WAKE_CYCLES(`DBF_WAKE_CYCLES)
  ) u_sleep (
      .clk        (clk),
      .rst        (rst),
      .bank_enable(bank_enable),
      .bank_claim (bank_claim),
      .bank_wanted(bank_wanted),
      .bank_wake  (bank_wake),
      .bank_ready (bank_ready),
      .bank_asleep(bank_asleep)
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
  reg  [          CLIENTS-1:0] rd_client_1_reg;
  reg  [          CLIENTS-1:0] rd_client_2_reg;
  reg  [          CLIENTS-1:0] rd_client_3_reg;
  reg  [          CLIENTS-1:0] rd_client_4_reg;
  reg  [          CLIENTS-1:0] rd_client_5_reg;
  reg  [          CLIENTS-1:0] rd_client_6_reg;
  reg  [            LOG_L-1:0] rd_k_1_reg;
  reg  [            LOG_L-1:0] rd_k_2_reg;
  reg  [            LOG_L-1:0] rd_c_1_reg;
  reg  [            LOG_L-1:0] rd_c_2_reg;
  wire [      READ_GROUPS-1:0] rd_group_valid;
  wire [READ_GROUPS*ROW_W-1:0] rd_group_row;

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
  end

  // read row and valid, copied per group of banks and then per tile group
  // inside each bank
  wire             rd_granted = |rd_grant;
  wire [ROW_W-1:0] rd_row_next = rd_granted ? rd_row : rd_group_row[ROW_W-1:0];

  dbf_copy_reg #(
      .WIDTH (1),
      .COPIES(READ_GROUPS)
  ) u_rd_group_valid (
      .clk(clk),
      .rst(rst),
      .d  (rd_granted),
      .q  (rd_group_valid)
  );

  dbf_copy_reg #(
      .WIDTH (ROW_W),
      .COPIES(READ_GROUPS),
      .RESET (0)
  ) u_rd_group_row (
      .clk(clk),
      .rst(rst),
      .d  (rd_row_next),
      .q  (rd_group_row)
  );

  // every client's write fields are registered in every cycle, because the
  // grant that picks them is only known at the edge
  wire [      GROUPS*CLIENTS-1:0] wr_grant_1;
  wire [      GROUPS*CLIENTS-1:0] wr_valid_1;
  wire [      GROUPS*CLIENTS-1:0] wr_affine_1;
  wire [GROUPS*CLIENTS*ROW_W-1:0] wr_row_1;
  wire [       CLIENTS*LANES-1:0] wr_mask_1;
  wire [      CLIENTS*DATA_W-1:0] wr_data_1;

  dbf_copy_reg #(
      .WIDTH (CLIENTS),
      .COPIES(GROUPS)
  ) u_wr_grant (
      .clk(clk),
      .rst(rst),
      .d  (wr_grant),
      .q  (wr_grant_1)
  );

  dbf_copy_reg #(
      .WIDTH (CLIENTS),
      .COPIES(GROUPS)
  ) u_wr_valid (
      .clk(clk),
      .rst(rst),
      .d  (s_wr_req_valid),
      .q  (wr_valid_1)
  );

  dbf_copy_reg #(
      .WIDTH (CLIENTS),
      .COPIES(GROUPS),
      .RESET (0)
  ) u_wr_affine (
      .clk(clk),
      .rst(rst),
      .d  (wr_affine),
      .q  (wr_affine_1)
  );

  dbf_copy_reg #(
      .WIDTH (CLIENTS * ROW_W),
      .COPIES(GROUPS),
      .RESET (0)
  ) u_wr_row (
      .clk(clk),
      .rst(rst),
      .d  (s_wr_req_row),
      .q  (wr_row_1)
  );

  dbf_copy_reg #(
      .WIDTH (CLIENTS * LANES),
      .COPIES(1),
      .RESET (0)
  ) u_wr_mask (
      .clk(clk),
      .rst(rst),
      .d  (s_wr_req_mask),
      .q  (wr_mask_1)
  );

  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_wr_data
      dbf_copy_reg #(
          .WIDTH (DATA_W),
          .COPIES(1),
          .RESET (0)
      ) u_data (
          .clk(clk),
          .rst(rst),
          .d  (s_wr_req_data[c*DATA_W+:DATA_W]),
          .q  (wr_data_1[c*DATA_W+:DATA_W])
      );
    end
  endgenerate

  // map of every client ahead of the grant, the identity for a row write
  wire [CLIENTS*MAP_W-1:0] wr_client_map;

  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_wr_map
      wire [LOG_L-1:0] k = s_wr_req_k[c*LOG_L+:LOG_L] | K_ONE;
      wire [LOG_L-1:0] offset = s_wr_req_c[c*LOG_L+:LOG_L];

      assign wr_client_map[c*MAP_W+:MAP_W] = wr_affine[c] ? {k, offset} : {K_ONE, {LOG_L{1'b0}}};
    end
  endgenerate

  // write map of the granted affine write, or the identity
  reg     [MAP_W-1:0] wr_map;
  integer             map_client;

  always @(*) begin
    wr_map = {K_ONE, {LOG_L{1'b0}}};
    for (map_client = 0; map_client < CLIENTS; map_client = map_client + 1) begin
      wr_map = wr_map | ({MAP_W{wr_grant[map_client]}} & wr_client_map[map_client*MAP_W+:MAP_W]);
    end
  end

  // map copies, one per stage and group of 32 switches that the map sets
  wire [WR_LAST_STAGES*MAP_GROUPS*MAP_W-1:0] wr_map_1;

  dbf_copy_reg #(
      .WIDTH (MAP_W),
      .COPIES(WR_LAST_STAGES * MAP_GROUPS),
      .RESET (0)
  ) u_wr_map_1 (
      .clk(clk),
      .rst(rst),
      .d  (wr_map),
      .q  (wr_map_1)
  );

  // switch settings registered per pair a cycle ahead of their stages, those
  // of the first half picked from the settings of every client by the grant
  wire [WR_FIRST_STAGES*LANES/2-1:0] wr_high_swap;
  wire [ WR_LAST_STAGES*LANES/2-1:0] wr_low_swap;

  dbf_spm_switch_reg #(
      .MAP_GROUPS (MAP_GROUPS),
      .LANES      (LANES),
      .LOG_L      (LOG_L),
      .FIRST_STAGE(LOG_L - 1),
      .NUM_STAGES (WR_FIRST_STAGES),
      .ASCENDING  (0),
      .SOURCES    (CLIENTS)
  ) u_wr_high_swap (
      .clk (clk),
      .rst (rst),
      .map ({WR_FIRST_STAGES * MAP_GROUPS{wr_client_map}}),
      .pick(wr_grant),
      .swap(wr_high_swap)
  );

  dbf_spm_switch_reg #(
      .MAP_GROUPS (MAP_GROUPS),
      .LANES      (LANES),
      .LOG_L      (LOG_L),
      .FIRST_STAGE(WR_LAST_STAGES - 1),
      .NUM_STAGES (WR_LAST_STAGES),
      .ASCENDING  (0)
  ) u_wr_low_swap (
      .clk (clk),
      .rst (rst),
      .map (wr_map_1),
      .pick(1'b1),
      .swap(wr_low_swap)
  );

  // write pipeline: grant, merge and first network half, second half, bank write
  reg  [       LANES-1:0] wr_mask_2_reg;
  reg  [      DATA_W-1:0] wr_data_2_reg;
  reg  [ LANES*ROW_W-1:0] wr_row_2_reg;

  wire [LANE_W*LANES-1:0] wr_net_in;
  wire [LANE_W*LANES-1:0] wr_net_mid;
  wire [LANE_W*LANES-1:0] wr_net_low_in;
  wire [LANE_W*LANES-1:0] wr_net_out;
  wire [ LANES*ROW_W-1:0] wr_row;
  wire [       LANES-1:0] wr_mid_mask;
  wire [      DATA_W-1:0] wr_mid_data;
  wire [       LANES-1:0] wr_out_mask;
  wire [      DATA_W-1:0] wr_out_data;

  // lanes of the granted writes merged, each from its group copies
  generate
    for (b = 0; b < LANES; b = b + 1) begin : g_wr_lane
      localparam integer GROUP = b / GROUP_LANES;

      wire    [CLIENTS-1:0] grant = wr_grant_1[GROUP*CLIENTS+:CLIENTS];
      wire    [CLIENTS-1:0] valid = wr_valid_1[GROUP*CLIENTS+:CLIENTS];
      wire    [CLIENTS-1:0] affine = wr_affine_1[GROUP*CLIENTS+:CLIENTS];
      reg     [CLIENTS-1:0] banks;
      reg                   mask;
      reg     [ WORD_W-1:0] data;
      reg     [  ROW_W-1:0] row;
      integer               client;

      // an affine write takes every lane whatever its mask, because the mask
      // bit travels through the network with its word
      always @(*) begin
        mask = 1'b0;
        data = {WORD_W{1'b0}};
        row  = {ROW_W{1'b0}};
        for (client = 0; client < CLIENTS; client = client + 1) begin
          banks[client] = affine[client] || wr_mask_1[client*LANES+b];
          mask = mask || (grant[client] && wr_mask_1[client*LANES+b]);
          if (grant[client] && banks[client]) begin
            data = data | wr_data_1[client*DATA_W+b*WORD_W+:WORD_W];
            row  = row | wr_row_1[(GROUP*CLIENTS+client)*ROW_W+:ROW_W];
          end
        end
      end

      assign wr_claim_1[b] = |(grant & banks);
      assign wr_wanted_1[b] = |(valid & banks);
      assign wr_net_in[b*LANE_W+:LANE_W] = {mask, data};
      assign wr_row[b*ROW_W+:ROW_W] = row;
      assign wr_mid_mask[b] = wr_net_mid[b*LANE_W+WORD_W];
      assign wr_mid_data[b*WORD_W+:WORD_W] = wr_net_mid[b*LANE_W+:WORD_W];
      assign wr_net_low_in[b*LANE_W+:LANE_W] = {wr_mask_2_reg[b], wr_data_2_reg[b*WORD_W+:WORD_W]};
      assign wr_out_mask[b] = wr_net_out[b*LANE_W+WORD_W];
      assign wr_out_data[b*WORD_W+:WORD_W] = wr_net_out[b*LANE_W+:WORD_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      wr_mask_2_reg <= {LANES{1'b0}};
    end else begin
      wr_mask_2_reg <= wr_mid_mask;
    end
  end

  always @(posedge clk) begin
    wr_data_2_reg <= wr_mid_data;
    wr_row_2_reg  <= wr_row;
  end

  dbf_spm_butterfly #(
      .LANES      (LANES),
      .WIDTH      (LANE_W),
      .FIRST_STAGE(LOG_L - 1),
      .NUM_STAGES (WR_FIRST_STAGES),
      .ASCENDING  (0)
  ) u_wr_net_high (
      .swap    (wr_high_swap),
      .in_data (wr_net_in),
      .out_data(wr_net_mid)
  );

  dbf_spm_butterfly #(
      .LANES      (LANES),
      .WIDTH      (LANE_W),
      .FIRST_STAGE(WR_LAST_STAGES - 1),
      .NUM_STAGES (WR_LAST_STAGES),
      .ASCENDING  (0)
  ) u_wr_net_low (
      .swap    (wr_low_swap),
      .in_data (wr_net_low_in),
      .out_data(wr_net_out)
  );

  // banks, each registering the last stage of both pipelines per tile group
  wire [DATA_W-1:0] bank_data;
  reg  [DATA_W-1:0] bank_data_reg;

  generate
    for (b = 0; b < LANES; b = b + 1) begin : g_bank
      dbf_spm_bank #(
          .WIDTH(WORD_W),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .clk     (clk),
          .rst     (rst),
          .sleep   (bank_asleep[b]),
          .rd_valid(rd_group_valid[b/READ_GROUP_BANKS]),
          .rd_row  (rd_group_row[(b/READ_GROUP_BANKS)*ROW_W+:ROW_W]),
          .rd_data (bank_data[b*WORD_W+:WORD_W]),
          .wr_valid(wr_out_mask[b]),
          .wr_row  (wr_row_2_reg[b*ROW_W+:ROW_W]),
          .wr_data (wr_out_data[b*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // read map copies, one per stage and group of 32 switches, held between reads
  wire [RD_FIRST_STAGES*MAP_GROUPS*MAP_W-1:0] rd_map_3;
  wire [ RD_LAST_STAGES*MAP_GROUPS*MAP_W-1:0] rd_map_4;

  dbf_copy_reg #(
      .WIDTH (MAP_W),
      .COPIES(RD_FIRST_STAGES * MAP_GROUPS),
      .RESET (0)
  ) u_rd_map_3 (
      .clk(clk),
      .rst(rst),
      .d  ((|rd_client_2_reg) ? {rd_k_2_reg, rd_c_2_reg} : rd_map_3[MAP_W-1:0]),
      .q  (rd_map_3)
  );

  dbf_copy_reg #(
      .WIDTH (MAP_W),
      .COPIES(RD_LAST_STAGES * MAP_GROUPS),
      .RESET (0)
  ) u_rd_map_4 (
      .clk(clk),
      .rst(rst),
      .d  ((|rd_client_3_reg) ? rd_map_3[MAP_W-1:0] : rd_map_4[MAP_W-1:0]),
      .q  (rd_map_4)
  );

  // read switch settings, registered per pair a cycle ahead of their stages
  wire [RD_FIRST_STAGES*LANES/2-1:0] rd_low_swap;
  wire [ RD_LAST_STAGES*LANES/2-1:0] rd_high_swap;

  dbf_spm_switch_reg #(
      .MAP_GROUPS (MAP_GROUPS),
      .LANES      (LANES),
      .LOG_L      (LOG_L),
      .FIRST_STAGE(0),
      .NUM_STAGES (RD_FIRST_STAGES),
      .ASCENDING  (1)
  ) u_rd_low_swap (
      .clk (clk),
      .rst (rst),
      .map (rd_map_3),
      .pick(1'b1),
      .swap(rd_low_swap)
  );

  dbf_spm_switch_reg #(
      .MAP_GROUPS (MAP_GROUPS),
      .LANES      (LANES),
      .LOG_L      (LOG_L),
      .FIRST_STAGE(RD_FIRST_STAGES),
      .NUM_STAGES (RD_LAST_STAGES),
      .ASCENDING  (1)
  ) u_rd_high_swap (
      .clk (clk),
      .rst (rst),
      .map (rd_map_4),
      .pick(1'b1),
      .swap(rd_high_swap)
  );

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
      .WIDTH      (WORD_W),
      .FIRST_STAGE(0),
      .NUM_STAGES (RD_FIRST_STAGES),
      .ASCENDING  (1)
  ) u_rd_net_low (
      .swap    (rd_low_swap),
      .in_data (bank_data_reg),
      .out_data(rd_net_mid)
  );

  dbf_spm_butterfly #(
      .LANES      (LANES),
      .WIDTH      (WORD_W),
      .FIRST_STAGE(RD_FIRST_STAGES),
      .NUM_STAGES (RD_LAST_STAGES),
      .ASCENDING  (1)
  ) u_rd_net_high (
      .swap    (rd_high_swap),
      .in_data (rd_net_mid_reg),
      .out_data(rd_net_out)
  );

  // every client sees the same data bus
  assign m_rd_rsp_valid = rd_client_6_reg;
  assign m_rd_rsp_data  = {CLIENTS{rd_rsp_data_reg}};

endmodule
