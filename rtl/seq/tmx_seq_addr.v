// Address generator of the load walker. It keeps the base, row and running
// addresses of every operand, the prior C and the outputs, and moves them on
// when the walker leaves a chunk, a block column, a block row or a batch entry.
module tmx_seq_addr #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    job_start,
    record_take,
    s_job_data,
    in_fp4,
    in_wide,
    in_trans,
    in_plain_b,
    fp4,
    esize_sh,
    out_mxfp4,
    c16,
    chunk_done,
    c_is_last,
    bj_is_last,
    bi_is_last,
    batch_is_last,
    a_addr,
    a_base,
    a_stride,
    b_addr,
    b_stride,
    c_addr,
    c_stride,
    d_addr,
    d_stride,
    p_addr,
    sa_addr,
    sa_base,
    sa_stride,
    sb_addr,
    sb_stride,
    sd_addr,
    sd_stride
);

  `include "tmx_defs.vh"

  localparam integer CHUNK_SH = $clog2(CHUNK_BYTES);
  localparam integer MX_SH = 5;  // 32 elements per MX block
  localparam integer PARAM_BYTES = 16 * BLK;
  localparam integer SCL_CHUNK = CHUNK_BYTES / 32;

  localparam [AXI_AW-1:0] CHUNK_STEP = {{(AXI_AW - 32) {1'b0}}, CHUNK_BYTES[31:0]};
  localparam [AXI_AW-1:0] PARAM_STEP = {{(AXI_AW - 32) {1'b0}}, PARAM_BYTES[31:0]};
  localparam [AXI_AW-1:0] BLK_STEP = {{(AXI_AW - 32) {1'b0}}, BLK[31:0]};
  localparam [AXI_AW-1:0] BLK_HALF = BLK_STEP >> 1;
  localparam [AXI_AW-1:0] SOUT_STEP = {{(AXI_AW - 32) {1'b0}}, SOUT_BYTES[31:0]};
  localparam [AXI_AW-1:0] SCL_STEP8 = {{(AXI_AW - 32) {1'b0}}, SCL_CHUNK[31:0]};

  input wire clk;
  input wire job_start;
  input wire record_take;
  input wire [JOBD_W-1:0] s_job_data;
  input wire in_fp4;
  input wire in_wide;
  input wire in_trans;
  input wire in_plain_b;
  input wire fp4;
  input wire [1:0] esize_sh;
  input wire out_mxfp4;
  input wire c16;

  input wire chunk_done;
  input wire c_is_last;
  input wire bj_is_last;
  input wire bi_is_last;
  input wire batch_is_last;

  output wire [AXI_AW-1:0] a_addr;
  output wire [AXI_AW-1:0] a_base;
  output wire [31:0] a_stride;
  output wire [AXI_AW-1:0] b_addr;
  output wire [31:0] b_stride;
  output wire [AXI_AW-1:0] c_addr;
  output wire [31:0] c_stride;
  output wire [AXI_AW-1:0] d_addr;
  output wire [31:0] d_stride;
  output wire [AXI_AW-1:0] p_addr;
  output wire [AXI_AW-1:0] sa_addr;
  output wire [AXI_AW-1:0] sa_base;
  output wire [31:0] sa_stride;
  output wire [AXI_AW-1:0] sb_addr;
  output wire [31:0] sb_stride;
  output wire [AXI_AW-1:0] sd_addr;
  output wire [31:0] sd_stride;

  // Chunk and block column steps of B and its scales. Plain keys (ATTN_QK)
  // are a Bt array with BLK*b_stride between block columns, and a K x N
  // operand moves by a chunk of rows and by a block of columns.
  wire [31:0] in_b_stride = s_job_data[J_B_STRIDE+:32];
  wire [31:0] in_sb_stride = s_job_data[J_SB_STRIDE+:32];
  wire [AXI_AW-1:0] in_b_stride_ext = {{(AXI_AW - 32) {1'b0}}, in_b_stride};
  wire [AXI_AW-1:0] in_sb_stride_ext = {{(AXI_AW - 32) {1'b0}}, in_sb_stride};
  wire [AXI_AW-1:0] in_trans_chunk = in_fp4 ? (in_b_stride_ext << (CHUNK_SH + 1)) :
      in_wide ? (in_b_stride_ext << (CHUNK_SH - 1)) : (in_b_stride_ext << CHUNK_SH);
  wire [AXI_AW-1:0] in_trans_blk = in_fp4 ? BLK_HALF : in_wide ? (BLK_STEP << 1) : BLK_STEP;
  wire [AXI_AW-1:0] in_trans_schunk = in_fp4 ? (in_sb_stride_ext << (CHUNK_SH + 1 - MX_SH)) :
      (in_sb_stride_ext << (CHUNK_SH - MX_SH));
  wire [AXI_AW-1:0] in_b_chunk_step = in_trans ? in_trans_chunk : in_plain_b ? CHUNK_STEP :
      {{(AXI_AW - 32) {1'b0}}, s_job_data[J_B_CHKSTR+:32]};
  wire [AXI_AW-1:0] in_b_blk_step = in_trans ? in_trans_blk : in_plain_b ? (in_b_stride_ext << BLK_W) :
      {{(AXI_AW - 32) {1'b0}}, s_job_data[J_B_BLKSTR+:32]};
  wire [AXI_AW-1:0] in_sb_chunk_step = in_trans ? in_trans_schunk :
      {{(AXI_AW - 32) {1'b0}}, s_job_data[J_SB_CHKSTR+:32]};
  wire [AXI_AW-1:0] in_sb_blk_step = in_trans ? BLK_STEP :
      {{(AXI_AW - 32) {1'b0}}, s_job_data[J_SB_BLKSTR+:32]};

  reg [31:0] a_stride_reg;
  reg [31:0] b_stride_reg;
  reg [31:0] c_stride_reg;
  reg [31:0] d_stride_reg;
  reg [31:0] sa_stride_reg;
  reg [31:0] sb_stride_reg;
  reg [31:0] sd_stride_reg;
  reg [AXI_AW-1:0] b_blk_step_reg;
  reg [AXI_AW-1:0] b_chunk_step_reg;
  reg [AXI_AW-1:0] sb_blk_step_reg;
  reg [AXI_AW-1:0] sb_chunk_step_reg;
  reg [31:0] a_bstr_reg;
  reg [31:0] b_bstr_reg;
  reg [31:0] d_bstr_reg;
  reg [31:0] sa_bstr_reg;
  reg [31:0] sb_bstr_reg;
  reg [31:0] sd_bstr_reg;

  reg [AXI_AW-1:0] a_base_reg;
  reg [AXI_AW-1:0] b_base_reg;
  reg [AXI_AW-1:0] d_base_reg;
  reg [AXI_AW-1:0] p_base_reg;
  reg [AXI_AW-1:0] sa_base_reg;
  reg [AXI_AW-1:0] sb_base_reg;
  reg [AXI_AW-1:0] sd_base_reg;

  reg [AXI_AW-1:0] a_row_reg;
  reg [AXI_AW-1:0] a_addr_reg;
  reg [AXI_AW-1:0] b_blk_reg;
  reg [AXI_AW-1:0] b_addr_reg;
  reg [AXI_AW-1:0] d_row_reg;
  reg [AXI_AW-1:0] d_addr_reg;
  reg [AXI_AW-1:0] p_addr_reg;
  reg [AXI_AW-1:0] c_row_reg;
  reg [AXI_AW-1:0] c_addr_reg;
  reg [AXI_AW-1:0] sa_row_reg;
  reg [AXI_AW-1:0] sa_addr_reg;
  reg [AXI_AW-1:0] sb_blk_reg;
  reg [AXI_AW-1:0] sb_addr_reg;
  reg [AXI_AW-1:0] sd_row_reg;
  reg [AXI_AW-1:0] sd_addr_reg;

  // Steps
  wire [AXI_AW-1:0] a_block_step = {{(AXI_AW - 32) {1'b0}}, a_stride_reg} << BLK_W;
  wire [AXI_AW-1:0] d_block_step = {{(AXI_AW - 32) {1'b0}}, d_stride_reg} << BLK_W;
  wire [AXI_AW-1:0] c_block_step = {{(AXI_AW - 32) {1'b0}}, c_stride_reg} << BLK_W;
  wire [AXI_AW-1:0] sa_block_step = {{(AXI_AW - 32) {1'b0}}, sa_stride_reg} << BLK_W;
  wire [AXI_AW-1:0] sd_block_step = {{(AXI_AW - 32) {1'b0}}, sd_stride_reg} << BLK_W;
  wire [AXI_AW-1:0] a_row_next = a_row_reg + a_block_step;
  wire [AXI_AW-1:0] d_row_next = d_row_reg + d_block_step;
  wire [AXI_AW-1:0] c_row_next = c_row_reg + c_block_step;
  wire [AXI_AW-1:0] sa_row_next = sa_row_reg + sa_block_step;
  wire [AXI_AW-1:0] sd_row_next = sd_row_reg + sd_block_step;
  wire [AXI_AW-1:0] b_blk_next = b_blk_reg + b_blk_step_reg;
  wire [AXI_AW-1:0] sb_blk_next = sb_blk_reg + sb_blk_step_reg;
  wire [AXI_AW-1:0] a_batch_next = a_base_reg + {{(AXI_AW - 32) {1'b0}}, a_bstr_reg};
  wire [AXI_AW-1:0] b_batch_next = b_base_reg + {{(AXI_AW - 32) {1'b0}}, b_bstr_reg};
  wire [AXI_AW-1:0] d_batch_next = d_base_reg + {{(AXI_AW - 32) {1'b0}}, d_bstr_reg};
  wire [AXI_AW-1:0] sa_batch_next = sa_base_reg + {{(AXI_AW - 32) {1'b0}}, sa_bstr_reg};
  wire [AXI_AW-1:0] sb_batch_next = sb_base_reg + {{(AXI_AW - 32) {1'b0}}, sb_bstr_reg};
  wire [AXI_AW-1:0] sd_batch_next = sd_base_reg + {{(AXI_AW - 32) {1'b0}}, sd_bstr_reg};
  wire [AXI_AW-1:0] d_col_step = out_mxfp4 ? (BLK_STEP >> 1) : (BLK_STEP << esize_sh);
  wire [AXI_AW-1:0] c_col_step = c16 ? (BLK_STEP << 1) : (BLK_STEP << 2);
  wire [AXI_AW-1:0] sa_chunk_step = fp4 ? (SCL_STEP8 << 1) : SCL_STEP8;

  // The record fields load at every job start and again when an early job
  // is taken the second time
  always @(posedge clk) begin
    if (job_start || record_take) begin
      sa_stride_reg <= s_job_data[J_SA_STRIDE+:32];
      sb_stride_reg <= in_sb_stride;
      sb_blk_step_reg <= in_sb_blk_step;
      sb_chunk_step_reg <= in_sb_chunk_step;
      sd_stride_reg <= s_job_data[J_SD_STRIDE+:32];
      sa_bstr_reg <= s_job_data[J_SA_BSTR+:32];
      sb_bstr_reg <= s_job_data[J_SB_BSTR+:32];
      sd_bstr_reg <= s_job_data[J_SD_BSTR+:32];
      sa_base_reg <= s_job_data[J_SA_ADDR+:AXI_AW];
      sb_base_reg <= s_job_data[J_SB_ADDR+:AXI_AW];
      sd_base_reg <= s_job_data[J_SD_ADDR+:AXI_AW];
      sa_row_reg <= s_job_data[J_SA_ADDR+:AXI_AW];
      sa_addr_reg <= s_job_data[J_SA_ADDR+:AXI_AW];
      sb_blk_reg <= s_job_data[J_SB_ADDR+:AXI_AW];
      sb_addr_reg <= s_job_data[J_SB_ADDR+:AXI_AW];
      sd_row_reg <= s_job_data[J_SD_ADDR+:AXI_AW];
      sd_addr_reg <= s_job_data[J_SD_ADDR+:AXI_AW];

      if (job_start) begin
        a_stride_reg <= s_job_data[J_A_STRIDE+:32];
        b_stride_reg <= in_b_stride;
        d_stride_reg <= s_job_data[J_D_STRIDE+:32];
        b_blk_step_reg <= in_b_blk_step;
        b_chunk_step_reg <= in_b_chunk_step;
        c_stride_reg <= s_job_data[J_C_STRIDE+:32];
        a_bstr_reg <= s_job_data[J_A_BSTR+:32];
        b_bstr_reg <= s_job_data[J_B_BSTR+:32];
        d_bstr_reg <= s_job_data[J_D_BSTR+:32];
        a_base_reg <= s_job_data[J_A_ADDR+:AXI_AW];
        b_base_reg <= s_job_data[J_B_ADDR+:AXI_AW];
        d_base_reg <= s_job_data[J_D_ADDR+:AXI_AW];
        p_base_reg <= s_job_data[J_P_ADDR+:AXI_AW];

        a_row_reg <= s_job_data[J_A_ADDR+:AXI_AW];
        a_addr_reg <= s_job_data[J_A_ADDR+:AXI_AW];
        b_blk_reg <= s_job_data[J_B_ADDR+:AXI_AW];
        b_addr_reg <= s_job_data[J_B_ADDR+:AXI_AW];
        d_row_reg <= s_job_data[J_D_ADDR+:AXI_AW];
        d_addr_reg <= s_job_data[J_D_ADDR+:AXI_AW];
        p_addr_reg <= s_job_data[J_P_ADDR+:AXI_AW];
        c_row_reg <= s_job_data[J_C_ADDR+:AXI_AW];
        c_addr_reg <= s_job_data[J_C_ADDR+:AXI_AW];
      end
    end else if (chunk_done) begin
      if (!c_is_last) begin
        a_addr_reg  <= a_addr_reg + CHUNK_STEP;
        b_addr_reg  <= b_addr_reg + b_chunk_step_reg;
        sa_addr_reg <= sa_addr_reg + sa_chunk_step;
        sb_addr_reg <= sb_addr_reg + sb_chunk_step_reg;
      end else if (!bj_is_last) begin
        a_addr_reg  <= a_row_reg;
        b_blk_reg   <= b_blk_next;
        b_addr_reg  <= b_blk_next;
        d_addr_reg  <= d_addr_reg + d_col_step;
        p_addr_reg  <= p_addr_reg + PARAM_STEP;
        c_addr_reg  <= c_addr_reg + c_col_step;
        sa_addr_reg <= sa_row_reg;
        sb_blk_reg  <= sb_blk_next;
        sb_addr_reg <= sb_blk_next;
        sd_addr_reg <= sd_addr_reg + SOUT_STEP;
      end else if (!bi_is_last) begin
        a_row_reg   <= a_row_next;
        a_addr_reg  <= a_row_next;
        b_blk_reg   <= b_base_reg;
        b_addr_reg  <= b_base_reg;
        d_row_reg   <= d_row_next;
        d_addr_reg  <= d_row_next;
        p_addr_reg  <= p_base_reg;
        c_row_reg   <= c_row_next;
        c_addr_reg  <= c_row_next;
        sa_row_reg  <= sa_row_next;
        sa_addr_reg <= sa_row_next;
        sb_blk_reg  <= sb_base_reg;
        sb_addr_reg <= sb_base_reg;
        sd_row_reg  <= sd_row_next;
        sd_addr_reg <= sd_row_next;
      end else if (!batch_is_last) begin
        a_base_reg  <= a_batch_next;
        a_row_reg   <= a_batch_next;
        a_addr_reg  <= a_batch_next;
        b_base_reg  <= b_batch_next;
        b_blk_reg   <= b_batch_next;
        b_addr_reg  <= b_batch_next;
        d_base_reg  <= d_batch_next;
        d_row_reg   <= d_batch_next;
        d_addr_reg  <= d_batch_next;
        p_addr_reg  <= p_base_reg;
        sa_base_reg <= sa_batch_next;
        sa_row_reg  <= sa_batch_next;
        sa_addr_reg <= sa_batch_next;
        sb_base_reg <= sb_batch_next;
        sb_blk_reg  <= sb_batch_next;
        sb_addr_reg <= sb_batch_next;
        sd_base_reg <= sd_batch_next;
        sd_row_reg  <= sd_batch_next;
        sd_addr_reg <= sd_batch_next;
      end
    end
  end

  assign a_addr = a_addr_reg;
  assign a_base = a_base_reg;
  assign a_stride = a_stride_reg;
  assign b_addr = b_addr_reg;
  assign b_stride = b_stride_reg;
  assign c_addr = c_addr_reg;
  assign c_stride = c_stride_reg;
  assign d_addr = d_addr_reg;
  assign d_stride = d_stride_reg;
  assign p_addr = p_addr_reg;
  assign sa_addr = sa_addr_reg;
  assign sa_base = sa_base_reg;
  assign sa_stride = sa_stride_reg;
  assign sb_addr = sb_addr_reg;
  assign sb_stride = sb_stride_reg;
  assign sd_addr = sd_addr_reg;
  assign sd_stride = sd_stride_reg;

  wire unused_job = ^{s_job_data[JOBD_W-1:J_CV_OH], s_job_data[J_A_BSTR-1:J_CLAMP_LO_F],
      s_job_data[J_C_ADDR-1:J_CLAMP_LO], s_job_data[J_A_ADDR-1:0]};

endmodule
