// Group sums of a lane against the specification's, and the operand pairs
// that a lane harness may offer
module tmx_lane_sum_check (
    clk,
    rst_n,
    fmt_a,
    fmt_b,
    expected,
    lane_gs,
    out_valid,
    out_live,
    pair_legal
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;
  // Cycles from the specification's sums to the lane's
  parameter integer DELAY = 4;
  // Operand pairs: bit 0 INT8, 1 FP8 and MXFP8, 2 FP4 and MXFP4, 3 FP16 and BF16
  parameter integer FORMATS = 7;

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [FMT_W-1:0] fmt_a;
  input wire [FMT_W-1:0] fmt_b;
  input wire [GS_LANE_W-1:0] expected;
  input wire [GS_LANE_W-1:0] lane_gs;
  input wire out_valid;
  input wire [1:0] out_live;
  output wire pair_legal;

  // Operand pairs of the interface specification, within FORMATS
  function automatic logic pair_ok(input logic [FMT_W-1:0] a, input logic [FMT_W-1:0] b);
    logic plain_fp8_a = (a == FMT_E4M3) || (a == FMT_E5M2);
    logic plain_fp8_b = (b == FMT_E4M3) || (b == FMT_E5M2);
    logic mx_fp8_a = (a == FMT_MXE4M3) || (a == FMT_MXE5M2);
    logic mx_fp8_b = (b == FMT_MXE4M3) || (b == FMT_MXE5M2);
    return (FORMATS[0] && a == FMT_INT8 && b == FMT_INT8) ||
        (FORMATS[1] && ((plain_fp8_a && plain_fp8_b) || (mx_fp8_a && mx_fp8_b))) ||
        (FORMATS[2] && ((a == FMT_FP4 && b == FMT_FP4) || (a == FMT_MXFP4 && b == FMT_MXFP4))) ||
        (FORMATS[3] && ((a == FMT_FP16 && b == FMT_FP16) || (a == FMT_BF16 && b == FMT_BF16)));
  endfunction

  assign pair_legal = pair_ok(fmt_a, fmt_b);

  // Specification's sums, delayed to the lane output
  reg [GS_LANE_W-1:0] expect_reg[0:DELAY-1];

  always @(posedge clk) begin
    expect_reg[0] <= expected;
    for (int k = 1; k < DELAY; k++) expect_reg[k] <= expect_reg[k-1];
  end

  wire [GS_W-1:0] lane_group0 = lane_gs[0+:GS_W];
  wire [GS_W-1:0] lane_group1 = lane_gs[GS_W+:GS_W];
  wire [GS_W-1:0] spec_group0 = expect_reg[DELAY-1][0+:GS_W];
  wire [GS_W-1:0] spec_group1 = expect_reg[DELAY-1][GS_W+:GS_W];

  a_group0_spec :
  assert property (@(posedge clk) !(out_valid && out_live[0]) || (lane_group0 == spec_group0));

  a_group1_spec :
  assert property (@(posedge clk) !(out_valid && out_live[1]) || (lane_group1 == spec_group1));

`ifdef FORMAL
  logic formal_started = 1'b0;
  always @(posedge clk) formal_started <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk) formal_started || !rst_n);

  c_group0_checked :
  cover property (@(posedge clk) out_valid && out_live[0] && spec_group0[GS_MANT+:GS_MANT_W] != '0);

  c_group1_checked :
  cover property (@(posedge clk) out_valid && out_live[1] && spec_group1[GS_MANT+:GS_MANT_W] != '0);
`endif

endmodule
