module dbf_tcu_sva #(
    parameter int NUM_MODULI  = 64,
    parameter int NUM_LOOKUPS = 4
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     retained_rst,
    input logic                     s_mod_valid,
    input logic                     s_mod_ready,
    input logic                     m_mod_done,
    input logic                     m_ntt_mod_valid,
    input logic                     m_ntt_mod_ready,
    input logic [              5:0] m_ntt_mod_index,
    input logic [             31:0] m_ntt_mod_q,
    input logic [             31:0] m_ntt_mod_q_inv_neg,
    input logic [             31:0] m_ntt_mod_r2,
    input logic [             31:0] m_ntt_mod_root,
    input logic [             31:0] m_ntt_mod_root_inv,
    input logic [              4:0] m_ntt_mod_valuation,
    input logic [   NUM_MODULI-1:0] mod_loaded,
    input logic [6*NUM_LOOKUPS-1:0] lookup_index,
    input logic [  NUM_LOOKUPS-1:0] lookup_loaded
);

  // nothing is taken or offered in reset
  assert property (@(posedge clk) rst |-> !s_mod_ready);
  assert property (@(posedge clk) rst |=> !m_mod_done && !m_ntt_mod_valid);

  // one record at a time
  assert property (@(posedge clk) disable iff (rst) m_ntt_mod_valid |-> !s_mod_ready);
  assert property (@(posedge clk) disable iff (rst) m_mod_done |-> !m_ntt_mod_valid);

  // push handshake
  assert property (@(posedge clk) disable iff (rst)
      m_ntt_mod_valid && !m_ntt_mod_ready |=> m_ntt_mod_valid);
  assert property (@(posedge clk) disable iff (rst) m_ntt_mod_valid && !m_ntt_mod_ready |=> $stable(
      {
        m_ntt_mod_index,
        m_ntt_mod_q,
        m_ntt_mod_q_inv_neg,
        m_ntt_mod_r2,
        m_ntt_mod_root,
        m_ntt_mod_root_inv,
        m_ntt_mod_valuation
      }
  ));

  // a pushed entry is legal and its constants agree with q
  assert property (@(posedge clk) disable iff (rst)
      m_ntt_mod_valid |-> m_ntt_mod_q[0] && m_ntt_mod_q > 32'h0001_0000
      && m_ntt_mod_q < 32'h8000_0000);
  assert property (@(posedge clk) disable iff (rst)
      m_ntt_mod_valid |-> m_ntt_mod_root < m_ntt_mod_q && m_ntt_mod_root_inv < m_ntt_mod_q);
  assert property (@(posedge clk) disable iff (rst)
      m_ntt_mod_valid |-> 32'(m_ntt_mod_q * m_ntt_mod_q_inv_neg) == 32'hffff_ffff);
  assert property (@(posedge clk) disable iff (rst) m_ntt_mod_valid |-> m_ntt_mod_r2 < m_ntt_mod_q);
  assert property (@(posedge clk) disable iff (rst)
      m_ntt_mod_valid |-> ((m_ntt_mod_q - 32'd1) >> m_ntt_mod_valuation) % 2 == 1
      && ((m_ntt_mod_q - 32'd1) & ((32'd1 << m_ntt_mod_valuation) - 32'd1)) == 32'd0);

  // loaded flags only rise with a completed load and fall only in retained reset
  assert property (@(posedge clk) disable iff (retained_rst) (mod_loaded & ~$past(
      mod_loaded
  )) != '0 |-> m_mod_done);
  assert property (@(posedge clk) disable iff (retained_rst) !$past(
      retained_rst
  ) |-> (~mod_loaded & $past(
      mod_loaded
  )) == '0);

  // a lookup reports the flag of the cycle it was presented in
  logic [NUM_LOOKUPS-1:0] flags;

  always_comb begin
    for (int p = 0; p < NUM_LOOKUPS; p++) begin
      flags[p] = (int'(lookup_index[p*6+:6]) < NUM_MODULI) && mod_loaded[lookup_index[p*6+:6]];
    end
  end

  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> lookup_loaded == $past(flags));

endmodule

bind dbf_tcu dbf_tcu_sva #(
    .NUM_MODULI (NUM_MODULI),
    .NUM_LOOKUPS(NUM_LOOKUPS)
) u_tcu_sva (
    .clk                (clk),
    .rst                (rst),
    .retained_rst       (retained_rst),
    .s_mod_valid        (s_mod_valid),
    .s_mod_ready        (s_mod_ready),
    .m_mod_done         (m_mod_done),
    .m_ntt_mod_valid    (m_ntt_mod_valid),
    .m_ntt_mod_ready    (m_ntt_mod_ready),
    .m_ntt_mod_index    (m_ntt_mod_index),
    .m_ntt_mod_q        (m_ntt_mod_q),
    .m_ntt_mod_q_inv_neg(m_ntt_mod_q_inv_neg),
    .m_ntt_mod_r2       (m_ntt_mod_r2),
    .m_ntt_mod_root     (m_ntt_mod_root),
    .m_ntt_mod_root_inv (m_ntt_mod_root_inv),
    .m_ntt_mod_valuation(m_ntt_mod_valuation),
    .mod_loaded         (mod_loaded),
    .lookup_index       (lookup_index),
    .lookup_loaded      (lookup_loaded)
);
