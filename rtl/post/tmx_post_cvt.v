// Conversion of one activated FP32 value to the output format in two stages.
// The value is first divided by the block scale 2^x (x is zero outside MX
// output) and shifted so that its last kept bit has the weight of the target
// format's last place, then rounded to nearest even and saturated or turned
// into an infinity as the format requires. INT8 and INT32 results pass.
module tmx_post_cvt #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    input wire clk,
    input wire load_shift,
    input wire load_round,

    input wire [3:0] fmt,
    input wire [31:0] s_y,
    input wire [8:0] s_key,
    input wire [7:0] s_x,
    input wire s_block_special,

    input  wire [ 3:0] fmt_round,
    output wire [31:0] code
);

  `include "tmx_defs.vh"

  localparam integer EXP_W = 11;
  localparam signed [EXP_W-1:0] KEY_OFFSET = 150;

  // Target format
  reg [3:0] man_bits;
  reg signed [EXP_W-1:0] exp_min;
  reg signed [EXP_W-1:0] exp_max;
  reg [EXP_W-1:0] bias;

  always @(*) begin
    case (fmt)
      OUT_FP16: begin
        man_bits = 4'd10;
        exp_min  = -14;
        exp_max  = 15;
        bias     = 15;
      end
      OUT_BF16: begin
        man_bits = 4'd7;
        exp_min  = -126;
        exp_max  = 127;
        bias     = 127;
      end
      OUT_E4M3, OUT_MXE4M3: begin
        man_bits = 4'd3;
        exp_min  = -6;
        exp_max  = 8;
        bias     = 7;
      end
      OUT_E5M2, OUT_MXE5M2: begin
        man_bits = 4'd2;
        exp_min  = -14;
        exp_max  = 15;
        bias     = 15;
      end
      default: begin
        man_bits = 4'd1;
        exp_min  = 0;
        exp_max  = 2;
        bias     = 1;
      end
    endcase
  end

  // Alignment of y / 2^x
  wire [7:0] field = s_y[30:23];
  wire [23:0] significand = {|field, s_y[22:0]};
  wire y_nan = &field && s_y[22:0] != 23'd0;
  wire y_inf = &field && s_y[22:0] == 23'd0;
  wire y_zero = (s_key == 9'd0) && !(&field);
  wire signed [EXP_W-1:0] x = $signed({{(EXP_W - 8) {s_x[7]}}, s_x});
  wire signed [EXP_W-1:0] top = $signed({2'd0, s_key}) - KEY_OFFSET - x;
  wire signed [EXP_W-1:0] lowest = $signed({3'd0, field}) + $signed({10'd0, field == 8'd0});
  wire signed [EXP_W-1:0] threshold = exp_min + KEY_OFFSET + x;

  // The shift does not depend on x for normal results, because the key and
  // the last place of y move together
  wire normal = ($signed({2'd0, s_key}) >= threshold);
  wire signed [EXP_W-1:0] span = $signed({2'd0, s_key}) - lowest - $signed({7'd0, man_bits});
  wire signed [EXP_W-1:0] reach = threshold - lowest - $signed({7'd0, man_bits});
  wire signed [EXP_W-1:0] distance = normal ? span : reach;
  wire [4:0] right = (distance < 0) ? 5'd0 : (distance > 31) ? 5'd31 : distance[4:0];
  wire [47:0] aligned = {significand, 24'd0} >> right;
  wire [EXP_W-1:0] biased = $unsigned(top) + bias;
  wire unused_bits = ^{aligned[47:35], biased[EXP_W-1:8]};

  reg [10:0] kept_reg;
  reg guard_reg;
  reg sticky_reg;
  reg [7:0] field_reg;
  reg over_reg;
  reg sign_reg;
  reg nan_reg;
  reg inf_reg;
  reg zero_reg;
  reg special_reg;
  reg [31:0] pass_reg;

  always @(posedge clk) begin
    if (load_shift) begin
      kept_reg <= aligned[34:24];
      guard_reg <= aligned[23];
      sticky_reg <= |aligned[22:0];
      field_reg <= normal ? biased[7:0] : 8'd0;
      over_reg <= (top > exp_max);
      sign_reg <= s_y[31];
      nan_reg <= y_nan;
      inf_reg <= y_inf;
      zero_reg <= y_zero;
      special_reg <= s_block_special;
      pass_reg <= s_y;
    end
  end

  // Round to nearest even, then saturate
  reg [3:0] man_round;

  always @(*) begin
    case (fmt_round)
      OUT_FP16: man_round = 4'd10;
      OUT_BF16: man_round = 4'd7;
      OUT_E4M3, OUT_MXE4M3: man_round = 4'd3;
      OUT_E5M2, OUT_MXE5M2: man_round = 4'd2;
      default: man_round = 4'd1;
    endcase
  end

  wire round_up = guard_reg && (sticky_reg || kept_reg[0]);
  wire [10:0] fraction = kept_reg & ~(11'h7FF << man_round);
  wire [15:0] encoded = zero_reg ? 16'd0 :
      ((({8'd0, field_reg}) << man_round) | {5'd0, fraction}) + {15'd0, round_up};
  wire s = sign_reg;

  reg [31:0] result;

  always @(*) begin
    case (fmt_round)
      OUT_INT32, OUT_INT8: result = pass_reg;
      OUT_FP32: result = nan_reg ? 32'h7FC0_0000 : pass_reg;
      OUT_FP16: begin
        if (nan_reg) result = 32'h7E00;
        else if (inf_reg || over_reg) result = {16'd0, s, 15'h7C00};
        else result = {16'd0, s, encoded[14:0]};
      end
      OUT_BF16: begin
        if (nan_reg) result = 32'h7FC0;
        else if (inf_reg || over_reg) result = {16'd0, s, 15'h7F80};
        else result = {16'd0, s, encoded[14:0]};
      end
      OUT_E4M3, OUT_MXE4M3: begin
        if (nan_reg || inf_reg) result = 32'h7F;
        else if (over_reg || encoded > 16'h7E) result = {24'd0, s, 7'h7E};
        else result = {24'd0, s, encoded[6:0]};
      end
      OUT_E5M2, OUT_MXE5M2: begin
        if (nan_reg) result = 32'h7E;
        else if (inf_reg) result = {24'd0, s, 7'h7C};
        else if (over_reg || encoded > 16'h7B) result = {24'd0, s, 7'h7B};
        else result = {24'd0, s, encoded[6:0]};
      end
      default: begin
        if (special_reg) result = 32'd0;
        else if (over_reg || encoded > 16'h7) result = {28'd0, s, 3'h7};
        else result = {28'd0, s, encoded[2:0]};
      end
    endcase
  end

  reg [31:0] code_reg;

  always @(posedge clk) begin
    if (load_round) begin
      code_reg <= result;
    end
  end

  assign code = code_reg;

endmodule
