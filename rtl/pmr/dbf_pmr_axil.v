`include "dbf_defs.vh"

module dbf_pmr_axil (
    input wire clk,
    input wire rst,

    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [`DBF_REG_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                2:0] s_axil_awprot,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    input  wire [               31:0] s_axil_wdata,
    input  wire [                3:0] s_axil_wstrb,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    output wire [                1:0] s_axil_bresp,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    input  wire [`DBF_REG_ADDR_W-1:0] s_axil_araddr,
    input  wire [                2:0] s_axil_arprot,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,
    output wire [               31:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,

    input wire hold_ring_writes,

    output wire                       reg_write,
    output wire [`DBF_REG_ADDR_W-1:0] reg_write_addr,
    output wire [               31:0] reg_write_data,
    output wire [                3:0] reg_write_strb,
    output wire [`DBF_REG_ADDR_W-1:0] reg_read_addr,
    input  wire [               31:0] reg_read_data
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam ADDR_W = `DBF_REG_ADDR_W;

  // ring blocks sit at 0x100 to 0x17f
  localparam [ADDR_W-1:0] RING_BLOCK_MASK = 12'hf80;
  localparam [ADDR_W-1:0] RING_OFFSET_MASK = 12'h01c;

  reg              aw_full_reg;
  reg [ADDR_W-1:0] aw_addr_reg;
  reg              w_full_reg;
  reg [      31:0] w_data_reg;
  reg [       3:0] w_strb_reg;
  reg              b_valid_reg;
  reg              ar_full_reg;
  reg [ADDR_W-1:0] ar_addr_reg;
  reg              r_valid_reg;
  reg [      31:0] r_data_reg;

  function held_offset;
    input [ADDR_W-1:0] addr;
    begin
      held_offset = ((addr & RING_BLOCK_MASK) == `DBF_R_RING_BASE)
          && (((addr & RING_OFFSET_MASK) == `DBF_RR_TAIL)
          || ((addr & RING_OFFSET_MASK) == `DBF_RR_RESUME));
    end
  endfunction

  // write channels
  wire aw_held = hold_ring_writes && held_offset(s_axil_awaddr);
  wire aw_ready = !rst && !aw_full_reg && !aw_held;
  wire w_ready = !rst && !w_full_reg;
  wire aw_take = s_axil_awvalid && aw_ready;
  wire w_take = s_axil_wvalid && w_ready;

  // a held write already past the address phase still waits here
  wire write_fire = aw_full_reg && w_full_reg && !b_valid_reg && !(hold_ring_writes && held_offset(
      aw_addr_reg
  ));

  always @(posedge clk) begin
    if (rst) begin
      aw_full_reg <= 1'b0;
      w_full_reg  <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full_reg <= 1'b1;
      end else if (write_fire) begin
        aw_full_reg <= 1'b0;
      end

      if (w_take) begin
        w_full_reg <= 1'b1;
      end else if (write_fire) begin
        w_full_reg <= 1'b0;
      end

      if (write_fire) begin
        b_valid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        b_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      aw_addr_reg <= s_axil_awaddr;
    end
    if (w_take) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // read channels
  wire ar_ready = !rst && !ar_full_reg && !r_valid_reg;
  wire ar_take = s_axil_arvalid && ar_ready;

  always @(posedge clk) begin
    if (rst) begin
      ar_full_reg <= 1'b0;
      r_valid_reg <= 1'b0;
    end else begin
      if (ar_take) begin
        ar_full_reg <= 1'b1;
      end else if (ar_full_reg) begin
        ar_full_reg <= 1'b0;
      end

      if (ar_full_reg) begin
        r_valid_reg <= 1'b1;
      end else if (s_axil_rready) begin
        r_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_take) begin
      ar_addr_reg <= s_axil_araddr;
    end
    if (ar_full_reg) begin
      r_data_reg <= reg_read_data;
    end
  end

  assign s_axil_awready = aw_ready;
  assign s_axil_wready = w_ready;
  assign s_axil_bvalid = b_valid_reg;
  assign s_axil_bresp = RESP_OKAY;
  assign s_axil_arready = ar_ready;
  assign s_axil_rvalid = r_valid_reg;
  assign s_axil_rdata = r_data_reg;
  assign s_axil_rresp = RESP_OKAY;

  assign reg_write = write_fire;
  assign reg_write_addr = aw_addr_reg;
  assign reg_write_data = w_data_reg;
  assign reg_write_strb = w_strb_reg;
  assign reg_read_addr = ar_addr_reg;

  // every register is open to every access type, so the protection bits are
  // not decoded
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_prot = ^{s_axil_awprot, s_axil_arprot};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
