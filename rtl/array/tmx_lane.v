// One lane of the grid: MULTS multipliers and one carry-save adder tree in two
// halves. Stage 1 multiplies (two small products per multiplier on FP4 steps,
// one 16-bit product per quad on FP16 and BF16 steps) and finds the largest
// product exponent of each half. Stage 2 aligns every product into its group's
// window, truncating what falls below it, and reduces each half of the tree to
// two rows. Stage 3 joins the halves, as one 8-bit group or as the low and high
// parts of the 16-bit window, or keeps them apart as the two FP4 groups or the
// two groups of a sparse FP8 step. On sparse steps each multiplier pair picks
// its two A terms out of four through a select driven by B's index bits.
module tmx_lane (
    clk,
    a_load,
    b_load,
    mult_load,
    align_load,
    sum_load,
    s_fmt_a,
    s_sparse,
    s_a,
    s_a_high,
    s_b,
    s_index,
    s_a_terms,
    s_b_terms,
    s_a_scales,
    s_b_scales,
    m_gs
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;
  parameter integer MULTS = 32;

  `include "tmx_defs.vh"

  localparam integer HALF = MULTS / 2;
  localparam integer QUADS = MULTS / 4;
  localparam integer QUAD_REGS = (QUADS < 1) ? 1 : QUADS;
  localparam integer TERMS = 2 * MULTS;
  localparam integer HALF_ROWS = (HALF < 2) ? 2 : HALF;
  localparam integer PROD_W = 2 * (DEC_SLOT_W + 1);
  localparam integer WIDE_PROD_W = 22;
  localparam integer PEXP_W = DEC_EXP_W + 1;
  localparam integer KEY_W = PEXP_W + 1;
  localparam integer NARROW_W = 5;
  localparam integer NARROW_EXP_W = 4;
  localparam integer FP4_SHIFT_W = 3;
  localparam integer SHORT_WINDOW = 16;
  localparam integer LONG_WINDOW = 32;
  localparam integer SCALE_W = E8M0_W + 2;
  localparam integer COUNT_W = $clog2(MULTS + 1);
  localparam integer FP4_PROD_W = 5;
  localparam integer FP4_ALIGN_W = 11;
  localparam integer FP4_PAIR_W = 12;
  localparam integer FP4_LSB = 6;
  localparam integer HIGH_JOIN_W = 20;
  localparam integer SUM1_W = LANE_SUM_W;
  localparam integer FP16_HIGH_W = 3;
  localparam integer TOP_W = DEC_SLOT_W - FP16_HIGH_W;
  localparam integer INDEX_W = 2 * MULTS;

  // Lane modes, one-hot apart from BF16, which also sets MODE_WIDE, and
  // MODE_SPLIT, which FP4 and sparse FP8 set to keep the tree halves apart
  localparam integer MODE_W = 6;
  localparam integer MODE_INT8 = 0;
  localparam integer MODE_FP8 = 1;
  localparam integer MODE_FP4 = 2;
  localparam integer MODE_WIDE = 3;
  localparam integer MODE_BF16 = 4;
  localparam integer MODE_SPLIT = 5;

  // The product exponent of the high FP4 term lies in [-2, 4]. It is kept
  // in four bits under a valid bit, so that its key is plain wiring.
  localparam [GS_EXP_W-1:0] SHORT_LSB = 12'd14;
  localparam [GS_EXP_W-1:0] LONG_LSB = 12'd30;

  input wire clk;
  input wire [1:0] a_load;
  input wire [1:0] b_load;
  input wire [1:0] mult_load;
  input wire [1:0] align_load;
  input wire [1:0] sum_load;
  input wire [FMT_W-1:0] s_fmt_a;
  input wire s_sparse;
  input wire [MULTS*DEC_SLOT_W-1:0] s_a;
  input wire [MULTS*DEC_SLOT_W-1:0] s_a_high;
  input wire [MULTS*DEC_SLOT_W-1:0] s_b;
  input wire [INDEX_W-1:0] s_index;
  input wire [TERMS*DEC_TERM_W-1:0] s_a_terms;
  input wire [TERMS*DEC_TERM_W-1:0] s_b_terms;
  input wire [DEC_GRP*E8M0_W-1:0] s_a_scales;
  input wire [DEC_GRP*E8M0_W-1:0] s_b_scales;
  output wire [GS_LANE_W-1:0] m_gs;

  // Operand registers
  reg [MULTS*DEC_SLOT_W-1:0] a_reg;
  reg [MULTS*DEC_SLOT_W-1:0] b_reg;
  reg [KEY_W-1:0] key_reg[0:MULTS-1];
  reg [NARROW_W-1:0] narrow_reg[0:MULTS-1];
  reg [MULTS-1:0] sign_reg;
  reg [MULTS-1:0] sign_odd_reg;
  reg [MODE_W-1:0] mode_reg;
  reg [GS_SPC_W-1:0] spc0_reg;
  reg [GS_SPC_W-1:0] spc1_reg;
  reg [SCALE_W-1:0] scale0_reg;
  reg [SCALE_W-1:0] scale1_reg;

  // Stage 1
  reg [PROD_W-1:0] prod_reg[0:MULTS-1];
  reg [WIDE_PROD_W-PROD_W-1:0] prod_top_reg[0:QUAD_REGS-1];
  reg [PEXP_W-1:0] prod_exp_reg[0:MULTS-1];
  reg [NARROW_W-1:0] prod_narrow_reg[0:MULTS-1];
  reg [MULTS-1:0] prod_valid_reg;
  reg [MULTS-1:0] prod_sign_reg;
  reg [KEY_W-1:0] max0_reg;
  reg [KEY_W-1:0] max1_reg;
  reg [COUNT_W-1:0] count_mult_reg;
  reg [COUNT_W-1:0] count1_mult_reg;
  reg [MODE_W-1:0] mode_mult_reg;
  reg [GS_SPC_W-1:0] spc0_mult_reg;
  reg [GS_SPC_W-1:0] spc1_mult_reg;
  reg [SCALE_W-1:0] scale0_mult_reg;
  reg [SCALE_W-1:0] scale1_mult_reg;

  // Stage 2
  reg [4*LANE_SUM_W-1:0] mid_reg;
  reg [COUNT_W-1:0] count_mid_reg;
  reg [COUNT_W-1:0] count1_mid_reg;
  reg [MODE_W-1:0] mode_mid_reg;
  reg [GS_EXP_W-1:0] exp0_mid_reg;
  reg [GS_EXP_W-1:0] exp1_mid_reg;
  reg [GS_SPC_W-1:0] spc0_mid_reg;
  reg [GS_SPC_W-1:0] spc1_mid_reg;

  // Stage 3
  reg [GS_MANT_W-1:0] sum0_reg;
  reg [SUM1_W-1:0] sum1_reg;
  reg [GS_EXP_W-1:0] exp0_reg;
  reg [GS_EXP_W-1:0] exp1_reg;
  reg [GS_SPC_W-1:0] spc0_reg_out;
  reg [GS_SPC_W-1:0] spc1_reg_out;
  reg split_reg;

  // Step mode
  wire fmt_int8 = (s_fmt_a == FMT_INT8);
  wire fmt_fp8 = (s_fmt_a == FMT_E4M3) || (s_fmt_a == FMT_E5M2) || (s_fmt_a == FMT_MXE4M3) ||
      (s_fmt_a == FMT_MXE5M2);
  wire fmt_fp4 = (s_fmt_a == FMT_FP4) || (s_fmt_a == FMT_MXFP4);
  wire fmt_bf16 = (s_fmt_a == FMT_BF16);
  wire fmt_fp16 = (s_fmt_a == FMT_FP16);
  wire fmt_wide = fmt_fp16 || fmt_bf16;
  wire sparse = s_sparse && (fmt_int8 || fmt_fp8);
  wire fmt_split = fmt_fp4 || (sparse && fmt_fp8);
  wire [MODE_W-1:0] mode_next = {fmt_split, fmt_bf16, fmt_wide, fmt_fp4, fmt_fp8, fmt_int8};
  wire fmt_float = fmt_fp8 || fmt_wide;

  // A operands load once per sweep on dense steps and with every live step
  // on sparse ones, where the select follows B's indices
  wire [1:0] a_take = sparse ? b_load : a_load;

  // Term fields
  function [DEC_TERM_W-1:0] term_of;
    input [TERMS*DEC_TERM_W-1:0] terms;
    input integer index;
    begin
      term_of = terms[DEC_TERM_W*index+:DEC_TERM_W];
    end
  endfunction

  function [PEXP_W-1:0] exp_of;
    input [DEC_TERM_W-1:0] term;
    begin
      exp_of = {term[DT_EXP+DEC_EXP_W-1], term[DT_EXP+:DEC_EXP_W]};
    end
  endfunction

  // Sparse select. Multiplier 2p takes A term 4p + i0 and 2p + 1 takes
  // 4p + i1, with i0 and i1 from index nibble p. A terms at or above MULTS
  // come from the high slots.
  wire [2*MULTS*DEC_SLOT_W-1:0] a_dense = {s_a_high, s_a};
  wire [  MULTS*DEC_SLOT_W-1:0] a_pick;
  wire [  MULTS*DEC_TERM_W-1:0] a_pick_terms;

  genvar s, t;
  generate
    for (s = 0; s < MULTS; s = s + 1) begin : g_select
      localparam integer BASE = 4 * (s / 2);
      wire [1:0] index = s_index[2*s+:2];
      wire [4*DEC_SLOT_W-1:0] slots = a_dense[DEC_SLOT_W*BASE+:4*DEC_SLOT_W];
      wire [4*DEC_TERM_W-1:0] terms = s_a_terms[DEC_TERM_W*BASE+:4*DEC_TERM_W];
      wire [2*DEC_SLOT_W-1:0] slot_pair = index[1] ? slots[2*DEC_SLOT_W+:2*DEC_SLOT_W] :
          slots[0+:2*DEC_SLOT_W];
      wire [2*DEC_TERM_W-1:0] term_pair = index[1] ? terms[2*DEC_TERM_W+:2*DEC_TERM_W] :
          terms[0+:2*DEC_TERM_W];
      wire [DEC_SLOT_W-1:0] sparse_slot = index[0] ? slot_pair[DEC_SLOT_W+:DEC_SLOT_W] :
          slot_pair[0+:DEC_SLOT_W];
      wire [DEC_TERM_W-1:0] sparse_term = index[0] ? term_pair[DEC_TERM_W+:DEC_TERM_W] :
          term_pair[0+:DEC_TERM_W];

      assign a_pick[DEC_SLOT_W*s+:DEC_SLOT_W] = sparse ? sparse_slot : s_a[DEC_SLOT_W*s+:DEC_SLOT_W];
      assign a_pick_terms[DEC_TERM_W*s+:DEC_TERM_W] = sparse ? sparse_term :
          s_a_terms[DEC_TERM_W*s+:DEC_TERM_W];
    end
  endgenerate

  // Infinity and NaN terms of the group. FP4 and INT8 have neither.
  wire [MULTS-1:0] term_nan;
  wire [MULTS-1:0] term_pos_inf;
  wire [MULTS-1:0] term_neg_inf;

  generate
    for (t = 0; t < MULTS; t = t + 1) begin : g_special
      wire [DEC_TERM_W-1:0] a_term = a_pick_terms[DEC_TERM_W*t+:DEC_TERM_W];
      wire [DEC_TERM_W-1:0] b_term = term_of(s_b_terms, t);
      wire nan = a_term[DT_NAN] || b_term[DT_NAN] || (a_term[DT_INF] && b_term[DT_ZERO]) ||
          (a_term[DT_ZERO] && b_term[DT_INF]);
      wire infinite = (a_term[DT_INF] || b_term[DT_INF]) && !nan;
      wire negative = a_term[DT_SIGN] ^ b_term[DT_SIGN];

      assign term_nan[t] = fmt_float && nan;
      assign term_pos_inf[t] = fmt_float && infinite && !negative;
      assign term_neg_inf[t] = fmt_float && infinite && negative;
    end
  endgenerate

  wire [E8M0_W-1:0] a_scale0 = s_a_scales[0+:E8M0_W];
  wire [E8M0_W-1:0] b_scale0 = s_b_scales[0+:E8M0_W];
  wire [E8M0_W-1:0] a_scale1 = s_a_scales[E8M0_W+:E8M0_W];
  wire [E8M0_W-1:0] b_scale1 = s_b_scales[E8M0_W+:E8M0_W];
  wire scale0_nan = (a_scale0 == E8M0_NAN) || (b_scale0 == E8M0_NAN);
  wire scale1_nan = (a_scale1 == E8M0_NAN) || (b_scale1 == E8M0_NAN);

  // Special results. A sparse FP8 step has one group per half, and every
  // other step puts all of its specials into group 0.
  wire [MULTS-1:0] upper = {{HALF{1'b1}}, {(MULTS - HALF) {1'b0}}};
  wire [MULTS-1:0] in_group0 = fmt_split ? ~upper : {MULTS{1'b1}};
  wire [MULTS-1:0] in_group1 = (fmt_split && !fmt_fp4) ? upper : {MULTS{1'b0}};

  function [GS_SPC_W-1:0] special;
    input nan;
    input pos_inf;
    input neg_inf;
    begin
      special = (nan || (pos_inf && neg_inf)) ? SPC_NAN : pos_inf ? SPC_PINF :
          neg_inf ? SPC_NINF : SPC_FINITE;
    end
  endfunction

  wire [GS_SPC_W-1:0] spc0_next = fmt_int8 ? SPC_FINITE : special(
      scale0_nan || (|(term_nan & in_group0)),
      |(term_pos_inf & in_group0),
      |(term_neg_inf & in_group0)
  );
  wire [GS_SPC_W-1:0] spc1_next = !fmt_split ? SPC_FINITE : special(
      scale1_nan || (|(term_nan & in_group1)),
      |(term_pos_inf & in_group1),
      |(term_neg_inf & in_group1)
  );

  // Scales less their biases
  wire [SCALE_W-1:0] scale0_next = {2'b00, a_scale0} + {2'b00, b_scale0} - {1'b0, E8M0_ONE, 1'b0};
  wire [SCALE_W-1:0] scale1_next = {2'b00, a_scale1} + {2'b00, b_scale1} - {1'b0, E8M0_ONE, 1'b0};

  // Slots. The primary term of a slot is term s (INT8, FP8), the low nibble
  // term 2s (FP4) or term s/4 at the first slot of its quad (FP16, BF16). The
  // key is the product exponent in offset binary under a valid bit, so that an
  // unsigned maximum works and a term with a zero operand never wins.
  generate
    for (s = 0; s < MULTS; s = s + 1) begin : g_slot
      localparam integer HALF_INDEX = s / HALF;
      localparam integer QUAD_LEAD = ((s % 4 == 0) && (s + 3 < MULTS)) ? 1 : 0;
      localparam integer A_HIGH = (s % 4) / 2;
      localparam integer B_HIGH = (s % 4) % 2;
      wire [DEC_TERM_W-1:0] a_plain = a_pick_terms[DEC_TERM_W*s+:DEC_TERM_W];
      wire [DEC_TERM_W-1:0] b_plain = term_of(s_b_terms, s);
      wire [DEC_TERM_W-1:0] a_low = term_of(s_a_terms, 2 * s);
      wire [DEC_TERM_W-1:0] b_low = term_of(s_b_terms, 2 * s);
      wire [DEC_TERM_W-1:0] a_high = term_of(s_a_terms, 2 * s + 1);
      wire [DEC_TERM_W-1:0] b_high = term_of(s_b_terms, 2 * s + 1);
      wire [DEC_TERM_W-1:0] a_quad = term_of(s_a_terms, s / 4);
      wire [DEC_TERM_W-1:0] b_quad = term_of(s_b_terms, s / 4);
      wire [DEC_TERM_W-1:0] a_term = fmt_fp4 ? a_low : fmt_wide ? a_quad : a_plain;
      wire [DEC_TERM_W-1:0] b_term = fmt_fp4 ? b_low : fmt_wide ? b_quad : b_plain;
      wire in_use = fmt_int8 || fmt_fp8 || fmt_fp4 || (fmt_wide && QUAD_LEAD == 1);
      wire valid = in_use && !a_term[DT_ZERO] && !b_term[DT_ZERO];
      wire [PEXP_W-1:0] exp_sum = exp_of(a_term) + exp_of(b_term);
      wire high_valid = fmt_fp4 && !a_high[DT_ZERO] && !b_high[DT_ZERO];
      wire [NARROW_EXP_W-1:0] high_exp = a_high[DT_EXP+:NARROW_EXP_W] +
          b_high[DT_EXP+:NARROW_EXP_W];
      // BF16 leaves the last three multipliers of each quad alone
      wire slot_used = !(fmt_bf16 && QUAD_LEAD == 0);
      // An FP16 high part has three bits. The bits above them keep whatever
      // the previous format left, because loading the decoder's zeros there
      // on a format change would toggle them, and the multiplier masks them.
      wire a_top_used = slot_used && !(fmt_fp16 && A_HIGH == 1);
      wire b_top_used = slot_used && !(fmt_fp16 && B_HIGH == 1);

      always @(posedge clk) begin
        if (a_take[HALF_INDEX] && slot_used) begin
          a_reg[DEC_SLOT_W*s+:FP16_HIGH_W] <= a_pick[DEC_SLOT_W*s+:FP16_HIGH_W];
        end
      end

      always @(posedge clk) begin
        if (a_take[HALF_INDEX] && a_top_used) begin
          a_reg[DEC_SLOT_W*s+FP16_HIGH_W+:TOP_W] <= a_pick[DEC_SLOT_W*s+FP16_HIGH_W+:TOP_W];
        end
      end

      always @(posedge clk) begin
        if (b_load[HALF_INDEX] && slot_used) begin
          b_reg[DEC_SLOT_W*s+:FP16_HIGH_W] <= s_b[DEC_SLOT_W*s+:FP16_HIGH_W];
        end
      end

      always @(posedge clk) begin
        if (b_load[HALF_INDEX] && b_top_used) begin
          b_reg[DEC_SLOT_W*s+FP16_HIGH_W+:TOP_W] <= s_b[DEC_SLOT_W*s+FP16_HIGH_W+:TOP_W];
        end
      end

      always @(posedge clk) begin
        if (b_load[HALF_INDEX]) begin
          key_reg[s] <= valid ? {1'b1, ~exp_sum[PEXP_W-1], exp_sum[PEXP_W-2:0]} : {KEY_W{1'b0}};
          narrow_reg[s] <= high_valid ? {1'b1, high_exp} : {NARROW_W{1'b0}};
          sign_reg[s] <= a_term[DT_SIGN] ^ b_term[DT_SIGN];
          sign_odd_reg[s] <= a_high[DT_SIGN] ^ b_high[DT_SIGN];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (b_load != 2'b00) begin
      mode_reg <= mode_next;
    end
  end

  always @(posedge clk) begin
    if (b_load[0]) begin
      spc0_reg   <= spc0_next;
      scale0_reg <= scale0_next;
    end
  end

  always @(posedge clk) begin
    if (b_load[1]) begin
      spc1_reg   <= spc1_next;
      scale1_reg <= scale1_next;
    end
  end

  // Stage 1: multipliers. Each is 9x9 signed, so one array serves signed
  // INT8 and unsigned significands. On FP4 steps each slot carries two 2-bit
  // significands and their products are formed apart, already signed.
  wire [PROD_W-1:0] product[0:MULTS-1];
  wire [KEY_W-1:0] leaf[0:MULTS-1];
  wire [MULTS-1:0] live_sign;
  wire int8_mode = mode_reg[MODE_INT8];
  wire fp4_mode = mode_reg[MODE_FP4];
  wire split_mode = mode_reg[MODE_SPLIT];
  wire wide_mode = mode_reg[MODE_WIDE];
  wire fp16_mode = wide_mode && !mode_reg[MODE_BF16];

  generate
    for (s = 0; s < MULTS; s = s + 1) begin : g_mult
      localparam integer QUAD_LEAD = ((s % 4 == 0) && (s + 3 < MULTS)) ? 1 : 0;
      localparam integer A_HIGH = (s % 4) / 2;
      localparam integer B_HIGH = (s % 4) % 2;
      wire [DEC_SLOT_W-1:0] a_held = a_reg[DEC_SLOT_W*s+:DEC_SLOT_W];
      wire [DEC_SLOT_W-1:0] b_held = b_reg[DEC_SLOT_W*s+:DEC_SLOT_W];
      wire a_narrow = (A_HIGH == 1) && fp16_mode;
      wire b_narrow = (B_HIGH == 1) && fp16_mode;
      wire [DEC_SLOT_W-1:0] a = {
        a_held[DEC_SLOT_W-1:FP16_HIGH_W] & {TOP_W{!a_narrow}}, a_held[FP16_HIGH_W-1:0]
      };
      wire [DEC_SLOT_W-1:0] b = {
        b_held[DEC_SLOT_W-1:FP16_HIGH_W] & {TOP_W{!b_narrow}}, b_held[FP16_HIGH_W-1:0]
      };
      wire signed [DEC_SLOT_W:0] a_ext = $signed({int8_mode & a[DEC_SLOT_W-1], a});
      wire signed [DEC_SLOT_W:0] b_ext = $signed({int8_mode & b[DEC_SLOT_W-1], b});
      wire signed [PROD_W-1:0] full = a_ext * b_ext;
      wire [KEY_W-1:0] key = key_reg[s];
      wire [NARROW_W-1:0] narrow = narrow_reg[s];
      wire [3:0] low = a_held[1:0] * b_held[1:0];
      wire [3:0] high = a_held[5:4] * b_held[5:4];
      wire [FP4_PROD_W-1:0] low_signed = !key[KEY_W-1] ? {FP4_PROD_W{1'b0}} :
          sign_reg[s] ? -{1'b0, low} : {1'b0, low};
      wire [FP4_PROD_W-1:0] high_signed = !narrow[NARROW_W-1] ? {FP4_PROD_W{1'b0}} :
          sign_odd_reg[s] ? -{1'b0, high} : {1'b0, high};
      wire [KEY_W-1:0] narrow_key = !narrow[NARROW_W-1] ? {KEY_W{1'b0}} : {
        1'b1, ~narrow[NARROW_EXP_W-1], {(PEXP_W - NARROW_EXP_W - 1) {narrow[NARROW_EXP_W-1]}},
        narrow[NARROW_EXP_W-1:0]
      };
      wire [PROD_W-1:0] short_product = int8_mode ? $unsigned(
          full
      ) : fp4_mode ? {{(PROD_W - 2 * FP4_PROD_W) {1'b0}}, high_signed, low_signed} :
          {{(PROD_W - 8) {1'b0}}, full[7:0]};

      assign product[s] = $unsigned(full);
      assign leaf[s] = (fp4_mode && narrow_key > key) ? narrow_key : key;
      assign live_sign[s] = key[KEY_W-1] && sign_reg[s] && (mode_reg[MODE_FP8] || wide_mode);

      if (QUAD_LEAD == 1) begin : g_lead
        // The quad's partial products lo*lo, lo*hi, hi*lo and hi*hi weigh
        // 2^0, 2^8, 2^8 and 2^16. The outer two do not overlap.
        wire [15:0] lo_lo = product[s][15:0];
        wire [10:0] lo_hi = product[s+1][10:0];
        wire [10:0] hi_lo = product[s+2][10:0];
        wire [5:0] hi_hi = product[s+3][5:0];
        wire [WIDE_PROD_W-1:0] joined = {hi_hi, lo_lo} + {3'b000, lo_hi, 8'h00} +
            {3'b000, hi_lo, 8'h00};
        wire [WIDE_PROD_W-1:0] wide = mode_reg[MODE_BF16] ? {lo_lo, 6'b000000} : joined;

        always @(posedge clk) begin
          if (mult_load[s/HALF]) begin
            prod_reg[s] <= wide_mode ? wide[PROD_W-1:0] : short_product;
          end
        end

        always @(posedge clk) begin
          if (mult_load[s/HALF] && wide_mode) begin
            prod_top_reg[s/4] <= wide[WIDE_PROD_W-1:PROD_W];
          end
        end
      end else begin : g_rest
        always @(posedge clk) begin
          if (mult_load[s/HALF] && !wide_mode) begin
            prod_reg[s] <= short_product;
          end
        end
      end

      always @(posedge clk) begin
        if (mult_load[s/HALF]) begin
          prod_exp_reg[s] <= {~key[PEXP_W-1], key[PEXP_W-2:0]};
          prod_narrow_reg[s] <= narrow;
          prod_valid_reg[s] <= key[KEY_W-1];
          prod_sign_reg[s] <= sign_reg[s];
        end
      end
    end
  endgenerate

  // Largest exponent of each half
  wire [HALF*KEY_W-1:0] leaves0;
  wire [HALF*KEY_W-1:0] leaves1;
  wire [KEY_W-1:0] half_max0;
  wire [KEY_W-1:0] half_max1;

  generate
    for (s = 0; s < HALF; s = s + 1) begin : g_leaf
      assign leaves0[KEY_W*s+:KEY_W] = leaf[s];
      assign leaves1[KEY_W*s+:KEY_W] = leaf[HALF+s];
    end
  endgenerate

  tmx_max #(
      .ROWS (HALF),
      .WIDTH(KEY_W)
  ) u_max0 (
      .s_values(leaves0),
      .m_max   (half_max0)
  );

  tmx_max #(
      .ROWS (HALF),
      .WIDTH(KEY_W)
  ) u_max1 (
      .s_values(leaves1),
      .m_max   (half_max1)
  );

  wire [KEY_W-1:0] lane_max = (half_max1 > half_max0) ? half_max1 : half_max0;

  // Negative FP8, FP16 and BF16 products enter the tree inverted, and their
  // count is added at the end to complete the negation. Split steps count
  // each half for its own group.
  function [COUNT_W-1:0] count_ones;
    input [MULTS-1:0] bits;
    integer b;
    begin
      count_ones = {COUNT_W{1'b0}};
      for (b = 0; b < MULTS; b = b + 1) begin
        count_ones = count_ones + {{(COUNT_W - 1) {1'b0}}, bits[b]};
      end
    end
  endfunction

  wire [MULTS-1:0] lower_sign = live_sign & ~upper;
  wire [MULTS-1:0] upper_sign = live_sign & upper;

  always @(posedge clk) begin
    if (mult_load[0]) begin
      max0_reg <= split_mode ? half_max0 : lane_max;
      count_mult_reg <= count_ones(split_mode ? lower_sign : live_sign);
      spc0_mult_reg <= spc0_reg;
      scale0_mult_reg <= scale0_reg;
    end
  end

  always @(posedge clk) begin
    if (mult_load[1]) begin
      max1_reg <= split_mode ? half_max1 : lane_max;
      spc1_mult_reg <= spc1_reg;
      scale1_mult_reg <= scale1_reg;
    end
  end

  always @(posedge clk) begin
    if (mult_load[1] && split_mode) begin
      count1_mult_reg <= count_ones(upper_sign);
    end
  end

  always @(posedge clk) begin
    if (mult_load != 2'b00) begin
      mode_mult_reg <= mode_reg;
    end
  end

  // Stage 2: alignment. An FP8 product (up to 8 bits) is placed at the top of
  // the 16-bit window and shifted right by E minus its own exponent. A 16-bit
  // product (22 bits) is placed at the top of the 32-bit window, and the
  // window is split into a low half for tree half 0 and a signed high half
  // for tree half 1. FP4 products never fall below their window, so each pair
  // is aligned exactly, in units of 2^6, and added before the tree. INT8
  // products pass through unchanged.
  wire [PEXP_W-1:0] top0 = {~max0_reg[PEXP_W-1], max0_reg[PEXP_W-2:0]};
  wire [PEXP_W-1:0] top1 = {~max1_reg[PEXP_W-1], max1_reg[PEXP_W-2:0]};
  wire int8_align = mode_mult_reg[MODE_INT8];
  wire fp8_align = mode_mult_reg[MODE_FP8];
  wire fp4_align = mode_mult_reg[MODE_FP4];
  wire split_align = mode_mult_reg[MODE_SPLIT];
  wire wide_align = mode_mult_reg[MODE_WIDE];

  wire [PEXP_W-1:0] distance[0:MULTS-1];
  wire [LANE_SUM_W-1:0] short_row[0:MULTS-1];
  wire [LANE_SUM_W-1:0] low_row[0:HALF_ROWS-1];
  wire [LANE_SUM_W-1:0] high_row[0:HALF_ROWS-1];

  generate
    for (s = 0; s < MULTS; s = s + 1) begin : g_align
      localparam integer HALF_INDEX = s / HALF;
      wire [PEXP_W-1:0] top = (HALF_INDEX == 0) ? top0 : top1;
      wire [PROD_W-1:0] prod = prod_reg[s];
      wire negative = prod_sign_reg[s];

      // FP8
      wire far = |distance[s][PEXP_W-1:4];
      wire [SHORT_WINDOW-1:0] placed = {prod[7:0], 8'h00};
      wire [SHORT_WINDOW-1:0] magnitude = far ? {SHORT_WINDOW{1'b0}} : placed >> distance[s][3:0];
      wire [SHORT_WINDOW:0] fp8_value = {negative, magnitude ^ {SHORT_WINDOW{negative}}};

      // FP4 pair
      wire [FP4_SHIFT_W-1:0] high_distance = top[FP4_SHIFT_W-1:0] -
          prod_narrow_reg[s][FP4_SHIFT_W-1:0];
      wire signed [FP4_ALIGN_W-1:0] low_aligned = $signed(
          {prod[FP4_PROD_W-1:0], {FP4_LSB{1'b0}}}
      ) >>> distance[s][FP4_SHIFT_W-1:0];
      wire signed [FP4_ALIGN_W-1:0] high_aligned = $signed(
          {prod[2*FP4_PROD_W-1:FP4_PROD_W], {FP4_LSB{1'b0}}}
      ) >>> high_distance;
      wire [FP4_PAIR_W-1:0] pair = {low_aligned[FP4_ALIGN_W-1], low_aligned} +
          {high_aligned[FP4_ALIGN_W-1], high_aligned};

      assign distance[s] = top - prod_exp_reg[s];
      assign short_row[s] = int8_align ? (prod_valid_reg[s] ?
          {{(LANE_SUM_W - PROD_W) {prod[PROD_W-1]}}, prod[PROD_W-1:0]} : {LANE_SUM_W{1'b0}}) :
          fp8_align ? (prod_valid_reg[s] ?
          {{(LANE_SUM_W - SHORT_WINDOW - 1) {negative}}, fp8_value} : {LANE_SUM_W{1'b0}}) :
          fp4_align ? {{(LANE_SUM_W - FP4_PAIR_W - FP4_LSB) {pair[FP4_PAIR_W-1]}}, pair,
                       {FP4_LSB{1'b0}}} :
          {LANE_SUM_W{1'b0}};
    end

    // 16-bit terms, one per quad. Low halves are unsigned, so half 0 of the
    // tree never wraps and its two rows add up to the exact low sum.
    for (t = 0; t < HALF_ROWS; t = t + 1) begin : g_wide
      if (t < QUADS) begin : g_term
        localparam integer LEAD = 4 * t;
        wire [PEXP_W-1:0] wide_distance = distance[LEAD];
        wire far = |wide_distance[PEXP_W-1:5];
        wire [LONG_WINDOW-1:0] placed = {prod_top_reg[t], prod_reg[LEAD], 10'b0000000000};
        wire [LONG_WINDOW-1:0] magnitude = far ? {LONG_WINDOW{1'b0}} : placed >> wide_distance[4:0];
        wire negative = prod_sign_reg[LEAD];
        wire live = wide_align && prod_valid_reg[LEAD];
        wire [15:0] low_part = magnitude[15:0] ^ {16{negative}};
        wire [16:0] high_part = {negative, magnitude[31:16] ^ {16{negative}}};

        assign low_row[t] = live ? {{(LANE_SUM_W - 16) {1'b0}}, low_part} : {LANE_SUM_W{1'b0}};
        assign high_row[t] = live ? {{(LANE_SUM_W - 17) {negative}}, high_part} :
            {LANE_SUM_W{1'b0}};
      end else begin : g_none
        assign low_row[t]  = {LANE_SUM_W{1'b0}};
        assign high_row[t] = {LANE_SUM_W{1'b0}};
      end
    end
  endgenerate

  // Tree halves
  wire [HALF_ROWS*LANE_SUM_W-1:0] tree_in0;
  wire [HALF_ROWS*LANE_SUM_W-1:0] tree_in1;
  wire [2*LANE_SUM_W-1:0] tree_out0;
  wire [2*LANE_SUM_W-1:0] tree_out1;

  generate
    for (s = 0; s < HALF_ROWS; s = s + 1) begin : g_tree_in
      if (s < HALF) begin : g_used
        assign tree_in0[LANE_SUM_W*s+:LANE_SUM_W] = wide_align ? low_row[s] : short_row[s];
        assign tree_in1[LANE_SUM_W*s+:LANE_SUM_W] = wide_align ? high_row[s] : short_row[HALF+s];
      end else begin : g_pad
        assign tree_in0[LANE_SUM_W*s+:LANE_SUM_W] = low_row[s];
        assign tree_in1[LANE_SUM_W*s+:LANE_SUM_W] = high_row[s];
      end
    end
  endgenerate

  tmx_compress #(
      .ROWS_IN (HALF_ROWS),
      .ROWS_OUT(2),
      .WIDTH   (LANE_SUM_W)
  ) u_tree0 (
      .s_rows(tree_in0),
      .m_rows(tree_out0)
  );

  tmx_compress #(
      .ROWS_IN (HALF_ROWS),
      .ROWS_OUT(2),
      .WIDTH   (LANE_SUM_W)
  ) u_tree1 (
      .s_rows(tree_in1),
      .m_rows(tree_out1)
  );

  // Window exponents: the lowest window bit weighs 2^(E+2-W), and the scales,
  // less their biases, add to that.
  function [GS_EXP_W-1:0] window_exp;
    input [PEXP_W-1:0] top;
    input [SCALE_W-1:0] scale;
    input wide;
    begin
      window_exp = {{(GS_EXP_W - PEXP_W) {top[PEXP_W-1]}}, top} - (wide ? LONG_LSB : SHORT_LSB) +
          {{(GS_EXP_W - SCALE_W) {scale[SCALE_W-1]}}, scale};
    end
  endfunction

  wire exp0_live = max0_reg[KEY_W-1] && !int8_align && (spc0_mult_reg == SPC_FINITE);
  wire exp1_live = max1_reg[KEY_W-1] && split_align && (spc1_mult_reg == SPC_FINITE);

  always @(posedge clk) begin
    if (align_load[0]) begin
      mid_reg[0+:2*LANE_SUM_W] <= tree_out0;
      count_mid_reg <= count_mult_reg;
      exp0_mid_reg <= exp0_live ? window_exp(top0, scale0_mult_reg, wide_align) : {GS_EXP_W{1'b0}};
      spc0_mid_reg <= spc0_mult_reg;
    end
  end

  always @(posedge clk) begin
    if (align_load[1]) begin
      mid_reg[2*LANE_SUM_W+:2*LANE_SUM_W] <= tree_out1;
      exp1_mid_reg <= exp1_live ? window_exp(top1, scale1_mult_reg, 1'b0) : {GS_EXP_W{1'b0}};
      spc1_mid_reg <= spc1_mult_reg;
    end
  end

  always @(posedge clk) begin
    if (align_load[1] && split_align) begin
      count1_mid_reg <= count1_mult_reg;
    end
  end

  always @(posedge clk) begin
    if (align_load != 2'b00) begin
      mode_mid_reg <= mode_mult_reg;
    end
  end

  // Stage 3: join the halves. The high half of a 16-bit window is exact
  // modulo 2^20 and weighs 2^16, so its low 20 bits give the join modulo
  // 2^36. On split steps half 1 stays out of group 0.
  wire split_sum = mode_mid_reg[MODE_SPLIT];
  wire wide_sum = mode_mid_reg[MODE_WIDE];
  wire [LANE_SUM_W-1:0] low_a = mid_reg[0+:LANE_SUM_W];
  wire [LANE_SUM_W-1:0] low_b = mid_reg[LANE_SUM_W+:LANE_SUM_W];
  wire [LANE_SUM_W-1:0] high_a = mid_reg[2*LANE_SUM_W+:LANE_SUM_W];
  wire [LANE_SUM_W-1:0] high_b = mid_reg[3*LANE_SUM_W+:LANE_SUM_W];

  function [GS_MANT_W-1:0] high_join;
    input [LANE_SUM_W-1:0] row;
    input split;
    input wide;
    begin
      if (split) begin
        high_join = {GS_MANT_W{1'b0}};
      end else if (wide) begin
        high_join = {row[HIGH_JOIN_W-1:0], 16'h0000};
      end else begin
        high_join = {{(GS_MANT_W - LANE_SUM_W) {1'b0}}, row};
      end
    end
  endfunction

  wire [4*GS_MANT_W-1:0] join_in = {
    high_join(high_b, split_sum, wide_sum),
    high_join(high_a, split_sum, wide_sum),
    {(GS_MANT_W - LANE_SUM_W) {1'b0}},
    low_b,
    {(GS_MANT_W - LANE_SUM_W) {1'b0}},
    low_a
  };
  wire [2*GS_MANT_W-1:0] join_out;

  tmx_compress #(
      .ROWS_IN (4),
      .ROWS_OUT(2),
      .WIDTH   (GS_MANT_W)
  ) u_join (
      .s_rows(join_in),
      .m_rows(join_out)
  );

  wire [GS_MANT_W-1:0] join_x = join_out[0+:GS_MANT_W];
  wire [GS_MANT_W-1:0] join_y = join_out[GS_MANT_W+:GS_MANT_W];
  wire [GS_MANT_W-1:0] join_z = {{(GS_MANT_W - COUNT_W) {1'b0}}, count_mid_reg};
  wire [GS_MANT_W-1:0] carry_x = join_x ^ join_y ^ join_z;
  wire [GS_MANT_W-1:0] carry_y = {
    (join_x[GS_MANT_W-2:0] & join_y[GS_MANT_W-2:0]) |
        (join_x[GS_MANT_W-2:0] & join_z[GS_MANT_W-2:0]) |
        (join_y[GS_MANT_W-2:0] & join_z[GS_MANT_W-2:0]),
    1'b0
  };
  wire [GS_MANT_W-1:0] total = carry_x + carry_y;
  wire [SUM1_W-1:0] total1 = high_a + high_b + {{(SUM1_W - COUNT_W) {1'b0}}, count1_mid_reg};

  always @(posedge clk) begin
    if (sum_load[0]) begin
      sum0_reg <= wide_sum ? total :
          {{(GS_MANT_W - LANE_SUM_W) {total[LANE_SUM_W-1]}}, total[LANE_SUM_W-1:0]};
      exp0_reg <= exp0_mid_reg;
      spc0_reg_out <= spc0_mid_reg;
    end
  end

  always @(posedge clk) begin
    if (sum_load[1] && split_sum) begin
      sum1_reg <= total1;
      exp1_reg <= exp1_mid_reg;
      spc1_reg_out <= spc1_mid_reg;
    end
  end

  always @(posedge clk) begin
    if (sum_load != 2'b00) begin
      split_reg <= split_sum;
    end
  end

  // Special results carry a zero mantissa and exponent. Slot 1 is an exact
  // zero on steps that are not split.
  wire finite0 = (spc0_reg_out == SPC_FINITE);
  wire finite1 = (spc1_reg_out == SPC_FINITE);

  assign m_gs[GS_MANT+:GS_MANT_W] = finite0 ? sum0_reg : {GS_MANT_W{1'b0}};
  assign m_gs[GS_EXP+:GS_EXP_W] = exp0_reg;
  assign m_gs[GS_SPC+:GS_SPC_W] = spc0_reg_out;
  assign m_gs[GS_W+GS_MANT+:GS_MANT_W] = (split_reg && finite1) ?
      {{(GS_MANT_W - SUM1_W) {sum1_reg[SUM1_W-1]}}, sum1_reg} : {GS_MANT_W{1'b0}};
  assign m_gs[GS_W+GS_EXP+:GS_EXP_W] = split_reg ? exp1_reg : {GS_EXP_W{1'b0}};
  assign m_gs[GS_W+GS_SPC+:GS_SPC_W] = split_reg ? spc1_reg_out : SPC_FINITE;

endmodule
