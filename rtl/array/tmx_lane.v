// One lane of the grid: MULTS multipliers and one carry-save adder tree that
// sum a 32-term group per step. The product exponents, zero and special flags
// are formed from the broadcast rows and columns on the way into the operand
// registers. Stage 1 multiplies and finds the largest product exponent E.
// Stage 2 aligns each FP8 product into the 16-bit window whose top bit weighs
// 2^(E+1), truncating what falls below it, and starts the tree. Stage 3
// finishes the tree and adds sum and carry.
// Operands sit in the lane's own registers, so a skipped or masked lane holds
// its multiplier inputs while the broadcast rows and columns move on.
module tmx_lane (
    clk,
    a_load,
    b_load,
    mult_load,
    align_load,
    sum_load,
    s_float,
    s_signed_a,
    s_signed_b,
    s_a,
    s_b,
    s_a_terms,
    s_b_terms,
    s_a_scale,
    s_b_scale,
    m_gs
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;
  parameter integer MULTS = 32;

  `include "tmx_defs.vh"

  localparam integer PROD_W = 2 * (DEC_SLOT_W + 1);
  localparam integer MID_ROWS = (MULTS >= 8) ? MULTS / 4 : 2;
  localparam integer PEXP_W = DEC_EXP_W + 1;
  localparam integer KEY_W = PEXP_W + 1;
  localparam integer WINDOW_W = 16;
  localparam integer FP_PROD_W = 8;
  localparam integer SHIFT_W = $clog2(WINDOW_W);
  localparam integer SCALE_W = E8M0_W + 2;
  localparam integer WINDOW_LSB = WINDOW_W - 2;

  input wire clk;
  input wire a_load;
  input wire b_load;
  input wire mult_load;
  input wire align_load;
  input wire sum_load;
  input wire s_float;
  input wire s_signed_a;
  input wire s_signed_b;
  input wire [MULTS*DEC_SLOT_W-1:0] s_a;
  input wire [MULTS*DEC_SLOT_W-1:0] s_b;
  input wire [MULTS*DEC_TERM_W-1:0] s_a_terms;
  input wire [MULTS*DEC_TERM_W-1:0] s_b_terms;
  input wire [E8M0_W-1:0] s_a_scale;
  input wire [E8M0_W-1:0] s_b_scale;
  output wire [GS_LANE_W-1:0] m_gs;

  // Operand registers
  reg [MULTS*DEC_SLOT_W-1:0] a_reg;
  reg [MULTS*DEC_SLOT_W-1:0] b_reg;
  reg [MULTS*KEY_W-1:0] key_reg;
  reg [MULTS-1:0] sign_reg;
  reg [MULTS-1:0] nan_reg;
  reg [MULTS-1:0] inf_reg;
  reg [SCALE_W-1:0] scale_reg;
  reg scale_nan_reg;
  reg signed_a_reg;
  reg signed_b_reg;
  reg float_reg;

  // Stage 1
  reg [MULTS*PROD_W-1:0] prod_reg;
  reg [MULTS-1:0] prod_sign_reg;
  reg [MULTS*PEXP_W-1:0] prod_exp_reg;
  reg [PEXP_W-1:0] max_exp_reg;
  reg live_mult_reg;
  reg [GS_SPC_W-1:0] spc_mult_reg;
  reg [SCALE_W-1:0] scale_mult_reg;
  reg float_mult_reg;

  // Stage 2
  reg [MID_ROWS*LANE_SUM_W-1:0] mid_reg;
  reg [GS_EXP_W-1:0] exp_mid_reg;
  reg [GS_SPC_W-1:0] spc_mid_reg;

  // Stage 3
  reg [LANE_SUM_W-1:0] sum_reg;
  reg [GS_EXP_W-1:0] exp_reg;
  reg [GS_SPC_W-1:0] spc_reg;

  wire [MULTS*KEY_W-1:0] key_next;
  wire [MULTS-1:0] sign_next;
  wire [MULTS-1:0] nan_next;
  wire [MULTS-1:0] inf_next;
  wire [MULTS*PROD_W-1:0] prod_next;
  wire [MULTS*PEXP_W-1:0] prod_exp_next;
  wire [KEY_W-1:0] max_key;
  wire [MULTS*LANE_SUM_W-1:0] aligned;
  wire [MID_ROWS*LANE_SUM_W-1:0] mid_next;
  wire [2*LANE_SUM_W-1:0] tree_next;

  // Term pairs. A term with a zero operand stays out of the maximum and
  // gives a zero product whatever its operands hold. The key is the product
  // exponent in offset binary under a valid bit, so an unsigned maximum works.
  genvar m;
  generate
    for (m = 0; m < MULTS; m = m + 1) begin : g_term
      wire [DEC_TERM_W-1:0] a_term = s_a_terms[DEC_TERM_W*m+:DEC_TERM_W];
      wire [DEC_TERM_W-1:0] b_term = s_b_terms[DEC_TERM_W*m+:DEC_TERM_W];
      wire zero = a_term[DT_ZERO] || b_term[DT_ZERO];
      wire [PEXP_W-1:0] exp_sum = {a_term[DT_EXP+DEC_EXP_W-1], a_term[DT_EXP+:DEC_EXP_W]} +
          {b_term[DT_EXP+DEC_EXP_W-1], b_term[DT_EXP+:DEC_EXP_W]};
      wire nan = a_term[DT_NAN] || b_term[DT_NAN] || (a_term[DT_INF] && b_term[DT_ZERO]) ||
          (a_term[DT_ZERO] && b_term[DT_INF]);

      assign key_next[KEY_W*m+:KEY_W] = zero ? {KEY_W{1'b0}} :
          {1'b1, ~exp_sum[PEXP_W-1], exp_sum[PEXP_W-2:0]};
      assign sign_next[m] = a_term[DT_SIGN] ^ b_term[DT_SIGN];
      assign nan_next[m] = nan;
      assign inf_next[m] = (a_term[DT_INF] || b_term[DT_INF]) && !nan;
    end
  endgenerate

  // Operand registers. Every A load comes with a B load, and the A terms must
  // be current on every B load, as the held rows of tmx_unpack are.
  always @(posedge clk) begin
    if (a_load) begin
      a_reg <= s_a;
      signed_a_reg <= s_signed_a;
    end
  end

  always @(posedge clk) begin
    if (b_load) begin
      b_reg <= s_b;
      key_reg <= key_next;
      sign_reg <= sign_next;
      nan_reg <= nan_next;
      inf_reg <= inf_next;
      scale_reg <= {2'b00, s_a_scale} + {2'b00, s_b_scale} - {1'b0, E8M0_ONE, 1'b0};
      scale_nan_reg <= (s_a_scale == E8M0_NAN) || (s_b_scale == E8M0_NAN);
      signed_b_reg <= s_signed_b;
      float_reg <= s_float;
    end
  end

  // Multipliers. Each is 9x9 signed, so one array serves signed INT8 and
  // unsigned significands.
  generate
    for (m = 0; m < MULTS; m = m + 1) begin : g_mult
      wire [DEC_SLOT_W-1:0] a = a_reg[DEC_SLOT_W*m+:DEC_SLOT_W];
      wire [DEC_SLOT_W-1:0] b = b_reg[DEC_SLOT_W*m+:DEC_SLOT_W];
      wire signed [DEC_SLOT_W:0] a_ext = $signed({signed_a_reg & a[DEC_SLOT_W-1], a});
      wire signed [DEC_SLOT_W:0] b_ext = $signed({signed_b_reg & b[DEC_SLOT_W-1], b});
      wire signed [PROD_W-1:0] product = a_ext * b_ext;
      wire [KEY_W-1:0] key = key_reg[KEY_W*m+:KEY_W];

      assign prod_next[PROD_W*m+:PROD_W] = key[KEY_W-1] ? $unsigned(product) : {PROD_W{1'b0}};
      assign prod_exp_next[PEXP_W*m+:PEXP_W] = {~key[PEXP_W-1], key[PEXP_W-2:0]};
    end
  endgenerate

  tmx_max #(
      .ROWS (MULTS),
      .WIDTH(KEY_W)
  ) u_max (
      .s_values(key_reg),
      .m_max   (max_key)
  );

  wire [MULTS-1:0] pos_inf = inf_reg & ~sign_reg;
  wire [MULTS-1:0] neg_inf = inf_reg & sign_reg;
  wire group_nan = (|nan_reg) || ((|pos_inf) && (|neg_inf)) || scale_nan_reg;

  always @(posedge clk) begin
    if (mult_load) begin
      prod_reg <= prod_next;
      prod_sign_reg <= sign_reg;
      prod_exp_reg <= prod_exp_next;
      max_exp_reg <= {~max_key[PEXP_W-1], max_key[PEXP_W-2:0]};
      live_mult_reg <= max_key[KEY_W-1];
      spc_mult_reg <= group_nan ? SPC_NAN : (|pos_inf) ? SPC_PINF : (|neg_inf) ? SPC_NINF :
          SPC_FINITE;
      scale_mult_reg <= scale_reg;
      float_mult_reg <= float_reg;
    end
  end

  // Alignment. An FP8 product (significands 1.xxx, so up to 8 bits) is placed
  // at the top of the window and shifted right by E minus its own exponent.
  // INT8 products pass through unchanged.
  generate
    for (m = 0; m < MULTS; m = m + 1) begin : g_align
      wire [PROD_W-1:0] product = prod_reg[PROD_W*m+:PROD_W];
      wire [PEXP_W-1:0] distance = max_exp_reg - prod_exp_reg[PEXP_W*m+:PEXP_W];
      wire far = |distance[PEXP_W-1:SHIFT_W];
      wire [WINDOW_W-1:0] placed = {product[FP_PROD_W-1:0], {(WINDOW_W - FP_PROD_W) {1'b0}}};
      wire [WINDOW_W-1:0] magnitude = far ? {WINDOW_W{1'b0}} : placed >> distance[SHIFT_W-1:0];
      wire [LANE_SUM_W-1:0] wide = {{(LANE_SUM_W - WINDOW_W) {1'b0}}, magnitude};
      wire [LANE_SUM_W-1:0] value = prod_sign_reg[m] ? -wide : wide;

      assign aligned[LANE_SUM_W*m+:LANE_SUM_W] = float_mult_reg ? value :
          {{(LANE_SUM_W - PROD_W) {product[PROD_W-1]}}, product};
    end
  endgenerate

  tmx_compress #(
      .ROWS_IN (MULTS),
      .ROWS_OUT(MID_ROWS),
      .WIDTH   (LANE_SUM_W)
  ) u_compress_align (
      .s_rows(aligned),
      .m_rows(mid_next)
  );

  // The window's lowest bit has weight 2^(E-14), and the scales, less their
  // biases, add to that.
  wire [GS_EXP_W-1:0] window_exp = {{(GS_EXP_W - PEXP_W) {max_exp_reg[PEXP_W-1]}}, max_exp_reg} -
      WINDOW_LSB[GS_EXP_W-1:0] + {{(GS_EXP_W - SCALE_W) {scale_mult_reg[SCALE_W-1]}}, scale_mult_reg};

  always @(posedge clk) begin
    if (align_load) begin
      mid_reg <= mid_next;
      exp_mid_reg <= (float_mult_reg && live_mult_reg) ? window_exp : {GS_EXP_W{1'b0}};
      spc_mid_reg <= spc_mult_reg;
    end
  end

  // Rest of the tree and the carry-propagate add
  tmx_compress #(
      .ROWS_IN (MID_ROWS),
      .ROWS_OUT(2),
      .WIDTH   (LANE_SUM_W)
  ) u_compress_sum (
      .s_rows(mid_reg),
      .m_rows(tree_next)
  );

  always @(posedge clk) begin
    if (sum_load) begin
      sum_reg <= tree_next[0+:LANE_SUM_W] + tree_next[LANE_SUM_W+:LANE_SUM_W];
      exp_reg <= exp_mid_reg;
      spc_reg <= spc_mid_reg;
    end
  end

  // Special results carry a zero mantissa and exponent. Slot 1 belongs to FP4.
  wire finite = (spc_reg == SPC_FINITE);

  assign m_gs[GS_MANT+:GS_MANT_W] = finite ?
      {{(GS_MANT_W - LANE_SUM_W) {sum_reg[LANE_SUM_W-1]}}, sum_reg} : {GS_MANT_W{1'b0}};
  assign m_gs[GS_EXP+:GS_EXP_W] = finite ? exp_reg : {GS_EXP_W{1'b0}};
  assign m_gs[GS_SPC+:GS_SPC_W] = spc_reg;
  assign m_gs[GS_W+:GS_W] = {GS_W{1'b0}};

endmodule
