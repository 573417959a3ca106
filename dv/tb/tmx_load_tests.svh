// Top-level tests of loads under errors, abort and quiesce, and of a stalled load intake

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
      "ext_record_error": test_ext_record_error();
      "ext_record_abort": test_ext_record_abort();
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

  // MX jobs of one block with several K chunks and little compute per chunk,
  // behind jobs whose B is stored K x N and between each other, with B and
  // scale rows far apart and one or two streams far slower than the rest. A
  // chunk's loads then reach the DMA's intake while the stream they need is
  // still busy with a load of the other kind (im2col or plain rows, plain or
  // transposed B), and wait there. +KIND=conv or gemm keeps one kind of MX job.
  task automatic test_intake_stall();
    int batches;
    string kind;
    if (!$value$plusargs("BATCHES=%d", batches)) batches = 3;
    if (!$value$plusargs("KIND=%s", kind)) kind = "mix";
    full_semantics();
    start(8);
    for (int b = 0; b < batches; b++) begin
      tmx_gemm_job jobs[$];
      env.axi.set_mode_random(0);
      env.axi.read_latency_min = 10 + $urandom_range(30);
      env.axi.read_latency_max = env.axi.read_latency_min + 40;
      env.axi.ar_ready_pct = 40 + $urandom_range(30);

      // A, B or scale reads far slower than the rest, in turn
      env.axi.id_extra_latency[1] = (b % 3 != 1) ? 250 + $urandom_range(250) : 0;
      env.axi.id_extra_latency[2] = (b % 3 == 1) ? 250 + $urandom_range(250) : 0;
      env.axi.id_extra_latency[3] = (b % 3 != 0) ? 250 + $urandom_range(250) : 0;

      for (int i = 0; i < 3; i++) begin
        tmx_pair_e pair = $urandom_range(1) ? PAIR_MX8 : PAIR_MXFP4;
        bit conv = (kind == "conv") || (kind == "mix" && i != 1);
        tmx_nn_job kn = trans_job($urandom_range(1) ? OP_GEMM : OP_ATTN_PV, random_pair(30, "plain"), 1,
                                  1 + $urandom_range(15), 4 + $urandom_range(env.blk - 4),
                                  2 * env.chunk_bytes + $urandom_range(env.chunk_bytes));
        if (i != 2) jobs.push_back(kn);
        if (conv) begin
          tmx_nn_job job = nn_job(OP_CONV, pair);
          int unsigned c_in = (pair == PAIR_MXFP4) ? 2 * $urandom_range(80, 49) : $urandom_range(96, 40);
          job.b_pad = 70 + $urandom_range(60);
          job.sb_pad = 70 + $urandom_range(60);
          job.b_layout = B_PLAIN;
          job.sb_kind = SCALE_NEAR;
          set_conv(job, 1, 2 + $urandom_range(3), 2 + $urandom_range(3), c_in, 4 + $urandom_range(env.blk - 4),
                   3, 3, 1, 1, 1, 1, 1, 1);
          jobs.push_back(job);
        end else begin
          tmx_fp_job job = fp_job(pair, $urandom_range(1), $urandom_range(1), ACC_FP32,
                                  1 + $urandom_range(15), 4 + $urandom_range(env.blk - 4),
                                  5 * env.chunk_bytes * 8 / ((pair == PAIR_MXFP4) ? 4 : 8) - $urandom_range(40),
                                  $urandom_range(1) ? OUT_FP32 : OUT_MXE4M3);
          job.b_pad = 70 + $urandom_range(60);
          job.sa_pad = 70 + $urandom_range(60);
          job.sb_pad = 70 + $urandom_range(60);
          job.b_layout = B_PLAIN;
          job.sb_kind = SCALE_NEAR;
          jobs.push_back(job);
        end
      end
      nn_batch($sformatf("intake stall batch %0d", b), jobs, 2000000);
    end
    env.axi.id_extra_latency[1] = 0;
    env.axi.id_extra_latency[2] = 0;
    env.axi.id_extra_latency[3] = 0;
  endtask

  // Read errors on the extension record: on either beat of a record that
  // spans two beats, and on an aligned record. The job fails before any of
  // its operand or parameter reads, and the earlier job retires.
  task automatic test_ext_record_error();
    memory_mode_from_plusargs();
    env.axi.drain_expected = 1'b1;
    start(8);
    for (int round = 0; round < 3; round++) begin
      tmx_gemm_job jobs[$];
      tmx_gemm_job earlier = shaped(env.blk + 2, 13, 70, OUT_INT8, INIT_BIAS);
      tmx_fp_job job = fp_job(PAIR_FP8, round == 1, 1'b0, ACC_FP32, 20, env.blk + 3, 90, OUT_BF16,
                              INIT_BIAS);
      tmx_gemm_job later = shaped(9, 7, 33, OUT_INT32);
      int code = (round == 1) ? ERR_RD_DECERR : ERR_RD_SLVERR;
      string label = $sformatf("ext record error %0d", round);
      addr_t record;
      addr_t beat;
      addr_t first_param_line;

      // Rounds 0 and 1 place the record across two beats
      job.p_offset = (round == 2) ? 0 : 1 + $urandom_range(14);
      earlier.irq = 1'b0;
      job.irq = 1'b0;
      later.irq = 1'b1;
      jobs.push_back(earlier);
      jobs.push_back(job);
      jobs.push_back(later);
      env.submit(jobs, 1'b0);
      record = job.p_address - EXT_BYTES;
      beat = {record[39:6], 6'd0} + ((round == 1) ? 64 : 0);
      if ((record[5:0] == 0) != (round == 2))
        tmx_report::error($sformatf("%s: record at %h is not placed as the round needs", label, record));
      env.axi.read_errors[beat[39:6]] = (code == ERR_RD_SLVERR) ? 2'b10 : 2'b11;
      env.axi.error_bursts.delete();

      // The record's last beat may hold the first parameter records, so the watch starts after it
      first_param_line = {record[39:6] + ((record[5:0] == 0) ? 34'd1 : 34'd2), 6'd0};
      env.axi.watch(job.a_address, job.a_bytes, {label, " A"});
      env.axi.watch(job.b_address, job.b_bytes, {label, " B"});
      env.axi.watch(first_param_line, job.p_address + addr_t'(job.n * PARAM_BYTES) - first_param_line,
                    {label, " parameters"});
      env.doorbell();

      wait_stop(label, IRQ_ERROR);
      settle_halt(label, code);
      env.axil.expect_reg(REG_RING_HEAD, job.ring_index, 32'hFFFF, {label, " head at the job"});
      env.axil.expect_reg(REG_ERR_ADDR_LO, beat[31:0], '1, {label, " ERR_ADDR_LO"});
      env.axil.expect_reg(REG_ERR_ADDR_HI, {24'h0, beat[39:32]}, '1, {label, " ERR_ADDR_HI"});

      env.axi.read_errors.delete();
      env.axi.unwatch();
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
      env.run_and_check({label, " restart"});
    end
  endtask

  // An abort around the extension record read of an E4M3 job whose record
  // spans two beats, while an INT8 GEMM before it keeps 15 read slots with
  // its A and B data held back. The first record read takes the slot kept
  // for ID 0, so the second one cannot issue until the first returns.
  // Rounds place the abort after the job's descriptor read, at and after
  // the first record read's grant, and at and after its return. No address
  // of either stopped job, the second record beat included, may be
  // presented later than the stop window after the abort. A restart and a
  // later batch then run to the model's result.
  task automatic test_ext_record_abort();
    int unsigned anchors[6] = '{0, 1, 2, 2, 3, 3};
    string anchor_names[4] = '{
        "descriptor grant",
        "descriptor return",
        "record grant",
        "record return"
    };
    memory_mode_from_plusargs();
    env.axi.drain_expected = 1'b1;
    start(8);
    for (int round = 0; round < 6; round++) begin
      tmx_gemm_job jobs[$];
      tmx_gemm_job holder = shaped(2 * env.blk, 2 * env.blk, 4 * env.chunk_bytes, OUT_INT32);
      tmx_fp_job job = fp_job(PAIR_FP8, 0, 0, ACC_FP32, env.blk - 3, env.blk + 5, 90, OUT_FP32);
      string label = $sformatf("ext record abort %0d", round);
      int latency;
      int unsigned lows[6];
      int unsigned highs[6];
      int offset;
      addr_t descriptor;
      addr_t record;
      addr_t first_beat;
      longint anchor_cycle[4] = '{-1, -1, -1, -1};
      longint second_cycle = -1;
      longint abort_cycle;
      int operand_reads = -1;
      int held = 0;

      // Abort offsets: before the record read, at its grant, while it is out, at and after its return
      env.axi.set_mode_random(0);
      env.axi.read_latency_fixed = 20 + $urandom_range(12);
      env.axi.long_latency_pct = 0;
      env.axi.ar_ready_pct = 100;
      env.axi.r_valid_pct = 100;
      latency = env.axi.read_latency_fixed;
      lows = '{0, 0, 0, 3, 0, 2};
      highs = '{latency / 2, 2, 2, latency / 2, 1, 8};
      offset = $urandom_range(highs[round], lows[round]);

      // The GEMM first, until its A and B reads hold 15 slots
      holder.irq = 1'b0;
      jobs.push_back(holder);
      env.axi.hold_ids  = 16'b0110;
      env.axi.log_reads = 1'b1;
      env.axi.ar_log.delete();
      env.submit(jobs);
      for (int i = 0; i < 20000 && held < 15; i++) begin
        env.cycles(1);
        held = reads_on(1) + reads_on(2);
      end
      if (held < 15)
        tmx_report::error($sformatf("%s: %0d A and B reads held instead of 15", label, held));

      // Then the E4M3 job, whose record starts off a 64-byte boundary
      job.p_offset = 1 + $urandom_range(14);
      job.irq = 1'b1;
      jobs.delete();
      jobs.push_back(job);
      env.submit(jobs, 1'b0);
      descriptor = env.ring_base + addr_t'(DESC_BYTES * job.ring_index);
      first_beat = {job.p_address[39:6] - 34'd1, 6'd0};
      record = job.p_address - EXT_BYTES;
      if (record[5:0] == 0)
        tmx_report::error($sformatf("%s: record at %h is aligned", label, record));
      env.axi.stop_region(holder.a_address, holder.a_bytes, "holding job A");
      env.axi.stop_region(holder.b_address, holder.b_bytes, "holding job B");
      env.axi.stop_region(holder.p_address, longint'(holder.n) * PARAM_BYTES,
                          "holding job parameters");
      env.axi.stop_region(holder.d_address, longint'(holder.m - 1) * holder.d_stride + 4 * holder.n,
                          "holding job D");
      stop_job(job, "E4M3 job");
      env.doorbell();

      for (int i = 0; i < 20000 && anchor_cycle[anchors[round]] < 0; i++) begin
        env.cycles(1);
        scan_record_reads(descriptor, first_beat, anchor_cycle, second_cycle, operand_reads);
      end
      if (anchor_cycle[anchors[round]] < 0)
        tmx_report::error($sformatf(
                          "%s: no %s within 20000 cycles", label, anchor_names[anchors[round]]));
      env.cycles(offset);
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_ABORT, 4'hF, 1'b1);
      abort_cycle = env.axil.last_write_cycle;
      env.axi.stop_cycle = abort_cycle;

      // Release the operand data once the first record read has had time to return
      for (int i = 0; i < 2 * latency + 10; i++) begin
        env.cycles(1);
        scan_record_reads(descriptor, first_beat, anchor_cycle, second_cycle, operand_reads);
      end
      env.axi.hold_ids = '0;
      wait_stop(label, IRQ_ABORT);
      scan_record_reads(descriptor, first_beat, anchor_cycle, second_cycle, operand_reads);
      env.axi.log_reads = 1'b0;
      tmx_report::info($sformatf(
                       "%s: abort at %0d, %0d after the %s; descriptor read %0d to %0d, record reads at %0d (to %0d, %0d operand reads out) and %0d",
                       label,
                       abort_cycle,
                       offset,
                       anchor_names[anchors[round]],
                       anchor_cycle[0],
                       anchor_cycle[1],
                       anchor_cycle[2],
                       anchor_cycle[3],
                       operand_reads,
                       second_cycle
                       ));
      if (anchor_cycle[2] >= 0 && operand_reads != 15)
        tmx_report::error(
            $sformatf(
            "%s: %0d operand reads out at the first record read instead of 15", label, operand_reads
            ));
      if (second_cycle > abort_cycle + env.axi.stop_window)
        tmx_report::error($sformatf(
                          "%s: second record beat %h read at %0d, %0d cycles after the abort at %0d",
                          label,
                          first_beat + 64,
                          second_cycle,
                          second_cycle - abort_cycle,
                          abort_cycle
                          ));

      settle_halt(label, ERR_ABORT);
      env.axil.expect_reg(REG_RING_HEAD, holder.ring_index, 32'hFFFF, {
                          label, " head at the holding job"});
      descriptor = env.ring_base + addr_t'(DESC_BYTES * holder.ring_index);
      env.axil.expect_reg(REG_ERR_ADDR_LO, descriptor[31:0], '1, {label, " ERR_ADDR_LO"});
      env.axil.expect_reg(REG_ERR_ADDR_HI, {24'h0, descriptor[39:32]}, '1, {label, " ERR_ADDR_HI"});
      env.axi.stop_clear();

      // Restart the stopped jobs, then a later batch with a two-beat record of its own
      memory_mode_from_plusargs();
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
      env.run_and_check({label, " restart"});
      jobs.delete();
      jobs.push_back(fp_job(PAIR_FP8, 1, 0, ACC_FP32, 9, env.blk + 2, 70, OUT_FP32, INIT_ZERO));
      jobs[0].p_offset = 1 + $urandom_range(14);
      jobs.push_back(shaped(env.blk + 1, 11, env.chunk_bytes + 9, OUT_INT8, INIT_BIAS));
      fp_batch({label, " later jobs"}, jobs);
    end
  endtask

  // Grant and return cycles of the descriptor and the record reads of one
  // job, and the operand reads out when its first record read is granted
  function void scan_record_reads(addr_t descriptor, addr_t first_beat, ref longint anchor_cycle[4],
                                  ref longint second_cycle, ref int operand_reads);
    foreach (env.axi.ar_log[r]) begin
      tmx_read_record read = env.axi.ar_log[r];
      if (read.id != 0) continue;
      if (read.address == descriptor) begin
        anchor_cycle[0] = read.cycle;
        anchor_cycle[1] = read.done_cycle;
      end
      if (read.address == first_beat) begin
        if (anchor_cycle[2] < 0)
          operand_reads = reads_on(1) + reads_on(2) + reads_on(3) + reads_on(4);
        anchor_cycle[2] = read.cycle;
        anchor_cycle[3] = read.done_cycle;
      end
      if (read.address == first_beat + 64) second_cycle = read.cycle;
    end
  endfunction
endclass
