// Top-level tests of prior C, the drain buffer, long-burst loads and throughput

class tmx_tput_tests extends tmx_energy_tests;
  function new(tmx_env environment);
    super.new(environment);
  endfunction

  task automatic run(string name);
    case (name)
      "prior_c_fence_chain": test_prior_c_fence_chain();
      "prior_c_ragged": test_prior_c_ragged();
      "prior_c_slverr_drain": test_prior_c_slverr_drain();
      "prior_c_abort": test_prior_c_abort();
      "prior_c_switch": test_prior_c_switch();
      "prior_c_multiblock": test_prior_c_multiblock();
      "drain_full_boundary": test_drain_full_boundary();
      "conv_channels": test_conv_channels();
      "trans_ragged": test_trans_ragged();
      "utilization_conv3x3_c64": test_util_conv(64, 1);
      "utilization_conv3x3_c16": test_util_conv(16, 1);
      "utilization_conv3x3_c64_s2": test_util_conv(64, 2);
      "utilization_attn_pv_int8": test_util_trans(OP_ATTN_PV, PAIR_INT8);
      "utilization_gemm_bkn_int8": test_util_trans(OP_GEMM, PAIR_INT8);
      "utilization_attn_pv_mxfp4": test_util_trans(OP_ATTN_PV, PAIR_MXFP4);
      "utilization_int8_prior_c_256": test_util_gemm(PAIR_INT8, ACC_INT32, OUT_INT32, INIT_PRIOR, "int8_prior_c", 80.0);
      "utilization_int8_int8out_256": test_util_gemm(PAIR_INT8, ACC_INT32, OUT_INT8, INIT_BIAS, "int8_int8_out", 90.0);
      "utilization_fp8_e4m3out_256": test_util_gemm(PAIR_FP8, ACC_FP32, OUT_E4M3, INIT_ZERO, "fp8_e4m3_out", 90.0);
      "mxfp4_first_step_events": test_first_step_events();
      default: super.run(name);
    endcase
  endtask

  // Helpers

  // The consumer reads the producer's D as its prior C. Both descriptors are
  // in the ring already, so the consumer's is written again.
  function void take_prior_c(tmx_fp_job consumer, tmx_fp_job producer);
    consumer.c_address = producer.d_address;
    consumer.c_stride  = producer.d_stride;
    env.write_descriptor(consumer, consumer.ring_index);
  endfunction

  // Output format whose elements are the prior C of an accumulation
  static function int c_format(int acc);
    case (acc)
      ACC_INT32: return OUT_INT32;
      ACC_FP16: return OUT_FP16;
      default: return OUT_FP32;
    endcase
  endfunction

  static function tmx_pair_e pair_of_acc(int acc, int round);
    if (acc == ACC_INT32) return PAIR_INT8;
    case (round % 4)
      0: return PAIR_FP8;
      1: return PAIR_MXFP4;
      2: return PAIR_FP16;
      default: return PAIR_BF16;
    endcase
  endfunction

  function longint unsigned c_bytes(tmx_fp_job job);
    int csize = (job.acc == ACC_FP16) ? 2 : 4;
    return longint'(job.m - 1) * job.c_stride + longint'(job.n) * csize;
  endfunction

  // Abort and error tests leave operand bytes unchanged and keep their own ring
  task automatic stop_start();
    memory_mode_from_plusargs();
    env.axi.drain_expected = 1'b1;
    start(8);
  endtask

  // Prior C

  // GEMM, FENCE, GEMM with the first job's D as the second's prior C, in
  // every accumulation. The last round chains three jobs, the third with the
  // fence bit of its own descriptor instead of a FENCE job.
  task automatic test_prior_c_fence_chain();
    int accs[3] = '{ACC_INT32, ACC_FP32, ACC_FP16};
    memory_mode_from_plusargs();
    start(10);
    for (int round = 0; round < 4; round++) begin
      tmx_gemm_job jobs[$];
      tmx_fp_job producer;
      tmx_fp_job consumer;
      tmx_fp_job third;
      int acc = accs[round%3];
      int unsigned m = (round == 1) ? env.blk + 3 : 2 * env.blk + env.lanes + 1;
      int unsigned n = (round == 2) ? env.blk - env.lanes - 1 : 2 * env.blk - 3;
      int unsigned k = (round == 0) ? 70 : 2 * env.chunk_bytes + 24;
      tmx_pair_e pair = pair_of_acc(acc, round);

      producer = fp_job(pair, 0, 0, acc, m, n, k, c_format(acc), (round % 2 == 0) ? INIT_BIAS : INIT_ZERO);
      consumer = fp_job(pair_of_acc(acc, round + 1), 0, 1, acc, m, n, k + 32, c_format(acc), INIT_PRIOR);
      jobs.push_back(producer);
      begin
        tmx_sem_job fence = new(OP_FENCE);
        jobs.push_back(fence);
      end
      jobs.push_back(consumer);
      if (round == 3) begin
        third = fp_job(pair_of_acc(acc, round + 2), 1, 0, acc, m, n, env.chunk_bytes, OUT_BF16,
                       INIT_PRIOR, ACT_RELU);
        third.fence = 1'b1;
        jobs.push_back(third);
      end
      last_irq(jobs);
      env.submit(jobs, 1'b0);
      take_prior_c(consumer, producer);
      if (round == 3) take_prior_c(third, consumer);
      env.doorbell();
      env.run_and_check($sformatf("prior C fence chain %0d", round), 1000000);
    end
  endtask

  // Prior C after a ragged block column of nine sub-tile columns (N = 200 in
  // the shipped build), so the next block row reuses entries that the
  // ragged block left untouched. K of one chunk makes every first update
  // also a final one.
  task automatic test_prior_c_ragged();
    int accs[3] = '{ACC_INT32, ACC_FP32, ACC_FP16};
    int unsigned n = env.blk + 9 * env.lanes;
    memory_mode_from_plusargs();
    start(10);
    for (int round = 0; round < 3; round++) begin
      tmx_gemm_job jobs[$];
      int acc = accs[round];
      int unsigned m = 2 * env.blk + ((round == 1) ? env.lanes + 3 : 0);
      tmx_pair_e pair = pair_of_acc(acc, round);
      int unsigned chunk_k = env.chunk_bytes * 8 / tmx_fp::operand_bits(tmx_fp_job::format_of_pair(pair, 1'b0));
      jobs.push_back(fp_job(pair, 0, 0, acc, m, n, 2 * chunk_k + 40, c_format(acc), INIT_PRIOR));
      jobs.push_back(fp_job(pair, 0, 0, acc, m, n, chunk_k, (acc == ACC_INT32) ? OUT_INT8 : OUT_E4M3,
                            INIT_PRIOR));
      jobs.push_back(fp_job(pair, 1, 1, acc, 3 * env.blk - 1, n, 40, c_format(acc), INIT_PRIOR));
      fp_batch($sformatf("prior C ragged %0d", round), jobs);
    end
  endtask

  // SLVERR or DECERR on a prior C read while the previous job still drains.
  // The previous job must retire complete and the ring halt at the prior-C
  // job. Round 0 fails the first C line, which is read during the previous
  // job's last block, so at least that round must see the error before the
  // previous job's interrupt.
  task automatic test_prior_c_slverr_drain();
    int overlapped = 0;
    stop_start();
    for (int round = 0; round < 4; round++) begin
      tmx_gemm_job jobs[$];
      tmx_fp_job earlier;
      tmx_fp_job failing;
      tmx_gemm_job later;
      int acc = (round % 2 == 0) ? ACC_INT32 : ACC_FP32;
      int code = (round == 2) ? ERR_RD_DECERR : ERR_RD_SLVERR;
      string label = $sformatf("prior C error %0d", round);
      longint done_cycle = -1;
      longint error_cycle = -1;
      bit [31:0] status;
      bit [31:0] low;
      bit [31:0] high;
      addr_t target;

      earlier = fp_job(pair_of_acc(acc, round), 0, 0, acc, 2 * env.blk, 2 * env.blk - 1,
                       env.chunk_bytes + 40, (round == 3) ? OUT_FP16 : c_format(acc), INIT_BIAS);
      failing = fp_job(pair_of_acc(acc, round + 1), 0, 0, acc, 2 * env.blk + 3, env.blk + 9 * env.lanes,
                       60, c_format(acc), INIT_PRIOR);
      later = shaped(env.blk, 9, 40, OUT_INT32);
      earlier.irq = 1'b1;
      failing.irq = 1'b0;
      later.irq = 1'b1;
      jobs.push_back(earlier);
      jobs.push_back(failing);
      jobs.push_back(later);
      env.submit(jobs, 1'b0);

      // First C line, a line of the second block row, or the last one
      case (round)
        0, 2: target = failing.c_address;
        1: target = failing.c_address + addr_t'(longint'(env.blk + 1) * failing.c_stride + 8);
        default: target = failing.c_address + addr_t'(c_bytes(failing) - 1);
      endcase
      env.axi.read_errors[target[39:6]] = (code == ERR_RD_DECERR) ? 2'b11 : 2'b10;
      env.axi.error_bursts.delete();
      env.doorbell();
      begin
        bit found = 1'b0;
        for (int i = 0; i < 400000 && !found; i++) begin
          env.cycles(1);
          if (error_cycle < 0 && env.axi.error_bursts.size() > 0) error_cycle = env.ctl.cycle;
          if (!env.ctl.irq) continue;
          env.axil.read(REG_IRQ_STATUS, status);
          env.axil.write(REG_IRQ_STATUS, status);
          if ((status & IRQ_DONE) != 0 && done_cycle < 0) done_cycle = env.ctl.cycle;
          found = (status & IRQ_ERROR) != 0;
        end
        if (!found) tmx_report::error({label, ": no ERROR interrupt"});
      end
      if (done_cycle < 0) tmx_report::error({label, ": the previous job raised no DONE interrupt"});
      if (error_cycle >= 0 && (done_cycle < 0 || error_cycle < done_cycle)) overlapped++;
      tmx_report::info($sformatf("%s: error response at cycle %0d, previous job done at %0d", label,
                                 error_cycle, done_cycle));

      // The previous job complete, the prior-C job and the next one stopped
      env.axil.expect_reg(REG_RING_HEAD, failing.ring_index, 32'hFFFF, {label, " head"});
      env.axil.read(REG_ERR_ADDR_LO, low);
      env.axil.read(REG_ERR_ADDR_HI, high);
      if (!env.error_address_known({high[7:0], low}))
        tmx_report::error($sformatf("%s: ERR_ADDR %h is not in a failed burst", label, {high[7:0], low}));
      settle_halt(label, code);
      env.axi.read_errors.delete();
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
      env.run_and_check({label, " restart"}, 1000000);
    end
    tmx_report::info($sformatf("prior C error: %0d of 4 rounds failed a C read before the previous job retired",
                               overlapped));
    if (overlapped == 0)
      tmx_report::error("prior C error: no C read failed while the previous job was still running");
  endtask

  // Abort while prior C is being read, at random points after its first C
  // read, then a restart. The second round restarts with a different
  // prior-C job in the head slot.
  task automatic test_prior_c_abort();
    stop_start();
    for (int round = 0; round < 3; round++) begin
      tmx_gemm_job jobs[$];
      tmx_fp_job earlier;
      tmx_fp_job reader;
      int acc = (round == 1) ? ACC_FP16 : (round == 2) ? ACC_FP32 : ACC_INT32;
      string label = $sformatf("prior C abort %0d", round);
      int scanned = 0;
      bit found = 1'b0;

      earlier = fp_job(pair_of_acc(acc, round), 0, 0, acc, 2 * env.blk, 2 * env.blk,
                       env.chunk_bytes + 8, (acc == ACC_INT32) ? OUT_INT8 : OUT_FP32, INIT_BIAS);
      reader = fp_job(pair_of_acc(acc, round + 1), 0, 0, acc, 2 * env.blk + 5, 2 * env.blk - 3,
                      2 * env.chunk_bytes, c_format(acc), INIT_PRIOR);
      jobs.push_back(earlier);
      jobs.push_back(reader);
      earlier.irq = 1'b0;
      reader.irq = 1'b1;
      env.submit(jobs, 1'b0);
      env.axi.log_reads = 1'b1;
      env.axi.ar_log.delete();
      env.doorbell();
      for (int i = 0; i < 400000 && !found; i++) begin
        env.cycles(1);
        for (; scanned < env.axi.ar_log.size(); scanned++) begin
          tmx_read_record record = env.axi.ar_log[scanned];
          if (record.id == 4 && record.address + 64 > reader.c_address &&
              record.address < reader.c_address + addr_t'(c_bytes(reader)))
            found = 1'b1;
        end
      end
      env.axi.log_reads = 1'b0;
      if (!found) begin
        tmx_report::error({label, ": no prior C read seen"});
        return;
      end
      env.cycles((round == 0) ? $urandom_range(8) : $urandom_range(300, 20));
      abort_now(label);
      if (env.head == env.tail) begin
        tmx_report::info({label, ": both jobs retired before the abort, nothing to restart"});
        continue;
      end
      if (round == 1) begin
        tmx_fp_job other = fp_job(PAIR_FP8, 1, 0, ACC_FP32, env.blk + 7, env.blk + 9 * env.lanes,
                                  70, OUT_FP32, INIT_PRIOR);
        other.irq = 1'b1;
        env.place(other);
        env.write_descriptor(other, env.head);
        env.fp_jobs[env.head] = other;
        env.tail = env.advance(env.head);
        env.axil.write(REG_RING_TAIL, env.tail);
      end
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
      env.run_and_check({label, " restart"}, 1000000);
    end
  endtask

  // Jobs with and without prior C back to back, with no gap or fence, in
  // changing formats and accumulations
  task automatic test_prior_c_switch();
    memory_mode_from_plusargs();
    start(10);
    for (int round = 0; round < 2; round++) begin
      tmx_gemm_job jobs[$];
      int unsigned ragged = env.blk + 9 * env.lanes;
      int unsigned wide = 2 * env.blk;
      jobs.push_back(fp_job(PAIR_INT8, 0, 0, ACC_INT32, wide, ragged, env.chunk_bytes + 40, OUT_INT32,
                            INIT_BIAS));
      jobs.push_back(fp_job(PAIR_INT8, 0, 0, ACC_INT32, wide + 1, ragged, 50, OUT_INT8, INIT_PRIOR));
      jobs.push_back(fp_job(PAIR_FP8, 0, 1, ACC_FP32, env.blk + 5, wide, 2 * env.chunk_bytes, OUT_FP32,
                            INIT_ZERO));
      jobs.push_back(fp_job(PAIR_FP8, 1, 1, ACC_FP32, wide, env.blk + 3, 90, OUT_BF16, INIT_PRIOR));
      jobs.push_back(fp_job(PAIR_MXFP4, 0, 0, ACC_FP16, env.blk + 2, wide, 2 * env.chunk_bytes + 64,
                            OUT_FP16, INIT_PRIOR));
      jobs.push_back(fp_job(PAIR_BF16, 0, 0, ACC_FP32, wide, env.blk - 1, 40, OUT_FP32, INIT_BIAS));
      jobs.push_back(fp_job(PAIR_FP16, 0, 0, ACC_FP16, wide - 3, ragged, 72, OUT_E5M2, INIT_PRIOR));
      jobs.push_back(fp_job(PAIR_MX8, 0, 0, ACC_FP32, env.blk, env.blk, env.chunk_bytes, OUT_MXE4M3,
                            INIT_ZERO));
      foreach (jobs[i]) jobs[i].irq = 1'b0;
      fp_batch($sformatf("prior C switch %0d", round), jobs);
      env.axi.set_mode_random(round + 1);
    end
  endtask

  // Multi-block FP16 and FP32 prior C over several chunks, with INT32 beside them
  task automatic test_prior_c_multiblock();
    tmx_gemm_job jobs[$];
    tmx_fp_job job;
    memory_mode_from_plusargs();
    start(8);
    jobs.push_back(fp_job(PAIR_FP16, 0, 0, ACC_FP16, 2 * env.blk + 3, 2 * env.blk + 5, env.chunk_bytes + 24,
                          OUT_FP16, INIT_PRIOR));
    jobs.push_back(fp_job(PAIR_FP16, 0, 0, ACC_FP32, 2 * env.blk, 2 * env.blk + env.lanes, env.chunk_bytes,
                          OUT_FP32, INIT_PRIOR));
    jobs.push_back(fp_job(PAIR_MX8, 0, 1, ACC_FP16, 3 * env.blk - 1, 2 * env.blk, 2 * env.chunk_bytes + 40,
                          OUT_BF16, INIT_PRIOR));
    jobs.push_back(fp_job(PAIR_MXFP4, 0, 0, ACC_FP32, 2 * env.blk + 1, 2 * env.blk + 1,
                          4 * env.chunk_bytes + 64, OUT_FP32, INIT_PRIOR));
    fp_batch("prior C multi-block 16- and 32-bit", jobs);

    // FP32 prior C of mixed sign and size on a cancelling product, so that a
    // C value taken from the wrong entry cannot hide behind a large sum
    jobs.delete();
    job = fp_job(PAIR_BF16, 0, 0, ACC_FP32, 2 * env.blk + 2, 2 * env.blk + 3, 48, OUT_FP32, INIT_PRIOR);
    job.a_profile = PROF_TYPICAL;
    job.b_profile = PROF_TYPICAL;
    fill(job);
    unit_scales(job);
    foreach (job.c_values[i]) job.c_values[i] = tmx_fp::fp32(real'(i % 977) - 400.0);
    jobs.push_back(job);
    jobs.push_back(fp_job(PAIR_INT8, 0, 0, ACC_INT32, 2 * env.blk + 7, 2 * env.blk + 2,
                          3 * env.chunk_bytes + 1, OUT_INT32, INIT_PRIOR));
    fp_batch("prior C multi-block FP32 and INT32", jobs);
  endtask

  // Drain buffer

  // The write path slows to a crawl, so the finals of a one-chunk job of
  // four blocks fill the drain buffer. The next job, of another output format and
  // accumulation, starts at once, and the round after that puts a prior-C
  // job at the boundary. CNT_STALL_DRAIN shows that finals did wait for
  // the drain buffer in each round.
  task automatic test_drain_full_boundary();
    int mxfp4_k = 2 * env.chunk_bytes;
    start(8);
    for (int round = 0; round < 3; round++) begin
      tmx_gemm_job jobs[$];
      bit [31:0] drain_stalls;
      env.axi.set_mode_random(1);
      env.axi.w_ready_pct = (round == 2) ? 25 : 12;
      env.axi.write_latency_min = 150;
      env.axi.write_latency_max = 300;
      // Clearing the counters clears the retired-job count as well
      env.axil.write(REG_CNT_CTRL, 1);
      env.jobs_retired = 0;
      case (round)
        0: begin
          jobs.push_back(fp_job(PAIR_MXFP4, 0, 0, ACC_FP32, 2 * env.blk, 2 * env.blk, mxfp4_k, OUT_FP32));
          jobs.push_back(fp_job(PAIR_INT8, 0, 0, ACC_INT32, env.blk + 3, env.blk - env.lanes, 40, OUT_INT8,
                                INIT_BIAS, ACT_RELU));
          jobs.push_back(fp_job(PAIR_FP16, 0, 0, ACC_FP16, env.blk, env.blk + 1, 24, OUT_BF16));
        end
        1: begin
          jobs.push_back(fp_job(PAIR_FP8, 0, 0, ACC_FP32, 2 * env.blk, 2 * env.blk, env.chunk_bytes, OUT_FP32));
          jobs.push_back(fp_job(PAIR_INT8, 0, 0, ACC_INT32, env.blk + 1, env.blk + 9 * env.lanes, 100,
                                OUT_INT32, INIT_PRIOR));
          jobs.push_back(fp_job(PAIR_MX8, 0, 0, ACC_FP16, env.blk, env.blk, 64, OUT_MXE5M2));
        end
        default: begin
          jobs.push_back(fp_job(PAIR_MXFP4, 0, 0, ACC_FP16, env.blk + env.lanes, 2 * env.blk, mxfp4_k,
                                OUT_FP32, INIT_BIAS));
          jobs.push_back(fp_job(PAIR_BF16, 0, 0, ACC_FP32, env.blk, 2 * env.blk, 8, OUT_MXFP4));
          jobs.push_back(fp_job(PAIR_INT8, 0, 0, ACC_INT32, 7, env.blk, env.chunk_bytes + 3, OUT_E4M3,
                                INIT_BIAS));
        end
      endcase
      foreach (jobs[i]) jobs[i].irq = 1'b0;
      last_irq(jobs);
      env.submit(jobs);
      env.run_and_check($sformatf("drain full boundary %0d", round), 3000000);
      env.axil.read(REG_CNT_STALL_DRAIN, drain_stalls);
      tmx_report::info($sformatf("drain full boundary %0d: %0d drain stall cycles", round, drain_stalls));
      if (drain_stalls == 0)
        tmx_report::error($sformatf("drain full boundary %0d: no final step waited for the drain buffer", round));
    end
  endtask

  // Convolutions and transposed loads

  // Channel counts whose taps fill a whole line, half a line or one and a
  // half lines, at strides 1 and 2, and 48 channels at stride 2 with
  // dilation 2. Odd rounds start A and the output off their lines and pad
  // the rows. INT8 jobs go to ConvInteger with +VECTORS.
  task automatic test_conv_channels();
    int channels[5] = '{16, 32, 48, 64, 48};
    memory_mode_from_plusargs();
    full_semantics();
    start(8);
    foreach (channels[c]) begin
      for (int stride = 1; stride <= 2; stride++) begin
        tmx_gemm_job jobs[$];
        tmx_nn_job job;
        int unsigned dilation = (c == 4) ? 2 : 1;
        int unsigned side = (stride == 1) ? 8 : 13;
        if (c == 4 && stride == 1) continue;
        job = nn_job(OP_CONV, (channels[c] == 32) ? PAIR_MXFP4 : PAIR_INT8);
        if (channels[c] != 32) begin
          job.fmt_d = (stride == 1) ? OUT_INT8 : OUT_INT32;
          job.init = INIT_BIAS;
          job.act = ACT_NONE;
        end
        if (stride == 1) begin
          job.a_pad = 0;
          job.a_offset = 0;
          job.d_pad = 0;
          job.d_offset = 0;
        end
        set_conv(job, (stride == 2) ? 2 : 1, side, side, channels[c], (c % 2 == 0) ? env.blk + 8 : 24, 3,
                 3, stride, stride, dilation, dilation, dilation, dilation);
        jobs.push_back(job);
        nn_batch($sformatf("conv %0d channels stride %0d dilation %0d", channels[c], stride, dilation),
                 jobs, 2000000);
      end
    end
  endtask

  // Transposed B of 4-, 8- and 16-bit elements with ragged N and K under
  // long read latency and backpressure on every read channel
  task automatic test_trans_ragged();
    tmx_pair_e pairs[6] = '{PAIR_FP4, PAIR_MXFP4, PAIR_INT8, PAIR_FP8, PAIR_FP16, PAIR_BF16};
    full_semantics();
    start(8);
    foreach (pairs[p]) begin
      tmx_gemm_job jobs[$];
      tmx_nn_job job;
      int unsigned bits = tmx_fp::operand_bits(tmx_fp_job::format_of_pair(pairs[p], 1'b0));
      int unsigned chunk_k = env.chunk_bytes * 8 / bits;
      env.axi.set_mode_random(2);
      env.axi.read_latency_min = 60 + 20 * p;
      env.axi.read_latency_max = 250;
      env.axi.r_valid_pct = 35 + 5 * p;
      env.axi.ar_ready_pct = 40;
      env.axi.id_extra_latency[2] = (p % 2 == 0) ? 80 : 0;
      job = trans_job(OP_ATTN_PV, pairs[p], 2, 11, env.blk + 2 * p + 1, chunk_k + 8 * p + 5);
      jobs.push_back(job);
      job = trans_job(OP_GEMM, pairs[p], 1, env.lanes + 3, 2 * env.blk - 2 * p - 1, 2 * chunk_k + 17);
      jobs.push_back(job);
      job = trans_job(OP_ATTN_PV, pairs[p], 3, 9, env.lanes + 1, 31);
      jobs.push_back(job);
      nn_batch($sformatf("transposed %s ragged", pairs[p].name()), jobs, 2000000);
    end
    for (int i = 0; i < 16; i++) env.axi.id_extra_latency[i] = 0;
  endtask

  // Throughput under the conditions of the GEMM targets: first read beat 120
  // cycles after the address, write response 48 cycles after the last beat,
  // three beats in four, counted from the doorbell to the interrupt

  // Array steps of an M x N x K job with the given terms per step
  function longint ideal_steps(longint m, longint n, longint k, int terms);
    return ((m + env.lanes - 1) / env.lanes) * ((n + env.lanes - 1) / env.lanes) * ((k + terms - 1) / terms);
  endfunction

  // Doorbell cycle of the last measured job
  longint measure_bell;

  // A target of zero means the figure is reported without a target
  task automatic measure(tmx_fp_job job, string name, longint ideal, real target);
    tmx_gemm_job jobs[$];
    longint cycles;
    real utilization;
    job.irq = 1'b1;
    jobs.push_back(job);
    env.submit(jobs, 1'b0);
    env.axi.clear_stats();
    tmx_energy_probe::first_step = -1;
    env.doorbell();
    begin
      longint bell = env.axil.last_write_cycle;
      measure_bell = bell;
      env.run_and_check(name, 4000000);
      cycles = env.irq_cycle - bell;
      report_phases(name, bell);
    end
    utilization = 100.0 * real'(ideal) / real'(cycles);
    tmx_report::info($sformatf("%s: %0d ideal steps in %0d cycles, peak reads %0d writes %0d", name, ideal,
                               cycles, env.axi.peak_reads, env.axi.peak_writes));
    if (target > 0.0)
      report_figure({name, "_pct"}, utilization, "%", $sformatf(">= %0.0f", target), utilization >= target);
    else $display("RESULT %s_pct = %0.2f %% (no stated target)", name, utilization);
  endtask

  function void target_layout(tmx_fp_job job);
    job.a_profile = PROF_TYPICAL;
    job.b_profile = PROF_TYPICAL;
    job.sa_kind = SCALE_NEAR;
    job.sb_kind = SCALE_NEAR;
    job.a_pad = 0;
    job.b_pad = 0;
    job.d_pad = 0;
    job.c_pad = 0;
    job.sa_pad = 0;
    job.sb_pad = 0;
    job.sd_pad = 0;
    job.a_offset = 0;
    job.b_offset = 0;
    job.d_offset = 0;
    job.c_offset = 0;
    job.s_offset = 0;
    job.b_layout = B_PACKED;
  endfunction

  // 3x3 INT8 convolution, padding 1, 128 output channels, 32x32 output,
  // NHWC, requantized INT8 output. Only 64 channels at stride 1 has a target.
  task automatic test_util_conv(int unsigned channels, int unsigned stride);
    tmx_nn_job job;
    int unsigned side = 32 * stride;
    env.axi.set_mode_fixed();
    full_semantics();
    start(4);
    job = nn_job(OP_CONV, PAIR_INT8);
    target_layout(job);
    job.batch_pad = 0;
    job.fmt_d = OUT_INT8;
    job.init = INIT_BIAS;
    job.act = ACT_NONE;
    set_conv(job, 1, side, side, channels, 128, 3, 3, stride, stride, 1, 1, 1, 1);
    if (job.m != 1024) tmx_report::error($sformatf("convolution gives %0d output pixels, not 1024", job.m));
    measure(job, $sformatf("utilization_conv3x3_c%0d_s%0d", channels, stride), ideal_steps(job.m, job.n, job.k, 32),
            (channels == 64 && stride == 1) ? 85.0 : 0.0);
  endtask

  // P of 256 x 1024 times V of 1024 rows by 128 columns, in a tensor whose
  // rows are 1 KB apart so that they never merge. Only INT8 ATTN_PV has a target.
  task automatic test_util_trans(int opcode, tmx_pair_e pair);
    tmx_nn_job job;
    int terms = (pair == PAIR_MXFP4) ? 64 : 32;
    string name;
    // String literals of a conditional are padded to one width by the
    // simulator, so the parts of the name are assigned one by one
    string kind = "gemm_bkn";
    string format = "mxfp4";
    env.axi.set_mode_fixed();
    full_semantics();
    start(4);
    job = trans_job(opcode, pair, 1, 256, 128, 1024);
    target_layout(job);
    job.batch_pad = 0;
    job.b_pad = 1024 - 128 * tmx_fp::operand_bits(job.fmt_b) / 8;
    job.acc = (pair == PAIR_INT8) ? ACC_INT32 : ACC_FP32;
    job.fmt_d = (pair == PAIR_INT8) ? OUT_INT8 : OUT_BF16;
    job.init = INIT_ZERO;
    job.act = ACT_NONE;
    job.make_params();
    if (opcode == OP_ATTN_PV) kind = "attn_pv";
    if (pair == PAIR_INT8) format = "int8";
    name = {"utilization_", kind, "_", format};
    measure(job, name, ideal_steps(256, 128, 1024, terms),
            (opcode == OP_ATTN_PV && pair == PAIR_INT8) ? 70.0 : 0.0);
  endtask

  // 256x256x1024 GEMM with a narrow output or an INT32 prior C
  task automatic test_util_gemm(tmx_pair_e pair, int acc, int fmt_d, int init, string label, real target);
    tmx_fp_job job;
    env.axi.set_mode_fixed();
    start(4);
    job = fp_job(pair, 0, 0, acc, 256, 256, 1024, fmt_d, init);
    target_layout(job);
    measure(job, {"utilization_256x256x1024_", label}, ideal_steps(256, 256, 1024, (pair == PAIR_MXFP4) ? 64 : 32),
            target);
  endtask

  // Read IDs of the interface specification
  localparam bit [3:0] ID_COMMAND = 4'd0;
  localparam bit [3:0] ID_A = 4'd1;
  localparam bit [3:0] ID_B = 4'd2;
  localparam bit [3:0] ID_SCALE = 4'd3;
  localparam bit [3:0] ID_PARAM = 4'd4;

  // Cycle after the doorbell at which the first `beats` beats on one read ID
  // are all in. Bursts of one ID return in order.
  function longint beats_in(bit [3:0] id, int beats, longint bell);
    int seen = 0;
    foreach (env.axi.ar_log[i]) begin
      tmx_read_record record = env.axi.ar_log[i];
      if (record.id != id) continue;
      seen += record.len + 1;
      if (seen >= beats) return (record.done_cycle < 0) ? -1 : record.done_cycle - bell;
    end
    return -1;
  endfunction

  // Last burst on one read ID whose data was all in before the given cycle
  function longint last_in_before(bit [3:0] id, longint cycle, longint bell);
    longint last = -1;
    foreach (env.axi.ar_log[i])
    if (env.axi.ar_log[i].id == id && env.axi.ar_log[i].done_cycle >= 0 &&
        env.axi.ar_log[i].done_cycle - bell < cycle && env.axi.ar_log[i].done_cycle - bell > last)
      last = env.axi.ar_log[i].done_cycle - bell;
    return last;
  endfunction

  // Start-up of the FP32-out MXFP4 job, event by event: descriptor, first A
  // row group, B tile, scales and column parameters of the first chunk, and
  // the first step. The first step must come after the operands and scales.
  task automatic test_first_step_events();
    tmx_fp_job job;
    longint bell;
    longint step;
    longint a_issued = -1;
    int a_seen = 0;
    int group_beats = env.lanes * env.chunk_bytes / 64;
    int tile_beats = env.blk * env.chunk_bytes / 64;
    // A scales are read as one span over the tile's rows, B scales packed
    int chunk_scales = 2 * env.chunk_bytes / 32;
    int scale_beats;
    longint events[string];
    env.axi.set_mode_fixed();
    start(4);
    job = fp_job(PAIR_MXFP4, 0, 0, ACC_FP32, 256, 256, 1024, OUT_FP32);
    target_layout(job);
    scale_beats = int'(((env.blk - 1) * job.sa_stride + chunk_scales + 63) / 64) + env.blk * chunk_scales / 64;
    env.axi.log_reads = 1'b1;
    env.axi.ar_log.delete();
    measure(job, "mxfp4_first_step_events", ideal_steps(256, 256, 1024, 64), 0.0);
    env.axi.log_reads = 1'b0;
    bell = measure_bell;
    step = tmx_energy_probe::first_step + env.ctl.cycle - tmx_energy_probe::clock - bell;

    foreach (env.axi.ar_log[i])
    if (env.axi.ar_log[i].id == ID_A && a_seen < group_beats) begin
      a_seen += env.axi.ar_log[i].len + 1;
      a_issued = env.axi.ar_log[i].cycle - bell;
    end
    events["descriptor_in"] = beats_in(ID_COMMAND, 1, bell);
    events["a_first_address"] = env.axi.id_first_ar[ID_A] - bell;
    events["a_group_issued"] = a_issued;
    events["a_group_in"] = beats_in(ID_A, group_beats, bell);
    events["b_first_address"] = env.axi.id_first_ar[ID_B] - bell;
    events["b_tile_in"] = beats_in(ID_B, tile_beats, bell);
    events["scales_in"] = beats_in(ID_SCALE, scale_beats, bell);
    events["param_first_address"] = env.axi.id_first_ar[ID_PARAM] - bell;
    events["params_in"] = last_in_before(ID_PARAM, step, bell);
    foreach (events[name]) begin
      $display("RESULT mxfp4_first_step_events_%s = %0d cycles (no stated target)", name, events[name]);
      if (events[name] < 0) tmx_report::error($sformatf("first step events: no %s seen", name));
    end
    foreach (events[name])
    if (name inside {"a_group_in", "b_tile_in", "scales_in"} && events[name] >= step)
      tmx_report::error($sformatf("first step at %0d, before %s at %0d", step, name, events[name]));
  endtask
endclass
