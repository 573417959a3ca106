// Operand and output encodings for stimulus and coverage

typedef enum int {
  CLS_ZERO,
  CLS_SUB,
  CLS_NORMAL,
  CLS_MAX,
  CLS_INF,
  CLS_NAN
} tmx_class_e;

typedef enum int {
  PROF_TYPICAL,
  PROF_WIDE,
  PROF_SUBNORMAL,
  PROF_SPARSE,
  PROF_SPECIAL,
  PROF_EXTREME
} tmx_profile_e;

typedef enum int {
  SCALE_ONE,
  SCALE_NEAR,
  SCALE_WIDE,
  SCALE_ENDS,
  SCALE_NAN,
  SCALE_GAP
} tmx_scale_kind_e;

class tmx_fp;
  // Operand format codes of the descriptor
  static function int operand_bits(int fmt);
    case (fmt)
      FMT_FP4, FMT_MXFP4: return 4;
      FMT_FP16, FMT_BF16: return 16;
      default: return 8;
    endcase
  endfunction

  static function bit is_mx(int fmt);
    return fmt == FMT_MXE4M3 || fmt == FMT_MXE5M2 || fmt == FMT_MXFP4;
  endfunction

  // Element format behind an MX format
  static function int element_format(int fmt);
    case (fmt)
      FMT_MXE4M3: return FMT_E4M3;
      FMT_MXE5M2: return FMT_E5M2;
      FMT_MXFP4: return FMT_FP4;
      default: return fmt;
    endcase
  endfunction

  static function int output_bits(int fmt_d);
    case (fmt_d)
      OUT_INT32, OUT_FP32: return 32;
      OUT_FP16, OUT_BF16: return 16;
      OUT_MXFP4: return 4;
      default: return 8;
    endcase
  endfunction

  static function bit output_is_mx(int fmt_d);
    return fmt_d == OUT_MXE4M3 || fmt_d == OUT_MXE5M2 || fmt_d == OUT_MXFP4;
  endfunction

  static function bit output_is_float(int fmt_d);
    return fmt_d != OUT_INT32 && fmt_d != OUT_INT8;
  endfunction

  // Bytes that hold elements 0 to count-1 of a row
  static function longint unsigned row_bytes(int bits, longint unsigned count);
    return (count * bits + 7) / 8;
  endfunction

  // Field layout of a floating-point element format
  static function void fields(int fmt, output int exp_bits, output int man_bits,
                              output int bias);
    case (element_format(fmt))
      FMT_E4M3: begin
        exp_bits = 4;
        man_bits = 3;
        bias = 7;
      end
      FMT_E5M2: begin
        exp_bits = 5;
        man_bits = 2;
        bias = 15;
      end
      FMT_FP4: begin
        exp_bits = 2;
        man_bits = 1;
        bias = 1;
      end
      FMT_FP16: begin
        exp_bits = 5;
        man_bits = 10;
        bias = 15;
      end
      FMT_BF16: begin
        exp_bits = 8;
        man_bits = 7;
        bias = 127;
      end
      default: begin
        exp_bits = 0;
        man_bits = 7;
        bias = 0;
      end
    endcase
  endfunction

  static function bit has_inf(int fmt);
    int element = element_format(fmt);
    return element == FMT_E5M2 || element == FMT_FP16 || element == FMT_BF16;
  endfunction

  static function bit has_nan(int fmt);
    int element = element_format(fmt);
    return element != FMT_FP4 && element != FMT_INT8;
  endfunction

  static function bit [15:0] pack(int fmt, bit sign, int exponent, int mantissa);
    int exp_bits;
    int man_bits;
    int bias;
    fields(fmt, exp_bits, man_bits, bias);
    return 16'((int'(sign) << (exp_bits + man_bits)) | (exponent << man_bits) | mantissa);
  endfunction

  // Largest finite encoding without its sign
  static function bit [15:0] max_finite(int fmt);
    case (element_format(fmt))
      FMT_E4M3: return 16'h7E;
      FMT_E5M2: return 16'h7B;
      FMT_FP4: return 16'h7;
      FMT_FP16: return 16'h7BFF;
      FMT_BF16: return 16'h7F7F;
      default: return 16'h7F;
    endcase
  endfunction

  static function bit [15:0] infinity(int fmt, bit sign);
    case (element_format(fmt))
      FMT_E5M2: return sign ? 16'hFC : 16'h7C;
      FMT_FP16: return sign ? 16'hFC00 : 16'h7C00;
      FMT_BF16: return sign ? 16'hFF80 : 16'h7F80;
      default: return nan(fmt, sign);
    endcase
  endfunction

  // Any NaN encoding of the format, not only the canonical one
  static function bit [15:0] nan(int fmt, bit sign);
    case (element_format(fmt))
      FMT_E4M3: return sign ? 16'hFF : 16'h7F;
      FMT_E5M2: return {8'h00, sign, 5'h1F, 2'($urandom_range(3, 1))};
      FMT_FP16: return {sign, 5'h1F, 10'($urandom_range(1023, 1))};
      FMT_BF16: return {sign, 8'hFF, 7'($urandom_range(127, 1))};
      default: return max_finite(fmt) | (16'(sign) << (operand_bits(fmt) - 1));
    endcase
  endfunction

  static function tmx_class_e classify(int fmt, bit [15:0] bits);
    int exp_bits;
    int man_bits;
    int bias;
    int exponent;
    int mantissa;
    int width = operand_bits(fmt);
    bit [15:0] magnitude;
    if (fmt == FMT_INT8) begin
      if (bits[7:0] == 0) return CLS_ZERO;
      if (bits[7:0] == 8'h7F || bits[7:0] == 8'h80) return CLS_MAX;
      return CLS_NORMAL;
    end
    fields(fmt, exp_bits, man_bits, bias);
    magnitude = bits & ((16'h1 << (width - 1)) - 1);
    exponent  = int'(magnitude >> man_bits);
    mantissa  = int'(magnitude) & ((1 << man_bits) - 1);
    if (magnitude == 0) return CLS_ZERO;
    if (element_format(fmt) == FMT_E4M3 && magnitude == 16'h7F) return CLS_NAN;
    if (has_inf(fmt) && exponent == (1 << exp_bits) - 1) return (mantissa == 0) ? CLS_INF : CLS_NAN;
    if (magnitude == max_finite(fmt)) return CLS_MAX;
    if (exponent == 0) return CLS_SUB;
    return CLS_NORMAL;
  endfunction

  // One operand element of a class, any sign
  static function bit [15:0] make(int fmt, tmx_class_e cls, bit wide);
    int exp_bits;
    int man_bits;
    int bias;
    int top;
    int low;
    int high;
    int exponent;
    bit sign = $urandom_range(1);
    if (fmt == FMT_INT8) begin
      case (cls)
        CLS_ZERO: return 16'h0;
        CLS_MAX: return sign ? 16'h80 : 16'h7F;
        default: return wide ? 16'($urandom_range(255)) : 16'(8'($urandom_range(14)) - 8'd7);
      endcase
    end
    fields(fmt, exp_bits, man_bits, bias);
    top = (1 << exp_bits) - 1;
    case (cls)
      CLS_ZERO: return pack(fmt, sign, 0, 0);
      CLS_SUB: return pack(fmt, sign, 0, $urandom_range((1 << man_bits) - 1, 1));
      CLS_MAX: return max_finite(fmt) | (16'(sign) << (operand_bits(fmt) - 1));
      CLS_INF: return infinity(fmt, sign);
      CLS_NAN: return nan(fmt, sign);
      default: begin
        // Normal exponents, near one unless wide
        high = has_inf(fmt) ? top - 1 : top;
        low  = 1;
        if (!wide) begin
          low  = (bias - 3 < 1) ? 1 : bias - 3;
          high = (bias + 3 > high) ? high : bias + 3;
        end else if (element_format(fmt) == FMT_BF16) begin
          low  = bias - 60;
          high = bias + 60;
        end
        exponent = $urandom_range(high, low);
        begin
          bit [15:0] value = pack(fmt, sign, exponent, $urandom_range((1 << man_bits) - 1));
          // E4M3 has its NaN at the top of the exponent range
          if (classify(fmt, value) == CLS_NAN) value = max_finite(fmt) | (value & 16'h80);
          return value;
        end
      end
    endcase
  endfunction

  // Element drawn from an operand profile
  static function bit [15:0] draw(int fmt, tmx_profile_e profile);
    int roll = $urandom_range(99);
    case (profile)
      PROF_WIDE: begin
        if (roll < 10) return make(fmt, CLS_ZERO, 1);
        if (roll < 20) return make(fmt, CLS_SUB, 1);
        if (roll < 25) return make(fmt, CLS_MAX, 1);
        return make(fmt, CLS_NORMAL, 1);
      end
      PROF_SUBNORMAL: begin
        if (roll < 10) return make(fmt, CLS_ZERO, 0);
        if (roll < 50) return make(fmt, CLS_SUB, 0);
        if (roll < 70) return make(fmt, CLS_MAX, 0);
        return make(fmt, CLS_NORMAL, 0);
      end
      PROF_SPARSE: begin
        if (roll < 60) return make(fmt, CLS_ZERO, 0);
        return make(fmt, CLS_NORMAL, 0);
      end
      PROF_EXTREME: begin
        if (roll < 15) return make(fmt, CLS_ZERO, 1);
        if (roll < 30) return make(fmt, CLS_SUB, 1);
        if (roll < 60) return make(fmt, CLS_MAX, 1);
        return make(fmt, CLS_NORMAL, 1);
      end
      default: begin
        if (roll < 10) return make(fmt, CLS_ZERO, 0);
        if (roll < 13) return make(fmt, CLS_SUB, 0);
        if (roll < 15) return make(fmt, CLS_MAX, 0);
        return make(fmt, CLS_NORMAL, 0);
      end
    endcase
  endfunction

  // E8M0 scale byte of a block
  static function bit [7:0] scale(tmx_scale_kind_e kind, int block);
    int roll = $urandom_range(99);
    case (kind)
      SCALE_ONE: return 8'd127;
      SCALE_WIDE: return 8'($urandom_range(254));
      SCALE_ENDS: begin
        if (roll < 25) return 8'd0;
        if (roll < 50) return 8'd254;
        if (roll < 60) return 8'd1;
        if (roll < 70) return 8'd253;
        return 8'(127 + $urandom_range(8) - 4);
      end
      SCALE_NAN: begin
        if (roll < 8) return 8'hFF;
        return 8'(127 + $urandom_range(8) - 4);
      end
      SCALE_GAP: return (block % 2 == 0) ? 8'd127 : 8'd147;
      default: return 8'(127 + $urandom_range(8) - 4);
    endcase
  endfunction

  // FP32 pattern of a real, mantissa truncated; stimulus only
  static function bit [31:0] fp32(real value);
    bit [63:0] bits = $realtobits(value);
    int exponent = int'(bits[62:52]) - 1023 + 127;
    if (bits[62:0] == 0) return {bits[63], 31'h0};
    if (exponent >= 255) return {bits[63], 8'hFF, 23'h0};
    if (exponent <= 0) return {bits[63], 31'h0};
    return {bits[63], 8'(exponent), bits[51:29]};
  endfunction

  static function bit [15:0] fp16_of(real value);
    bit [31:0] bits = fp32(value);
    int exponent = int'(bits[30:23]) - 127 + 15;
    // Values used here are exact in FP16 and in its normal range
    if (bits[30:0] == 0) return {bits[31], 15'h0};
    return {bits[31], 5'(exponent), bits[22:13]};
  endfunction

  // FP32 class of a 32-bit pattern (also for prior C and outputs)
  static function tmx_class_e classify_out(int fmt_d, bit [31:0] bits);
    case (fmt_d)
      OUT_FP32: begin
        if (bits[30:0] == 0) return CLS_ZERO;
        if (bits[30:23] == 8'hFF) return (bits[22:0] == 0) ? CLS_INF : CLS_NAN;
        if (bits[30:0] == 31'h7F7F_FFFF) return CLS_MAX;
        if (bits[30:23] == 0) return CLS_SUB;
        return CLS_NORMAL;
      end
      OUT_FP16: return classify(FMT_FP16, bits[15:0]);
      OUT_BF16: return classify(FMT_BF16, bits[15:0]);
      OUT_E4M3, OUT_MXE4M3: return classify(FMT_E4M3, {8'h0, bits[7:0]});
      OUT_E5M2, OUT_MXE5M2: return classify(FMT_E5M2, {8'h0, bits[7:0]});
      OUT_MXFP4: return classify(FMT_FP4, {12'h0, bits[3:0]});
      OUT_INT8: return classify(FMT_INT8, {8'h0, bits[7:0]});
      default: begin
        if (bits == 0) return CLS_ZERO;
        if (bits == 32'h7FFF_FFFF || bits == 32'h8000_0000) return CLS_MAX;
        return CLS_NORMAL;
      end
    endcase
  endfunction
endclass
