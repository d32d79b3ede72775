`include "dbf_defs.vh"

module dbf_tb_hbm_port #(
    parameter int PORT = 0
) (
    input  logic                       clk,
    input  logic                       rst,
    input  logic                       awvalid,
    output logic                       awready,
    input  logic [  `DBF_AXI_ID_W-1:0] awid,
    input  logic [    `DBF_ADDR_W-1:0] awaddr,
    input  logic [ `DBF_AXI_LEN_W-1:0] awlen,
    input  logic                       wvalid,
    output logic                       wready,
    input  logic [`DBF_AXI_DATA_W-1:0] wdata,
    input  logic [`DBF_AXI_STRB_W-1:0] wstrb,
    input  logic                       wlast,
    output logic                       bvalid,
    input  logic                       bready,
    output logic [  `DBF_AXI_ID_W-1:0] bid,
    output logic [                1:0] bresp,
    input  logic                       arvalid,
    output logic                       arready,
    input  logic [  `DBF_AXI_ID_W-1:0] arid,
    input  logic [    `DBF_ADDR_W-1:0] araddr,
    input  logic [ `DBF_AXI_LEN_W-1:0] arlen,
    output logic                       rvalid,
    input  logic                       rready,
    output logic [  `DBF_AXI_ID_W-1:0] rid,
    output logic [`DBF_AXI_DATA_W-1:0] rdata,
    output logic [                1:0] rresp,
    output logic                       rlast
);

  import dbf_tb_pkg::*;

  typedef struct {
    bit [`DBF_AXI_ID_W-1:0] id;
    longint unsigned addr;
    int beats;
    int sent;
    longint unsigned due;
  } burst_t;

  typedef struct {
    line_t data;
    bit [63:0] strobe;
    bit last;
  } wbeat_t;

  typedef struct {
    bit [`DBF_AXI_ID_W-1:0] id;
    longint unsigned addr;
    int beats;
    line_t data[$];
    bit [63:0] strobe[$];
    longint unsigned due;
  } wburst_t;

  longint unsigned cycle;
  int cluster;
  burst_t reads[$];
  burst_t writes_waiting[$];
  wbeat_t wbeats[$];
  wburst_t writes_done[$];
  int current_read;
  bit r_busy;
  bit b_busy;

  // statistics, the peaks over transfer IDs only
  int reads_outstanding;
  int writes_outstanding;
  int transfer_reads;
  int transfer_writes;
  int transfer_reads_max;
  int transfer_writes_max;
  longint unsigned read_beats;
  longint unsigned write_beats;

  function automatic bit chance(int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  // oldest read burst of each ID whose latency has passed
  function automatic int pick_read();
    int eligible[$];
    bit [63:0] id_seen = '0;
    foreach (reads[i]) begin
      if (id_seen[reads[i].id]) continue;
      id_seen[reads[i].id] = 1;
      if (reads[i].due <= cycle) eligible.push_back(i);
    end
    if (eligible.size() == 0) return -1;
    return eligible[$urandom()%eligible.size()];
  endfunction

  function automatic int pick_write();
    int eligible[$];
    bit [63:0] id_seen = '0;
    foreach (writes_done[i]) begin
      if (id_seen[writes_done[i].id]) continue;
      id_seen[writes_done[i].id] = 1;
      if (writes_done[i].due <= cycle) eligible.push_back(i);
    end
    if (eligible.size() == 0) return -1;
    return eligible[$urandom()%eligible.size()];
  endfunction

  function automatic bit [1:0] burst_resp(longint unsigned addr, int beats);
    bit [1:0] resp = 2'b00;
    for (int b = 0; b < beats; b++) begin
      bit [1:0] beat_resp = hbm_resp(addr + 64 * b, 1'b1);
      if (beat_resp == 2'b10 || resp == 2'b00) resp = beat_resp;
    end
    return resp;
  endfunction

  function automatic void report();
    $display("port %0d: %0d reads, %0d writes waiting for data, %0d data beats, %0d writes waiting to answer", PORT,
             reads.size(), writes_waiting.size(), wbeats.size(), writes_done.size());
  endfunction

  initial cluster = cluster_of_path($sformatf("%m"));

  always @(posedge clk) begin
    cycle++;
    if (rst) begin
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      reads.delete();
      writes_waiting.delete();
      wbeats.delete();
      writes_done.delete();
      r_busy = 0;
      b_busy = 0;
      reads_outstanding = 0;
      writes_outstanding = 0;
      transfer_reads = 0;
      transfer_writes = 0;
    end else begin
      // read address
      if (arvalid && arready) begin
        burst_t burst;
        burst.id = arid;
        burst.addr = araddr;
        burst.beats = int'(arlen) + 1;
        burst.sent = 0;
        burst.due = cycle + hbm_latency(cluster, araddr, 1'b0);
        if (verbose) $display("[%0t] port %0d read id %0d addr 0x%0x beats %0d", $time, PORT, arid, araddr, burst.beats);
        reads.push_back(burst);
        if (hbm_log[cluster]) hbm_reads_seen[cluster].push_back('{araddr, burst.beats, $time / 2500});
        reads_outstanding++;
        if (int'(arid) < `DBF_AXI_MAX_READS) transfer_reads++;
        if (transfer_reads > transfer_reads_max) transfer_reads_max = transfer_reads;
      end
      arready <= chance(hbm_read_ready_pct);

      // read data, sampled from memory when the beat is first offered
      if (rvalid && rready) begin
        reads[current_read].sent++;
        read_beats++;
        if (reads[current_read].sent == reads[current_read].beats) begin
          if (int'(reads[current_read].id) < `DBF_AXI_MAX_READS) transfer_reads--;
          reads.delete(current_read);
          reads_outstanding--;
          r_busy = 0;
        end
        rvalid <= 1'b0;
      end
      if (!(rvalid && !rready)) begin
        int pick;
        if (r_busy && !hbm_interleave) pick = current_read;
        else pick = pick_read();
        if (pick >= 0 && chance(hbm_valid_pct)) begin
          longint unsigned beat_addr;
          beat_addr = reads[pick].addr + 64 * reads[pick].sent;
          current_read = pick;
          r_busy = 1;
          rvalid <= 1'b1;
          rid <= reads[pick].id;
          rresp <= hbm_resp(beat_addr);
          rdata <= hbm_resp(beat_addr) == 2'b00 ? hbm_peek(beat_addr) : {16{32'hbad0_bad0}};
          rlast <= reads[pick].sent + 1 == reads[pick].beats;
          if (verbose)
            $display("[%0t] port %0d R beat addr 0x%0x word0 0x%08x", $time, PORT, beat_addr, hbm_word(beat_addr));
        end
      end

      // write address and data
      if (awvalid && awready) begin
        burst_t burst;
        burst.id = awid;
        burst.addr = awaddr;
        burst.beats = int'(awlen) + 1;
        if (verbose) $display("[%0t] port %0d write id %0d addr 0x%0x beats %0d", $time, PORT, awid, awaddr, burst.beats);
        writes_waiting.push_back(burst);
        if (hbm_log[cluster]) hbm_writes_seen[cluster].push_back('{awaddr, burst.beats, $time / 2500});
        writes_outstanding++;
        if (int'(awid) < `DBF_AXI_MAX_WRITES) transfer_writes++;
        if (transfer_writes > transfer_writes_max) transfer_writes_max = transfer_writes;
      end
      awready <= chance(hbm_write_ready_pct);
      if (wvalid && wready) begin
        wbeat_t beat;
        beat.data = wdata;
        beat.strobe = wstrb;
        beat.last = wlast;
        wbeats.push_back(beat);
        write_beats++;
        if (verbose) $display("[%0t] port %0d W beat last %0d strobe 0x%016x", $time, PORT, wlast, wstrb);
      end
      wready <= chance(hbm_write_ready_pct);

      // pair a burst's beats with its address
      while (writes_waiting.size() != 0 && wbeats.size() >= writes_waiting[0].beats) begin
        wburst_t done;
        done.data.delete();
        done.strobe.delete();
        done.id = writes_waiting[0].id;
        done.addr = writes_waiting[0].addr;
        done.beats = writes_waiting[0].beats;
        for (int b = 0; b < done.beats; b++) begin
          done.data.push_back(wbeats[0].data);
          done.strobe.push_back(wbeats[0].strobe);
          wbeats.pop_front();
        end
        done.due = cycle + hbm_latency(cluster, done.addr, 1'b1);
        writes_done.push_back(done);
        writes_waiting.pop_front();
      end

      // write response; memory changes when the response is offered
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        b_busy = 0;
        writes_outstanding--;
        if (int'(bid) < `DBF_AXI_MAX_WRITES) transfer_writes--;
      end
      if (!(bvalid && !bready) && !b_busy) begin
        int pick;
        pick = pick_write();
        if (pick >= 0 && chance(hbm_valid_pct)) begin
          bit [1:0] resp;
          resp = burst_resp(writes_done[pick].addr, writes_done[pick].beats);
          if (verbose && writes_done[pick].beats == 1)
            $display("[%0t] port %0d write 0x%0x strobe 0x%016x data 0x%0128x", $time, PORT, writes_done[pick].addr,
                     writes_done[pick].strobe[0], writes_done[pick].data[0]);
          if (resp == 2'b00) begin
            for (int b = 0; b < writes_done[pick].beats; b++)
              hbm_poke(writes_done[pick].addr + 64 * b, writes_done[pick].data[b], writes_done[pick].strobe[b]);
          end
          if (hbm_log[cluster])
            hbm_responses_seen[cluster].push_back('{writes_done[pick].addr, writes_done[pick].beats, $time / 2500});
          bvalid <= 1'b1;
          bid <= writes_done[pick].id;
          bresp <= resp;
          b_busy = 1;
          writes_done.delete(pick);
        end
      end
    end
  end

endmodule
