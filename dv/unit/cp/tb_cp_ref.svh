
localparam int LOG_L = $clog2(LANES);
localparam int LOGN_HI = 2 * LOG_L;
localparam int LOGN_LO = LOGN_HI - 3;
localparam int NBUF = 8 * BANK_DEPTH / LANES;
localparam int ROWS_PER_BUF = LANES / 8;
localparam int FILE_GROUP = LANES / ARRAY_ROWS;

typedef logic [255:0] instr_t;

function automatic int f_op(instr_t i);
  return int'(i[7:0]);
endfunction
function automatic int f_logn(instr_t i);
  return int'(i[36:32]);
endfunction
function automatic int f_mod(instr_t i);
  return int'(i[45:40]);
endfunction
function automatic int f_buf(instr_t i, int which);
  // 0 dst0, 1 dst1, 2 src0, 3 src1, 4 src2
  return int'(i[48+16*which+:16]);
endfunction
function automatic longint unsigned f_addr(instr_t i);
  return i[191:128];
endfunction
function automatic longint unsigned f_imm(instr_t i);
  return longint'(i[223:192]);
endfunction
function automatic longint unsigned f_aux(instr_t i);
  return longint'(i[255:224]);
endfunction

function automatic int unit_of(int op);
  case (op)
    'h01: return 0;
    'h02, 'h03, 'h04, 'h05, 'h08: return 1;
    'h10, 'h11: return 2;
    'h20, 'h21, 'h22, 'h23, 'h24, 'h25, 'h26: return 3;
    'h30, 'h31, 'h32: return 4;
    'h40: return 5;
    'h50: return 6;
    'h60, 'h61: return 7;
    'h70, 'h71: return 8;
    default: return -1;
  endcase
endfunction

function automatic bit has_logn(int op);
  return op inside {'h02, 'h03, 'h10, 'h11, 'h20, 'h21, 'h22, 'h23, 'h24, 'h25, 'h26, 'h31, 'h32,
                    'h40, 'h50, 'h60, 'h61, 'h70, 'h71};
endfunction

function automatic bit has_mod(int op);
  return op inside {'h08, 'h10, 'h11, 'h20, 'h21, 'h22, 'h23, 'h24, 'h25, 'h26, 'h31, 'h32, 'h40,
                    'h50, 'h60, 'h61};
endfunction

function automatic int scratch_moduli(instr_t i);
  int bits = 2 * int'(i[197:192]) + f_logn(i) + 1;
  int m = 1;
  while (31 * m <= bits) m++;
  return m;
endfunction

function automatic int source_count(int op);
  case (op)
    'h20, 'h21, 'h22, 'h25: return 2;
    'h23, 'h26: return 3;
    'h24, 'h10, 'h11, 'h61: return 1;
    default: return 0;
  endcase
endfunction

// named buffer ranges: start and length in buffers, length 0 when unnamed
typedef struct {
  int start[5];
  int length[5];
} ranges_t;

function automatic ranges_t named_ranges(instr_t i, bit consumer, bit producer);
  ranges_t r;
  int op = f_op(i);
  int limb = (f_logn(i) >= LOGN_LO && f_logn(i) <= LOGN_HI) ? (1 << (f_logn(i) - LOGN_LO)) : 0;
  int rows = int'(i[207:192]);
  int row_bufs = (rows + ROWS_PER_BUF - 1) / ROWS_PER_BUF;
  int k = int'(i[207:192]);
  int m = int'(i[223:208]);
  for (int n = 0; n < 5; n++) begin
    r.start[n]  = f_buf(i, n);
    r.length[n] = 0;
  end
  case (op)
    'h02, 'h71: r.length[0] = limb;
    'h03, 'h70: r.length[2] = limb;
    'h04: r.length[0] = row_bufs;
    'h05, 'h30: r.length[2] = row_bufs;
    'h10, 'h11, 'h24, 'h40: begin
      r.length[0] = limb;
      r.length[2] = limb;
    end
    'h20, 'h21, 'h22, 'h25: begin
      r.length[0] = limb;
      r.length[2] = limb;
      r.length[3] = limb;
    end
    'h23: begin
      r.length[0] = limb;
      r.length[2] = limb;
      r.length[3] = limb;
      r.length[4] = limb;
    end
    'h26: begin
      r.length[0] = limb;
      r.length[1] = limb;
      r.length[2] = limb;
      r.length[3] = limb;
      r.length[4] = limb;
    end
    'h31: begin
      r.length[2] = k * limb;
      r.length[0] = m * limb;
    end
    'h32: begin
      r.length[2] = (k + ROWS_PER_BUF - 1) / ROWS_PER_BUF;
      r.length[0] = (m + ROWS_PER_BUF - 1) / ROWS_PER_BUF;
    end
    'h50: begin
      r.length[2] = 1;
      r.length[0] = limb;
    end
    'h60: begin
      r.length[2] = limb;
      r.length[0] = scratch_moduli(i) * limb;
    end
    'h61: begin
      r.length[2] = scratch_moduli(i) * limb;
      r.length[0] = limb;
    end
    default: ;
  endcase
  if (consumer && i[13:12] < 3) r.length[2+int'(i[13:12])] = 0;
  if (producer) begin
    r.length[0] = 0;
    r.length[1] = 0;
  end
  return r;
endfunction

function automatic bit spans_meet(int a_start, int a_len, int b_start, int b_len);
  if (a_len == 0 || b_len == 0) return 0;
  return (a_start < b_start + b_len) && (b_start < a_start + a_len);
endfunction

// RAW, WAR or WAW between two instructions
function automatic bit ranges_conflict(ranges_t x, ranges_t y);
  for (int a = 0; a < 5; a++) begin
    for (int b = 0; b < 5; b++) begin
      if ((a < 2 || b < 2) && spans_meet(x.start[a], x.length[a], y.start[b], y.length[b]))
        return 1;
    end
  end
  return 0;
endfunction

// a power-of-two destination may meet a source only limb for limb: P2LIFT with SRC0 at DST0 + k B,
// P2RECOVER with DST0 at SRC0 + k B, 0 <= k < m, B buffers a limb
function automatic bit limbs_placed(instr_t i, ranges_t r);
  int limb = 1 << (f_logn(i) - LOGN_LO);
  int offset = (f_op(i) == 'h60) ? r.start[2] - r.start[0] : r.start[0] - r.start[2];
  if (!spans_meet(r.start[0], r.length[0], r.start[2], r.length[2])) return 1;
  for (int k = 0; k < scratch_moduli(i); k++) begin
    if (offset == k * limb) return 1;
  end
  return 0;
endfunction

// own decode status, checks up to OVERLAP in table order
function automatic int own_status(instr_t i, bit consumer, bit producer, bit loaded[],
                                  int valuation[]);
  int op = f_op(i);
  int logn = f_logn(i);
  int md = f_mod(i);
  int count;
  ranges_t r;
  bit logn_ok;
  logic [95:0] product;
  longint unsigned k_val;
  if (unit_of(op) < 0) return 'h02;
  // illegal field
  if (i[15:14] != 0 || i[39:37] != 0 || i[47:46] != 0) return 'h03;
  if (i[9] && op != 'h26) return 'h03;
  if (i[10] && op != 'h40) return 'h03;
  if (i[11] && !(op inside {'h31, 'h32})) return 'h03;
  if (i[13:12] != 0 && !consumer) return 'h03;
  if (logn != 0 && !has_logn(op)) return 'h03;
  if (md != 0 && !has_mod(op)) return 'h03;
  if (op inside {'h02, 'h03} && f_addr(i) % 1024 != 0) return 'h03;
  if (op inside {'h04, 'h05} && (f_addr(i) % 1024 != 0 || f_aux(i) % 1024 != 0)) return 'h03;
  if (op == 'h08 && f_addr(i) % 64 != 0) return 'h03;
  count = 1;
  if (op == 'h31 && i[223:208] != 0) count = int'(i[223:208]);
  if (op inside {'h60, 'h61}) count = scratch_moduli(i);
  if (has_mod(op) && md + count > NUM_MODULI) return 'h03;
  if (op == 'h25 && int'(i[229:224]) >= NUM_MODULI) return 'h03;
  if (op inside {'h04, 'h05, 'h30} && i[207:192] == 0) return 'h03;
  if (op == 'h30 && longint'(i[239:224]) + longint'(i[207:192]) * FILE_GROUP > ROWREG_DEPTH)
    return 'h03;
  if (op inside {'h31, 'h32} && i[223:208] == 0) return 'h03;
  if (op == 'h40 && (i[192] == 0 || f_imm(i) >= (64'd1 << (logn + 1)))) return 'h03;
  // buffer range
  logn_ok = !has_logn(op) || op == 'h32 || (logn >= LOGN_LO && logn <= LOGN_HI);
  r = named_ranges(i, consumer, producer);
  if (logn_ok) begin
    for (int n = 0; n < 5; n++) begin
      if (r.length[n] != 0 && r.start[n] + r.length[n] > NBUF) return 'h04;
    end
  end
  if (!logn_ok) return 'h05;
  // moduli
  if (has_mod(op) && op != 'h08) begin
    for (int n = md; n < md + count; n++) if (!loaded[n]) return 'h06;
    if (op == 'h25) begin
      int aux_mod = int'(i[229:224]);
      if (!loaded[aux_mod]) return 'h06;
    end
  end
  if (op inside {'h10, 'h11} && valuation[md] < logn + 1) return 'h07;
  k_val = longint'(i[207:192]);
  if (op == 'h31 && (k_val < 1 || k_val > 15)) return 'h08;
  if (op == 'h32 && (k_val < 64 || k_val > 4608)) return 'h08;
  if (op inside {'h31, 'h32}) begin
    int per_tile = i[11] ? ARRAY_ROWS / 2 : ARRAY_ROWS;
    longint unsigned weight_rows = (longint'(i[223:208]) + per_tile - 1) / per_tile;
    if (weight_rows * k_val > ROWREG_DEPTH) return 'h08;
  end
  if (op inside {'h31, 'h32}) begin
    product = 96'(k_val) * 96'(i[159:128]) * 96'(i[191:160]);
    if (product >= (96'd1 << 71)) return 'h09;
  end
  if (op inside {'h60, 'h61} && i[197:192] > 31) return 'h0a;
  if (op inside {'h40, 'h31, 'h32} && spans_meet(r.start[0], r.length[0], r.start[2], r.length[2]))
    return 'h0b;
  if (op == 'h26 && spans_meet(r.start[0], r.length[0], r.start[1], r.length[1])) return 'h0b;
  if (op inside {'h60, 'h61} && !limbs_placed(i, r)) return 'h0b;
  return 'h00;
endfunction

function automatic bit pair_legal(instr_t p, instr_t c);
  int po = f_op(p);
  int co = f_op(c);
  bit path;
  path = (po inside {'h10, 'h11} && co inside {'h20, 'h21, 'h22, 'h23, 'h24, 'h25, 'h26})
      || (po inside {'h20, 'h21, 'h22, 'h23, 'h24, 'h25} && co inside {'h10, 'h11})
      || (po == 'h50 && co inside {'h20, 'h21, 'h22, 'h23, 'h24, 'h26})
      || (po == 'h60 && co == 'h10) || (po inside {'h10, 'h11} && co == 'h61);
  if (!path) return 0;
  if (c[8]) return 0;
  if (f_logn(p) != f_logn(c)) return 0;
  if (int'(c[13:12]) >= source_count(co)) return 0;
  if (po == 'h60 && p[197:192] == 0) return 0;
  if (co == 'h61 && c[197:192] == 0) return 0;
  return 1;
endfunction

function automatic bit absent(int op);
  int u = unit_of(op);
  return u > 0 && !UNITS_PRESENT[u];
endfunction
