// Transaction-level reference model of the Tuloma-MXU job semantics
// Integer and bit-vector arithmetic mix on purpose, so width lint is off here
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package tmx_model_pkg;

  typedef bit [39:0] addr_t;
  typedef bit [33:0] line_index_t;
  typedef bit [511:0] line_t;

  // Register offsets
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CONFIG = 12'h004;
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_RING_BASE_LO = 12'h010;
  localparam bit [11:0] REG_RING_BASE_HI = 12'h014;
  localparam bit [11:0] REG_RING_SIZE = 12'h018;
  localparam bit [11:0] REG_RING_HEAD = 12'h01C;
  localparam bit [11:0] REG_RING_TAIL = 12'h020;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h024;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h028;
  localparam bit [11:0] REG_ERR_CODE = 12'h02C;
  localparam bit [11:0] REG_ERR_INDEX = 12'h030;
  localparam bit [11:0] REG_ERR_ADDR_LO = 12'h034;
  localparam bit [11:0] REG_ERR_ADDR_HI = 12'h038;
  localparam bit [11:0] REG_IDLE_DELAY = 12'h03C;
  localparam bit [11:0] REG_CNT_CTRL = 12'h040;
  localparam bit [11:0] REG_CNT_BUSY = 12'h044;
  localparam bit [11:0] REG_CNT_STALL_BANK = 12'h048;
  localparam bit [11:0] REG_CNT_STALL_LOAD = 12'h04C;
  localparam bit [11:0] REG_CNT_STALL_DRAIN = 12'h050;
  localparam bit [11:0] REG_CNT_STALL_STORE = 12'h054;
  localparam bit [11:0] REG_CNT_ZERO_SKIP = 12'h058;
  localparam bit [11:0] REG_CNT_JOBS = 12'h05C;

  localparam bit [31:0] ID_VALUE = 32'h544D_5811;

  localparam bit [31:0] CTRL_ENABLE = 32'h1;
  localparam bit [31:0] CTRL_ABORT = 32'h2;
  localparam bit [31:0] CTRL_RESTART = 32'h4;

  localparam bit [31:0] STATUS_BUSY = 32'h1;
  localparam bit [31:0] STATUS_HALTED = 32'h2;
  localparam bit [31:0] STATUS_QUIESCED = 32'h4;
  localparam bit [31:0] STATUS_PENDING = 32'h8;
  localparam bit [31:0] STATUS_DRAINING = 32'h10;

  localparam bit [31:0] IRQ_DONE = 32'h1;
  localparam bit [31:0] IRQ_ERROR = 32'h2;
  localparam bit [31:0] IRQ_ABORT = 32'h4;

  localparam int ERR_NONE = 0;
  localparam int ERR_OPCODE = 1;
  localparam int ERR_FORMAT = 2;
  localparam int ERR_SHAPE = 3;
  localparam int ERR_RD_SLVERR = 4;
  localparam int ERR_RD_DECERR = 5;
  localparam int ERR_WR_SLVERR = 6;
  localparam int ERR_WR_DECERR = 7;
  localparam int ERR_ABORT = 8;

  localparam int OP_GEMM = 0;
  localparam int OP_CONV = 1;
  localparam int OP_ATTN_QK = 2;
  localparam int OP_ATTN_PV = 3;
  localparam int OP_FENCE = 4;
  localparam int OP_SEM_WAIT = 5;
  localparam int OP_SEM_SIGNAL = 6;

  localparam int FMT_INT8 = 0;
  localparam int FMT_E4M3 = 1;
  localparam int OUT_INT32 = 0;
  localparam int OUT_INT8 = 1;
  localparam int OUT_FP32 = 2;
  localparam int ACC_INT32 = 0;
  localparam int ACC_FP32 = 1;
  localparam int INIT_ZERO = 0;
  localparam int INIT_BIAS = 1;
  localparam int INIT_PRIOR = 2;
  localparam int ACT_NONE = 0;
  localparam int ACT_RELU = 1;
  localparam int ACT_CLAMP = 2;
  localparam int ACT_LEAKY = 3;

  localparam int DESC_BYTES = 64;
  localparam longint unsigned CONV_ROWS_MAX = 64'hFF_FFFF;
  localparam int PARAM_BYTES = 16;
  localparam int EXT_BYTES = 64;

  // Operand, accumulator and output codes beyond the INT8 path
  localparam int FMT_E5M2 = 2;
  localparam int FMT_FP4 = 3;
  localparam int FMT_MXE4M3 = 4;
  localparam int FMT_MXE5M2 = 5;
  localparam int FMT_MXFP4 = 6;
  localparam int FMT_FP16 = 7;
  localparam int FMT_BF16 = 8;
  localparam int OUT_FP16 = 3;
  localparam int OUT_BF16 = 4;
  localparam int OUT_E4M3 = 5;
  localparam int OUT_E5M2 = 6;
  localparam int OUT_MXE4M3 = 7;
  localparam int OUT_MXE5M2 = 8;
  localparam int OUT_MXFP4 = 9;
  localparam int ACC_FP16 = 2;
  localparam int SPC_FINITE = 0;
  localparam int SPC_PINF = 1;
  localparam int SPC_NINF = 2;
  localparam int SPC_NAN = 3;

  // Group sum: S * 2^X, or a special
  typedef struct {
    int unsigned spc;
    longint mant;
    int exp;
  } tmx_gs_t;

  // Exact values: mag * 2^exp with a separate sign. Magnitudes stay far below
  // 2^256 because the widest exact product or aligned sum needs about 160 bits.
  typedef bit [255:0] wide_t;

  localparam int NUM_ZERO = 0;
  localparam int NUM_FINITE = 1;
  localparam int NUM_INF = 2;
  localparam int NUM_NAN = 3;

  typedef struct {
    int kind;
    bit sign;
    wide_t mag;
    int exp;
  } tmx_num_t;

  // Interchange formats of the arithmetic
  localparam int NF_FP32 = 0;
  localparam int NF_FP16 = 1;
  localparam int NF_BF16 = 2;
  localparam int NF_E4M3 = 3;
  localparam int NF_E5M2 = 4;
  localparam int NF_FP4 = 5;

  localparam bit [31:0] NAN_FP32 = 32'h7FC0_0000;
  localparam bit [31:0] NAN_FP16 = 32'h0000_7E00;

  function automatic int nf_ebits(int nf);
    case (nf)
      NF_FP32: return 8;
      NF_FP16: return 5;
      NF_BF16: return 8;
      NF_E4M3: return 4;
      NF_E5M2: return 5;
      default: return 2;
    endcase
  endfunction

  function automatic int nf_mbits(int nf);
    case (nf)
      NF_FP32: return 23;
      NF_FP16: return 10;
      NF_BF16: return 7;
      NF_E4M3: return 3;
      NF_E5M2: return 2;
      default: return 1;
    endcase
  endfunction

  function automatic int nf_bias(int nf);
    return (1 << (nf_ebits(nf) - 1)) - 1;
  endfunction

  // FP8 and FP4 saturate finite overflow, the IEEE formats go to infinity
  function automatic bit nf_saturates(int nf);
    return nf == NF_E4M3 || nf == NF_E5M2 || nf == NF_FP4;
  endfunction

  // Largest finite exponent and significand (with its leading one)
  function automatic int nf_emax(int nf);
    case (nf)
      NF_E4M3: return 8;
      NF_FP4: return 2;
      default: return (1 << nf_ebits(nf)) - 2 - nf_bias(nf);
    endcase
  endfunction

  function automatic longint nf_max_sig(int nf);
    case (nf)
      NF_E4M3: return 14;
      NF_E5M2: return 7;
      NF_FP4: return 3;
      default: return (64'd1 << (nf_mbits(nf) + 1)) - 1;
    endcase
  endfunction

  function automatic bit [31:0] nf_nan(int nf);
    case (nf)
      NF_FP32: return NAN_FP32;
      NF_FP16: return NAN_FP16;
      NF_BF16: return 32'h7FC0;
      NF_E4M3: return 32'h7F;
      NF_E5M2: return 32'h7E;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit [31:0] nf_fields(bit sign, longint unsigned biased, longint unsigned mant,
                                          int nf);
    int mbits = nf_mbits(nf);
    int ebits = nf_ebits(nf);
    longint unsigned bits;
    bits = (longint'(sign) << (ebits + mbits)) | (biased << mbits) | mant;
    return 32'(bits);
  endfunction

  function automatic int wide_msb(wide_t value);
    for (int w = 7; w >= 0; w--) begin
      bit [31:0] word = value[32*w+:32];
      if (word != 0) for (int i = 31; i >= 0; i--) if (word[i]) return 32 * w + i;
    end
    return -1;
  endfunction

  function automatic tmx_num_t num_zero(bit sign);
    tmx_num_t value;
    value.kind = NUM_ZERO;
    value.sign = sign;
    value.mag = '0;
    value.exp = 0;
    return value;
  endfunction

  function automatic tmx_num_t num_special(int kind, bit sign);
    tmx_num_t value = num_zero(sign);
    value.kind = kind;
    return value;
  endfunction

  function automatic tmx_num_t num_finite(bit sign, wide_t mag, int exp);
    tmx_num_t value;
    if (mag == 0) return num_zero(sign);
    value.kind = NUM_FINITE;
    value.sign = sign;
    value.mag = mag;
    value.exp = exp;
    return value;
  endfunction

  function automatic tmx_num_t num_from_int(longint value);
    if (value < 0) return num_finite(1'b1, wide_t'(-value), 0);
    return num_finite(1'b0, wide_t'(value), 0);
  endfunction

  // Decode an element or accumulator value. Subnormals keep their bits, so the
  // value is exact, and the leading-one exponent is exp + wide_msb(mag).
  function automatic tmx_num_t num_unpack(bit [31:0] bits, int nf);
    int mbits = nf_mbits(nf);
    int ebits = nf_ebits(nf);
    int bias = nf_bias(nf);
    bit sign;
    int efield;
    longint mfield;
    sign = bits[ebits+mbits];
    efield = int'((bits >> mbits) & ((32'd1 << ebits) - 1));
    mfield = longint'(bits & ((32'd1 << mbits) - 1));

    case (nf)
      NF_E4M3: if (efield == 15 && mfield == 7) return num_special(NUM_NAN, sign);
      NF_FP4: ;
      default:
      if (efield == (1 << ebits) - 1) begin
        if (mfield == 0) return num_special(NUM_INF, sign);
        return num_special(NUM_NAN, sign);
      end
    endcase

    if (efield == 0) return num_finite(sign, wide_t'(mfield), 1 - bias - mbits);
    return num_finite(sign, wide_t'(mfield | (64'd1 << mbits)), efield - bias - mbits);
  endfunction

  // True when mag * 2^exp is at least the largest finite value
  function automatic bit num_at_max(wide_t mag, int exp, int nf);
    int msb = wide_msb(mag);
    int top = exp + msb;
    int mbits = nf_mbits(nf);
    wide_t limit = wide_t'(nf_max_sig(nf));
    if (top > nf_emax(nf)) return 1'b1;
    if (top < nf_emax(nf)) return 1'b0;
    if (msb >= mbits) return mag >= (limit << (msb - mbits));
    return (mag << (mbits - msb)) >= limit;
  endfunction

  // Round sign * mag * 2^exp once to nearest even, with subnormals, and encode.
  // Overflow gives infinity in the IEEE formats and the largest finite value
  // in the FP8 and FP4 formats.
  function automatic bit [31:0] num_round(bit sign, wide_t mag, int exp, int nf);
    int mbits = nf_mbits(nf);
    int prec = mbits + 1;
    int emin = 1 - nf_bias(nf);
    int msb;
    int lsb;
    int shift;
    wide_t quotient;
    wide_t remainder;
    wide_t half;

    if (mag == 0) return nf_fields(sign, 0, 0, nf);
    if (nf_saturates(nf) && num_at_max(mag, exp, nf))
      return nf_fields(sign, nf_emax(nf) + nf_bias(nf), nf_max_sig(nf) - (64'd1 << mbits), nf);

    msb = wide_msb(mag);
    lsb = exp + msb - (prec - 1);
    if (lsb < emin - (prec - 1)) lsb = emin - (prec - 1);
    shift = lsb - exp;
    if (shift > 256) begin
      quotient = '0;
    end else if (shift > 0) begin
      quotient = mag >> shift;
      remainder = mag - (quotient << shift);
      half = wide_t'(1) << (shift - 1);
      if (remainder > half || (remainder == half && quotient[0])) quotient = quotient + 1;
    end else begin
      quotient = mag << (-shift);
    end

    if (quotient == 0) return nf_fields(sign, 0, 0, nf);
    if (quotient >> prec != 0) begin
      quotient = quotient >> 1;
      lsb++;
    end
    if (quotient < (wide_t'(1) << mbits)) return nf_fields(sign, 0, longint'(quotient), nf);
    if (lsb + mbits > nf_emax(nf)) return nf_fields(sign, (1 << nf_ebits(nf)) - 1, 0, nf);
    return nf_fields(sign, lsb + mbits + nf_bias(nf), longint'(quotient) - (64'd1 << mbits), nf);
  endfunction

  // Encode an exact value with the specials of the output table. FP4 has no
  // specials and gives 0 for them, because MX output handles them per block.
  function automatic bit [31:0] num_pack(tmx_num_t value, int nf);
    case (value.kind)
      NUM_ZERO: return nf_fields(value.sign, 0, 0, nf);
      NUM_FINITE: return num_round(value.sign, value.mag, value.exp, nf);
      NUM_INF: begin
        if (nf == NF_E4M3 || nf == NF_FP4) return nf_nan(nf);
        return nf_fields(value.sign, (1 << nf_ebits(nf)) - 1, 0, nf);
      end
      default: return nf_nan(nf);
    endcase
  endfunction

  // Exact sum rounded once. An operand whose value lies far below the other's
  // last place only decides the rounding direction, so it is replaced by one
  // place 100 binades down, which rounds the same and keeps the sum narrow.
  function automatic bit [31:0] num_add_round(tmx_num_t x, tmx_num_t y, int nf);
    tmx_num_t high;
    tmx_num_t low;
    wide_t aligned;
    wide_t mag;
    bit sign;
    int distance;
    if (x.kind == NUM_ZERO) return num_pack(y, nf);
    if (y.kind == NUM_ZERO) return num_pack(x, nf);
    if (x.exp >= y.exp) begin
      high = x;
      low  = y;
    end else begin
      high = y;
      low  = x;
    end
    distance = high.exp - low.exp;
    if (distance > 100) begin
      low.mag = 1;
      low.exp = high.exp - 100;
      distance = 100;
    end
    aligned = high.mag << distance;
    if (high.sign == low.sign) begin
      mag  = aligned + low.mag;
      sign = high.sign;
    end else if (aligned > low.mag) begin
      mag  = aligned - low.mag;
      sign = high.sign;
    end else begin
      mag  = low.mag - aligned;
      sign = low.sign;
    end
    if (mag == 0) return nf_fields(1'b0, 0, 0, nf);
    return num_round(sign, mag, low.exp, nf);
  endfunction

  // Exact product rounded once, IEEE specials with the canonical NaN
  function automatic bit [31:0] num_mul_round(tmx_num_t x, tmx_num_t y, int nf);
    bit sign = x.sign ^ y.sign;
    if (x.kind == NUM_NAN || y.kind == NUM_NAN) return nf_nan(nf);
    if (x.kind == NUM_INF || y.kind == NUM_INF) begin
      if (x.kind == NUM_ZERO || y.kind == NUM_ZERO) return nf_nan(nf);
      return num_pack(num_special(NUM_INF, sign), nf);
    end
    if (x.kind == NUM_ZERO || y.kind == NUM_ZERO) return nf_fields(sign, 0, 0, nf);
    return num_round(sign, x.mag * y.mag, x.exp + y.exp, nf);
  endfunction

  // Total order of non-NaN FP32 values, both zeros equal
  function automatic longint fp32_key(bit [31:0] bits);
    if (bits[31]) return -longint'(bits[30:0]);
    return longint'(bits[30:0]);
  endfunction

  function automatic bit fp32_is_nan(bit [31:0] bits);
    return bits[30:23] == 8'hFF && bits[22:0] != 0;
  endfunction

  function automatic int operand_nf(int fmt);
    case (fmt)
      FMT_E4M3, FMT_MXE4M3: return NF_E4M3;
      FMT_E5M2, FMT_MXE5M2: return NF_E5M2;
      FMT_FP4, FMT_MXFP4: return NF_FP4;
      FMT_FP16: return NF_FP16;
      default: return NF_BF16;
    endcase
  endfunction

  function automatic bit [15:0] element_bits(bit [15:0] raw, int fmt);
    case (fmt)
      FMT_INT8, FMT_E4M3, FMT_E5M2, FMT_MXE4M3, FMT_MXE5M2: return {8'h0, raw[7:0]};
      FMT_FP4, FMT_MXFP4: return {12'h0, raw[3:0]};
      default: return raw;
    endcase
  endfunction

  // Decoded operand element: value = mag * 2^exp, top = exp of the leading one
  typedef struct {
    int kind;
    bit sign;
    int mag;
    int exp;
    int top;
  } tmx_elem_t;

  function automatic tmx_elem_t elem_decode(bit [15:0] raw, int fmt);
    tmx_elem_t elem;
    tmx_num_t value = num_unpack(32'(element_bits(raw, fmt)), operand_nf(fmt));
    elem.kind = value.kind;
    elem.sign = value.sign;
    elem.mag = int'(value.mag);
    elem.exp = value.exp;
    elem.top = (value.kind == NUM_FINITE) ? value.exp + wide_msb(value.mag) : 0;
    return elem;
  endfunction

  function automatic int group_window(int fmt);
    return (fmt == FMT_FP16 || fmt == FMT_BF16) ? 32 : 16;
  endfunction

  // Window sum of count products left[left_base + i] * right[right_base + i]
  function automatic tmx_gs_t group_sum_elems(const ref tmx_elem_t left[], input int left_base,
                                              const ref tmx_elem_t right[], input int right_base,
                                              input int count, input int window,
                                              input bit [7:0] scale_a, input bit [7:0] scale_b);
    tmx_gs_t result;
    int largest;
    bit found;
    bit nan;
    bit pos_inf;
    bit neg_inf;
    result.spc  = SPC_FINITE;
    result.mant = 0;
    result.exp  = 0;

    // Specials, in the order of the rules
    if (scale_a == 8'hFF || scale_b == 8'hFF) begin
      result.spc = SPC_NAN;
      return result;
    end
    nan = 1'b0;
    pos_inf = 1'b0;
    neg_inf = 1'b0;
    found = 1'b0;
    largest = 0;
    for (int i = 0; i < count; i++) begin
      tmx_elem_t x = left[left_base+i];
      tmx_elem_t y = right[right_base+i];
      if (x.kind == NUM_NAN || y.kind == NUM_NAN) nan = 1'b1;
      else if (x.kind == NUM_INF || y.kind == NUM_INF) begin
        if (x.kind == NUM_ZERO || y.kind == NUM_ZERO) nan = 1'b1;
        else if (x.sign ^ y.sign) neg_inf = 1'b1;
        else pos_inf = 1'b1;
      end else if (x.kind == NUM_FINITE && y.kind == NUM_FINITE) begin
        if (!found || x.top + y.top > largest) largest = x.top + y.top;
        found = 1'b1;
      end
    end
    if (nan || (pos_inf && neg_inf)) begin
      result.spc = SPC_NAN;
      return result;
    end
    if (pos_inf || neg_inf) begin
      result.spc = pos_inf ? SPC_PINF : SPC_NINF;
      return result;
    end
    if (!found) return result;

    // Window places, truncated toward zero
    result.exp = largest + 2 - window;
    for (int i = 0; i < count; i++) begin
      tmx_elem_t x = left[left_base+i];
      tmx_elem_t y = right[right_base+i];
      if (x.kind == NUM_FINITE && y.kind == NUM_FINITE) begin
        longint product = longint'(x.mag) * longint'(y.mag);
        int shift = x.exp + y.exp - result.exp;
        longint places;
        if (shift >= 0) places = product <<< shift;
        else if (shift > -63) places = product >>> (-shift);
        else places = 0;
        result.mant += (x.sign ^ y.sign) ? -places : places;
      end
    end
    result.exp += int'(scale_a) - 127 + int'(scale_b) - 127;
    return result;
  endfunction

  // One group of products: the exact INT8 sum, or the truncated window sum
  function automatic tmx_gs_t tmx_group_sum(int fmt_a, int fmt_b, bit [15:0] a[], bit [15:0] b[],
                                            bit [7:0] scale_a, bit [7:0] scale_b);
    tmx_gs_t result;
    tmx_elem_t left[];
    tmx_elem_t right[];
    int terms;
    result.spc  = SPC_FINITE;
    result.mant = 0;
    result.exp  = 0;
    terms = (a.size() > b.size()) ? a.size() : b.size();

    if (fmt_a == FMT_INT8) begin
      for (int i = 0; i < terms; i++) begin
        longint x = (i < a.size()) ? longint'($signed(a[i][7:0])) : 0;
        longint y = (i < b.size()) ? longint'($signed(b[i][7:0])) : 0;
        result.mant += x * y;
      end
      return result;
    end

    left  = new[terms];
    right = new[terms];
    for (int i = 0; i < terms; i++) begin
      left[i]  = elem_decode((i < a.size()) ? a[i] : 16'h0, fmt_a);
      right[i] = elem_decode((i < b.size()) ? b[i] : 16'h0, fmt_b);
    end
    return group_sum_elems(left, 0, right, 0, terms, group_window(fmt_a), scale_a, scale_b);
  endfunction

  // One group of a 2:4 sparse step. Kept value j multiplies the dense A element
  // 4(j div 2) plus its 2-bit index, and the pruned A elements never enter.
  function automatic tmx_gs_t tmx_sparse_group_sum(int fmt_a, int fmt_b, bit [15:0] a[],
                                                   bit [15:0] v[], bit [63:0] idx, int group);
    tmx_gs_t result;
    tmx_elem_t left[];
    tmx_elem_t right[];
    int first;
    int count;
    result.spc  = SPC_FINITE;
    result.mant = 0;
    result.exp  = 0;

    // INT8 takes all 32 kept values in one group
    if (fmt_a == FMT_INT8) begin
      first = 0;
      count = 32;
    end else begin
      first = 16 * group;
      count = 16;
    end

    if (fmt_a == FMT_INT8) begin
      for (int j = first; j < first + count; j++) begin
        int position = 4 * (j / 2) + int'(idx[4*(j/2)+2*(j%2)+:2]);
        longint x = (position < a.size()) ? longint'($signed(a[position][7:0])) : 0;
        longint y = (j < v.size()) ? longint'($signed(v[j][7:0])) : 0;
        result.mant += x * y;
      end
      return result;
    end

    // Selected A terms against the kept values
    left  = new[count];
    right = new[count];
    for (int i = 0; i < count; i++) begin
      int j = first + i;
      int position = 4 * (j / 2) + int'(idx[4*(j/2)+2*(j%2)+:2]);
      left[i]  = elem_decode((position < a.size()) ? a[position] : 16'h0, fmt_a);
      right[i] = elem_decode((j < v.size()) ? v[j] : 16'h0, fmt_b);
    end
    return group_sum_elems(left, 0, right, 0, count, group_window(fmt_a), 8'd127, 8'd127);
  endfunction

  function automatic bit [49:0] tmx_gs_pack(tmx_gs_t g);
    return {2'(g.spc), 12'(g.exp), 36'(g.mant)};
  endfunction

  // Accumulator start value
  function automatic bit [31:0] tmx_acc_start(int acc_mode, int init_sel, bit [31:0] value);
    if (init_sel == INIT_ZERO) return '0;
    if (acc_mode != ACC_FP16) return value;
    if (init_sel == INIT_PRIOR) return {16'h0, value[15:0]};
    return num_pack(num_unpack(value, NF_FP32), NF_FP16);
  endfunction

  // One group sum joins the accumulator
  function automatic bit [31:0] tmx_acc_add(int acc_mode, bit [31:0] acc, tmx_gs_t g);
    int nf;
    tmx_num_t current;
    tmx_num_t sum;
    if (acc_mode == ACC_INT32) return acc + 32'(g.mant);
    nf = (acc_mode == ACC_FP16) ? NF_FP16 : NF_FP32;
    if (nf == NF_FP16) acc = {16'h0, acc[15:0]};
    if (g.spc == SPC_FINITE && g.mant == 0) return acc;
    current = num_unpack(acc, nf);
    if (current.kind == NUM_NAN || g.spc == SPC_NAN) return nf_nan(nf);
    if (current.kind == NUM_INF && g.spc != SPC_FINITE && current.sign != (g.spc == SPC_NINF))
      return nf_nan(nf);
    if (current.kind == NUM_INF) return acc;
    if (g.spc != SPC_FINITE) return num_pack(num_special(NUM_INF, g.spc == SPC_NINF), nf);
    sum = num_finite(g.mant < 0, wide_t'((g.mant < 0) ? -g.mant : g.mant), g.exp);
    return num_add_round(current, sum, nf);
  endfunction

  // INT8 requantization
  function automatic int tmx_requantize(int acc_value, int mult, int shift, int act, int clamp_lo,
                                        int clamp_hi);
    longint product;
    longint quotient;
    longint remainder;
    longint half;
    longint y;
    product = longint'(acc_value) * longint'(mult);
    if (shift == 0) begin
      y = product;
    end else begin
      quotient = product >>> shift;
      remainder = product - (quotient <<< shift);
      half = 64'sd1 <<< (shift - 1);
      if (remainder > half || (remainder == half && quotient[0])) quotient = quotient + 1;
      y = quotient;
    end
    if (act == ACT_RELU && y < 0) y = 0;
    if (act == ACT_CLAMP) begin
      if (y < clamp_lo) y = clamp_lo;
      if (y > clamp_hi) y = clamp_hi;
    end
    if (y > 127) y = 127;
    if (y < -128) y = -128;
    return int'(y);
  endfunction

  // Output scale and activation in FP32. Every NaN leaves as the canonical NaN.
  function automatic bit [31:0] tmx_post_activate(int acc_mode, int act, bit [31:0] acc,
                                                  bit [31:0] scale, bit [31:0] clamp_lo_f,
                                                  bit [31:0] clamp_hi_f, bit [31:0] leaky);
    tmx_num_t value;
    bit [31:0] y;
    case (acc_mode)
      ACC_INT32: value = num_from_int(longint'($signed(acc)));
      ACC_FP16: value = num_unpack({16'h0, acc[15:0]}, NF_FP16);
      default: value = num_unpack(acc, NF_FP32);
    endcase
    y = num_mul_round(value, num_unpack(scale, NF_FP32), NF_FP32);
    if (fp32_is_nan(y)) return NAN_FP32;

    case (act)
      ACT_RELU: if (fp32_key(y) <= 0) y = '0;
      ACT_CLAMP: begin
        if (!fp32_is_nan(clamp_lo_f) && fp32_key(y) < fp32_key(clamp_lo_f)) y = clamp_lo_f;
        if (!fp32_is_nan(clamp_hi_f) && fp32_key(y) > fp32_key(clamp_hi_f)) y = clamp_hi_f;
      end
      ACT_LEAKY:
      if (fp32_key(y) < 0) y = num_mul_round(num_unpack(y, NF_FP32), num_unpack(leaky, NF_FP32),
                                             NF_FP32);
      default: ;
    endcase
    return y;
  endfunction

  // One stored element of a non-MX output
  function automatic bit [31:0] tmx_post_element(int fmt_d, int acc_mode, int act, bit [31:0] acc,
                                                 bit [31:0] scale, int mult, int shift,
                                                 int clamp_lo, int clamp_hi, bit [31:0] clamp_lo_f,
                                                 bit [31:0] clamp_hi_f, bit [31:0] leaky);
    bit [31:0] y;
    case (fmt_d)
      OUT_INT32: return acc;
      OUT_INT8: begin
        y = tmx_requantize(int'(acc), mult, shift, act, clamp_lo, clamp_hi);
        return {24'h0, y[7:0]};
      end
      default: ;
    endcase
    y = tmx_post_activate(acc_mode, act, acc, scale, clamp_lo_f, clamp_hi_f, leaky);
    case (fmt_d)
      OUT_FP16: return num_pack(num_unpack(y, NF_FP32), NF_FP16);
      OUT_BF16: return num_pack(num_unpack(y, NF_FP32), NF_BF16);
      OUT_E4M3: return num_pack(num_unpack(y, NF_FP32), NF_E4M3);
      OUT_E5M2: return num_pack(num_unpack(y, NF_FP32), NF_E5M2);
      default: return y;
    endcase
  endfunction

  // One MX output block: shared exponent from the largest finite magnitude
  function automatic void tmx_post_mx_block(int fmt_d, bit [31:0] y[], output bit [7:0] scale_byte,
                                            output bit [7:0] elems[]);
    tmx_num_t values[];
    int nf;
    int emax;
    int shared;
    int top;
    bit found;
    bit special;
    case (fmt_d)
      OUT_MXE4M3: begin
        nf   = NF_E4M3;
        emax = 8;
      end
      OUT_MXE5M2: begin
        nf   = NF_E5M2;
        emax = 15;
      end
      default: begin
        nf   = NF_FP4;
        emax = 2;
      end
    endcase
    values = new[y.size()];
    elems = new[y.size()];
    found = 1'b0;
    special = 1'b0;
    top = 0;
    foreach (y[i]) begin
      values[i] = num_unpack(y[i], NF_FP32);
      if (values[i].kind == NUM_INF || values[i].kind == NUM_NAN) special = 1'b1;
      if (values[i].kind == NUM_FINITE) begin
        int here = values[i].exp + wide_msb(values[i].mag);
        if (!found || here > top) top = here;
        found = 1'b1;
      end
    end

    if (nf == NF_FP4 && special) begin
      scale_byte = 8'hFF;
      foreach (elems[i]) elems[i] = 8'h0;
      return;
    end
    shared = found ? top - emax : -127;
    if (shared < -127) shared = -127;
    if (shared > 127) shared = 127;
    scale_byte = 8'(shared + 127);
    foreach (values[i]) begin
      bit [31:0] bits;
      if (values[i].kind == NUM_FINITE) values[i].exp -= shared;
      bits = num_pack(values[i], nf);
      elems[i] = bits[7:0];
    end
  endfunction

  // Worked examples of the numerical specification
  function automatic int selfcheck_expect(string what, longint unsigned got,
                                          longint unsigned expected);
    if (got == expected) return 0;
    $display("model self-check: %s = %0h, expected %0h", what, got, expected);
    return 1;
  endfunction

  function automatic int selfcheck_group(string what, tmx_gs_t g, int unsigned spc, longint mant,
                                         int exp);
    if (g.spc == spc && g.mant == mant && g.exp == exp) return 0;
    $display("model self-check: %s group sum spc %0d S %0d X %0d, expected %0d %0d %0d", what,
             g.spc, g.mant, g.exp, spc, mant, exp);
    return 1;
  endfunction

  function automatic int sparse_selfcheck();
    int errors = 0;
    bit [15:0] a[];
    bit [15:0] v[];
    tmx_gs_t g;
    tmx_gs_t g1;
    bit [31:0] acc;

    // INT8, exact over all 32 kept values
    a = new[64];
    v = new[32];
    foreach (a[t]) a[t] = 16'(t);
    foreach (v[j]) v[j] = 16'h1;
    g = tmx_sparse_group_sum(FMT_INT8, FMT_INT8, a, v, 64'hDDDD_DDDD_DDDD_DDDD, 0);
    errors += selfcheck_group("sparse int8 positions 1 and 3", g, SPC_FINITE, 1024, 0);
    foreach (a[t]) a[t] = 16'(8'(t * 37));
    foreach (v[j]) v[j] = 16'(8'(j * 91 + 5));
    g = tmx_sparse_group_sum(FMT_INT8, FMT_INT8, a, v, 64'h0123_4567_89AB_CDEF, 0);
    errors += selfcheck_group("sparse int8 mixed signs", g, SPC_FINITE, 15600, 0);
    foreach (a[t]) a[t] = 16'h80;
    foreach (v[j]) v[j] = 16'h80;
    g = tmx_sparse_group_sum(FMT_INT8, FMT_INT8, a, v, 64'h0, 0);
    errors += selfcheck_group("sparse int8 extremes", g, SPC_FINITE, 32 * 16384, 0);

    // Interface example column: values 05 FE 07 00, index byte 0x0D
    foreach (a[t]) a[t] = 16'h0;
    foreach (v[j]) v[j] = 16'h0;
    a[0] = 16'h64;
    a[1] = 16'h03;
    a[2] = 16'h64;
    a[3] = 16'h0A;
    a[4] = 16'h09;
    a[5] = 16'h64;
    v[0] = 16'h05;
    v[1] = 16'hFE;
    v[2] = 16'h07;
    g = tmx_sparse_group_sum(FMT_INT8, FMT_INT8, a, v, 64'h0D, 0);
    errors += selfcheck_group("sparse int8 interface example", g, SPC_FINITE, 15 - 20 + 63, 0);

    // Equal indices count the same element twice
    a[2] = 16'h07;
    v[0] = 16'h03;
    v[1] = 16'h05;
    v[2] = 16'h00;
    g = tmx_sparse_group_sum(FMT_INT8, FMT_INT8, a, v, 64'h0A, 0);
    errors += selfcheck_group("sparse int8 equal indices", g, SPC_FINITE, 56, 0);

    // Positions past a short K select zeros
    a = new[6];
    foreach (a[t]) a[t] = 16'h01;
    v[0] = 16'h01;
    v[1] = 16'h01;
    v[2] = 16'h01;
    v[3] = 16'h01;
    g = tmx_sparse_group_sum(FMT_INT8, FMT_INT8, a, v, 64'hD4, 0);
    errors += selfcheck_group("sparse int8 past K", g, SPC_FINITE, 3, 0);

    // All kept values zero
    a = new[64];
    foreach (a[t]) a[t] = 16'h7F;
    foreach (v[j]) v[j] = 16'h0;
    g = tmx_sparse_group_sum(FMT_INT8, FMT_INT8, a, v, 64'h0123_4567_89AB_CDEF, 0);
    errors += selfcheck_group("sparse int8 zero values", g, SPC_FINITE, 0, 0);
    foreach (a[t]) a[t] = 16'h38;
    g = tmx_sparse_group_sum(FMT_E4M3, FMT_E4M3, a, v, 64'h0123_4567_89AB_CDEF, 0);
    errors += selfcheck_group("sparse fp8 zero values", g, SPC_FINITE, 0, 0);

    // README example: NaN of A at pruned positions 0 and 2
    foreach (a[t]) a[t] = 16'h0;
    a[0] = 16'h7F;
    a[1] = 16'h40;
    a[2] = 16'h7F;
    a[3] = 16'h38;
    v[0] = 16'h38;
    v[1] = 16'h00;
    g = tmx_sparse_group_sum(FMT_E4M3, FMT_E4M3, a, v, 64'hD, 0);
    errors += selfcheck_group("sparse fp8 NaN pruned", g, SPC_FINITE, 16384, -13);
    g = tmx_sparse_group_sum(FMT_E4M3, FMT_E4M3, a, v, 64'h9, 0);
    errors += selfcheck_group("sparse fp8 NaN kept as zero", g, SPC_NAN, 0, 0);

    // A large pruned element sets no window
    a[0] = 16'h7E;
    a[2] = 16'h7E;
    g = tmx_sparse_group_sum(FMT_E4M3, FMT_E4M3, a, v, 64'hD, 0);
    errors += selfcheck_group("sparse fp8 pruned maximum", g, SPC_FINITE, 16384, -13);

    // Two FP8 groups on their own halves, lower K first
    foreach (a[t]) a[t] = 16'h0;
    foreach (v[j]) v[j] = 16'h0;
    a[1] = 16'h40;
    v[0] = 16'h38;
    a[34] = 16'h48;
    v[16] = 16'h40;
    a[63] = 16'h7F;
    g = tmx_sparse_group_sum(FMT_E4M3, FMT_E4M3, a, v, 64'h0000_0002_0000_0001, 0);
    errors += selfcheck_group("sparse fp8 group 0", g, SPC_FINITE, 16384, -13);
    g1 = tmx_sparse_group_sum(FMT_E4M3, FMT_E4M3, a, v, 64'h0000_0002_0000_0001, 1);
    errors += selfcheck_group("sparse fp8 group 1", g1, SPC_FINITE, 16384, -11);
    acc = tmx_acc_add(ACC_FP32, tmx_acc_add(ACC_FP32, 32'h0, g), g1);
    errors += selfcheck_expect("sparse fp8 two groups acc", acc, 32'h4120_0000);
    g1 = tmx_sparse_group_sum(FMT_E4M3, FMT_E4M3, a, v, 64'hC000_0002_0000_0001, 1);
    errors += selfcheck_group("sparse fp8 group 1 NaN kept", g1, SPC_NAN, 0, 0);
    g = tmx_sparse_group_sum(FMT_E4M3, FMT_E4M3, a, v, 64'hC000_0002_0000_0001, 0);
    errors += selfcheck_group("sparse fp8 group 0 beside NaN", g, SPC_FINITE, 16384, -13);

    // Equal FP8 indices
    v[1] = 16'h38;
    g = tmx_sparse_group_sum(FMT_E4M3, FMT_E4M3, a, v, 64'h5, 0);
    errors += selfcheck_group("sparse fp8 equal indices", g, SPC_FINITE, 32768, -13);

    // E5M2 infinities of A, pruned and kept
    foreach (a[t]) a[t] = 16'h0;
    foreach (v[j]) v[j] = 16'h0;
    a[0] = 16'h7C;
    a[1] = 16'h40;
    a[2] = 16'hFC;
    v[0] = 16'h38;
    g = tmx_sparse_group_sum(FMT_E5M2, FMT_E4M3, a, v, 64'hD, 0);
    errors += selfcheck_group("sparse e5m2 inf pruned", g, SPC_FINITE, 16384, -13);
    g = tmx_sparse_group_sum(FMT_E5M2, FMT_E4M3, a, v, 64'hC, 0);
    errors += selfcheck_group("sparse e5m2 inf kept", g, SPC_PINF, 0, 0);
    g = tmx_sparse_group_sum(FMT_E5M2, FMT_E4M3, a, v, 64'hE, 0);
    errors += selfcheck_group("sparse e5m2 -inf kept", g, SPC_NINF, 0, 0);
    g = tmx_sparse_group_sum(FMT_E5M2, FMT_E4M3, a, v, 64'h1, 0);
    errors += selfcheck_group("sparse e5m2 inf times kept zero", g, SPC_NAN, 0, 0);
    v[1] = 16'h38;
    g = tmx_sparse_group_sum(FMT_E5M2, FMT_E4M3, a, v, 64'h8, 0);
    errors += selfcheck_group("sparse e5m2 opposite infinities", g, SPC_NAN, 0, 0);
    return errors;
  endfunction

  function automatic int tmx_model_selfcheck();
    int errors = 0;
    bit [15:0] a[];
    bit [15:0] b[];
    tmx_gs_t g;
    tmx_gs_t g1;
    bit [31:0] acc;
    bit [31:0] y[];
    bit [7:0] scale_byte;
    bit [7:0] elems[];

    // Truncation near the bound
    a = new[32];
    b = new[32];
    a[0] = 16'h7E;
    b[0] = 16'h7E;
    for (int i = 1; i < 32; i++) begin
      a[i] = 16'h3F;
      b[i] = 16'h40;
    end
    g = tmx_group_sum(FMT_E4M3, FMT_E4M3, a, b, 8'd127, 8'd127);
    errors += selfcheck_group("truncation", g, SPC_FINITE, 50176, 2);
    errors += selfcheck_expect("truncation acc", tmx_acc_add(ACC_FP32, 32'h0, g), 32'h4844_0000);
    errors += selfcheck_expect("gs pack", tmx_gs_pack(g), {2'd0, 12'd2, 36'd50176});

    // Subnormal next to a large product
    a = '{16'h58, 16'h03};
    b = '{16'h58, 16'h7A};
    g = tmx_group_sum(FMT_E4M3, FMT_E4M3, a, b, 8'd127, 8'd127);
    errors += selfcheck_group("subnormal", g, SPC_FINITE, 16384 + 120, -6);
    errors += selfcheck_expect("subnormal acc", tmx_acc_add(ACC_FP32, 32'h0, g), 32'h4380_F000);
    a = '{16'h7E, 16'h03};
    b = '{16'h7E, 16'h7A};
    g = tmx_group_sum(FMT_E4M3, FMT_E4M3, a, b, 8'd127, 8'd127);
    errors += selfcheck_group("subnormal lost", g, SPC_FINITE, 50176, 2);

    // Near-total cancellation, and the exact-zero rule
    a = new[32];
    b = new[32];
    a[0] = 16'h58;
    b[0] = 16'h58;
    a[1] = 16'hD8;
    b[1] = 16'h58;
    for (int i = 2; i < 6; i++) begin
      a[i] = 16'h1E;
      b[i] = 16'h20;
    end
    a[6] = 16'hA8;
    b[6] = 16'h20;
    g = tmx_group_sum(FMT_E4M3, FMT_E4M3, a, b, 8'd127, 8'd127);
    errors += selfcheck_group("cancellation", g, SPC_FINITE, -2, -6);
    errors += selfcheck_expect("cancellation acc", tmx_acc_add(ACC_FP32, 32'h0, g), 32'hBD00_0000);
    a[6] = 16'h00;
    g = tmx_group_sum(FMT_E4M3, FMT_E4M3, a, b, 8'd127, 8'd127);
    errors += selfcheck_group("cancellation to zero", g, SPC_FINITE, 0, -6);
    errors += selfcheck_expect("exact zero keeps -0", tmx_acc_add(ACC_FP32, 32'h8000_0000, g),
                               32'h8000_0000);
    errors += selfcheck_expect("exact zero keeps NaN", tmx_acc_add(ACC_FP32, 32'h7F80_0001, g),
                               32'h7F80_0001);

    // Two MXFP4 groups of one step, lower K first
    a = new[32];
    b = new[32];
    foreach (a[i]) begin
      a[i] = 16'h2;
      b[i] = 16'h2;
    end
    g = tmx_group_sum(FMT_MXFP4, FMT_MXFP4, a, b, 8'd127, 8'd127);
    errors += selfcheck_group("mxfp4 group 0", g, SPC_FINITE, 32 << 14, -14);
    foreach (a[i]) if (i > 0) a[i] = 16'h0;
    g1 = tmx_group_sum(FMT_MXFP4, FMT_MXFP4, a, b, 8'd147, 8'd127);
    errors += selfcheck_group("mxfp4 group 1", g1, SPC_FINITE, 1 << 14, 6);
    acc = tmx_acc_add(ACC_FP32, 32'h0, g);
    errors += selfcheck_expect("mxfp4 first", acc, 32'h4200_0000);
    errors += selfcheck_expect("mxfp4 second", tmx_acc_add(ACC_FP32, acc, g1), 32'h4980_0100);

    // Specials
    a = '{16'h7C};
    b = '{16'h00};
    g = tmx_group_sum(FMT_E5M2, FMT_E5M2, a, b, 8'd127, 8'd127);
    errors += selfcheck_group("inf times zero", g, SPC_NAN, 0, 0);
    acc = tmx_acc_add(ACC_FP32, 32'h3F80_0000, g);
    errors += selfcheck_expect("inf times zero acc", acc, NAN_FP32);
    a = '{16'h3C};
    b = '{16'h3C};
    g = tmx_group_sum(FMT_E5M2, FMT_E5M2, a, b, 8'd127, 8'd127);
    errors += selfcheck_expect("NaN stays", tmx_acc_add(ACC_FP32, acc, g), NAN_FP32);
    a = new[32];
    b = new[32];
    g = tmx_group_sum(FMT_MXE4M3, FMT_MXE4M3, a, b, 8'hFF, 8'd127);
    errors += selfcheck_group("NaN scale", g, SPC_NAN, 0, 0);
    g = tmx_group_sum(FMT_MXE4M3, FMT_MXE4M3, a, b, 8'd127, 8'd127);
    errors += selfcheck_group("all zero", g, SPC_FINITE, 0, 0);
    a[3] = 16'hFF;
    b[3] = 16'h38;
    g = tmx_group_sum(FMT_E4M3, FMT_E4M3, a, b, 8'd127, 8'd127);
    errors += selfcheck_group("E4M3 NaN", g, SPC_NAN, 0, 0);
    a = '{16'h7C, 16'hFC};
    b = '{16'h3C, 16'h3C};
    g = tmx_group_sum(FMT_E5M2, FMT_E5M2, a, b, 8'd127, 8'd127);
    errors += selfcheck_group("opposite infinities", g, SPC_NAN, 0, 0);
    a = '{16'h7C, 16'h3C};
    b = '{16'hBC, 16'h3C};
    g = tmx_group_sum(FMT_E5M2, FMT_E5M2, a, b, 8'd127, 8'd127);
    errors += selfcheck_group("negative infinity", g, SPC_NINF, 0, 0);

    // FP16 accumulator overflow against FP8 output saturation
    g.spc = SPC_FINITE;
    g.mant = 1;
    g.exp = 4;
    acc = tmx_acc_add(ACC_FP16, 32'h7BFF, g);
    errors += selfcheck_expect("fp16 overflow", acc, 32'h7C00);
    errors += selfcheck_expect("inf to E4M3", tmx_post_element(
                               OUT_E4M3, ACC_FP16, ACT_NONE, acc, 32'h3F80_0000, 0, 0, 0, 0, 0, 0, 0
                               ), 32'h7F);
    errors += selfcheck_expect("inf to E5M2", tmx_post_element(
                               OUT_E5M2, ACC_FP16, ACT_NONE, acc, 32'h3F80_0000, 0, 0, 0, 0, 0, 0, 0
                               ), 32'h7C);
    errors += selfcheck_expect("65504 to E4M3", tmx_post_element(
                               OUT_E4M3, ACC_FP16, ACT_NONE, 32'h7BFF, 32'h3F80_0000, 0, 0, 0, 0, 0,
                               0, 0), 32'h7E);
    errors += selfcheck_expect("65504 to E5M2", tmx_post_element(
                               OUT_E5M2, ACC_FP16, ACT_NONE, 32'h7BFF, 32'h3F80_0000, 0, 0, 0, 0, 0,
                               0, 0), 32'h7B);

    // INT8 requantization
    errors += selfcheck_expect("requantize 1000", tmx_post_element(
                               OUT_INT8, ACC_INT32, ACT_NONE, 1000, 0, 32'h4000_0000, 33, 0, 0, 0,
                               0, 0), 125);
    errors += selfcheck_expect("requantize 1004", tmx_post_element(
                               OUT_INT8, ACC_INT32, ACT_NONE, 1004, 0, 32'h4000_0000, 33, 0, 0, 0,
                               0, 0), 126);
    errors += selfcheck_expect("requantize 1012", tmx_post_element(
                               OUT_INT8, ACC_INT32, ACT_NONE, 1012, 0, 32'h4000_0000, 33, 0, 0, 0,
                               0, 0), 126);

    // MXE4M3 block whose largest value is 1000
    y = new[32];
    foreach (y[i]) y[i] = 32'h3F80_0000;
    y[5] = 32'h447A_0000;
    tmx_post_mx_block(OUT_MXE4M3, y, scale_byte, elems);
    errors += selfcheck_expect("mx 1000 scale", scale_byte, 128);
    errors += selfcheck_expect("mx 1000 element", elems[5], 8'h7E);
    errors += selfcheck_expect("mx 1.0 element", elems[0], 8'h30);

    // MXFP4 block with an infinity
    y[7] = 32'hFF80_0000;
    tmx_post_mx_block(OUT_MXFP4, y, scale_byte, elems);
    errors += selfcheck_expect("mxfp4 special scale", scale_byte, 8'hFF);
    errors += selfcheck_expect("mxfp4 special element", elems[5], 8'h0);

    // FP16 bias rounding, start values
    errors += selfcheck_expect("fp16 bias", tmx_acc_start(ACC_FP16, INIT_BIAS, 32'h4020_0000),
                               32'h4100);
    errors += selfcheck_expect("fp16 bias tie", tmx_acc_start(ACC_FP16, INIT_BIAS, 32'h3F80_1000),
                               32'h3C00);
    errors += selfcheck_expect("fp16 bias overflow", tmx_acc_start(ACC_FP16, INIT_BIAS,
                                                                    32'h477F_F000), 32'h7C00);
    errors += selfcheck_expect("zero start", tmx_acc_start(ACC_FP32, INIT_ZERO, 32'h1234_5678), 0);
    errors += sparse_selfcheck();
    return errors;
  endfunction

  // Sparse memory image, one 64-byte line per entry
  class tmx_mem;
    line_t lines[line_index_t];

    // Lines never written read as a fixed hash of their index, so that the
    // design and the model agree on memory that nobody initialized.
    static function line_t background(line_index_t index);
      line_t value;
      bit [63:0] state;
      state = {30'h0, index} ^ 64'h9E37_79B9_7F4A_7C15;
      for (int w = 0; w < 8; w++) begin
        state = state * 64'h5851_F42D_4C95_7F2D + 64'h1405_7B7E_F767_814F;
        value[64*w+:64] = state ^ (state >> 29);
      end
      return value;
    endfunction

    function line_t read_line(line_index_t index);
      if (lines.exists(index)) return lines[index];
      return background(index);
    endfunction

    function void write_line(line_index_t index, line_t data, bit [63:0] strobe);
      line_t value;
      if (strobe == '1) begin
        lines[index] = data;
        return;
      end
      value = read_line(index);
      for (int b = 0; b < 64; b++) if (strobe[b]) value[8*b+:8] = data[8*b+:8];
      lines[index] = value;
    endfunction

    function byte unsigned read_byte(addr_t address);
      line_t value = read_line(address[39:6]);
      return value[8*address[5:0]+:8];
    endfunction

    function void write_byte(addr_t address, byte unsigned data);
      line_t value = read_line(address[39:6]);
      value[8*address[5:0]+:8] = data;
      lines[address[39:6]] = value;
    endfunction

    function bit [31:0] read_word(addr_t address);
      bit [31:0] value;
      for (int b = 0; b < 4; b++) value[8*b+:8] = read_byte(address + addr_t'(b));
      return value;
    endfunction

    function void write_word(addr_t address, bit [31:0] data);
      for (int b = 0; b < 4; b++) write_byte(address + addr_t'(b), data[8*b+:8]);
    endfunction

    // Byte runs go line by line
    function void read_bytes(addr_t address, int length, ref byte unsigned data[]);
      line_t value;
      line_index_t index;
      int done;
      data = new[length];
      done = 0;
      while (done < length) begin
        addr_t at = address + addr_t'(done);
        int offset = int'(at[5:0]);
        int count = 64 - offset;
        if (count > length - done) count = length - done;
        value = read_line(at[39:6]);
        for (int b = 0; b < count; b++) data[done+b] = value[8*(offset+b)+:8];
        done += count;
      end
    endfunction

    function void write_bytes(addr_t address, const ref byte unsigned data[]);
      line_t value;
      bit [63:0] strobe;
      int done;
      done = 0;
      while (done < data.size()) begin
        addr_t at = address + addr_t'(done);
        int offset = int'(at[5:0]);
        int count = 64 - offset;
        if (count > data.size() - done) count = data.size() - done;
        value  = '0;
        strobe = '0;
        for (int b = 0; b < count; b++) begin
          value[8*(offset+b)+:8] = data[done+b];
          strobe[offset+b] = 1'b1;
        end
        write_line(at[39:6], value, strobe);
        done += count;
      end
    endfunction

    function void copy_from(tmx_mem other);
      lines = other.lines;
    endfunction
  endclass

  // Decoded descriptor
  class tmx_desc;
    int unsigned index;
    addr_t address;
    int opcode;
    int fmt_a;
    int fmt_b;
    int fmt_d;
    int acc;
    int init;
    int act;
    bit irq;
    bit fence;
    bit b_kn;
    bit sparse;
    int unsigned m;
    int unsigned n;
    int unsigned k;
    int unsigned batch;
    addr_t a;
    addr_t b;
    addr_t d;
    addr_t p;
    addr_t c;
    longint unsigned a_stride;
    longint unsigned b_stride;
    longint unsigned d_stride;
    longint unsigned b_blk_stride;
    longint unsigned b_chunk_stride;
    longint unsigned c_stride;
    int clamp_lo;
    int clamp_hi;

    // Attention batch strides
    longint unsigned a_batch_stride;
    longint unsigned b_batch_stride;
    longint unsigned d_batch_stride;

    // Convolution geometry
    int unsigned oh;
    int unsigned ow;
    int unsigned ih;
    int unsigned iw;
    int unsigned c_in;
    int unsigned c_out;
    int unsigned kernel_h;
    int unsigned kernel_w;
    int unsigned stride_y;
    int unsigned stride_x;
    int unsigned dil_y;
    int unsigned dil_x;
    int unsigned pad_top;
    int unsigned pad_left;

    // Semaphores
    bit [31:0] sem_value;
    bit [31:0] sem_mask;
    addr_t sem_address;

    // Extension record
    bit has_ext;
    addr_t sa;
    addr_t sb;
    addr_t sd;
    longint unsigned sa_stride;
    longint unsigned sb_stride;
    longint unsigned sb_blk_stride;
    longint unsigned sb_chunk_stride;
    longint unsigned sd_stride;
    bit [31:0] clamp_lo_f;
    bit [31:0] clamp_hi_f;
    bit [31:0] leaky;
    longint unsigned sa_batch_stride;
    longint unsigned sb_batch_stride;
    longint unsigned sd_batch_stride;

    // Channels of one tap rounded up to whole 32-element blocks
    function int unsigned padded_channels();
      return 32 * ((c_in + 31) / 32);
    endfunction

    function longint unsigned conv_rows();
      return longint'(batch) * oh * ow;
    endfunction

    // The GEMM that a convolution runs. M is cut to 32 bits here, and check()
    // rejects every convolution whose M does not fit MDIM_W bits anyway.
    function void conv_shape();
      m = int'(conv_rows());
      n = c_out;
      k = kernel_h * kernel_w * padded_channels();
    endfunction

    function bit computes();
      return opcode == OP_GEMM || opcode == OP_CONV || opcode == OP_ATTN_QK || opcode == OP_ATTN_PV;
    endfunction

    function bit mx_operands();
      return fmt_a == FMT_MXE4M3 || fmt_a == FMT_MXE5M2 || fmt_a == FMT_MXFP4;
    endfunction

    function bit mx_output();
      return fmt_d == OUT_MXE4M3 || fmt_d == OUT_MXE5M2 || fmt_d == OUT_MXFP4;
    endfunction

    function bit float_output();
      return fmt_d >= OUT_FP32 && fmt_d <= OUT_MXFP4;
    endfunction

    function bit needs_ext();
      return computes() && (fmt_a == FMT_MXE4M3 || fmt_a == FMT_MXE5M2 || fmt_a == FMT_MXFP4 ||
                            fmt_b == FMT_MXE4M3 || fmt_b == FMT_MXE5M2 || fmt_b == FMT_MXFP4 ||
                            float_output() || act == ACT_LEAKY || sparse);
    endfunction

    // Output element size in bytes (MXFP4 counts one)
    function int esize();
      case (fmt_d)
        OUT_INT32, OUT_FP32: return 4;
        OUT_FP16, OUT_BF16: return 2;
        default: return 1;
      endcase
    endfunction

    // Bytes of one output row
    function longint unsigned row_bytes();
      if (fmt_d == OUT_MXFP4) return (longint'(n) + 1) / 2;
      return longint'(n) * esize();
    endfunction

    function string describe();
      string text = $sformatf(
          "idx %0d op %0d fmt %0d/%0d/%0d acc %0d init %0d act %0d irq %0b M %0d N %0d K %0d A %h/%0d B %h/%0d/%0d/%0d D %h/%0d P %h clamp %0d..%0d",
          index,
          opcode,
          fmt_a,
          fmt_b,
          fmt_d,
          acc,
          init,
          act,
          irq,
          m,
          n,
          k,
          a,
          a_stride,
          b,
          b_stride,
          b_blk_stride,
          b_chunk_stride,
          d,
          d_stride,
          p,
          clamp_lo,
          clamp_hi
      );
      case (opcode)
        OP_GEMM: if (b_kn) text = {text, " b_kn"};
        OP_CONV:
        text = {
          text,
          $sformatf(
              " batch %0d in %0dx%0dx%0d out %0dx%0dx%0d kernel %0dx%0d stride %0d,%0d dil %0d,%0d pad %0d,%0d",
              batch, ih, iw, c_in, oh, ow, c_out, kernel_h, kernel_w, stride_y, stride_x, dil_y,
              dil_x, pad_top, pad_left)
        };
        OP_ATTN_QK, OP_ATTN_PV:
        text = {
          text,
          $sformatf(
              " batch %0d strides %0d/%0d/%0d scales %0d/%0d/%0d", batch, a_batch_stride,
              b_batch_stride, d_batch_stride, sa_batch_stride, sb_batch_stride, sd_batch_stride)
        };
        OP_SEM_WAIT, OP_SEM_SIGNAL:
        text = {text, $sformatf(" sem %h value %h mask %h", sem_address, sem_value, sem_mask)};
        default: ;
      endcase
      return text;
    endfunction
  endclass

  // Outcome of a run of the ring
  class tmx_ring_result;
    int unsigned head;
    int unsigned retired;
    bit irq_done;
    int err_code;
    int unsigned err_index;
    addr_t err_address;
    // A SEM_WAIT whose condition does not hold in the image stops the walk
    bit waiting;
  endclass

  class tmx_model;
    int lanes;
    int spm_kb;
    int blk;
    int chunk_bytes;
    int slices;

    tmx_mem image;

    // Bytes that may also hold their old value (interrupted jobs)
    byte unsigned loose[addr_t];

    // Vector dumps for the Python cross-checks: INT8 GEMMs with integer
    // output go to dump_fd, every other compute job to fp_dump_fd
    int dump_fd;
    longint unsigned dump_limit;
    int fp_dump_fd;
    longint unsigned fp_dump_limit;

    // Sparse INT8 jobs with integer output, for dv/py/xcheck_sparse.py
    int sparse_dump_fd;

    // Opcodes this release executes, whether it takes b_kn, and which of
    // them it runs with non-MX operands only. With full_acceptance set,
    // check() takes every job of the specification.
    bit [6:0] release_opcodes;
    bit release_b_kn;
    bit [6:0] release_plain_only;
    bit release_b_kn_plain_only;
    bit full_acceptance;

    // 2:4 sparse B runs from release 1.1 on. Compile with TMX_SPARSE_REJECT
    // for a tmx_cmd that still rejects every sparse descriptor.
    bit release_sparse;

    // Addresses stored since the bench last cleared the set
    bit track_stores;
    bit stored[addr_t];

    // Last line read, because operand reads walk lines byte by byte
    line_index_t cached_index;
    line_t cached_line;
    bit cached_valid;

    function new(int lanes_value, int spm_kb_value);
      lanes = lanes_value;
      spm_kb = spm_kb_value;
      blk = (spm_kb < 32) ? 32 : spm_kb;
      chunk_bytes = spm_kb * 1024 / (4 * blk);
      slices = chunk_bytes / 32;
      image = new();
      dump_fd = 0;
      dump_limit = 64'd4_000_000;
      fp_dump_fd = 0;
      sparse_dump_fd = 0;
      fp_dump_limit = 64'd300_000;
      release_opcodes = '0;
      release_opcodes[OP_GEMM] = 1'b1;
      release_opcodes[OP_FENCE] = 1'b1;
      release_opcodes[OP_SEM_WAIT] = 1'b1;
      release_opcodes[OP_ATTN_QK] = 1'b1;
      release_opcodes[OP_SEM_SIGNAL] = 1'b1;
      release_opcodes[OP_CONV] = 1'b1;
      release_opcodes[OP_ATTN_PV] = 1'b1;
      release_b_kn = 1'b1;
      release_plain_only = '0;
      release_b_kn_plain_only = 1'b0;
      full_acceptance = 1'b0;
`ifdef TMX_SPARSE_REJECT
      release_sparse = 1'b0;
`else
      release_sparse = 1'b1;
`endif
      track_stores = 1'b0;
      cached_valid = 1'b0;
    endfunction

    function bit [31:0] config_value();
      return {4'($clog2(slices)), 4'($clog2(blk)), 16'(spm_kb), 8'(lanes)};
    endfunction

    // Descriptor decode
    function tmx_desc decode(addr_t address, int unsigned index);
      tmx_desc desc = new();
      bit [31:0] word[16];
      for (int w = 0; w < 16; w++) word[w] = image.read_word(address + addr_t'(4 * w));
      desc.index = index;
      desc.address = address;
      desc.opcode = int'(word[0][3:0]);
      desc.fmt_a = int'(word[0][11:8]);
      desc.fmt_b = int'(word[0][15:12]);
      desc.fmt_d = int'(word[0][19:16]);
      desc.acc = int'(word[0][21:20]);
      desc.init = int'(word[0][23:22]);
      desc.act = int'(word[0][26:24]);
      desc.irq = word[0][27];
      desc.fence = word[0][28];
      desc.b_kn = word[0][29];
      desc.sparse = word[0][30];
      desc.m = word[1][15:0];
      desc.n = word[1][31:16];
      desc.k = word[2][23:0];
      desc.batch = word[2][31:24];
      desc.a = {word[7][7:0], word[3]};
      desc.b = {word[7][15:8], word[4]};
      desc.d = {word[7][23:16], word[5]};
      desc.p = {word[7][31:24], word[6]};
      desc.a_stride = word[8];
      desc.b_stride = word[9];
      desc.d_stride = word[10];
      desc.b_blk_stride = word[11];
      desc.b_chunk_stride = word[12];
      desc.c = {word[15][7:0], word[13]};
      desc.c_stride = word[14];
      desc.clamp_lo = int'($signed(word[15][15:8]));
      desc.clamp_hi = int'($signed(word[15][23:16]));
      desc.a_batch_stride = word[11];
      desc.b_batch_stride = word[12];
      desc.d_batch_stride = word[13];
      desc.sem_value = word[1];
      desc.sem_mask = word[2];
      desc.sem_address = {word[7][7:0], word[3]};

      if (desc.opcode == OP_CONV) begin
        desc.oh = word[1][15:0];
        desc.ow = word[1][31:16];
        desc.ih = word[2][15:0];
        desc.iw = word[2][31:16];
        desc.b_stride = word[9];
        desc.d_stride = word[10];
        desc.b_blk_stride = word[11];
        desc.b_chunk_stride = word[12];
        desc.c_in = word[13][15:0];
        desc.c_out = word[13][31:16];
        desc.kernel_h = word[14][3:0];
        desc.kernel_w = word[14][7:4];
        desc.stride_y = word[14][11:8];
        desc.stride_x = word[14][15:12];
        desc.dil_y = word[14][19:16];
        desc.dil_x = word[14][23:20];
        desc.pad_top = word[14][27:24];
        desc.pad_left = word[14][31:28];
        desc.batch = word[15][7:0];
        desc.c = '0;
        desc.c_stride = 0;
        desc.conv_shape();
      end

      desc.has_ext = desc.needs_ext();
      if (desc.has_ext) begin
        addr_t record = desc.p - addr_t'(EXT_BYTES);
        bit [31:0] ext[15];
        for (int w = 0; w < 15; w++) ext[w] = image.read_word(record + addr_t'(4 * w));
        desc.sa = {ext[3][7:0], ext[0]};
        desc.sb = {ext[3][15:8], ext[1]};
        desc.sd = {ext[3][23:16], ext[2]};
        desc.sa_stride = ext[4];
        desc.sb_stride = ext[5];
        desc.sb_blk_stride = ext[6];
        desc.sb_chunk_stride = ext[7];
        desc.sd_stride = ext[8];
        desc.clamp_lo_f = ext[9];
        desc.clamp_hi_f = ext[10];
        desc.leaky = ext[11];
        desc.sa_batch_stride = ext[12];
        desc.sb_batch_stride = ext[13];
        desc.sd_batch_stride = ext[14];
      end
      return desc;
    endfunction

    // Rejection before any memory traffic, in the order of the interface
    // specification. Without full_acceptance only the opcodes in
    // release_opcodes pass, b_kn only with release_b_kn, and the plain-only
    // ones only without MX operands.
    function int check(tmx_desc desc);
      if (desc.opcode > OP_SEM_SIGNAL) return ERR_OPCODE;
      if (!full_acceptance && !release_opcodes[desc.opcode]) return ERR_OPCODE;
      if (desc.opcode == OP_FENCE) return ERR_NONE;
      if (desc.opcode == OP_SEM_WAIT || desc.opcode == OP_SEM_SIGNAL)
        return (desc.sem_address[1:0] != 0) ? ERR_SHAPE : ERR_NONE;
      if (!formats_accepted(desc)) return ERR_FORMAT;
      if (desc.sparse && !sparse_accepted(desc)) return ERR_FORMAT;
      if (!full_acceptance && !release_sparse && desc.sparse) return ERR_FORMAT;
      if (!full_acceptance && !release_b_kn && desc.opcode == OP_GEMM && desc.b_kn) return ERR_FORMAT;
      if (!full_acceptance && (mx_format(desc.fmt_a) || mx_format(desc.fmt_b)) &&
          (release_plain_only[desc.opcode] ||
           (desc.opcode == OP_GEMM && desc.b_kn && release_b_kn_plain_only)))
        return ERR_FORMAT;

      if (desc.opcode == OP_CONV) begin
        if (desc.oh == 0 || desc.ow == 0 || desc.ih == 0 || desc.iw == 0 || desc.c_in == 0 ||
            desc.c_out == 0 || desc.kernel_h == 0 || desc.kernel_w == 0 || desc.stride_y == 0 ||
            desc.stride_x == 0 || desc.dil_y == 0 || desc.dil_x == 0 || desc.batch == 0)
          return ERR_SHAPE;
        // An odd pixel of FP4 channels would start in the middle of a byte
        if (element_width(desc.fmt_a) == 4 && desc.c_in[0]) return ERR_SHAPE;
        if (desc.conv_rows() > CONV_ROWS_MAX) return ERR_SHAPE;
      end else begin
        if (desc.m == 0 || desc.n == 0 || desc.k == 0) return ERR_SHAPE;
        if (desc.opcode != OP_GEMM && desc.batch == 0) return ERR_SHAPE;
      end
      if (desc.d_stride < desc.row_bytes()) return ERR_SHAPE;
      return ERR_NONE;
    endfunction

    static function bit formats_accepted(tmx_desc desc);
      bit fp8_a = desc.fmt_a == FMT_E4M3 || desc.fmt_a == FMT_E5M2;
      bit fp8_b = desc.fmt_b == FMT_E4M3 || desc.fmt_b == FMT_E5M2;
      bit mx8_a = desc.fmt_a == FMT_MXE4M3 || desc.fmt_a == FMT_MXE5M2;
      bit mx8_b = desc.fmt_b == FMT_MXE4M3 || desc.fmt_b == FMT_MXE5M2;
      bit float_pair = (fp8_a && fp8_b) || (mx8_a && mx8_b) || desc.fmt_a == desc.fmt_b &&
          (desc.fmt_a == FMT_FP4 || desc.fmt_a == FMT_MXFP4 || desc.fmt_a == FMT_FP16 ||
           desc.fmt_a == FMT_BF16);
      if (desc.fmt_a == FMT_INT8 && desc.fmt_b == FMT_INT8) begin
        if (desc.acc != ACC_INT32 || desc.fmt_d > OUT_MXFP4) return 1'b0;
      end else if (float_pair) begin
        if (desc.acc != ACC_FP32 && desc.acc != ACC_FP16) return 1'b0;
        if (!desc.float_output()) return 1'b0;
      end else begin
        return 1'b0;
      end
      if (desc.init > INIT_PRIOR) return 1'b0;
      if (desc.init == INIT_PRIOR && desc.opcode != OP_GEMM) return 1'b0;
      if (desc.act > ACT_LEAKY) return 1'b0;
      if (desc.act == ACT_LEAKY && !desc.float_output()) return 1'b0;
      return 1'b1;
    endfunction

    // Sparse B: GEMM with Bᵀ or CONV, INT8 x INT8 or a pair of non-MX FP8
    static function bit sparse_accepted(tmx_desc desc);
      bit fp8_a = desc.fmt_a == FMT_E4M3 || desc.fmt_a == FMT_E5M2;
      bit fp8_b = desc.fmt_b == FMT_E4M3 || desc.fmt_b == FMT_E5M2;
      if (!(desc.opcode == OP_GEMM && !desc.b_kn) && desc.opcode != OP_CONV) return 1'b0;
      return (desc.fmt_a == FMT_INT8 && desc.fmt_b == FMT_INT8) || (fp8_a && fp8_b);
    endfunction

    // Kept values and index bytes of a sparse column, each in the Bᵀ
    // address form with the chunk tile cut to a half and an eighth
    function byte unsigned sparse_value(tmx_desc desc, int unsigned n, int unsigned j);
      int unsigned tile = chunk_bytes / 2;
      return fetch_byte(desc.b + addr_t'(longint'(n % blk) * desc.b_stride +
                                         longint'(n / blk) * desc.b_blk_stride +
                                         longint'(j / tile) * desc.b_chunk_stride + j % tile));
    endfunction

    function byte unsigned sparse_index(tmx_desc desc, int unsigned n, int unsigned i);
      int unsigned tile = chunk_bytes / 8;
      return fetch_byte(desc.sb + addr_t'(longint'(n % blk) * desc.sb_stride +
                                          longint'(n / blk) * desc.sb_blk_stride +
                                          longint'(i / tile) * desc.sb_chunk_stride + i % tile));
    endfunction

    // Kept values of column n and the dense position of each. The stored
    // count is 2*ceil(K/4), and the rest up to whole steps of 64 positions
    // are zeros as the realigner fills them.
    function void sparse_column(tmx_desc desc, int unsigned n, int unsigned kept, ref int values[],
                                ref int positions[], input int unsigned base);
      int unsigned stored = 2 * ((desc.k + 3) / 4);
      for (int unsigned j = 0; j < kept; j++) begin
        byte unsigned index_byte;
        int unsigned q = j / 2;
        values[base+j] = 0;
        positions[base+j] = int'(4 * q);
        if (j >= stored) continue;
        values[base+j] = int'(sparse_value(desc, n, j));
        index_byte = sparse_index(desc, n, q / 2);
        positions[base+j] = int'(4 * q) + int'((index_byte >> (4 * (q % 2) + 2 * (j % 2))) & 3);
      end
    endfunction

    // Bᵀ byte address for column n and byte offset k along the row
    function addr_t b_address(tmx_desc desc, int unsigned n, int unsigned k);
      return desc.b + addr_t'(longint'(n % blk) * desc.b_stride + longint'(n / blk) * desc.b_blk_stride
                     + longint'(k / chunk_bytes) * desc.b_chunk_stride + longint'(k % chunk_bytes));
    endfunction

    static function int requantize(int acc_value, int mult, int shift, int act, int clamp_lo,
                                   int clamp_hi);
      return tmx_requantize(acc_value, mult, shift, act, clamp_lo, clamp_hi);
    endfunction

    // Operand reads
    function byte unsigned fetch_byte(addr_t address);
      line_index_t index = address[39:6];
      if (!cached_valid || index != cached_index) begin
        cached_line = image.read_line(index);
        cached_index = index;
        cached_valid = 1'b1;
      end
      return cached_line[8*address[5:0]+:8];
    endfunction

    static function int operand_bits(int fmt);
      return element_width(fmt);
    endfunction

    static function int element_width(int fmt);
      case (fmt)
        FMT_FP4, FMT_MXFP4: return 4;
        FMT_FP16, FMT_BF16: return 16;
        default: return 8;
      endcase
    endfunction

    // Byte offset of element k along a row
    static function longint unsigned element_offset(int fmt, longint unsigned k);
      case (element_width(fmt))
        4: return k / 2;
        16: return 2 * k;
        default: return k;
      endcase
    endfunction

    // Element whose byte offset is at address, k picking the FP4 nibble
    function bit [15:0] fetch_element(addr_t address, int fmt, longint unsigned k);
      byte unsigned low = fetch_byte(address);
      case (element_width(fmt))
        4: return k[0] ? {12'h0, low[7:4]} : {12'h0, low[3:0]};
        16: return {fetch_byte(address + 40'd1), low};
        default: return {8'h0, low};
      endcase
    endfunction

    static function int group_terms(int fmt);
      return (fmt == FMT_FP16 || fmt == FMT_BF16) ? 8 : 32;
    endfunction

    static function bit mx_format(int fmt);
      return fmt == FMT_MXE4M3 || fmt == FMT_MXE5M2 || fmt == FMT_MXFP4;
    endfunction

    // Elements of K in one chunk
    function int chunk_elements(int fmt);
      case (element_width(fmt))
        4: return 2 * chunk_bytes;
        16: return chunk_bytes / 2;
        default: return chunk_bytes;
      endcase
    endfunction

    // Convolution: input pixel of GEMM row m and tap t, or 0 outside the image
    function bit conv_pixel(tmx_desc desc, int unsigned m, int unsigned tap, output int unsigned image_row,
                            output int unsigned ix);
      int unsigned pixels = desc.oh * desc.ow;
      int unsigned batch_index = m / pixels;
      int unsigned oy = (m % pixels) / desc.ow;
      int unsigned ox = m % desc.ow;
      int iy = int'(oy * desc.stride_y + (tap / desc.kernel_w) * desc.dil_y) - int'(desc.pad_top);
      int x = int'(ox * desc.stride_x + (tap % desc.kernel_w) * desc.dil_x) - int'(desc.pad_left);
      image_row = 0;
      ix = 0;
      if (iy < 0 || iy >= int'(desc.ih) || x < 0 || x >= int'(desc.iw)) return 1'b0;
      image_row = batch_index * desc.ih + int'(iy);
      ix = int'(x);
      return 1'b1;
    endfunction

    function bit [15:0] a_element(tmx_desc desc, int unsigned batch_index, int unsigned m,
                                  int unsigned k);
      if (desc.opcode == OP_CONV) begin
        int unsigned padded = 32 * ((desc.c_in + 31) / 32);
        int unsigned channel = k % padded;
        int unsigned image_row;
        int unsigned ix;
        longint unsigned index;
        if (channel >= desc.c_in) return 16'h0;
        if (!conv_pixel(desc, m, k / padded, image_row, ix)) return 16'h0;
        index = longint'(ix) * desc.c_in + channel;
        return fetch_element(desc.a + addr_t'(longint'(image_row) * desc.a_stride +
                                              element_offset(desc.fmt_a, index)), desc.fmt_a, index);
      end
      return fetch_element(desc.a + addr_t'(longint'(batch_index) * desc.a_batch_stride *
                                            (desc.opcode != OP_GEMM) + longint'(m) * desc.a_stride +
                                            element_offset(desc.fmt_a, k)), desc.fmt_a, k);
    endfunction

    function bit [15:0] b_element(tmx_desc desc, int unsigned batch_index, int unsigned n,
                                  int unsigned k);
      int fmt = desc.fmt_b;
      case (desc.opcode)
        OP_ATTN_QK:
        return fetch_element(desc.b + addr_t'(longint'(batch_index) * desc.b_batch_stride +
                                              longint'(n) * desc.b_stride + element_offset(fmt, k)),
                             fmt, k);
        OP_ATTN_PV:
        return fetch_element(desc.b + addr_t'(longint'(batch_index) * desc.b_batch_stride +
                                              longint'(k) * desc.b_stride + element_offset(fmt, n)),
                             fmt, n);
        default: begin
          if (desc.opcode == OP_GEMM && desc.b_kn)
            return fetch_element(desc.b + addr_t'(longint'(k) * desc.b_stride +
                                                  element_offset(fmt, n)), fmt, n);
          return fetch_element(b_address(desc, n, int'(element_offset(fmt, k))), fmt, k);
        end
      endcase
    endfunction

    // Scale bytes of the block holding element k
    function bit [7:0] a_scale(tmx_desc desc, int unsigned batch_index, int unsigned m,
                               int unsigned k);
      if (!mx_format(desc.fmt_a)) return 8'd127;
      if (desc.opcode == OP_CONV) begin
        int unsigned padded = 32 * ((desc.c_in + 31) / 32);
        int unsigned image_row;
        int unsigned ix;
        // The DMA inserts a zero scale byte for a padded pixel. The A terms
        // are zero there, so only a NaN scale could change the group.
        if (!conv_pixel(desc, m, k / padded, image_row, ix)) return 8'h00;
        return fetch_byte(desc.sa + addr_t'(longint'(image_row) * desc.sa_stride +
                                            longint'(ix) * (padded / 32) + (k % padded) / 32));
      end
      return fetch_byte(desc.sa + addr_t'(longint'(batch_index) * desc.sa_batch_stride *
                                          (desc.opcode != OP_GEMM) + longint'(m) * desc.sa_stride +
                                          k / 32));
    endfunction

    function bit [7:0] b_scale(tmx_desc desc, int unsigned batch_index, int unsigned n,
                               int unsigned k);
      longint unsigned batch_offset;
      int unsigned per_chunk = chunk_elements(desc.fmt_b);
      if (!mx_format(desc.fmt_b)) return 8'd127;
      batch_offset = (desc.opcode == OP_ATTN_QK || desc.opcode == OP_ATTN_PV) ?
          longint'(batch_index) * desc.sb_batch_stride : 0;
      if (desc.opcode == OP_ATTN_PV || (desc.opcode == OP_GEMM && desc.b_kn))
        return fetch_byte(desc.sb + addr_t'(batch_offset + longint'(k / 32) * desc.sb_stride + n));
      return fetch_byte(desc.sb + addr_t'(batch_offset + longint'(n % blk) * desc.sb_stride +
                                          longint'(n / blk) * desc.sb_blk_stride +
                                          longint'(k / per_chunk) * desc.sb_chunk_stride +
                                          (k % per_chunk) / 32));
    endfunction

    // Prior C element of row m and column n, FP16 in bits 15:0
    function bit [31:0] prior_c(tmx_desc desc, int unsigned m, int unsigned n);
      addr_t at = desc.c + addr_t'(longint'(m) * desc.c_stride +
                                   longint'(n) * ((desc.acc == ACC_FP16) ? 2 : 4));
      if (desc.acc == ACC_FP16) return {16'h0, image.read_byte(at + 40'd1), image.read_byte(at)};
      return image.read_word(at);
    endfunction

    // Parameter record of column n
    function bit [127:0] param_record(tmx_desc desc, int unsigned n);
      bit [127:0] record;
      addr_t at = desc.p + addr_t'(longint'(PARAM_BYTES) * n);
      for (int w = 0; w < 4; w++) record[32*w+:32] = image.read_word(at + addr_t'(4 * w));
      return record;
    endfunction

    // Operands, scales and parameters of one traced job
    function void fp_dump_operands(tmx_desc desc, int unsigned batch_index, int groups,
                                   const ref bit [7:0] a_scales[], const ref bit [7:0] b_scales[],
                                   const ref bit [31:0] scale[], const ref bit [31:0] bias[],
                                   const ref int mult[],
                                   const ref int shift[]);
      $fwrite(fp_dump_fd, "fjob %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %h %h %h %0d %0d\n",
              desc.opcode, desc.fmt_a, desc.fmt_b, desc.fmt_d, desc.acc, desc.init, desc.act,
              desc.m, desc.n, desc.k, groups, desc.clamp_lo_f, desc.clamp_hi_f, desc.leaky,
              desc.clamp_lo, desc.clamp_hi);
      if (desc.opcode == OP_CONV) fp_dump_input(desc);
      for (int unsigned row = 0; row < desc.m; row++) begin
        $fwrite(fp_dump_fd, "a %0d", row);
        for (int unsigned i = 0; i < desc.k; i++)
        $fwrite(fp_dump_fd, " %h", a_element(desc, batch_index, row, i));
        $fwrite(fp_dump_fd, "\nsa %0d", row);
        for (int g = 0; g < groups; g++) $fwrite(fp_dump_fd, " %h", a_scales[row*groups+g]);
        $fwrite(fp_dump_fd, "\n");
      end
      for (int unsigned col = 0; col < desc.n; col++) begin
        $fwrite(fp_dump_fd, "b %0d", col);
        for (int unsigned i = 0; i < desc.k; i++)
        $fwrite(fp_dump_fd, " %h", b_element(desc, batch_index, col, i));
        $fwrite(fp_dump_fd, "\nsb %0d", col);
        for (int g = 0; g < groups; g++) $fwrite(fp_dump_fd, " %h", b_scales[col*groups+g]);
        $fwrite(fp_dump_fd, "\np %0d %h %h %0d %0d\n", col, scale[col], bias[col], mult[col],
                shift[col]);
      end

      // Prior C rows as raw bytes, so the Python check finds each element itself
      if (desc.init == INIT_PRIOR) begin
        int unsigned row_length = desc.n * ((desc.acc == ACC_FP16) ? 2 : 4);
        for (int unsigned row = 0; row < desc.m; row++) begin
          addr_t row_address = desc.c + addr_t'(longint'(row) * desc.c_stride);
          $fwrite(fp_dump_fd, "cr %0d", row);
          for (int unsigned i = 0; i < row_length; i++)
          $fwrite(fp_dump_fd, " %h", image.read_byte(row_address + addr_t'(i)));
          $fwrite(fp_dump_fd, "\n");
        end
      end
    endfunction

    // Convolution input straight from the NHWC image, with its pixel scales,
    // so that the Python check redoes the im2col walk on its own
    function void fp_dump_input(tmx_desc desc);
      int unsigned blocks = desc.padded_channels() / 32;
      $fwrite(fp_dump_fd, "cgeo %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
              desc.batch, desc.ih, desc.iw, desc.c_in, desc.kernel_h, desc.kernel_w, desc.stride_y,
              desc.stride_x, desc.dil_y, desc.dil_x, desc.pad_top, desc.pad_left, desc.oh, desc.ow);
      for (int unsigned image_row = 0; image_row < desc.batch * desc.ih; image_row++) begin
        addr_t row_address = desc.a + addr_t'(longint'(image_row) * desc.a_stride);
        $fwrite(fp_dump_fd, "xr %0d", image_row);
        for (int unsigned i = 0; i < desc.iw * desc.c_in; i++)
        $fwrite(fp_dump_fd, " %h", fetch_element(row_address + addr_t'(element_offset(desc.fmt_a, i)),
                                                 desc.fmt_a, i));
        $fwrite(fp_dump_fd, "\n");
        if (mx_format(desc.fmt_a)) begin
          addr_t scale_address = desc.sa + addr_t'(longint'(image_row) * desc.sa_stride);
          $fwrite(fp_dump_fd, "xs %0d", image_row);
          for (int unsigned i = 0; i < desc.iw * blocks; i++)
          $fwrite(fp_dump_fd, " %h", fetch_byte(scale_address + addr_t'(i)));
          $fwrite(fp_dump_fd, "\n");
        end
      end
    endfunction

    // Group trace and post values of one output element
    function void fp_dump_element(int unsigned row, int unsigned col, string trace,
                                  bit [31:0] start, bit [31:0] acc, bit [31:0] y, bit [31:0] out);
      $fwrite(fp_dump_fd, "%se %0d %0d %h %h %h %h\n", trace, row, col, start, acc, y, out);
    endfunction

    // One compute job (one batch entry of an attention job) into the image
    function void compute(tmx_desc desc, int unsigned batch_index, bit interrupted);
      int unsigned m = desc.m;
      int unsigned n = desc.n;
      int unsigned k = desc.k;
      bit integer_path = desc.fmt_a == FMT_INT8;
      int terms = group_terms(desc.fmt_a);
      int groups = int'((k + terms - 1) / terms);
      int window = group_window(desc.fmt_a);
      int a_values[];
      int b_values[];
      tmx_elem_t a_elems[];
      tmx_elem_t b_elems[];
      bit [7:0] a_scales[];
      bit [7:0] b_scales[];
      bit [31:0] bias[];
      bit [31:0] scale[];
      int mult[];
      int shift[];
      bit [31:0] accs[];
      int sums[];
      bit need_params;
      addr_t d_base;
      addr_t sd_base;
      bit [31:0] starts[];
      string traces[];
      bit tracing;
      bit [31:0] activated[];
      int kept = 32 * int'((k + 63) / 64);
      int sp_values[];
      int sp_positions[];
      tmx_elem_t sp_elems[];
      tmx_elem_t left[];
      tmx_elem_t right[];
      tmx_elem_t a_zero = elem_decode(16'h0, desc.fmt_a);

      // Operands
      if (desc.sparse) begin
        sp_values = new[n * kept];
        sp_positions = new[n * kept];
        for (int unsigned col = 0; col < n; col++)
        sparse_column(desc, col, kept, sp_values, sp_positions, col * kept);
        if (integer_path) begin
          a_values = new[m * k];
          for (int unsigned row = 0; row < m; row++)
          for (int unsigned i = 0; i < k; i++)
          a_values[row*k+i] = int'($signed(8'(a_element(desc, batch_index, row, i))));
        end else begin
          a_elems  = new[m * k];
          sp_elems = new[n * kept];
          left     = new[16];
          right    = new[16];
          for (int unsigned row = 0; row < m; row++)
          for (int unsigned i = 0; i < k; i++)
          a_elems[row*k+i] = elem_decode(a_element(desc, batch_index, row, i), desc.fmt_a);
          foreach (sp_values[i]) sp_elems[i] = elem_decode(16'(sp_values[i]), desc.fmt_b);
        end
      end else if (integer_path) begin
        a_values = new[m * k];
        b_values = new[n * k];
        for (int unsigned row = 0; row < m; row++)
        for (int unsigned i = 0; i < k; i++)
        a_values[row*k+i] = int'($signed(8'(a_element(desc, batch_index, row, i))));
        for (int unsigned col = 0; col < n; col++)
        for (int unsigned i = 0; i < k; i++)
        b_values[col*k+i] = int'($signed(8'(b_element(desc, batch_index, col, i))));
      end else begin
        a_elems  = new[m * k];
        b_elems  = new[n * k];
        a_scales = new[m * groups];
        b_scales = new[n * groups];
        for (int unsigned row = 0; row < m; row++) begin
          for (int unsigned i = 0; i < k; i++)
          a_elems[row*k+i] = elem_decode(a_element(desc, batch_index, row, i), desc.fmt_a);
          for (int g = 0; g < groups; g++)
          a_scales[row*groups+g] = a_scale(desc, batch_index, row, g * terms);
        end
        for (int unsigned col = 0; col < n; col++) begin
          for (int unsigned i = 0; i < k; i++)
          b_elems[col*k+i] = elem_decode(b_element(desc, batch_index, col, i), desc.fmt_b);
          for (int g = 0; g < groups; g++)
          b_scales[col*groups+g] = b_scale(desc, batch_index, col, g * terms);
        end
      end

      // Parameters
      need_params = (desc.init == INIT_BIAS) || (desc.fmt_d != OUT_INT32);
      bias  = new[n];
      scale = new[n];
      mult  = new[n];
      shift = new[n];
      for (int unsigned col = 0; col < n; col++) begin
        bias[col]  = 0;
        scale[col] = 0;
        mult[col]  = 0;
        shift[col] = 0;
        if (need_params) begin
          bit [127:0] record = param_record(desc, col);
          if (desc.init == INIT_BIAS) bias[col] = record[31:0];
          scale[col] = record[63:32];
          mult[col]  = int'(record[95:64]);
          shift[col] = int'(record[127:96] & 32'h3F);
        end
      end

      tracing = fp_dump_fd != 0 && !desc.sparse && !(integer_path && (desc.fmt_d == OUT_INT32 ||
                                                       desc.fmt_d == OUT_INT8)) &&
          longint'(m) * n * (groups + 1) + longint'(m + n) * k <= fp_dump_limit;
      if (tracing)
        fp_dump_operands(desc, batch_index, integer_path ? 0 : groups, a_scales, b_scales, scale,
                         bias, mult, shift);

      // Accumulation in increasing K order
      accs = new[m * n];
      sums = new[m * n];
      starts = new[m * n];
      traces = new[tracing ? m * n : 0];
      for (int unsigned row = 0; row < m; row++) begin
        for (int unsigned col = 0; col < n; col++) begin
          bit [31:0] start;
          bit [31:0] value;
          case (desc.init)
            INIT_BIAS: start = bias[col];
            INIT_PRIOR: start = prior_c(desc, row, col);
            default: start = '0;
          endcase
          value = tmx_acc_start(desc.acc, desc.init, start);
          starts[row*n+col] = value;
          if (desc.sparse && integer_path) begin
            int total = 0;
            int a_base = int'(row * k);
            int v_base = int'(col) * kept;
            for (int j = 0; j < kept; j++) begin
              int position = sp_positions[v_base+j];
              if (position < int'(k))
                total += a_values[a_base+position] * int'($signed(8'(sp_values[v_base+j])));
            end
            sums[row*n+col] = total;
            value = value + total;
          end else if (desc.sparse) begin
            // Group g holds kept values 16g to 16g+15, dense positions 32g to 32g+31
            int v_base = int'(col) * kept;
            int a_base = int'(row * k);
            for (int g = 0; g < groups; g++) begin
              tmx_gs_t sum;
              for (int i = 0; i < 16; i++) begin
                int position;
                position = sp_positions[v_base+16*g+i];
                left[i]  = (position < int'(k)) ? a_elems[a_base+position] : a_zero;
                right[i] = sp_elems[v_base+16*g+i];
              end
              sum = group_sum_elems(left, 0, right, 0, 16, window, 8'd127, 8'd127);
              value = tmx_acc_add(desc.acc, value, sum);
            end
          end else if (integer_path) begin
            int total = 0;
            int a_base = int'(row * k);
            int b_base = int'(col * k);
            for (int unsigned i = 0; i < k; i++) total += a_values[a_base+i] * b_values[b_base+i];
            sums[row*n+col] = total;
            value = value + total;
          end else begin
            for (int g = 0; g < groups; g++) begin
              int first = g * terms;
              int count = (int'(k) - first < terms) ? int'(k) - first : terms;
              tmx_gs_t sum = group_sum_elems(
                  a_elems, int'(row * k) + first, b_elems, int'(col * k) + first, count, window,
                  a_scales[row*groups+g], b_scales[col*groups+g]);
              value = tmx_acc_add(desc.acc, value, sum);
              if (tracing)
                traces[row*n+col] = {
                  traces[row*n+col],
                  $sformatf("g %0d %0d %0d %h\n", sum.spc, sum.mant, sum.exp, value)
                };
            end
          end
          accs[row*n+col] = value;
        end
      end

      // Post and store
      d_base = desc.d + addr_t'(longint'(batch_index) * desc.d_batch_stride *
                                (desc.opcode == OP_ATTN_QK || desc.opcode == OP_ATTN_PV));
      sd_base = desc.sd + addr_t'(longint'(batch_index) * desc.sd_batch_stride *
                                  (desc.opcode == OP_ATTN_QK || desc.opcode == OP_ATTN_PV));
      activated = new[desc.mx_output() ? m * n : 0];
      for (int unsigned row = 0; row < m; row++) begin
        addr_t row_address = d_base + addr_t'(longint'(row) * desc.d_stride);
        if (!desc.mx_output()) begin
          for (int unsigned col = 0; col < n; col++) begin
            bit [31:0] bits = tmx_post_element(
                desc.fmt_d, desc.acc, desc.act, accs[row*n+col], scale[col], mult[col], shift[col],
                desc.clamp_lo, desc.clamp_hi, desc.clamp_lo_f, desc.clamp_hi_f, desc.leaky);
            for (int b = 0; b < desc.esize(); b++)
            store(row_address + addr_t'(longint'(col) * desc.esize() + b), bits[8*b+:8],
                  interrupted);
          end
        end else begin
          for (int unsigned first = 0; first < n; first += 32) begin
            int count = (n - first < 32) ? int'(n - first) : 32;
            bit [31:0] y[] = new[count];
            bit [7:0] scale_byte;
            bit [7:0] elems[];
            for (int i = 0; i < count; i++) begin
              y[i] = tmx_post_activate(
                  desc.acc, desc.act, accs[row*n+first+i], scale[first+i], desc.clamp_lo_f,
                  desc.clamp_hi_f, desc.leaky);
              activated[row*n+first+i] = y[i];
            end
            tmx_post_mx_block(desc.fmt_d, y, scale_byte, elems);
            store(sd_base + addr_t'(longint'(row) * desc.sd_stride + first / 32), scale_byte,
                  interrupted);
            if (desc.fmt_d == OUT_MXFP4) begin
              for (int i = 0; i < count; i += 2) begin
                bit [3:0] high = (i + 1 < count) ? elems[i+1][3:0] : 4'h0;
                store(row_address + addr_t'((first + i) / 2), {high, elems[i][3:0]}, interrupted);
              end
            end else begin
              for (int i = 0; i < count; i++)
              store(row_address + addr_t'(first + i), elems[i], interrupted);
            end
          end
        end
      end

      // Both dumps take the stored values back out of the image, so the
      // Python checks also see where each result landed.
      if (desc.sparse) begin
        if (integer_path && (desc.fmt_d == OUT_INT32 || desc.fmt_d == OUT_INT8))
          dump_sparse(desc, a_values, kept, sums, bias, mult, shift);
      end else if (integer_path && (desc.fmt_d == OUT_INT32 || desc.fmt_d == OUT_INT8)) begin
        if (desc.opcode == OP_CONV) dump_conv(desc, sums, bias, mult, shift);
        else dump(desc, batch_index, a_values, b_values, sums, bias, mult, shift);
      end
      if (tracing) begin
        for (int unsigned row = 0; row < m; row++) begin
          for (int unsigned col = 0; col < n; col++)
          fp_dump_element(row, col, traces[row*n+col], starts[row*n+col], accs[row*n+col],
                          desc.mx_output() ? activated[row*n+col] : tmx_post_activate(
                              desc.acc, desc.act, accs[row*n+col], scale[col], desc.clamp_lo_f,
                              desc.clamp_hi_f, desc.leaky),
                          stored_element(desc, batch_index, row, col));
          if (desc.mx_output())
            for (int unsigned block = 0; block < (n + 31) / 32; block++)
            $fwrite(fp_dump_fd, "x %0d %0d %h\n", row, block, stored_scale(desc, batch_index, row,
                                                                              block));
        end
        $fwrite(fp_dump_fd, "end\n");
      end
    endfunction

    // Output element and MX scale as the image holds them, by the memory layouts
    function bit [31:0] stored_element(tmx_desc desc, int unsigned batch_index, int unsigned row,
                                       int unsigned col);
      bit [31:0] bits = '0;
      bit attention = desc.opcode == OP_ATTN_QK || desc.opcode == OP_ATTN_PV;
      addr_t address = desc.d + addr_t'(longint'(batch_index) * desc.d_batch_stride * attention +
                                        longint'(row) * desc.d_stride);
      if (desc.fmt_d == OUT_MXFP4) begin
        byte unsigned pair = image.read_byte(address + addr_t'(col / 2));
        return col[0] ? 32'(pair[7:4]) : 32'(pair[3:0]);
      end
      address += addr_t'(longint'(col) * desc.esize());
      for (int b = 0; b < desc.esize(); b++) bits[8*b+:8] = image.read_byte(address + addr_t'(b));
      return bits;
    endfunction

    function bit [7:0] stored_scale(tmx_desc desc, int unsigned batch_index, int unsigned row,
                                    int unsigned block);
      bit attention = desc.opcode == OP_ATTN_QK || desc.opcode == OP_ATTN_PV;
      return image.read_byte(desc.sd + addr_t'(longint'(batch_index) * desc.sd_batch_stride *
                                               attention + longint'(row) * desc.sd_stride + block));
    endfunction

    // One job into the expected image. With interrupted set, every output
    // byte may also keep its old value.
    function void execute(tmx_desc desc, bit interrupted);
      cached_valid = 1'b0;
      case (desc.opcode)
        OP_GEMM: compute(desc, 0, interrupted);
        OP_CONV: begin
          desc.conv_shape();
          compute(desc, 0, interrupted);
        end
        OP_ATTN_QK, OP_ATTN_PV:
        for (int unsigned entry = 0; entry < desc.batch; entry++) compute(desc, entry, interrupted);
        OP_SEM_SIGNAL:
        for (int b = 0; b < 4; b++)
        store(desc.sem_address + addr_t'(b), desc.sem_value[8*b+:8], interrupted);
        default: ;
      endcase
      cached_valid = 1'b0;
    endfunction

    function void store(addr_t address, byte unsigned value, bit interrupted);
      byte unsigned old = image.read_byte(address);
      if (interrupted) begin
        if (!loose.exists(address)) loose[address] = old;
      end else if (loose.exists(address)) begin
        loose.delete(address);
      end
      image.write_byte(address, value);
      if (track_stores) stored[address] = 1'b1;
      if (cached_valid && address[39:6] == cached_index) cached_valid = 1'b0;
    endfunction

    // Every byte of an interrupted job's output may hold old or new data
    function void loosen(tmx_desc desc);
      execute(desc, 1'b1);
    endfunction

    function void dump(tmx_desc desc, int unsigned batch_index, const ref int a_values[],
                       const ref int b_values[], const ref int sums[], const ref bit [31:0] bias[],
                       const ref int mult[], const ref int shift[]);
      longint unsigned size;
      if (dump_fd == 0) return;
      size = longint'(desc.m) * desc.k + longint'(desc.k) * desc.n + longint'(desc.m) * desc.n;
      if (size > dump_limit) return;
      $fwrite(dump_fd, "job %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", desc.m, desc.n, desc.k,
              desc.fmt_d, desc.init, desc.act, desc.clamp_lo, desc.clamp_hi, desc.opcode,
              desc.b_kn && desc.opcode == OP_GEMM, batch_index);
      for (int unsigned row = 0; row < desc.m; row++) begin
        for (int unsigned i = 0; i < desc.k; i++) $fwrite(dump_fd, "%0d ", a_values[row*desc.k+i]);
        $fwrite(dump_fd, "\n");
      end
      // B goes out K by N, the way MatMulInteger takes it
      for (int unsigned i = 0; i < desc.k; i++) begin
        for (int unsigned col = 0; col < desc.n; col++)
        $fwrite(dump_fd, "%0d ", b_values[col*desc.k+i]);
        $fwrite(dump_fd, "\n");
      end
      dump_results(dump_fd, desc, batch_index, sums, bias, mult, shift);
    endfunction

    // Parameters, then the exact sum and the stored value of every element
    function void dump_results(int fd, tmx_desc desc, int unsigned batch_index, const ref int sums[],
                               const ref bit [31:0] bias[], const ref int mult[],
                               const ref int shift[]);
      for (int unsigned col = 0; col < desc.n; col++)
      $fwrite(fd, "%0d %0d %0d\n", int'(bias[col]), mult[col], shift[col]);
      for (int unsigned row = 0; row < desc.m; row++) begin
        for (int unsigned col = 0; col < desc.n; col++) begin
          bit [31:0] bits = stored_element(desc, batch_index, row, col);
          int y = (desc.fmt_d == OUT_INT8) ? int'($signed(bits[7:0])) : int'(bits);
          $fwrite(fd, "%0d %0d ", sums[row*desc.n+col], y);
        end
        $fwrite(fd, "\n");
      end
    endfunction

    // An INT8 convolution goes out as its input tensor, read straight from
    // the NHWC image, and its weights in (C_out, R, S, C_in) order, so that
    // ConvInteger redoes the im2col walk on its own.
    function void dump_conv(tmx_desc desc, const ref int sums[], const ref bit [31:0] bias[],
                            const ref int mult[], const ref int shift[]);
      longint unsigned size;
      int unsigned padded = desc.padded_channels();
      if (dump_fd == 0) return;
      size = longint'(desc.batch) * desc.ih * desc.iw * desc.c_in +
          longint'(desc.c_out) * desc.kernel_h * desc.kernel_w * desc.c_in +
          longint'(desc.m) * desc.n;
      if (size > dump_limit) return;
      $fwrite(dump_fd, "conv %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
              desc.batch, desc.ih, desc.iw, desc.c_in, desc.c_out, desc.kernel_h, desc.kernel_w,
              desc.stride_y, desc.stride_x, desc.dil_y, desc.dil_x, desc.pad_top, desc.pad_left,
              desc.oh, desc.ow, desc.fmt_d, desc.init, desc.act, desc.clamp_lo, desc.clamp_hi);
      for (int unsigned image_row = 0; image_row < desc.batch * desc.ih; image_row++) begin
        addr_t row_address = desc.a + addr_t'(longint'(image_row) * desc.a_stride);
        for (int unsigned ix = 0; ix < desc.iw; ix++) begin
          addr_t pixel_address = row_address + addr_t'(longint'(ix) * desc.c_in);
          for (int unsigned channel = 0; channel < desc.c_in; channel++)
          $fwrite(dump_fd, "%0d ", int'($signed(fetch_byte(pixel_address + addr_t'(channel)))));
          $fwrite(dump_fd, "\n");
        end
      end
      for (int unsigned col = 0; col < desc.c_out; col++) begin
        for (int unsigned tap = 0; tap < desc.kernel_h * desc.kernel_w; tap++)
        for (int unsigned channel = 0; channel < desc.c_in; channel++)
        $fwrite(dump_fd, "%0d ", int'($signed(8'(b_element(desc, 0, col, tap * padded + channel)))));
        $fwrite(dump_fd, "\n");
      end
      dump_results(dump_fd, desc, 0, sums, bias, mult, shift);
    endfunction

    // A sparse INT8 job goes out with its stored values and index bytes, so
    // the cross-check decodes the positions and builds the dense B on its own. A GEMM
    // also writes its A rows, a convolution its NHWC input.
    function void dump_sparse(tmx_desc desc, const ref int a_values[], input int kept,
                              const ref int sums[],
                              const ref bit [31:0] bias[], const ref int mult[],
                              const ref int shift[]);
      longint unsigned size;
      if (sparse_dump_fd == 0) return;
      size = longint'(desc.m) * desc.k + longint'(desc.n) * kept * 2 + longint'(desc.m) * desc.n;
      if (size > dump_limit) return;
      if (desc.opcode == OP_CONV) begin
        $fwrite(sparse_dump_fd, "sconv %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
                desc.batch, desc.ih, desc.iw, desc.c_in, desc.c_out, desc.kernel_h, desc.kernel_w,
                desc.stride_y, desc.stride_x, desc.dil_y, desc.dil_x, desc.pad_top, desc.pad_left,
                desc.oh, desc.ow, desc.fmt_d, desc.init, desc.act, desc.clamp_lo, desc.clamp_hi,
                kept);
        for (int unsigned image_row = 0; image_row < desc.batch * desc.ih; image_row++) begin
          addr_t row_address = desc.a + addr_t'(longint'(image_row) * desc.a_stride);
          for (int unsigned ix = 0; ix < desc.iw; ix++) begin
            addr_t pixel_address = row_address + addr_t'(longint'(ix) * desc.c_in);
            for (int unsigned channel = 0; channel < desc.c_in; channel++)
            $fwrite(sparse_dump_fd, "%0d ", int'($signed(fetch_byte(pixel_address + addr_t'(channel)))));
            $fwrite(sparse_dump_fd, "\n");
          end
        end
      end else begin
        $fwrite(sparse_dump_fd, "sjob %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", desc.m, desc.n, desc.k,
                desc.fmt_d, desc.init, desc.act, desc.clamp_lo, desc.clamp_hi, kept);
        for (int unsigned row = 0; row < desc.m; row++) begin
          for (int unsigned i = 0; i < desc.k; i++) $fwrite(sparse_dump_fd, "%0d ", a_values[row*desc.k+i]);
          $fwrite(sparse_dump_fd, "\n");
        end
      end
      for (int unsigned col = 0; col < desc.n; col++) begin
        for (int unsigned j = 0; j < 2 * ((desc.k + 3) / 4); j++)
        $fwrite(sparse_dump_fd, "%0d ", int'($signed(sparse_value(desc, col, j))));
        $fwrite(sparse_dump_fd, "\n");
        for (int unsigned i = 0; i < (desc.k + 7) / 8; i++)
        $fwrite(sparse_dump_fd, "%0d ", sparse_index(desc, col, i));
        $fwrite(sparse_dump_fd, "\n");
      end
      dump_results(sparse_dump_fd, desc, 0, sums, bias, mult, shift);
    endfunction

    // Walk the ring from head to tail. Jobs before a rejected descriptor
    // retire, and the ring halts at it.
    function tmx_ring_result run(addr_t ring_base, int unsigned ring_size, int unsigned head,
                                 int unsigned tail);
      tmx_ring_result result = new();
      int unsigned index = head;
      result.head = head;
      result.retired = 0;
      result.irq_done = 1'b0;
      result.err_code = ERR_NONE;
      result.err_index = 0;
      result.err_address = '0;
      result.waiting = 1'b0;
      while (index != tail) begin
        addr_t address = ring_base + addr_t'(DESC_BYTES * index);
        tmx_desc desc = decode(address, index);
        int code = check(desc);
        if (code != ERR_NONE) begin
          result.err_code = code;
          result.err_index = index;
          result.err_address = address;
          break;
        end
        if (desc.opcode == OP_SEM_WAIT &&
            (image.read_word(desc.sem_address) & desc.sem_mask) != (desc.sem_value & desc.sem_mask))
        begin
          result.waiting = 1'b1;
          break;
        end
        execute(desc, 1'b0);
        result.retired++;
        if (desc.irq) result.irq_done = 1'b1;
        index = (index + 1 == ring_size) ? 0 : index + 1;
        result.head = index;
      end
      return result;
    endfunction
  endclass

endpackage
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
