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
    irq_flag,
    fence_flag
);

  `include "tmx_defs.vh"

  input wire [DESC_W-1:0] desc;
  input wire [JOB_W-1:0] job;
  output wire [JOBD_W-1:0] job_data;
  output wire [ERR_W-1:0] reject_code;
  output wire ext_needed;
  output wire fence_job;
  output wire sem_wait_job;
  output wire irq_flag;
  output wire fence_flag;

  // Fields
  wire [3:0] opcode = desc[D_OPCODE+:4];
  wire [FMT_W-1:0] fmt_a = desc[D_FMT_A+:FMT_W];
  wire [FMT_W-1:0] fmt_b = desc[D_FMT_B+:FMT_W];
  wire [FMT_W-1:0] fmt_d = desc[D_FMT_D+:FMT_W];
  wire [ACC_W-1:0] acc = desc[D_ACC+:ACC_W];
  wire [1:0] init = desc[D_INIT+:2];
  wire [2:0] act = desc[D_ACT+:3];
  wire [DIM_W-1:0] dim_m = desc[D_M+:DIM_W];
  wire [DIM_W-1:0] dim_n = desc[D_N+:DIM_W];
  wire [KDIM_W-1:0] dim_k = desc[D_K+:KDIM_W];
  wire [31:0] d_stride = desc[D_D_STRIDE+:32];
  wire b_kn = desc[D_BKN];

  // Operand classes
  wire a_fp8 = (fmt_a == FMT_E4M3) || (fmt_a == FMT_E5M2);
  wire b_fp8 = (fmt_b == FMT_E4M3) || (fmt_b == FMT_E5M2);
  wire a_mx8 = (fmt_a == FMT_MXE4M3) || (fmt_a == FMT_MXE5M2);
  wire b_mx8 = (fmt_b == FMT_MXE4M3) || (fmt_b == FMT_MXE5M2);
  wire a_mx = a_mx8 || (fmt_a == FMT_MXFP4);
  wire b_mx = b_mx8 || (fmt_b == FMT_MXFP4);

  wire pair_int8 = (fmt_a == FMT_INT8) && (fmt_b == FMT_INT8);
  wire pair_float = (a_fp8 && b_fp8) || (a_mx8 && b_mx8) ||
      ((fmt_a == FMT_FP4) && (fmt_b == FMT_FP4)) ||
      ((fmt_a == FMT_MXFP4) && (fmt_b == FMT_MXFP4)) ||
      ((fmt_a == FMT_FP16) && (fmt_b == FMT_FP16)) ||
      ((fmt_a == FMT_BF16) && (fmt_b == FMT_BF16));

  // Output classes
  wire out_int = (fmt_d == OUT_INT32) || (fmt_d == OUT_INT8);
  wire out_known = fmt_d <= OUT_MXFP4;

  // Support check
  wire int8_ok = pair_int8 && (acc == ACC_INT32);
  wire float_ok = pair_float && ((acc == ACC_FP32) || (acc == ACC_FP16)) && !out_int;
  wire act_ok = (act <= ACT_CLAMP) || ((act == ACT_LEAKY) && !out_int);
  wire init_ok = init != 2'd3;
  wire format_ok = (int8_ok || float_ok) && out_known && act_ok && init_ok && !b_kn;

  // Output row bytes: N times the element size, two MXFP4 elements per byte
  reg [DIM_W+1:0] d_row_bytes;

  always @(*) begin
    case (fmt_d)
      OUT_INT32, OUT_FP32: d_row_bytes = {dim_n, 2'b00};
      OUT_FP16, OUT_BF16: d_row_bytes = {1'b0, dim_n, 1'b0};
      OUT_MXFP4: d_row_bytes = {3'b000, dim_n[DIM_W-1:1]} + {{(DIM_W + 1) {1'b0}}, dim_n[0]};
      default: d_row_bytes = {2'b00, dim_n};
    endcase
  end

  // FENCE and SEM_WAIT use word 0 and the semaphore words only
  wire is_gemm = opcode == OP_GEMM;
  wire is_fence = opcode == OP_FENCE;
  wire is_sem_wait = opcode == OP_SEM_WAIT;
  wire bad_opcode = !(is_gemm || is_fence || is_sem_wait);
  wire bad_format = is_gemm && !format_ok;
  wire bad_sem = is_sem_wait && (desc[D_A_LO+:2] != 2'b00);
  wire bad_shape = bad_sem || (is_gemm && ((dim_m == {DIM_W{1'b0}}) || (dim_n == {DIM_W{1'b0}}) ||
      (dim_k == {KDIM_W{1'b0}}) || (d_stride < {{(32 - DIM_W - 2) {1'b0}}, d_row_bytes})));

  assign reject_code = bad_opcode ? ERR_OPCODE : bad_format ? ERR_FORMAT : bad_shape ? ERR_SHAPE :
      ERR_NONE;
  assign ext_needed = is_gemm && (a_mx || b_mx || !out_int || (act == ACT_LEAKY));
  assign fence_job = is_fence;
  assign sem_wait_job = is_sem_wait;
  assign irq_flag = desc[D_IRQ];
  assign fence_flag = desc[D_FENCE];

  // Job bus. The extension record fields are filled in by tmx_cmd.
  assign job_data[J_JOB+:JOB_W] = job;
  assign job_data[J_OPCODE+:4] = opcode;
  assign job_data[J_FMT_A+:FMT_W] = fmt_a;
  assign job_data[J_FMT_B+:FMT_W] = fmt_b;
  assign job_data[J_FMT_D+:FMT_W] = fmt_d;
  assign job_data[J_ACC+:ACC_W] = acc;
  assign job_data[J_INIT+:2] = init;
  assign job_data[J_ACT+:3] = act;
  assign job_data[J_BKN] = b_kn;
  assign job_data[J_M+:MDIM_W] = {{(MDIM_W - DIM_W) {1'b0}}, dim_m};
  assign job_data[J_N+:DIM_W] = dim_n;
  assign job_data[J_K+:KDIM_W] = dim_k;
  assign job_data[J_A_ADDR+:AXI_AW] = {desc[D_A_HI+:8], desc[D_A_LO+:32]};
  assign job_data[J_B_ADDR+:AXI_AW] = {desc[D_B_HI+:8], desc[D_B_LO+:32]};
  assign job_data[J_D_ADDR+:AXI_AW] = {desc[D_D_HI+:8], desc[D_D_LO+:32]};
  assign job_data[J_P_ADDR+:AXI_AW] = {desc[D_P_HI+:8], desc[D_P_LO+:32]};
  assign job_data[J_A_STRIDE+:32] = desc[D_A_STRIDE+:32];
  assign job_data[J_B_STRIDE+:32] = desc[D_B_STRIDE+:32];
  assign job_data[J_D_STRIDE+:32] = d_stride;
  assign job_data[J_B_BLKSTR+:32] = desc[D_B_BLKSTR+:32];
  assign job_data[J_B_CHKSTR+:32] = desc[D_B_CHKSTR+:32];
  assign job_data[J_CLAMP_LO+:8] = desc[D_CLAMP_LO+:8];
  assign job_data[J_CLAMP_HI+:8] = desc[D_CLAMP_HI+:8];
  assign job_data[J_C_ADDR+:AXI_AW] = {desc[D_C_HI+:8], desc[D_C_LO+:32]};
  assign job_data[J_C_STRIDE+:32] = desc[D_C_STRIDE+:32];
  assign job_data[JOBD_W-1:J_SA_ADDR] = {(JOBD_W - J_SA_ADDR) {1'b0}};

  // Batch is for attention jobs, and the rest is reserved
  wire unused_fields = ^{desc[7:4], desc[31:30], desc[D_BATCH+:8], desc[DESC_W-1:D_CLAMP_HI+8]};

endmodule
