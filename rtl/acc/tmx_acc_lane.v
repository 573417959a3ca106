// One accumulator lane. The group sums are normalized while the entry is
// read, then slot 0 joins the start value on the first adder and, on FP4 and
// sparse FP8 steps, slot 1 joins that rounded result on the second adder.
// Other steps pass the first result through the second adder as an
// exact-zero group, which rides its pass-through registers, so every step
// reaches the write stage ten cycles after its read.
module tmx_acc_lane (
    clk,
    load,
    two,
    acc_in,
    start,
    take_write_1_next,
    take_write_2_next,
    bias,
    rdata,
    bypass_load,
    s_gs0,
    s_gs1,
    m_value
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  localparam integer STAGES = 10;
  localparam integer EXP_W = 14;

  localparam [1:0] START_BYPASS = 2'd1;
  localparam [1:0] START_ZERO = 2'd2;
  localparam [1:0] START_BIAS = 2'd3;

  input wire clk;
  input wire [STAGES:1] load;
  input wire [6:0] two;
  input wire [ACC_W-1:0] acc_in;
  input wire [1:0] start;
  input wire take_write_1_next;
  input wire take_write_2_next;
  input wire [31:0] bias;
  input wire [31:0] rdata;
  input wire bypass_load;
  input wire [GS_W-1:0] s_gs0;
  input wire [GS_W-1:0] s_gs1;
  output wire [31:0] m_value;

  wire [6:1] load_two;

  // The arriving step's mode is decoded in every lane. One decoder in
  // tmx_acc driving the group-sum negation of all 64 lanes missed the cycle
  // by 400 ps.
  wire int_in = acc_in == ACC_INT32;
  wire acc16_in = acc_in == ACC_FP16;

  // Mode of the lane's own steps, carried to the adders for the same reason
  reg int_1_reg;
  reg int_2_reg;
  reg [6:1] acc16_reg;
  integer m;

  always @(posedge clk) begin
    if (load[1]) begin
      int_1_reg <= int_in;
      acc16_reg[1] <= acc16_in;
    end
    if (load[2]) begin
      int_2_reg <= int_1_reg;
    end
    for (m = 2; m <= 6; m = m + 1) begin
      if (load[m]) begin
        acc16_reg[m] <= acc16_reg[m-1];
      end
    end
  end

  genvar stage;
  generate
    for (stage = 1; stage <= 6; stage = stage + 1) begin : g_load
      assign load_two[stage] = load[stage] && two[stage-1];
    end
  endgenerate

  // Group sums
  wire sign0;
  wire [GS_MANT_W-1:0] mant0;
  wire [EXP_W-1:0] exp0;
  wire zero0;
  wire [GS_SPC_W-1:0] spc0;

  tmx_acc_norm #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_norm0 (
      .clk     (clk),
      .load    (load[2:1]),
      .int_mode(int_in),
      .acc16   (acc16_in),
      .s_gs    (s_gs0),
      .m_sign  (sign0),
      .m_mant  (mant0),
      .m_exp   (exp0),
      .m_zero  (zero0),
      .m_spc   (spc0)
  );

  wire sign1;
  wire [GS_MANT_W-1:0] mant1;
  wire [EXP_W-1:0] exp1;
  wire zero1;
  wire [GS_SPC_W-1:0] spc1;

  tmx_acc_norm #(
      .LANES   (LANES),
      .SPM_KB  (SPM_KB),
      .INT_PATH(0)
  ) u_norm1 (
      .clk     (clk),
      .load    (load_two[2:1]),
      .int_mode(int_in),
      .acc16   (acc16_in),
      .s_gs    (s_gs1),
      .m_sign  (sign1),
      .m_mant  (mant1),
      .m_exp   (exp1),
      .m_zero  (zero1),
      .m_spc   (spc1)
  );

  // Start value
  reg [31:0] bypass_reg;
  reg [31:0] start_2_reg;
  reg [31:0] start_value;

  always @(*) begin
    case (start)
      START_BYPASS: start_value = bypass_reg;
      START_ZERO: start_value = 32'd0;
      START_BIAS: start_value = bias;
      default: start_value = rdata;
    endcase
  end

  // Forwarding flags. tmx_acc clears both next values in reset and flush, so
  // these flops need no reset of their own.
  reg take_write_1_reg;
  reg take_write_2_reg;

  always @(posedge clk) begin
    take_write_1_reg <= take_write_1_next;
    take_write_2_reg <= take_write_2_next;
  end

  // A write of the same entry that lands after the read is taken from the
  // write stage in the cycle it appears there.
  always @(posedge clk) begin
    if (bypass_load) begin
      bypass_reg <= m_value;
    end
    if (load[2]) begin
      start_2_reg <= take_write_1_reg ? m_value : start_value;
    end
  end

  wire [31:0] first_start = take_write_2_reg ? m_value : start_2_reg;

  // First adder, stages 3 to 6
  wire [31:0] first_sum;

  tmx_acc_add #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_add0 (
      .clk     (clk),
      .load    (load[6:3]),
      .acc16   (acc16_reg[2]),
      .int_mode(int_2_reg),
      .s_acc   (first_start),
      .s_sign  (sign0),
      .s_mant  (mant0),
      .s_exp   (exp0),
      .s_zero  (zero0),
      .s_spc   (spc0),
      .m_sum   (first_sum)
  );

  // Second group waits for the first result
  localparam integer G_W = 1 + GS_MANT_W + EXP_W + 1 + GS_SPC_W;
  reg [G_W-1:0] group1_reg[3:6];
  integer s;

  always @(posedge clk) begin
    if (load_two[3]) begin
      group1_reg[3] <= {sign1, mant1, exp1, zero1, spc1};
    end
    for (s = 4; s <= 6; s = s + 1) begin
      if (load_two[s]) begin
        group1_reg[s] <= group1_reg[s-1];
      end
    end
  end

  wire [G_W-1:0] group1 = group1_reg[6];

  // Second adder, stages 7 to 10. Single-group steps present an exact-zero
  // group, which leaves the first result unchanged.
  wire group1_zero = two[6] ? group1[GS_SPC_W] : 1'b1;
  wire [GS_SPC_W-1:0] group1_spc = two[6] ? group1[GS_SPC_W-1:0] : SPC_FINITE;

  tmx_acc_add #(
      .LANES   (LANES),
      .SPM_KB  (SPM_KB),
      .INT_PATH(0)
  ) u_add1 (
      .clk     (clk),
      .load    (load[10:7]),
      .acc16   (acc16_reg[6]),
      .int_mode(1'b0),
      .s_acc   (first_sum),
      .s_sign  (group1[G_W-1]),
      .s_mant  (group1[G_W-2-:GS_MANT_W]),
      .s_exp   (group1[GS_SPC_W+1+:EXP_W]),
      .s_zero  (group1_zero),
      .s_spc   (group1_spc),
      .m_sum   (m_value)
  );

endmodule
