// Every multiplier of a lane against the specification's INT8 product of
// the operand bytes that its slot registers hold, in any state of the lane
module tmx_lane_mult (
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
    s_b_scales
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;
  parameter integer MULTS = 32;

  `include "tmx_defs.vh"

  localparam integer PROD_W = 2 * (DEC_SLOT_W + 1);
  localparam [5:0] MODE_INT8 = 6'b000001;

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
  input wire [2*MULTS-1:0] s_index;
  input wire [2*MULTS*DEC_TERM_W-1:0] s_a_terms;
  input wire [2*MULTS*DEC_TERM_W-1:0] s_b_terms;
  input wire [DEC_GRP*E8M0_W-1:0] s_a_scales;
  input wire [DEC_GRP*E8M0_W-1:0] s_b_scales;

  wire [GS_LANE_W-1:0] lane_gs;
  wire [GS_LANE_W-1:0] unused_gs;

  tmx_lane #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .MULTS (MULTS)
  ) u_lane (
      .clk       (clk),
      .a_load    (a_load),
      .b_load    (b_load),
      .mult_load (mult_load),
      .align_load(align_load),
      .sum_load  (sum_load),
      .s_fmt_a   (s_fmt_a),
      .s_sparse  (s_sparse),
      .s_a       (s_a),
      .s_a_high  (s_a_high),
      .s_b       (s_b),
      .s_index   (s_index),
      .s_a_terms (s_a_terms),
      .s_b_terms (s_b_terms),
      .s_a_scales(s_a_scales),
      .s_b_scales(s_b_scales),
      .m_gs      (lane_gs)
  );

  tmx_lane_spec #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .MULTS (MULTS)
  ) u_spec (
      .fmt_a       (FMT_INT8),
      .fmt_b       (FMT_INT8),
      .sparse      (1'b0),
      .a_bytes     (u_lane.a_reg),
      .a_high_bytes({(8 * MULTS) {1'b0}}),
      .b_bytes     (u_lane.b_reg),
      .index       ({(2 * MULTS) {1'b0}}),
      .a_scales    ({2{E8M0_ONE}}),
      .b_scales    ({2{E8M0_ONE}}),
      .gs          (unused_gs)
  );

  wire int8_mode = (u_lane.mode_reg == MODE_INT8);

  genvar s;
  generate
    for (s = 0; s < MULTS; s = s + 1) begin : g_slot
      wire [PROD_W-1:0] lane_product = u_lane.g_mult[s].full;
      wire [PROD_W-1:0] spec_product = PROD_W'(u_spec.int8_product[s]);

      a_product :
      assert property (@(posedge clk) !int8_mode || lane_product == spec_product);
    end
  endgenerate

endmodule
