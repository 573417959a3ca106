// Descriptor decode and support check
module tmx_cmd_decode #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    desc,
    job,
    job_data,
    reject_code,
    ext_needed,
    fence_job,
    sem_wait_job,
    sem_signal_job,
    conv_job,
    irq_flag,
    fence_flag
);

  `include "tmx_defs.vh"

  // Defined opcodes, every other one is rejected with ERR_OPCODE
  localparam [15:0] OPS_RUN = (16'd1 << OP_GEMM) | (16'd1 << OP_CONV) | (16'd1 << OP_ATTN_QK) |
      (16'd1 << OP_ATTN_PV) | (16'd1 << OP_FENCE) | (16'd1 << OP_SEM_WAIT) | (16'd1 << OP_SEM_SIGNAL);

  input wire [DESC_W-1:0] desc;
  input wire [JOB_W-1:0] job;
  output wire [JOBD_W-1:0] job_data;
  output wire [ERR_W-1:0] reject_code;
  output wire ext_needed;
  output wire fence_job;
  output wire sem_wait_job;
  output wire sem_signal_job;
  output wire conv_job;
  output wire irq_flag;
  output wire fence_flag;

  // Word 0
  wire [3:0] opcode = desc[D_OPCODE+:4];
  wire [FMT_W-1:0] fmt_a = desc[D_FMT_A+:FMT_W];
  wire [FMT_W-1:0] fmt_b = desc[D_FMT_B+:FMT_W];
  wire [FMT_W-1:0] fmt_d = desc[D_FMT_D+:FMT_W];
  wire [ACC_W-1:0] acc = desc[D_ACC+:ACC_W];
  wire [1:0] init = desc[D_INIT+:2];
  wire [2:0] act = desc[D_ACT+:3];
  wire b_kn = desc[D_BKN];
  wire sparse = desc[D_SPARSE];

  // GEMM and attention shape
  wire [DIM_W-1:0] dim_m = desc[D_M+:DIM_W];
  wire [DIM_W-1:0] dim_n = desc[D_N+:DIM_W];
  wire [KDIM_W-1:0] dim_k = desc[D_K+:KDIM_W];
  wire [BATCH_W-1:0] attn_batch = desc[D_BATCH+:BATCH_W];
  wire [31:0] d_stride = desc[D_D_STRIDE+:32];

  // Convolution geometry
  wire [DIM_W-1:0] conv_oh = desc[D_OH+:DIM_W];
  wire [DIM_W-1:0] conv_ow = desc[D_OW+:DIM_W];
  wire [DIM_W-1:0] conv_ih = desc[D_IH+:DIM_W];
  wire [DIM_W-1:0] conv_iw = desc[D_IW+:DIM_W];
  wire [DIM_W-1:0] conv_cin = desc[D_CIN+:DIM_W];
  wire [DIM_W-1:0] conv_cout = desc[D_COUT+:DIM_W];
  wire [GEO_W-1:0] conv_r = desc[D_KR+:GEO_W];
  wire [GEO_W-1:0] conv_s = desc[D_KS+:GEO_W];
  wire [GEO_W-1:0] conv_sy = desc[D_SY+:GEO_W];
  wire [GEO_W-1:0] conv_sx = desc[D_SX+:GEO_W];
  wire [GEO_W-1:0] conv_dy = desc[D_DY+:GEO_W];
  wire [GEO_W-1:0] conv_dx = desc[D_DX+:GEO_W];
  wire [BATCH_W-1:0] conv_batch = desc[D_CV_BATCH+:BATCH_W];

  // Job types
  wire is_gemm = opcode == OP_GEMM;
  wire is_conv = opcode == OP_CONV;
  wire is_attn = (opcode == OP_ATTN_QK) || (opcode == OP_ATTN_PV);
  wire is_compute = is_gemm || is_conv || is_attn;
  wire is_fence = opcode == OP_FENCE;
  wire is_sem_wait = opcode == OP_SEM_WAIT;
  wire is_sem_signal = opcode == OP_SEM_SIGNAL;
  wire is_sem = is_sem_wait || is_sem_signal;

  // Operand classes
  wire a_fp8 = (fmt_a == FMT_E4M3) || (fmt_a == FMT_E5M2);
  wire b_fp8 = (fmt_b == FMT_E4M3) || (fmt_b == FMT_E5M2);
  wire a_mx8 = (fmt_a == FMT_MXE4M3) || (fmt_a == FMT_MXE5M2);
  wire b_mx8 = (fmt_b == FMT_MXE4M3) || (fmt_b == FMT_MXE5M2);
  wire a_mx = a_mx8 || (fmt_a == FMT_MXFP4);
  wire b_mx = b_mx8 || (fmt_b == FMT_MXFP4);
  wire a_fp4 = (fmt_a == FMT_FP4) || (fmt_a == FMT_MXFP4);

  wire pair_int8 = (fmt_a == FMT_INT8) && (fmt_b == FMT_INT8);
  wire pair_float = (a_fp8 && b_fp8) || (a_mx8 && b_mx8) ||
      ((fmt_a == FMT_FP4) && (fmt_b == FMT_FP4)) ||
      ((fmt_a == FMT_MXFP4) && (fmt_b == FMT_MXFP4)) ||
      ((fmt_a == FMT_FP16) && (fmt_b == FMT_FP16)) ||
      ((fmt_a == FMT_BF16) && (fmt_b == FMT_BF16));

  // Output classes
  wire out_int = (fmt_d == OUT_INT32) || (fmt_d == OUT_INT8);
  wire out_known = fmt_d <= OUT_MXFP4;

  // Support check. Prior C exists for GEMM only, and b_kn is a GEMM bit that
  // the other job types ignore.
  wire int8_ok = pair_int8 && (acc == ACC_INT32);
  wire float_ok = pair_float && ((acc == ACC_FP32) || (acc == ACC_FP16)) && !out_int;
  wire act_ok = (act <= ACT_CLAMP) || ((act == ACT_LEAKY) && !out_int);
  wire init_ok = (init == INIT_ZERO) || (init == INIT_BIAS) || ((init == INIT_PRIOR) && is_gemm);
  wire format_ok = (int8_ok || float_ok) && out_known && act_ok && init_ok;

  // Sparse B is held in the N x K weight form only, so a GEMM with B stored
  // K x N is rejected, while a convolution ignores b_kn
  wire sparse_job_ok = (is_gemm && !b_kn) || is_conv;
  wire sparse_ok = !sparse || (sparse_job_ok && (pair_int8 || (a_fp8 && b_fp8)));

  // Output row bytes: columns times the element size, two MXFP4 elements per byte
  wire [DIM_W-1:0] cols = is_conv ? conv_cout : dim_n;
  reg [DIM_W+1:0] d_row_bytes;

  always @(*) begin
    case (fmt_d)
      OUT_INT32, OUT_FP32: d_row_bytes = {cols, 2'b00};
      OUT_FP16, OUT_BF16: d_row_bytes = {1'b0, cols, 1'b0};
      OUT_MXFP4: d_row_bytes = {3'b000, cols[DIM_W-1:1]} + {{(DIM_W + 1) {1'b0}}, cols[0]};
      default: d_row_bytes = {2'b00, cols};
    endcase
  end

  wire short_d = d_stride < {{(32 - DIM_W - 2) {1'b0}}, d_row_bytes};

  // Shape checks. An FP4 pixel must be whole bytes, so C_in is even there.
  // The pixel count of a convolution is checked by tmx_cmd once it is known.
  wire gemm_zero = (dim_m == {DIM_W{1'b0}}) || (dim_n == {DIM_W{1'b0}}) || (dim_k == {KDIM_W{1'b0}});
  wire attn_zero = gemm_zero || (attn_batch == {BATCH_W{1'b0}});
  wire conv_zero = (conv_oh == {DIM_W{1'b0}}) || (conv_ow == {DIM_W{1'b0}}) ||
      (conv_ih == {DIM_W{1'b0}}) || (conv_iw == {DIM_W{1'b0}}) || (conv_cin == {DIM_W{1'b0}}) ||
      (conv_cout == {DIM_W{1'b0}}) || (conv_r == {GEO_W{1'b0}}) || (conv_s == {GEO_W{1'b0}}) ||
      (conv_sy == {GEO_W{1'b0}}) || (conv_sx == {GEO_W{1'b0}}) || (conv_dy == {GEO_W{1'b0}}) ||
      (conv_dx == {GEO_W{1'b0}}) || (conv_batch == {BATCH_W{1'b0}});
  wire conv_odd = a_fp4 && conv_cin[0];

  wire bad_opcode = !OPS_RUN[opcode];
  wire bad_sem = is_sem && (desc[D_A_LO+:2] != 2'b00);
  wire bad_format = is_compute && (!format_ok || !sparse_ok);
  wire bad_shape = short_d || (is_gemm && gemm_zero) || (is_attn && attn_zero) ||
      (is_conv && (conv_zero || conv_odd));

  assign reject_code = bad_opcode ? ERR_OPCODE : bad_sem ? ERR_SHAPE : bad_format ? ERR_FORMAT :
      (is_compute && bad_shape) ? ERR_SHAPE : ERR_NONE;
  // A sparse job finds its index tensor in the record
  assign ext_needed = is_compute && (a_mx || b_mx || !out_int || (act == ACT_LEAKY) || sparse);
  assign fence_job = is_fence;
  assign sem_wait_job = is_sem_wait;
  assign sem_signal_job = is_sem_signal;
  assign conv_job = is_conv;
  assign irq_flag = desc[D_IRQ];
  assign fence_flag = desc[D_FENCE];

  // Job bus. The extension record fields, and for a convolution M, K and the
  // image strides, are filled in by tmx_cmd.
  wire [BATCH_W-1:0] batch = is_conv ? conv_batch : is_attn ? attn_batch : {{(BATCH_W - 1) {1'b0}}, 1'b1};

  assign job_data[J_JOB+:JOB_W] = job;
  assign job_data[J_OPCODE+:4] = opcode;
  assign job_data[J_FMT_A+:FMT_W] = fmt_a;
  assign job_data[J_FMT_B+:FMT_W] = fmt_b;
  assign job_data[J_FMT_D+:FMT_W] = fmt_d;
  assign job_data[J_ACC+:ACC_W] = acc;
  assign job_data[J_INIT+:2] = init;
  assign job_data[J_ACT+:3] = act;
  assign job_data[J_BKN] = b_kn && is_gemm;
  assign job_data[J_M+:MDIM_W] = is_conv ? {MDIM_W{1'b0}} : {{(MDIM_W - DIM_W) {1'b0}}, dim_m};
  assign job_data[J_N+:DIM_W] = cols;
  assign job_data[J_K+:KDIM_W] = is_conv ? {KDIM_W{1'b0}} : dim_k;
  assign job_data[J_A_ADDR+:AXI_AW] = {desc[D_A_HI+:8], desc[D_A_LO+:32]};
  assign job_data[J_B_ADDR+:AXI_AW] = {desc[D_B_HI+:8], desc[D_B_LO+:32]};
  assign job_data[J_D_ADDR+:AXI_AW] = {desc[D_D_HI+:8], desc[D_D_LO+:32]};
  assign job_data[J_P_ADDR+:AXI_AW] = {desc[D_P_HI+:8], desc[D_P_LO+:32]};
  assign job_data[J_A_STRIDE+:32] = desc[D_A_STRIDE+:32];
  assign job_data[J_B_STRIDE+:32] = desc[D_B_STRIDE+:32];
  assign job_data[J_D_STRIDE+:32] = d_stride;
  assign job_data[J_B_BLKSTR+:32] = is_attn ? 32'd0 : desc[D_B_BLKSTR+:32];
  assign job_data[J_B_CHKSTR+:32] = is_attn ? 32'd0 : desc[D_B_CHKSTR+:32];
  assign job_data[J_CLAMP_LO+:8] = desc[D_CLAMP_LO+:8];
  assign job_data[J_CLAMP_HI+:8] = desc[D_CLAMP_HI+:8];
  assign job_data[J_C_ADDR+:AXI_AW] = is_gemm ? {desc[D_C_HI+:8], desc[D_C_LO+:32]} : {AXI_AW{1'b0}};
  assign job_data[J_C_STRIDE+:32] = is_gemm ? desc[D_C_STRIDE+:32] : 32'd0;
  assign job_data[J_BATCH-1:J_SA_ADDR] = {(J_BATCH - J_SA_ADDR) {1'b0}};
  assign job_data[J_BATCH+:BATCH_W] = batch;
  assign job_data[J_A_BSTR+:32] = is_attn ? desc[D_A_BSTR+:32] : 32'd0;
  assign job_data[J_B_BSTR+:32] = is_attn ? desc[D_B_BSTR+:32] : 32'd0;
  assign job_data[J_D_BSTR+:32] = is_attn ? desc[D_D_BSTR+:32] : 32'd0;
  assign job_data[J_SA_BSTR+:96] = 96'd0;
  assign job_data[J_CV_OH+:DIM_W] = is_conv ? conv_oh : {DIM_W{1'b0}};
  assign job_data[J_CV_OW+:DIM_W] = is_conv ? conv_ow : {DIM_W{1'b0}};
  assign job_data[J_CV_IH+:DIM_W] = is_conv ? conv_ih : {DIM_W{1'b0}};
  assign job_data[J_CV_IW+:DIM_W] = is_conv ? conv_iw : {DIM_W{1'b0}};
  assign job_data[J_CV_CIN+:DIM_W] = is_conv ? conv_cin : {DIM_W{1'b0}};
  assign job_data[J_CV_R+:8*GEO_W] = is_conv ? desc[D_KR+:8*GEO_W] : {(8 * GEO_W) {1'b0}};
  assign job_data[J_CV_IMG+:2*AXI_AW] = {(2 * AXI_AW) {1'b0}};
  assign job_data[J_SPARSE] = sparse && is_compute;

  // Reserved bits
  wire unused_fields = ^{desc[7:4], desc[31], desc[DESC_W-1:D_CLAMP_HI+8]};

endmodule
