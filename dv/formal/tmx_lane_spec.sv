// Group sums of MULTS bytes of A and B, straight from the numerical
// specification: decode, exact products, truncation into the window of the
// largest product exponent, the exact window sum, the scales and the ordered
// special rules. 8-bit formats give one group of MULTS elements, FP4 two
// groups of MULTS elements (nibble k of the bytes is element k), and FP16 and
// BF16 one group of MULTS/4 elements (little-endian pairs of bytes). A sparse
// step holds 2*MULTS A bytes (a_bytes, then a_high_bytes) and MULTS kept B
// bytes, and kept byte k meets A byte 4(k div 2) plus its 2-bit index. Sparse
// INT8 is one group, and sparse FP8 two, kept bytes 0 to MULTS/2-1 and the
// rest.
module tmx_lane_spec (
    fmt_a,
    fmt_b,
    sparse,
    a_bytes,
    a_high_bytes,
    b_bytes,
    index,
    a_scales,
    b_scales,
    gs
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;
  parameter integer MULTS = 2;

  `include "tmx_defs.vh"

  input wire [FMT_W-1:0] fmt_a;
  input wire [FMT_W-1:0] fmt_b;
  input wire sparse;
  input wire [8*MULTS-1:0] a_bytes;
  input wire [8*MULTS-1:0] a_high_bytes;
  input wire [8*MULTS-1:0] b_bytes;
  input wire [2*MULTS-1:0] index;
  input wire [2*E8M0_W-1:0] a_scales;
  input wire [2*E8M0_W-1:0] b_scales;
  output reg [GS_LANE_W-1:0] gs;

  typedef struct packed {
    logic sign;
    logic zero;
    logic infinite;
    logic nan;
    logic signed [15:0] exp;  // value = sig * 2^(exp - frac)
    logic [10:0] sig;  // leading one at bit frac
    logic [3:0] frac;
  } elem_t;

  // Element k of a row of bytes in the given format
  function automatic logic [15:0] element(input logic [FMT_W-1:0] fmt,
                                          input logic [8*MULTS-1:0] bytes, input integer k);
    if (fmt == FMT_FP4 || fmt == FMT_MXFP4) return {12'd0, bytes[4*k+:4]};
    if (fmt == FMT_FP16 || fmt == FMT_BF16) return bytes[16*k+:16];
    return {8'd0, bytes[8*k+:8]};
  endfunction

  // Decoding: sign, exponent field, mantissa field and bias by format, then
  // normalization of subnormals
  function automatic elem_t decode(input logic [FMT_W-1:0] fmt, input logic [15:0] bits);
    elem_t x;
    int ebits, mbits, bias, e, m, top;
    logic s;
    case (fmt)
      FMT_E4M3, FMT_MXE4M3: begin
        ebits = 4;
        mbits = 3;
        bias  = 7;
      end
      FMT_E5M2, FMT_MXE5M2: begin
        ebits = 5;
        mbits = 2;
        bias  = 15;
      end
      FMT_FP4, FMT_MXFP4: begin
        ebits = 2;
        mbits = 1;
        bias  = 1;
      end
      FMT_FP16: begin
        ebits = 5;
        mbits = 10;
        bias  = 15;
      end
      default: begin
        ebits = 8;
        mbits = 7;
        bias  = 127;
      end
    endcase
    s = bits[ebits+mbits];
    e = int'({16'd0, bits} >> mbits) & ((1 << ebits) - 1);
    m = int'({16'd0, bits}) & ((1 << mbits) - 1);
    x.sign = s;
    x.frac = 4'(mbits);
    x.zero = (e == 0) && (m == 0);
    x.infinite = 1'b0;
    x.nan = 1'b0;
    x.exp = '0;
    x.sig = '0;
    // E4M3 has no infinity and one NaN per sign. FP4 has neither.
    if (fmt == FMT_E4M3 || fmt == FMT_MXE4M3) begin
      x.nan = (e == 15) && (m == 7);
    end else if (fmt != FMT_FP4 && fmt != FMT_MXFP4) begin
      x.infinite = (e == (1 << ebits) - 1) && (m == 0);
      x.nan = (e == (1 << ebits) - 1) && (m != 0);
    end
    if (e != 0) begin
      x.sig = 11'((1 << mbits) + m);
      x.exp = 16'(e - bias);
    end else if (m != 0) begin
      top = 0;
      for (int b = 0; b < 10; b++) if (b < mbits && ((m >> b) & 1) != 0) top = b;
      x.sig = 11'(m << (mbits - top));
      x.exp = 16'(1 - bias - (mbits - top));
    end
    return x;
  endfunction

  // One group of n elements from index first
  function automatic logic [GS_W-1:0] group_sum(
      input logic [FMT_W-1:0] fa, input logic [FMT_W-1:0] fb, input logic [8*MULTS-1:0] a,
      input logic [8*MULTS-1:0] b, input integer first, input integer n, input logic [7:0] xa,
      input logic [7:0] xb);
    logic [GS_W-1:0] out;
    logic nan, pos_inf, neg_inf, live;
    int top, window, shift, scale;
    longint sum, mag;
    elem_t x, y;
    out = '0;
    sum = 0;
    nan = 1'b0;
    pos_inf = 1'b0;
    neg_inf = 1'b0;
    live = 1'b0;
    top = 0;
    window = (fa == FMT_FP16 || fa == FMT_BF16) ? 32 : 16;

    // Scales exist for the MX formats only
    if (fa != FMT_MXE4M3 && fa != FMT_MXE5M2 && fa != FMT_MXFP4) xa = 8'd127;
    if (fb != FMT_MXE4M3 && fb != FMT_MXE5M2 && fb != FMT_MXFP4) xb = 8'd127;

    // Specials and the largest product exponent
    for (int k = 0; k < 2 * MULTS; k++) begin
      if (k < n) begin
        x = decode(fa, element(fa, a, first + k));
        y = decode(fb, element(fb, b, first + k));
        if (x.nan || y.nan || (x.infinite && y.zero) || (x.zero && y.infinite)) nan = 1'b1;
        else if (x.infinite || y.infinite) begin
          if (x.sign ^ y.sign) neg_inf = 1'b1;
          else pos_inf = 1'b1;
        end
        if (!x.zero && !y.zero && !x.infinite && !y.infinite && !x.nan && !y.nan) begin
          if (!live || int'(x.exp) + int'(y.exp) > top) top = int'(x.exp) + int'(y.exp);
          live = 1'b1;
        end
      end
    end
    if (xa == 8'hFF || xb == 8'hFF || nan || (pos_inf && neg_inf)) begin
      out[GS_SPC+:GS_SPC_W] = SPC_NAN;
      return out;
    end
    if (pos_inf) begin
      out[GS_SPC+:GS_SPC_W] = SPC_PINF;
      return out;
    end
    if (neg_inf) begin
      out[GS_SPC+:GS_SPC_W] = SPC_NINF;
      return out;
    end
    if (!live) return out;

    // T_i = floor(P_i * 2^E_i / u) with u = 2^(E + 2 - W)
    for (int k = 0; k < 2 * MULTS; k++) begin
      if (k < n) begin
        x = decode(fa, element(fa, a, first + k));
        y = decode(fb, element(fb, b, first + k));
        if (!x.zero && !y.zero) begin
          mag   = longint'(x.sig) * longint'(y.sig);
          shift = int'(x.exp) + int'(y.exp) - int'(x.frac) - int'(y.frac) - (top + 2 - window);
          mag   = (shift >= 0) ? (mag << shift) : (mag >> (-shift));
          sum += (x.sign ^ y.sign) ? -mag : mag;
        end
      end
    end
    scale = int'(xa) - 127 + int'(xb) - 127;
    out[GS_MANT+:GS_MANT_W] = GS_MANT_W'(sum);
    out[GS_EXP+:GS_EXP_W] = GS_EXP_W'(top + 2 - window + scale);
    return out;
  endfunction

  // A bytes that meet the B bytes, picked by the indices on sparse steps
  logic [8*MULTS-1:0] a_pick;

  always @* begin
    logic [16*MULTS-1:0] dense;
    dense  = {a_high_bytes, a_bytes};
    a_pick = a_bytes;
    if (sparse) begin
      for (int k = 0; k < MULTS; k++) begin
        a_pick[8*k+:8] = dense[8*(4*(k/2)+int'(index[2*k+:2]))+:8];
      end
    end
  end

  // INT8 products, exact in 16 bits. The INT8 lane proof ties the lane's
  // multipliers to these wires by name.
  logic signed [15:0] int8_product[0:MULTS-1];

  always @* begin
    for (int k = 0; k < MULTS; k++) begin
      int8_product[k] = 16'(longint'($signed(a_pick[8*k+:8])) * longint'($signed(b_bytes[8*k+:8])));
    end
  end

  always @* begin
    longint sum;
    gs  = '0;
    sum = 0;
    if (fmt_a == FMT_INT8) begin
      for (int k = 0; k < MULTS; k++) sum += longint'(int8_product[k]);
      gs[GS_MANT+:GS_MANT_W] = GS_MANT_W'(sum);
    end else if (fmt_a == FMT_FP4 || fmt_a == FMT_MXFP4) begin
      gs[0+:GS_W] =
          group_sum(fmt_a, fmt_b, a_bytes, b_bytes, 0, MULTS, a_scales[7:0], b_scales[7:0]);
      gs[GS_W+:GS_W] =
          group_sum(fmt_a, fmt_b, a_bytes, b_bytes, MULTS, MULTS, a_scales[15:8], b_scales[15:8]);
    end else if (sparse) begin
      gs[0+:GS_W] = group_sum(fmt_a, fmt_b, a_pick, b_bytes, 0, MULTS / 2, 8'd127, 8'd127);
      gs[GS_W+:GS_W] =
          group_sum(fmt_a, fmt_b, a_pick, b_bytes, MULTS / 2, MULTS / 2, 8'd127, 8'd127);
    end else if (fmt_a == FMT_FP16 || fmt_a == FMT_BF16) begin
      gs[0+:GS_W] =
          group_sum(fmt_a, fmt_b, a_bytes, b_bytes, 0, MULTS / 4, a_scales[7:0], b_scales[7:0]);
    end else begin
      gs[0+:GS_W] =
          group_sum(fmt_a, fmt_b, a_bytes, b_bytes, 0, MULTS, a_scales[7:0], b_scales[7:0]);
    end
  end

endmodule
