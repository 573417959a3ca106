// A lane of MULTS multipliers fed as tmx_array feeds it, checked against the
// specification's group sums of the raw operand bytes. With FREE_CONTROL = 0
// every cycle is a new A-load step with both halves live, so the lane state
// depends only on the last ARRAY_LAT steps. With FREE_CONTROL = 1 bubbles,
// sweeps that hold A, half-skips and idle junk are free as well. FORMATS
// limits the operand pairs: bit 0 INT8, 1 FP8 and MXFP8, 2 FP4 and MXFP4,
// 3 FP16 and BF16. SPARSE = 1 lets an INT8 or plain FP8 sweep be 2:4 sparse,
// with 2*MULTS A bytes (in_a, then in_a_high) and an index per B byte.
module tmx_lane_check (
    clk,
    rst_n,
    in_valid,
    in_aload,
    in_live,
    in_sparse,
    in_fmt_a,
    in_fmt_b,
    in_a,
    in_a_high,
    in_b,
    in_index,
    in_a_scales,
    in_b_scales,
    in_junk_a,
    in_junk_b,
    in_junk_fmt
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;
  parameter integer MULTS = 2;
  parameter integer FREE_CONTROL = 1;
  parameter integer FORMATS = 7;
  parameter integer SPARSE = 0;

  `include "tmx_defs.vh"

  localparam integer RAW_W = 8 * MULTS;
  localparam integer SLOTS_W = MULTS * DEC_SLOT_W;
  localparam integer TERMS_W = 2 * MULTS * DEC_TERM_W;
  localparam integer SCALES_W = 2 * E8M0_W;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_aload;
  input wire [1:0] in_live;
  input wire in_sparse;
  input wire [FMT_W-1:0] in_fmt_a;
  input wire [FMT_W-1:0] in_fmt_b;
  input wire [RAW_W-1:0] in_a;
  input wire [RAW_W-1:0] in_a_high;
  input wire [RAW_W-1:0] in_b;
  input wire [2*MULTS-1:0] in_index;
  input wire [SCALES_W-1:0] in_a_scales;
  input wire [SCALES_W-1:0] in_b_scales;
  input wire [SLOTS_W+TERMS_W-1:0] in_junk_a;
  input wire [SLOTS_W+TERMS_W-1:0] in_junk_b;
  input wire [FMT_W-1:0] in_junk_fmt;

  // Step as the array presents it
  wire step_valid = (FREE_CONTROL == 0) ? 1'b1 : in_valid;
  wire step_aload = (FREE_CONTROL == 0) ? 1'b1 : in_aload;
  wire [1:0] step_live = (FREE_CONTROL == 0) ? 2'b11 : in_live;

  // A row of the sweep, held like the decoded rows of tmx_unpack
  reg have_a_reg;
  reg [RAW_W-1:0] a_row_reg;
  reg [RAW_W-1:0] a_high_reg;
  reg [SCALES_W-1:0] a_scales_reg;
  reg [FMT_W-1:0] fmt_a_reg;
  reg [FMT_W-1:0] fmt_b_reg;
  reg sparse_reg;
  reg [1:0] a_pend_reg;

  wire new_sweep = step_valid && step_aload;
  wire [FMT_W-1:0] fmt_a = new_sweep ? in_fmt_a : fmt_a_reg;
  wire [FMT_W-1:0] fmt_b = new_sweep ? in_fmt_b : fmt_b_reg;
  wire [RAW_W-1:0] a_row = new_sweep ? in_a : a_row_reg;
  wire [RAW_W-1:0] a_high = new_sweep ? in_a_high : a_high_reg;
  wire [SCALES_W-1:0] a_scales = new_sweep ? in_a_scales : a_scales_reg;
  wire sparse = (SPARSE != 0) && (new_sweep ? in_sparse : sparse_reg);
  wire fp4 = (fmt_a == FMT_FP4) || (fmt_a == FMT_MXFP4);
  wire fp8 = (fmt_a == FMT_E4M3) || (fmt_a == FMT_E5M2);
  wire split = fp4 || (sparse && fp8);
  wire [1:0] live = {2{step_valid}} & (split ? step_live : {2{step_live[0]}});
  wire [1:0] a_load = live & ({2{step_aload}} | a_pend_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      have_a_reg <= 1'b0;
      a_pend_reg <= 2'b11;
    end else if (step_valid) begin
      have_a_reg <= have_a_reg || step_aload;
      a_pend_reg <= (a_pend_reg | {2{step_aload}}) & ~a_load;
    end
  end

  always @(posedge clk) begin
    if (new_sweep) begin
      a_row_reg <= in_a;
      a_high_reg <= in_a_high;
      a_scales_reg <= in_a_scales;
      fmt_a_reg <= in_fmt_a;
      fmt_b_reg <= in_fmt_b;
      sparse_reg <= in_sparse;
    end
  end

  // Decoded operands, or junk when no step is offered
  wire [ SLOTS_W-1:0] a_slots;
  wire [ SLOTS_W-1:0] b_slots;
  wire [ TERMS_W-1:0] a_terms;
  wire [ TERMS_W-1:0] b_terms;
  wire [SCALES_W-1:0] a_lane_scales;
  wire [SCALES_W-1:0] b_lane_scales;

  tmx_lane_decode #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .MULTS (MULTS),
      .B_SIDE(0)
  ) u_decode_a (
      .fmt     (fmt_a),
      .bytes   (a_row),
      .scales  (a_scales),
      .m_slots (a_slots),
      .m_terms (a_terms),
      .m_scales(a_lane_scales)
  );

  // Upper A bytes of a sparse row, terms MULTS to 2*MULTS-1 of the lane
  wire [ SLOTS_W-1:0] high_slots;
  wire [ TERMS_W-1:0] high_terms;
  wire [SCALES_W-1:0] unused_high_scales;

  tmx_lane_decode #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .MULTS (MULTS),
      .B_SIDE(0)
  ) u_decode_a_high (
      .fmt     (fmt_a),
      .bytes   (a_high),
      .scales  (a_scales),
      .m_slots (high_slots),
      .m_terms (high_terms),
      .m_scales(unused_high_scales)
  );

  wire [TERMS_W-1:0] lane_a_terms = sparse ?
      {high_terms[0+:TERMS_W/2], a_terms[0+:TERMS_W/2]} : a_terms;

  tmx_lane_decode #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .MULTS (MULTS),
      .B_SIDE(1)
  ) u_decode_b (
      .fmt     (fmt_b),
      .bytes   (in_b),
      .scales  (in_b_scales),
      .m_slots (b_slots),
      .m_terms (b_terms),
      .m_scales(b_lane_scales)
  );

  // Lane, with the stage enables of tmx_array
  reg [ARRAY_LAT-1:0] valid_reg;
  reg [1:0] live_reg[0:ARRAY_LAT-1];
  wire [GS_LANE_W-1:0] expected;
  wire [GS_LANE_W-1:0] lane_gs;

  tmx_lane #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .MULTS (MULTS)
  ) u_lane (
      .clk       (clk),
      .a_load    (a_load),
      .b_load    (live),
      .mult_load ({2{valid_reg[0]}} & live_reg[0]),
      .align_load({2{valid_reg[1]}} & live_reg[1]),
      .sum_load  ({2{valid_reg[2]}} & live_reg[2]),
      .s_fmt_a   (step_valid ? fmt_a : in_junk_fmt),
      .s_sparse  (step_valid ? sparse : in_junk_fmt[0]),
      .s_a       (step_valid ? a_slots : in_junk_a[0+:SLOTS_W]),
      .s_a_high  (step_valid ? high_slots : in_junk_b[0+:SLOTS_W]),
      .s_b       (step_valid ? b_slots : in_junk_b[0+:SLOTS_W]),
      .s_index   (step_valid ? in_index : in_junk_a[SLOTS_W+:2*MULTS]),
      .s_a_terms (step_valid ? lane_a_terms : in_junk_a[SLOTS_W+:TERMS_W]),
      .s_b_terms (step_valid ? b_terms : in_junk_b[SLOTS_W+:TERMS_W]),
      .s_a_scales(step_valid ? a_lane_scales : in_junk_a[0+:SCALES_W]),
      .s_b_scales(step_valid ? b_lane_scales : in_junk_b[0+:SCALES_W]),
      .m_gs      (lane_gs)
  );

  tmx_lane_spec #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .MULTS (MULTS)
  ) u_spec (
      .fmt_a       (fmt_a),
      .fmt_b       (fmt_b),
      .sparse      (sparse),
      .a_bytes     (a_row),
      .a_high_bytes(a_high),
      .b_bytes     (in_b),
      .index       (in_index),
      .a_scales    (a_scales),
      .b_scales    (in_b_scales),
      .gs          (expected)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= '0;
    end else begin
      valid_reg <= {valid_reg[ARRAY_LAT-2:0], step_valid};
    end
  end

  always @(posedge clk) begin
    live_reg[0] <= live;
    for (int k = 1; k < ARRAY_LAT; k++) live_reg[k] <= live_reg[k-1];
  end

  // Group sums and legal steps
  wire pair_legal;

  tmx_lane_sum_check #(
      .LANES  (LANES),
      .SPM_KB (SPM_KB),
      .DELAY  (ARRAY_LAT),
      .FORMATS(FORMATS)
  ) u_sums (
      .clk       (clk),
      .rst_n     (rst_n),
      .fmt_a     (fmt_a),
      .fmt_b     (fmt_b),
      .expected  (expected),
      .lane_gs   (lane_gs),
      .out_valid (rst_n && valid_reg[ARRAY_LAT-1]),
      .out_live  (live_reg[ARRAY_LAT-1]),
      .pair_legal(pair_legal)
  );

  wire sparse_legal = !sparse || (fmt_a == FMT_INT8) || fp8;
  wire step_ok = !step_valid || ((step_aload || have_a_reg) && pair_legal && sparse_legal);

  a_step_legal :
  assume property (@(posedge clk) !rst_n || step_ok);

endmodule
