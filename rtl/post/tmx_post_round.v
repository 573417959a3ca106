// Rounding of an exact product to FP32 in three stages. The first stage
// shifts the 64-bit magnitude up until its leading one reaches bit 63, the
// second shifts it back down for subnormal results, and the third rounds to
// nearest even.
// The value is product * 2^exp, and an all-zero product is a signed zero.
module tmx_post_round #(
    parameter integer EXP_W = 11
) (
    input wire clk,
    input wire load_norm,
    input wire load_shift,
    input wire load_round,
    input wire [63:0] s_product,
    input wire signed [EXP_W-1:0] s_exp,
    input wire s_sign,
    input wire s_inf,
    input wire s_nan,
    output wire [31:0] result
);

  localparam [31:0] FP32_QNAN = 32'h7FC0_0000;
  localparam [30:0] FP32_INF = 31'h7F80_0000;
  localparam integer SIG_W = 24;
  localparam integer KEEP_W = SIG_W + 1;  // significand and guard
  localparam signed [EXP_W-1:0] TOP_BIT = 63;
  localparam [EXP_W-1:0] BIAS = 127;

  // Normalize
  reg [63:0] shifted;
  reg [ 6:0] leading;

  always @(*) begin
    shifted = s_product;
    leading = 7'd0;
    if (shifted[63:32] == 32'd0) begin
      leading[5] = 1'b1;
      shifted = shifted << 32;
    end
    if (shifted[63:48] == 16'd0) begin
      leading[4] = 1'b1;
      shifted = shifted << 16;
    end
    if (shifted[63:56] == 8'd0) begin
      leading[3] = 1'b1;
      shifted = shifted << 8;
    end
    if (shifted[63:60] == 4'd0) begin
      leading[2] = 1'b1;
      shifted = shifted << 4;
    end
    if (shifted[63:62] == 2'd0) begin
      leading[1] = 1'b1;
      shifted = shifted << 2;
    end
    if (!shifted[63]) begin
      leading[0] = 1'b1;
      shifted = shifted << 1;
    end
  end

  reg [KEEP_W-1:0] top_reg;
  reg sticky_reg;
  reg signed [EXP_W-1:0] exp_reg;
  reg sign_reg;
  reg zero_reg;
  reg inf_reg;
  reg nan_reg;

  always @(posedge clk) begin
    if (load_norm) begin
      top_reg <= shifted[63:64-KEEP_W];
      sticky_reg <= |shifted[63-KEEP_W:0];
      exp_reg <= s_exp + TOP_BIT - $signed({{(EXP_W - 7) {1'b0}}, leading});
      sign_reg <= s_sign;
      zero_reg <= !shifted[63];
      inf_reg <= s_inf;
      nan_reg <= s_nan;
    end
  end

  // Denormalize below the smallest normal exponent
  localparam signed [EXP_W-1:0] EXP_MIN = -126;
  localparam signed [EXP_W-1:0] EXP_MAX = 127;
  localparam signed [EXP_W-1:0] KEEP_LIMIT = KEEP_W[EXP_W-1:0];

  wire tiny = (exp_reg < EXP_MIN);
  wire signed [EXP_W-1:0] distance = EXP_MIN - exp_reg;
  wire [4:0] right = !tiny ? 5'd0 : (distance > KEEP_LIMIT) ? KEEP_W[4:0] : distance[4:0];
  wire [KEEP_W-1:0] kept = top_reg >> right;
  wire lost = |(top_reg & ~({KEEP_W{1'b1}} << right));

  wire [EXP_W-1:0] biased = $unsigned(exp_reg) + BIAS;
  wire unused_bits = ^biased[EXP_W-1:8];

  reg [SIG_W-1:0] significand_reg;
  reg guard_reg;
  reg rest_reg;
  reg [7:0] field_reg;
  reg over_reg;
  reg sign_2_reg;
  reg zero_2_reg;
  reg inf_2_reg;
  reg nan_2_reg;

  always @(posedge clk) begin
    if (load_shift) begin
      significand_reg <= kept[KEEP_W-1:1];
      guard_reg <= kept[0];
      rest_reg <= sticky_reg || lost;
      field_reg <= tiny ? 8'd0 : biased[7:0];
      over_reg <= !zero_reg && exp_reg > EXP_MAX;
      sign_2_reg <= sign_reg;
      zero_2_reg <= zero_reg;
      inf_2_reg <= inf_reg;
      nan_2_reg <= nan_reg;
    end
  end

  // Round to nearest even
  wire round_up = guard_reg && (rest_reg || significand_reg[0]);
  wire unused_hidden = significand_reg[SIG_W-1];
  wire [30:0] encoded = {field_reg, significand_reg[SIG_W-2:0]} + {30'd0, round_up};

  reg [31:0] result_reg;

  always @(posedge clk) begin
    if (load_round) begin
      if (nan_2_reg) begin
        result_reg <= FP32_QNAN;
      end else if (inf_2_reg || over_reg) begin
        result_reg <= {sign_2_reg, FP32_INF};
      end else if (zero_2_reg) begin
        result_reg <= {sign_2_reg, 31'd0};
      end else begin
        result_reg <= {sign_2_reg, encoded};
      end
    end
  end

  assign result = result_reg;

endmodule
