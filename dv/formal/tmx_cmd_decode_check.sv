// Sparse acceptance of the descriptor decode against the dense decode
module tmx_cmd_decode_check #(
    parameter integer LANES  = 2,
    parameter integer SPM_KB = 16
) (
    desc_in,
    job
);

  `include "tmx_defs.vh"

  input wire [DESC_W-1:0] desc_in;
  input wire [JOB_W-1:0] job;

  // One descriptor decoded twice, with the sparse bit clear and set
  wire [DESC_W-1:0] desc_dense = desc_in & ~(DESC_W'(1) << D_SPARSE);
  wire [DESC_W-1:0] desc_sparse = desc_in | (DESC_W'(1) << D_SPARSE);

  wire [JOBD_W-1:0] job_dense;
  wire [JOBD_W-1:0] job_sparse;
  wire [ERR_W-1:0] code_dense;
  wire [ERR_W-1:0] code_sparse;
  wire ext_dense;
  wire ext_sparse;
  wire [5:0] flags_dense;
  wire [5:0] flags_sparse;

  tmx_cmd_decode #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_dense (
      .desc          (desc_dense),
      .job           (job),
      .job_data      (job_dense),
      .reject_code   (code_dense),
      .ext_needed    (ext_dense),
      .fence_job     (flags_dense[0]),
      .sem_wait_job  (flags_dense[1]),
      .sem_signal_job(flags_dense[2]),
      .conv_job      (flags_dense[3]),
      .irq_flag      (flags_dense[4]),
      .fence_flag    (flags_dense[5])
  );

  tmx_cmd_decode #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_sparse (
      .desc          (desc_sparse),
      .job           (job),
      .job_data      (job_sparse),
      .reject_code   (code_sparse),
      .ext_needed    (ext_sparse),
      .fence_job     (flags_sparse[0]),
      .sem_wait_job  (flags_sparse[1]),
      .sem_signal_job(flags_sparse[2]),
      .conv_job      (flags_sparse[3]),
      .irq_flag      (flags_sparse[4]),
      .fence_flag    (flags_sparse[5])
  );

  // The rule of the interface specification, from the descriptor fields
  wire [3:0] opcode = desc_in[D_OPCODE+:4];
  wire [FMT_W-1:0] fmt_a = desc_in[D_FMT_A+:FMT_W];
  wire [FMT_W-1:0] fmt_b = desc_in[D_FMT_B+:FMT_W];
  wire compute = opcode <= OP_ATTN_PV;
  wire int8_pair = (fmt_a == FMT_INT8) && (fmt_b == FMT_INT8);
  wire fp8_pair = ((fmt_a == FMT_E4M3) || (fmt_a == FMT_E5M2)) &&
      ((fmt_b == FMT_E4M3) || (fmt_b == FMT_E5M2));
  wire job_allowed = ((opcode == OP_GEMM) && !desc_in[D_BKN]) || (opcode == OP_CONV);
  wire sparse_allowed = job_allowed && (int8_pair || fp8_pair);

  wire [ERR_W-1:0] code_expected = (!compute || code_dense == ERR_FORMAT) ? code_dense :
      !sparse_allowed ? ERR_FORMAT : code_dense;

  // The job bus differs in the sparse bit alone
  wire [JOBD_W-1:0] sparse_bit = JOBD_W'(1) << J_SPARSE;

  always @(*) begin
    assert (code_sparse == code_expected);
    assert (ext_sparse == (ext_dense || compute));
    assert (flags_sparse == flags_dense);
    assert ((job_sparse & ~sparse_bit) == (job_dense & ~sparse_bit));
    assert (job_sparse[J_SPARSE] == compute);
    assert (!job_dense[J_SPARSE]);
  end

endmodule
