`include "dbf_defs.vh"

module dbf_mem_range #(
    parameter LANES  = `DBF_LANES_FULL,
    parameter STEP_W = 32
) (
    input  wire                   clk,
    input  wire                   s_two_d,
    input  wire                   s_mod,
    input  wire [`DBF_ADDR_W-1:0] s_addr,
    input  wire [`DBF_LOGN_W-1:0] s_logn,
    input  wire [           15:0] s_rows_less,
    input  wire [     STEP_W-1:0] s_aux,
    output wire [`DBF_ADDR_W-1:0] m_start,
    output wire [`DBF_ADDR_W-1:0] m_end
);

  localparam ADDR_W = `DBF_ADDR_W;
  localparam [47:0] ROW_BYTES = 4 * LANES;

  // stage 2: partial products of the 2-d span
  reg              r2_two_d_reg;
  reg [ADDR_W-1:0] r2_addr_reg;
  reg [      31:0] r2_low_product_reg;
  reg [      31:0] r2_high_product_reg;
  reg [      19:0] r2_bytes_reg;

  always @(posedge clk) begin
    r2_two_d_reg        <= s_two_d;
    r2_addr_reg         <= s_addr;
    r2_low_product_reg  <= s_rows_less * s_aux[15:0];
    r2_high_product_reg <= s_rows_less * s_aux[31:16];
    r2_bytes_reg        <= s_mod ? 20'd64 : (20'd4 << s_logn);
  end

  // stages 3 to 5: span, extent, end
  reg              r3_two_d_reg;
  reg [ADDR_W-1:0] r3_addr_reg;
  reg [      47:0] r3_span_reg;
  reg [      19:0] r3_bytes_reg;
  reg [ADDR_W-1:0] r4_addr_reg;
  reg [      63:0] r4_extent_reg;
  reg [ADDR_W-1:0] r5_addr_reg;
  reg [ADDR_W-1:0] r5_end_reg;

  always @(posedge clk) begin
    r3_two_d_reg  <= r2_two_d_reg;
    r3_addr_reg   <= r2_addr_reg;
    r3_span_reg   <= {16'd0, r2_low_product_reg} + {r2_high_product_reg, 16'd0};
    r3_bytes_reg  <= r2_bytes_reg;
    r4_addr_reg   <= r3_addr_reg;
    r4_extent_reg <= r3_two_d_reg ? {16'd0, r3_span_reg + ROW_BYTES} : {44'd0, r3_bytes_reg};
    r5_addr_reg   <= r4_addr_reg;
    r5_end_reg    <= r4_addr_reg + r4_extent_reg;
  end

  assign m_start = r5_addr_reg;
  assign m_end   = r5_end_reg;

endmodule
