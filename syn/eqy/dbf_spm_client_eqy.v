`include "dbf_defs.vh"

module dbf_spm_client_eqy #(
    parameter CLIENT = 0,
    parameter LANES = 4,
    parameter BANK_DEPTH = 4,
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

  // the unit's own read-request fields replace those of its client slot
  wire             unit_mode;
  wire [LOG_L-1:0] unit_k;
  wire [LOG_L-1:0] unit_c;

  dbf_spm_client_port #(
      .LOG_L(LOG_L)
  ) u_port (
      .m_rd_req_mode(unit_mode),
      .m_rd_req_k   (unit_k),
      .m_rd_req_c   (unit_c)
  );

  wire [      CLIENTS-1:0] rd_req_mode;
  wire [CLIENTS*LOG_L-1:0] rd_req_k;
  wire [CLIENTS*LOG_L-1:0] rd_req_c;

  genvar client;
  generate
    for (client = 0; client < CLIENTS; client = client + 1) begin : g_client
      if (client == CLIENT) begin : g_unit
        assign rd_req_mode[client] = unit_mode;
        assign rd_req_k[client*LOG_L+:LOG_L] = unit_k;
        assign rd_req_c[client*LOG_L+:LOG_L] = unit_c;
      end else begin : g_free
        assign rd_req_mode[client] = s_rd_req_mode[client];
        assign rd_req_k[client*LOG_L+:LOG_L] = s_rd_req_k[client*LOG_L+:LOG_L];
        assign rd_req_c[client*LOG_L+:LOG_L] = s_rd_req_c[client*LOG_L+:LOG_L];
      end
    end
  endgenerate

  dbf_spm #(
      .LANES     (LANES),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_spm (
      .clk           (clk),
      .rst           (rst),
      .sleep_enable  (sleep_enable),
      .s_rd_req_valid(s_rd_req_valid),
      .s_rd_req_ready(s_rd_req_ready),
      .s_rd_req_row  (s_rd_req_row),
      .s_rd_req_mode (rd_req_mode),
      .s_rd_req_k    (rd_req_k),
      .s_rd_req_c    (rd_req_c),
      .s_rd_req_boost(s_rd_req_boost),
      .m_rd_rsp_valid(m_rd_rsp_valid),
      .m_rd_rsp_data (m_rd_rsp_data),
      .s_wr_req_valid(s_wr_req_valid),
      .s_wr_req_ready(s_wr_req_ready),
      .s_wr_req_row  (s_wr_req_row),
      .s_wr_req_mode (s_wr_req_mode),
      .s_wr_req_k    (s_wr_req_k),
      .s_wr_req_c    (s_wr_req_c),
      .s_wr_req_mask (s_wr_req_mask),
      .s_wr_req_data (s_wr_req_data),
      .s_wake        (s_wake),
      .bank_asleep   (bank_asleep)
  );

endmodule
