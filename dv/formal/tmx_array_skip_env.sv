// tmx_array with every input free and its outputs left open, so that only
// the step control that the bound skip check reads stays in the proof
module tmx_array_skip_env (
    clk,
    rst_n,
    flush,
    test_en,
    lane_en,
    s_dec_valid,
    s_dec_aload,
    s_dec_rows,
    s_dec_cols,
    s_dec_tag
);

  parameter integer LANES = 1;
  parameter integer SPM_KB = 16;
  parameter integer MULTS = 32;

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire test_en;
  input wire [NLANE-1:0] lane_en;
  input wire s_dec_valid;
  input wire s_dec_aload;
  input wire [LANES*DROW_W-1:0] s_dec_rows;
  input wire [LANES*DROW_W-1:0] s_dec_cols;
  input wire [TAG_W-1:0] s_dec_tag;

  tmx_array #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .MULTS (MULTS)
  ) u_array (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .test_en    (test_en),
      .lane_en    (lane_en),
      .s_dec_valid(s_dec_valid),
      .s_dec_aload(s_dec_aload),
      .s_dec_rows (s_dec_rows),
      .s_dec_cols (s_dec_cols),
      .s_dec_tag  (s_dec_tag),
      .m_gs_valid (),
      .m_gs_tag   (),
      .m_gs_data  (),
      .skip_valid (),
      .skip_count ()
  );

endmodule
