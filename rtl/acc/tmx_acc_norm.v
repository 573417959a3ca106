// Group sum to sign, magnitude and exponent for the floating-point adders.
// The first stage takes the magnitude of S and counts its leading zeros, and
// the second shifts the leading one to the top of 36 bits and biases the
// exponent of that bit for the accumulation format, so that the adders see a
// normalized group sum. INT32 steps carry S unchanged.
module tmx_acc_norm (
    clk,
    load,
    int_mode,
    acc16,
    s_gs,
    m_sign,
    m_mant,
    m_exp,
    m_zero,
    m_spc
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;
  parameter integer INT_PATH = 1;

  `include "tmx_defs.vh"

  localparam integer EXP_W = 14;
  localparam integer LZC_W = 6;
  localparam integer TOP32_I = GS_MANT_W - 1 + 127;
  localparam integer TOP16_I = GS_MANT_W - 1 + 15;
  localparam [EXP_W-1:0] TOP32 = TOP32_I[EXP_W-1:0];
  localparam [EXP_W-1:0] TOP16 = TOP16_I[EXP_W-1:0];

  input wire clk;
  input wire [2:1] load;
  input wire int_mode;
  input wire acc16;
  input wire [GS_W-1:0] s_gs;

  output wire m_sign;
  output wire [GS_MANT_W-1:0] m_mant;
  output wire [EXP_W-1:0] m_exp;
  output wire m_zero;
  output wire [GS_SPC_W-1:0] m_spc;

  // Slot 1 carries FP4 groups only and is built without the INT32 pass
  wire int_step;

  generate
    if (INT_PATH != 0) begin : g_int
      assign int_step = int_mode;
    end else begin : g_no_int
      assign int_step = 1'b0;
      wire unused_int = int_mode;
    end
  endgenerate

  // Magnitude and leading zeros
  wire [GS_MANT_W-1:0] sum = s_gs[GS_MANT+:GS_MANT_W];
  wire negative = sum[GS_MANT_W-1] && !int_step;
  wire [GS_MANT_W-1:0] magnitude = negative ? -sum : sum;
  wire [LZC_W-1:0] zeros;

  tmx_acc_lzc #(
      .WIDTH  (GS_MANT_W),
      .COUNT_W(LZC_W)
  ) u_lzc (
      .value(magnitude),
      .count(zeros)
  );

  reg sign_1_reg;
  reg int_1_reg;
  reg acc16_1_reg;
  reg zero_1_reg;
  reg [GS_MANT_W-1:0] mag_1_reg;
  reg [LZC_W-1:0] zeros_1_reg;
  reg [GS_EXP_W-1:0] exp_1_reg;
  reg [GS_SPC_W-1:0] spc_1_reg;

  always @(posedge clk) begin
    if (load[1]) begin
      sign_1_reg  <= negative;
      int_1_reg   <= int_step;
      acc16_1_reg <= acc16;
      zero_1_reg  <= (sum == {GS_MANT_W{1'b0}});
      mag_1_reg   <= magnitude;
      zeros_1_reg <= zeros;
      exp_1_reg   <= s_gs[GS_EXP+:GS_EXP_W];
      spc_1_reg   <= s_gs[GS_SPC+:GS_SPC_W];
    end
  end

  // Normalize
  wire [EXP_W-1:0] exp_wide = {{(EXP_W - GS_EXP_W) {exp_1_reg[GS_EXP_W-1]}}, exp_1_reg};
  wire [EXP_W-1:0] top_exp = exp_wide + (acc16_1_reg ? TOP16 : TOP32) - {{(EXP_W - LZC_W) {1'b0}}, zeros_1_reg};

  reg sign_2_reg;
  reg zero_2_reg;
  reg [GS_MANT_W-1:0] mant_2_reg;
  reg [EXP_W-1:0] exp_2_reg;
  reg [GS_SPC_W-1:0] spc_2_reg;

  always @(posedge clk) begin
    if (load[2]) begin
      sign_2_reg <= sign_1_reg;
      zero_2_reg <= zero_1_reg;
      mant_2_reg <= int_1_reg ? mag_1_reg : mag_1_reg << zeros_1_reg;
      exp_2_reg  <= top_exp;
      spc_2_reg  <= spc_1_reg;
    end
  end

  assign m_sign = sign_2_reg;
  assign m_mant = mant_2_reg;
  assign m_exp  = exp_2_reg;
  assign m_zero = zero_2_reg;
  assign m_spc  = spc_2_reg;

endmodule
