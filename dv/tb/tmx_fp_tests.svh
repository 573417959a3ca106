// Top-level tests of floating-point, MX and 16-bit jobs

class tmx_fp_tests extends tmx_tests;
  function new(tmx_env environment);
    super.new(environment);
  endfunction

  task automatic run(string name);
    case (name)
      "fp_random": test_fp_random();
      "fp_subnormal_groups": test_subnormal_groups();
      "fp_cancellation": test_cancellation();
      "fp_specials": test_specials();
      "fp16_acc_overflow": test_fp16_overflow();
      "fp_back_to_back": test_back_to_back();
      "fp_edge_block": test_fp_edge_block();
      "prior_c_modes": test_prior_c();
      "mx_output_blocks": test_mx_output();
      "mxfp4_scale_gap": test_mxfp4_gap();
      "fp16_half_walk": test_half_walk();
      "mx_scale_layout": test_scale_layout();
      "zero_term_mask": test_zero_term_mask();
      "fp16_bf16_rate": test_fp16_rate();
      "utilization_fp8_256": test_util_fp(PAIR_FP8, OUT_FP32, "fp8");
      "utilization_mxfp4_256": test_util_fp(PAIR_MXFP4, OUT_FP32, "mxfp4");
      "utilization_mxfp4_mxout_256": test_util_fp(PAIR_MXFP4, OUT_MXFP4, "mxfp4_mxfp4_out");
      default: super.run(name);
    endcase
  endtask

  // A job of a fixed kind; profiles and scales stay random
  function tmx_fp_job fp_job(tmx_pair_e pair, bit a_e5m2, bit b_e5m2, int acc, int unsigned m,
                             int unsigned n, int unsigned k, int fmt_d, int init = INIT_ZERO,
                             int act = ACT_NONE);
    tmx_fp_job job = env.new_fp_job();
    bit done = 1'b0;
    job.pair = pair;
    job.pair_fixed = 1'b1;
    // The solver now and then gives up on a satisfiable set, so try again
    for (int attempt = 0; attempt < 16 && !done; attempt++) done = job.randomize();
    if (!done) tmx_report::error("fp job randomization failed 16 times");
    job.fmt_a = tmx_fp_job::format_of_pair(pair, a_e5m2);
    job.fmt_b = tmx_fp_job::format_of_pair(pair, b_e5m2);
    job.acc = acc;
    job.fmt_d = fmt_d;
    job.init = init;
    job.act = act;
    job.m = m;
    job.n = n;
    job.k = k;
    job.irq = 1'b0;
    job.make_params();
    return job;
  endfunction

  // Values from the profiles, then fixed so the test can edit them
  function void fill(tmx_fp_job job);
    env.make_values(job);
    job.values_fixed = 1'b1;
  endfunction

  function void unit_scales(tmx_fp_job job);
    foreach (job.scale_f[col]) job.scale_f[col] = 32'h3F80_0000;
  endfunction

  // Hand-worked result against the model's image, before the design is compared
  function void expect_output(tmx_fp_job job, int unsigned row, int unsigned col, bit [31:0] value,
                              string label);
    int bits = tmx_fp::output_bits(job.fmt_d);
    addr_t at = job.d_address + addr_t'(longint'(row) * job.d_stride + (longint'(col) * bits) / 8);
    bit [31:0] got = '0;
    for (int b = 0; b < (bits + 7) / 8; b++) got[8*b+:8] = env.model.image.read_byte(at + addr_t'(b));
    if (bits == 4) got = (col % 2 == 0) ? got & 32'hF : (got >> 4) & 32'hF;
    if (bits < 32) got &= (32'h1 << bits) - 1;
    if (got != value)
      tmx_report::error($sformatf(
                        "%s: model gives D[%0d][%0d] = %h, worked value %h", label, row, col, got, value
                        ));
  endfunction

  // Submit, predict, check hand-worked values, then run and compare the image
  task automatic fp_batch(string label, tmx_gemm_job jobs[$]);
    tmx_ring_result expected;
    last_irq(jobs);
    env.submit(jobs);
    env.run_and_check(label);
  endtask

  // Random floating-point jobs with some INT8 jobs between them
  task automatic test_fp_random();
    int batches;
    if (!$value$plusargs("BATCHES=%d", batches)) batches = 6;
    memory_mode_from_plusargs();
    start(4 + $urandom_range(6));
    for (int b = 0; b < batches; b++) begin
      tmx_gemm_job jobs[$];
      int count = 1 + $urandom_range((env.ring_size - 2 < 4) ? env.ring_size - 2 : 4);
      for (int i = 0; i < count; i++) begin
        if ($urandom_range(7) == 0) jobs.push_back(env.random_job());
        else jobs.push_back(env.random_fp_job());
      end
      last_irq(jobs);
      env.submit(jobs);
      env.run_and_check($sformatf("fp random batch %0d", b));
      if ($urandom_range(3) == 0) env.axi.set_mode_random($urandom_range(5));
    end
  endtask

  // E4M3 and FP16 subnormals in groups with large operands
  task automatic test_subnormal_groups();
    tmx_gemm_job jobs[$];
    tmx_fp_job job;
    memory_mode_from_plusargs();
    start(8);

    // The worked example: 0x03 x 0x7A beside 0x58 x 0x58, and beside 0x7E x 0x7E
    job = fp_job(PAIR_FP8, 0, 0, ACC_FP32, env.blk + 3, env.blk / 2 + 1, 96, OUT_FP32);
    job.a_profile = PROF_SUBNORMAL;
    job.b_profile = PROF_SUBNORMAL;
    fill(job);
    unit_scales(job);
    for (int i = 0; i < job.k; i++) begin
      job.a_values[0*job.k+i] = 0;
      job.a_values[1*job.k+i] = 0;
      job.b_values[0*job.k+i] = 0;
      job.b_values[1*job.k+i] = 0;
    end
    job.a_values[0*job.k+0] = 16'h03;
    job.a_values[0*job.k+1] = 16'h58;
    job.b_values[0*job.k+0] = 16'h7A;
    job.b_values[0*job.k+1] = 16'h58;
    job.a_values[1*job.k+0] = 16'h03;
    job.a_values[1*job.k+1] = 16'h7E;
    job.b_values[1*job.k+0] = 16'h7A;
    job.b_values[1*job.k+1] = 16'h7E;
    jobs.push_back(job);
    job = fp_job(PAIR_FP16, 0, 0, ACC_FP32, env.blk / 2 + 5, env.blk + 2, 40, OUT_FP32);
    job.a_profile = PROF_SUBNORMAL;
    job.b_profile = PROF_SUBNORMAL;
    jobs.push_back(job);
    job = fp_job(PAIR_FP16, 0, 0, ACC_FP16, env.blk - 1, 9, 75, OUT_FP16, INIT_BIAS);
    job.a_profile = PROF_SUBNORMAL;
    job.b_profile = PROF_WIDE;
    jobs.push_back(job);
    job = fp_job(PAIR_FP8, 1, 0, ACC_FP16, 7, env.blk + 7, 150, OUT_E4M3, INIT_ZERO, ACT_RELU);
    job.a_profile = PROF_SUBNORMAL;
    job.b_profile = PROF_EXTREME;
    jobs.push_back(job);
    job = fp_job(PAIR_BF16, 0, 0, ACC_FP32, 5, 6, 33, OUT_BF16);
    job.a_profile = PROF_SUBNORMAL;
    job.b_profile = PROF_SUBNORMAL;
    jobs.push_back(job);
    last_irq(jobs);
    env.submit(jobs);
    begin
      tmx_fp_job first;
      void'($cast(first, jobs[0]));
      void'(env.predict());
      expect_output(first, 0, 0, 32'h4380_F000, "subnormal beside 0x58 x 0x58");
      expect_output(first, 1, 1, 32'h4844_0000, "subnormal beside 0x7E x 0x7E");
    end
    env.run_and_check("subnormal groups");
  endtask

  // Near-total cancellation where truncated bits decide the sign
  task automatic test_cancellation();
    tmx_gemm_job jobs[$];
    tmx_fp_job job;
    bit [15:0] a_terms[7] = '{16'h58, 16'hD8, 16'h1E, 16'h1E, 16'h1E, 16'h1E, 16'hA8};
    bit [15:0] b_terms[7] = '{16'h58, 16'h58, 16'h20, 16'h20, 16'h20, 16'h20, 16'h20};
    memory_mode_from_plusargs();
    start(8);
    job = fp_job(PAIR_FP8, 0, 0, ACC_FP32, 6, env.blk + 3, 64, OUT_FP32, INIT_PRIOR);
    fill(job);
    unit_scales(job);
    for (int row = 0; row < 4; row++)
    for (int i = 0; i < job.k; i++) job.a_values[row*job.k+i] = 0;
    for (int i = 0; i < job.k; i++) job.b_values[i] = 0;
    for (int i = 0; i < 7; i++) begin
      for (int row = 0; row < 4; row++) job.a_values[row*job.k+i] = a_terms[i];
      job.b_values[i] = b_terms[i];
    end
    // Rows 2 and 3 lose the negative product, so the group is exactly zero
    job.a_values[2*job.k+6] = 0;
    job.a_values[3*job.k+6] = 0;
    job.c_values[0*job.n] = 32'h0000_0000;
    job.c_values[1*job.n] = 32'h8000_0000;
    job.c_values[2*job.n] = 32'h8000_0000;
    job.c_values[3*job.n] = 32'h3F80_0000;
    // Further columns cancel large pairs in every group
    for (int col = 1; col < job.n; col++)
    for (int i = 0; i < job.k; i += 2) begin
      job.b_values[col*job.k+i]   = tmx_fp::make(FMT_E4M3, CLS_NORMAL, 1'b0);
      job.b_values[col*job.k+i+1] = job.b_values[col*job.k+i] ^ 16'h80;
    end
    for (int row = 4; row < job.m; row++)
    for (int i = 0; i < job.k; i += 2) begin
      job.a_values[row*job.k+i] = ($urandom_range(3) == 0) ? tmx_fp::make(FMT_E4M3, CLS_SUB, 1'b0) :
          tmx_fp::make(FMT_E4M3, CLS_NORMAL, 1'b0);
      job.a_values[row*job.k+i+1] = job.a_values[row*job.k+i] ^ (($urandom_range(1)) ? 16'h01 : 16'h00);
    end
    jobs.push_back(job);
    job = fp_job(PAIR_FP16, 0, 0, ACC_FP16, env.blk, 12, 48, OUT_FP16);
    fill(job);
    for (int col = 0; col < job.n; col++)
    for (int i = 0; i < job.k; i += 2) job.b_values[col*job.k+i+1] = job.b_values[col*job.k+i] ^ 16'h8000;
    for (int row = 0; row < job.m; row++)
    for (int i = 0; i < job.k; i += 2) job.a_values[row*job.k+i+1] = job.a_values[row*job.k+i] + 16'($urandom_range(1));
    jobs.push_back(job);
    last_irq(jobs);
    env.submit(jobs);
    void'($cast(job, jobs[0]));
    void'(env.predict());
    expect_output(job, 0, 0, 32'hBD00_0000, "cancellation, sign from truncated bits");
    expect_output(job, 1, 0, 32'hBD00_0000, "cancellation from -0");
    expect_output(job, 2, 0, 32'h8000_0000, "exact zero group keeps -0");
    expect_output(job, 3, 0, 32'h3F80_0000, "exact zero group keeps 1.0");
    env.run_and_check("cancellation");
  endtask

  // E5M2 infinity times zero, E4M3 NaN and an E8M0 NaN scale
  task automatic test_specials();
    tmx_gemm_job jobs[$];
    tmx_fp_job job;
    tmx_fp_job checked[$];
    memory_mode_from_plusargs();
    start(8);

    job = fp_job(PAIR_FP8, 1, 1, ACC_FP32, 4, env.blk + 2, 70, OUT_FP32);
    job.a_profile = PROF_TYPICAL;
    job.b_profile = PROF_TYPICAL;
    fill(job);
    unit_scales(job);
    job.a_values[0*job.k+3] = 16'h7C;
    job.b_values[0*job.k+3] = 16'h00;
    job.b_values[1*job.k+3] = 16'h3C;
    for (int col = 2; col < job.n; col++) job.b_values[col*job.k+3] = 16'h3C;
    job.b_values[2*job.k+3] = 16'h80;
    job.a_values[1*job.k+40] = 16'h7C;
    job.a_values[1*job.k+41] = 16'hFC;
    job.b_values[0*job.k+40] = 16'h3C;
    job.b_values[0*job.k+41] = 16'h3C;
    jobs.push_back(job);
    checked.push_back(job);

    job = fp_job(PAIR_FP8, 0, 0, ACC_FP16, env.blk, 5, 64, OUT_E4M3);
    fill(job);
    job.a_values[2*job.k+10] = 16'h7F;
    job.b_values[3*job.k+50] = 16'hFF;
    jobs.push_back(job);

    job = fp_job(PAIR_MX8, 0, 1, ACC_FP32, 9, env.blk + 1, 96, OUT_FP32);
    fill(job);
    unit_scales(job);
    for (int i = 32; i < 64; i++) job.a_values[0*job.k+i] = 16'h00;
    job.a_scales[0*3+1] = 8'hFF;
    job.b_scales[4*3+2] = 8'hFF;
    jobs.push_back(job);
    checked.push_back(job);

    job = fp_job(PAIR_MXFP4, 0, 0, ACC_FP32, 5, 7, 130, OUT_E5M2);
    fill(job);
    job.b_scales[1*5+3] = 8'hFF;
    jobs.push_back(job);

    job = fp_job(PAIR_BF16, 0, 0, ACC_FP16, 6, 6, 20, OUT_BF16);
    job.a_profile = PROF_SPECIAL;
    job.b_profile = PROF_SPECIAL;
    jobs.push_back(job);
    last_irq(jobs);
    env.submit(jobs);
    void'(env.predict());
    expect_output(checked[0], 0, 0, 32'h7FC0_0000, "E5M2 +inf times zero");
    expect_output(checked[0], 1, 0, 32'h7FC0_0000, "+inf and -inf in one group");
    expect_output(checked[0], 0, 1, 32'h7F80_0000, "E5M2 +inf times one");
    expect_output(checked[0], 0, 2, 32'h7FC0_0000, "E5M2 +inf times -0");
    expect_output(checked[1], 0, 0, 32'h7FC0_0000, "E8M0 NaN scale over zero elements");
    expect_output(checked[1], 4 % checked[1].m, 4, 32'h7FC0_0000, "E8M0 NaN scale of B");
    env.run_and_check("specials");
  endtask

  // FP16 accumulator overflow against FP8 output saturation
  task automatic test_fp16_overflow();
    tmx_gemm_job jobs[$];
    int outputs[4] = '{OUT_E4M3, OUT_E5M2, OUT_FP16, OUT_FP32};
    bit [31:0] at_inf[4] = '{32'h7F, 32'h7C, 32'h7C00, 32'h7F80_0000};
    bit [31:0] at_max[4] = '{32'h7E, 32'h7B, 32'h7BFF, 32'h477F_E000};
    tmx_fp_job made[$];
    memory_mode_from_plusargs();
    start(8);
    foreach (outputs[o]) begin
      tmx_fp_job job = fp_job(PAIR_FP8, 0, 0, ACC_FP16, 3, 4, 1, outputs[o], INIT_PRIOR);
      fill(job);
      unit_scales(job);
      job.act = ACT_NONE;
      for (int row = 0; row < 3; row++) begin
        job.a_values[row] = 16'h58;
        for (int col = 0; col < 4; col++) job.c_values[row*4+col] = 32'h7BFF;
      end
      job.b_values[0] = 16'h38;
      job.b_values[1] = 16'h30;
      job.b_values[2] = 16'h00;
      job.b_values[3] = 16'hB8;
      jobs.push_back(job);
      made.push_back(job);
    end
    last_irq(jobs);
    env.submit(jobs);
    void'(env.predict());
    foreach (made[o]) begin
      expect_output(made[o], 0, 0, at_inf[o], "65504 + 16 overflows to +inf");
      expect_output(made[o], 0, 1, at_max[o], "65504 + 8 rounds back to 65504");
      expect_output(made[o], 0, 2, at_max[o], "zero group keeps 65504");
    end
    env.run_and_check("fp16 overflow");
  endtask

  // Jobs that switch format, accumulation and output with no gap
  task automatic test_back_to_back();
    memory_mode_from_plusargs();
    start(10);
    for (int round = 0; round < 2; round++) begin
      tmx_gemm_job jobs[$];
      int side = (round == 0) ? env.blk : env.blk + env.lanes;
      jobs.push_back(fp_job(PAIR_FP8, 0, 1, ACC_FP32, side, side, 64, OUT_FP32));
      jobs.push_back(shaped(side, side, 64, OUT_INT32));
      jobs.push_back(fp_job(PAIR_MXFP4, 0, 0, ACC_FP16, side, side, 128, OUT_MXE4M3));
      jobs.push_back(fp_job(PAIR_FP16, 0, 0, ACC_FP32, side, side, 40, OUT_BF16, INIT_BIAS));
      jobs.push_back(fp_job(PAIR_INT8, 0, 0, ACC_INT32, side, side, 64, OUT_FP16));
      jobs.push_back(fp_job(PAIR_BF16, 0, 0, ACC_FP16, side, side, 24, OUT_E5M2, INIT_ZERO, ACT_LEAKY));
      jobs.push_back(fp_job(PAIR_MX8, 1, 0, ACC_FP32, side, side, 96, OUT_MXFP4));
      jobs.push_back(fp_job(PAIR_FP4, 0, 0, ACC_FP32, side, side, 65, OUT_E4M3, INIT_PRIOR));
      foreach (jobs[i]) jobs[i].irq = 1'b0;
      fp_batch($sformatf("back-to-back round %0d", round), jobs);
    end
  endtask

  // A full-width block followed by a four-wide edge block in floating point
  task automatic test_fp_edge_block();
    tmx_gemm_job jobs[$];
    memory_mode_from_plusargs();
    start(8);
    jobs.push_back(fp_job(PAIR_FP8, 0, 0, ACC_FP32, env.blk, env.blk + 4, env.chunk_bytes + 32, OUT_FP32));
    jobs.push_back(fp_job(PAIR_MXFP4, 0, 0, ACC_FP32, env.blk + 4, env.blk + 4, 2 * env.chunk_bytes + 64,
                          OUT_FP16));
    jobs.push_back(fp_job(PAIR_FP16, 0, 0, ACC_FP16, env.blk, env.blk + 4, env.chunk_bytes / 2 + 8,
                          OUT_E4M3));
    jobs.push_back(fp_job(PAIR_MX8, 0, 0, ACC_FP32, env.blk + 1, env.blk + 4, 160, OUT_MXE5M2,
                          INIT_BIAS));
    fp_batch("fp edge blocks", jobs);
  endtask

  // Prior C with each accumulation, beside zero and bias starts, over several blocks
  task automatic test_prior_c();
    tmx_gemm_job jobs[$];
    tmx_fp_job job;
    memory_mode_from_plusargs();
    start(10);
    jobs.push_back(fp_job(PAIR_INT8, 0, 0, ACC_INT32, env.blk + 5, env.blk + 9, 70, OUT_INT32, INIT_PRIOR));
    jobs.push_back(fp_job(PAIR_FP8, 0, 0, ACC_FP32, env.blk + 5, 2 * env.blk, 70, OUT_FP32, INIT_PRIOR));
    jobs.push_back(fp_job(PAIR_FP8, 1, 1, ACC_FP16, 2 * env.blk, env.blk - 3, 33, OUT_FP16, INIT_PRIOR));
    jobs.push_back(fp_job(PAIR_FP8, 0, 0, ACC_FP32, env.blk, env.blk, 40, OUT_FP32, INIT_BIAS));
    jobs.push_back(fp_job(PAIR_MXFP4, 0, 0, ACC_FP16, env.blk + 3, env.blk + 3, 200, OUT_FP32, INIT_PRIOR));
    jobs.push_back(fp_job(PAIR_BF16, 0, 0, ACC_FP32, 9, env.blk + 2, 16, OUT_BF16, INIT_ZERO));
    jobs.push_back(fp_job(PAIR_INT8, 0, 0, ACC_INT32, 2 * env.blk + 1, 3, 30, OUT_INT8, INIT_PRIOR,
                          ACT_RELU));
    fp_batch("prior C", jobs);

    // BF16 with a prior C in both accumulations. Even rows get zero A and
    // FP32 subnormal start values, which BF16 output keeps as subnormals.
    jobs.delete();
    job = fp_job(PAIR_BF16, 0, 0, ACC_FP32, env.blk + 3, env.blk + 6, 40, OUT_BF16, INIT_PRIOR);
    job.a_profile = PROF_SUBNORMAL;
    fill(job);
    unit_scales(job);
    for (int row = 0; row < job.m; row += 2) begin
      for (int i = 0; i < job.k; i++) job.a_values[row*job.k+i] = 16'h0;
      for (int col = 0; col < job.n; col++)
      job.c_values[row*job.n+col] = {
        1'($urandom_range(1)), 8'h00, 7'($urandom_range(127, 1)), 16'($urandom())
      };
    end
    jobs.push_back(job);
    jobs.push_back(fp_job(PAIR_BF16, 0, 0, ACC_FP16, env.blk - 2, 2 * env.blk + 1, 24, OUT_FP16,
                          INIT_PRIOR));
    // A zero row of A with a zero start gives INT32 zeros
    job = fp_job(PAIR_INT8, 0, 0, ACC_INT32, 7, env.blk + 4, 50, OUT_INT32, INIT_ZERO);
    fill(job);
    for (int i = 0; i < job.k; i++) job.a_values[job.k+i] = 16'h0;
    jobs.push_back(job);
    fp_batch("BF16 prior C and INT32 zeros", jobs);
  endtask

  // MX output: a small and a huge block in one row, all-zero blocks, and
  // scale stores under write backpressure
  task automatic test_mx_output();
    int outputs[3] = '{OUT_MXE4M3, OUT_MXE5M2, OUT_MXFP4};
    memory_mode_from_plusargs();
    start(8);
    foreach (outputs[o]) begin
      tmx_gemm_job jobs[$];
      tmx_fp_job job = fp_job(PAIR_FP8, 0, 0, ACC_FP32, env.blk + 3, 2 * env.blk + 32, 64, outputs[o]);
      fill(job);
      for (int col = 0; col < job.n; col++)
      job.scale_f[col] = (col % 64 < 32) ? tmx_fp::fp32(2.0 ** -12) : tmx_fp::fp32(2.0 ** 12);
      for (int i = 0; i < job.k; i++) job.a_values[2*job.k+i] = 16'h00;
      for (int row = 0; row < job.m; row++)
      for (int i = 0; i < job.k; i++) if (row % 5 == 4) job.a_values[row*job.k+i] = 16'h80;
      jobs.push_back(job);
      // Second review: one 32-column block whose halves peak at about 1 and 1000
      job = fp_job(PAIR_INT8, 0, 0, ACC_INT32, env.blk, 32, 32, outputs[o]);
      fill(job);
      for (int col = 0; col < 32; col++)
      job.scale_f[col] = (col < 16) ? tmx_fp::fp32(1.0 / 4096.0) : tmx_fp::fp32(1000.0 / 4096.0);
      jobs.push_back(job);
      jobs.push_back(fp_job(PAIR_MXFP4, 0, 0, ACC_FP16, env.blk + 1, env.blk + 31, 96, outputs[o],
                            INIT_ZERO, ACT_LEAKY));
      // Biases of +-0x7F7FFFFF put block maxima at the top of the FP32 range,
      // which gives the largest scale byte a finite block can reach
      job = fp_job(PAIR_FP8, 0, 0, ACC_FP32, 6, 70, 32, outputs[o], INIT_BIAS);
      job.a_profile = PROF_TYPICAL;
      job.b_profile = PROF_TYPICAL;
      fill(job);
      unit_scales(job);
      foreach (job.bias_f[col]) if (job.bias_f[col][30:23] == 8'hFF) job.bias_f[col] = 32'h0;
      job.bias_f[5]  = 32'h7F7F_FFFF;
      job.bias_f[40] = 32'hFF7F_FFFF;
      jobs.push_back(job);
      // Slow write side
      env.axi.set_mode_random(o);
      env.axi.aw_ready_pct = 15;
      env.axi.w_ready_pct = 25;
      env.axi.write_latency_min = 40;
      env.axi.write_latency_max = 200;
      fp_batch($sformatf("mx output %0d", outputs[o]), jobs);
    end
  endtask

  // MXFP4 with 2^20 between neighbouring block scales
  task automatic test_mxfp4_gap();
    tmx_gemm_job jobs[$];
    tmx_fp_job job;
    memory_mode_from_plusargs();
    start(8);
    job = fp_job(PAIR_MXFP4, 0, 0, ACC_FP32, env.blk + 2, env.blk + 5, 64, OUT_FP32);
    job.sa_kind = SCALE_GAP;
    job.sb_kind = SCALE_GAP;
    fill(job);
    unit_scales(job);
    for (int i = 0; i < 64; i++) begin
      job.a_values[i] = (i < 33) ? 16'h2 : 16'h0;
      job.b_values[i] = 16'h2;
    end
    job.a_scales[0] = 8'd127;
    job.a_scales[1] = 8'd147;
    job.b_scales[0] = 8'd127;
    job.b_scales[1] = 8'd127;
    jobs.push_back(job);
    // Both directions of the gap over several chunks
    job = fp_job(PAIR_MXFP4, 0, 0, ACC_FP32, env.blk, env.blk + 3, 3 * 2 * env.chunk_bytes + 64,
                 OUT_FP32);
    job.sa_kind = SCALE_GAP;
    job.sb_kind = SCALE_NEAR;
    jobs.push_back(job);
    job = fp_job(PAIR_MXFP4, 0, 0, ACC_FP16, env.blk - 1, env.blk + 3, 2 * env.chunk_bytes + 32,
                 OUT_E4M3);
    job.sa_kind = SCALE_NEAR;
    job.sb_kind = SCALE_GAP;
    jobs.push_back(job);
    last_irq(jobs);
    env.submit(jobs);
    void'($cast(job, jobs[0]));
    void'(env.predict());
    expect_output(job, 0, 0, 32'h4980_0100, "MXFP4 groups 2^20 apart");
    env.run_and_check("mxfp4 scale gap");
  endtask

  // 16-bit steps take one half of a slice each: K ends in either half
  task automatic test_half_walk();
    tmx_gemm_job jobs[$];
    int depths[8] = '{8, 9, 15, 16, 17, 24, 100, 0};
    memory_mode_from_plusargs();
    start(12);
    depths[7] = env.chunk_bytes / 2 + 8;
    foreach (depths[i]) begin
      tmx_fp_job job = fp_job((i % 2 == 0) ? PAIR_FP16 : PAIR_BF16, 0, 0, (i % 3 == 0) ? ACC_FP16 : ACC_FP32,
                              env.blk + i, env.lanes * 2 + 1, depths[i], OUT_FP32);
      fill(job);
      unit_scales(job);
      // The two halves of every slice differ in magnitude by 2^10
      foreach (job.a_values[at])
      if ((at % job.k) % 16 >= 8) job.a_values[at] = tmx_fp::make(job.fmt_a, CLS_NORMAL, 1'b0) + 16'h0400;
      jobs.push_back(job);
      if (jobs.size() == 4) begin
        fp_batch("half walk", jobs);
        jobs.delete();
      end
    end
  endtask

  // Distinct scales for every row and block check the scale store layout
  task automatic test_scale_layout();
    tmx_gemm_job jobs[$];
    tmx_pair_e pairs[3] = '{PAIR_MX8, PAIR_MXFP4, PAIR_MX8};
    memory_mode_from_plusargs();
    start(8);
    foreach (pairs[p]) begin
      int per_chunk = (pairs[p] == PAIR_MXFP4) ? 2 * env.chunk_bytes : env.chunk_bytes;
      tmx_fp_job job = fp_job(pairs[p], p == 2, 0, ACC_FP32, env.blk + env.lanes + 1,
                              env.blk + env.lanes + 1, 2 * per_chunk + 32, OUT_FP32);
      int groups = (job.k + 31) / 32;
      job.a_profile = PROF_TYPICAL;
      job.b_profile = PROF_TYPICAL;
      if (p == 2) job.b_layout = B_PLAIN;
      else job.b_layout = B_PACKED;
      fill(job);
      unit_scales(job);
      foreach (job.a_scales[i]) job.a_scales[i] = 8'(116 + ((i / groups) * 5 + (i % groups) * 3) % 23);
      foreach (job.b_scales[i]) job.b_scales[i] = 8'(116 + ((i / groups) * 7 + (i % groups) * 2) % 21);
      jobs.push_back(job);
    end
    fp_batch("scale layout", jobs);
  endtask

  // Zero terms next to held infinities and NaNs must not raise a NaN
  task automatic test_zero_term_mask();
    tmx_gemm_job jobs[$];
    tmx_pair_e pairs[3] = '{PAIR_FP8, PAIR_FP16, PAIR_MX8};
    memory_mode_from_plusargs();
    start(8);
    foreach (pairs[p]) begin
      tmx_fp_job job = fp_job(pairs[p], 1, 1, ACC_FP32, env.blk + 2, env.blk + 2, 4 * 32 + 8, OUT_FP32);
      int span = (pairs[p] == PAIR_FP16) ? 8 : 32;
      fill(job);
      // Term t of a lane row alternates between infinity and zero slice by slice
      for (int row = 0; row < job.m; row++)
      for (int i = 0; i < job.k; i++) begin
        int term = i % span;
        int slice = i / span;
        if (term == row % span) begin
          if (row == 0 && slice == 0) job.a_values[row*job.k+i] = tmx_fp::make(job.fmt_a, CLS_INF, 1'b0);
          else job.a_values[row*job.k+i] = 16'h0;
        end
      end
      for (int col = 0; col < job.n; col++)
      for (int i = 0; i < job.k; i++) begin
        if ((i % span) == (col + 3) % span && col > 0 && i / span == 1)
          job.b_values[col*job.k+i] = tmx_fp::make(job.fmt_b, CLS_NAN, 1'b0);
        else if ((i % span) == (col + 3) % span && col > 0) job.b_values[col*job.k+i] = 16'h0;
        else if (job.b_values[col*job.k+i] == 16'h0) job.b_values[col*job.k+i] = tmx_fp::make(job.fmt_b, CLS_NORMAL, 1'b0);
      end
      jobs.push_back(job);
    end
    fp_batch("zero term mask", jobs);
  endtask

  // FP16 and BF16 steady state: MACs issued over the middle chunk of a
  // three-chunk job, from its first step to its last. Steps enter tmx_spm,
  // tmx_unpack and tmx_array with no backpressure between them, so the step
  // port that the scratchpad monitor watches carries the array input rate.
  task automatic test_fp16_rate();
    tmx_pair_e pairs[2] = '{PAIR_FP16, PAIR_BF16};
    int sub = env.blk / env.lanes;
    int chunk_steps = sub * sub * (env.chunk_bytes / 32) * 2;
    int chunks = 3;
    longint step_macs = 8 * longint'(env.lanes) * env.lanes;
    env.axi.set_mode_fixed();
    start(4);
    foreach (pairs[p]) begin
      tmx_gemm_job jobs[$];
      tmx_fp_job job = fp_job(pairs[p], 0, 0, ACC_FP32, env.blk, env.blk,
                              chunks * env.chunk_bytes / 2, OUT_FP32);
      longint first;
      longint last;
      longint next;
      longint window;
      real rate;
      job.a_pad = 0;
      job.b_pad = 0;
      job.d_pad = 0;
      job.a_offset = 0;
      job.b_offset = 0;
      job.d_offset = 0;
      job.b_layout = B_PACKED;
      job.irq = 1'b1;
      jobs.push_back(job);
      env.submit(jobs, 1'b0);
      tmx_energy_probe::first_step = -1;
      tmx_energy_probe::last_step = -1;
      step_cycles.delete();
      step_watch = 1'b1;
      fork
        watch_steps();
      join_none
      env.doorbell();
      env.run_and_check($sformatf("rate %s", pairs[p].name()), 1000000);
      step_watch = 1'b0;
      env.cycles(2);

      if (step_cycles.size() != chunks * chunk_steps) begin
        tmx_report::error($sformatf("rate %s: %0d steps seen, expected %0d", pairs[p].name(),
                                    step_cycles.size(), chunks * chunk_steps));
        continue;
      end
      first = step_cycles[chunk_steps];
      last = step_cycles[2*chunk_steps-1];
      next = step_cycles[2*chunk_steps];
      window = last - first + 1;
      rate = real'(step_macs * chunk_steps) / real'(window);
      tmx_report::info($sformatf(
                       "rate %s: middle chunk of %0d steps from monitor cycle %0d to %0d, next chunk from %0d",
                       pairs[p].name(),
                       chunk_steps,
                       first,
                       last,
                       next
                       ));
      $display("RESULT steady_state_%s_chunk_period = %0d cycles for %0d steps (no stated target)",
               (p == 0) ? "fp16" : "bf16", next - first, chunk_steps);
      report_figure($sformatf("steady_state_%s_macs_per_cycle", (p == 0) ? "fp16" : "bf16"), rate,
                    "MACs/cycle", $sformatf(">= %0d", step_macs), window <= chunk_steps);
    end
  endtask

  // Cycle of every step at the scratchpad's step port, in the monitor's count
  bit step_watch = 1'b0;
  longint step_cycles[$];

  task automatic watch_steps();
    longint seen = -1;
    while (step_watch) begin
      @(negedge env.ctl.clk);
      if (tmx_energy_probe::last_step >= 0 && tmx_energy_probe::last_step != seen) begin
        seen = tmx_energy_probe::last_step;
        step_cycles.push_back(seen);
      end
    end
  endtask

  // Doorbell to the first A or B read address, doorbell to the first step,
  // and last step to the interrupt. The step monitor counts its own clock
  // from reset, so its cycles are moved onto the testbench's count first.
  function void report_phases(string name, longint bell);
    longint offset = env.ctl.cycle - tmx_energy_probe::clock;
    longint first_read = env.axi.id_first_ar[1];
    if (env.axi.id_first_ar[2] >= 0 && (first_read < 0 || env.axi.id_first_ar[2] < first_read))
      first_read = env.axi.id_first_ar[2];
    if (first_read < 0 || tmx_energy_probe::first_step < 0) begin
      tmx_report::error($sformatf("%s: no operand read or no step seen", name));
      return;
    end
    $display("RESULT %s_descriptor_phase = %0d cycles (no stated target)", name, first_read - bell);
    $display("RESULT %s_first_step = %0d cycles (no stated target)", name,
             tmx_energy_probe::first_step + offset - bell);
    $display("RESULT %s_tail = %0d cycles (no stated target)", name,
             env.irq_cycle - (tmx_energy_probe::last_step + offset));
  endfunction

  // A measured figure that misses its target fails the test
  function void report_figure(string name, real value, string unit, string target, bit met);
    tmx_report::figure(name, value, unit, target, met);
    if (!met) tmx_report::error($sformatf("%s = %0.2f misses its target %s", name, value, target));
  endfunction

  // 256x256x1024 utilization in FP8 and MXFP4 under the target memory
  task automatic test_util_fp(tmx_pair_e pair, int fmt_d, string label);
    tmx_gemm_job jobs[$];
    tmx_fp_job job;
    longint cycles;
    longint ideal;
    real utilization;
    int terms = (pair == PAIR_MXFP4) ? 64 : 32;
    env.axi.set_mode_fixed();
    start(4);
    job = fp_job(pair, 0, 0, ACC_FP32, 256, 256, 1024, fmt_d);
    job.a_profile = PROF_TYPICAL;
    job.b_profile = PROF_TYPICAL;
    job.sa_kind = SCALE_NEAR;
    job.sb_kind = SCALE_NEAR;
    job.a_pad = 0;
    job.b_pad = 0;
    job.d_pad = 0;
    job.sa_pad = 0;
    job.sb_pad = 0;
    job.sd_pad = 0;
    job.a_offset = 0;
    job.b_offset = 0;
    job.d_offset = 0;
    job.s_offset = 0;
    job.b_layout = B_PACKED;
    job.irq = 1'b1;
    jobs.push_back(job);
    env.submit(jobs, 1'b0);
    env.axi.clear_stats();
    tmx_energy_probe::first_step = -1;
    env.doorbell();
    begin
      longint bell = env.axil.last_write_cycle;
      env.run_and_check({"utilization ", label}, 3000000);
      cycles = env.irq_cycle - bell;
      report_phases({"utilization_", label}, bell);
    end
    ideal = longint'((256 + env.lanes - 1) / env.lanes) * ((256 + env.lanes - 1) / env.lanes) *
        ((1024 + terms - 1) / terms);
    utilization = 100.0 * real'(ideal) / real'(cycles);
    tmx_report::info($sformatf(
                     "utilization %s: %0d ideal steps in %0d cycles, peak reads %0d writes %0d",
                     label,
                     ideal,
                     cycles,
                     env.axi.peak_reads,
                     env.axi.peak_writes
                     ));
    report_figure($sformatf("utilization_256x256x1024_%s_pct", label), utilization, "%", ">= 90",
                  utilization >= 90.0);

    // MX output scales leave in one burst per sub-tile row and block
    if (tmx_fp::output_is_mx(fmt_d)) begin
      int scale_bursts = 0;
      int expected = 0;
      // A span that crosses a 4 KB boundary needs a second burst
      for (int row = 0; row < 256; row += env.lanes)
      for (int col = 0; col < 256; col += env.blk) begin
        addr_t first = job.sd_address + addr_t'(longint'(row) * job.sd_stride + col / 32);
        addr_t last = job.sd_address + addr_t'(longint'(row + env.lanes - 1) * job.sd_stride +
                                               (col + env.blk - 1) / 32);
        expected += 1 + int'(last[39:12] != first[39:12]);
      end
      foreach (env.axi.aw_log[i])
      if (env.axi.aw_log[i] >= {job.sd_address[39:6], 6'd0} &&
          env.axi.aw_log[i] < job.sd_address + addr_t'(job.sd_bytes))
        scale_bursts++;
      tmx_report::info($sformatf("utilization %s: %0d scale bursts, %0d expected", label,
                                 scale_bursts, expected));
      // Scale rows that follow each other may share a burst across sub-tile
      // rows, so the bound is one burst per sub-tile row at most.
      if (scale_bursts == 0 || scale_bursts > expected)
        tmx_report::error($sformatf(
                          "MX output scales took %0d bursts, expected at most one per sub-tile row (%0d)",
                          scale_bursts,
                          expected
                          ));
    end
  endtask
endclass
