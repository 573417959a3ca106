// Top-level tests of transposed loads under errors, abort and quiesce, and of a stalled load intake

class tmx_load_tests extends tmx_nn_tests;
  function new(tmx_env environment);
    super.new(environment);
  endfunction

  task automatic run(string name);
    case (name)
      "trans_load_error": test_trans_error();
      "trans_load_abort": test_trans_abort();
      "trans_load_qchannel": test_trans_qchannel();
      "load_intake_stall": test_intake_stall();
      default: super.run(name);
    endcase
  endtask

  // Helpers

  // A job with B stored K x N: ATTN_PV or GEMM with b_kn, with a fixed operand pair
  function tmx_nn_job trans_job(int opcode, tmx_pair_e pair, int unsigned batch, int unsigned m,
                                int unsigned n, int unsigned k);
    tmx_nn_job job = nn_job(opcode, pair);
    set_matrix(job, (opcode == OP_ATTN_PV) ? batch : 1, m, n, k);
    return job;
  endfunction

  static function int unsigned chunk_elements(tmx_env environment, tmx_fp_job job);
    return environment.chunk_bytes * 8 / tmx_fp::operand_bits(job.fmt_b);
  endfunction

  // Byte of B element (batch entry, k, n) of a job with B stored K x N
  function addr_t trans_b_byte(tmx_nn_job job, int unsigned entry, int unsigned k, int unsigned n);
    longint unsigned column = longint'(n) * tmx_fp::operand_bits(job.fmt_b) / 8;
    return job.b_address + addr_t'(longint'(entry) * job.b_batch_stride +
                                   longint'(k) * job.b_stride + column);
  endfunction

  function longint unsigned d_bytes(tmx_fp_job job);
    tmx_nn_job nn;
    longint unsigned matrix = longint'(job.m - 1) * job.d_stride + job.d_row_bytes();
    if ($cast(nn, job) && nn.opcode == OP_ATTN_PV) return longint'(nn.batch - 1) * nn.d_batch_stride + matrix;
    return matrix;
  endfunction

  // Every region of a job that the drain stops
  function void stop_job(tmx_fp_job job, string label);
    env.axi.stop_region(job.a_address, job.a_bytes, {label, " A"});
    env.axi.stop_region(job.b_address, job.b_bytes, {label, " B"});
    env.axi.stop_region(job.p_address - EXT_BYTES, EXT_BYTES + longint'(job.n) * PARAM_BYTES, {
                        label, " parameters"});
    env.axi.stop_region(job.d_address, d_bytes(job), {label, " D"});
  endfunction

  // Wait for the error or abort interrupt; the drain must have left nothing outstanding
  task automatic wait_stop(string label, bit [31:0] status_bit);
    bit seen;
    bit found = 1'b0;
    bit [31:0] status;
    for (int tries = 0; tries < 8 && !found; tries++) begin
      env.wait_irq(200000, seen);
      if (!seen) break;
      if (env.axi.reads_in_flight() != 0 || env.axi.writes_in_flight() != 0)
        tmx_report::error($sformatf(
                          "%s: interrupt with %0d reads and %0d writes outstanding",
                          label,
                          env.axi.reads_in_flight(),
                          env.axi.writes_in_flight()
                          ));
      env.axil.read(REG_IRQ_STATUS, status);
      env.axil.write(REG_IRQ_STATUS, status);
      found = (status & status_bit) != 0;
    end
    if (!found) tmx_report::error($sformatf("%s: no interrupt with IRQ_STATUS %h", label, status_bit));
  endtask

  function int reads_on(int id);
    int count = 0;
    foreach (env.axi.reads[i]) if (env.axi.reads[i].id == id) count++;
    return count;
  endfunction

  // Wait until a B read is outstanding; every B in these tests is stored K x N
  task automatic wait_b_read(string label, longint budget, output bit found);
    found = 1'b0;
    for (longint i = 0; i < budget && !found; i++) begin
      env.cycles(1);
      found = reads_on(2) > 0;
    end
    if (!found) tmx_report::error($sformatf("%s: no B read within %0d cycles", label, budget));
  endtask

  // Read errors on transposed B loads. The failing job and the one after it
  // are stopped, the earlier job retires complete, and after the drain no
  // address or strobed beat goes to a stopped job.
  task automatic test_trans_error();
    full_semantics();
    memory_mode_from_plusargs();
    env.axi.drain_expected = 1'b1;
    start(8);
    for (int round = 0; round < 4; round++) begin
      tmx_gemm_job jobs[$];
      tmx_gemm_job earlier = shaped(env.blk + 3, 11, 60, OUT_INT32);
      tmx_nn_job failing;
      tmx_nn_job later;
      int unsigned entry = 0;
      int unsigned k_row;
      int unsigned n_col;
      int code = (round % 2 == 0) ? ERR_RD_SLVERR : ERR_RD_DECERR;
      string label = $sformatf("trans error %0d", round);
      addr_t target;
      bit [31:0] low;
      bit [31:0] high;

      // Second chunk of the second block column, the first B beat, or the last K row
      case (round)
        0: begin
          failing = trans_job(OP_ATTN_PV, PAIR_FP8, 2, 20, env.blk + 9, 2 * env.chunk_bytes + 10);
          entry = 1;
          k_row = chunk_elements(env, failing) + 5;
          n_col = env.blk + 2;
        end
        1: begin
          failing = trans_job(OP_GEMM, PAIR_INT8, 1, env.blk + 5, env.blk + 3, 2 * env.chunk_bytes + 9);
          k_row = chunk_elements(env, failing) + 40;
          n_col = env.blk + 1;
        end
        2: begin
          failing = trans_job(OP_GEMM, PAIR_FP16, 1, 17, env.blk - 5, env.chunk_bytes + 3);
          k_row = 0;
          n_col = 0;
        end
        default: begin
          failing = trans_job(OP_ATTN_PV, PAIR_FP4, 3, 9, 2 * env.blk + 1, 2 * env.chunk_bytes + 64);
          entry = 2;
          k_row = failing.k - 1;
          n_col = 2 * env.blk;
        end
      endcase
      later = trans_job(OP_GEMM, PAIR_BF16, 1, 12, 21, 40);
      earlier.irq = 1'b0;
      failing.irq = 1'b0;
      later.irq = 1'b1;
      jobs.push_back(earlier);
      jobs.push_back(failing);
      jobs.push_back(later);
      env.submit(jobs, 1'b0);
      target = trans_b_byte(failing, entry, k_row, n_col);
      env.axi.read_errors[target[39:6]] = (code == ERR_RD_SLVERR) ? 2'b10 : 2'b11;
      env.axi.error_bursts.delete();
      stop_job(failing, $sformatf("failing job %0d", failing.ring_index));
      stop_job(later, $sformatf("later job %0d", later.ring_index));
      env.axi.stop_armed = 1'b1;
      env.doorbell();

      wait_stop(label, IRQ_ERROR);
      if (env.axi.stop_cycle < 0) tmx_report::error($sformatf("%s: no error response was given", label));
      env.axil.read(REG_ERR_ADDR_LO, low);
      env.axil.read(REG_ERR_ADDR_HI, high);
      if (!env.error_address_known({high[7:0], low}))
        tmx_report::error($sformatf(
                          "%s: ERR_ADDR %h is not the address of a failed burst (beat %h)",
                          label,
                          {high[7:0], low},
                          {target[39:6], 6'd0}
                          ));
      settle_halt(label, code);
      env.axil.expect_reg(REG_RING_HEAD, failing.ring_index, 32'hFFFF, {label, " head at the failing job"});
      tmx_report::info($sformatf("%s: stop at cycle %0d", label, env.axi.stop_cycle));

      env.axi.stop_clear();
      env.axi.read_errors.delete();
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
      env.run_and_check({label, " restart"});
    end
  endtask

  // Abort while a transposed B read is outstanding, then restart
  task automatic test_trans_abort();
    full_semantics();
    memory_mode_from_plusargs();
    env.axi.drain_expected = 1'b1;
    start(8);
    for (int round = 0; round < 3; round++) begin
      tmx_gemm_job jobs[$];
      tmx_nn_job first;
      tmx_nn_job second;
      string label = $sformatf("trans abort %0d", round);
      bit found;
      bit [31:0] value;
      case (round)
        0: first = trans_job(OP_ATTN_PV, PAIR_INT8, 2, env.blk + 4, env.blk + 7, 2 * env.chunk_bytes + 20);
        1: first = trans_job(OP_GEMM, PAIR_FP4, 1, 2 * env.blk, env.blk + 9, 3 * env.chunk_bytes);
        default: first = trans_job(OP_GEMM, PAIR_BF16, 1, env.blk, 2 * env.blk - 3, env.chunk_bytes + 8);
      endcase
      second = trans_job(OP_ATTN_PV, PAIR_FP8, 2, 10, 19, 70);
      first.irq = 1'b0;
      second.irq = 1'b1;
      jobs.push_back(first);
      jobs.push_back(second);

      // Long read latency keeps the transposed reads outstanding across the register write
      env.axi.read_latency_min = 100;
      env.axi.read_latency_max = 220;
      env.submit(jobs);
      wait_b_read(label, 20000, found);
      env.cycles($urandom_range(round * 40));
      env.axil.read(REG_RING_HEAD, value);
      tmx_report::info($sformatf("%s: %0d B reads outstanding, head %0d", label, reads_on(2), value));
      stop_job(first, "first job");
      stop_job(second, "second job");
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_ABORT);
      env.axi.stop_cycle = ctl.cycle;
      if (reads_on(2) == 0) tmx_report::info($sformatf("%s: B reads done before the abort took effect", label));
      wait_stop(label, IRQ_ABORT);
      settle_halt(label, ERR_ABORT);
      begin
        addr_t descriptor = env.ring_base + addr_t'(DESC_BYTES * env.head);
        env.axil.expect_reg(REG_ERR_ADDR_LO, descriptor[31:0], '1, {label, " ERR_ADDR_LO"});
        env.axil.expect_reg(REG_ERR_ADDR_HI, {24'h0, descriptor[39:32]}, '1, {label, " ERR_ADDR_HI"});
      end
      env.axil.expect_reg(REG_RING_HEAD, first.ring_index, 32'hFFFF, {label, " head at the first job"});

      env.axi.stop_clear();
      memory_mode_from_plusargs();
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
      env.run_and_check({label, " restart"});
    end
  endtask

  // A quiesce request while a transposed load is outstanding is denied, the
  // job completes, and the idle block accepts the next request
  task automatic test_trans_qchannel();
    full_semantics();
    memory_mode_from_plusargs();
    start(6);
    for (int round = 0; round < 2; round++) begin
      tmx_gemm_job jobs[$];
      tmx_nn_job job;
      string label = $sformatf("trans qch %0d", round);
      bit found;
      bit denied = 1'b0;
      bit accepted;
      if (round == 0) job = trans_job(OP_ATTN_PV, PAIR_FP16, 2, env.blk + 2, env.blk + 5, env.chunk_bytes + 30);
      else job = trans_job(OP_GEMM, PAIR_FP8, 1, 2 * env.blk - 1, env.blk + 11, 2 * env.chunk_bytes + 1);
      job.irq = 1'b1;
      jobs.push_back(job);
      env.axi.read_latency_min = 80;
      env.axi.read_latency_max = 200;
      env.submit(jobs);
      wait_b_read(label, 20000, found);
      ctl.qreqn = 1'b0;
      for (int i = 0; i < 50; i++) begin
        @(negedge ctl.clk);
        if (!ctl.qacceptn) tmx_report::error($sformatf("%s: accepted with a transposed load outstanding", label));
        if (ctl.qdeny) begin
          denied = 1'b1;
          break;
        end
      end
      @(posedge ctl.clk);
      #1;
      if (!denied) tmx_report::error($sformatf("%s: no deny within 50 cycles", label));
      if (!ctl.qactive) tmx_report::error($sformatf("%s: qactive low while a job runs", label));
      env.run_and_check(label);
      if (!ctl.qdeny) tmx_report::error($sformatf("%s: qdeny dropped before qreqn rose", label));
      if (!ctl.qacceptn) tmx_report::error($sformatf("%s: accepted after deny", label));
      ctl.qreqn = 1'b1;
      env.cycles(10);
      if (ctl.qdeny) tmx_report::error($sformatf("%s: qdeny stuck after qreqn rose", label));
      memory_mode_from_plusargs();
      env.cycles(20);
      quiesce({label, " idle"}, accepted);
      if (!accepted) tmx_report::error($sformatf("%s: idle block did not accept", label));
      wake({label, " idle"});
    end
  endtask

  // Many small MX loads behind slow, back-pressured reads, so that the DMA's
  // load intake fills up while the sequencer still has scale loads to send
  task automatic test_intake_stall();
    int batches;
    if (!$value$plusargs("BATCHES=%d", batches)) batches = 3;
    full_semantics();
    start(8);
    for (int b = 0; b < batches; b++) begin
      tmx_gemm_job jobs[$];
      int count = 2 + $urandom_range(2);
      env.axi.set_mode_random(0);
      env.axi.read_latency_min = 150 + $urandom_range(100);
      env.axi.read_latency_max = env.axi.read_latency_min + 250;
      env.axi.ar_ready_pct = 20 + $urandom_range(20);
      env.axi.r_valid_pct = 25 + $urandom_range(20);
      for (int i = 0; i < count; i++) begin
        tmx_pair_e pair = $urandom_range(1) ? PAIR_MX8 : PAIR_MXFP4;
        if ($urandom_range(2) == 0) begin
          tmx_nn_job conv = nn_job(OP_CONV, pair);
          int unsigned c_in = (pair == PAIR_MXFP4) ? 2 * $urandom_range(30, 17) : $urandom_range(60, 33);
          set_conv(conv, 1, 4 + $urandom_range(2), 4 + $urandom_range(2), c_in, 3 + $urandom_range(12),
                   3, 3, 1, 1, 1, 1, 1, 1);
          jobs.push_back(conv);
        end else begin
          int unsigned chunks = 5 + $urandom_range(4);
          tmx_fp_job job = fp_job(pair, $urandom_range(1), $urandom_range(1),
                                  $urandom_range(1) ? ACC_FP32 : ACC_FP16, 1 + $urandom_range(12),
                                  1 + $urandom_range(env.blk + 8),
                                  chunks * env.chunk_bytes * 8 / ((pair == PAIR_MXFP4) ? 4 : 8) - $urandom_range(40),
                                  $urandom_range(1) ? OUT_FP32 : OUT_MXE4M3);
          jobs.push_back(job);
        end
      end
      nn_batch($sformatf("intake stall batch %0d", b), jobs, 2000000);
    end
  endtask
endclass
