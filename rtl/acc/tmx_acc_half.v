// FP32 bias to FP16 start value, rounded to nearest even, with FP16
// subnormals, overflow to infinity and the canonical NaN.
module tmx_acc_half (
    input  wire [31:0] value,
    output wire [15:0] half
);

  localparam [7:0] EXP_MAX = 8'hFF;
  localparam [7:0] HALF_LOW = 8'd113;  // 2^-14, the smallest FP16 normal
  localparam [7:0] HALF_HIGH = 8'd142;  // 2^15
  localparam [7:0] SHIFT_BASE = 8'd126;
  localparam [7:0] SHIFT_MAX = 8'd26;
  localparam [14:0] INF = 15'h7C00;
  localparam [15:0] NAN = 16'h7E00;
  localparam [14:0] UP = 15'd1;
  localparam [14:0] UP_NONE = 15'd0;

  wire sign = value[31];
  wire [7:0] exp = value[30:23];
  wire [23:0] sig = {1'b1, value[22:0]};
  wire is_nan = (exp == EXP_MAX) && (value[22:0] != 23'd0);
  wire is_inf = (exp == EXP_MAX) && (value[22:0] == 23'd0);
  wire is_normal = (exp >= HALF_LOW);

  // Right shift that leaves the FP16 fraction (normal) or the subnormal
  // integer in the low bits: 13 for normals, 13 more per octave below 2^-14.
  wire [7:0] shift_wide = is_normal ? 8'd13 : SHIFT_BASE - exp;
  wire [4:0] shift = (shift_wide > SHIFT_MAX) ? SHIFT_MAX[4:0] : shift_wide[4:0];
  wire [23:0] kept = sig >> shift;
  wire [23:0] below = sig & ~({24{1'b1}} << shift);
  wire [23:0] half_place = {23'd0, 1'b1} << (shift - 5'd1);
  wire round = |(below & half_place);
  wire rest = |(below & ~half_place);
  wire up = round && (rest || kept[0]);
  wire unused_kept = ^kept[23:11];

  // A normal keeps its hidden bit, which adds one to the exponent field
  wire [4:0] exp_field = is_normal ? exp[4:0] - 5'd17 : 5'd0;
  wire [14:0] base = {exp_field, 10'd0} + {4'd0, kept[10:0]};
  wire [14:0] rounded = base + (up ? UP : UP_NONE);
  wire overflow = (exp > HALF_HIGH) || (rounded >= INF);

  assign half = is_nan ? NAN :
      (is_inf || overflow) ? {sign, INF} :
      (exp == 8'd0) ? {sign, 15'd0} : {sign, rounded};

endmodule
