`include "dbf_defs.vh"

module tb_dbf_pmr;

  localparam int LANES = 256;
  localparam int BANK_DEPTH = 32768;
  localparam int NUM_MODULI = 64;
  localparam int WINDOW_DEPTH = 64;
  localparam int NUM_UNITS = `DBF_NUM_UNITS;
  localparam logic [NUM_UNITS-1:0] UNITS_PRESENT = 9'b0_0011_1111;
  localparam int RINGS = 4;
  localparam int SEED = 4242;

  // figures from the register map and the power sequence
  localparam int SOFT_RESET_CYCLES = 16;
  localparam int GATE_HOLD = 8;
  localparam int DRAIN_SETTLE = 4;

  import "DPI-C" function int dbf_hdr_reg_count();
  import "DPI-C" function int dbf_hdr_reg_offset(int index);
  import "DPI-C" function int dbf_hdr_reg_reset(int index);
  import "DPI-C" function int dbf_hdr_status_count();
  import "DPI-C" function int dbf_hdr_status_code(int index);
  import "DPI-C" function int dbf_hdr_config(
    int log_lanes,
    int log_n_max,
    int window,
    int moduli,
    int log_depth
  );
  import "DPI-C" function int dbf_hdr_mask(int which);

  logic clk = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ports
  logic rst;
  logic [1:0] cluster_id;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;
  logic qreqn;
  logic qacceptn;
  logic qdeny;
  logic qactive;
  logic pwr_iso_req;
  logic pwr_ret_req;
  logic pwr_down_req;
  logic pwr_down_ack;
  logic cfg_fetch_enable;
  logic [RINGS*64-1:0] cfg_ring_base;
  logic [RINGS*5-1:0] cfg_ring_size;
  logic [RINGS*16-1:0] cfg_ring_tail;
  logic [RINGS-1:0] cfg_ring_enable;
  logic [RINGS-1:0] cfg_ring_size_write;
  logic [RINGS-1:0] ring_resume_valid;
  logic [RINGS*16-1:0] ring_resume_index;
  logic [63:0] cfg_cpl_base;
  logic [4:0] cfg_cpl_size;
  logic [15:0] cfg_cpl_head;
  logic cfg_cpl_size_write;
  logic [31:0] cfg_xch_timeout;
  logic [RINGS*16-1:0] ring_head;
  logic [RINGS-1:0] ring_halted;
  logic [RINGS*8-1:0] ring_fail_status;
  logic [RINGS*16-1:0] ring_fail_index;
  logic [RINGS-1:0] ring_in_window;
  logic [15:0] cpl_tail;
  logic evt_cpl_written;
  logic evt_ring_halt;
  logic evt_cpl_error;
  logic [1:0] evt_cpl_error_resp;
  logic [63:0] evt_cpl_error_addr;
  logic cp_idle;
  logic [6:0] window_count;
  logic [NUM_UNITS-1:0] unit_lookahead;
  logic [NUM_UNITS-1:0] unit_busy;
  logic [NUM_UNITS-1:0] unit_clock_ready;
  logic [NUM_UNITS-1:0] unit_clock_enable;
  logic cluster_clock_enable;
  logic sleep_enable;
  logic compute_rst;
  logic retained_rst;
  logic compute_hold_next;
  logic retained_hold_next;
  logic [1:0] shim_clear;
  logic [1:0] axi_idle;
  logic xch_pending;

  dbf_pmr #(
      .LANES        (LANES),
      .BANK_DEPTH   (BANK_DEPTH),
      .NUM_MODULI   (NUM_MODULI),
      .WINDOW_DEPTH (WINDOW_DEPTH),
      .UNITS_PRESENT(UNITS_PRESENT)
  ) dut (
      .clk                 (clk),
      .rst                 (rst),
      .cluster_id          (cluster_id),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .irq                 (irq),
      .qreqn               (qreqn),
      .qacceptn            (qacceptn),
      .qdeny               (qdeny),
      .qactive             (qactive),
      .pwr_iso_req         (pwr_iso_req),
      .pwr_ret_req         (pwr_ret_req),
      .pwr_down_req        (pwr_down_req),
      .pwr_down_ack        (pwr_down_ack),
      .cfg_fetch_enable    (cfg_fetch_enable),
      .cfg_ring_base       (cfg_ring_base),
      .cfg_ring_size       (cfg_ring_size),
      .cfg_ring_tail       (cfg_ring_tail),
      .cfg_ring_enable     (cfg_ring_enable),
      .cfg_ring_size_write (cfg_ring_size_write),
      .ring_resume_valid   (ring_resume_valid),
      .ring_resume_index   (ring_resume_index),
      .cfg_cpl_base        (cfg_cpl_base),
      .cfg_cpl_size        (cfg_cpl_size),
      .cfg_cpl_head        (cfg_cpl_head),
      .cfg_cpl_size_write  (cfg_cpl_size_write),
      .cfg_xch_timeout     (cfg_xch_timeout),
      .ring_head           (ring_head),
      .ring_halted         (ring_halted),
      .ring_fail_status    (ring_fail_status),
      .ring_fail_index     (ring_fail_index),
      .ring_in_window      (ring_in_window),
      .cpl_tail            (cpl_tail),
      .evt_cpl_written     (evt_cpl_written),
      .evt_ring_halt       (evt_ring_halt),
      .evt_cpl_error       (evt_cpl_error),
      .evt_cpl_error_resp  (evt_cpl_error_resp),
      .evt_cpl_error_addr  (evt_cpl_error_addr),
      .cp_idle             (cp_idle),
      .window_count        (window_count),
      .unit_lookahead      (unit_lookahead),
      .unit_busy           (unit_busy),
      .unit_clock_ready    (unit_clock_ready),
      .unit_clock_enable   (unit_clock_enable),
      .cluster_clock_enable(cluster_clock_enable),
      .sleep_enable        (sleep_enable),
      .compute_hold_next   (compute_hold_next),
      .retained_hold_next  (retained_hold_next),
      .compute_rst         (compute_rst),
      .shim_clear          (shim_clear),
      .axi_idle            (axi_idle),
      .xch_pending         (xch_pending)
  );

  // The reset copies of the always-on slice. The testbench drives rst as the
  // synchronizer output, so a copy is rst or its hold term of the last edge.
  logic compute_hold_reg;
  logic retained_hold_reg;

  always @(posedge clk) begin
    compute_hold_reg  <= compute_hold_next;
    retained_hold_reg <= retained_hold_next;
  end

  assign compute_rst  = rst || compute_hold_reg;
  assign retained_rst = rst || retained_hold_reg;

  int checks = 0;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) $fatal(1, "check failed in cycle %0d: %s", cycle, what);
  endtask

  // register map as the interface specifies it
  typedef enum {
    RO,
    RW,
    W1C,
    WO
  } access_t;

  typedef struct {
    string name;
    logic [11:0] offset;
    access_t access;
    logic [31:0] reset;
    logic [31:0] mask;
    bit config_only;
  } reg_t;

  reg_t regs[$];

  task automatic add_reg(string name, logic [11:0] offset, access_t access, logic [31:0] reset,
                         logic [31:0] mask, bit config_only);
    reg_t entry;
    entry.name = name;
    entry.offset = offset;
    entry.access = access;
    entry.reset = reset;
    entry.mask = mask;
    entry.config_only = config_only;
    regs.push_back(entry);
  endtask

  function automatic logic [31:0] config_value();
    return {
      3'd0,
      5'($clog2(BANK_DEPTH)),
      8'(NUM_MODULI),
      7'(WINDOW_DEPTH),
      5'(2 * $clog2(LANES)),
      4'($clog2(LANES))
    };
  endfunction

  task automatic build_map();
    add_reg("ID", 12'h000, RO, 32'h44424631, 32'h0, 0);
    add_reg("CONFIG", 12'h004, RO, config_value(), 32'h0, 0);
    add_reg("CLUSTER", 12'h008, RO, 32'(cluster_id), 32'h0, 0);
    add_reg("CTRL", 12'h010, RW, 32'h0000000c, 32'h0000000d, 0);
    add_reg("STATUS", 12'h014, RO, 32'h00000001, 32'h0, 0);
    add_reg("IRQ_STATUS", 12'h020, W1C, 32'h0, 32'h7, 0);
    add_reg("IRQ_ENABLE", 12'h024, RW, 32'h0, 32'h7, 0);
    add_reg("IRQ_COALESCE", 12'h028, RW, 32'h0, 32'hffff00ff, 0);
    add_reg("CPL_BASE_LO", 12'h030, RW, 32'h0, 32'hffffffc0, 1);
    add_reg("CPL_BASE_HI", 12'h034, RW, 32'h0, 32'hffffffff, 1);
    add_reg("CPL_SIZE", 12'h038, RW, 32'h4, 32'h1f, 1);
    add_reg("CPL_HEAD", 12'h03c, RW, 32'h0, 32'hffff, 0);
    add_reg("CPL_TAIL", 12'h040, RO, 32'h0, 32'h0, 0);
    add_reg("ERR_STATUS", 12'h044, W1C, 32'h0, 32'h7, 0);
    add_reg("ERR_ADDR_LO", 12'h048, RO, 32'h0, 32'h0, 0);
    add_reg("ERR_ADDR_HI", 12'h04c, RO, 32'h0, 32'h0, 0);
    add_reg("PM_CTRL", 12'h080, RW, 32'h0, 32'h1, 0);
    add_reg("PM_STATUS", 12'h084, RO, 32'h0, 32'h0, 0);
    add_reg("Q_TIMEOUT", 12'h088, RW, 32'h00010000, 32'hffffffff, 0);
    add_reg("XCH_TIMEOUT", 12'h08c, RW, 32'h00100000, 32'hffffffff, 0);
    add_reg("UNITS", 12'h090, RO, 32'(UNITS_PRESENT), 32'h0, 0);
    for (int r = 0; r < RINGS; r++) begin
      logic [11:0] base = 12'(12'h100 + 12'h20 * r);
      add_reg($sformatf("RING%0d_BASE_LO", r), base + 12'h00, RW, 32'h0, 32'hfffffe00, 1);
      add_reg($sformatf("RING%0d_BASE_HI", r), base + 12'h04, RW, 32'h0, 32'hffffffff, 1);
      add_reg($sformatf("RING%0d_SIZE", r), base + 12'h08, RW, 32'h4, 32'h1f, 1);
      add_reg($sformatf("RING%0d_HEAD", r), base + 12'h0c, RO, 32'h0, 32'h0, 0);
      add_reg($sformatf("RING%0d_TAIL", r), base + 12'h10, RW, 32'h0, 32'hffff, 0);
      add_reg($sformatf("RING%0d_CTRL", r), base + 12'h14, RW, 32'h0, 32'h1, 0);
      add_reg($sformatf("RING%0d_STATUS", r), base + 12'h18, RO, 32'h0, 32'h0, 0);
      add_reg($sformatf("RING%0d_RESUME", r), base + 12'h1c, WO, 32'h0, 32'h0, 0);
    end
  endtask

  function automatic int find_reg(logic [11:0] offset);
    foreach (regs[i]) if (regs[i].offset == offset) return i;
    return -1;
  endfunction

  // AXI4-Lite host
  int write_aw_cycle;

  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb);
    int aw_delay = $urandom_range(0, 2);
    int w_delay = $urandom_range(0, 2);
    fork
      begin
        repeat (aw_delay) @(negedge clk);
        s_axil_awvalid = 1'b1;
        s_axil_awaddr  = addr;
        s_axil_awprot  = 3'($urandom());
        forever begin
          #1;
          if (s_axil_awready) begin
            write_aw_cycle = cycle;
            @(negedge clk);
            break;
          end
          @(negedge clk);
        end
        s_axil_awvalid = 1'b0;
        s_axil_awaddr  = 12'($urandom());
      end
      begin
        repeat (w_delay) @(negedge clk);
        s_axil_wvalid = 1'b1;
        s_axil_wdata  = data;
        s_axil_wstrb  = strb;
        forever begin
          #1;
          if (s_axil_wready) begin
            @(negedge clk);
            break;
          end
          @(negedge clk);
        end
        s_axil_wvalid = 1'b0;
        s_axil_wdata  = $urandom();
      end
    join
    forever begin
      s_axil_bready = 1'($urandom_range(0, 2) != 0);
      #1;
      if (s_axil_bvalid && s_axil_bready) begin
        check(s_axil_bresp == 2'b00, "bresp OKAY");
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data);
    repeat ($urandom_range(0, 1)) @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    s_axil_arprot  = 3'($urandom());
    forever begin
      #1;
      if (s_axil_arready) begin
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = 12'($urandom());
    forever begin
      s_axil_rready = 1'($urandom_range(0, 2) != 0);
      #1;
      if (s_axil_rvalid && s_axil_rready) begin
        check(s_axil_rresp == 2'b00, "rresp OKAY");
        data = s_axil_rdata;
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    s_axil_rready = 1'b0;
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    axil_read(addr, data);
    check(data == expected, $sformatf(
          "%s at 0x%03h: read %08h, expected %08h", what, addr, data, expected));
  endtask

  // register model
  logic [31:0] model[int];
  bit config_open;
  int size_pulses_expected[RINGS + 1];
  int size_pulses_seen[RINGS + 1];
  int resume_seen[RINGS];
  logic [15:0] resume_value[RINGS];

  function automatic logic [31:0] byte_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [4:0] clamp(logic [4:0] value);
    if (value < 4) return 4;
    if (value > 16) return 16;
    return value;
  endfunction

  task automatic model_reset();
    foreach (regs[i]) model[i] = regs[i].reset;
  endtask

  task automatic model_write(int index, logic [31:0] data, logic [3:0] strb);
    logic [31:0] merged;
    reg_t entry = regs[index];
    merged = (model[index] & ~byte_mask(strb)) | (data & byte_mask(strb));
    if (entry.access != RW) return;
    if (entry.config_only && !config_open) return;
    if (entry.name == "CPL_SIZE" || entry.name.substr(6, 9) == "SIZE") begin
      if (!strb[0]) return;
      model[index] = 32'(clamp(data[4:0]));
      if (entry.name == "CPL_SIZE") begin
        model[find_reg(12'h03c)] = 0;
        size_pulses_expected[RINGS]++;
      end else begin
        int ring = (entry.offset - 12'h100) / 12'h20;
        model[find_reg(entry.offset+12'h08)] = 0;
        size_pulses_expected[ring]++;
      end
      return;
    end
    model[index] = merged & entry.mask;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb);
    int index = find_reg(addr & 12'hffc);
    config_open = !model[find_reg(12'h010)][0] && cp_idle;
    axil_write(addr, data, strb);
    if (index >= 0) model_write(index, data, strb);
  endtask

  // every output the register file drives from a register
  task automatic check_outputs(string what);
    for (int r = 0; r < RINGS; r++) begin
      int base = find_reg(12'(12'h100 + 12'h20 * r));
      check(cfg_ring_base[r*64+:64] == {model[base+1], model[base]}, $sformatf(
            "%s: cfg_ring_base[%0d]", what, r));
      check(cfg_ring_size[r*5+:5] == model[base+2][4:0], $sformatf("%s: cfg_ring_size[%0d]", what, r
            ));
      check(cfg_ring_tail[r*16+:16] == model[base+4][15:0], $sformatf(
            "%s: cfg_ring_tail[%0d]", what, r));
      check(cfg_ring_enable[r] == model[base+5][0], $sformatf("%s: cfg_ring_enable[%0d]", what, r));
    end
    check(cfg_cpl_base == {model[find_reg(12'h034)], model[find_reg(12'h030)]}, $sformatf(
          "%s: cfg_cpl_base", what));
    check(cfg_cpl_size == model[find_reg(12'h038)][4:0], $sformatf("%s: cfg_cpl_size", what));
    check(cfg_cpl_head == model[find_reg(12'h03c)][15:0], $sformatf("%s: cfg_cpl_head", what));
    check(cfg_xch_timeout == model[find_reg(12'h08c)], $sformatf("%s: cfg_xch_timeout", what));
    check(sleep_enable == model[find_reg(12'h010)][2], $sformatf("%s: sleep_enable", what));
    check(cfg_fetch_enable == model[find_reg(12'h010)][0], $sformatf("%s: cfg_fetch_enable", what));
  endtask

  // pulse monitors
  always @(posedge clk) begin
    if (!rst) begin
      for (int r = 0; r < RINGS; r++) begin
        if (cfg_ring_size_write[r]) size_pulses_seen[r]++;
        if (ring_resume_valid[r]) begin
          resume_seen[r]++;
          resume_value[r] = ring_resume_index[r*16+:16];
        end
      end
      if (cfg_cpl_size_write) size_pulses_seen[RINGS]++;
      if (cfg_ring_size_write != '0 || cfg_cpl_size_write || ring_resume_valid != '0) begin
        check(cluster_clock_enable && !compute_rst,
              "requests to the retained positions only in a cycle that clocks the compute domain");
      end
    end
  end

  // nothing is accepted while the cluster reset is high
  always @(negedge clk) begin
    #1;
    if (rst) begin
      check(!s_axil_awready && !s_axil_wready && !s_axil_arready, "no ready in reset");
      check(compute_rst && retained_rst, "both domain resets follow the cluster reset");
    end
  end

  // gates open through every compute reset and the cycle after it
  logic reset_at_edge = 1'b0;

  always @(posedge clk) reset_at_edge <= compute_rst;

  always @(negedge clk) begin
    #1;
    if (reset_at_edge) begin
      check((unit_clock_enable & UNITS_PRESENT) == UNITS_PRESENT, $sformatf(
            "present gates open in and after a compute reset, enables %b", unit_clock_enable));
    end
  end

  // power switch, which follows its request after a few cycles
  int switch_delay;

  initial begin
    pwr_down_ack = 1'b0;
    forever begin
      @(negedge clk);
      if (pwr_down_req != pwr_down_ack) begin
        repeat (switch_delay) @(negedge clk);
        pwr_down_ack = pwr_down_req;
      end
    end
  end

  // port shims, clear again some cycles after each compute reset starts
  int shim_busy_cycles;
  bit shim_follow;

  initial begin
    shim_clear = 2'b11;
    forever begin
      @(negedge clk);
      #1;
      if (shim_follow && compute_rst && !rst) begin
        @(negedge clk);
        shim_clear = 2'b00;
        repeat (shim_busy_cycles) @(negedge clk);
        shim_clear = 2'b11;
        while (compute_rst) @(negedge clk);
      end
    end
  end

  // cp events
  localparam int EVT_HALT = 0;
  localparam int EVT_CPL_ERROR = 1;

  task automatic pulse_event(int which);
    @(negedge clk);
    if (which == EVT_HALT) evt_ring_halt = 1'b1;
    else evt_cpl_error = 1'b1;
    @(negedge clk);
    evt_ring_halt = 1'b0;
    evt_cpl_error = 1'b0;
  endtask

  task automatic cluster_reset(int cycles);
    @(negedge clk);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
    model_reset();
  endtask

  task automatic set_config_open(bit open);
    logic [31:0] ctrl = model[find_reg(12'h010)];
    if (!open && $urandom_range(0, 1)) begin
      cp_idle = 1'b0;
      if (ctrl[0]) cp_idle = 1'($urandom_range(0, 1));
    end else begin
      cp_idle = open ? 1'b1 : 1'($urandom_range(0, 1));
    end
    config_open = !ctrl[0] && cp_idle;
  endtask

  // tests

  task automatic test_header();
    int count = dbf_hdr_reg_count();
    check(count == regs.size(), "header lists every register");
    for (int i = 0; i < count && i < regs.size(); i++) begin
      check(dbf_hdr_reg_offset(i) == int'(regs[i].offset), $sformatf(
            "header offset of %s", regs[i].name));
      if (regs[i].name != "CONFIG" && regs[i].name != "CLUSTER" && regs[i].name != "UNITS") begin
        check(dbf_hdr_reg_reset(i) == int'(regs[i].reset), $sformatf(
              "header reset of %s", regs[i].name));
      end
    end
    check(dbf_hdr_config(
          $clog2(LANES), 2 * $clog2(LANES), WINDOW_DEPTH, NUM_MODULI, $clog2(BANK_DEPTH)
          ) == int'(config_value()), "header CONFIG fields");
    check(dbf_hdr_mask(0) == 32'hf, "header CTRL fields");
    check(dbf_hdr_mask(1) == 32'h7f07, "header STATUS fields");
    check(dbf_hdr_mask(2) == 32'h7, "header IRQ fields");
    check(dbf_hdr_mask(3) == 32'hffff00ff, "header IRQ_COALESCE fields");
    check(dbf_hdr_mask(4) == 32'hffffffc0, "header CPL_BASE_LO field");
    check(dbf_hdr_mask(5) == 32'h7, "header ERR_STATUS fields");
    check(dbf_hdr_mask(6) == 32'hfffffe00, "header RING_BASE_LO field");
    check(dbf_hdr_mask(7) == 32'hffffff01, "header RING_STATUS fields");
    check(dbf_hdr_status_count() == 21, "header status code count");
    check(dbf_hdr_status_code(0) == `DBF_ST_OK, "OK");
    check(dbf_hdr_status_code(1) == `DBF_ST_CANCELLED, "CANCELLED");
    check(dbf_hdr_status_code(2) == `DBF_ST_ILLEGAL_OPCODE, "ILLEGAL_OPCODE");
    check(dbf_hdr_status_code(3) == `DBF_ST_ILLEGAL_FIELD, "ILLEGAL_FIELD");
    check(dbf_hdr_status_code(4) == `DBF_ST_BUFFER_RANGE, "BUFFER_RANGE");
    check(dbf_hdr_status_code(5) == `DBF_ST_LOGN_RANGE, "LOGN_RANGE");
    check(dbf_hdr_status_code(6) == `DBF_ST_MOD_NOT_LOADED, "MOD_NOT_LOADED");
    check(dbf_hdr_status_code(7) == `DBF_ST_MOD_ROOT, "MOD_ROOT");
    check(dbf_hdr_status_code(8) == `DBF_ST_K_RANGE, "K_RANGE");
    check(dbf_hdr_status_code(9) == `DBF_ST_OVERFLOW_BOUND, "OVERFLOW_BOUND");
    check(dbf_hdr_status_code(10) == `DBF_ST_BETA_RANGE, "BETA_RANGE");
    check(dbf_hdr_status_code(11) == `DBF_ST_OVERLAP, "OVERLAP");
    check(dbf_hdr_status_code(12) == `DBF_ST_POISONED, "POISONED");
    check(dbf_hdr_status_code(13) == `DBF_ST_AXI_SLVERR, "AXI_SLVERR");
    check(dbf_hdr_status_code(14) == `DBF_ST_AXI_DECERR, "AXI_DECERR");
    check(dbf_hdr_status_code(15) == `DBF_ST_XCH_TIMEOUT, "XCH_TIMEOUT");
    check(dbf_hdr_status_code(16) == `DBF_ST_XCH_PROTOCOL, "XCH_PROTOCOL");
    check(dbf_hdr_status_code(17) == `DBF_ST_CHAIN, "CHAIN");
    check(dbf_hdr_status_code(18) == `DBF_ST_CHAIN_PARTNER, "CHAIN_PARTNER");
    check(dbf_hdr_status_code(19) == `DBF_ST_UNIT_ABSENT, "UNIT_ABSENT");
    check(dbf_hdr_status_code(20) == `DBF_ST_FETCH_ERROR, "FETCH_ERROR");
  endtask

  task automatic test_reset_values();
    foreach (regs[i]) begin
      expect_read(regs[i].offset, regs[i].reset, $sformatf("reset value of %s", regs[i].name));
    end
    // unlisted offsets
    for (int i = 0; i < 60; i++) begin
      logic [11:0] offset = 12'($urandom_range(0, 12'hfff));
      if (find_reg(offset & 12'hffc) < 0) expect_read(offset, 32'h0, "unlisted offset");
    end
    check_outputs("after reset");
    check(qacceptn && !qdeny && !pwr_iso_req && !pwr_ret_req && !pwr_down_req,
          "power outputs at reset");
    check(cluster_clock_enable, "cluster clock open after reset");
    check(!irq, "no interrupt after reset");
  endtask

  task automatic test_access(int writes);
    logic [31:0] data;
    logic [31:0] read_value;
    for (int n = 0; n < writes; n++) begin
      int index = $urandom_range(0, regs.size() - 1);
      logic [3:0] strb = ($urandom_range(0, 1) == 0) ? 4'hf : 4'($urandom());
      reg_t entry = regs[index];
      data = $urandom();
      // soft reset, W1C and resume writes have their own tests
      if (entry.name == "CTRL") data[1] = 1'b0;
      if (entry.access == W1C || entry.access == WO) continue;
      set_config_open($urandom_range(0, 3) != 0);
      axil_write(entry.offset | 12'($urandom_range(0, 3)), data, strb);
      model_write(index, data, strb);
      // ring status and heads come from the command processor
      index = $urandom_range(0, regs.size() - 1);
      if (regs[index].access == RW) begin
        expect_read(regs[index].offset, model[index], $sformatf("read back %s", regs[index].name));
      end
      @(negedge clk);
      #1;
      check_outputs($sformatf("after write to %s", entry.name));
    end
    cp_idle = 1'b1;

    // RO registers ignore writes
    foreach (regs[i]) begin
      if (regs[i].access == RO && regs[i].name != "STATUS" && regs[i].name != "PM_STATUS") begin
        axil_write(regs[i].offset, $urandom(), 4'hf);
        expect_read(regs[i].offset, regs[i].reset, $sformatf("%s read-only", regs[i].name));
      end
    end

    // writes to unlisted offsets change nothing
    for (int i = 0; i < 40; i++) begin
      logic [11:0] offset = 12'($urandom_range(0, 12'hfff)) & 12'hffc;
      if (find_reg(offset) < 0) axil_write(offset, $urandom(), 4'hf);
    end
    foreach (regs[i]) begin
      if (regs[i].access == RW) begin
        expect_read(regs[i].offset, model[i], $sformatf("%s after unlisted writes", regs[i].name));
      end
    end

    for (int p = 0; p <= RINGS; p++) begin
      check(size_pulses_seen[p] == size_pulses_expected[p], $sformatf(
            "size write pulses of %0d: %0d seen, %0d expected",
            p,
            size_pulses_seen[p],
            size_pulses_expected[p]
            ));
    end
  endtask

  task automatic test_status_inputs();
    for (int n = 0; n < 20; n++) begin
      int r = $urandom_range(0, RINGS - 1);
      ring_head = {$urandom(), $urandom()};
      ring_halted = 4'($urandom());
      ring_fail_status = $urandom();
      ring_fail_index = {$urandom(), $urandom()};
      cpl_tail = 16'($urandom());
      window_count = 7'($urandom());
      cp_idle = 1'($urandom());
      expect_read(12'(12'h10c + 12'h20 * r), {16'd0, ring_head[r*16+:16]}, "RING_HEAD");
      expect_read(12'(12'h118 + 12'h20 * r), {
                  ring_fail_index[r*16+:16], ring_fail_status[r*8+:8], 7'd0, ring_halted[r]},
                  "RING_STATUS");
      expect_read(12'h040, {16'd0, cpl_tail}, "CPL_TAIL");
      expect_read(12'h014, {17'd0, window_count, 7'd0, cp_idle}, "STATUS");
    end
    ring_head = '0;
    ring_halted = '0;
    ring_fail_status = '0;
    ring_fail_index = '0;
    cpl_tail = '0;
    window_count = '0;
    cp_idle = 1'b1;
  endtask

  task automatic test_w1c();
    logic [31:0] data;
    write_reg(12'h024, 32'h7, 4'h1);
    model[find_reg(12'h024)] = 7;
    pulse_event(EVT_HALT);
    expect_read(12'h020, 32'h2, "ERROR set by a ring halt");
    @(negedge clk);
    check(irq, "irq from ERROR");
    write_reg(12'h020, 32'hffff_fffd, 4'hf);
    expect_read(12'h020, 32'h2, "writing zero leaves ERROR set");
    write_reg(12'h020, 32'h2, 4'he);
    expect_read(12'h020, 32'h2, "a clear without its byte strobe does nothing");
    write_reg(12'h020, 32'h2, 4'h1);
    expect_read(12'h020, 32'h0, "ERROR cleared");
    repeat (2) @(negedge clk);
    check(!irq, "irq falls after the clear");

    // first failed record write is kept
    evt_cpl_error_resp = 2'b10;
    evt_cpl_error_addr = 64'h1234_5678_9abc_def0;
    pulse_event(EVT_CPL_ERROR);
    evt_cpl_error_resp = 2'b11;
    evt_cpl_error_addr = 64'h1111_2222_3333_4444;
    pulse_event(EVT_CPL_ERROR);
    expect_read(12'h044, 32'h5, "ERR_STATUS of the first failure");
    expect_read(12'h048, 32'h9abc_def0, "ERR_ADDR_LO of the first failure");
    expect_read(12'h04c, 32'h1234_5678, "ERR_ADDR_HI of the first failure");
    expect_read(12'h020, 32'h4, "CPL_WRITE_ERROR set");
    write_reg(12'h044, 32'h1, 4'hf);
    expect_read(12'h044, 32'h0, "ERR_STATUS cleared");
    write_reg(12'h020, 32'h4, 4'hf);
    expect_read(12'h020, 32'h0, "CPL_WRITE_ERROR cleared");
    pulse_event(EVT_CPL_ERROR);
    expect_read(12'h044, 32'h7, "ERR_STATUS of the next failure");
    expect_read(12'h048, 32'h3333_4444, "ERR_ADDR_LO of the next failure");
    write_reg(12'h044, 32'h1, 4'hf);
    write_reg(12'h020, 32'h7, 4'hf);
    // irq follows the enable
    write_reg(12'h024, 32'h0, 4'hf);
    model[find_reg(12'h024)] = 0;
    pulse_event(EVT_HALT);
    repeat (3) @(negedge clk);
    check(!irq, "masked ERROR raises no interrupt");
    write_reg(12'h024, 32'h2, 4'hf);
    model[find_reg(12'h024)] = 2;
    repeat (2) @(negedge clk);
    check(irq, "unmasking raises the interrupt");
    write_reg(12'h020, 32'h2, 4'hf);
    repeat (2) @(negedge clk);
    check(!irq, "interrupt gone");
  endtask

  // COMPLETION is visible in the cycle after the record that reaches COUNT,
  // or TIME cycles after the first unsignalled record plus one, and irq one
  // cycle after that
  task automatic wait_irq_cycle(output int at);
    int guard = 0;
    while (!irq) begin
      @(negedge clk);
      #1;
      guard++;
      if (guard > 100000) $fatal(1, "no interrupt");
    end
    at = cycle;
  endtask

  task automatic record_at(output int at);
    @(negedge clk);
    evt_cpl_written = 1'b1;
    #1;
    at = cycle;
    @(negedge clk);
    evt_cpl_written = 1'b0;
  endtask

  task automatic clear_completion();
    write_reg(12'h020, 32'h1, 4'h1);
    repeat (2) @(negedge clk);
    #1;
    check(!irq, "COMPLETION cleared");
  endtask

  task automatic test_coalescing();
    int at;
    int seen;
    write_reg(12'h024, 32'h1, 4'hf);
    model[find_reg(12'h024)] = 1;

    // count only
    for (int trial = 0; trial < 6; trial++) begin
      int count = (trial == 0) ? 0 : $urandom_range(1, 12);
      int needed = (count == 0) ? 1 : count;
      write_reg(12'h028, 32'(count), 4'hf);
      for (int k = 0; k < needed; k++) begin
        repeat ($urandom_range(0, 6)) @(negedge clk);
        #1;
        check(!irq, $sformatf("no interrupt before record %0d of %0d", k + 1, needed));
        record_at(at);
      end
      wait_irq_cycle(seen);
      check(seen == at + 2, $sformatf(
            "count %0d: interrupt in cycle %0d, record in %0d", count, seen, at));
      clear_completion();
    end

    // time only
    for (int trial = 0; trial < 4; trial++) begin
      int time_limit = $urandom_range(1, 300);
      int first;
      write_reg(12'h028, {16'(time_limit), 8'd0, 8'd255}, 4'hf);
      record_at(first);
      for (int k = 0; k < 5; k++) begin
        repeat ($urandom_range(0, time_limit / 8)) @(negedge clk);
        #1;
        if (irq || cycle + 2 >= first + time_limit) break;
        record_at(at);
      end
      wait_irq_cycle(seen);
      check(seen == first + time_limit + 2, $sformatf(
            "time %0d: interrupt in cycle %0d, first record in %0d", time_limit, seen, first));
      clear_completion();
      // the timer restarts after a completion was signalled
      repeat (time_limit + 10) @(negedge clk);
      #1;
      check(!irq, "no interrupt without a new record");
    end

    // count reached ahead of the time limit restarts the timer
    write_reg(12'h028, {16'd200, 8'd0, 8'd3}, 4'hf);
    record_at(at);
    record_at(at);
    record_at(at);
    wait_irq_cycle(seen);
    check(seen == at + 2, "count ahead of time");
    clear_completion();
    record_at(at);
    wait_irq_cycle(seen);
    check(seen == at + 202, "time after a count hit");
    clear_completion();
    write_reg(12'h028, 32'h0, 4'hf);
    write_reg(12'h024, 32'h0, 4'hf);
    model[find_reg(12'h024)] = 0;
  endtask

  // held write: returns the cycle in which AW was taken
  task automatic held_write(input logic [11:0] addr, input logic [31:0] data, output int at);
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hf;
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = addr;
    forever begin
      #1;
      if (s_axil_wready) begin
        fork
          begin
            @(negedge clk);
            s_axil_wvalid = 1'b0;
          end
        join_none
      end
      if (s_axil_awready) begin
        at = cycle;
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    s_axil_awvalid = 1'b0;
    s_axil_bready  = 1'b1;
    while (!s_axil_bvalid) @(negedge clk);
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic test_soft_reset(int shim_cycles, logic [11:0] held_addr);
    int start_cycle;
    int end_cycle;
    int accept_cycle;
    int shim_done;
    int ring = $urandom_range(0, RINGS - 1);
    logic [31:0] data;

    // state that the soft reset clears
    cp_idle = 1'b1;
    write_reg(12'h010, 32'h0000000c, 4'hf);
    for (int r = 0; r < RINGS; r++) begin
      write_reg(12'(12'h110 + 12'h20 * r), $urandom(), 4'hf);
      write_reg(12'(12'h114 + 12'h20 * r), 32'h1, 4'hf);
    end
    write_reg(12'h03c, 32'h1234, 4'hf);
    write_reg(12'h024, 32'h5, 4'hf);
    write_reg(12'h010, 32'h0000000d, 4'hf);

    shim_busy_cycles = shim_cycles;
    shim_follow = 1;
    fork
      begin
        write_reg(12'h010, 32'h0000000f, 4'h1);
        if (shim_cycles >= 30) begin
          expect_read(12'h010, 32'h0000000f, "SOFT_RESET reads as 1 during the reset");
          expect_read(12'h014, 32'h00000003, "STATUS.COMPUTE_RESET during the reset");
          expect_read(12'h024, 32'h5, "other registers keep their values");
          write_reg(12'h028, 32'h0012_0034, 4'hf);
          expect_read(12'h028, 32'h0012_0034, "ordinary writes go through during the reset");
          write_reg(12'h028, 32'h0, 4'hf);
          check(cycle <= start_cycle + 1 + shim_cycles, "reads made while the shims drain");
        end

        // a held write waits until the reset and the shims are done
        data = $urandom() & 32'hffff;
        held_write(12'(held_addr + 12'h20 * ring), data, accept_cycle);
      end
      begin
        while (!compute_rst) @(negedge clk);
        #1;
        start_cycle = cycle;
        while (compute_rst) begin
          check(retained_rst, "retained reset with the soft reset");
          @(negedge clk);
          #1;
        end
        end_cycle = cycle;
      end
    join
    check(end_cycle - start_cycle == SOFT_RESET_CYCLES, $sformatf(
          "compute reset lasted %0d cycles", end_cycle - start_cycle));
    shim_done = start_cycle + 1 + shim_cycles;
    if (shim_done < end_cycle) shim_done = end_cycle;
    check(accept_cycle == shim_done + 1, $sformatf(
          "held write taken in cycle %0d, reset ended %0d, shims clear %0d",
          accept_cycle,
          end_cycle,
          start_cycle + 1 + shim_cycles
          ));
    expect_read(12'h014, 32'h00000001, "STATUS after the soft reset");
    expect_read(12'h010, 32'h0000000d, "SOFT_RESET reads 0 again");
    for (int r = 0; r < RINGS; r++) begin
      if (!(held_addr == 12'h110 && r == ring)) begin
        expect_read(12'(12'h110 + 12'h20 * r), 32'h0, "RING_TAIL cleared by the soft reset");
      end
      expect_read(12'(12'h114 + 12'h20 * r), 32'h0, "RING_CTRL cleared by the soft reset");
    end
    expect_read(12'h03c, 32'h0, "CPL_HEAD cleared by the soft reset");
    shim_follow = 0;
    foreach (regs[i]) begin
      if (regs[i].name.substr(6, 9) == "TAIL" || regs[i].name.substr(6, 9) == "CTRL") model[i] = 0;
    end
    model[find_reg(12'h03c)] = 0;
    model[find_reg(12'h010)] = 32'hd;
    model[find_reg(12'h024)] = 32'h5;
    if (held_addr == 12'h110) model[find_reg(12'(held_addr+12'h20*ring))] = data;
    write_reg(12'h010, 32'h0000000c, 4'hf);
    model[find_reg(12'h010)] = 32'hc;
    write_reg(12'h024, 32'h0, 4'hf);
    model[find_reg(12'h024)] = 32'h0;
  endtask

  task automatic test_resume();
    int pulses_before[RINGS];
    for (int r = 0; r < RINGS; r++) pulses_before[r] = resume_seen[r];
    for (int r = 0; r < RINGS; r++) begin
      write_reg(12'(12'h11c + 12'h20 * r), 32'(16'h1230 + r), 4'h3);
      repeat (2) @(negedge clk);
      check(resume_seen[r] == pulses_before[r] + 1, "one resume pulse");
      check(resume_value[r] == 16'h1230 + r, "resume index");
      expect_read(12'(12'h11c + 12'h20 * r), 32'h0, "RING_RESUME reads as zero");
    end
    // a resume without strobes on its field does nothing
    write_reg(12'h11c, 32'hffff, 4'hc);
    repeat (2) @(negedge clk);
    check(resume_seen[0] == pulses_before[0] + 1, "no pulse without strobes");
  endtask

  task automatic test_cluster_reset();
    int r = $urandom_range(0, RINGS - 1);
    bit got_b;
    bit got_r;
    // reset in the middle of a write whose data has not arrived
    fork
      begin
        @(negedge clk);
        s_axil_awvalid = 1'b1;
        s_axil_awaddr  = 12'h088;
        #1;
        while (!s_axil_awready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        s_axil_awvalid = 1'b0;
      end
    join
    repeat (2) @(negedge clk);
    rst = 1'b1;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = 32'h5555_5555;
    s_axil_wstrb = 4'hf;
    s_axil_arvalid = 1'b1;
    s_axil_araddr = 12'h088;
    repeat (4) @(negedge clk);
    check(!s_axil_bvalid && !s_axil_rvalid, "no responses in reset");
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    rst = 1'b0;
    model_reset();
    // the first access after the reset
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = 12'(12'h110 + 12'h20 * r);
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = 32'h0000_0abc;
    s_axil_wstrb   = 4'hf;
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = 12'h088;
    #1;
    check(s_axil_awready && s_axil_wready && s_axil_arready,
          "every channel ready in the first cycle after reset");
    check(!compute_rst, "compute domain leaves reset with the cluster");
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b1;
    s_axil_rready = 1'b1;
    got_b = 0;
    got_r = 0;
    while (!(got_b && got_r)) begin
      #1;
      if (s_axil_bvalid) got_b = 1;
      if (s_axil_rvalid) begin
        check(s_axil_rdata == 32'h0001_0000, "first read after reset returns the reset value");
        got_r = 1;
      end
      @(negedge clk);
      if (got_b) s_axil_bready = 1'b0;
      if (got_r) s_axil_rready = 1'b0;
    end
    model[find_reg(12'(12'h110+12'h20*r))] = 32'habc;
    expect_read(12'(12'h110 + 12'h20 * r), 32'habc, "first write after reset");
    foreach (regs[i]) begin
      if (regs[i].access == RW) begin
        expect_read(regs[i].offset, model[i], $sformatf("%s after cluster reset", regs[i].name));
      end
    end
  endtask

  // Q-channel
  task automatic drop_qreqn(output int at);
    @(negedge clk);
    qreqn = 1'b0;
    #1;
    at = cycle;
  endtask

  task automatic raise_qreqn(output int at);
    @(negedge clk);
    qreqn = 1'b1;
    #1;
    at = cycle;
  endtask

  localparam int SIG_QDENY = 0;
  localparam int SIG_QACCEPTN = 1;
  localparam int SIG_ISO = 2;
  localparam int SIG_RET = 3;
  localparam int SIG_DOWN = 4;
  localparam int SIG_ACK = 5;
  localparam int SIG_COMPUTE_RST = 6;
  localparam int SIG_UNIT = 16;

  function automatic logic probe(int which);
    case (which)
      SIG_QDENY: return qdeny;
      SIG_QACCEPTN: return qacceptn;
      SIG_ISO: return pwr_iso_req;
      SIG_RET: return pwr_ret_req;
      SIG_DOWN: return pwr_down_req;
      SIG_ACK: return pwr_down_ack;
      SIG_COMPUTE_RST: return compute_rst;
      default: return unit_clock_enable[which-SIG_UNIT];
    endcase
  endfunction

  task automatic wait_for(int which, input logic value, output int at, input int limit);
    int guard = 0;
    #1;
    while (probe(
        which
    ) !== value) begin
      @(negedge clk);
      #1;
      guard++;
      if (guard > limit) $fatal(1, "signal did not reach %b", value);
    end
    at = cycle;
  endtask

  task automatic test_q_disabled();
    int request;
    int at;
    write_reg(12'h080, 32'h0, 4'hf);
    write_reg(12'h010, 32'h0000000d, 4'hf);
    drop_qreqn(request);
    wait_for(SIG_QDENY, 1'b1, at, 20);
    check(at == request + 1, "deny in the cycle after the request when Q_ENABLE is 0");
    check(qacceptn, "no accept with the deny");
    check(cfg_fetch_enable, "fetching continues when denied");
    expect_read(12'h084, 32'h5, "PM_STATUS denied");
    raise_qreqn(request);
    wait_for(SIG_QDENY, 1'b0, at, 20);
    check(at == request + 1, "deny falls after qreqn rises");
    expect_read(12'h084, 32'h0, "PM_STATUS run");
  endtask

  task automatic test_q_timeout(int limit);
    int request;
    int at;
    write_reg(12'h080, 32'h1, 4'hf);
    write_reg(12'h088, 32'(limit), 4'hf);
    write_reg(12'h010, 32'h0000000d, 4'hf);
    cp_idle = 1'b0;
    drop_qreqn(request);
    @(negedge clk);
    @(negedge clk);
    #1;
    check(!cfg_fetch_enable, "fetch stops during the drain");
    wait_for(SIG_QDENY, 1'b1, at, limit + 100);
    check(at == request + 2 + ((limit > DRAIN_SETTLE) ? limit : DRAIN_SETTLE), $sformatf(
          "deny after Q_TIMEOUT %0d in cycle %0d, request in %0d", limit, at, request));
    check(qacceptn, "no accept with the deny");
    @(negedge clk);
    #1;
    check(cfg_fetch_enable, "fetching resumes after the deny");
    raise_qreqn(request);
    wait_for(SIG_QDENY, 1'b0, at, 20);
    cp_idle = 1'b1;
    write_reg(12'h088, 32'h0001_0000, 4'hf);
  endtask

  // A SOFT_RESET written in the cycle in which the drain completes must run
  // with the clock on, and the accept must wait until it has ended.
  task automatic test_soft_reset_at_drain();
    int request;
    int reset_start;
    int reset_end;
    int accept;
    int wake;
    int at;

    write_reg(12'h080, 32'h1, 4'hf);
    write_reg(12'h010, 32'h0000000d, 4'hf);
    cp_idle = 1'b0;
    axi_idle = 2'b11;
    shim_busy_cycles = 3;
    shim_follow = 1;
    drop_qreqn(request);
    repeat (DRAIN_SETTLE + 3) @(negedge clk);
    fork
      write_reg(12'h010, 32'h0000000f, 4'h1);
      begin
        #1;
        while (!dut.u_power.soft_reset_request) begin
          @(negedge clk);
          #1;
        end
        cp_idle = 1'b1;
      end
    join_none
    wait_for(SIG_COMPUTE_RST, 1'b1, reset_start, 40);
    check(qacceptn, "no accept in the cycle the soft reset starts");
    while (compute_rst) begin
      check(qacceptn, "no accept during the soft reset");
      check(cluster_clock_enable, "clock runs for the soft reset");
      @(negedge clk);
      #1;
    end
    reset_end = cycle;
    check(reset_end - reset_start == SOFT_RESET_CYCLES, "soft reset length before the accept");
    wait fork;
    wait_for(SIG_QACCEPTN, 1'b0, accept, 100);
    check(accept > reset_end, $sformatf(
          "accept in cycle %0d after the soft reset ended in %0d", accept, reset_end));
    wait_for(SIG_ACK, 1'b1, at, 50);
    shim_follow = 0;
    raise_qreqn(wake);
    wait_for(SIG_QACCEPTN, 1'b1, at, 100);
    foreach (regs[i]) begin
      if (regs[i].name.substr(6, 9) == "TAIL" || regs[i].name.substr(6, 9) == "CTRL") model[i] = 0;
    end
    model[find_reg(12'h03c)] = 0;
    model[find_reg(12'h010)] = 32'hd;
    write_reg(12'h010, 32'h0000000c, 4'hf);
    model[find_reg(12'h010)] = 32'hc;
    write_reg(12'h080, 32'h0, 4'hf);
  endtask

  // full power-down and power-up, with a held write across the wake reset
  task automatic test_power_cycle(int drain_cycles, bit reads_in_flight);
    int request;
    int drained;
    int accept;
    int at;
    int off_cycle;
    int wake;
    int reset_start;
    int reset_end;
    int held_at;
    logic [31:0] tail_value = $urandom() & 32'hffff;
    int resumes_before;

    write_reg(12'h080, 32'h1, 4'hf);
    write_reg(12'h010, 32'h0000000d, 4'hf);
    switch_delay = $urandom_range(1, 8);
    cp_idle = 1'b0;
    axi_idle = reads_in_flight ? 2'b01 : 2'b11;
    drop_qreqn(request);
    repeat (drain_cycles) @(negedge clk);
    check(qacceptn && !qdeny, "no answer while the window drains");
    cp_idle = 1'b1;
    if (reads_in_flight) begin
      repeat (10) @(negedge clk);
      #1;
      check(qacceptn, "no accept while reads are in flight");
      axi_idle = 2'b11;
    end
    #1;
    drained = cycle;
    if (drained < request + 1 + DRAIN_SETTLE) drained = request + 1 + DRAIN_SETTLE;
    wait_for(SIG_QACCEPTN, 1'b0, accept, 100);
    check(accept == drained + 1, $sformatf("accept in cycle %0d, drained in %0d", accept, drained));
    check(!cluster_clock_enable, "cluster gate closed with the accept");
    wait_for(SIG_ISO, 1'b1, at, 10);
    check(at == accept + 1, "isolation one cycle after the accept");
    wait_for(SIG_RET, 1'b1, at, 10);
    check(at == accept + 2, "retention one cycle later");
    wait_for(SIG_DOWN, 1'b1, at, 10);
    check(at == accept + 3, "power-off request one cycle later");
    wait_for(SIG_ACK, 1'b1, at, 50);
    @(negedge clk);
    @(negedge clk);
    expect_read(12'h084, 32'h3, "PM_STATUS off");
    expect_read(12'h014, 32'h5, "STATUS.QUIESCED while off");
    // a doorbell while off is taken and raises qactive
    write_reg(12'h110, tail_value, 4'hf);
    model[find_reg(12'h110)] = tail_value;
    repeat (2) @(negedge clk);
    #1;
    check(qactive == (tail_value[15:0] != 0), "qactive follows the doorbell");
    check(!compute_rst, "no compute reset while off");

    // a resume while off waits for the compute domain
    resumes_before = resume_seen[2];
    write_reg(12'h15c, 32'h0000_0042, 4'hf);
    repeat (4) @(negedge clk);
    #1;
    check(resume_seen[2] == resumes_before, "no resume pulse while off");
    check(qactive, "a waiting resume raises qactive");

    raise_qreqn(wake);
    wait_for(SIG_DOWN, 1'b0, at, 10);
    check(at == wake + 1, "power-off request drops first");
    check(pwr_ret_req && pwr_iso_req, "retention and isolation held while power returns");
    fork
      begin
        while (!compute_rst) @(negedge clk);
        held_write(12'h130, 32'h77, held_at);
      end
      begin
        wait_for(SIG_COMPUTE_RST, 1'b1, reset_start, 100);
        check(!retained_rst, "retained state kept through the power-up reset");
        check(cluster_clock_enable, "clock runs for the power-up reset");
        check(!pwr_down_ack, "power is back before the reset");
        while (compute_rst) begin
          check(!retained_rst, "no retained reset at power-up");
          check(pwr_iso_req && pwr_ret_req, "isolated during the power-up reset");
          @(negedge clk);
          #1;
        end
        reset_end = cycle;
        wait_for(SIG_RET, 1'b0, at, 10);
        check(at == reset_end + 1, "retention drops after the reset");
        wait_for(SIG_ISO, 1'b0, at, 10);
        check(at == reset_end + 2, "isolation drops after retention");
        wait_for(SIG_QACCEPTN, 1'b1, at, 10);
        check(at == reset_end + 3, "accept rises last");
      end
    join
    check(reset_end - reset_start == SOFT_RESET_CYCLES, "power-up reset length");
    check(held_at == reset_end, $sformatf(
          "held write taken in cycle %0d, power-up reset ended in %0d", held_at, reset_end));
    model[find_reg(12'h130)] = 32'h77;
    check(cluster_clock_enable, "cluster gate open after power-up");
    @(negedge clk);
    #1;
    check(cfg_fetch_enable, "fetching resumes after power-up");
    repeat (2) @(negedge clk);
    check(resume_seen[2] == resumes_before + 1, "the held resume is sent after power-up");
    check(resume_value[2] == 16'h0042, "held resume index");
    expect_read(12'h084, 32'h0, "PM_STATUS run after power-up");
    foreach (regs[i]) begin
      if (regs[i].access == RW) begin
        expect_read(regs[i].offset, model[i], $sformatf("%s kept through power-down", regs[i].name
                    ));
      end
    end
    write_reg(12'h110, 32'h0, 4'hf);
    write_reg(12'h130, 32'h0, 4'hf);
    model[find_reg(12'h110)] = 0;
    model[find_reg(12'h130)] = 0;
    write_reg(12'h010, 32'h0000000c, 4'hf);
    write_reg(12'h080, 32'h0, 4'hf);
  endtask

  // power down and stop with the switch reporting the domain off
  task automatic power_down_for_reset();
    int at;
    write_reg(12'h080, 32'h1, 4'hf);
    cp_idle  = 1'b1;
    axi_idle = 2'b11;
    drop_qreqn(at);
    wait_for(SIG_ACK, 1'b1, at, 100);
    repeat (2) @(negedge clk);
  endtask

  // Isolation, retention and a closed gate must hold until the switch reports
  // power back, and the compute domain and its retained state are then reset
  // for 16 cycles before isolation drops.
  task automatic check_reset_wake(output int reset_end);
    int reset_start;
    bit first = 1;
    while (pwr_down_ack) begin
      check(pwr_iso_req, "isolated while the switch reports the domain off");
      check(pwr_ret_req, "retention held while the switch reports the domain off");
      check(!pwr_down_req, "power-up requested after the cluster reset");
      check(first || !cluster_clock_enable, "cluster gate closed while the domain is off");
      check(!qacceptn, "no accept while the domain is off");
      first = 0;
      @(negedge clk);
      #1;
    end
    wait_for(SIG_COMPUTE_RST, 1'b1, reset_start, 20);
    while (compute_rst) begin
      check(pwr_iso_req, "isolated during the power-up reset");
      check(retained_rst, "retained state reset after a cluster reset while off");
      check(cluster_clock_enable && !pwr_down_ack, "power-up reset clocked and powered");
      check(!qacceptn, "no accept during the power-up reset");
      @(negedge clk);
      #1;
    end
    reset_end = cycle;
    check(reset_end - reset_start == SOFT_RESET_CYCLES, "power-up reset length");
  endtask

  // A cluster reset while the switch holds the domain off drops the power-off
  // request at once, and the reset ends before the switch reports power back.
  task automatic test_reset_while_off();
    int at;
    int reset_end;

    switch_delay = 6;
    power_down_for_reset();

    rst   = 1'b1;
    qreqn = 1'b1;
    repeat (2) @(negedge clk);
    rst = 1'b0;
    model_reset();
    #1;
    check(!pwr_down_req, "power-off request dropped by the cluster reset");
    check(pwr_down_ack, "switch still off after the cluster reset");

    check_reset_wake(reset_end);
    wait_for(SIG_ISO, 1'b0, at, 10);
    check(at == reset_end + 2, "isolation drops after retention");
    check(!qacceptn, "accept rises after isolation");
    wait_for(SIG_QACCEPTN, 1'b1, at, 10);
    check(at == reset_end + 3, "accept rises last");
    expect_read(12'h084, 32'h0, "PM_STATUS run after power-up");
  endtask

  // The controller keeps qreqn low through the reset. The domain is reset
  // after power returns and then taken down again without an accept, and a
  // later qreqn rise wakes it as usual.
  task automatic test_reset_while_off_quiesced();
    int at;
    int reset_end;
    int wake;

    switch_delay = 9;
    power_down_for_reset();

    rst = 1'b1;
    repeat (5) @(negedge clk);
    rst = 1'b0;
    model_reset();
    #1;
    check(pwr_down_ack, "switch still off after the cluster reset");

    fork
      begin
        check_reset_wake(reset_end);
        wait_for(SIG_ISO, 1'b0, at, 10);
        wait_for(SIG_ISO, 1'b1, at, 10);
        wait_for(SIG_DOWN, 1'b1, at, 10);
        check(pwr_iso_req && pwr_ret_req && !cluster_clock_enable, "taken down again in order");
        wait_for(SIG_ACK, 1'b1, at, 50);
      end
      begin
        while (!pwr_down_req || !pwr_down_ack) begin
          check(!qacceptn && !qdeny, "no answer while qreqn stays low");
          @(negedge clk);
          #1;
        end
      end
    join
    repeat (2) @(negedge clk);
    expect_read(12'h084, 32'h3, "PM_STATUS off again");

    raise_qreqn(wake);
    wait_for(SIG_COMPUTE_RST, 1'b1, at, 50);
    while (compute_rst) begin
      check(!retained_rst, "no retained reset on a later power-up");
      @(negedge clk);
      #1;
    end
    wait_for(SIG_QACCEPTN, 1'b1, at, 10);
    expect_read(12'h084, 32'h0, "PM_STATUS run after power-up");
  endtask

  // The switch reports power back in the last cycle of the reset, so the
  // domain must be clocked in that cycle and the cluster leaves reset running.
  task automatic test_reset_power_back_last();
    switch_delay = 5;
    power_down_for_reset();

    rst   = 1'b1;
    qreqn = 1'b1;
    #1;
    while (pwr_down_ack) begin
      @(negedge clk);
      #1;
    end
    check(cluster_clock_enable && compute_rst && retained_rst,
          "domain clocked in reset as soon as power is back");
    @(negedge clk);
    rst = 1'b0;
    model_reset();
    #1;
    check(!pwr_iso_req && !pwr_ret_req && !pwr_down_req, "no power requests after the reset");
    check(qacceptn && !qdeny && cluster_clock_enable, "running after the reset");
    check(!compute_rst && !retained_rst, "compute domain leaves reset with the cluster");
    expect_read(12'h084, 32'h0, "PM_STATUS run after the reset");
  endtask

  // The controller holds qreqn low across a cluster reset that ends with the
  // switch reporting power. The request is draining (mode 0), accepted with
  // the power-off not yet acknowledged (mode 1), made during the reset
  // (mode 2), or raised again in the last cycle of the reset (mode 3). The
  // reset accepts a request still low at its last edge, and the domain is
  // then taken down in order and woken by a later qreqn rise.
  localparam int REQUEST_DRAINING = 0;
  localparam int REQUEST_ACCEPTED = 1;
  localparam int REQUEST_IN_RESET = 2;
  localparam int REQUEST_RAISED = 3;

  task automatic test_reset_request_low(int mode);
    int at;
    int reset_end;
    int down_end;
    int wake;
    int power_start;

    write_reg(12'h080, 32'h1, 4'hf);
    cp_idle = mode == REQUEST_ACCEPTED;
    axi_idle = 2'b11;
    switch_delay = 12;
    if (mode != REQUEST_IN_RESET) begin
      drop_qreqn(at);
      if (mode == REQUEST_ACCEPTED) begin
        wait_for(SIG_DOWN, 1'b1, at, 50);
        check(!qacceptn && !pwr_down_ack, "accepted, power-off not yet acknowledged");
      end else begin
        repeat (DRAIN_SETTLE + 3) @(negedge clk);
        #1;
        check(qacceptn && !qdeny, "request still draining before the reset");
      end
    end

    @(negedge clk);
    rst = 1'b1;
    @(negedge clk);
    if (mode == REQUEST_IN_RESET) qreqn = 1'b0;
    repeat (2) @(negedge clk);
    if (mode == REQUEST_RAISED) qreqn = 1'b1;
    @(negedge clk);
    rst = 1'b0;
    model_reset();
    cp_idle = 1'b1;
    #1;
    reset_end = cycle;
    check(!qdeny && !pwr_down_ack, "no deny and power on after the reset");

    if (mode == REQUEST_RAISED) begin
      check(qacceptn && cluster_clock_enable, "running after a reset that ends with qreqn high");
      check(!pwr_iso_req && !pwr_ret_req && !pwr_down_req, "no power requests after the reset");
      repeat (4) @(negedge clk);
      #1;
      check(qacceptn && !cfg_fetch_enable,
            "still running after the reset, fetch at its reset value");
      expect_read(12'h084, 32'h0, "PM_STATUS run after the reset");
      return;
    end

    // taken down as after an accept, with qacceptn low throughout
    check(!qacceptn, "request held across the reset is accepted");
    check(cluster_clock_enable, "gate still open in the first cycle after the reset");
    check(!pwr_iso_req && !pwr_ret_req && !pwr_down_req, "power requests at reset values");
    fork
      begin
        wait_for(SIG_ISO, 1'b1, at, 10);
        check(at == reset_end + 1, "isolation in the cycle after the reset");
        check(!cluster_clock_enable, "gate closed with isolation");
        wait_for(SIG_RET, 1'b1, at, 10);
        check(at == reset_end + 2, "retention one cycle later");
        wait_for(SIG_DOWN, 1'b1, at, 10);
        check(at == reset_end + 3, "power-off request one cycle later");
        wait_for(SIG_ACK, 1'b1, down_end, 50);
      end
      begin
        while (!pwr_down_ack) begin
          check(!qacceptn && !qdeny, "no accept rise or deny while qreqn stays low");
          check(!compute_rst, "no compute reset on the way down");
          @(negedge clk);
          #1;
        end
      end
    join
    repeat (2) @(negedge clk);
    expect_read(12'h084, 32'h3, "PM_STATUS off after the reset");
    expect_read(12'h014, 32'h5, "STATUS.QUIESCED after the reset");

    // the cluster reset cleared the retained state, so the power-up does not
    raise_qreqn(wake);
    wait_for(SIG_COMPUTE_RST, 1'b1, power_start, 100);
    while (compute_rst) begin
      check(!retained_rst, "no retained reset on the power-up after the reset");
      check(!qacceptn && pwr_iso_req, "isolated during the power-up reset");
      @(negedge clk);
      #1;
    end
    wait_for(SIG_QACCEPTN, 1'b1, at, 10);
    check(at == cycle && qreqn, "accept rises with qreqn high");
    check(!pwr_iso_req && !pwr_ret_req && cluster_clock_enable, "running after the power-up");
    expect_read(12'h084, 32'h0, "PM_STATUS run after the power-up");
  endtask

  task automatic test_qactive();
    int r = $urandom_range(0, RINGS - 1);
    for (int t = 0; t < RINGS; t++) write_reg(12'(12'h110 + 12'h20 * t), 32'h0, 4'hf);
    ring_head = '0;
    @(negedge clk);
    #1;
    check(!qactive, "quiet cluster");
    window_count = 7'd3;
    repeat (2) @(negedge clk);
    #1;
    check(qactive, "qactive with a full window");
    window_count = 7'd0;
    repeat (2) @(negedge clk);
    xch_pending = 1'b1;
    repeat (2) @(negedge clk);
    #1;
    check(qactive, "qactive with a packet waiting");
    xch_pending = 1'b0;
    write_reg(12'(12'h110 + 12'h20 * r), 32'h5, 4'hf);
    repeat (2) @(negedge clk);
    #1;
    check(qactive, "qactive with a doorbell");
    ring_head[r*16+:16] = 16'h5;
    repeat (2) @(negedge clk);
    #1;
    check(!qactive, "quiet once the head catches up");
    write_reg(12'(12'h110 + 12'h20 * r), 32'h0, 4'hf);
    ring_head = '0;
  endtask

  // Size writes while the domain is off and during its power-up reset. The
  // command processor is stood in for by the ring_head and cpl_tail inputs,
  // which keep the positions from before the power-down until the domain has
  // taken the size write.
  task automatic test_size_write_off();
    int at;
    int wake;
    int pulses_before[RINGS + 1];
    int qactive_cycles;
    bit watching;
    logic [31:0] value;

    write_reg(12'h010, 32'h0000000c, 4'hf);
    write_reg(12'h080, 32'h1, 4'hf);
    cp_idle = 1'b1;
    axi_idle = 2'b11;
    window_count = 7'd0;
    switch_delay = $urandom_range(1, 8);
    for (int r = 0; r < RINGS; r++) begin
      write_reg(12'(12'h110 + 12'h20 * r), 32'(4 + r), 4'hf);
      ring_head[r*16+:16] = 16'(4 + r);
    end
    cpl_tail = 16'd4;
    write_reg(12'h03c, 32'd4, 4'hf);
    repeat (2) @(negedge clk);
    #1;
    check(!qactive, "rings empty before the power-down");
    for (int p = 0; p <= RINGS; p++) pulses_before[p] = size_pulses_seen[p];

    drop_qreqn(at);
    wait_for(SIG_ACK, 1'b1, at, 200);
    qactive_cycles = 0;
    watching = 1;
    fork
      while (watching) begin
        @(negedge clk);
        #1;
        if (qactive) qactive_cycles++;
      end
      // the command processor takes a pulse only at an edge that reaches it
      while (watching) begin
        @(posedge clk);
        if (cluster_clock_enable && !compute_rst) begin
          for (int r = 0; r < RINGS; r++) begin
            if (cfg_ring_size_write[r]) ring_head[r*16+:16] <= '0;
          end
          if (cfg_cpl_size_write) cpl_tail <= '0;
        end
      end
    join_none

    // ring 1 and the completion ring while off
    write_reg(12'h128, 32'd5, 4'hf);
    write_reg(12'h038, 32'd6, 4'hf);
    repeat (4) @(negedge clk);
    expect_read(12'h12c, 32'h0, "RING_HEAD after a size write while off");
    expect_read(12'h130, 32'h0, "RING_TAIL after a size write while off");
    expect_read(12'h040, 32'h0, "CPL_TAIL after a size write while off");
    expect_read(12'h03c, 32'h0, "CPL_HEAD after a size write while off");
    expect_read(12'h10c, 32'd4, "RING_HEAD of a ring not written");

    // ring 2 during the power-up reset
    raise_qreqn(wake);
    wait_for(SIG_COMPUTE_RST, 1'b1, at, 200);
    write_reg(12'h148, 32'd7, 4'hf);
    check(compute_rst && pwr_iso_req, "size write taken during the power-up reset");
    expect_read(12'h14c, 32'h0, "RING_HEAD after a size write in the power-up reset");
    wait_for(SIG_QACCEPTN, 1'b1, at, 200);
    repeat (4) @(negedge clk);
    #1;
    for (int p = 0; p <= RINGS; p++) begin
      check(size_pulses_seen[p] == pulses_before[p] + ((p == 1 || p == 2 || p == RINGS) ? 1 : 0),
            $sformatf("size write %0d sent once after power-up (%0d pulses)", p,
                      size_pulses_seen[p] - pulses_before[p]));
    end

    repeat (2) @(negedge clk);
    watching = 0;
    check(qactive_cycles == 0, $sformatf("qactive low through the size writes (%0d cycles high)",
                                         qactive_cycles));
    for (int r = 0; r < RINGS; r++) begin
      expect_read(12'(12'h10c + 12'h20 * r), (r == 1 || r == 2) ? 32'h0 : 32'(4 + r),
                  "RING_HEAD after power-up");
    end
    expect_read(12'h040, 32'h0, "CPL_TAIL after power-up");
    for (int r = 0; r < RINGS; r++) write_reg(12'(12'h110 + 12'h20 * r), 32'h0, 4'hf);
    ring_head = '0;
    write_reg(12'h080, 32'h0, 4'hf);
  endtask

  // clock gates
  task automatic test_gates();
    int unit;
    int start;
    int last;
    int at;
    write_reg(12'h010, 32'h0000000c, 4'hf);
    repeat (GATE_HOLD + 4) @(negedge clk);
    #1;
    check(unit_clock_enable == 9'b1, "only the command processor runs when idle");
    check(unit_clock_ready == 9'b1, "ready matches the idle gates");
    for (int trial = 0; trial < 40; trial++) begin
      do unit = $urandom_range(1, NUM_UNITS - 1); while (!UNITS_PRESENT[unit]);
      @(negedge clk);
      unit_lookahead[unit] = 1'b1;
      #1;
      start = cycle;
      @(negedge clk);
      #1;
      check(unit_clock_enable[unit] && !unit_clock_ready[unit], "gate opens in the next cycle");
      @(negedge clk);
      #1;
      check(unit_clock_ready[unit], "ready one cycle after the gate opens");
      if (unit == `DBF_UNIT_MEM) begin
        check(unit_clock_enable[`DBF_UNIT_NTT], "the NTT gate follows the memory unit");
      end
      repeat ($urandom_range(0, 5)) @(negedge clk);
      unit_busy[unit] = 1'b1;
      @(negedge clk);
      unit_lookahead[unit] = 1'b0;
      repeat ($urandom_range(
          0, 20
      )) begin
        @(negedge clk);
        #1;
        check(unit_clock_enable[unit] && unit_clock_ready[unit], "gate open while busy");
      end
      @(negedge clk);
      unit_busy[unit] = 1'b0;
      #1;
      last = cycle - 1;
      if ($urandom_range(0, 3) == 0) begin
        // activity again inside the hold time keeps the gate open
        repeat ($urandom_range(1, GATE_HOLD - 1)) @(negedge clk);
        unit_busy[unit] = 1'b1;
        @(negedge clk);
        unit_busy[unit] = 1'b0;
        #1;
        last = cycle - 1;
      end
      wait_for(SIG_UNIT + unit, 1'b0, at, 100);
      check(at == last + GATE_HOLD + 1, $sformatf(
            "unit %0d gate closed in cycle %0d, last active %0d", unit, at, last));
      check(!unit_clock_ready[unit], "ready falls with the gate");
    end

    // absent units stay closed
    unit_lookahead = ~UNITS_PRESENT;
    repeat (3) @(negedge clk);
    #1;
    check((unit_clock_enable & ~UNITS_PRESENT) == '0, "absent units never clocked");
    unit_lookahead = '0;

    // gating off keeps every present gate open
    write_reg(12'h010, 32'h00000004, 4'hf);
    repeat (GATE_HOLD + 4) @(negedge clk);
    #1;
    check(unit_clock_enable == UNITS_PRESENT, "GATE_ENABLE 0 opens every gate");
    check(unit_clock_ready == UNITS_PRESENT, "and every gate reports ready");
    write_reg(12'h010, 32'h0000000c, 4'hf);
    repeat (GATE_HOLD + 4) @(negedge clk);
    #1;
    check(unit_clock_enable == 9'b1, "gates close again");

    // every gate runs during a compute reset
    shim_busy_cycles = 0;
    shim_follow = 1;
    write_reg(12'h010, 32'h0000000e, 4'h1);
    @(negedge clk);
    #1;
    while (compute_rst) begin
      check(unit_clock_enable == UNITS_PRESENT, "every gate open in compute reset");
      @(negedge clk);
      #1;
    end
    shim_follow = 0;
    repeat (4) @(negedge clk);
    write_reg(12'h010, 32'h0000000c, 4'hf);
    model[find_reg(12'h010)] = 32'hc;
    for (int rr = 0; rr < RINGS; rr++) begin
      model[find_reg(12'(12'h110+12'h20*rr))] = 0;
      model[find_reg(12'(12'h114+12'h20*rr))] = 0;
    end
    model[find_reg(12'h03c)] = 0;
  endtask

  int request;
  int at;

  initial begin
    void'($urandom(SEED));
    rst = 1'b1;
    cluster_id = 2'd2;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_rready = 1'b0;
    qreqn = 1'b1;
    ring_head = '0;
    ring_halted = '0;
    ring_fail_status = '0;
    ring_fail_index = '0;
    ring_in_window = '0;
    cpl_tail = '0;
    evt_cpl_written = 1'b0;
    evt_ring_halt = 1'b0;
    evt_cpl_error = 1'b0;
    evt_cpl_error_resp = '0;
    evt_cpl_error_addr = '0;
    cp_idle = 1'b1;
    window_count = '0;
    unit_lookahead = '0;
    unit_busy = '0;
    axi_idle = 2'b11;
    xch_pending = 1'b0;
    switch_delay = 3;
    shim_busy_cycles = 0;
    shim_follow = 0;
    build_map();
    model_reset();
    for (int p = 0; p <= RINGS; p++) begin
      size_pulses_expected[p] = 0;
      size_pulses_seen[p] = 0;
    end
    for (int r = 0; r < RINGS; r++) resume_seen[r] = 0;
    repeat (4) @(negedge clk);
    rst = 1'b0;

    if ($test$plusargs("reset_off")) begin
      test_reset_while_off();
      test_reset_while_off_quiesced();
      test_reset_power_back_last();
      $display("PASS tb_dbf_pmr reset_off: %0d checks", checks);
      $finish;
    end

    test_header();
    test_reset_values();
    test_access(400);
    test_status_inputs();
    test_w1c();
    test_coalescing();
    test_resume();
    test_soft_reset(0, 12'h110);
    test_soft_reset(90, 12'h110);
    test_soft_reset(8, 12'h11c);
    test_cluster_reset();
    test_q_disabled();
    test_q_timeout(100);
    test_q_timeout(2);
    test_power_cycle(30, 0);
    test_power_cycle(0, 1);
    test_power_cycle(200, 0);
    test_soft_reset_at_drain();
    test_reset_request_low(REQUEST_DRAINING);
    test_reset_request_low(REQUEST_ACCEPTED);
    test_reset_request_low(REQUEST_IN_RESET);
    test_reset_request_low(REQUEST_RAISED);
    test_qactive();
    test_size_write_off();
    test_gates();
    test_access(200);

    if (checks == 0) $fatal(1, "no checks ran");
    $display("PASS tb_dbf_pmr: %0d checks", checks);
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > 400000) $fatal(1, "timeout");
  end

endmodule
