`include "dbf_defs.vh"

module dbf_spm_sva #(
    parameter int LANES = 256,
    parameter int BANK_DEPTH = 32768,
    parameter int LOG_L = $clog2(LANES),
    parameter int ROW_W = $clog2(BANK_DEPTH),
    parameter int CLIENTS = `DBF_SPM_CLIENTS,
    parameter int DATA_W = `DBF_WORD_W * LANES,
    parameter int GROUPS = 1
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      sleep_enable,
    input logic [       CLIENTS-1:0] s_rd_req_valid,
    input logic [       CLIENTS-1:0] s_rd_req_ready,
    input logic [ CLIENTS*ROW_W-1:0] s_rd_req_row,
    input logic [       CLIENTS-1:0] s_rd_req_mode,
    input logic [ CLIENTS*LOG_L-1:0] s_rd_req_k,
    input logic [ CLIENTS*LOG_L-1:0] s_rd_req_c,
    input logic [       CLIENTS-1:0] s_rd_req_boost,
    input logic [       CLIENTS-1:0] m_rd_rsp_valid,
    input logic [       CLIENTS-1:0] s_wr_req_valid,
    input logic [       CLIENTS-1:0] s_wr_req_ready,
    input logic [ CLIENTS*ROW_W-1:0] s_wr_req_row,
    input logic [       CLIENTS-1:0] s_wr_req_mode,
    input logic [ CLIENTS*LOG_L-1:0] s_wr_req_k,
    input logic [ CLIENTS*LOG_L-1:0] s_wr_req_c,
    input logic [ CLIENTS*LANES-1:0] s_wr_req_mask,
    input logic [CLIENTS*DATA_W-1:0] s_wr_req_data,
    input logic [       CLIENTS-1:0] s_wake,
    input logic [         LANES-1:0] bank_asleep,
    input logic [         LANES-1:0] bank_ready,
    input logic [        GROUPS-1:0] rd_group_valid,
    input logic [  GROUPS*ROW_W-1:0] rd_group_row
);

  localparam int LATENCY = `DBF_SPM_RD_LATENCY;
  localparam int WAIT_BOUND = `DBF_SPM_AGE_LIMIT + CLIENTS + `DBF_WAKE_CYCLES;

  // banks each write claims
  logic [LANES-1:0] wr_banks[CLIENTS];
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      wr_banks[c] = s_wr_req_mode[c] ? '1 : s_wr_req_mask[c*LANES+:LANES];
    end
  end

  // grants
  assert property (@(posedge clk) (s_rd_req_ready & ~s_rd_req_valid) == '0)
  else $error("read grant without a request");
  assert property (@(posedge clk) (s_wr_req_ready & ~s_wr_req_valid) == '0)
  else $error("write grant without a request");
  assert property (@(posedge clk) $onehot0(s_rd_req_ready))
  else $error("two reads granted in one cycle");
  assert property (@(posedge clk) rst |-> s_rd_req_ready == '0 && s_wr_req_ready == '0)
  else $error("grant in reset");
  assert property (@(posedge clk) disable iff (rst) s_rd_req_ready != '0 |-> &bank_ready)
  else $error("read granted on a bank that is not awake");

  for (genvar i = 0; i < CLIENTS; i++) begin : g_client
    assert property (@(posedge clk) disable iff (rst)
        s_wr_req_ready[i] |-> (wr_banks[i] & ~bank_ready) == '0)
    else $error("write %0d granted on a bank that is not awake", i);

    for (genvar j = i + 1; j < CLIENTS; j++) begin : g_pair
      assert property (@(posedge clk) disable iff (rst)
          s_wr_req_ready[i] && s_wr_req_ready[j] |-> (wr_banks[i] & wr_banks[j]) == '0)
      else $error("writes %0d and %0d granted on one bank", i, j);
    end

    // fixed read latency
    assert property (@(posedge clk) disable iff (rst)
        s_rd_req_ready[i] |-> ##LATENCY m_rd_rsp_valid[i])
    else $error("read response of client %0d late or missing", i);
    assert property (@(posedge clk) disable iff (rst) m_rd_rsp_valid[i] |-> $past(
        s_rd_req_ready[i], LATENCY
    ))
    else $error("read response of client %0d without a grant", i);

    // client handshake rules
    assert property (@(posedge clk) disable iff (rst)
        s_rd_req_valid[i] && !s_rd_req_ready[i] |=> s_rd_req_valid[i] &&
        $stable(
        s_rd_req_row[i*ROW_W+:ROW_W]
    ) && $stable(
        s_rd_req_mode[i]
    ) && $stable(
        s_rd_req_k[i*LOG_L+:LOG_L]
    ) && $stable(
        s_rd_req_c[i*LOG_L+:LOG_L]
    ) && $stable(
        s_rd_req_boost[i]
    ))
    else $error("read request of client %0d dropped or changed before its grant", i);
    assert property (@(posedge clk) disable iff (rst)
        s_wr_req_valid[i] && !s_wr_req_ready[i] |=> s_wr_req_valid[i] &&
        $stable(
        s_wr_req_row[i*ROW_W+:ROW_W]
    ) && $stable(
        s_wr_req_mode[i]
    ) && $stable(
        s_wr_req_k[i*LOG_L+:LOG_L]
    ) && $stable(
        s_wr_req_c[i*LOG_L+:LOG_L]
    ) && $stable(
        s_wr_req_mask[i*LANES+:LANES]
    ) && $stable(
        s_wr_req_data[i*DATA_W+:DATA_W]
    ))
    else $error("write request of client %0d dropped or changed before its grant", i);
    assert property (@(posedge clk) disable iff (rst)
        s_rd_req_valid[i] && s_rd_req_mode[i] |-> s_rd_req_k[i*LOG_L])
    else $error("affine read of client %0d with even k", i);
    assert property (@(posedge clk) disable iff (rst)
        s_wr_req_valid[i] && s_wr_req_mode[i] |-> s_wr_req_k[i*LOG_L])
    else $error("affine write of client %0d with even k", i);
    assert property (@(posedge clk) disable iff (rst)
        s_rd_req_valid[i] && !s_rd_req_mode[i] |->
        s_rd_req_k[i*LOG_L+:LOG_L] == '0 && s_rd_req_c[i*LOG_L+:LOG_L] == '0)
    else $error("row read of client %0d with k or c set", i);
    assert property (@(posedge clk) disable iff (rst)
        s_wr_req_valid[i] && !s_wr_req_mode[i] |->
        s_wr_req_k[i*LOG_L+:LOG_L] == '0 && s_wr_req_c[i*LOG_L+:LOG_L] == '0)
    else $error("row write of client %0d with k or c set", i);

    // bounded wait
    int rd_wait;
    int wr_wait;
    always_ff @(posedge clk) begin
      if (rst || !s_rd_req_valid[i] || s_rd_req_ready[i]) rd_wait <= 0;
      else rd_wait <= rd_wait + 1;
      if (rst || !s_wr_req_valid[i] || s_wr_req_ready[i]) wr_wait <= 0;
      else wr_wait <= wr_wait + 1;
    end
    assert property (@(posedge clk) disable iff (rst) rd_wait <= WAIT_BOUND)
    else $error("read of client %0d waited past the age bound", i);
    assert property (@(posedge clk) disable iff (rst) wr_wait <= WAIT_BOUND)
    else $error("write of client %0d waited past the age bound", i);
  end

  // row and read valid copies, one per group of banks
  logic             rd_granted;
  logic [ROW_W-1:0] rd_granted_row;
  logic             rd_granted_line;
  logic [ROW_W-1:0] rd_row_line;
  logic             reset_line = 1'b1;

  always_comb begin
    rd_granted = s_rd_req_ready != '0;
    rd_granted_row = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (s_rd_req_ready[c]) rd_granted_row = s_rd_req_row[c*ROW_W+:ROW_W];
    end
  end

  always @(posedge clk) begin
    reset_line <= rst;
    rd_granted_line <= rd_granted;
    rd_row_line <= rd_granted_row;
  end

  assert property (@(posedge clk) disable iff (rst)
      !reset_line |-> rd_group_valid == {GROUPS{rd_granted_line}})
  else $error("group copy of the read valid differs from the grant");
  assert property (@(posedge clk) disable iff (rst)
      rd_granted_line |-> rd_group_row == {GROUPS{rd_row_line}})
  else $error("group copy of the read row differs from the granted row");

  // sleep
  assert property (@(posedge clk) disable iff (rst) !sleep_enable |=> bank_asleep == '0)
  else $error("bank asleep with sleep disabled");

  // banks claimed by grants in flight, up to the write three cycles on
  logic [LANES-1:0] claim_now;
  logic [LANES-1:0] claim_line[3];

  always_comb begin
    claim_now = (s_rd_req_ready != '0) ? '1 : '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (s_wr_req_ready[c]) claim_now |= wr_banks[c];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      claim_line <= '{default: '0};
    end else begin
      claim_line[0] <= claim_now;
      claim_line[1] <= claim_line[0];
      claim_line[2] <= claim_line[1];
    end
  end

  assert property (@(posedge clk) disable iff (rst)
      ((claim_line[0] | claim_line[1] | claim_line[2]) & bank_asleep) == '0)
  else $error("bank asleep with a granted access in flight");

  // grants against the sleep state itself, since bank_ready is a register of its own
  localparam int WAKE_LAST = `DBF_WAKE_CYCLES - 1;
  int awake_for[LANES];

  always_ff @(posedge clk) begin
    for (int b = 0; b < LANES; b++) begin
      if (rst) awake_for[b] <= WAKE_LAST;
      else if (bank_asleep[b]) awake_for[b] <= 0;
      else if (awake_for[b] < WAKE_LAST) awake_for[b] <= awake_for[b] + 1;
    end
  end

  for (genvar b = 0; b < LANES; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (rst)
        claim_now[b] |-> !bank_asleep[b] && awake_for[b] == WAKE_LAST)
    else $error("bank %0d granted while asleep or waking", b);
  end

  // cover points
  c_read_mode :
  cover property (@(posedge clk) disable iff (rst) (s_rd_req_ready & s_rd_req_mode) != '0);
  c_write_mode :
  cover property (@(posedge clk) disable iff (rst) (s_wr_req_ready & s_wr_req_mode) != '0);
  c_read_boost :
  cover property (@(posedge clk) disable iff (rst) (s_rd_req_ready & s_rd_req_boost) != '0);
  c_all_writes_granted :
  cover property (@(posedge clk) disable iff (rst) s_wr_req_ready == '1);
  c_read_meets_sleep :
  cover property (@(posedge clk) disable iff (rst) s_rd_req_valid != '0 && bank_asleep != '0);
  c_write_meets_sleep :
  cover property (@(posedge clk) disable iff (rst) s_wr_req_valid != '0 && bank_asleep != '0);
  c_wake_asleep :
  cover property (@(posedge clk) disable iff (rst) s_wake != '0 && bank_asleep != '0);

endmodule

bind dbf_spm dbf_spm_sva #(
    .LANES     (LANES),
    .BANK_DEPTH(BANK_DEPTH),
    .LOG_L     (LOG_L),
    .ROW_W     (ROW_W),
    .CLIENTS   (CLIENTS),
    .DATA_W    (DATA_W),
    .GROUPS    (READ_GROUPS)
) u_spm_sva (
    .clk           (clk),
    .rst           (rst),
    .sleep_enable  (sleep_enable),
    .s_rd_req_valid(s_rd_req_valid),
    .s_rd_req_ready(s_rd_req_ready),
    .s_rd_req_row  (s_rd_req_row),
    .s_rd_req_mode (s_rd_req_mode),
    .s_rd_req_k    (s_rd_req_k),
    .s_rd_req_c    (s_rd_req_c),
    .s_rd_req_boost(s_rd_req_boost),
    .m_rd_rsp_valid(m_rd_rsp_valid),
    .s_wr_req_valid(s_wr_req_valid),
    .s_wr_req_ready(s_wr_req_ready),
    .s_wr_req_row  (s_wr_req_row),
    .s_wr_req_mode (s_wr_req_mode),
    .s_wr_req_k    (s_wr_req_k),
    .s_wr_req_c    (s_wr_req_c),
    .s_wr_req_mask (s_wr_req_mask),
    .s_wr_req_data (s_wr_req_data),
    .s_wake        (s_wake),
    .bank_asleep   (bank_asleep),
    .bank_ready    (bank_ready),
    .rd_group_valid(rd_group_valid),
    .rd_group_row  (rd_group_row)
);

module dbf_spm_bank_sva #(
    parameter int ROW_W = 15,
    parameter int TILE_GROUPS = 8,
    parameter int ADDR_W = 12
) (
    input logic                          clk,
    input logic                          rst,
    input logic                          sleep,
    input logic                          rd_valid,
    input logic [             ROW_W-1:0] rd_row,
    input logic                          wr_valid,
    input logic [             ROW_W-1:0] wr_row,
    input logic [       TILE_GROUPS-1:0] rd_enable,
    input logic [       TILE_GROUPS-1:0] wr_enable,
    input logic [TILE_GROUPS*ADDR_W-1:0] rd_addr,
    input logic [TILE_GROUPS*ADDR_W-1:0] wr_addr,
    input logic [       TILE_GROUPS-1:0] tile_sleep,
    input logic [       TILE_GROUPS-1:0] forward_hit
);

  logic reset_line = 1'b1;
  always @(posedge clk) reset_line <= rst;

  // one tile group per port and cycle, picked by the row of the cycle before
  function automatic logic [TILE_GROUPS-1:0] decode(logic valid, logic [ROW_W-1:0] row);
    int group = int'(row) >> ADDR_W;
    decode = '0;
    if (valid) decode[group] = 1'b1;
  endfunction

  assert property (@(posedge clk) rst |-> rd_enable == '0 && wr_enable == '0)
  else $error("bank %m enabled in reset");
  assert property (@(posedge clk) disable iff (rst) !reset_line |-> rd_enable == decode(
      $past(rd_valid), $past(rd_row)
  ))
  else $error("bank %m read enable differs from the read valid and row of the cycle before");
  assert property (@(posedge clk) disable iff (rst) !reset_line |-> wr_enable == decode(
      $past(wr_valid), $past(wr_row)
  ))
  else $error("bank %m write enable differs from the write valid and row of the cycle before");

  for (genvar t = 0; t < TILE_GROUPS; t++) begin : g_tile
    assert property (@(posedge clk) disable iff (rst)
        rd_enable[t] |-> rd_addr[t*ADDR_W+:ADDR_W] == ADDR_W'($past(
        rd_row
    )))
    else $error("bank %m tile group %0d read address differs from the row", t);
    assert property (@(posedge clk) disable iff (rst)
        wr_enable[t] |-> wr_addr[t*ADDR_W+:ADDR_W] == ADDR_W'($past(
        wr_row
    )))
    else $error("bank %m tile group %0d write address differs from the row", t);
  end

  // the bank state and the late sleep pins both stay low around an access
  assert property (@(posedge clk) disable iff (rst)
      (rd_enable != '0 || wr_enable != '0) |-> !sleep && tile_sleep == '0)
  else $error("bank %m accessed in light sleep");

  c_forward_hit :
  cover property (@(posedge clk) disable iff (rst) forward_hit != '0);

endmodule

bind dbf_spm_bank dbf_spm_bank_sva #(
    .ROW_W      (ROW_W),
    .TILE_GROUPS(TILE_GROUPS),
    .ADDR_W     (ADDR_W)
) u_bank_sva (
    .clk        (clk),
    .rst        (rst),
    .sleep      (sleep),
    .rd_valid   (rd_valid),
    .rd_row     (rd_row),
    .wr_valid   (wr_valid),
    .wr_row     (wr_row),
    .rd_enable  (rd_enable),
    .wr_enable  (wr_enable),
    .rd_addr    (rd_addr),
    .wr_addr    (wr_addr),
    .tile_sleep (tile_sleep),
    .forward_hit(forward_hit)
);

module dbf_spm_wr_arb_sva #(
    parameter int CLIENTS   = 8,
    parameter int LANES     = 256,
    parameter int AGE_LIMIT = 64
) (
    input logic                     clk,
    input logic                     rst,
    input logic [      CLIENTS-1:0] req_valid,
    input logic [      CLIENTS-1:0] req_affine,
    input logic [CLIENTS*LANES-1:0] req_mask,
    input logic [        LANES-1:0] bank_ready,
    input logic [      CLIENTS-1:0] grant,
    input logic [      CLIENTS-1:0] aged
);

  // holds while AGE_LIMIT >= CLIENTS - 1, so that no client ages twice ahead of one waiter
  localparam int WAIT_BOUND = AGE_LIMIT + CLIENTS - 1;

  bit reset_seen = 1'b0;
  always_ff @(posedge clk) if (rst) reset_seen <= 1'b1;

  // banks each request claims
  logic [CLIENTS*LANES-1:0] req_banks;
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      req_banks[c*LANES+:LANES] = req_affine[c] ? '1 : req_mask[c*LANES+:LANES];
    end
  end

  assert property (@(posedge clk) rst |-> grant == '0)
  else $error("dbf_spm_wr_arb %m: grant in reset");

  for (genvar i = 0; i < CLIENTS; i++) begin : g_client
    wire [LANES-1:0] banks = req_banks[i*LANES+:LANES];
    wire eligible = req_valid[i] && (banks & ~bank_ready) == '0;

    // cycles waited, and cycles waited with every bank awake
    int wait_any;
    int wait_ready;
    always_ff @(posedge clk) begin
      if (rst || !req_valid[i] || grant[i]) wait_any <= 0;
      else if (wait_any < AGE_LIMIT) wait_any <= wait_any + 1;
      if (rst || !eligible || grant[i]) wait_ready <= 0;
      else wait_ready <= wait_ready + 1;
    end

    assert property (@(posedge clk) disable iff (rst) grant[i] |-> eligible)
    else $error("dbf_spm_wr_arb %m: client %0d granted without a request or on a sleeping bank", i);
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        aged[i] == (wait_any == AGE_LIMIT))
    else $error("dbf_spm_wr_arb %m: client %0d aged at the wrong time", i);
    assert property (@(posedge clk) disable iff (rst || !reset_seen) wait_ready <= WAIT_BOUND)
    else $error("dbf_spm_wr_arb %m: client %0d waited past %0d cycles", i, WAIT_BOUND);

    for (genvar j = i + 1; j < CLIENTS; j++) begin : g_pair
      assert property (@(posedge clk) disable iff (rst)
          grant[i] && grant[j] |-> (banks & req_banks[j*LANES+:LANES]) == '0)
      else $error("dbf_spm_wr_arb %m: clients %0d and %0d granted on one bank", i, j);
    end
  end

endmodule

module dbf_spm_rd_arb_sva #(
    parameter int CLIENTS   = 8,
    parameter int AGE_LIMIT = 64
) (
    input logic               clk,
    input logic               rst,
    input logic [CLIENTS-1:0] req_valid,
    input logic               banks_ready,
    input logic [CLIENTS-1:0] grant,
    input logic [CLIENTS-1:0] aged
);

  localparam int WAIT_BOUND = AGE_LIMIT + CLIENTS - 1;

  bit reset_seen = 1'b0;
  always_ff @(posedge clk) if (rst) reset_seen <= 1'b1;

  assert property (@(posedge clk) rst |-> grant == '0)
  else $error("dbf_spm_rd_arb %m: grant in reset");
  assert property (@(posedge clk) $onehot0(grant))
  else $error("dbf_spm_rd_arb %m: two reads granted");

  for (genvar i = 0; i < CLIENTS; i++) begin : g_client
    wire eligible = req_valid[i] && banks_ready;

    int  wait_any;
    int  wait_ready;
    always_ff @(posedge clk) begin
      if (rst || !req_valid[i] || grant[i]) wait_any <= 0;
      else if (wait_any < AGE_LIMIT) wait_any <= wait_any + 1;
      if (rst || !eligible || grant[i]) wait_ready <= 0;
      else wait_ready <= wait_ready + 1;
    end

    assert property (@(posedge clk) disable iff (rst) grant[i] |-> eligible)
    else $error("dbf_spm_rd_arb %m: client %0d granted without a request or with banks asleep", i);
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
        aged[i] == (wait_any == AGE_LIMIT))
    else $error("dbf_spm_rd_arb %m: client %0d aged at the wrong time", i);
    assert property (@(posedge clk) disable iff (rst || !reset_seen) wait_ready <= WAIT_BOUND)
    else $error("dbf_spm_rd_arb %m: client %0d waited past %0d cycles", i, WAIT_BOUND);
  end

endmodule

bind dbf_spm_wr_arb dbf_spm_wr_arb_sva #(
    .CLIENTS  (CLIENTS),
    .LANES    (LANES),
    .AGE_LIMIT(AGE_LIMIT)
) u_wr_arb_sva (
    .clk       (clk),
    .rst       (rst),
    .req_valid (req_valid),
    .req_affine(req_affine),
    .req_mask  (req_mask),
    .bank_ready(bank_ready),
    .grant     (grant),
    .aged      (aged)
);

bind dbf_spm_rd_arb dbf_spm_rd_arb_sva #(
    .CLIENTS  (CLIENTS),
    .AGE_LIMIT(AGE_LIMIT)
) u_rd_arb_sva (
    .clk        (clk),
    .rst        (rst),
    .req_valid  (req_valid),
    .banks_ready(banks_ready),
    .grant      (grant),
    .aged       (aged)
);
