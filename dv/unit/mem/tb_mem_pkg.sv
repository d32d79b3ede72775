package tb_mem_pkg;

  typedef bit [511:0] beat_t;

  // memory image, 64-byte beats, unwritten beats read as a hash of the address
  beat_t image[longint unsigned];

  // error injection by address range
  longint unsigned err_lo[$];
  longint unsigned err_hi[$];
  bit [1:0] err_resp[$];

  // responses held back by address range until the range is released
  longint unsigned hold_lo[$];
  longint unsigned hold_hi[$];

  // slave behaviour knobs
  int unsigned ready_percent = 70;
  int unsigned valid_percent = 80;
  int unsigned read_latency = 200;
  int unsigned write_latency = 200;
  bit interleave = 1'b1;
  bit interleave_strict = 1'b0;
  bit beat_errors = 1'b0;

  // read data statistics per master, kept by the slave models
  int unsigned read_switches[2];
  int unsigned read_open_max[2];
  int unsigned read_overtakes[2];
  int unsigned read_beats[2];

  function automatic beat_t fill_beat(longint unsigned index);
    beat_t value;
    bit [63:0] x;
    x = index * 64'h9e3779b97f4a7c15 + 64'h1234567;
    for (int i = 0; i < 8; i++) begin
      x = x ^ (x >> 29);
      x = x * 64'hbf58476d1ce4e5b9;
      x = x ^ (x >> 32);
      value[i*64+:64] = x;
    end
    return value;
  endfunction

  function automatic beat_t read_beat(longint unsigned addr);
    longint unsigned index = addr >> 6;
    if (image.exists(index)) return image[index];
    return fill_beat(index);
  endfunction

  function automatic void write_beat(longint unsigned addr, beat_t data, bit [63:0] strb);
    longint unsigned index = addr >> 6;
    beat_t value = read_beat(addr);
    for (int i = 0; i < 64; i++) begin
      if (strb[i]) value[i*8+:8] = data[i*8+:8];
    end
    image[index] = value;
  endfunction

  function automatic bit [31:0] read_word(longint unsigned addr);
    beat_t value = read_beat(addr);
    return value[(addr[5:0]>>2)*32+:32];
  endfunction

  function automatic void write_word(longint unsigned addr, bit [31:0] data);
    beat_t value = 0;
    value[(addr[5:0]>>2)*32+:32] = data;
    write_beat(addr, value, 64'hf << (addr[5:0] & 6'h3c));
  endfunction

  function automatic bit [1:0] range_resp(longint unsigned addr, int len);
    for (int i = 0; i < err_lo.size(); i++) begin
      if (addr + 64 * (len + 1) > err_lo[i] && addr < err_hi[i]) return err_resp[i];
    end
    return 2'b00;
  endfunction

  function automatic void add_error(longint unsigned lo, longint unsigned hi, bit [1:0] resp);
    err_lo.push_back(lo);
    err_hi.push_back(hi);
    err_resp.push_back(resp);
  endfunction

  function automatic bit range_held(longint unsigned addr, int len);
    for (int i = 0; i < hold_lo.size(); i++) begin
      if (addr + 64 * (len + 1) > hold_lo[i] && addr < hold_hi[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void add_hold(longint unsigned lo, longint unsigned hi);
    hold_lo.push_back(lo);
    hold_hi.push_back(hi);
  endfunction

  function automatic void release_hold(longint unsigned lo);
    for (int i = hold_lo.size() - 1; i >= 0; i--) begin
      if (hold_lo[i] == lo) begin
        hold_lo.delete(i);
        hold_hi.delete(i);
      end
    end
  endfunction

  function automatic void clear_holds();
    hold_lo.delete();
    hold_hi.delete();
  endfunction

  function automatic void clear_read_statistics();
    read_switches  = '{0, 0};
    read_open_max  = '{0, 0};
    read_overtakes = '{0, 0};
    read_beats     = '{0, 0};
  endfunction

  function automatic void clear_errors();
    err_lo.delete();
    err_hi.delete();
    err_resp.delete();
  endfunction

endpackage
