`include "dbf_defs.vh"

module dbf_mem_slice #(
    parameter WIDTH = 32,
    parameter FLUSH_OUTPUT = 0
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             flush,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire             m_new
);

  reg              m_valid_reg;
  reg              m_valid_next;
  reg              skid_valid_reg;
  reg              skid_valid_next;
  reg              s_ready_reg;
  reg              m_new_reg;
  reg              m_new_next;
  reg  [WIDTH-1:0] m_data_reg;
  reg  [WIDTH-1:0] skid_data_reg;

  wire             push = s_valid && s_ready;
  wire             output_free = !m_valid_reg || m_ready;
  wire             load_output = !flush && output_free && (skid_valid_reg || push);
  wire             load_skid = push && !output_free;

  always @(*) begin
    m_valid_next = m_valid_reg;
    skid_valid_next = skid_valid_reg;
    m_new_next = 1'b0;
    if (flush) begin
      // an offered output stays until taken, so the far side sees no withdrawn valid
      skid_valid_next = 1'b0;
      if (FLUSH_OUTPUT != 0) begin
        m_valid_next = 1'b0;
      end else if (m_ready) begin
        m_valid_next = 1'b0;
      end
    end else begin
      if (output_free) begin
        m_valid_next = skid_valid_reg || push;
        m_new_next = skid_valid_reg || push;
        skid_valid_next = 1'b0;
      end
      if (load_skid) begin
        skid_valid_next = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      m_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      s_ready_reg <= 1'b0;
      m_new_reg <= 1'b0;
    end else begin
      m_valid_reg <= m_valid_next;
      skid_valid_reg <= skid_valid_next;
      s_ready_reg <= !skid_valid_next;
      m_new_reg <= m_new_next;
    end
  end

  always @(posedge clk) begin
    if (load_output) begin
      m_data_reg <= skid_valid_reg ? skid_data_reg : s_data;
    end
    if (load_skid) begin
      skid_data_reg <= s_data;
    end
  end

  assign s_ready = s_ready_reg && !flush;
  assign m_valid = m_valid_reg;
  assign m_data  = m_data_reg;
  assign m_new   = m_new_reg;

endmodule
