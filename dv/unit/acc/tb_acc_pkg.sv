// Blocks, expected items and the reference arithmetic of the accumulator
// Testbench arithmetic mixes int with bus widths on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// testbench
package tb_acc_pkg;

  import tmx_model_pkg::tmx_gs_t;

  // Accumulation modes and group-sum specials of the specification
  localparam int ACC_MODE_INT32 = 0;
  localparam int ACC_MODE_FP32 = 1;
  localparam int ACC_MODE_FP16 = 2;
  localparam int GS_FINITE = 0;

  // Kinds of floating-point group sums the generator makes
  localparam int GEN_ZERO = 0;
  localparam int GEN_SPECIAL = 1;
  localparam int GEN_RANDOM = 2;
  localparam int GEN_TIE = 3;
  localparam int GEN_CANCEL = 4;
  localparam int GEN_OVERFLOW = 5;
  localparam int GEN_SUBNORMAL = 6;
  localparam int GEN_EXTREME = 7;
  localparam int GEN_WIDE = 8;
  localparam int GEN_KINDS = 9;

  // Accumulator situations the floating-point tests must reach
  localparam int SEEN_ZERO_ON_NEG_ZERO = 0;
  localparam int SEEN_ZERO_ON_NAN = 1;
  localparam int SEEN_ZERO_ON_INF = 2;
  localparam int SEEN_OVERFLOW = 3;
  localparam int SEEN_SUBNORMAL = 4;
  localparam int SEEN_SIGNED_ZERO = 5;
  localparam int SEEN_CANCEL = 6;
  localparam int SEEN_NAN_FROM_INF = 7;
  localparam int SEEN_UNDERFLOW_LIFT = 8;
  localparam int SEEN_KINDS = 9;

  // Step kinds of a mixed block. A dense step is INT8 or an FP8 pair by the
  // accumulation mode, and so is a sparse one.
  localparam int STEP_DENSE = 0;
  localparam int STEP_FP4 = 1;
  localparam int STEP_SPARSE = 2;
  localparam int STEP_KINDS = 3;

  // Activation codes of the specification
  localparam int REF_ACT_RELU = 1;
  localparam int REF_ACT_CLAMP = 2;

  // One output block as tmx_seq would run it
  class block_t;
    int index;
    int rows;
    int cols;
    int slices;
    int chunk_slices;
    bit par;
    int init;
    int acc;
    int fmt_d;
    int act;
    bit two;
    bit mix;
    byte clamp_lo;
    byte clamp_hi;
    int unsigned bias[];
    int unsigned prior[];
    int unsigned mult[];
    int shift[];
    int bubble_pct;
    bit in_range;

    function new(int index, int blk);
      this.index = index;
      par = index[0];
      bias = new[blk];
      prior = new[blk * blk];
      mult = new[blk];
      shift = new[blk];
    endfunction

    function int sub_rows(int lanes);
      return (rows + lanes - 1) / lanes;
    endfunction

    function int sub_cols(int lanes);
      return (cols + lanes - 1) / lanes;
    endfunction

    function int chunks();
      return (slices + chunk_slices - 1) / chunk_slices;
    endfunction

    // Random parameters with the edges that requantization cares about. In-range
    // blocks keep results inside the INT8 range so that ties and the
    // activation bounds decide the output.
    function void fill_params();
      foreach (bias[c]) begin
        if (acc != ACC_MODE_INT32) begin
          bias[c]  = random_fp32(acc == ACC_MODE_FP16);
          mult[c]  = $urandom();
          shift[c] = $urandom_range(0, 63);
          continue;
        end
        if (in_range) begin
          bias[c]  = $urandom_range(0, 64) - 32;
          mult[c]  = ($urandom_range(0, 3) == 0) ? -$urandom_range(1, 3) : $urandom_range(1, 3);
          shift[c] = $urandom_range(0, 3);
          continue;
        end
        bias[c] = $urandom();
        case ($urandom_range(
            0, 9
        ))
          0: mult[c] = 1;
          1: mult[c] = 32'h7fff_ffff;
          2: mult[c] = 32'h8000_0000;
          3: mult[c] = 32'hffff_ffff;
          4, 5: mult[c] = $urandom_range(0, 65535);
          default: mult[c] = $urandom();
        endcase
        case ($urandom_range(
            0, 9
        ))
          0: shift[c] = 0;
          1: shift[c] = 63;
          2: shift[c] = $urandom_range(1, 8);
          default: shift[c] = $urandom_range(20, 45);
        endcase
      end
    endfunction
  endclass

  // Random group sum, mostly full range so that wrap-around is exercised
  function automatic int unsigned random_sum(bit in_range);
    if (in_range) return $urandom_range(0, 40) - 20;
    case ($urandom_range(
        0, 19
    ))
      0: return 0;
      1: return 32'h7fff_ffff;
      2: return 32'h8000_0000;
      3, 4, 5, 6, 7: return $urandom_range(0, 1 << 20) - (1 << 19);
      default: return $urandom();
    endcase
  endfunction

  // Class of an accumulator value: 0 zero, 1 subnormal, 2 normal, 3 infinity,
  // 4 NaN, with the sign
  function automatic int fp_class(int acc, int unsigned value, output bit sign);
    int unsigned biased;
    int unsigned frac;
    if (acc == ACC_MODE_FP16) begin
      sign = value[15];
      biased = value[14:10];
      frac = value[9:0];
      if (biased == 31) return (frac != 0) ? 4 : 3;
    end else begin
      sign = value[31];
      biased = value[30:23];
      frac = value[22:0];
      if (biased == 255) return (frac != 0) ? 4 : 3;
    end
    if (biased == 0) return (frac != 0) ? 1 : 0;
    return 2;
  endfunction

  // Random FP32 bit pattern, weighted toward the values that matter for
  // accumulation, or toward the FP16 range and its rounding ties when the
  // value is an FP32 bias for FP16 accumulation
  function automatic int unsigned random_fp32(bit for_half);
    bit sign = $urandom_range(0, 1);
    int unsigned frac = $urandom() & 32'h007f_ffff;
    int unsigned exp;
    case ($urandom_range(0, 19))
      0: return {sign, 31'd0};
      1: return {sign, 8'hff, 23'd0};
      2: return {1'b0, 8'hff, 23'd1 + ($urandom() & 32'h003f_ffff)};
      3: return {sign, 8'hfe, 23'h7f_ffff};
      4: return {sign, 8'd0, frac[22:0]};
      5, 6, 7: return $urandom();
      default: begin
        if (for_half) begin
          exp = $urandom_range(100, 145);
          if ($urandom_range(0, 1)) frac = (frac & ~32'h1fff) | 32'h1000;
        end else begin
          exp = $urandom_range(110, 140);
        end
        return {sign, exp[7:0], frac[22:0]};
      end
    endcase
  endfunction

  function automatic int unsigned random_fp16();
    bit sign = $urandom_range(0, 1);
    int unsigned frac = $urandom() & 32'h3ff;
    case ($urandom_range(0, 19))
      0: return {16'd0, sign, 15'd0};
      1: return {16'd0, sign, 5'h1f, 10'd0};
      2: return {16'd0, 1'b0, 5'h1f, 10'd1 + frac[8:0]};
      3: return {16'd0, sign, 5'h1e, 10'h3ff};
      4: return {16'd0, sign, 5'd0, frac[9:0]};
      5, 6, 7: return {16'd0, 16'($urandom())};
      default: return {16'd0, sign, 5'($urandom_range(8, 22)), frac[9:0]};
    endcase
  endfunction

  // Start value of a prior C element in the accumulation format
  function automatic int unsigned random_prior(int acc);
    case (acc)
      ACC_MODE_FP32: return random_fp32(1'b0);
      ACC_MODE_FP16: return random_fp16();
      default: return $urandom();
    endcase
  endfunction

  // Significand and exponent of the last place of a finite accumulator
  // value, to aim group sums at its rounding boundaries
  function automatic bit acc_parts(int acc, int unsigned value, output bit sign,
                                   output longint mant, output int ulp_exp);
    int unsigned biased;
    if (acc == ACC_MODE_FP16) begin
      sign = value[15];
      biased = value[14:10];
      mant = value[9:0];
      if (biased == 31) return 0;
      if (biased != 0) mant += 1024;
      ulp_exp = ((biased == 0) ? 1 : biased) - 15 - 10;
    end else begin
      sign = value[31];
      biased = value[30:23];
      mant = value[22:0];
      if (biased == 255) return 0;
      if (biased != 0) mant += 64'd1 << 23;
      ulp_exp = ((biased == 0) ? 1 : biased) - 127 - 23;
    end
    return 1;
  endfunction

  function automatic longint random_bits(int length);
    longint value = (longint'($urandom()) << 32) | longint'($urandom());
    if (length >= 64) return value;
    value = value & ((64'sd1 << length) - 1);
    return value | (64'sd1 << (length - 1));
  endfunction

  // One floating-point group sum, S * 2^X with S in 36 signed bits and X in
  // 12 signed bits, of the given kind, aimed at the accumulator value
  function automatic tmx_gs_t make_gs(int acc, int unsigned value, int kind);
    tmx_gs_t g;
    bit sign;
    bit finite;
    longint mant;
    int ulp;
    int length;
    int r;
    longint k;
    g.spc  = GS_FINITE;
    g.mant = 0;
    g.exp  = 0;
    finite = acc_parts(acc, value, sign, mant, ulp);
    if (!finite || mant == 0) begin
      ulp = (acc == ACC_MODE_FP16) ? -10 - $urandom_range(0, 14) : -23 - $urandom_range(0, 60);
      if (kind == GEN_TIE || kind == GEN_CANCEL) kind = GEN_RANDOM;
    end
    case (kind)
      GEN_ZERO: ;
      GEN_SPECIAL: g.spc = $urandom_range(1, 3);
      GEN_TIE: begin
        // Half a place, just above or below it, or odd multiples of it
        r = $urandom_range(0, 14);
        case ($urandom_range(0, 5))
          0: k = 1;
          1: k = 3;
          2: k = (64'sd1 << r) + 1;
          3: k = (64'sd1 << r) - 1;
          4: k = 64'sd1 << r;
          default: k = 2 * $urandom_range(0, 1 << 10) + 1;
        endcase
        g.mant = $urandom_range(0, 1) ? -k : k;
        g.exp  = ulp - 1 - r;
      end
      GEN_CANCEL: begin
        // The accumulator's own value with the other sign, give or take a bit
        r = $urandom_range(0, 11);
        k = (mant << r) + $urandom_range(0, 4) - 2;
        g.mant = sign ? k : -k;
        g.exp  = ulp - r;
      end
      GEN_OVERFLOW: begin
        length = $urandom_range(20, 35);
        g.mant = random_bits(length);
        if ($urandom_range(0, 1)) g.mant = (64'sd1 << length) - 1;
        if ($urandom_range(0, 1)) g.mant = -g.mant;
        g.exp = ((acc == ACC_MODE_FP16) ? 15 : 127) - (length - 1) + $urandom_range(0, 2) - 1;
      end
      GEN_SUBNORMAL: begin
        length = $urandom_range(1, 30);
        g.mant = random_bits(length);
        if ($urandom_range(0, 1)) g.mant = -g.mant;
        g.exp = ((acc == ACC_MODE_FP16) ? -24 : -149) - $urandom_range(0, 6) +
            $urandom_range(0, 12) - (length > 12 ? length - 12 : 0);
      end
      GEN_EXTREME: begin
        length = $urandom_range(1, 35);
        g.mant = random_bits(length);
        if ($urandom_range(0, 1)) g.mant = -g.mant;
        g.exp = $urandom_range(0, 1) ? $urandom_range(1000, 2047) : -$urandom_range(1000, 2048);
      end
      GEN_WIDE: begin
        case ($urandom_range(0, 3))
          0: g.mant = (64'sd1 << 35) - 1;
          1: g.mant = -(64'sd1 << 35);
          2: g.mant = -((64'sd1 << 35) - 1);
          default: g.mant = random_bits(36) - (64'sd1 << 35);
        endcase
        g.exp = ulp - $urandom_range(0, 50);
      end
      default: begin
        length = $urandom_range(1, 35);
        g.mant = random_bits(length);
        if ($urandom_range(0, 1)) g.mant = -g.mant;
        g.exp = ulp + 23 - length + $urandom_range(0, 60) - 40;
      end
    endcase
    if (g.exp > 2047) g.exp = 2047;
    if (g.exp < -2048) g.exp = -2048;
    if (g.mant == 0 && g.spc == GS_FINITE) g.exp = 0;
    if (g.spc != GS_FINITE) g.exp = 0;
    return g;
  endfunction

  // INT8 requantization: p = acc * mult, round half to even after the
  // shift, activation, then saturation
  function automatic byte requant(int acc, int mult, int shift, int act, byte lo, byte hi);
    longint p = longint'(acc) * longint'(mult);
    longint q;
    longint unsigned rem;
    longint unsigned half;
    longint y;
    if (shift == 0) begin
      y = p;
    end else begin
      q = p >>> shift;
      rem = p - (q <<< shift);
      half = 64'd1 << (shift - 1);
      if (rem > half || (rem == half && q[0])) q = q + 1;
      y = q;
    end
    if (act == REF_ACT_RELU && y < 0) y = 0;
    if (act == REF_ACT_CLAMP) begin
      if (y < longint'(lo)) y = lo;
      if (y > longint'(hi)) y = hi;
    end
    if (y > 127) y = 127;
    if (y < -128) y = -128;
    return byte'(y);
  endfunction

  // One drain segment
  class seg_item;
    int col;
    int count;
    bit rowend;
    bit blkend;
    bit par;
    int unsigned data[$];
  endclass

  // One output beat
  class beat_item;
    int bytes;
    bit last;
    byte unsigned data[$];
  endclass

endpackage
