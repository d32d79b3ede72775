`include "dbf_defs.vh"

module dbf_pmr #(
    parameter LANES = `DBF_LANES_FULL,
    parameter BANK_DEPTH = `DBF_BANK_DEPTH_FULL,
    parameter NUM_MODULI = `DBF_NUM_MODULI_FULL,
    parameter WINDOW_DEPTH = `DBF_WINDOW_DEPTH_FULL,
    parameter [`DBF_NUM_UNITS-1:0] UNITS_PRESENT = {`DBF_NUM_UNITS{1'b1}}
) (
    input wire                     clk,
    input wire                     rst,
    input wire [`DBF_XCH_ID_W-1:0] cluster_id,

    // register port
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

    // interrupt, quiescence and power switch
    output wire irq,
    input  wire qreqn,
    output wire qacceptn,
    output wire qdeny,
    output wire qactive,
    output wire pwr_iso_req,
    output wire pwr_ret_req,
    output wire pwr_down_req,
    input  wire pwr_down_ack,

    // command processor configuration
    output wire                                        cfg_fetch_enable,
    output wire [      `DBF_NUM_RINGS*`DBF_ADDR_W-1:0] cfg_ring_base,
    output wire [                `DBF_NUM_RINGS*5-1:0] cfg_ring_size,
    output wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] cfg_ring_tail,
    output wire [                  `DBF_NUM_RINGS-1:0] cfg_ring_enable,
    output wire [                  `DBF_NUM_RINGS-1:0] cfg_ring_size_write,
    output wire [                  `DBF_NUM_RINGS-1:0] ring_resume_valid,
    output wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] ring_resume_index,
    output wire [                     `DBF_ADDR_W-1:0] cfg_cpl_base,
    output wire [                                 4:0] cfg_cpl_size,
    output wire [               `DBF_RING_INDEX_W-1:0] cfg_cpl_head,
    output wire                                        cfg_cpl_size_write,
    output wire [                                31:0] cfg_xch_timeout,

    // command processor status
    input wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] ring_head,
    input wire [                  `DBF_NUM_RINGS-1:0] ring_halted,
    input wire [    `DBF_NUM_RINGS*`DBF_STATUS_W-1:0] ring_fail_status,
    input wire [`DBF_NUM_RINGS*`DBF_RING_INDEX_W-1:0] ring_fail_index,
    input wire [                  `DBF_NUM_RINGS-1:0] ring_in_window,
    input wire [               `DBF_RING_INDEX_W-1:0] cpl_tail,
    input wire                                        evt_cpl_written,
    input wire                                        evt_ring_halt,
    input wire                                        evt_cpl_error,
    input wire [                                 1:0] evt_cpl_error_resp,
    input wire [                     `DBF_ADDR_W-1:0] evt_cpl_error_addr,
    input wire                                        cp_idle,
    input wire [                                 6:0] window_count,

    // clock gates
    input  wire [`DBF_NUM_UNITS-1:0] unit_lookahead,
    input  wire [`DBF_NUM_UNITS-1:0] unit_busy,
    output wire [`DBF_NUM_UNITS-1:0] unit_clock_ready,
    output wire [`DBF_NUM_UNITS-1:0] unit_clock_enable,
    output wire                      cluster_clock_enable,
    output wire                      sleep_enable,

    // compute domain
    output wire       compute_hold_next,
    output wire       retained_hold_next,
    input  wire       compute_rst,
    input  wire [1:0] shim_clear,
    input  wire [1:0] axi_idle,
    input  wire       xch_pending
);

  localparam RINGS = `DBF_NUM_RINGS;
  localparam INDEX_W = `DBF_RING_INDEX_W;
  localparam ADDR_W = `DBF_REG_ADDR_W;
  localparam SIZE_W = 5;

  // ring bases keep address bits 63:9, of which 31:9 sit in RING_BASE_LO
  localparam RING_ALIGN = 9;
  localparam BASE_W = `DBF_ADDR_W - RING_ALIGN;
  localparam BASE_LO_W = 32 - RING_ALIGN;

  // build constants for CONFIG
  localparam LOG_L = $clog2(LANES);
  localparam LOG_N_MAX = 2 * LOG_L;
  localparam LOG_D = $clog2(BANK_DEPTH);
  localparam [3:0] CONFIG_LOG_L = LOG_L[3:0];
  localparam [4:0] CONFIG_LOG_N_MAX = LOG_N_MAX[4:0];
  localparam [6:0] CONFIG_WINDOW = WINDOW_DEPTH[6:0];
  localparam [7:0] CONFIG_MODULI = NUM_MODULI[7:0];
  localparam [4:0] CONFIG_LOG_D = LOG_D[4:0];
  localparam [31:0] CONFIG_VALUE = {
    3'd0, CONFIG_LOG_D, CONFIG_MODULI, CONFIG_WINDOW, CONFIG_LOG_N_MAX, CONFIG_LOG_L
  };

  // register fields
  localparam CTRL_FETCH_ENABLE = 0;
  localparam CTRL_SOFT_RESET = 1;
  localparam CTRL_SLEEP_ENABLE = 2;
  localparam CTRL_GATE_ENABLE = 3;
  localparam [SIZE_W-1:0] SIZE_MIN = 5'd4;
  localparam [SIZE_W-1:0] SIZE_MAX = 5'd16;
  localparam [31:0] Q_TIMEOUT_RESET = 32'h00010000;
  localparam [31:0] XCH_TIMEOUT_RESET = 32'h00100000;
  localparam [ADDR_W-1:0] RING_BLOCK_MASK = 12'hf80;
  localparam [ADDR_W-1:0] RING_OFFSET_MASK = 12'h01c;
  localparam [ADDR_W-1:0] WORD_MASK = 12'hffc;

  // register interface
  wire                     reg_write;
  wire [       ADDR_W-1:0] reg_write_addr;
  wire [             31:0] reg_write_data;
  wire [              3:0] reg_write_strb;
  wire [       ADDR_W-1:0] reg_read_addr;
  reg  [             31:0] reg_read_data;

  // power and reset control
  wire                     soft_reset_start;
  wire                     soft_reset_busy;
  wire                     compute_reset_status;
  wire                     compute_running;
  wire                     quiesced;
  wire [              2:0] pm_state;

  // interrupt block
  wire [              2:0] irq_status;
  wire                     err_valid;
  wire [              1:0] err_resp;
  wire [  `DBF_ADDR_W-1:0] err_addr;

  // registers
  reg                      fetch_enable_reg;
  reg                      sleep_enable_reg;
  reg                      gate_enable_reg;
  reg  [              2:0] irq_enable_reg;
  reg  [              7:0] coalesce_count_reg;
  reg  [             15:0] coalesce_time_reg;
  reg  [             63:6] cpl_base_reg;
  reg  [       SIZE_W-1:0] cpl_size_reg;
  reg  [      INDEX_W-1:0] cpl_head_reg;
  reg                      cpl_size_held_reg;
  reg                      q_enable_reg;
  reg  [             31:0] q_timeout_reg;
  reg  [             31:0] xch_timeout_reg;
  reg  [ RINGS*BASE_W-1:0] ring_base_reg;
  reg  [ RINGS*SIZE_W-1:0] ring_size_reg;
  reg  [RINGS*INDEX_W-1:0] ring_tail_reg;
  reg  [        RINGS-1:0] ring_enable_reg;
  reg  [        RINGS-1:0] ring_size_held_reg;
  reg  [        RINGS-1:0] resume_pending_reg;
  reg  [RINGS*INDEX_W-1:0] resume_index_reg;
  reg                      qactive_reg;

  dbf_pmr_axil u_axil (
      .clk             (clk),
      .rst             (rst),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .hold_ring_writes(compute_reset_status),
      .reg_write       (reg_write),
      .reg_write_addr  (reg_write_addr),
      .reg_write_data  (reg_write_data),
      .reg_write_strb  (reg_write_strb),
      .reg_read_addr   (reg_read_addr),
      .reg_read_data   (reg_read_data)
  );

  // write decode
  wire [ADDR_W-1:0] write_word = reg_write_addr & WORD_MASK;
  wire [ADDR_W-1:0] write_ring_offset = reg_write_addr & RING_OFFSET_MASK;
  wire write_ring_block = (reg_write_addr & RING_BLOCK_MASK) == `DBF_R_RING_BASE;
  wire [1:0] write_ring = reg_write_addr[6:5];
  wire [31:0] byte_mask = {
    {8{reg_write_strb[3]}}, {8{reg_write_strb[2]}}, {8{reg_write_strb[1]}}, {8{reg_write_strb[0]}}
  };
  wire [2:0] write_clear = reg_write_data[2:0] & byte_mask[2:0];
  wire config_writable = !fetch_enable_reg && cp_idle;

  wire write_ctrl = reg_write && (write_word == `DBF_R_CTRL);
  wire write_irq_status = reg_write && (write_word == `DBF_R_IRQ_STATUS);
  wire write_err_status = reg_write && (write_word == `DBF_R_ERR_STATUS);
  wire write_cpl_size = reg_write && (write_word == `DBF_R_CPL_SIZE) && config_writable
      && reg_write_strb[0];

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  function [SIZE_W-1:0] clamp_size;
    input [SIZE_W-1:0] value;
    begin
      if (value < SIZE_MIN) begin
        clamp_size = SIZE_MIN;
      end else if (value > SIZE_MAX) begin
        clamp_size = SIZE_MAX;
      end else begin
        clamp_size = value;
      end
    end
  endfunction

  // merged write values
  wire [7:0] coalesce_count_merged = (coalesce_count_reg & ~byte_mask[7:0])
      | (reg_write_data[7:0] & byte_mask[7:0]);
  wire [15:0] coalesce_time_merged = (coalesce_time_reg & ~byte_mask[31:16])
      | (reg_write_data[31:16] & byte_mask[31:16]);
  wire [31:6] cpl_base_lo_merged = (cpl_base_reg[31:6] & ~byte_mask[31:6])
      | (reg_write_data[31:6] & byte_mask[31:6]);
  wire [31:0] cpl_base_hi_merged = merge(cpl_base_reg[63:32], reg_write_data, byte_mask);
  wire [31:0] q_timeout_merged = merge(q_timeout_reg, reg_write_data, byte_mask);
  wire [31:0] xch_timeout_merged = merge(xch_timeout_reg, reg_write_data, byte_mask);
  wire [2:0] irq_enable_merged = (irq_enable_reg & ~byte_mask[2:0])
      | (reg_write_data[2:0] & byte_mask[2:0]);
  wire [INDEX_W-1:0] cpl_head_merged = (cpl_head_reg & ~byte_mask[INDEX_W-1:0])
      | (reg_write_data[INDEX_W-1:0] & byte_mask[INDEX_W-1:0]);

  // the addressed ring
  wire [31:9] ring_base_lo_merged = (ring_base_reg[write_ring*BASE_W+:BASE_LO_W] & ~byte_mask[31:9])
      | (reg_write_data[31:9] & byte_mask[31:9]);
  wire [31:0] ring_base_hi_merged = merge(
      ring_base_reg[write_ring*BASE_W+BASE_LO_W+:32], reg_write_data, byte_mask
  );
  wire [INDEX_W-1:0] ring_tail_merged = (ring_tail_reg[write_ring*INDEX_W+:INDEX_W]
      & ~byte_mask[INDEX_W-1:0]) | (reg_write_data[INDEX_W-1:0] & byte_mask[INDEX_W-1:0]);
  wire [INDEX_W-1:0] resume_merged = (resume_index_reg[write_ring*INDEX_W+:INDEX_W]
      & ~byte_mask[INDEX_W-1:0]) | (reg_write_data[INDEX_W-1:0] & byte_mask[INDEX_W-1:0]);

  // global registers
  always @(posedge clk) begin
    if (rst) begin
      fetch_enable_reg   <= 1'b0;
      sleep_enable_reg   <= 1'b1;
      gate_enable_reg    <= 1'b1;
      irq_enable_reg     <= 3'd0;
      coalesce_count_reg <= 8'd0;
      coalesce_time_reg  <= 16'd0;
      cpl_base_reg       <= 58'd0;
      cpl_size_reg       <= SIZE_MIN;
      cpl_head_reg       <= {INDEX_W{1'b0}};
      cpl_size_held_reg  <= 1'b0;
      q_enable_reg       <= 1'b0;
      q_timeout_reg      <= Q_TIMEOUT_RESET;
      xch_timeout_reg    <= XCH_TIMEOUT_RESET;
    end else begin
      if (write_cpl_size) begin
        cpl_size_held_reg <= 1'b1;
      end else if (compute_running) begin
        cpl_size_held_reg <= 1'b0;
      end

      if (reg_write) begin
        case (write_word)
          `DBF_R_CTRL: begin
            if (reg_write_strb[0]) begin
              fetch_enable_reg <= reg_write_data[CTRL_FETCH_ENABLE];
              sleep_enable_reg <= reg_write_data[CTRL_SLEEP_ENABLE];
              gate_enable_reg  <= reg_write_data[CTRL_GATE_ENABLE];
            end
          end
          `DBF_R_IRQ_ENABLE: begin
            irq_enable_reg <= irq_enable_merged;
          end
          `DBF_R_IRQ_COALESCE: begin
            coalesce_count_reg <= coalesce_count_merged;
            coalesce_time_reg  <= coalesce_time_merged;
          end
          `DBF_R_CPL_BASE_LO: begin
            if (config_writable) begin
              cpl_base_reg[31:6] <= cpl_base_lo_merged[31:6];
            end
          end
          `DBF_R_CPL_BASE_HI: begin
            if (config_writable) begin
              cpl_base_reg[63:32] <= cpl_base_hi_merged;
            end
          end
          `DBF_R_CPL_SIZE: begin
            if (write_cpl_size) begin
              cpl_size_reg <= clamp_size(reg_write_data[SIZE_W-1:0]);
            end
          end
          `DBF_R_CPL_HEAD: begin
            cpl_head_reg <= cpl_head_merged;
          end
          `DBF_R_PM_CTRL: begin
            if (reg_write_strb[0]) begin
              q_enable_reg <= reg_write_data[0];
            end
          end
          `DBF_R_Q_TIMEOUT: begin
            q_timeout_reg <= q_timeout_merged;
          end
          `DBF_R_XCH_TIMEOUT: begin
            xch_timeout_reg <= xch_timeout_merged;
          end
          default: begin
          end
        endcase
      end

      // a size write clears the head, and a soft reset clears it as well
      if (write_cpl_size || soft_reset_start) begin
        cpl_head_reg <= {INDEX_W{1'b0}};
      end
    end
  end

  // ring registers
  integer r;

  always @(posedge clk) begin
    if (rst) begin
      ring_base_reg      <= {RINGS * BASE_W{1'b0}};
      ring_size_reg      <= {RINGS{SIZE_MIN}};
      ring_tail_reg      <= {RINGS * INDEX_W{1'b0}};
      ring_enable_reg    <= {RINGS{1'b0}};
      ring_size_held_reg <= {RINGS{1'b0}};
      resume_pending_reg <= {RINGS{1'b0}};
      resume_index_reg   <= {RINGS * INDEX_W{1'b0}};
    end else begin
      if (compute_running) begin
        ring_size_held_reg <= {RINGS{1'b0}};
        resume_pending_reg <= {RINGS{1'b0}};
      end

      for (r = 0; r < RINGS; r = r + 1) begin
        if (reg_write && write_ring_block && write_ring == r[1:0]) begin
          case (write_ring_offset)
            `DBF_RR_BASE_LO: begin
              if (config_writable) begin
                ring_base_reg[r*BASE_W+:BASE_LO_W] <= ring_base_lo_merged[31:9];
              end
            end
            `DBF_RR_BASE_HI: begin
              if (config_writable) begin
                ring_base_reg[r*BASE_W+BASE_LO_W+:32] <= ring_base_hi_merged;
              end
            end
            `DBF_RR_SIZE: begin
              if (config_writable && reg_write_strb[0]) begin
                ring_size_reg[r*SIZE_W+:SIZE_W] <= clamp_size(reg_write_data[SIZE_W-1:0]);
                ring_tail_reg[r*INDEX_W+:INDEX_W] <= {INDEX_W{1'b0}};
                ring_size_held_reg[r] <= 1'b1;
              end
            end
            `DBF_RR_TAIL: begin
              ring_tail_reg[r*INDEX_W+:INDEX_W] <= ring_tail_merged;
            end
            `DBF_RR_CTRL: begin
              if (reg_write_strb[0]) begin
                ring_enable_reg[r] <= reg_write_data[0];
              end
            end
            `DBF_RR_RESUME: begin
              if (reg_write_strb[1:0] != 2'b00) begin
                resume_index_reg[r*INDEX_W+:INDEX_W] <= resume_merged;
                resume_pending_reg[r] <= 1'b1;
              end
            end
            default: begin
            end
          endcase
        end
      end

      if (soft_reset_start) begin
        ring_tail_reg      <= {RINGS * INDEX_W{1'b0}};
        ring_enable_reg    <= {RINGS{1'b0}};
        resume_pending_reg <= {RINGS{1'b0}};
      end
    end
  end

  // A size write that waits for the compute domain has already cleared the
  // positions it names, as far as the host and qactive can see.
  reg [RINGS*INDEX_W-1:0] ring_head_view;
  wire [INDEX_W-1:0] cpl_tail_view = cpl_size_held_reg ? {INDEX_W{1'b0}} : cpl_tail;
  integer v;

  always @* begin
    for (v = 0; v < RINGS; v = v + 1) begin
      ring_head_view[v*INDEX_W+:INDEX_W] = ring_size_held_reg[v] ? {INDEX_W{1'b0}}
          : ring_head[v*INDEX_W+:INDEX_W];
    end
  end

  // read decode
  wire [ADDR_W-1:0] read_word = reg_read_addr & WORD_MASK;
  wire [ADDR_W-1:0] read_ring_offset = reg_read_addr & RING_OFFSET_MASK;
  wire read_ring_block = (reg_read_addr & RING_BLOCK_MASK) == `DBF_R_RING_BASE;
  wire [1:0] read_ring = reg_read_addr[6:5];

  reg [31:0] global_read;
  reg [31:0] ring_read;

  always @* begin
    case (read_word)
      `DBF_R_ID: global_read = `DBF_ID_VALUE;
      `DBF_R_CONFIG: global_read = CONFIG_VALUE;
      `DBF_R_CLUSTER: global_read = {30'd0, cluster_id};
      `DBF_R_CTRL: begin
        global_read = 32'd0;
        global_read[CTRL_FETCH_ENABLE] = fetch_enable_reg;
        global_read[CTRL_SOFT_RESET] = soft_reset_busy;
        global_read[CTRL_SLEEP_ENABLE] = sleep_enable_reg;
        global_read[CTRL_GATE_ENABLE] = gate_enable_reg;
      end
      `DBF_R_STATUS: begin
        global_read = {17'd0, window_count, 5'd0, quiesced, compute_reset_status, cp_idle};
      end
      `DBF_R_IRQ_STATUS: global_read = {29'd0, irq_status};
      `DBF_R_IRQ_ENABLE: global_read = {29'd0, irq_enable_reg};
      `DBF_R_IRQ_COALESCE: global_read = {coalesce_time_reg, 8'd0, coalesce_count_reg};
      `DBF_R_CPL_BASE_LO: global_read = {cpl_base_reg[31:6], 6'd0};
      `DBF_R_CPL_BASE_HI: global_read = cpl_base_reg[63:32];
      `DBF_R_CPL_SIZE: global_read = {27'd0, cpl_size_reg};
      `DBF_R_CPL_HEAD: global_read = {16'd0, cpl_head_reg};
      `DBF_R_CPL_TAIL: global_read = {16'd0, cpl_tail_view};
      `DBF_R_ERR_STATUS: global_read = {29'd0, err_resp, err_valid};
      `DBF_R_ERR_ADDR_LO: global_read = err_addr[31:0];
      `DBF_R_ERR_ADDR_HI: global_read = err_addr[63:32];
      `DBF_R_PM_CTRL: global_read = {31'd0, q_enable_reg};
      `DBF_R_PM_STATUS: global_read = {29'd0, pm_state};
      `DBF_R_Q_TIMEOUT: global_read = q_timeout_reg;
      `DBF_R_XCH_TIMEOUT: global_read = xch_timeout_reg;
      `DBF_R_UNIT_ENABLED: global_read = {{(32 - `DBF_NUM_UNITS) {1'b0}}, UNITS_PRESENT};
      default: global_read = 32'd0;
    endcase
  end

  always @* begin
    case (read_ring_offset)
      `DBF_RR_BASE_LO: ring_read = {ring_base_reg[read_ring*BASE_W+:BASE_LO_W], {RING_ALIGN{1'b0}}};
      `DBF_RR_BASE_HI: ring_read = ring_base_reg[read_ring*BASE_W+BASE_LO_W+:32];
      `DBF_RR_SIZE: ring_read = {27'd0, ring_size_reg[read_ring*SIZE_W+:SIZE_W]};
      `DBF_RR_HEAD: ring_read = {16'd0, ring_head_view[read_ring*INDEX_W+:INDEX_W]};
      `DBF_RR_TAIL: ring_read = {16'd0, ring_tail_reg[read_ring*INDEX_W+:INDEX_W]};
      `DBF_RR_CTRL: ring_read = {31'd0, ring_enable_reg[read_ring]};
      `DBF_RR_STATUS: begin
        ring_read = {
          ring_fail_index[read_ring*INDEX_W+:INDEX_W],
          ring_fail_status[read_ring*`DBF_STATUS_W+:`DBF_STATUS_W],
          7'd0,
          ring_halted[read_ring]
        };
      end
      default: ring_read = 32'd0;
    endcase
  end

  always @* begin
    if (read_ring_block) begin
      reg_read_data = ring_read;
    end else begin
      reg_read_data = global_read;
    end
  end

  // power, reset and interrupt
  dbf_pmr_power u_power (
      .clk                 (clk),
      .rst                 (rst),
      .soft_reset_request  (write_ctrl && reg_write_strb[0] && reg_write_data[CTRL_SOFT_RESET]),
      .fetch_enable        (fetch_enable_reg),
      .q_enable            (q_enable_reg),
      .q_timeout           (q_timeout_reg),
      .cp_idle             (cp_idle),
      .axi_idle            (axi_idle),
      .shim_clear          (shim_clear),
      .qreqn               (qreqn),
      .qacceptn            (qacceptn),
      .qdeny               (qdeny),
      .pwr_iso_req         (pwr_iso_req),
      .pwr_ret_req         (pwr_ret_req),
      .pwr_down_req        (pwr_down_req),
      .pwr_down_ack        (pwr_down_ack),
      .compute_hold_next   (compute_hold_next),
      .retained_hold_next  (retained_hold_next),
      .cluster_clock_enable(cluster_clock_enable),
      .cfg_fetch_enable    (cfg_fetch_enable),
      .soft_reset_start    (soft_reset_start),
      .soft_reset_busy     (soft_reset_busy),
      .compute_reset_status(compute_reset_status),
      .compute_running     (compute_running),
      .quiesced            (quiesced),
      .pm_state            (pm_state)
  );

  dbf_pmr_irq u_irq (
      .clk               (clk),
      .rst               (rst),
      .evt_cpl_written   (evt_cpl_written),
      .evt_ring_halt     (evt_ring_halt),
      .evt_cpl_error     (evt_cpl_error),
      .evt_cpl_error_resp(evt_cpl_error_resp),
      .evt_cpl_error_addr(evt_cpl_error_addr),
      .coalesce_count    (coalesce_count_reg),
      .coalesce_time     (coalesce_time_reg),
      .irq_enable        (irq_enable_reg),
      .irq_clear         (write_irq_status ? write_clear : 3'd0),
      .err_clear         (write_err_status && write_clear[0]),
      .irq_status        (irq_status),
      .err_valid         (err_valid),
      .err_resp          (err_resp),
      .err_addr          (err_addr),
      .irq               (irq)
  );

  dbf_pmr_gate #(
      .UNITS_PRESENT(UNITS_PRESENT)
  ) u_gate (
      .clk              (clk),
      .rst              (rst),
      .gate_enable      (gate_enable_reg),
      .force_open       (compute_rst),
      .unit_lookahead   (unit_lookahead),
      .unit_busy        (unit_busy),
      .unit_clock_enable(unit_clock_enable),
      .unit_clock_ready (unit_clock_ready)
  );

  // activity for the power controller
  integer h;

  reg ring_pending;

  always @* begin
    ring_pending = 1'b0;
    for (h = 0; h < RINGS; h = h + 1) begin
      if (ring_head_view[h*INDEX_W+:INDEX_W] != ring_tail_reg[h*INDEX_W+:INDEX_W]) begin
        ring_pending = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      qactive_reg <= 1'b0;
    end else begin
      qactive_reg <= (window_count != 7'd0) || ring_pending || xch_pending || (|resume_pending_reg);
    end
  end

  // outputs
  genvar g;
  generate
    for (g = 0; g < RINGS; g = g + 1) begin : g_ring
      assign cfg_ring_base[g*`DBF_ADDR_W+:`DBF_ADDR_W] = {
        ring_base_reg[g*BASE_W+:BASE_W], {RING_ALIGN{1'b0}}
      };
    end
  endgenerate

  assign cfg_ring_size = ring_size_reg;
  assign cfg_ring_tail = ring_tail_reg;
  assign cfg_ring_enable = ring_enable_reg;
  // Requests to the retained ring positions wait here while the compute domain
  // is off or in reset, and are sent in a cycle whose clock edge reaches it.
  assign cfg_ring_size_write = ring_size_held_reg & {RINGS{compute_running}};
  assign ring_resume_valid = resume_pending_reg & {RINGS{compute_running}};
  assign ring_resume_index = resume_index_reg;
  assign cfg_cpl_base = {cpl_base_reg, 6'd0};
  assign cfg_cpl_size = cpl_size_reg;
  assign cfg_cpl_head = cpl_head_reg;
  assign cfg_cpl_size_write = cpl_size_held_reg && compute_running;
  assign cfg_xch_timeout = xch_timeout_reg;
  assign qactive = qactive_reg;
  assign sleep_enable = sleep_enable_reg;

  // the command processor judges resume writes itself
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_in_window = ^ring_in_window;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
