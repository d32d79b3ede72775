`include "dbf_defs.vh"

module dbf_axi4_sva #(
    parameter int MAX_READS = `DBF_AXI_MAX_READS,
    parameter int MAX_WRITES = `DBF_AXI_MAX_WRITES,
    parameter int MAX_BEATS = `DBF_AXI_BURST_BEATS,
    parameter int RING_READ_BEATS = 0,
    parameter int RING_WRITES = 0
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       awvalid,
    input logic                       awready,
    input logic [  `DBF_AXI_ID_W-1:0] awid,
    input logic [    `DBF_ADDR_W-1:0] awaddr,
    input logic [ `DBF_AXI_LEN_W-1:0] awlen,
    input logic [                2:0] awsize,
    input logic [                1:0] awburst,
    input logic                       awlock,
    input logic [                3:0] awcache,
    input logic [                2:0] awprot,
    input logic                       wvalid,
    input logic                       wready,
    input logic [`DBF_AXI_DATA_W-1:0] wdata,
    input logic [`DBF_AXI_STRB_W-1:0] wstrb,
    input logic                       wlast,
    input logic                       bvalid,
    input logic                       bready,
    input logic [  `DBF_AXI_ID_W-1:0] bid,
    input logic                       arvalid,
    input logic                       arready,
    input logic [  `DBF_AXI_ID_W-1:0] arid,
    input logic [    `DBF_ADDR_W-1:0] araddr,
    input logic [ `DBF_AXI_LEN_W-1:0] arlen,
    input logic [                2:0] arsize,
    input logic [                1:0] arburst,
    input logic                       arlock,
    input logic [                3:0] arcache,
    input logic [                2:0] arprot,
    input logic                       rvalid,
    input logic                       rready,
    input logic [  `DBF_AXI_ID_W-1:0] rid,
    input logic                       rlast
);

  // reset seen at the previous edge; registered outputs may take one cycle to clear
  bit rst_held = 1'b0;
  always @(posedge clk) rst_held <= rst;

  wire aw_fire = awvalid && awready;
  wire w_fire = wvalid && wready;
  wire b_fire = bvalid && bready;
  wire ar_fire = arvalid && arready;
  wire r_fire = rvalid && rready;

  // Transfers own the IDs below their limits and ring traffic the IDs above,
  // and the two are counted apart. Ring reads are counted in beats.
  wire ar_ring = int'(arid) >= MAX_READS;
  wire r_ring = int'(rid) >= MAX_READS;
  wire aw_ring = int'(awid) >= MAX_WRITES;
  wire b_ring = int'(bid) >= MAX_WRITES;

  // outstanding bursts
  int reads_open;
  int writes_open;
  int ring_read_beats;
  int ring_writes;
  always @(posedge clk) begin
    if (rst) begin
      reads_open <= 0;
      writes_open <= 0;
      ring_read_beats <= 0;
      ring_writes <= 0;
    end else begin
      reads_open <= reads_open + int'(ar_fire && !ar_ring) - int'(r_fire && rlast && !r_ring);
      writes_open <= writes_open + int'(aw_fire && !aw_ring) - int'(b_fire && !b_ring);
      ring_read_beats <= ring_read_beats + (ar_fire && ar_ring ? int'(arlen) + 1 : 0) - int'(r_fire && r_ring);
      ring_writes <= ring_writes + int'(aw_fire && aw_ring) - int'(b_fire && b_ring);
    end
  end

  // W bursts against the lengths of their addresses
  int aw_beats[$];
  int w_bursts[$];
  int w_count;
  bit w_length_error;
  always @(posedge clk) begin
    if (rst) begin
      aw_beats.delete();
      w_bursts.delete();
      w_count = 0;
      w_length_error <= 1'b0;
    end else begin
      if (aw_fire) aw_beats.push_back(int'(awlen) + 1);
      if (w_fire) begin
        w_count++;
        if (wlast) begin
          w_bursts.push_back(w_count);
          w_count = 0;
        end
      end
      w_length_error <= 1'b0;
      while (aw_beats.size() != 0 && w_bursts.size() != 0) begin
        if (aw_beats[0] != w_bursts[0]) w_length_error <= 1'b1;
        aw_beats.pop_front();
        w_bursts.pop_front();
      end
      if (aw_beats.size() != 0 && w_count > aw_beats[0]) w_length_error <= 1'b1;
    end
  end

  function automatic bit crosses_4k(logic [`DBF_ADDR_W-1:0] addr, logic [`DBF_AXI_LEN_W-1:0] len);
    return ({1'b0, addr[11:6]} + {6'b0, len} + 14'd1) > 14'd64;
  endfunction

  // handshakes
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst)
    awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot}));
  a_w_hold :
  assert property (@(posedge clk) disable iff (rst)
    wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst)
    arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot}));

  // burst attributes
  a_aw_attr :
  assert property (@(posedge clk) disable iff (rst)
    awvalid |-> awsize == 3'd6 && awburst == 2'b01 && awcache == 4'b0011 && !awlock);
  a_ar_attr :
  assert property (@(posedge clk) disable iff (rst)
    arvalid |-> arsize == 3'd6 && arburst == 2'b01 && arcache == 4'b0011 && !arlock);
  a_aw_len :
  assert property (@(posedge clk) disable iff (rst) awvalid |-> int'(awlen) < MAX_BEATS);
  a_ar_len :
  assert property (@(posedge clk) disable iff (rst) arvalid |-> int'(arlen) < MAX_BEATS);
  a_aw_4k :
  assert property (@(posedge clk) disable iff (rst) awvalid |-> !crosses_4k(awaddr, awlen));
  a_ar_4k :
  assert property (@(posedge clk) disable iff (rst) arvalid |-> !crosses_4k(araddr, arlen));
  a_wlast :
  assert property (@(posedge clk) disable iff (rst) !w_length_error);

  // outstanding limits
  a_reads_open :
  assert property (@(posedge clk) disable iff (rst) reads_open <= MAX_READS);
  a_writes_open :
  assert property (@(posedge clk) disable iff (rst) writes_open <= MAX_WRITES);
  a_ring_read_beats :
  assert property (@(posedge clk) disable iff (rst) ring_read_beats <= RING_READ_BEATS);
  a_ring_writes :
  assert property (@(posedge clk) disable iff (rst) ring_writes <= RING_WRITES);
  a_no_stray_r :
  assert property (@(posedge clk) disable iff (rst)
    r_fire |-> (r_ring ? ring_read_beats > 0 : reads_open > 0) || ar_fire);
  a_no_stray_b :
  assert property (@(posedge clk) disable iff (rst)
    b_fire |-> (b_ring ? ring_writes > 0 : writes_open > 0) || aw_fire);

  // quiet in reset, allowing one cycle for registered outputs
  a_reset_quiet :
  assert property (@(posedge clk) rst && rst_held |-> !awvalid && !wvalid && !arvalid);

  c_reads_full :
  cover property (@(posedge clk) disable iff (rst) reads_open == MAX_READS);
  c_writes_full :
  cover property (@(posedge clk) disable iff (rst) writes_open == MAX_WRITES);
  c_aw_stall :
  cover property (@(posedge clk) disable iff (rst) awvalid && !awready);
  c_w_before_aw :
  cover property (@(posedge clk) disable iff (rst) w_fire && aw_beats.size() == 0);

endmodule
