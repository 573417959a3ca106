// One accumulator adder. A stored value joins a normalized group sum with a
// single round-to-nearest-even in FP32 or FP16, or adds it modulo 2^32 in
// INT32, over four stages (align, add, normalize, round). Results that need no
// rounding (INT32, an exact-zero group sum, NaN, infinity) are formed in the
// align stage and ride along while the rounding registers hold still.
module tmx_acc_add (
    clk,
    load,
    acc16,
    int_mode,
    s_acc,
    s_sign,
    s_mant,
    s_exp,
    s_zero,
    s_spc,
    m_sum
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;
  parameter integer INT_PATH = 1;

  `include "tmx_defs.vh"

  localparam integer EXP_W = 14;
  localparam integer WIN = 38;
  localparam integer SHIFT_W = 6;
  localparam integer FRAC32 = 23;
  localparam integer FRAC16 = 10;
  localparam [31:0] NAN32 = 32'h7FC0_0000;
  localparam [31:0] NAN16 = 32'h0000_7E00;
  localparam [EXP_W-1:0] EXP_ONE = 1;
  localparam [EXP_W-1:0] LIMIT_MAX = 63;
  localparam [EXP_W-1:0] INF32 = 255;
  localparam [EXP_W-1:0] INF16 = 31;
  localparam [EXP_W:0] FAR = WIN[EXP_W:0];
  localparam [SHIFT_W-1:0] SHIFT_ALL = WIN[SHIFT_W-1:0];
  localparam [EXP_W+FRAC32-1:0] UP32 = 1;
  localparam [EXP_W+FRAC32-1:0] UP16 = 1 << (FRAC32 - FRAC16);
  localparam [EXP_W+FRAC32-1:0] UP_NONE = 0;

  input wire clk;
  input wire [4:1] load;
  input wire acc16;
  input wire int_mode;
  input wire [31:0] s_acc;
  input wire s_sign;
  input wire [GS_MANT_W-1:0] s_mant;
  input wire [EXP_W-1:0] s_exp;
  input wire s_zero;
  input wire [GS_SPC_W-1:0] s_spc;
  output wire [31:0] m_sum;

  // A lane's second adder is built without the INT32 sum, because FP4 steps
  // never accumulate in INT32
  wire int_step;

  generate
    if (INT_PATH != 0) begin : g_int
      assign int_step = int_mode;
    end else begin : g_no_int
      assign int_step = 1'b0;
      wire unused_int = int_mode;
    end
  endgenerate

  // Stored value
  wire [7:0] exp32 = s_acc[30:23];
  wire [4:0] exp16 = s_acc[14:10];
  wire acc_sign = acc16 ? s_acc[15] : s_acc[31];
  wire exp_max = acc16 ? &exp16 : &exp32;
  wire frac_any = acc16 ? |s_acc[9:0] : |s_acc[22:0];
  wire hidden = acc16 ? |exp16 : |exp32;
  wire acc_nan = exp_max && frac_any;
  wire acc_inf = exp_max && !frac_any;
  wire [EXP_W-1:0] biased = acc16 ? {{(EXP_W - 5) {1'b0}}, exp16} : {{(EXP_W - 8) {1'b0}}, exp32};
  wire [EXP_W-1:0] acc_exp = hidden ? biased : EXP_ONE;
  wire [23:0] acc_mant = acc16 ? {hidden, s_acc[9:0], 13'd0} : {hidden, s_acc[22:0]};
  wire [31:0] acc_kept = acc16 ? {16'd0, s_acc[15:0]} : s_acc;

  // Results without rounding
  wire sum_nan = s_spc == SPC_NAN;
  wire sum_inf = s_spc == SPC_PINF || s_spc == SPC_NINF;
  wire sum_inf_sign = s_spc == SPC_NINF;
  wire keep = s_spc == SPC_FINITE && s_zero;
  wire make_nan = acc_nan || sum_nan || (acc_inf && sum_inf && acc_sign != sum_inf_sign);
  wire [31:0] sum_inf_value = acc16 ? {16'd0, sum_inf_sign, 5'h1F, 10'd0} :
      {sum_inf_sign, 8'hFF, 23'd0};
  wire direct = int_step || keep || make_nan || acc_inf || sum_inf;

  reg [31:0] direct_value;

  always @(*) begin
    if (int_step) begin
      direct_value = s_acc + s_mant[31:0];
    end else if (keep) begin
      direct_value = acc_kept;
    end else if (make_nan) begin
      direct_value = acc16 ? NAN16 : NAN32;
    end else if (acc_inf) begin
      direct_value = acc_kept;
    end else begin
      direct_value = sum_inf_value;
    end
  end

  // Align. Exponents are biased for the accumulation format, the group
  // sum's for the weight of its leading one. The operand with the larger
  // exponent gets its leading one at bit 36 of the window and the other is
  // shifted right, the bits shifted out leaving a sticky bit.
  wire [EXP_W:0] acc_over = {acc_exp[EXP_W-1], acc_exp} - {s_exp[EXP_W-1], s_exp};
  wire [EXP_W:0] sum_over = {s_exp[EXP_W-1], s_exp} - {acc_exp[EXP_W-1], acc_exp};
  wire acc_big = !acc_over[EXP_W];
  wire [EXP_W:0] distance = acc_big ? acc_over : sum_over;
  wire far = distance > FAR;
  wire [SHIFT_W-1:0] shift = far ? SHIFT_ALL : distance[SHIFT_W-1:0];
  wire [WIN-1:0] acc_win = {1'b0, acc_mant, 13'd0};
  wire [WIN-1:0] sum_win = {1'b0, s_mant, 1'b0};
  wire [WIN-1:0] minor = acc_big ? sum_win : acc_win;
  wire [WIN-1:0] lost = minor & ~({WIN{1'b1}} << shift);

  reg direct_1_reg;
  reg acc16_1_reg;
  reg [31:0] value_1_reg;
  reg [WIN-1:0] big_1_reg;
  reg [WIN-1:0] minor_1_reg;
  reg sticky_1_reg;
  reg [EXP_W-1:0] exp_1_reg;
  reg sign_big_1_reg;
  reg sign_minor_1_reg;

  always @(posedge clk) begin
    if (load[1]) begin
      direct_1_reg <= direct;
      acc16_1_reg  <= acc16;
    end
    if (load[1] && direct) begin
      value_1_reg <= direct_value;
    end
    if (load[1] && !direct) begin
      big_1_reg <= acc_big ? acc_win : sum_win;
      minor_1_reg <= minor >> shift;
      sticky_1_reg <= |lost;
      exp_1_reg <= acc_big ? acc_exp : s_exp;
      sign_big_1_reg <= acc_big ? acc_sign : s_sign;
      sign_minor_1_reg <= acc_big ? s_sign : acc_sign;
    end
  end

  // Add. When the subtrahend lost bits we subtract one more place and keep
  // the sticky, so the window always reads as V + f with 0 <= f < 1 place.
  // Bits are lost only when the exponents differ by two or more, and then the
  // sum keeps its leading one at bit 35 or above or sits at the subnormal
  // exponent. At most two places of normalization shift then meet f > 0, far
  // below the rounding bit, so the rounding is that of the exact sum.
  wire subtract = sign_big_1_reg ^ sign_minor_1_reg;
  wire [WIN-1:0] first = big_1_reg + (subtract ? ~minor_1_reg : minor_1_reg) +
      {{(WIN - 1) {1'b0}}, subtract && !sticky_1_reg};
  wire [WIN-1:0] second = minor_1_reg - big_1_reg;
  wire use_second = subtract && first[WIN-1];
  wire [EXP_W-1:0] exp_base = exp_1_reg + EXP_ONE;
  wire [SHIFT_W-1:0] limit = (exp_1_reg > LIMIT_MAX) ? LIMIT_MAX[SHIFT_W-1:0] : exp_1_reg[SHIFT_W-1:0];

  reg direct_2_reg;
  reg acc16_2_reg;
  reg [31:0] value_2_reg;
  reg [WIN-1:0] mag_2_reg;
  reg sticky_2_reg;
  reg sign_2_reg;
  reg [SHIFT_W-1:0] limit_2_reg;
  reg [EXP_W-1:0] base_2_reg;

  always @(posedge clk) begin
    if (load[2]) begin
      direct_2_reg <= direct_1_reg;
      acc16_2_reg  <= acc16_1_reg;
    end
    if (load[2] && direct_1_reg) begin
      value_2_reg <= value_1_reg;
    end
    if (load[2] && !direct_1_reg) begin
      mag_2_reg <= use_second ? second : first;
      sticky_2_reg <= sticky_1_reg;
      sign_2_reg <= use_second ? sign_minor_1_reg : sign_big_1_reg;
      limit_2_reg <= limit;
      base_2_reg <= exp_base;
    end
  end

  // Normalize, stopping at the subnormal exponent
  wire [SHIFT_W-1:0] zeros;

  tmx_acc_lzc #(
      .WIDTH  (WIN),
      .COUNT_W(SHIFT_W)
  ) u_lzc (
      .value(mag_2_reg),
      .count(zeros)
  );

  wire [SHIFT_W-1:0] norm_shift = (zeros < limit_2_reg) ? zeros : limit_2_reg;
  wire [WIN-1:0] normal = mag_2_reg << norm_shift;
  wire [EXP_W-1:0] exp_code = base_2_reg - {{(EXP_W - SHIFT_W) {1'b0}}, norm_shift} -
      {{(EXP_W - 1) {1'b0}}, !normal[WIN-1]};

  reg direct_3_reg;
  reg acc16_3_reg;
  reg [31:0] value_3_reg;
  reg [WIN-1:0] norm_3_reg;
  reg sticky_3_reg;
  reg sign_3_reg;
  reg zero_3_reg;
  reg [EXP_W-1:0] exp_3_reg;

  always @(posedge clk) begin
    if (load[3]) begin
      direct_3_reg <= direct_2_reg;
      acc16_3_reg  <= acc16_2_reg;
    end
    if (load[3] && direct_2_reg) begin
      value_3_reg <= value_2_reg;
    end
    if (load[3] && !direct_2_reg) begin
      norm_3_reg <= normal;
      sticky_3_reg <= sticky_2_reg;
      sign_3_reg <= sign_2_reg;
      zero_3_reg <= (zeros == SHIFT_ALL);
      exp_3_reg <= exp_code;
    end
  end

  // Round to nearest even. The exponent code sits above the fraction, so a
  // carry out of the fraction raises the exponent and lifts a subnormal.
  wire lsb = acc16_3_reg ? norm_3_reg[WIN-1-FRAC16] : norm_3_reg[WIN-1-FRAC32];
  wire round = acc16_3_reg ? norm_3_reg[WIN-2-FRAC16] : norm_3_reg[WIN-2-FRAC32];
  wire rest = acc16_3_reg ? |norm_3_reg[WIN-3-FRAC16:0] : |norm_3_reg[WIN-3-FRAC32:0];
  wire up = round && (rest || sticky_3_reg || lsb);
  wire [FRAC32-1:0] frac = acc16_3_reg ? {norm_3_reg[WIN-2-:FRAC16], {(FRAC32 - FRAC16) {1'b0}}} :
      norm_3_reg[WIN-2-:FRAC32];
  wire [EXP_W+FRAC32-1:0] encoded = {exp_3_reg, frac} +
      (up ? (acc16_3_reg ? UP16 : UP32) : UP_NONE);
  wire [EXP_W-1:0] exp_out = encoded[FRAC32+:EXP_W];
  wire overflow = acc16_3_reg ? (exp_out >= INF16) : (exp_out >= INF32);

  reg [31:0] rounded;

  always @(*) begin
    if (zero_3_reg) begin
      rounded = acc16_3_reg ? {16'd0, sign_3_reg && sticky_3_reg, 15'd0} :
          {sign_3_reg && sticky_3_reg, 31'd0};
    end else if (overflow) begin
      rounded = acc16_3_reg ? {16'd0, sign_3_reg, 5'h1F, 10'd0} : {sign_3_reg, 8'hFF, 23'd0};
    end else if (acc16_3_reg) begin
      rounded = {16'd0, sign_3_reg, encoded[FRAC32+:5], encoded[FRAC32-1-:FRAC16]};
    end else begin
      rounded = {sign_3_reg, encoded[FRAC32+:8], encoded[FRAC32-1:0]};
    end
  end

  reg [31:0] sum_4_reg;

  always @(posedge clk) begin
    if (load[4]) begin
      sum_4_reg <= direct_3_reg ? value_3_reg : rounded;
    end
  end

  assign m_sum = sum_4_reg;

endmodule
