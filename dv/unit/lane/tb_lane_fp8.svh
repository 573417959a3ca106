// FP8 helpers for the lane testbenches, read from the format definitions

// One FP8 operand read straight from the format definition: the value is
// sig * 2^scale, and log2 is the exponent of its leading one
typedef struct {
  bit sign;
  bit zero;
  bit infinite;
  bit nan;
  longint sig;
  int scale;
  int log2;
} fp8_t;

function automatic fp8_t fp8_read(bit [7:0] value, bit e5m2);
  fp8_t   x;
  int     e;
  longint m;
  x.sign = value[7];
  x.zero = value[6:0] == 0;
  if (e5m2) begin
    e = int'(value[6:2]);
    m = longint'(value[1:0]);
    x.infinite = (e == 31) && (m == 0);
    x.nan = (e == 31) && (m != 0);
    x.sig = (e == 0) ? m : 4 + m;
    x.scale = (e == 0) ? -14 - 2 : e - 15 - 2;
  end else begin
    e = int'(value[6:3]);
    m = longint'(value[2:0]);
    x.infinite = 0;
    x.nan = value[6:0] == 7'h7F;
    x.sig = (e == 0) ? m : 8 + m;
    x.scale = (e == 0) ? -6 - 3 : e - 7 - 3;
  end
  x.log2 = x.scale;
  for (longint v = x.sig; v > 1; v = v >> 1) x.log2++;
  return x;
endfunction

function automatic bit is_fp8(bit [FMT_W-1:0] fmt);
  return fmt == FMT_E4M3 || fmt == FMT_E5M2;
endfunction

// Group sum of the numerical specification: exact products, truncated into
// the 16-bit window whose top bit weighs 2^(E+1), E being the largest product
// exponent among terms without a zero operand
function automatic bit [GS_W-1:0] fp8_group_sum(bit [7:0] a[], bit [7:0] b[], bit [FMT_W-1:0] fmt_a,
                                                bit [FMT_W-1:0] fmt_b);
  bit [GS_W-1:0] gs = '0;
  longint sum = 0;
  fp8_t x[$];
  fp8_t y[$];
  bit nan = 0;
  bit pos_inf = 0;
  bit neg_inf = 0;
  bit live = 0;
  int top = 0;
  int low;
  for (int t = 0; t < a.size(); t++) begin
    x.push_back(fp8_read(a[t], fmt_a == FMT_E5M2));
    y.push_back(fp8_read(b[t], fmt_b == FMT_E5M2));
    if (x[t].nan || y[t].nan || (x[t].infinite && y[t].zero) || (x[t].zero && y[t].infinite))
      nan = 1;
    else if (x[t].infinite || y[t].infinite) begin
      if (x[t].sign ^ y[t].sign) neg_inf = 1;
      else pos_inf = 1;
    end
    if (!x[t].zero && !y[t].zero) begin
      if (!live || x[t].log2 + y[t].log2 > top) top = x[t].log2 + y[t].log2;
      live = 1;
    end
  end
  if (nan || (pos_inf && neg_inf)) gs[GS_SPC+:GS_SPC_W] = SPC_NAN;
  else if (pos_inf) gs[GS_SPC+:GS_SPC_W] = SPC_PINF;
  else if (neg_inf) gs[GS_SPC+:GS_SPC_W] = SPC_NINF;
  else if (live) begin
    low = top - 14;
    for (int t = 0; t < a.size(); t++) begin
      longint magnitude;
      int shift;
      if (x[t].zero || y[t].zero) continue;
      shift = x[t].scale + y[t].scale - low;
      magnitude = x[t].sig * y[t].sig;
      magnitude = (shift >= 0) ? magnitude << shift : magnitude >> -shift;
      sum += (x[t].sign ^ y[t].sign) ? -magnitude : magnitude;
    end
    gs[GS_MANT+:GS_MANT_W] = GS_MANT_W'(sum);
    gs[GS_EXP+:GS_EXP_W]   = GS_EXP_W'(low);
  end
  return gs;
endfunction

// Internal form of an FP8 operand as the lanes take it: the significand with
// its leading one at bit 3, and the term flags
function automatic void fp8_internal(input bit [7:0] value, input bit e5m2, output bit [7:0] slot,
                                     output bit [DEC_TERM_W-1:0] term);
  fp8_t   x = fp8_read(value, e5m2);
  longint sig = x.sig;
  slot = '0;
  term = '0;
  if (!x.zero) begin
    while (sig < 8) sig = sig << 1;
    slot[3:0] = 4'(sig);
    term[DT_EXP+:DEC_EXP_W] = DEC_EXP_W'(x.log2);
  end
  term[DT_SIGN] = x.sign;
  term[DT_ZERO] = x.zero;
  term[DT_INF]  = x.infinite;
  term[DT_NAN]  = x.nan;
endfunction
