// Top-level tests

class tmx_tests;
  tmx_env env;
  virtual tmx_ctl_if ctl;

  function new(tmx_env environment);
    env = environment;
    ctl = environment.ctl;
  endfunction

  task automatic run(string name);
    case (name)
      "model_selftest": test_model_selftest();
      "int8_smoke": test_smoke();
      "int8_random": test_random();
      "csr_access": test_csr();
      "reject_unsupported": test_reject();
      "ring_wrap": test_ring_wrap();
      "fence_chain": test_fence_chain();
      "address_carry": test_address_carry();
      "ring_control": test_ring_control();
      "int8_edge_block": test_edge_block();
      "int8_sparse_zeros": test_sparse();
      "zero_groups_first_last": test_zero_edges();
      "two_blocks_params": test_params();
      "abort_restart": test_abort();
      "slverr_restart": test_slverr();
      "abort_during_error": test_abort_during_error();
      "enable_toggle": test_enable_toggle();
      "err_overlap_predecessor": test_error_overlap();
      "reset_mid_traffic": test_reset_mid();
      "reset_first_cycle": test_reset_first();
      "reset_waiting_valids": test_reset_waiting();
      "reset_one_edge": test_reset_one_edge();
      "qchannel_idle_accept": test_qch_idle();
      "qchannel_busy_deny": test_qch_busy();
      "qchannel_access_wakes": test_qch_wake();
      "qchannel_doorbell_deny": test_qch_doorbell();
      "qchannel_random": test_qch_random();
      "latency_64x64x64": test_latency64();
      "utilization_256x256x1024": test_util256();
      "sparse_random": test_sparse_random();
      "sparse_dense_equiv": test_sparse_dense_equiv();
      default: tmx_report::error($sformatf("unknown test %s", name));
    endcase
  endtask

  task automatic start(int unsigned ring_size = 8);
    env.reset(10);
    env.cycles(4);
    env.setup_ring(ring_size);
  endtask

  function void memory_mode_from_plusargs();
    string mode;
    if (!$value$plusargs("MEM=%s", mode)) mode = "random";
    case (mode)
      "fast": env.axi.set_mode_fast();
      "fixed": env.axi.set_mode_fixed();
      "random": env.axi.set_mode_random(0);
      "throttle": env.axi.set_mode_random(2);
      default: tmx_report::error($sformatf("unknown memory mode %s", mode));
    endcase
    tmx_report::info($sformatf("memory mode %s", mode));
  endfunction

  function tmx_gemm_job shaped(int unsigned m, int unsigned n, int unsigned k, int fmt_d,
                               int init = INIT_ZERO, int act = ACT_NONE);
    tmx_gemm_job job = env.random_job();
    job.fmt_d = fmt_d;
    job.init  = init;
    job.act   = act;
    job.set_shape(m, n, k);
    return job;
  endfunction

  function void last_irq(tmx_gemm_job jobs[$]);
    if (jobs.size() > 0) jobs[jobs.size()-1].irq = 1'b1;
  endfunction

  task automatic batch(string label, tmx_gemm_job jobs[$]);
    last_irq(jobs);
    env.submit(jobs);
    env.run_and_check(label);
  endtask

  function void expect_requantize(int acc_value, int mult, int shift, int act, int clamp_lo,
                                  int clamp_hi, int expected);
    int got = tmx_model::requantize(acc_value, mult, shift, act, clamp_lo, clamp_hi);
    if (got != expected)
      tmx_report::error($sformatf(
                        "requantize(%0d, %0d, %0d, act %0d) = %0d, expected %0d",
                        acc_value,
                        mult,
                        shift,
                        act,
                        got,
                        expected
                        ));
  endfunction

  // Hand-worked values for the model, no design involved
  task automatic test_model_selftest();
    tmx_model model = new(env.lanes, env.spm_kb);
    tmx_desc desc = new();
    byte unsigned bytes[];
    int expected[4];

    // Worked examples of the numerical specification
    begin
      int failed = tmx_model_selfcheck();
      if (failed != 0)
        tmx_report::error($sformatf("model self-check: %0d worked examples fail", failed));
    end

    // acc, mult, shift, activation, clamp bounds, expected
    expect_requantize(5, 1, 1, ACT_NONE, 0, 0, 2);
    expect_requantize(7, 1, 1, ACT_NONE, 0, 0, 4);
    expect_requantize(-5, 1, 1, ACT_NONE, 0, 0, -2);
    expect_requantize(-7, 1, 1, ACT_NONE, 0, 0, -4);
    expect_requantize(6, 1, 2, ACT_NONE, 0, 0, 2);
    expect_requantize(10, 1, 2, ACT_NONE, 0, 0, 2);
    expect_requantize(-6, 1, 2, ACT_NONE, 0, 0, -2);
    expect_requantize(-10, 1, 2, ACT_NONE, 0, 0, -2);
    expect_requantize(11, 1, 2, ACT_NONE, 0, 0, 3);
    expect_requantize(1000, 1, 0, ACT_NONE, 0, 0, 127);
    expect_requantize(-1000, 1, 0, ACT_NONE, 0, 0, -128);
    expect_requantize(-20, 3, 1, ACT_RELU, 0, 0, 0);
    expect_requantize(50, 1, 0, ACT_CLAMP, -10, 20, 20);
    expect_requantize(-50, 1, 0, ACT_CLAMP, -10, 20, -10);
    expect_requantize(5, 1, 0, ACT_CLAMP, 10, -10, -10);
    expect_requantize(32'h7FFF_FFFF, 32'h7FFF_FFFF, 62, ACT_NONE, 0, 0, 1);
    expect_requantize(32'h8000_0000, 32'h8000_0000, 63, ACT_NONE, 0, 0, 0);
    expect_requantize(32'h8000_0000, 32'h7FFF_FFFF, 63, ACT_NONE, 0, 0, 0);
    expect_requantize(32'h8000_0000, 32'h8000_0000, 62, ACT_NONE, 0, 0, 1);
    expect_requantize(32'h8000_0000, 32'h7FFF_FFFF, 62, ACT_NONE, 0, 0, -1);
    expect_requantize(32'h8000_0000, 1, 31, ACT_NONE, 0, 0, -1);
    expect_requantize(32'h4000_0000, 1, 31, ACT_NONE, 0, 0, 0);
    expect_requantize(32'hC000_0000, 1, 31, ACT_NONE, 0, 0, 0);
    expect_requantize(3, 32'h4000_0000, 31, ACT_NONE, 0, 0, 2);
    expect_requantize(5, 32'h4000_0000, 31, ACT_NONE, 0, 0, 2);
    expect_requantize(100, -1, 0, ACT_NONE, 0, 0, -100);

    // 2x2x3 GEMM with bias and a wrapping column, B stored plain with a padded row
    bytes = '{1, 2, 8'hFF, 0, 3, 4};
    model.image.write_bytes(40'h10_0000_0010, bytes);
    bytes = '{5, 6, 7, 0, 8'hF8, 8'h80, 8'h7F, 9};
    model.image.write_bytes(40'h10_0000_1000, bytes);
    model.image.write_word(40'h10_0000_2000, 32'd10);
    model.image.write_word(40'h10_0000_2010, 32'h7FFF_FFFF);
    desc.m = 2;
    desc.n = 2;
    desc.k = 3;
    desc.fmt_d = OUT_INT32;
    desc.init = INIT_BIAS;
    desc.act = ACT_NONE;
    desc.a = 40'h10_0000_0010;
    desc.a_stride = 3;
    desc.b = 40'h10_0000_1000;
    desc.b_stride = 4;
    desc.b_blk_stride = 4 * model.blk;
    desc.b_chunk_stride = model.chunk_bytes;
    desc.d = 40'h10_0000_3001;
    desc.d_stride = 12;
    desc.p = 40'h10_0000_2000;
    model.execute(desc, 1'b0);
    // A = [1 2 -1; 0 3 4], B columns [5 6 7] and [-8 -128 127]
    expected = '{
        10 + 5 + 12 - 7,
        32'h7FFF_FFFF + (-8 - 256 - 127),
        10 + 18 + 28,
        32'h7FFF_FFFF + (-384 + 508)
    };
    for (int i = 0; i < 4; i++) begin
      int got = int'(model.image.read_word(40'h10_0000_3001 + addr_t'(12 * (i / 2) + 4 * (i % 2))));
      if (got != expected[i])
        tmx_report::error($sformatf(
                          "model GEMM element %0d = %0d, expected %0d", i, got, expected[i]));
    end
    begin
      line_t untouched = tmx_mem::background(34'(40'h10_0000_3009 >> 6));
      if (model.image.read_byte(40'h10_0000_3009) != untouched[79:72])
        tmx_report::error("model wrote a byte between D rows");
    end
    tmx_report::info("model self-test: requantization cases and one GEMM checked");
  endtask

  // Enable, head writes while running, and interrupt masking
  task automatic test_ring_control();
    tmx_gemm_job jobs[$];
    tmx_ring_result expected;
    bit [31:0] value;
    bit ok;
    int reads_before;
    memory_mode_from_plusargs();
    start(6);

    // Doorbell with ENABLE clear: PENDING only, no traffic
    env.axil.write(REG_CTRL, 0);
    jobs.push_back(shaped(env.blk + 2, 9, 70, OUT_INT32));
    jobs.push_back(shaped(5, env.blk + 1, 40, OUT_INT8, INIT_BIAS, ACT_RELU));
    jobs[0].irq  = 1'b0;
    jobs[1].irq  = 1'b1;
    reads_before = env.axi.reads_seen;
    env.submit(jobs);
    env.cycles(300);
    if (env.axi.reads_seen != reads_before)
      tmx_report::error($sformatf("%0d reads with ENABLE clear", env.axi.reads_seen - reads_before
                        ));
    env.axil.expect_reg(REG_STATUS, STATUS_PENDING, STATUS_PENDING | STATUS_BUSY,
                        "doorbell while disabled");

    // Interrupt masked: DONE is recorded, irq stays low
    env.axil.write(REG_IRQ_ENABLE, IRQ_ERROR | IRQ_ABORT);
    env.axil.write(REG_CTRL, CTRL_ENABLE);
    expected = env.predict();

    // A head write and a restart while the ring runs are ignored
    env.cycles(50);
    env.axil.write(REG_RING_HEAD, 32'h4);
    env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
    env.axil.poll(REG_RING_HEAD, 32'hFFFF, expected.head, 400, value, ok);
    if (!ok)
      tmx_report::error($sformatf("ring control: head %0d, expected %0d", value, expected.head));
    if (ctl.irq) tmx_report::error("irq high with DONE masked");
    env.axil.expect_reg(REG_IRQ_STATUS, IRQ_DONE, IRQ_DONE, "DONE recorded while masked");
    env.axil.write(REG_IRQ_ENABLE, IRQ_DONE | IRQ_ERROR | IRQ_ABORT);
    env.cycles(2);
    if (!ctl.irq) tmx_report::error("irq low after DONE was enabled");
    env.axil.write(REG_IRQ_STATUS, IRQ_DONE);
    env.finish_batch("ring control", expected);

    // Head write while disabled and idle drops the pending slot
    jobs.delete();
    env.axil.write(REG_CTRL, 0);
    jobs.push_back(shaped(7, 7, 7, OUT_INT32));
    env.submit(jobs);
    env.axil.write(REG_RING_HEAD, env.tail);
    env.axil.expect_reg(REG_RING_HEAD, env.tail, 32'hFFFF, "head write while disabled");
    env.axil.expect_reg(REG_STATUS, 0, STATUS_PENDING, "no pending work after the head write");
    // The dropped job never runs, so its output area must stay as it was
    env.head = env.tail;
    env.axil.write(REG_CTRL, CTRL_ENABLE);
    env.cycles(300);
    jobs.delete();
    jobs.push_back(shaped(6, 10, 33, OUT_INT8, INIT_BIAS, ACT_CLAMP));
    batch("after a dropped slot", jobs);
  endtask

  // Operands and outputs across a 4 GB boundary, wide strides and a long K
  task automatic test_address_carry();
    tmx_gemm_job jobs[$];
    tmx_gemm_job job;
    memory_mode_from_plusargs();
    start(8);
    env.next_free = 40'h13_FFFE_0000 + addr_t'($urandom_range(255) * 64);
    job = shaped(env.blk + 5, env.blk + 3, 2 * env.chunk_bytes + 7, OUT_INT32, INIT_BIAS);
    job.a_pad = 20000 + $urandom_range(5000);
    job.b_pad = 3000 + $urandom_range(100);
    job.d_pad = 9000 + $urandom_range(100);
    job.irq = 1'b0;
    jobs.push_back(job);
    job = shaped(20, 24, 12 * env.chunk_bytes + 19, OUT_INT8, INIT_BIAS, ACT_RELU);
    job.irq = 1'b0;
    jobs.push_back(job);
    batch("across 4 GB", jobs);

    // Output rows that straddle the boundary itself; the area there holds
    // background data that the model knows as well
    jobs.delete();
    job = shaped(6, 50, 40, OUT_INT32, INIT_ZERO);
    job.d_pad = 13;
    job.irq = 1'b1;
    env.place(job);
    job.d_address = 40'h14_FFFF_FF00 + addr_t'($urandom_range(63));
    env.write_descriptor(job, env.tail);
    env.tail = env.advance(env.tail);
    env.doorbell();
    env.run_and_check("output across 4 GB");
  endtask

  // A job that reads what the previous one wrote, ordered by its fence bit
  task automatic test_fence_chain();
    memory_mode_from_plusargs();
    start(8);
    for (int round = 0; round < 3; round++) begin
      int columns = 40 + $urandom_range(40);
      int depth = 50 + $urandom_range(100);
      tmx_gemm_job first = shaped(env.blk + 3, columns, depth, OUT_INT8, INIT_BIAS, ACT_NONE);
      tmx_gemm_job second = shaped(
          env.blk + 3, 5 + $urandom_range(30), first.n, OUT_INT32, INIT_ZERO
      );
      tmx_gemm_job jobs[$];
      first.irq = 1'b0;
      second.irq = 1'b1;
      second.fence = 1'b1;
      env.place(first);
      env.place(second);
      second.a_address = first.d_address;
      second.a_stride  = first.d_stride;
      jobs.push_back(first);
      jobs.push_back(second);
      foreach (jobs[i]) begin
        env.write_descriptor(jobs[i], env.tail);
        env.tail = env.advance(env.tail);
        tmx_report::info($sformatf("job at slot %0d: %s", jobs[i].ring_index, jobs[i].describe()));
      end
      env.doorbell();
      env.run_and_check($sformatf("fence chain %0d", round));
    end
  endtask

  // One small INT32 job, then one requantized INT8 job with bias and ReLU
  task automatic test_smoke();
    tmx_gemm_job jobs[$];
    memory_mode_from_plusargs();
    start();
    jobs.push_back(shaped(env.blk, env.blk, env.chunk_bytes, OUT_INT32));
    batch("smoke int32", jobs);
    jobs.delete();
    jobs.push_back(shaped(env.blk / 2 + 3, env.blk - 5, 40, OUT_INT8, INIT_BIAS, ACT_RELU));
    batch("smoke int8", jobs);
  endtask

  // Random jobs in random batches, several doorbells per batch
  task automatic test_random();
    int batches;
    if (!$value$plusargs("BATCHES=%d", batches)) batches = 6;
    memory_mode_from_plusargs();
    start(4 + $urandom_range(6));
    for (int b = 0; b < batches; b++) begin
      tmx_gemm_job jobs[$];
      int count = 1 + $urandom_range((env.ring_size - 2 < 4) ? env.ring_size - 2 : 4);
      for (int i = 0; i < count; i++) jobs.push_back(env.random_job());
      last_irq(jobs);
      if (count > 1 && $urandom_range(1)) begin
        tmx_gemm_job first[$];
        tmx_gemm_job rest [$];
        for (int i = 0; i < count; i++)
        if (i < count / 2) first.push_back(jobs[i]);
        else rest.push_back(jobs[i]);
        env.submit(first);
        env.cycles($urandom_range(300));
        env.submit(rest);
      end else begin
        env.submit(jobs);
      end
      env.run_and_check($sformatf("random batch %0d", b));
      if ($urandom_range(3) == 0) env.axi.set_mode_random($urandom_range(5));
    end
  endtask

  // Register reset values and access rules
  task automatic test_csr();
    bit [31:0] value;
    env.reset(10);
    env.cycles(2);
    env.axil.expect_reg(REG_ID, ID_VALUE, '1, "ID");
    env.axil.expect_reg(REG_CONFIG, env.model.config_value(), '1, "CONFIG");
    env.axil.expect_reg(REG_CTRL, 0, '1, "CTRL reset");
    env.axil.expect_reg(REG_STATUS, 0, '1, "STATUS reset");
    env.axil.expect_reg(REG_RING_BASE_LO, 0, '1, "RING_BASE_LO reset");
    env.axil.expect_reg(REG_RING_BASE_HI, 0, '1, "RING_BASE_HI reset");
    env.axil.expect_reg(REG_RING_SIZE, 0, '1, "RING_SIZE reset");
    env.axil.expect_reg(REG_RING_HEAD, 0, '1, "RING_HEAD reset");
    env.axil.expect_reg(REG_RING_TAIL, 0, '1, "RING_TAIL reset");
    env.axil.expect_reg(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS reset");
    env.axil.expect_reg(REG_IRQ_ENABLE, 0, '1, "IRQ_ENABLE reset");
    env.axil.expect_reg(REG_ERR_CODE, 0, '1, "ERR_CODE reset");
    env.axil.expect_reg(REG_ERR_INDEX, 0, '1, "ERR_INDEX reset");
    env.axil.expect_reg(REG_ERR_ADDR_LO, 0, '1, "ERR_ADDR_LO reset");
    env.axil.expect_reg(REG_ERR_ADDR_HI, 0, '1, "ERR_ADDR_HI reset");
    env.axil.expect_reg(REG_IDLE_DELAY, 256, '1, "IDLE_DELAY reset");
    env.axil.expect_reg(REG_CNT_JOBS, 0, '1, "CNT_JOBS reset");
    env.axil.expect_reg(REG_CNT_CTRL, 0, '1, "CNT_CTRL reads 0");

    // Unmapped space reads 0 and ignores writes
    env.axil.write(12'h0F0, 32'hDEAD_BEEF);
    env.axil.expect_reg(12'h0F0, 0, '1, "unmapped");
    env.axil.expect_reg(12'hFFC, 0, '1, "unmapped top");

    // Field masks and byte strobes
    env.axil.write(REG_RING_BASE_LO, 32'hFFFF_FFFF);
    env.axil.expect_reg(REG_RING_BASE_LO, 32'hFFFF_FFC0, '1, "RING_BASE_LO low bits");
    env.axil.write(REG_RING_BASE_LO, 32'h1234_5678, 4'b0101);
    env.axil.expect_reg(REG_RING_BASE_LO, 32'hFF34_FF40, '1, "RING_BASE_LO strobes");
    env.axil.write(REG_RING_BASE_HI, 32'hFFFF_FFA5);
    env.axil.expect_reg(REG_RING_BASE_HI, 32'h0000_00A5, '1, "RING_BASE_HI width");
    env.axil.write(REG_RING_SIZE, 32'hABCD_0007);
    env.axil.expect_reg(REG_RING_SIZE, 32'h0000_0007, '1, "RING_SIZE width");
    env.axil.write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    env.axil.expect_reg(REG_IRQ_ENABLE, 32'h7, '1, "IRQ_ENABLE width");
    env.axil.write(REG_IDLE_DELAY, 32'h0001_0040, 4'b0001);
    env.axil.expect_reg(REG_IDLE_DELAY, 32'h0000_0140, '1, "IDLE_DELAY strobe");
    env.axil.write(REG_CTRL, CTRL_ABORT | CTRL_RESTART);
    env.axil.read(REG_CTRL, value);
    if (value[2:1] != 0) tmx_report::error($sformatf("CTRL pulses read back as %h", value));
    env.cycles(20);
    env.axil.expect_reg(REG_STATUS, STATUS_HALTED, STATUS_HALTED,
                        "ABORT and RESTART in one write leave the ring halted");
    env.axil.write(REG_ID, 32'h0);
    env.axil.expect_reg(REG_ID, ID_VALUE, '1, "ID after write");

    // Abort while idle halts at once with the abort syndrome
    env.axil.read(REG_IRQ_STATUS, value);
    env.axil.write(REG_IRQ_STATUS, value);
    env.axil.write(REG_IRQ_ENABLE, IRQ_ABORT);
    env.axil.write(REG_CTRL, CTRL_ABORT);
    env.cycles(20);
    env.axil.expect_reg(REG_IRQ_STATUS, IRQ_ABORT, IRQ_ABORT, "IRQ ABORT after idle abort");
    if (!ctl.irq) tmx_report::error("irq low with ABORT pending and enabled");
    env.axil.expect_reg(REG_STATUS, STATUS_HALTED, STATUS_HALTED | STATUS_BUSY,
                        "halted after abort");
    env.axil.expect_reg(REG_ERR_CODE, ERR_ABORT, 32'hF, "ERR_CODE abort");
    env.axil.expect_reg(REG_ERR_INDEX, 0, 32'hFFFF, "ERR_INDEX abort");
    env.axil.expect_reg(REG_ERR_ADDR_LO, 32'hFF34_FF40, '1,
                        "ERR_ADDR_LO abort at the head descriptor");
    env.axil.expect_reg(REG_ERR_ADDR_HI, 32'hA5, '1, "ERR_ADDR_HI abort at the head descriptor");
    env.axil.write(REG_IRQ_STATUS, IRQ_ABORT);
    env.axil.expect_reg(REG_IRQ_STATUS, 0, IRQ_ABORT, "IRQ_STATUS W1C");
    env.cycles(2);
    if (ctl.irq) tmx_report::error("irq high after W1C");

    // Head is writable while halted
    env.axil.write(REG_RING_HEAD, 32'h3);
    env.axil.expect_reg(REG_RING_HEAD, 32'h3, 32'hFFFF, "RING_HEAD while halted");
    env.axil.write(REG_CTRL, CTRL_RESTART);
    env.cycles(4);
    env.axil.expect_reg(REG_STATUS, 0, STATUS_HALTED, "RESTART clears HALTED");

    // Counters clear
    env.axil.write(REG_CNT_CTRL, 32'h1);
    env.axil.expect_reg(REG_CNT_JOBS, 0, '1, "CNT_JOBS after clear");
    env.axil.expect_reg(REG_CNT_ZERO_SKIP, 0, '1, "CNT_ZERO_SKIP after clear");

    // A job still runs after all that
    env.reset(4);
    env.cycles(2);
    env.setup_ring(4);
    begin
      tmx_gemm_job jobs[$];
      jobs.push_back(shaped(5, 7, 9, OUT_INT32));
      batch("csr job", jobs);
    end
  endtask

  // Each unsupported descriptor halts the ring at itself after earlier jobs retire
  task automatic test_reject();
    memory_mode_from_plusargs();
    start(6);
    for (int kind = 0; kind < 12; kind++) begin
      tmx_gemm_job jobs[$];
      tmx_gemm_job bad;
      tmx_ring_result expected;
      int unsigned bad_index;
      jobs.push_back(shaped(9, 11, 70, OUT_INT32));
      bad = shaped(6, 6, 33, OUT_INT8);
      case (kind)
        0: bad.opcode = 12;
        1: bad.opcode = 7;
        2: bad.fmt_a = FMT_E4M3;
        3: bad.fmt_d = 10;
        4: bad.init = 3;
        5: bad.act = ACT_LEAKY;
        6: bad.acc = ACC_FP32;
        8: bad.fmt_a = 9;
        9: begin
          bad.fmt_a = FMT_E5M2;
          bad.fmt_b = FMT_E4M3;
          bad.acc = ACC_FP32;
          bad.fmt_d = OUT_INT32;
        end
        10: begin
          bad.fmt_a = FMT_FP4;
          bad.fmt_b = FMT_MXFP4;
          bad.acc = ACC_FP32;
          bad.fmt_d = OUT_FP32;
        end
        11: bad.acc = 3;
        default: ;
      endcase
      jobs.push_back(bad);
      jobs.push_back(shaped(4, 4, 4, OUT_INT32));
      jobs[0].irq = 1'b0;
      jobs[2].irq = 1'b1;
      env.submit(jobs, 1'b0);
      bad_index = bad.ring_index;
      env.forbid_reads(bad, "rejected job");
      env.forbid_reads(jobs[2], "job after a rejected one");
      // A d_stride below N*esize is a shape error
      if (kind == 7) begin
        env.poke_word(env.ring_base + addr_t'(DESC_BYTES * bad_index + 40), 32'(bad.n - 1));
      end
      env.doorbell();
      expected = env.predict();
      if (expected.err_index != bad_index || expected.err_code == ERR_NONE)
        tmx_report::error($sformatf("reject %0d: model did not reject slot %0d", kind, bad_index));
      wait_error($sformatf("reject %0d", kind), expected);

      // Replace the bad descriptor and restart
      begin
        tmx_gemm_job good[$];
        good.push_back(shaped(7, 5, 50, OUT_INT8, INIT_BIAS, ACT_CLAMP));
        env.place(good[0]);
        env.write_descriptor(good[0], bad_index);
        env.axi.unwatch();
        env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
        env.run_and_check($sformatf("reject %0d restart", kind));
      end
    end
  endtask

  task automatic wait_error(string label, tmx_ring_result expected);
    bit seen;
    bit [31:0] status;
    env.wait_irq(200000, seen);
    while (seen) begin
      env.axil.read(REG_IRQ_STATUS, status);
      env.axil.write(REG_IRQ_STATUS, status);
      if (status & (IRQ_ERROR | IRQ_ABORT)) break;
      env.wait_irq(200000, seen);
    end
    if (!seen) tmx_report::error($sformatf("%s: no error interrupt", label));
    env.finish_batch(label, expected);
  endtask

  // Small ring, many jobs, several trips round it
  task automatic test_ring_wrap();
    memory_mode_from_plusargs();
    start(3);
    for (int b = 0; b < 7; b++) begin
      tmx_gemm_job jobs[$];
      int count = 1 + $urandom_range(1);
      for (int i = 0; i < count; i++) begin
        int rows = 1 + $urandom_range(20);
        int columns = 1 + $urandom_range(20);
        int depth = 1 + $urandom_range(150);
        jobs.push_back(
            shaped(rows, columns, depth, $urandom_range(1), $urandom_range(1), $urandom_range(2)));
      end
      batch($sformatf("wrap %0d", b), jobs);
    end
  endtask

  // Full-width block followed by a four-wide edge block, and back-to-back format switches
  task automatic test_edge_block();
    tmx_gemm_job jobs[$];
    memory_mode_from_plusargs();
    start(8);
    jobs.push_back(shaped(env.blk, env.blk + 4, env.chunk_bytes + 32, OUT_INT32));
    batch("edge N=BLK+4", jobs);
    jobs.delete();
    jobs.push_back(shaped(env.blk + 4, env.blk + 4, 64, OUT_INT8, INIT_BIAS, ACT_NONE));
    jobs.push_back(shaped(env.blk, env.blk + 4, 96, OUT_INT32, INIT_BIAS));
    jobs.push_back(shaped(3, env.blk + 4, 32, OUT_INT8, INIT_ZERO, ACT_RELU));
    jobs.push_back(shaped(env.blk + 1, 4, 200, OUT_INT32));
    foreach (jobs[i]) jobs[i].irq = 1'b0;
    batch("edge back-to-back", jobs);
  endtask

  // Sparse zeros next to large values
  task automatic test_sparse();
    tmx_gemm_job jobs[$];
    memory_mode_from_plusargs();
    start(8);
    for (int i = 0; i < 4; i++) begin
      int rows = env.blk / 2 + $urandom_range(env.blk);
      int columns = env.blk / 2 + $urandom_range(env.blk);
      int depth = 32 + $urandom_range(2 * env.chunk_bytes);
      tmx_gemm_job job = shaped(
          rows, columns, depth, $urandom_range(1), $urandom_range(1), $urandom_range(2)
      );
      job.a_data = DATA_SPARSE;
      job.b_data = (i % 2 == 0) ? DATA_SPARSE : DATA_EXTREME;
      job.irq = 1'b0;
      jobs.push_back(job);
    end
    batch("sparse", jobs);
  endtask

  // Zero groups in the first and last K slice of every block, over several blocks
  task automatic test_zero_edges();
    tmx_gemm_job jobs[$];
    tmx_gemm_job job;
    memory_mode_from_plusargs();
    start(8);
    job = shaped(2 * env.blk, env.blk + 8, 2 * env.chunk_bytes + 32, OUT_INT32);
    job.a_data = DATA_ZERO_EDGE;
    job.b_data = DATA_DENSE;
    jobs.push_back(job);
    job = shaped(env.blk + 5, 2 * env.blk, env.chunk_bytes + 64, OUT_INT8, INIT_BIAS);
    job.a_data = DATA_DENSE;
    job.b_data = DATA_ZERO_EDGE;
    jobs.push_back(job);
    job = shaped(2 * env.blk, 2 * env.blk, 96, OUT_INT32, INIT_BIAS);
    job.a_data = DATA_ZERO_EDGE;
    job.b_data = DATA_ZERO_EDGE;
    jobs.push_back(job);
    foreach (jobs[i]) jobs[i].irq = 1'b0;
    batch("zero edges", jobs);
    begin
      bit [31:0] skipped;
      bit [31:0] busy;
      env.axil.read(REG_CNT_ZERO_SKIP, skipped);
      env.axil.read(REG_CNT_BUSY, busy);
      if (skipped == 0) tmx_report::error("CNT_ZERO_SKIP stayed 0 over jobs with all-zero groups");
      if (busy == 0) tmx_report::error("CNT_BUSY stayed 0 over three jobs");
      tmx_report::info($sformatf("zero edges: CNT_ZERO_SKIP %0d, CNT_BUSY %0d", skipped, busy));
    end
  endtask

  // Two single-chunk blocks with their own bias and requantization parameters
  task automatic test_params();
    memory_mode_from_plusargs();
    start(8);
    for (int round = 0; round < 3; round++) begin
      tmx_gemm_job jobs[$];
      for (int i = 0; i < 2; i++) begin
        int rows = env.blk - $urandom_range(3);
        int depth = env.chunk_bytes - $urandom_range(40);
        tmx_gemm_job job = shaped(rows, 2 * env.blk, depth, OUT_INT8, INIT_BIAS, $urandom_range(2));
        // Small operands put many results on rounding ties
        if (i == 0) begin
          job.a_data = DATA_SMALL;
          job.b_data = DATA_SMALL;
          job.make_params();
        end
        // Second block columns get a distinct parameter set
        for (int col = env.blk; col < 2 * env.blk; col++) begin
          job.bias[col] = job.bias[col] ^ 32'h0000_5A5A;
          job.mult[col] = -job.mult[col];
        end
        job.irq = 1'b0;
        jobs.push_back(job);
      end
      jobs.push_back(shaped(env.blk, 2 * env.blk, env.chunk_bytes, OUT_INT32, INIT_BIAS));
      env.axi.set_mode_random(round);
      batch($sformatf("params round %0d", round), jobs);
    end
  endtask

  // Abort after a random delay, then check the halt and the syndrome
  task automatic abort_now(string label);
    bit seen;
    bit [31:0] status;
    bit found = 1'b0;
    env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_ABORT);
    for (int tries = 0; tries < 8 && !found; tries++) begin
      env.wait_irq(100000, seen);
      if (!seen) break;
      env.axil.read(REG_IRQ_STATUS, status);
      env.axil.write(REG_IRQ_STATUS, status);
      found = (status & IRQ_ABORT) != 0;
    end
    if (!found) tmx_report::error($sformatf("%s: no ABORT interrupt", label));
    settle_halt(label, ERR_ABORT);
    begin
      addr_t descriptor = env.ring_base + addr_t'(DESC_BYTES * env.head);
      env.axil.expect_reg(REG_ERR_ADDR_LO, descriptor[31:0], '1, {label, " ERR_ADDR_LO"});
      env.axil.expect_reg(REG_ERR_ADDR_HI, {24'h0, descriptor[39:32]}, '1, {label, " ERR_ADDR_HI"});
    end
  endtask

  // Jobs before the hardware head are final, the others may be partial
  task automatic settle_halt(string label, int code);
    bit [31:0] hardware_head;
    int unsigned retired = 0;
    env.axil.read(REG_RING_HEAD, hardware_head);
    for (
        int unsigned index = env.head;
        index != hardware_head[15:0] && index != env.tail;
        index = env.advance(index)
    )
      retired++;
    env.axil.expect_reg(REG_STATUS, STATUS_HALTED, STATUS_HALTED | STATUS_BUSY | STATUS_DRAINING, {
                        label, " halted"});
    env.axil.expect_reg(REG_ERR_CODE, code, 32'hF, {label, " error code"});
    env.axil.expect_reg(REG_ERR_INDEX, hardware_head, 32'hFFFF, {label, " error index"});
    env.jobs_retired += retired;
    env.axil.expect_reg(REG_CNT_JOBS, env.jobs_retired, '1, {label, " jobs retired"});
    env.settle_interrupted(hardware_head[15:0]);
    env.head = hardware_head[15:0];
    env.check_image(label);
  endtask

  task automatic test_abort();
    tmx_gemm_job jobs[$];
    memory_mode_from_plusargs();
    env.axi.drain_expected = 1'b1;
    start(8);

    // Abort mid-chunk, restart the same jobs
    jobs.push_back(shaped(2 * env.blk, 2 * env.blk - 3, 3 * env.chunk_bytes + 17, OUT_INT32));
    jobs.push_back(shaped(env.blk + 3, env.blk, env.chunk_bytes, OUT_INT8, INIT_BIAS));
    jobs[0].irq = 1'b0;
    jobs[1].irq = 1'b1;
    env.submit(jobs);
    env.cycles(300 + $urandom_range(1500));
    abort_now("abort 1");
    if (env.head == env.tail) begin
      tmx_report::info("abort 1 came after both jobs retired, nothing to restart");
    end else begin
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
      env.run_and_check("abort 1 restart");
    end

    // Abort mid-chunk, then a different job in the head slot
    jobs.delete();
    jobs.push_back(
        shaped(
        2 * env.blk + 5, env.blk + 9, 2 * env.chunk_bytes + 40, OUT_INT8, INIT_BIAS, ACT_CLAMP));
    jobs.push_back(shaped(env.blk, env.blk, env.chunk_bytes, OUT_INT32));
    foreach (jobs[i]) jobs[i].irq = 1'b0;
    env.submit(jobs);
    env.cycles(300 + $urandom_range(1500));
    abort_now("abort 2");
    begin
      tmx_gemm_job other = shaped(env.blk - 7, env.blk + 2, 70, OUT_INT32, INIT_BIAS);
      other.irq = 1'b1;
      env.place(other);
      env.write_descriptor(other, env.head);
      // Later slots are dropped by moving the tail back
      env.tail = env.advance(env.head);
      env.axil.write(REG_RING_TAIL, env.tail);
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
      env.run_and_check("abort 2 restart with a different job");
    end
  endtask

  // Read SLVERR in the middle of a chunk
  task automatic test_slverr();
    tmx_gemm_job jobs[$];
    tmx_gemm_job job;
    bit seen;
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    addr_t target;
    memory_mode_from_plusargs();
    env.axi.drain_expected = 1'b1;
    start(8);
    // Rounds: read SLVERR on A, read DECERR on B, write SLVERR and write DECERR on D
    for (int round = 0; round < 4; round++) begin
      int code;
      tmx_desc desc;
      jobs.delete();
      job = shaped(2 * env.blk, env.blk + 5, 2 * env.chunk_bytes + 20, OUT_INT32, INIT_BIAS);
      job.irq = 1'b1;
      jobs.push_back(job);
      env.submit(jobs, 1'b0);
      desc = env.model.decode(env.ring_base + addr_t'(DESC_BYTES * job.ring_index), job.ring_index);
      case (round)
        0: begin
          // A row in the middle of the first block, in the second chunk
          target = job.a_address + addr_t'(longint'(env.blk / 2 + 1) * job.a_stride + env.chunk_bytes + 40);
          env.axi.read_errors[target[39:6]] = 2'b10;
          code = ERR_RD_SLVERR;
        end
        1: begin
          target = env.model.b_address(desc, env.blk / 2, env.chunk_bytes + 3);
          env.axi.read_errors[target[39:6]] = 2'b11;
          code = ERR_RD_DECERR;
        end
        2: begin
          target = job.d_address + addr_t'(longint'(env.blk / 2) * job.d_stride + 8);
          env.axi.write_errors[target[39:6]] = 2'b10;
          code = ERR_WR_SLVERR;
        end
        default: begin
          target = job.d_address + addr_t'(longint'(env.blk + 3) * job.d_stride + 4 * env.blk);
          env.axi.write_errors[target[39:6]] = 2'b11;
          code = ERR_WR_DECERR;
        end
      endcase
      env.axi.error_bursts.delete();
      env.doorbell();
      env.wait_irq(200000, seen);
      if (!seen) tmx_report::error("slverr: no interrupt");
      env.axil.read(REG_IRQ_STATUS, status);
      env.axil.write(REG_IRQ_STATUS, status);
      if (!(status & IRQ_ERROR)) tmx_report::error($sformatf("slverr: IRQ_STATUS %h", status));
      env.axil.read(REG_ERR_ADDR_LO, low);
      env.axil.read(REG_ERR_ADDR_HI, high);
      if (!env.error_address_known({high[7:0], low}))
        tmx_report::error(
            $sformatf(
            "slverr %0d: ERR_ADDR %h is not the address of a failed burst", round, {high[7:0], low}
            ));
      settle_halt($sformatf("slverr %0d", round), code);
      env.axil.expect_reg(REG_RING_HEAD, job.ring_index, 32'hFFFF,
                          "slverr head at the failing job");
      env.axi.read_errors.delete();
      env.axi.write_errors.delete();
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
      env.run_and_check($sformatf("slverr %0d restart", round));
    end
  endtask

  // Abort shortly after a read error: the drain ends as an abort either way
  task automatic test_abort_during_error();
    tmx_gemm_job jobs[$];
    memory_mode_from_plusargs();
    env.axi.drain_expected = 1'b1;
    start(8);
    for (int round = 0; round < 3; round++) begin
      tmx_gemm_job job;
      addr_t target;
      bit found = 1'b0;
      bit seen;
      bit [31:0] status;
      jobs.delete();
      job = shaped(2 * env.blk, env.blk + 3, 2 * env.chunk_bytes, OUT_INT8, INIT_BIAS);
      jobs.push_back(job);
      jobs.push_back(shaped(env.blk, 9, 50, OUT_INT32));
      jobs[0].irq = 1'b0;
      jobs[1].irq = 1'b1;
      env.submit(jobs, 1'b0);
      target = job.a_address + addr_t'(longint'(env.blk / 2 + 3) * job.a_stride + env.chunk_bytes);
      env.axi.read_errors[target[39:6]] = 2'b10;
      env.axi.error_bursts.delete();
      env.doorbell();
      for (int i = 0; i < 200000 && env.axi.error_bursts.size() == 0; i++) env.cycles(1);
      env.cycles($urandom_range(40));
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_ABORT);
      for (int tries = 0; tries < 8 && !found; tries++) begin
        env.wait_irq(100000, seen);
        if (!seen) break;
        env.axil.read(REG_IRQ_STATUS, status);
        env.axil.write(REG_IRQ_STATUS, status);
        found = (status & IRQ_ABORT) != 0;
      end
      if (!found) tmx_report::error($sformatf("abort during error %0d: no ABORT interrupt", round));
      settle_halt($sformatf("abort during error %0d", round), ERR_ABORT);
      env.axi.read_errors.delete();
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
      env.run_and_check($sformatf("abort during error %0d restart", round));
    end
  endtask

  // ENABLE cleared and set again at random while batches run
  task automatic test_enable_toggle();
    bit stop = 1'b0;
    int toggles = 0;
    memory_mode_from_plusargs();
    start(7);
    fork
      while (!stop) begin
        env.cycles(50 + $urandom_range(600));
        if (stop) break;
        env.axil.write(REG_CTRL, 0);
        env.cycles($urandom_range(400));
        env.axil.write(REG_CTRL, CTRL_ENABLE);
        toggles++;
      end
    join_none
    for (int b = 0; b < 6; b++) begin
      tmx_gemm_job jobs[$];
      int count = 2 + $urandom_range(3);
      for (int i = 0; i < count; i++) jobs.push_back(env.random_job());
      batch($sformatf("enable toggle batch %0d", b), jobs);
    end
    stop = 1'b1;
    env.cycles(1200);
    tmx_report::info($sformatf("enable toggle: %0d toggles", toggles));
    if (toggles == 0) tmx_report::error("enable toggle: ENABLE was never cleared during the run");
  endtask

  // Error on the first load of a job that overlaps the last block of its predecessor
  task automatic test_error_overlap();
    tmx_gemm_job jobs[$];
    bit seen;
    bit [31:0] status;
    memory_mode_from_plusargs();
    env.axi.drain_expected = 1'b1;
    start(8);
    jobs.push_back(shaped(2 * env.blk, 2 * env.blk, env.chunk_bytes, OUT_INT32, INIT_BIAS));
    jobs.push_back(shaped(env.blk, env.blk, 2 * env.chunk_bytes, OUT_INT8, INIT_BIAS));
    jobs.push_back(shaped(9, 9, 9, OUT_INT32));
    jobs[0].irq = 1'b1;
    jobs[1].irq = 1'b0;
    jobs[2].irq = 1'b1;
    env.submit(jobs, 1'b0);
    env.axi.read_errors[jobs[1].a_address[39:6]] = 2'b10;
    env.axi.read_errors[jobs[1].b_address[39:6]] = 2'b10;
    env.axi.error_bursts.delete();
    env.doorbell();
    begin
      bit found = 1'b0;
      for (int tries = 0; tries < 4 && !found; tries++) begin
        env.wait_irq(200000, seen);
        if (!seen) break;
        env.axil.read(REG_IRQ_STATUS, status);
        env.axil.write(REG_IRQ_STATUS, status);
        found = (status & IRQ_ERROR) != 0;
      end
      if (!found) tmx_report::error("error overlap: no ERROR interrupt");
    end
    // The predecessor must have retired complete, the failing job and its successor not
    env.model.execute(env.model.decode(
                      env.ring_base + addr_t'(DESC_BYTES * jobs[0].ring_index), jobs[0].ring_index),
                      1'b0);
    env.axil.expect_reg(REG_RING_HEAD, jobs[1].ring_index, 32'hFFFF, "error overlap head");
    env.model.loosen(env.model.decode(
                     env.ring_base + addr_t'(DESC_BYTES * jobs[1].ring_index), jobs[1].ring_index));
    env.jobs_retired += 1;
    env.head = jobs[1].ring_index;
    env.axil.expect_reg(REG_STATUS, STATUS_HALTED, STATUS_HALTED | STATUS_BUSY,
                        "error overlap halted");
    env.axil.expect_reg(REG_ERR_CODE, ERR_RD_SLVERR, 32'hF, "error overlap code");
    env.axil.expect_reg(REG_ERR_INDEX, jobs[1].ring_index, 32'hFFFF, "error overlap index");
    env.axil.expect_reg(REG_CNT_JOBS, env.jobs_retired, '1, "error overlap retired");
    env.check_image("error overlap");
    begin
      bit [31:0] low;
      bit [31:0] high;
      env.axil.read(REG_ERR_ADDR_LO, low);
      env.axil.read(REG_ERR_ADDR_HI, high);
      if (!env.error_address_known({high[7:0], low}))
        tmx_report::error($sformatf(
                          "error overlap: ERR_ADDR %h is not in a failed burst", {high[7:0], low}));
    end
    env.axi.read_errors.delete();
    env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
    env.run_and_check("error overlap restart");
  endtask

  // Reset in mid-traffic, then registers and a new job
  task automatic test_reset_mid();
    tmx_gemm_job jobs[$];
    bit [31:0] hardware_head;
    memory_mode_from_plusargs();
    for (int round = 0; round < 2; round++) begin
      start(6);
      jobs.delete();
      jobs.push_back(shaped(env.blk + 3, env.blk + 7, env.chunk_bytes + 50, OUT_INT32));
      jobs.push_back(shaped(env.blk, env.blk, 2 * env.chunk_bytes, OUT_INT8, INIT_BIAS));
      foreach (jobs[i]) jobs[i].irq = 1'b0;
      env.submit(jobs);
      env.cycles(200 + $urandom_range(2500));
      env.axil.read(REG_RING_HEAD, hardware_head);
      env.settle_interrupted(hardware_head[15:0]);
      if (hardware_head[15:0] != jobs[0].ring_index)
        tmx_report::info($sformatf("reset round %0d: head %0d before reset", round, hardware_head));
      env.reset(3 + $urandom_range(20), 1'b1);
      env.axil.expect_reg(REG_STATUS, 0, '1, "STATUS after reset");
      env.axil.expect_reg(REG_RING_HEAD, 0, '1, "RING_HEAD after reset");
      env.axil.expect_reg(REG_RING_TAIL, 0, '1, "RING_TAIL after reset");
      env.axil.expect_reg(REG_RING_SIZE, 0, '1, "RING_SIZE after reset");
      env.axil.expect_reg(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after reset");
      env.axil.expect_reg(REG_CNT_JOBS, 0, '1, "CNT_JOBS after reset");
      env.axil.expect_reg(REG_IDLE_DELAY, 256, '1, "IDLE_DELAY after reset");
      if (ctl.irq) tmx_report::error("irq high after reset");
      env.setup_ring(5);
      jobs.delete();
      jobs.push_back(shaped(
                     env.blk + 1, env.blk - 1, env.chunk_bytes + 1, OUT_INT8, INIT_BIAS, ACT_RELU));
      jobs.push_back(shaped(7, 3, 100, OUT_INT32));
      batch($sformatf("after reset %0d", round), jobs);
    end
  endtask

  // Register access and doorbell in the first cycle after reset
  task automatic test_reset_first();
    tmx_gemm_job jobs[$];
    memory_mode_from_plusargs();
    start(4);
    jobs.push_back(shaped(20, 20, 64, OUT_INT32));
    batch("before reset", jobs);

    // Write in the first cycle, then read back
    ctl.rst_n = 1'b0;
    env.cycles(5);
    ctl.rst_n = 1'b1;
    env.ring_size = 0;
    env.tail = 0;
    env.head = 0;
    env.jobs_retired = 0;
    env.axil.write(REG_IRQ_ENABLE, IRQ_DONE | IRQ_ERROR, 4'hF, 1'b1);
    env.axil.expect_reg(REG_IRQ_ENABLE, IRQ_DONE | IRQ_ERROR, '1, "write in the first cycle");

    // Doorbell in the first cycle; the ring size is still zero, so it only sets the tail
    ctl.rst_n = 1'b0;
    env.cycles(5);
    ctl.rst_n = 1'b1;
    env.head = 0;
    env.jobs_retired = 0;
    env.axil.write(REG_RING_TAIL, 32'h1, 4'hF, 1'b1);
    env.axil.expect_reg(REG_RING_TAIL, 32'h1, 32'hFFFF, "doorbell in the first cycle");
    jobs.delete();
    jobs.push_back(shaped(17, 9, 45, OUT_INT8, INIT_BIAS, ACT_CLAMP));
    jobs[0].irq = 1'b1;
    env.ring_size = 4;
    env.ring_base = env.allocate(4 * DESC_BYTES, 0);
    env.tail = 0;
    env.place(jobs[0]);
    env.write_descriptor(jobs[0], 0);
    env.tail = 1;
    env.axil.write(REG_RING_BASE_LO, env.ring_base[31:0]);
    env.axil.write(REG_RING_BASE_HI, {24'h0, env.ring_base[39:32]});
    env.axil.write(REG_IRQ_ENABLE, IRQ_DONE | IRQ_ERROR | IRQ_ABORT);
    env.axil.write(REG_CTRL, CTRL_ENABLE);
    env.axil.write(REG_RING_SIZE, 4);
    env.run_and_check("doorbell in the first cycle");
  endtask

  // Reset while an AR, an AW and a W beat wait for their readies. Passes 0
  // and 1 lower rst_n just after a rising edge, passes 2 and 3 just after a
  // falling edge, and passes 1 and 3 hold it for several edges.
  task automatic test_reset_waiting();
    virtual tmx_axi_if vif = env.axi.vif;
    for (int pass = 0; pass < 4; pass++) begin
      tmx_gemm_job jobs[$];
      tmx_gemm_job storing;
      int length = (pass % 2 == 0) ? 1 : 2 + $urandom_range(5);
      string label = $sformatf("reset with waiting valids %0d", pass);
      bit waiting = 1'b0;
      int writes_before;

      // A one-block job stores a row per burst while the next job loads
      memory_mode_from_plusargs();
      start(6);
      storing = shaped(env.blk, env.blk, env.chunk_bytes, OUT_INT8, INIT_BIAS);
      storing.d_pad = 100 + $urandom_range(60);
      jobs.push_back(storing);
      jobs.push_back(shaped(2 * env.blk, 2 * env.blk, 3 * env.chunk_bytes, OUT_INT32));
      foreach (jobs[i]) jobs[i].irq = 1'b0;

      // W beats wait from the start, addresses and reads once the first write address is in
      env.axi.w_ready_pct = 0;
      writes_before = env.axi.writes_seen;
      env.submit(jobs);
      for (int i = 0; i < 100000 && env.axi.writes_seen == writes_before; i++) env.cycles(1);
      env.axi.aw_ready_pct = 0;
      env.axi.ar_ready_pct = 0;
      for (int i = 0; i < 5000 && !waiting; i++) begin
        env.cycles(1);
        waiting = vif.arvalid && !vif.arready && vif.awvalid && !vif.awready && vif.wvalid &&
            !vif.wready;
      end

      // The first job cannot retire with its beats held, so both jobs may be partial
      env.settle_interrupted(env.head);
      if (!waiting) begin
        tmx_report::error($sformatf(
                          "%s: no cycle with an AR, an AW and a W beat all waiting (%0d writes)",
                          label,
                          env.axi.writes_seen
                          ));
        continue;
      end
      if (pass >= 2) begin
        @(negedge ctl.clk);
        #1;
      end
      tmx_report::info($sformatf("%s: rst_n low for %0d edges", label, length));
      fork
        env.reset(length);
        begin
          #1;
          if (vif.arvalid || vif.awvalid || vif.wvalid)
            tmx_report::error($sformatf(
                              "%s: arvalid %0b awvalid %0b wvalid %0b before the first reset edge",
                              label,
                              vif.arvalid,
                              vif.awvalid,
                              vif.wvalid
                              ));
        end
      join

      // A job after the reset runs to the model's result
      memory_mode_from_plusargs();
      env.setup_ring(5);
      jobs.delete();
      jobs.push_back(shaped(env.blk + 3, env.blk - 5, env.chunk_bytes + 20, OUT_INT8, INIT_BIAS));
      batch({label, " then a job"}, jobs);
    end
  endtask

  // Resets of one edge at planned points of a job's life, with some of two
  // and three edges. Every reset is followed by the reset values and fresh
  // jobs checked against the model.
  task automatic test_reset_one_edge();
    string points[$] = '{
        "idle",
        "before_doorbell",
        "descriptor_fetch",
        "record_read",
        "load_reads",
        "compute",
        "store_writes",
        "interrupt",
        "halted_error",
        "abort_drain",
        "quiescing",
        "quiesced"
    };
    string plan[$];
    int edges[$];
    int order[$];
    int accept_cycles;
    int reached = 0;
    memory_mode_from_plusargs();
    start(6);
    fresh_jobs("first", 0);
    quiesce_latency(accept_cycles);

    // Plan
    foreach (points[i]) begin
      plan.push_back(points[i]);
      edges.push_back(1);
    end
    for (int i = 0; i < 4; i++) begin
      plan.push_back("random");
      edges.push_back((i < 2) ? 1 : i);
    end
    for (int i = 0; i < 4; i++) begin
      plan.push_back(points[$urandom_range(points.size()-1)]);
      edges.push_back(2 + i % 2);
    end
    foreach (plan[i]) order.push_back(i);
    order.shuffle();

    // Points in a seeded order
    foreach (order[n]) begin
      int i = order[n];
      string plural = (edges[i] > 1) ? "s" : "";
      string label = $sformatf("point %0d, %s, %0d edge%s", n, plan[i], edges[i], plural);
      bit hit;
      reset_at(plan[i], edges[i], accept_cycles, label, hit);
      if (hit) reached++;
      else tmx_report::error($sformatf("%s: planned reset point not reached", label));
      check_reset_state(label);
      env.setup_ring(6);
      fresh_jobs(label, n + 1);
    end
    tmx_report::info($sformatf("reset points reached: %0d of %0d", reached, plan.size()));
  endtask

  // Brings the ring to one planned point and resets there. The point counts
  // as reached only if its condition holds in the cycle the reset starts.
  task automatic reset_at(string point, int edges, int accept_cycles, string label, output bit hit);
    tmx_gemm_job jobs[$];
    int limit = 20000;
    bit [31:0] status;
    bit [31:0] irq_status;
    hit = 1'b0;
    case (point)
      "idle": begin
        env.cycles($urandom_range(20));
        hit = env.axi.reads_in_flight() == 0 && env.axi.writes_in_flight() == 0 && !ctl.irq;
      end

      "before_doorbell": begin
        jobs.push_back(long_job());
        env.submit(jobs, 1'b0);
        env.cycles($urandom_range(10));
        hit = env.axi.reads_in_flight() == 0;
      end

      // The command reads get a longer latency, so that each is seen outstanding
      "descriptor_fetch", "record_read": begin
        bit descriptor = (point == "descriptor_fetch");
        env.axi.id_extra_latency[0] = 40;
        jobs.push_back(descriptor ? long_job() : record_job());
        env.submit(jobs);
        for (int cycle = 0; cycle < limit && !hit; cycle++) begin
          env.cycles(1);
          hit = command_read_out(descriptor);
        end
      end

      "load_reads": begin
        jobs.push_back(long_job());
        env.submit(jobs);
        env.cycles($urandom_range(400));
        for (int cycle = 0; cycle < limit && !hit; cycle++) begin
          env.cycles(1);
          hit = operand_reads_out() >= 2 && env.axi.vif.arvalid;
        end
      end

      "compute": begin
        longint seen;
        tmx_energy_probe::last_step = -1;
        jobs.push_back(long_job());
        env.submit(jobs);
        for (int cycle = 0; cycle < limit && tmx_energy_probe::last_step < 0; cycle++)
        env.cycles(1);
        env.cycles($urandom_range(1500));
        seen = tmx_energy_probe::last_step;
        for (int cycle = 0; cycle < limit && !hit; cycle++) begin
          env.cycles(1);
          hit = tmx_energy_probe::last_step >= 0 && tmx_energy_probe::last_step != seen;
        end
      end

      // A write beat presented for an accepted address
      "store_writes": begin
        int bursts;
        jobs.push_back(long_job());
        env.submit(jobs);
        bursts = env.axi.writes_seen + $urandom_range(3);
        for (int cycle = 0; cycle < limit && !hit; cycle++) begin
          env.cycles(1);
          hit = env.axi.writes_seen > bursts && env.axi.write_queue.size() > 0 &&
              env.axi.vif.wvalid;
        end
      end

      "interrupt": begin
        jobs.push_back(shaped(8, 8, 64, OUT_INT32));
        jobs[0].irq = 1'b1;
        env.submit(jobs);
        for (int cycle = 0; cycle < limit && !hit; cycle++) begin
          env.cycles(1);
          hit = ctl.irq;
        end
      end

      "halted_error": begin
        tmx_gemm_job job = long_job();
        addr_t target;
        bit seen;
        env.axi.drain_expected = 1'b1;
        jobs.push_back(job);
        env.submit(jobs, 1'b0);
        target = job.a_address + addr_t'(longint'(job.m / 2) * job.a_stride + job.k / 2);
        env.axi.read_errors[target[39:6]] = 2'b10;
        env.doorbell();
        env.wait_irq(limit, seen);
        if (seen) begin
          env.axil.read(REG_IRQ_STATUS, irq_status);
          env.axil.read(REG_STATUS, status);
          env.cycles($urandom_range(20));
          hit = (irq_status & IRQ_ERROR) != 0 && (status & STATUS_HALTED) != 0 && ctl.irq;
        end
      end

      // Slow operand reads keep the drain open while the reset starts
      "abort_drain": begin
        env.axi.drain_expected = 1'b1;
        for (int id = 1; id < 5; id++) env.axi.id_extra_latency[id] = 400;
        jobs.push_back(long_job());
        env.submit(jobs);
        for (int cycle = 0; cycle < limit && operand_reads_out() == 0; cycle++) env.cycles(1);
        env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_ABORT);
        env.axil.read(REG_STATUS, status);
        env.cycles($urandom_range(20));
        hit = (status & STATUS_DRAINING) != 0 && !ctl.irq && env.axi.reads_in_flight() > 0;
      end

      // One or two cycles before the accept that an idle block gives. The
      // power controller raises qreqn with the reset, as it must.
      "quiescing": begin
        int wait_cycles = accept_cycles - 1 - $urandom_range(1);
        ctl.qreqn = 1'b0;
        env.cycles((wait_cycles < 1) ? 1 : wait_cycles);
        hit = ctl.qacceptn && !ctl.qdeny;
        ctl.qreqn = 1'b1;
      end

      "quiesced": begin
        ctl.qreqn = 1'b0;
        for (int cycle = 0; cycle < 2000 && ctl.qacceptn && !ctl.qdeny; cycle++) env.cycles(1);
        env.cycles($urandom_range(20));
        hit = !ctl.qacceptn && !ctl.qdeny;
        ctl.qreqn = 1'b1;
      end

      // The long job computes for at least 4,096 steps
      "random": begin
        jobs.push_back(long_job());
        env.submit(jobs);
        env.cycles($urandom_range(3000));
        hit = !ctl.irq;
      end

      default: tmx_report::error($sformatf("%s: unknown reset point", label));
    endcase

    begin
      string outcome = hit ? "reached" : "not reached";
      tmx_report::info($sformatf(
                       "%s: reset at cycle %0d, %0d reads and %0d writes outstanding, %s",
                       label,
                       ctl.cycle,
                       env.axi.reads_in_flight(),
                       env.axi.writes_in_flight(),
                       outcome
                       ));
    end
    env.settle_interrupted(env.head);
    reset_checked(label, edges);
    env.axi.read_errors.delete();
    env.axi.error_bursts.delete();
    foreach (env.axi.id_extra_latency[id]) env.axi.id_extra_latency[id] = 0;
    env.axi.drain_expected = 1'b0;
  endtask

  // Reset with every ready and valid output checked in each reset cycle,
  // the first one included
  task automatic reset_checked(string label, int edges);
    fork
      env.reset(edges);
      for (int cycle = 0; cycle < edges; cycle++) begin
        @(negedge ctl.clk);
        outputs_in_reset($sformatf("%s, reset cycle %0d", label, cycle + 1));
      end
    join
  endtask

  function void outputs_in_reset(string label);
    string wrong[$];
    if (env.axil.vif.awready) wrong.push_back("s_axil_awready high");
    if (env.axil.vif.wready) wrong.push_back("s_axil_wready high");
    if (env.axil.vif.arready) wrong.push_back("s_axil_arready high");
    if (env.axil.vif.bvalid) wrong.push_back("s_axil_bvalid high");
    if (env.axil.vif.rvalid) wrong.push_back("s_axil_rvalid high");
    if (env.axi.vif.arvalid) wrong.push_back("m_axi_arvalid high");
    if (env.axi.vif.awvalid) wrong.push_back("m_axi_awvalid high");
    if (env.axi.vif.wvalid) wrong.push_back("m_axi_wvalid high");
    if (env.axi.vif.rready) wrong.push_back("m_axi_rready high");
    if (env.axi.vif.bready) wrong.push_back("m_axi_bready high");
    if (ctl.irq) wrong.push_back("irq high");
    if (!ctl.qacceptn) wrong.push_back("qacceptn low");
    if (ctl.qdeny) wrong.push_back("qdeny high");
    foreach (wrong[i])
    tmx_report::error($sformatf("%s at cycle %0d: %s", label, ctl.cycle, wrong[i]));
  endfunction

  // Every register at its reset value and the pins in the run state
  task automatic check_reset_state(string label);
    bit [11:0] zero_regs[] = '{
        REG_CTRL,
        REG_STATUS,
        REG_RING_BASE_LO,
        REG_RING_BASE_HI,
        REG_RING_SIZE,
        REG_RING_HEAD,
        REG_RING_TAIL,
        REG_IRQ_STATUS,
        REG_IRQ_ENABLE,
        REG_ERR_CODE,
        REG_ERR_INDEX,
        REG_ERR_ADDR_LO,
        REG_ERR_ADDR_HI,
        REG_CNT_CTRL,
        REG_CNT_BUSY,
        REG_CNT_STALL_BANK,
        REG_CNT_STALL_LOAD,
        REG_CNT_STALL_DRAIN,
        REG_CNT_STALL_STORE,
        REG_CNT_ZERO_SKIP,
        REG_CNT_JOBS
    };
    if (ctl.irq) tmx_report::error($sformatf("%s: irq high after reset", label));
    if (!ctl.qacceptn || ctl.qdeny)
      tmx_report::error($sformatf("%s: Q-channel not in the run state after reset", label));
    env.axil.expect_reg(REG_ID, ID_VALUE, '1, {label, " ID"});
    env.axil.expect_reg(REG_CONFIG, env.model.config_value(), '1, {label, " CONFIG"});
    env.axil.expect_reg(REG_IDLE_DELAY, 256, '1, {label, " IDLE_DELAY after reset"});
    foreach (zero_regs[i]) env.axil.expect_reg(zero_regs[i], 0, '1, {label, " after reset"});
  endtask

  // Cycles from the request to the accept of an idle block
  task automatic quiesce_latency(output int cycles);
    ctl.qreqn = 1'b0;
    cycles = 0;
    while (ctl.qacceptn && !ctl.qdeny && cycles < 2000) begin
      env.cycles(1);
      cycles++;
    end
    if (ctl.qacceptn || ctl.qdeny)
      tmx_report::error($sformatf("idle block gave no quiesce accept in %0d cycles", cycles));
    else tmx_report::info($sformatf("idle block accepts quiesce after %0d cycles", cycles));
    wake("quiesce latency");
  endtask

  // Two blocks of two chunks, at least 4,096 steps in either build
  function tmx_gemm_job long_job();
    tmx_gemm_job job = shaped(2 * env.blk, env.blk, 2 * env.chunk_bytes, OUT_INT32);
    job.irq = 1'b1;
    return job;
  endfunction

  // An FP8 job whose extension record spans two beats
  function tmx_gemm_job record_job();
    tmx_fp_job job = env.new_fp_job();
    bit done = 1'b0;
    job.pair = PAIR_FP8;
    job.pair_fixed = 1'b1;
    for (int attempt = 0; attempt < 16 && !done; attempt++) done = job.randomize();
    if (!done) tmx_report::error("record job randomization failed 16 times");
    job.p_offset = 1 + $urandom_range(14);
    job.irq = 1'b1;
    if (!job.needs_ext()) tmx_report::error("record job reads no extension record");
    return job;
  endfunction

  function bit command_read_out(bit descriptor);
    addr_t ring_end = env.ring_base + addr_t'(DESC_BYTES * env.ring_size);
    foreach (env.axi.reads[i]) begin
      addr_t address = env.axi.reads[i].address;
      if (env.axi.reads[i].id != 0) continue;
      if ((address >= env.ring_base && address < ring_end) == descriptor) return 1'b1;
    end
    return 1'b0;
  endfunction

  function int operand_reads_out();
    int count = 0;
    foreach (env.axi.reads[i]) if (env.axi.reads[i].id != 0) count++;
    return count;
  endfunction

  // A small INT8 job after every reset, and an FP job after every third
  task automatic fresh_jobs(string label, int round);
    tmx_gemm_job jobs[$];
    jobs.push_back(shaped(
                   1 + $urandom_range(
                       env.blk + 8
                   ),
                   1 + $urandom_range(
                       env.blk + 8
                   ),
                   1 + $urandom_range(
                       2 * env.chunk_bytes
                   ),
                   (round % 2) ? OUT_INT8 : OUT_INT32,
                   $urandom_range(
                       1) ? INIT_BIAS : INIT_ZERO
                   ));
    if (round % 3 == 2) jobs.push_back(env.random_fp_job());
    batch({label, ", fresh jobs"}, jobs);
  endtask

  // Q-channel helpers
  task automatic quiesce(string label, output bit accepted);
    ctl.qreqn = 1'b0;
    accepted  = 1'b0;
    for (int i = 0; i < 2000; i++) begin
      @(negedge ctl.clk);
      if (ctl.qdeny) begin
        tmx_report::error($sformatf("%s: request denied while idle", label));
        break;
      end
      if (!ctl.qacceptn) begin
        accepted = 1'b1;
        break;
      end
    end
    @(posedge ctl.clk);
    #1;
    if (!accepted && !ctl.qdeny)
      tmx_report::error($sformatf("%s: no accept within 2000 cycles", label));
  endtask

  task automatic wake(string label);
    ctl.qreqn = 1'b1;
    for (int i = 0; i < 2000; i++) begin
      @(negedge ctl.clk);
      if (ctl.qacceptn) break;
    end
    @(posedge ctl.clk);
    #1;
    if (!ctl.qacceptn) tmx_report::error($sformatf("%s: qacceptn stayed low after wake", label));
  endtask

  task automatic test_qch_idle();
    bit accepted;
    tmx_gemm_job jobs[$];
    memory_mode_from_plusargs();
    start(4);
    jobs.push_back(shaped(10, 12, 50, OUT_INT32));
    batch("before quiesce", jobs);
    env.cycles(20);
    quiesce("qch idle", accepted);
    if (accepted) begin
      env.cycles(50);
      if (ctl.qactive) tmx_report::error("qactive high while quiesced and idle");
      if (ctl.qacceptn || ctl.qdeny)
        tmx_report::error("Q-channel left the stopped state by itself");
      if (env.axi.reads_in_flight() != 0 || env.axi.writes_in_flight() != 0)
        tmx_report::error("AXI traffic in flight while quiesced");
    end
    wake("qch idle");
    env.axil.expect_reg(REG_STATUS, 0, STATUS_QUIESCED, "QUIESCED clear after wake");
    jobs.delete();
    jobs.push_back(shaped(env.blk + 2, 6, 40, OUT_INT8, INIT_BIAS));
    batch("after quiesce", jobs);
  endtask

  task automatic test_qch_busy();
    tmx_gemm_job jobs[$];
    bit [31:0] status;
    bit denied = 1'b0;
    bit seen;
    memory_mode_from_plusargs();
    start(4);
    jobs.push_back(shaped(2 * env.blk, env.blk, 2 * env.chunk_bytes, OUT_INT32));
    jobs[0].irq = 1'b1;
    env.submit(jobs);
    env.cycles(100);
    ctl.qreqn = 1'b0;
    for (int i = 0; i < 50; i++) begin
      @(negedge ctl.clk);
      if (!ctl.qacceptn) tmx_report::error("qch busy: accepted while a job runs");
      if (ctl.qdeny) begin
        denied = 1'b1;
        break;
      end
    end
    @(posedge ctl.clk);
    #1;
    if (!denied) tmx_report::error("qch busy: no deny within 50 cycles");
    if (!ctl.qactive) tmx_report::error("qch busy: qactive low while a job runs");
    env.run_and_check("qch busy job");
    // Deny holds until the request is withdrawn
    if (!ctl.qdeny) tmx_report::error("qch busy: qdeny dropped before qreqn rose");
    if (!ctl.qacceptn) tmx_report::error("qch busy: accepted after deny");
    ctl.qreqn = 1'b1;
    for (int i = 0; i < 50; i++) begin
      @(negedge ctl.clk);
      if (!ctl.qdeny) break;
    end
    @(posedge ctl.clk);
    #1;
    if (ctl.qdeny) tmx_report::error("qch busy: qdeny stuck after qreqn rose");
    jobs.delete();
    jobs.push_back(shaped(5, 5, 5, OUT_INT32));
    batch("after deny", jobs);
  endtask

  // A register write during quiescence raises qactive; the controller wakes the block
  task automatic test_qch_wake();
    tmx_gemm_job jobs[$];
    bit accepted;
    bit raised = 1'b0;
    longint write_done = -1;
    longint woke = -1;
    memory_mode_from_plusargs();
    start(4);
    env.cycles(20);
    jobs.push_back(shaped(12, 20, 100, OUT_INT8, INIT_BIAS, ACT_RELU));
    jobs[0].irq = 1'b1;
    env.submit(jobs, 1'b0);
    quiesce("qch wake", accepted);
    if (!accepted) return;
    fork
      begin
        env.doorbell();
        write_done = env.axil.last_write_cycle;
      end
      begin
        for (int i = 0; i < 200; i++) begin
          @(negedge ctl.clk);
          if (ctl.qactive) begin
            raised = 1'b1;
            break;
          end
        end
        @(posedge ctl.clk);
        #1;
        env.cycles(10);
        woke = ctl.cycle;
        wake("qch wake");
      end
    join
    if (!raised) tmx_report::error("qch wake: qactive stayed low with a register write waiting");
    if (write_done >= 0 && woke >= 0 && write_done < woke)
      tmx_report::error(
          $sformatf(
          "qch wake: write completed at %0d while quiesced (wake at %0d)", write_done, woke));
    env.run_and_check("qch wake job");
  endtask

  // Request meeting a doorbell: denied, and the job runs
  task automatic test_qch_doorbell();
    tmx_gemm_job jobs[$];
    bit accepted_seen = 1'b0;
    bit denied = 1'b0;
    memory_mode_from_plusargs();
    start(4);
    env.cycles(20);
    jobs.push_back(shaped(env.blk, env.blk + 4, 64, OUT_INT32));
    jobs[0].irq = 1'b1;
    env.submit(jobs, 1'b0);
    fork
      env.axil.write(REG_RING_TAIL, env.tail, 4'hF, 1'b1);
      begin
        ctl.qreqn = 1'b0;
        for (int i = 0; i < 100; i++) begin
          @(negedge ctl.clk);
          if (!ctl.qacceptn) accepted_seen = 1'b1;
          if (ctl.qdeny) denied = 1'b1;
        end
        @(posedge ctl.clk);
        #1;
      end
    join
    if (accepted_seen) tmx_report::error("qch doorbell: quiesce accepted next to a doorbell");
    if (!denied) tmx_report::error("qch doorbell: request neither denied nor accepted");
    ctl.qreqn = 1'b1;
    env.run_and_check("qch doorbell job");
  endtask

  // Power controller that asks for quiescence at random times and wakes the
  // block when qactive rises, as an SoC controller would
  task automatic power_controller(ref bit stop, ref int accepted, ref int denied);
    while (!stop) begin
      bit is_accepted = 1'b0;
      bit is_denied = 1'b0;
      env.cycles($urandom_range(300));
      if (stop || !ctl.qacceptn || ctl.qdeny || !ctl.rst_n) continue;
      ctl.qreqn = 1'b0;
      for (int i = 0; i < 5000 && !is_accepted && !is_denied; i++) begin
        @(negedge ctl.clk);
        is_accepted = !ctl.qacceptn;
        is_denied   = ctl.qdeny;
      end
      @(posedge ctl.clk);
      #1;
      if (is_accepted && is_denied) tmx_report::error("qacceptn low and qdeny high together");
      if (!is_accepted && !is_denied)
        tmx_report::error("quiesce request neither accepted nor denied");
      if (is_accepted) begin
        int hold = $urandom_range(300);
        accepted++;
        if (env.axi.reads_in_flight() != 0 || env.axi.writes_in_flight() != 0)
          tmx_report::error("quiesce accepted with AXI bursts outstanding");
        for (int i = 0; i < hold; i++) begin
          @(negedge ctl.clk);
          if (env.axi.vif.arvalid || env.axi.vif.awvalid || env.axi.vif.wvalid)
            tmx_report::error("AXI request while quiesced");
          if (env.axil.vif.awready || env.axil.vif.wready || env.axil.vif.arready)
            tmx_report::error("register port ready while quiesced");
          if (ctl.qactive) break;
        end
        @(posedge ctl.clk);
        #1;
        ctl.qreqn = 1'b1;
        for (int i = 0; i < 5000 && !ctl.qacceptn; i++) begin
          @(posedge ctl.clk);
          #1;
        end
        if (!ctl.qacceptn) tmx_report::error("no exit from quiescence");
      end else begin
        denied++;
        env.cycles($urandom_range(20));
        ctl.qreqn = 1'b1;
        for (int i = 0; i < 5000 && ctl.qdeny; i++) begin
          @(posedge ctl.clk);
          #1;
        end
        if (ctl.qdeny) tmx_report::error("qdeny stuck after the request was withdrawn");
      end
    end
  endtask

  task automatic test_qch_random();
    bit stop = 1'b0;
    int accepted = 0;
    int denied = 0;
    memory_mode_from_plusargs();
    start(6);
    fork
      power_controller(stop, accepted, denied);
    join_none
    for (int b = 0; b < 8; b++) begin
      tmx_gemm_job jobs[$];
      int count = 1 + $urandom_range(3);
      for (int i = 0; i < count; i++) jobs.push_back(env.random_job());
      batch($sformatf("qchannel batch %0d", b), jobs);
      env.cycles($urandom_range(400));
    end
    stop = 1'b1;
    env.cycles(400);
    tmx_report::info($sformatf("qchannel random: %0d accepted, %0d denied", accepted, denied));
    if (accepted == 0 || denied == 0)
      tmx_report::error("qchannel random: the run did not see both an accept and a deny");
  endtask

  // 64x64x64 INT8 from doorbell to interrupt
  task automatic test_latency64();
    tmx_gemm_job jobs[$];
    longint cycles;
    env.axi.set_mode_fixed();
    start(4);
    for (int round = 0; round < 2; round++) begin
      string output_name = "int32_out";
      tmx_gemm_job job = shaped(64, 64, 64, (round == 0) ? OUT_INT32 : OUT_INT8, INIT_ZERO);
      if (round == 1) output_name = "int8_out";
      job.a_pad = 0;
      job.d_pad = 0;
      job.b_pad = 0;
      job.a_offset = 0;
      job.b_offset = 0;
      job.d_offset = 0;
      job.b_layout = B_PACKED;
      job.a_data = DATA_DENSE;
      job.b_data = DATA_DENSE;
      job.irq = 1'b1;
      jobs.delete();
      jobs.push_back(job);
      env.submit(jobs, 1'b0);
      env.doorbell();
      begin
        longint bell = env.axil.last_write_cycle;
        env.run_and_check({"latency64 ", output_name});
        cycles = env.irq_cycle - bell;
      end
      tmx_report::figure({"latency_64x64x64_", output_name, "_cycles"}, real'(cycles), "cycles",
                         "<= 1500", cycles <= 1500);
    end
  endtask

  // 256x256x1024 INT8 array utilization at 120-cycle reads, 48-cycle writes, 3 of 4 beats
  task automatic test_util256();
    tmx_gemm_job jobs[$];
    tmx_gemm_job job;
    longint cycles;
    longint ideal;
    real utilization;
    env.axi.set_mode_fixed();
    start(4);
    job = shaped(256, 256, 1024, OUT_INT32, INIT_ZERO);
    job.a_pad = 0;
    job.b_pad = 0;
    job.d_pad = 0;
    job.a_offset = 0;
    job.b_offset = 0;
    job.d_offset = 0;
    job.b_layout = B_PACKED;
    job.a_data = DATA_DENSE;
    job.b_data = DATA_DENSE;
    job.irq = 1'b1;
    jobs.push_back(job);
    env.submit(jobs, 1'b0);
    if (job.b_stride != 256 || job.b_chunk_stride != 128 * 256 || job.b_blk_stride != 4 * 128 * 256)
      tmx_report::info($sformatf(
                       "util256: B strides %0d/%0d/%0d differ from the packed weights layout",
                       job.b_stride,
                       job.b_chunk_stride,
                       job.b_blk_stride
                       ));
    env.doorbell();
    begin
      longint bell = env.axil.last_write_cycle;
      env.run_and_check("util256", 2000000);
      cycles = env.irq_cycle - bell;
    end
    ideal = longint'((256 + env.lanes - 1) / env.lanes) * ((256 + env.lanes - 1) / env.lanes) * ((1024 + 31) / 32);
    utilization = 100.0 * real'(ideal) / real'(cycles);
    tmx_report::info($sformatf(
                     "util256: %0d ideal steps in %0d cycles, peak reads %0d writes %0d",
                     ideal,
                     cycles,
                     env.axi.peak_reads,
                     env.axi.peak_writes
                     ));
    tmx_report::figure("utilization_256x256x1024_int8_pct", utilization, "%", ">= 90",
                       utilization >= 90.0);
  endtask

  // Dense job of the formats, accumulation and output of a sparse one
  function tmx_fp_job dense_like(tmx_fp_job sparse_job);
    tmx_fp_job job = env.random_sparse_gemm(sparse_job.pair);
    job.sparse = 1'b0;
    job.fmt_a = sparse_job.fmt_a;
    job.fmt_b = sparse_job.fmt_b;
    job.acc = sparse_job.acc;
    job.fmt_d = sparse_job.fmt_d;
    if (job.fmt_d == OUT_INT32 || job.fmt_d == OUT_INT8) job.act = ACT_NONE;
    job.make_params();
    return job;
  endfunction

  // Random sparse GEMMs and convolutions on one ring with dense jobs of every
  // format, and dense and sparse jobs of the same formats back to back
  task automatic test_sparse_random();
    int batches;
    int sparse_jobs = 0;
    if (!$value$plusargs("BATCHES=%d", batches)) batches = 4;
    memory_mode_from_plusargs();
    start(6 + $urandom_range(4));
    for (int b = 0; b < batches; b++) begin
      tmx_gemm_job jobs[$];
      int count = 1 + $urandom_range((env.ring_size - 2 < 4) ? env.ring_size - 2 : 4);
      while (jobs.size() < count) begin
        tmx_pair_e pair = ($urandom_range(2) == 0) ? PAIR_INT8 : PAIR_FP8;
        int roll = $urandom_range(9);
        tmx_fp_job sparse_job;
        if (roll < 6) begin
          if (roll < 4) sparse_job = env.random_sparse_gemm(pair);
          else sparse_job = env.random_sparse_conv(pair);
          jobs.push_back(sparse_job);
          sparse_jobs++;
        end else if (roll < 8) begin
          tmx_fp_job dense_job;
          sparse_job = env.random_sparse_gemm(pair);
          dense_job = dense_like(sparse_job);
          if (roll == 6) begin
            jobs.push_back(dense_job);
            jobs.push_back(sparse_job);
          end else begin
            jobs.push_back(sparse_job);
            jobs.push_back(dense_job);
          end
          sparse_jobs++;
        end else if (roll == 8) begin
          jobs.push_back(env.random_fp_job());
        end else begin
          jobs.push_back(env.random_job());
        end
      end
      last_irq(jobs);
      env.submit(jobs);
      env.run_and_check($sformatf("sparse random batch %0d", b));
      if ($urandom_range(3) == 0) env.axi.set_mode_random($urandom_range(5));
    end
    if (sparse_jobs == 0) tmx_report::error("sparse random: no sparse job was drawn");
    tmx_report::info($sformatf("sparse random: %0d sparse jobs", sparse_jobs));
  endtask

  // Output bytes of two jobs of one shape, in the design's memory and in the model's image
  function int compare_outputs(tmx_fp_job left, tmx_fp_job right, tmx_mem image, string label);
    longint unsigned row_bytes = left.d_row_bytes();
    longint unsigned scale_bytes = (left.n + 31) / 32;
    for (int unsigned row = 0; row < left.m; row++) begin
      for (longint unsigned b = 0; b < row_bytes; b++) begin
        byte unsigned one = image.read_byte(left.d_address + addr_t'(row * left.d_stride + b));
        byte unsigned two = image.read_byte(right.d_address + addr_t'(row * right.d_stride + b));
        if (one != two) begin
          tmx_report::error($sformatf(
                            "%s: D row %0d byte %0d sparse %02h dense %02h", label, row, b, one, two));
          return 1;
        end
      end
      if (!tmx_fp::output_is_mx(left.fmt_d)) continue;
      for (longint unsigned b = 0; b < scale_bytes; b++) begin
        byte unsigned one = image.read_byte(left.sd_address + addr_t'(row * left.sd_stride + b));
        byte unsigned two = image.read_byte(right.sd_address + addr_t'(row * right.sd_stride + b));
        if (one != two) begin
          tmx_report::error($sformatf(
                            "%s: D scale row %0d byte %0d sparse %02h dense %02h", label, row, b, one,
                            two));
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // Each sparse job whose dense equivalent gives the same bits is followed on
  // the ring by that dense job, and the two outputs must match bit for bit
  task automatic test_sparse_dense_equiv();
    int batches;
    int compared = 0;
    int skipped = 0;
    if (!$value$plusargs("BATCHES=%d", batches)) batches = 4;
    memory_mode_from_plusargs();
    start(8);
    for (int b = 0; b < batches; b++) begin
      tmx_gemm_job sparse_list[$];
      tmx_gemm_job twin_list[$];
      tmx_fp_job pairs[$];
      int count = 1 + $urandom_range(2);
      for (int i = 0; i < count; i++) begin
        tmx_pair_e pair = ((b + i) % 2 == 0) ? PAIR_INT8 : PAIR_FP8;
        tmx_fp_job job = ($urandom_range(2) == 0) ? env.random_sparse_conv(pair) :
            env.random_sparse_gemm(pair);
        if (job.sp_pattern == SP_EQUAL || job.sp_pattern == SP_MIXED) job.sp_pattern = SP_RANDOM;
        if (job.sp_a_special != SPA_NONE) job.sp_a_special = SPA_KEPT;
        sparse_list.push_back(job);
      end
      env.submit(sparse_list, 1'b0);
      foreach (sparse_list[i]) begin
        tmx_fp_job job;
        void'($cast(job, sparse_list[i]));
        if (!env.dense_equivalence_holds(job)) begin
          tmx_report::info($sformatf(
                           "slot %0d has an A infinity or NaN at a pruned position, no dense twin",
                           job.ring_index));
          skipped++;
          continue;
        end
        begin
          tmx_fp_job twin = env.dense_equivalent(job);
          twin_list.push_back(twin);
          pairs.push_back(job);
          pairs.push_back(twin);
        end
      end
      if (twin_list.size() == 0) twin_list.push_back(env.random_fp_job());
      last_irq(twin_list);
      env.submit(twin_list);
      env.run_and_check($sformatf("sparse dense-equivalence batch %0d", b));
      for (int i = 0; i < pairs.size(); i += 2) begin
        string label = $sformatf("sparse slot %0d against dense slot %0d", pairs[i].ring_index,
                                 pairs[i+1].ring_index);
        if (compare_outputs(pairs[i], pairs[i+1], env.model.image, {label, " in the model"}) == 0 &&
            compare_outputs(pairs[i], pairs[i+1], env.mem, {label, " in the design"}) == 0) begin
          tmx_report::info({label, ": outputs match"});
          env.trans_cov.sample_equivalence(pairs[i].fmt_a, pairs[i].fmt_b, pairs[i].acc,
                                           pairs[i].fmt_d);
        end
        compared++;
      end
    end
    if (compared == 0) tmx_report::error("sparse dense-equivalence: no job could be compared");
    tmx_report::info($sformatf("sparse dense-equivalence: %0d pairs compared, %0d sparse jobs without a twin",
                               compared, skipped));
  endtask
endclass
