// One output element of the post-processor. INT8 output multiplies the
// accumulator value by the column multiplier in three stages, shifts right
// with round half to even, applies the activation and saturates. INT32 output
// is carried unchanged alongside so both paths have the same latency.
module tmx_post_elem (
    input wire clk,

    input wire       load_value,
    input wire [7:2] load_int8,
    input wire [7:3] load_word,

    input wire [31:0] s_value,
    input wire [31:0] s_mult,
    input wire [ 5:0] s_shift,

    input wire       relu,
    input wire       clamp,
    input wire [7:0] clamp_lo,
    input wire [7:0] clamp_hi,

    output wire [ 7:0] out_byte,
    output wire [31:0] out_word
);

  reg [31:0] value_2_reg;
  reg [31:0] mult_2_reg;
  reg [5:0] shift_reg[2:5];
  reg [31:0] word_reg[3:7];
  integer s;

  always @(posedge clk) begin
    if (load_value) begin
      value_2_reg <= s_value;
    end
    if (load_int8[2]) begin
      mult_2_reg   <= s_mult;
      shift_reg[2] <= s_shift;
    end
    for (s = 3; s <= 5; s = s + 1) begin
      if (load_int8[s]) begin
        shift_reg[s] <= shift_reg[s-1];
      end
    end
  end

  // Pass-through word
  always @(posedge clk) begin
    if (load_word[3]) begin
      word_reg[3] <= value_2_reg;
    end
    for (s = 4; s <= 7; s = s + 1) begin
      if (load_word[s]) begin
        word_reg[s] <= word_reg[s-1];
      end
    end
  end

  // Partial products of 16-bit halves, low halves unsigned
  wire [15:0] a_high = value_2_reg[31:16];
  wire [15:0] a_low = value_2_reg[15:0];
  wire [15:0] b_high = mult_2_reg[31:16];
  wire [15:0] b_low = mult_2_reg[15:0];

  wire [31:0] high_high = $unsigned(
      $signed({{16{a_high[15]}}, a_high}) * $signed({{16{b_high[15]}}, b_high})
  );
  wire [33:0] high_low = $unsigned($signed({{18{a_high[15]}}, a_high}) * $signed({18'd0, b_low}));
  wire [33:0] low_high = $unsigned($signed({18'd0, a_low}) * $signed({{18{b_high[15]}}, b_high}));
  wire [31:0] low_low = {16'd0, a_low} * {16'd0, b_low};

  reg [31:0] pp_hh_reg;
  reg [33:0] pp_hl_reg;
  reg [33:0] pp_lh_reg;
  reg [31:0] pp_ll_reg;

  always @(posedge clk) begin
    if (load_int8[3]) begin
      pp_hh_reg <= high_high;
      pp_hl_reg <= high_low;
      pp_lh_reg <= low_high;
      pp_ll_reg <= low_low;
    end
  end

  // Cross terms, then the 64-bit product
  reg [34:0] mid_reg;
  reg [31:0] high_reg;
  reg [31:0] low_reg;
  reg [63:0] product_reg;

  always @(posedge clk) begin
    if (load_int8[4]) begin
      mid_reg  <= {pp_hl_reg[33], pp_hl_reg} + {pp_lh_reg[33], pp_lh_reg};
      high_reg <= pp_hh_reg;
      low_reg  <= pp_ll_reg;
    end
    if (load_int8[5]) begin
      product_reg <= {high_reg, low_reg} + {{13{mid_reg[34]}}, mid_reg, 16'd0};
    end
  end

  // Arithmetic shift with the round and sticky bits
  wire [5:0] shift = shift_reg[5];
  wire signed [63:0] quotient = $signed(product_reg) >>> shift;
  wire [63:0] half_mask = (64'd1 << shift) >> 1;
  wire half = |(product_reg & half_mask);
  wire sticky = |(product_reg & (half_mask - 64'd1));
  wire round_up = half && (sticky || quotient[0]);

  // Results beyond 10 bits saturate the INT8 output either way, so we narrow
  // the quotient before the increment and the activation.
  wire over_high = !quotient[63] && (|quotient[62:9]);
  wire over_low = quotient[63] && !(&quotient[62:9]);
  wire [9:0] narrow = over_high ? 10'sd511 : (over_low ? -10'sd512 : quotient[9:0]);

  reg [9:0] narrow_reg;
  reg round_reg;

  always @(posedge clk) begin
    if (load_int8[6]) begin
      narrow_reg <= narrow;
      round_reg  <= round_up;
    end
  end

  // Round, activation, saturation
  wire signed [10:0] rounded = $signed({narrow_reg[9], narrow_reg}) + $signed({10'd0, round_reg});
  wire signed [10:0] low = $signed({{3{clamp_lo[7]}}, clamp_lo});
  wire signed [10:0] high = $signed({{3{clamp_hi[7]}}, clamp_hi});
  wire signed [10:0] floored = (relu && rounded < 0) ? 11'sd0 : ((clamp && rounded < low) ? low : rounded);
  wire signed [10:0] limited = (clamp && floored > high) ? high : floored;
  wire [7:0] saturated = (limited > 11'sd127) ? 8'h7f : ((limited < -11'sd128) ? 8'h80 : limited[7:0]);

  reg [7:0] byte_reg;

  always @(posedge clk) begin
    if (load_int8[7]) begin
      byte_reg <= saturated;
    end
  end

  assign out_byte = byte_reg;
  assign out_word = word_reg[7];

endmodule
