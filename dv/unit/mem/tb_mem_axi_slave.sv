module tb_mem_axi_slave
  import tb_mem_pkg::*;
#(
    parameter int SEED = 1,
    parameter int PORT = 0
) (
    input  logic         clk,
    input  logic         rst,
    input  logic         awvalid,
    output logic         awready,
    input  logic [  5:0] awid,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic         wvalid,
    output logic         wready,
    input  logic [511:0] wdata,
    input  logic [ 63:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  5:0] bid,
    output logic [  1:0] bresp,
    input  logic         arvalid,
    output logic         arready,
    input  logic [  5:0] arid,
    input  logic [ 63:0] araddr,
    input  logic [  7:0] arlen,
    output logic         rvalid,
    input  logic         rready,
    output logic [  5:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output int           pending
);

  typedef struct {
    int unsigned     tag;
    bit [5:0]        id;
    longint unsigned addr;
    int              len;
    int              beat;
    longint unsigned due;
    bit [1:0]        resp;
  } burst_t;

  burst_t                 reads          [$];
  burst_t                 writes_w       [$];
  burst_t                 writes_b       [$];
  beat_t                  wdata_q        [int unsigned][$];
  bit              [63:0] wstrb_q        [int unsigned][$];
  longint unsigned        now;
  int unsigned            next_tag;
  int unsigned            r_tag;
  int unsigned            b_tag;
  int unsigned            seed_state;
  int unsigned            last_tag;
  bit                     last_tag_valid;

  function automatic int unsigned roll();
    seed_state = seed_state * 1103515245 + 12345 + SEED;
    return (seed_state >> 8) % 100;
  endfunction

  function automatic int find(ref burst_t list[$], input int unsigned tag);
    foreach (list[i]) if (list[i].tag == tag) return i;
    return -1;
  endfunction

  // one burst per id is eligible, the oldest, so each id stays in order
  function automatic int pick(ref burst_t list[$], input bit avoid_last = 1'b0);
    int candidates[$];
    bit [63:0] seen;
    seen = 0;
    foreach (list[i]) begin
      if (!seen[list[i].id]) begin
        seen[list[i].id] = 1'b1;
        if (list[i].due <= now && !range_held(list[i].addr, list[i].len)) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    // strict interleaving: the burst of the previous beat only when nothing else is due
    if (avoid_last && candidates.size() > 1) begin
      foreach (candidates[i]) begin
        if (last_tag_valid && list[candidates[i]].tag == last_tag) begin
          candidates.delete(i);
          break;
        end
      end
    end
    return candidates[roll()%candidates.size()];
  endfunction

  initial seed_state = SEED;

  always @(posedge clk) begin
    int index;
    if (rst) begin
      reads.delete();
      writes_w.delete();
      writes_b.delete();
      wdata_q.delete();
      wstrb_q.delete();
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      now = 0;
      last_tag_valid = 1'b0;
    end else begin
      now++;

      // address channels
      if (arvalid && arready) begin
        reads.push_back('{next_tag, arid, araddr, int'(arlen), 0, now + read_latency,
                        range_resp(araddr, int'(arlen))});
        next_tag++;
      end
      if (awvalid && awready) begin
        writes_w.push_back('{next_tag, awid, awaddr, int'(awlen), 0, 0,
                           range_resp(awaddr, int'(awlen))});
        next_tag++;
      end
      arready <= roll() < ready_percent;
      awready <= roll() < ready_percent;

      // write data follows aw order
      if (wvalid && wready) begin
        if (writes_w.size() == 0) $fatal(1, "slave: w beat without a burst");
        wdata_q[writes_w[0].tag].push_back(wdata);
        wstrb_q[writes_w[0].tag].push_back(wstrb);
        if (wlast != (writes_w[0].beat == writes_w[0].len))
          $fatal(
              1, "slave: wlast %0d at beat %0d of %0d", wlast, writes_w[0].beat, writes_w[0].len + 1
          );
        writes_w[0].beat++;
        if (wlast) begin
          writes_w[0].due = now + 1 + (write_latency * (50 + roll() / 2)) / 100;
          writes_b.push_back(writes_w[0]);
          void'(writes_w.pop_front());
        end
      end
      wready <= (writes_w.size() > 0 || (awvalid && awready)) && (roll() < ready_percent);

      // read data, any eligible burst, interleaved beat by beat
      if (rvalid && rready) begin
        int open;
        read_beats[PORT]++;
        index = find(reads, r_tag);
        reads[index].beat++;
        if (reads[index].beat > reads[index].len) begin
          reads.delete(index);
          foreach (reads[i]) begin
            if (reads[i].tag < r_tag) begin
              read_overtakes[PORT]++;
              break;
            end
          end
        end

        // a beat of another burst while the previous one is still open
        if (last_tag_valid && last_tag != r_tag && find(reads, last_tag) >= 0)
          read_switches[PORT]++;
        last_tag = r_tag;
        last_tag_valid = 1'b1;
        open = 0;
        foreach (reads[i]) if (reads[i].beat > 0) open++;
        if (open > read_open_max[PORT]) read_open_max[PORT] = open;
      end
      if (!rvalid || rready) begin
        index = interleave ? -1 : find(reads, r_tag);
        if (index < 0) index = pick(reads, interleave && interleave_strict);
        if (index >= 0 && roll() < valid_percent) begin
          r_tag = reads[index].tag;
          rvalid <= 1'b1;
          rid <= reads[index].id;
          rdata <= read_beat(reads[index].addr + 64 * reads[index].beat);
          rresp <= beat_errors ? range_resp(
              reads[index].addr + 64 * reads[index].beat, 0
          ) : reads[index].resp;
          rlast <= (reads[index].beat == reads[index].len);
        end else begin
          rvalid <= 1'b0;
        end
      end

      // write responses, memory updated as the response is taken
      if (bvalid && bready) begin
        index = find(writes_b, b_tag);
        if (writes_b[index].resp == 2'b00) begin
          for (int i = 0; i <= writes_b[index].len; i++) begin
            write_beat(writes_b[index].addr + 64 * i, wdata_q[b_tag][i], wstrb_q[b_tag][i]);
          end
        end
        wdata_q.delete(b_tag);
        wstrb_q.delete(b_tag);
        writes_b.delete(index);
      end
      if (!bvalid || bready) begin
        index = pick(writes_b);
        if (index >= 0 && roll() < valid_percent) begin
          b_tag = writes_b[index].tag;
          bvalid <= 1'b1;
          bid    <= writes_b[index].id;
          bresp  <= writes_b[index].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
    pending = reads.size() + writes_w.size() + writes_b.size();
  end

endmodule
