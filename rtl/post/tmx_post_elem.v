// One element of the post-processor up to the activated FP32 value. The
// accumulator value is multiplied by the column scale (or, for INT8 output,
// by the requantization multiplier) on one shared multiplier and rounded on
// one shared rounder, then activated. Leaky ReLU has a second multiply and
// rounding, which every element passes through with fixed latency, so the
// result leaves at stage 16 in every mode together with its exponent key for
// the MX block maximum.
module tmx_post_elem (
    input wire clk,

    input wire [ 16:2] load,
    input wire [  5:2] load_mul,
    input wire [  8:6] load_round,
    input wire [  8:2] load_word,
    input wire [15:10] load_leaky,

    // stage 1
    input wire [31:0] s_value,
    input wire [31:0] s_scale,
    input wire [31:0] s_mult,
    input wire [ 5:0] s_shift,
    input wire        acc_fp32,
    input wire        acc_fp16,
    input wire        out_int8,

    // stage 8
    input wire [ 7:0] clamp_lo,
    input wire [ 7:0] clamp_hi,
    input wire        sel_int8,
    input wire        sel_int32,
    input wire        act_relu,
    input wire        act_clamp,
    input wire        act_leaky,
    input wire [31:0] clamp_lo_f,
    input wire [31:0] clamp_hi_f,

    // stage 9
    input wire [31:0] leaky_slope,

    output wire [31:0] y,
    output wire [ 8:0] key
);

  localparam integer EXP_W = 11;
  localparam [EXP_W-1:0] FP32_OFFSET = 150;
  localparam [EXP_W-1:0] FP16_OFFSET = 25;
  localparam signed [EXP_W-1:0] SLOPE_OFFSET = 316;  // both FP32 offsets and the 16-bit pad
  localparam signed [EXP_W-1:0] INT8_OFFSET = 149;  // integer weight 1 as the FP32 subnormal LSB

  // Operand decode
  reg a_sign;
  reg [31:0] a_mag;
  reg signed [EXP_W-1:0] a_exp;
  reg a_inf;
  reg a_nan;

  always @(*) begin
    a_sign = s_value[31];
    a_mag  = s_value[31] ? (~s_value + 32'd1) : s_value;
    a_exp  = {EXP_W{1'b0}};
    a_inf  = 1'b0;
    a_nan  = 1'b0;
    if (acc_fp32) begin
      a_mag = {8'd0, |s_value[30:23], s_value[22:0]};
      a_exp = $signed({3'd0, s_value[30:23]} + {10'd0, s_value[30:23] == 8'd0} - FP32_OFFSET);
      a_inf = &s_value[30:23] && s_value[22:0] == 23'd0;
      a_nan = &s_value[30:23] && s_value[22:0] != 23'd0;
    end else if (acc_fp16) begin
      a_sign = s_value[15];
      a_mag  = {21'd0, |s_value[14:10], s_value[9:0]};
      a_exp  = $signed({6'd0, s_value[14:10]} + {10'd0, s_value[14:10] == 5'd0} - FP16_OFFSET);
      a_inf  = &s_value[14:10] && s_value[9:0] == 10'd0;
      a_nan  = &s_value[14:10] && s_value[9:0] != 10'd0;
    end
  end

  wire b_sign = out_int8 ? s_mult[31] : s_scale[31];
  wire [31:0] b_mag = out_int8 ? (s_mult[31] ? (~s_mult + 32'd1) : s_mult) :
      {8'd0, |s_scale[30:23], s_scale[22:0]};
  wire signed [EXP_W-1:0] b_exp = out_int8 ? $signed(
      {EXP_W{1'b0}}
  ) : $signed(
      {3'd0, s_scale[30:23]} + {10'd0, s_scale[30:23] == 8'd0} - FP32_OFFSET
  );
  wire b_inf = !out_int8 && &s_scale[30:23] && s_scale[22:0] == 23'd0;
  wire b_nan = !out_int8 && &s_scale[30:23] && s_scale[22:0] != 23'd0;

  wire a_zero = (a_mag == 32'd0);
  wire b_zero = (b_mag == 32'd0);
  wire product_nan = !out_int8 && (a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero));
  wire product_inf = !out_int8 && (a_inf || b_inf) && !product_nan;

  // The INT8 requantization reuses the FP32 rounder. We scale the product
  // by 2^-(149 + shift), so the integer quotient lands on the subnormal
  // significand and round to nearest even gives round half to even. Any
  // normal result is at least 2^23 and saturates.
  wire signed [EXP_W-1:0] int8_exp = -INT8_OFFSET - $signed({{(EXP_W - 6) {1'b0}}, s_shift});

  // Stage 2
  reg [31:0] a_mag_reg;
  reg [31:0] b_mag_reg;
  reg signed [EXP_W-1:0] exp_reg[2:5];
  reg sign_reg[2:5];
  reg inf_reg[2:5];
  reg nan_reg[2:5];
  integer s;

  always @(posedge clk) begin
    if (load_mul[2]) begin
      a_mag_reg   <= a_mag;
      b_mag_reg   <= b_mag;
      exp_reg[2]  <= out_int8 ? int8_exp : a_exp + b_exp;
      sign_reg[2] <= a_sign ^ b_sign;
      inf_reg[2]  <= product_inf;
      nan_reg[2]  <= product_nan;
    end
    for (s = 3; s <= 5; s = s + 1) begin
      if (load_mul[s]) begin
        exp_reg[s]  <= exp_reg[s-1];
        sign_reg[s] <= sign_reg[s-1];
        inf_reg[s]  <= inf_reg[s-1];
        nan_reg[s]  <= nan_reg[s-1];
      end
    end
  end

  // Unchanged INT32 word
  reg [31:0] word_reg[2:8];

  always @(posedge clk) begin
    if (load_word[2]) begin
      word_reg[2] <= s_value;
    end
    for (s = 3; s <= 8; s = s + 1) begin
      if (load_word[s]) begin
        word_reg[s] <= word_reg[s-1];
      end
    end
  end

  // Stages 3 to 5
  wire [63:0] product;

  tmx_post_mul #(
      .A_W(32),
      .B_W(32)
  ) u_mul (
      .clk         (clk),
      .load_partial(load_mul[3]),
      .load_reduce (load_mul[4]),
      .load_sum    (load_mul[5]),
      .s_a         (a_mag_reg),
      .s_b         (b_mag_reg),
      .product     (product)
  );

  // Stages 6 to 8, scaled value to FP32 or requantized integer
  wire [31:0] scaled;

  tmx_post_round #(
      .EXP_W(EXP_W)
  ) u_round (
      .clk       (clk),
      .load_norm (load_round[6]),
      .load_shift(load_round[7]),
      .load_round(load_round[8]),
      .s_product (product),
      .s_exp     (exp_reg[5]),
      .s_sign    (sign_reg[5]),
      .s_inf     (inf_reg[5]),
      .s_nan     (nan_reg[5]),
      .result    (scaled)
  );

  // Stage 9, INT8 sign, activation and saturation. Magnitudes from 1024 up
  // saturate the output either way.
  wire [9:0] narrow = (|scaled[30:10]) ? 10'h3FF : scaled[9:0];
  wire signed [11:0] rounded = scaled[31] ? -$signed({2'b00, narrow}) : $signed({2'b00, narrow});
  wire signed [11:0] low = $signed({{4{clamp_lo[7]}}, clamp_lo});
  wire signed [11:0] high = $signed({{4{clamp_hi[7]}}, clamp_hi});
  wire signed [11:0] floored = (act_relu && rounded < 0) ? 12'sd0 :
      ((act_clamp && rounded < low) ? low : rounded);
  wire signed [11:0] limited = (act_clamp && floored > high) ? high : floored;
  wire [7:0] saturated = (limited > 12'sd127) ? 8'h7F : ((limited < -12'sd128) ? 8'h80 : limited[7:0]);

  // Stage 9, FP32 activation
  wire r_nan = &scaled[30:23] && scaled[22:0] != 23'd0;
  wire r_zero = scaled[30:0] == 31'd0;
  wire r_negative = scaled[31] && !r_zero && !r_nan;
  wire [31:0] raised = lt(scaled, clamp_lo_f) ? clamp_lo_f : scaled;
  wire [31:0] clamped = lt(clamp_hi_f, raised) ? clamp_hi_f : raised;

  reg [31:0] activated;

  always @(*) begin
    if (sel_int32) begin
      activated = word_reg[8];
    end else if (sel_int8) begin
      activated = {24'd0, saturated};
    end else if (act_relu) begin
      activated = r_negative || r_zero ? 32'd0 : scaled;
    end else if (act_clamp) begin
      activated = clamped;
    end else begin
      activated = scaled;
    end
  end

  // FP32 a < b, false when either is NaN and for two zeros
  function automatic lt;
    input [31:0] a;
    input [31:0] b;
    reg either_nan;
    reg both_zero;
    begin
      either_nan = (&a[30:23] && a[22:0] != 23'd0) || (&b[30:23] && b[22:0] != 23'd0);
      both_zero  = (a[30:0] == 31'd0) && (b[30:0] == 31'd0);
      if (either_nan || both_zero) begin
        lt = 1'b0;
      end else if (a[31] != b[31]) begin
        lt = a[31];
      end else if (a[31]) begin
        lt = a[30:0] > b[30:0];
      end else begin
        lt = a[30:0] < b[30:0];
      end
    end
  endfunction

  reg [31:0] pre_reg[9:15];
  reg leaky_reg[9:15];

  always @(posedge clk) begin
    if (load[9]) begin
      pre_reg[9]   <= activated;
      leaky_reg[9] <= act_leaky && !sel_int8 && !sel_int32 && r_negative;
    end
    for (s = 10; s <= 15; s = s + 1) begin
      if (load[s]) begin
        pre_reg[s]   <= pre_reg[s-1];
        leaky_reg[s] <= leaky_reg[s-1];
      end
    end
  end

  // Stages 10 to 15, leaky slope product
  wire [31:0] negative = pre_reg[9];
  wire [23:0] n_mag = {|negative[30:23], negative[22:0]};
  wire [23:0] l_mag = {|leaky_slope[30:23], leaky_slope[22:0]};
  wire signed [EXP_W-1:0] n_exp = $signed(
      {3'd0, negative[30:23]} + {10'd0, negative[30:23] == 8'd0}
  );
  wire signed [EXP_W-1:0] l_exp = $signed(
      {3'd0, leaky_slope[30:23]} + {10'd0, leaky_slope[30:23] == 8'd0}
  );
  wire n_inf = &negative[30:23] && negative[22:0] == 23'd0;
  wire l_inf = &leaky_slope[30:23] && leaky_slope[22:0] == 23'd0;
  wire l_nan = &leaky_slope[30:23] && leaky_slope[22:0] != 23'd0;
  wire n_zero = negative[30:0] == 31'd0;
  wire l_zero = leaky_slope[30:0] == 31'd0;
  wire slope_nan = l_nan || (n_inf && l_zero) || (l_inf && n_zero);

  reg signed [EXP_W-1:0] l_exp_reg[10:12];
  reg l_sign_reg[10:12];
  reg l_inf_reg[10:12];
  reg l_nan_reg[10:12];

  always @(posedge clk) begin
    if (load_leaky[10]) begin
      l_exp_reg[10]  <= n_exp + l_exp - SLOPE_OFFSET;
      l_sign_reg[10] <= negative[31] ^ leaky_slope[31];
      l_inf_reg[10]  <= (n_inf || l_inf) && !slope_nan;
      l_nan_reg[10]  <= slope_nan;
    end
    for (s = 11; s <= 12; s = s + 1) begin
      if (load_leaky[s]) begin
        l_exp_reg[s]  <= l_exp_reg[s-1];
        l_sign_reg[s] <= l_sign_reg[s-1];
        l_inf_reg[s]  <= l_inf_reg[s-1];
        l_nan_reg[s]  <= l_nan_reg[s-1];
      end
    end
  end

  wire [47:0] slope_product;

  tmx_post_mul #(
      .A_W(24),
      .B_W(24)
  ) u_slope_mul (
      .clk         (clk),
      .load_partial(load_leaky[10]),
      .load_reduce (load_leaky[11]),
      .load_sum    (load_leaky[12]),
      .s_a         (n_mag),
      .s_b         (l_mag),
      .product     (slope_product)
  );

  wire [31:0] sloped;

  tmx_post_round #(
      .EXP_W(EXP_W)
  ) u_slope_round (
      .clk       (clk),
      .load_norm (load_leaky[13]),
      .load_shift(load_leaky[14]),
      .load_round(load_leaky[15]),
      .s_product ({slope_product, 16'd0}),
      .s_exp     (l_exp_reg[12]),
      .s_sign    (l_sign_reg[12]),
      .s_inf     (l_inf_reg[12]),
      .s_nan     (l_nan_reg[12]),
      .result    (sloped)
  );

  wire [31:0] result = leaky_reg[15] ? sloped : pre_reg[15];

  // Stage 16, exponent key floor(log2 |y|) + 150 of finite nonzero values
  wire [7:0] y_field = result[30:23];
  reg [8:0] y_key;
  integer bit_index;

  always @(*) begin
    y_key = 9'd0;
    if (y_field != 8'd0) begin
      y_key = &y_field ? 9'd0 : {1'b0, y_field} + 9'd23;
    end else begin
      for (bit_index = 0; bit_index < 23; bit_index = bit_index + 1) begin
        if (result[bit_index]) begin
          y_key = bit_index[8:0] + 9'd1;
        end
      end
    end
  end

  reg [31:0] y_reg;
  reg [ 8:0] key_reg;

  always @(posedge clk) begin
    if (load[16]) begin
      y_reg   <= result;
      key_reg <= y_key;
    end
  end

  assign y   = y_reg;
  assign key = key_reg;

endmodule
