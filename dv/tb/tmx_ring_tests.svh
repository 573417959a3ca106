// Top-level tests of waiting semaphores, sleep on a halted ring, prior C around stops and store order

// One AXI burst seen at the ports, with the cycles of its handshakes
class tmx_burst_event;
  bit [3:0] id;
  addr_t address;
  int len;
  longint start_cycle;
  longint end_cycle = -1;
endclass

// One store burst at the ports, the bytes its beats strobe and the jobs that may own it
class tmx_store_burst;
  addr_t address;
  int len;
  longint cycle;
  int beats;
  addr_t bytes[$];
  int owners[$];
endclass

class tmx_ring_tests extends tmx_tput_tests;
  // Port log of one batch, sampled on the falling edge as the memory model does
  bit logging = 1'b0;
  longint read_error_cycle;
  tmx_burst_event write_log[$];
  tmx_burst_event read_log[$];
  tmx_burst_event writes_open[16][$];
  bit store_logging = 1'b0;
  tmx_store_burst store_log[$];

  function new(tmx_env environment);
    super.new(environment);
  endfunction

  task automatic run(string name);
    case (name)
      "sem_signal_queue": test_sem_signal_queue();
      "sram_sleep_halted": test_sram_sleep_halted();
      "prior_c_alternate": test_prior_c_alternate();
      "prior_c_freed_stop": test_prior_c_freed_stop();
      "mx_store_order": test_mx_store_order();
      "store_order_random": test_store_order_random();
      default: super.run(name);
    endcase
  endtask

  // Port log

  task automatic port_log();
    virtual tmx_axi_if vif = env.axi.vif;
    while (logging) begin
      longint now;
      @(negedge vif.clk);
      now = ctl.cycle + 1;
      if (!ctl.rst_n) continue;
      if (vif.awvalid && vif.awready) begin
        tmx_burst_event burst = new();
        burst.id = vif.awid;
        burst.address = vif.awaddr;
        burst.len = int'(vif.awlen);
        burst.start_cycle = now;
        write_log.push_back(burst);
        writes_open[vif.awid].push_back(burst);
      end
      if (vif.bvalid && vif.bready && writes_open[vif.bid].size() > 0) begin
        tmx_burst_event burst = writes_open[vif.bid].pop_front();
        burst.end_cycle = now;
      end
      if (vif.arvalid && vif.arready) begin
        tmx_burst_event burst = new();
        burst.id = vif.arid;
        burst.address = vif.araddr;
        burst.len = int'(vif.arlen);
        burst.start_cycle = now;
        read_log.push_back(burst);
      end
      if (vif.rvalid && vif.rready && vif.rresp != 2'b00 && read_error_cycle < 0) read_error_cycle = now;
    end
  endtask

  task automatic start_log();
    write_log.delete();
    read_log.delete();
    read_error_cycle = -1;
    foreach (writes_open[i]) writes_open[i].delete();
    logging = 1'b1;
    fork
      port_log();
    join_none
  endtask

  task automatic stop_log();
    logging = 1'b0;
    env.cycles(2);
  endtask

  static function bit overlaps(tmx_burst_event burst, addr_t low, longint unsigned bytes);
    addr_t first = {burst.address[39:6], 6'd0};
    addr_t last = first + addr_t'(64 * (burst.len + 1));
    return bytes > 0 && first < low + addr_t'(bytes) && low < last;
  endfunction

  static function int unsigned d_element_bytes(int fmt_d);
    case (fmt_d)
      OUT_INT8, OUT_E4M3, OUT_E5M2: return 1;
      OUT_FP16, OUT_BF16: return 2;
      default: return 4;
    endcase
  endfunction

  // Bytes from the first D element to the last, rows apart included
  static function longint unsigned d_span(tmx_gemm_job job);
    return longint'(job.m - 1) * job.d_stride + longint'(job.n) * d_element_bytes(job.fmt_d);
  endfunction

  // Earliest address handshake on an ID that touches a region, or -1
  function longint first_read(int id, addr_t low, longint unsigned bytes);
    foreach (read_log[i])
      if (read_log[i].id == id && overlaps(read_log[i], low, bytes)) return read_log[i].start_cycle;
    return -1;
  endfunction

  // Semaphores

  // Three SEM_SIGNALs wait behind GEMMs whose write responses come 300 to
  // 500 cycles late, two of them back to back, while later jobs are fetched
  // and loaded. Each word must go out only after every earlier job has
  // retired, the later jobs must not wait for the signals, and in the second
  // round a fenced job must load only after all three words are written.
  task automatic test_sem_signal_queue();
    full_semantics();
    memory_mode_from_plusargs();
    env.axi.commit_at_response = 1'b1;
    env.axi.write_latency_min = 300;
    env.axi.write_latency_max = 500;
    start(12);
    for (int round = 0; round < 2; round++) begin
      tmx_gemm_job jobs[$];
      string label = $sformatf("sem signal queue %0d", round);
      int fenced = -1;
      tmx_sem_job signal;

      // GEMM, signal, GEMM, signal, signal, GEMM, GEMM
      jobs.push_back(shaped(env.blk + 5, env.blk - 3, 2 * env.chunk_bytes + 8, OUT_INT32, INIT_BIAS));
      signal = new(OP_SEM_SIGNAL, semaphore_word(), 32'h5A00_0000 + 32'(16 * round));
      jobs.push_back(signal);
      jobs.push_back(shaped(9 + 3 * round, 2 * env.blk + 1, 70, OUT_INT8, INIT_BIAS));
      signal = new(OP_SEM_SIGNAL, semaphore_word(), 32'h5A00_0001 + 32'(16 * round));
      jobs.push_back(signal);
      signal = new(OP_SEM_SIGNAL, semaphore_word(), 32'h5A00_0002 + 32'(16 * round));
      jobs.push_back(signal);
      jobs.push_back(shaped(env.blk, 17, 40, OUT_INT32));
      jobs.push_back(shaped(env.lanes + 1, env.blk + 2, env.chunk_bytes, OUT_INT8, INIT_BIAS));
      if (round == 1) begin
        jobs[$].fence = 1'b1;
        fenced = jobs.size() - 1;
      end
      foreach (jobs[i]) begin
        jobs[i].irq = 1'b0;
        jobs[i].fence = (i == fenced);
      end
      last_irq(jobs);
      env.submit(jobs, 1'b0);
      start_log();
      env.doorbell();
      env.run_and_check(label, 1000000);
      stop_log();
      check_signal_order(label, jobs, fenced);
    end
  endtask

  task automatic check_signal_order(string label, tmx_gemm_job jobs[$], int fenced);
    longint signal_start[int];
    longint signal_end[int];

    // One single-beat write per signal
    foreach (jobs[j]) begin
      tmx_sem_job signal;
      int found = 0;
      if (!$cast(signal, jobs[j])) continue;
      foreach (write_log[i]) begin
        if (write_log[i].id != 9 || !overlaps(write_log[i], signal.address, 4)) continue;
        found++;
        signal_start[j] = write_log[i].start_cycle;
        signal_end[j] = write_log[i].end_cycle;
        if (write_log[i].len != 0)
          tmx_report::error($sformatf("%s: signal at slot %0d written in a burst of %0d beats", label,
                                      signal.ring_index, write_log[i].len + 1));
      end
      if (found != 1) begin
        tmx_report::error($sformatf("%s: %0d writes of the signal at slot %0d", label, found,
                                    signal.ring_index));
        return;
      end
    end

    // Every earlier store and every earlier signal answered before the signal goes out
    foreach (signal_start[s]) begin
      for (int j = 0; j < s; j++) begin
        tmx_sem_job earlier_signal;
        if ($cast(earlier_signal, jobs[j])) begin
          if (signal_end[j] < 0 || signal_end[j] >= signal_start[s])
            tmx_report::error($sformatf("%s: signal at slot %0d written at %0d, the signal at slot %0d answered at %0d",
                                        label, jobs[s].ring_index, signal_start[s], jobs[j].ring_index,
                                        signal_end[j]));
          continue;
        end
        foreach (write_log[i]) begin
          if (write_log[i].id != 8 || !overlaps(write_log[i], jobs[j].d_address, d_span(jobs[j]))) continue;
          if (write_log[i].end_cycle < 0 || write_log[i].end_cycle >= signal_start[s]) begin
            tmx_report::error($sformatf("%s: signal at slot %0d written at %0d before the store %h of slot %0d was answered (at %0d)",
                                        label, jobs[s].ring_index, signal_start[s], write_log[i].address,
                                        jobs[j].ring_index, write_log[i].end_cycle));
            break;
          end
        end
      end
    end

    // The GEMM after the first signal loads while that signal waits
    begin
      int first_signal = -1;
      int next_gemm = -1;
      foreach (jobs[j]) begin
        tmx_sem_job signal;
        if ($cast(signal, jobs[j])) begin
          if (first_signal < 0) first_signal = j;
        end else if (first_signal >= 0 && next_gemm < 0) begin
          next_gemm = j;
        end
      end
      if (first_signal >= 0 && next_gemm >= 0) begin
        longint loaded = first_read(1, jobs[next_gemm].a_address, jobs[next_gemm].a_bytes);
        tmx_report::info($sformatf("%s: slot %0d first reads A at %0d, the signal before it goes out at %0d",
                                   label, jobs[next_gemm].ring_index, loaded, signal_start[first_signal]));
        if (loaded < 0 || loaded >= signal_start[first_signal])
          tmx_report::error($sformatf("%s: the job after a waiting signal did not load before the signal was written",
                                      label));
      end
    end

    // A fenced job loads only after every earlier job, signals included, retired
    if (fenced >= 0) begin
      longint loaded = first_read(1, jobs[fenced].a_address, jobs[fenced].a_bytes);
      longint last_answer = -1;
      foreach (write_log[i]) begin
        bit earlier = (write_log[i].id == 9);
        for (int j = 0; j < fenced && !earlier; j++)
          earlier = (write_log[i].id == 8) && jobs[j].opcode != OP_SEM_SIGNAL &&
                    overlaps(write_log[i], jobs[j].d_address, d_span(jobs[j]));
        if (earlier && write_log[i].end_cycle > last_answer) last_answer = write_log[i].end_cycle;
      end
      tmx_report::info($sformatf("%s: fenced slot %0d first reads A at %0d, last earlier answer at %0d", label,
                                 jobs[fenced].ring_index, loaded, last_answer));
      if (loaded < 0 || loaded <= last_answer)
        tmx_report::error($sformatf("%s: the fenced job loaded at %0d, before the earlier jobs retired", label,
                                    loaded));
    end
  endtask

  // SRAM sleep

  // The ring halts with descriptors still on it, after a read error, after
  // an abort, and with ENABLE clear. Every RAM wrapper must fall asleep
  // while the ring holds them, none may be accessed asleep, and all wake
  // for the restart, whose first job runs at once to the model's result.
  task automatic test_sram_sleep_halted();
    memory_mode_from_plusargs();
    env.axi.drain_expected = 1'b1;
    start(8);
    env.axil.write(REG_IDLE_DELAY, 32);
    tmx_energy_probe::ram_watch = 1'b1;
    for (int round = 0; round < 3; round++) begin
      tmx_gemm_job jobs[$];
      string label = $sformatf("sleep on a halted ring %0d", round);
      bit [31:0] status;
      bit [31:0] head;
      longint wakes;
      longint accessed;
      int asleep;

      jobs.push_back(shaped(env.blk + 3, env.blk + 7, env.chunk_bytes + 24, OUT_INT32, INIT_BIAS));
      jobs.push_back(shaped(2 * env.blk, env.blk - 5, 2 * env.chunk_bytes + 8, OUT_INT8, INIT_BIAS));
      jobs.push_back(shaped(11, 2 * env.blk + 3, 60, OUT_INT32));
      foreach (jobs[i]) jobs[i].irq = 1'b0;
      jobs[0].irq = 1'b1;
      jobs[2].irq = 1'b1;
      case (round)
        0: begin
          // SLVERR on an A line of the second job's second block row
          addr_t target;
          bit seen;
          bit found = 1'b0;
          env.submit(jobs, 1'b0);
          target = jobs[1].a_address + addr_t'(longint'(env.blk + 2) * jobs[1].a_stride + 5);
          env.axi.read_errors[target[39:6]] = 2'b10;
          env.axi.error_bursts.delete();
          env.doorbell();
          for (int tries = 0; tries < 8 && !found; tries++) begin
            env.wait_irq(400000, seen);
            if (!seen) break;
            env.axil.read(REG_IRQ_STATUS, status);
            env.axil.write(REG_IRQ_STATUS, status);
            found = (status & IRQ_ERROR) != 0;
          end
          if (!found) begin
            tmx_report::error({label, ": no ERROR interrupt"});
            return;
          end
          settle_halt(label, ERR_RD_SLVERR);
          env.axi.read_errors.delete();
        end
        1: begin
          // Abort in the second job's first block
          bit found = 1'b0;
          env.submit(jobs, 1'b0);
          env.axi.log_reads = 1'b1;
          env.axi.ar_log.delete();
          env.doorbell();
          for (int i = 0; i < 400000 && !found; i++) begin
            env.cycles(1);
            foreach (env.axi.ar_log[r])
              if (env.axi.ar_log[r].id == 1 && env.axi.ar_log[r].address >= jobs[1].a_address &&
                  env.axi.ar_log[r].address < jobs[1].a_address + addr_t'(jobs[1].a_bytes))
                found = 1'b1;
          end
          env.axi.log_reads = 1'b0;
          env.cycles(20 + $urandom_range(200));
          abort_now(label);
        end
        default: begin
          // ENABLE clear before the doorbell
          env.axil.write(REG_CTRL, 0);
          env.submit(jobs);
        end
      endcase

      // Descriptors left, nothing moving, every RAM asleep
      env.axil.read(REG_RING_HEAD, head);
      if (head[15:0] == env.tail)
        tmx_report::error({label, ": the ring holds no descriptor, so the case did not happen"});
      env.cycles(400);
      asleep = tmx_energy_probe::rams_asleep;
      wakes = tmx_energy_probe::ram_wakes;
      env.cycles(200);
      wakes = tmx_energy_probe::ram_wakes - wakes;
      tmx_report::info($sformatf("%s: head %0d, tail %0d, %0d of %0d RAM wrappers asleep, %0d woke in the next 200 cycles",
                                 label, head[15:0], env.tail, asleep, tmx_energy_probe::ram_wrappers, wakes));
      if (tmx_energy_probe::ram_wrappers == 0) tmx_report::error({label, ": no RAM wrapper watched"});
      if (asleep != tmx_energy_probe::ram_wrappers)
        tmx_report::error($sformatf("%s: %0d of %0d RAM wrappers asleep with the ring stopped", label, asleep,
                                    tmx_energy_probe::ram_wrappers));
      if (wakes != 0) tmx_report::error($sformatf("%s: %0d RAM wrappers woke with the ring stopped", label, wakes));

      // A register read in between must leave them asleep once it is over
      wakes = tmx_energy_probe::ram_wakes;
      env.axil.read(REG_STATUS, status);
      env.cycles(100);
      wakes = tmx_energy_probe::ram_wakes - wakes;
      asleep = tmx_energy_probe::rams_asleep;
      tmx_report::info($sformatf("%s: STATUS %h, %0d RAM wrappers woke around the read, %0d asleep 100 cycles later",
                                 label, status, wakes, asleep));
      if (status & STATUS_BUSY) tmx_report::error({label, ": BUSY while the ring is stopped"});
      if (asleep != tmx_energy_probe::ram_wrappers)
        tmx_report::error($sformatf("%s: %0d of %0d RAM wrappers asleep 100 cycles after a STATUS read", label,
                                    asleep, tmx_energy_probe::ram_wrappers));

      // Restart or enable, and the jobs run at once
      wakes = tmx_energy_probe::ram_wakes;
      accessed = tmx_energy_probe::ram_woken_accessed;
      env.axil.write(REG_CTRL, (round == 2) ? CTRL_ENABLE : CTRL_ENABLE | CTRL_RESTART);
      env.run_and_check({label, " restart"}, 1000000);
      wakes = tmx_energy_probe::ram_wakes - wakes;
      accessed = tmx_energy_probe::ram_woken_accessed - accessed;
      tmx_report::info($sformatf("%s: %0d wrappers woke, %0d accessed after the wake", label, wakes, accessed));
      if (wakes < tmx_energy_probe::ram_wrappers)
        tmx_report::error($sformatf("%s: %0d of %0d RAM wrappers woke for the restart", label, wakes,
                                    tmx_energy_probe::ram_wrappers));
      if (accessed == 0) tmx_report::error({label, ": no RAM was accessed after its wake"});
    end
    tmx_report::info($sformatf("sleep on a halted ring: %0d accesses asleep, shortest wake to access %0d cycles",
                               tmx_energy_probe::ram_asleep_accesses, tmx_energy_probe::ram_shortest_wake_lead));
    if (tmx_energy_probe::ram_asleep_accesses != 0)
      tmx_report::error($sformatf("sleep on a halted ring: %0d accesses to a sleeping RAM, the first in %s",
                                  tmx_energy_probe::ram_asleep_accesses,
                                  tmx_energy_probe::ram_first_asleep_access));
    tmx_energy_probe::ram_watch = 1'b0;
  endtask

  // Prior C

  // Jobs with prior C straight after jobs without and the reverse, with no
  // fence, at block sizes that let the next job's loads meet the last block
  // of the one before. Sized for both builds.
  task automatic test_prior_c_alternate();
    tmx_gemm_job jobs[$];
    int unsigned ragged = env.blk + 9 * env.lanes;
    int unsigned fp4_k = 2 * env.chunk_bytes;
    memory_mode_from_plusargs();
    start(10);
    jobs.push_back(fp_job(PAIR_INT8, 0, 0, ACC_INT32, env.blk + env.lanes, ragged, env.chunk_bytes + 40,
                          OUT_INT32, INIT_BIAS));
    jobs.push_back(fp_job(PAIR_INT8, 0, 0, ACC_INT32, env.blk + 3, env.blk, env.chunk_bytes, OUT_INT8,
                          INIT_PRIOR, ACT_RELU));
    jobs.push_back(fp_job(PAIR_FP8, 1, 0, ACC_FP32, env.blk, env.blk + 5, 90, OUT_FP32, INIT_ZERO));
    jobs.push_back(fp_job(PAIR_FP16, 0, 0, ACC_FP16, env.blk - 1, env.blk, 72, OUT_FP16, INIT_PRIOR));
    jobs.push_back(fp_job(PAIR_MXFP4, 0, 0, ACC_FP32, env.blk + 2, env.blk - env.lanes, fp4_k, OUT_BF16,
                          INIT_PRIOR));
    jobs.push_back(fp_job(PAIR_BF16, 0, 0, ACC_FP32, env.blk, env.blk + 1, 40, OUT_FP32, INIT_BIAS));
    jobs.push_back(fp_job(PAIR_FP8, 0, 1, ACC_FP16, env.lanes + 1, ragged, 64, OUT_E4M3, INIT_PRIOR));
    jobs.push_back(fp_job(PAIR_INT8, 0, 0, ACC_INT32, 2 * env.lanes, env.blk, 50, OUT_INT32, INIT_ZERO));
    fp_batch("prior C alternate", jobs);
  endtask

  // Abort, SLVERR and DECERR while prior C is written into the entries that
  // the block before frees, then a restart. At the ports this shows as the
  // stores of the block before: each stop is placed just after its first
  // store burst, an abort 0 to 20 cycles later, and a read error on every C
  // line of the reader not yet read at that point, so that the next C read
  // fails. A stop counts as inside the window when a store burst of that
  // block is still unanswered or not yet issued at the stop. Rounds 0 and 1
  // stop a prior-C job of 2 x 3 blocks over three chunks while its block
  // (0,0) drains, rounds 2 and 3 a prior-C job behind a job without prior C
  // while that job's last, ragged block drains. At least one abort and one
  // read error must land inside the window.
  task automatic test_prior_c_freed_stop();
    int aborts_in_window = 0;
    int errors_in_window = 0;
    stop_start();
    for (int round = 0; round < 4; round++) begin
      tmx_gemm_job jobs[$];
      tmx_fp_job earlier;
      tmx_fp_job reader;
      tmx_gemm_job later;
      tmx_gemm_job drained;
      string label = $sformatf("prior C freed entries stop %0d", round);
      int acc = (round == 2) ? ACC_FP16 : (round == 3) ? ACC_FP32 : ACC_INT32;
      bit by_abort = (round % 2 == 0);
      int unsigned first_row;
      int unsigned first_col;
      int unsigned last_col;
      longint stop_cycle = -1;
      longint first_store = -1;
      int scanned = 0;
      int poisoned = 0;
      bit in_window = 1'b0;

      if (round < 2) begin
        earlier = fp_job(PAIR_INT8, 0, 0, ACC_INT32, env.blk, 13, 40, OUT_INT32, INIT_BIAS);
        reader = fp_job(PAIR_INT8, 0, 0, acc, 2 * env.blk, 3 * env.blk - 3, 3 * env.chunk_bytes, OUT_INT32,
                        INIT_PRIOR);
      end else begin
        earlier = fp_job(pair_of_acc(acc, round), 0, 0, acc, 2 * env.blk, env.blk + 9 * env.lanes,
                         2 * env.chunk_bytes, OUT_FP32, INIT_ZERO);
        reader = fp_job(pair_of_acc(acc, round + 1), 0, 0, acc, env.blk + 5, 2 * env.blk, env.chunk_bytes + 40,
                        c_format(acc), INIT_PRIOR);
      end
      later = shaped(env.blk, 9, 40, OUT_INT32);
      earlier.irq = 1'b0;
      reader.irq = 1'b0;
      later.irq = 1'b1;
      jobs.push_back(earlier);
      jobs.push_back(reader);
      jobs.push_back(later);
      env.submit(jobs, 1'b0);

      // The block that drains: the reader's (0,0), or the earlier job's last
      if (round < 2) begin
        drained = reader;
        first_row = 0;
        first_col = 0;
        last_col = env.blk;
      end else begin
        drained = earlier;
        first_row = env.blk;
        first_col = ((earlier.n - 1) / env.blk) * env.blk;
        last_col = earlier.n;
      end
      start_log();
      env.axi.error_bursts.delete();
      env.doorbell();

      // First store of the draining block
      for (int i = 0; i < 600000 && first_store < 0; i++) begin
        env.cycles(1);
        for (; scanned < write_log.size(); scanned++)
          if (write_log[scanned].id == 8 && stores_block(write_log[scanned], drained, first_row, first_col, last_col))
            first_store = write_log[scanned].start_cycle;
      end
      if (first_store < 0) begin
        tmx_report::error({label, ": the draining block stored nothing"});
        stop_log();
        return;
      end

      if (by_abort) begin
        env.cycles($urandom_range(20));
        stop_cycle = ctl.cycle;
        abort_now(label);
      end else begin
        bit seen;
        bit found = 1'b0;
        bit [31:0] status;
        bit [31:0] low;
        bit [31:0] high;
        addr_t c_end = reader.c_address + addr_t'(c_bytes(reader));
        for (addr_t line = {reader.c_address[39:6], 6'd0}; line < c_end; line += 64) begin
          bit read = 1'b0;
          foreach (read_log[r]) if (read_log[r].id == 4 && overlaps(read_log[r], line, 64)) read = 1'b1;
          if (read) continue;
          env.axi.read_errors[line[39:6]] = (round == 3) ? 2'b11 : 2'b10;
          poisoned++;
        end
        tmx_report::info($sformatf("%s: %0d C lines not read at the first store, all made to fail", label,
                                   poisoned));
        if (poisoned == 0) begin
          tmx_report::error({label, ": every C line was read before the block drained, so no error can meet it"});
          stop_log();
          env.run_and_check({label, " without an error"}, 1000000);
          continue;
        end
        for (int tries = 0; tries < 8 && !found; tries++) begin
          env.wait_irq(600000, seen);
          if (!seen) break;
          env.axil.read(REG_IRQ_STATUS, status);
          env.axil.write(REG_IRQ_STATUS, status);
          found = (status & IRQ_ERROR) != 0;
        end
        if (!found) tmx_report::error({label, ": no ERROR interrupt"});
        stop_cycle = read_error_cycle;
        env.axil.read(REG_ERR_ADDR_LO, low);
        env.axil.read(REG_ERR_ADDR_HI, high);
        if (!env.error_address_known({high[7:0], low}))
          tmx_report::error($sformatf("%s: ERR_ADDR %h is not in a failed burst", label, {high[7:0], low}));
        settle_halt(label, (round == 3) ? ERR_RD_DECERR : ERR_RD_SLVERR);
        env.axil.expect_reg(REG_RING_HEAD, reader.ring_index, 32'hFFFF, {label, " head at the prior-C job"});
        env.axi.read_errors.delete();
      end
      stop_log();

      // Was a store of the draining block still open at the stop?
      begin
        int bursts = 0;
        foreach (write_log[i]) begin
          if (write_log[i].id != 8 || !stores_block(write_log[i], drained, first_row, first_col, last_col)) continue;
          bursts++;
          if (stop_cycle >= first_store &&
              (write_log[i].start_cycle > stop_cycle || write_log[i].end_cycle < 0 ||
               write_log[i].end_cycle > stop_cycle))
            in_window = 1'b1;
        end
        // Literals of a conditional are padded to one width, so the two texts are kept apart
        if (in_window)
          tmx_report::info($sformatf("%s: stop at %0d, the draining block's %0d store bursts from %0d, one still open",
                                     label, stop_cycle, bursts, first_store));
        else
          tmx_report::info($sformatf("%s: stop at %0d, the draining block's %0d store bursts from %0d, all answered",
                                     label, stop_cycle, bursts, first_store));
      end
      if (in_window && by_abort) aborts_in_window++;
      if (in_window && !by_abort) errors_in_window++;

      if (env.head == env.tail) begin
        tmx_report::info({label, ": every job retired before the stop, nothing to restart"});
        continue;
      end
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
      env.run_and_check({label, " restart"}, 1000000);
    end
    tmx_report::info($sformatf("prior C freed entries stop: %0d aborts and %0d read errors inside the window",
                               aborts_in_window, errors_in_window));
    if (aborts_in_window == 0) tmx_report::error("prior C freed entries stop: no abort came while a block drained");
    if (errors_in_window == 0)
      tmx_report::error("prior C freed entries stop: no read error came while a block drained");
  endtask

  // A store burst that touches rows first_row to first_row + blk - 1 and
  // columns first_col to last_col - 1 of a job's D
  function bit stores_block(tmx_burst_event burst, tmx_gemm_job job, int unsigned first_row,
                            int unsigned first_col, int unsigned last_col);
    int unsigned esize = d_element_bytes(job.fmt_d);
    for (int unsigned r = first_row; r < first_row + env.blk && r < job.m; r++)
      if (overlaps(burst, job.d_address + addr_t'(longint'(r) * job.d_stride + first_col * esize),
                   (last_col - first_col) * esize))
        return 1'b1;
    return 1'b0;
  endfunction

  // Store order

  // Every W beat goes to the oldest write burst that still wants data, as
  // AXI4 has no write interleaving
  task automatic store_monitor();
    virtual tmx_axi_if vif = env.axi.vif;
    tmx_store_burst open[$];
    while (store_logging) begin
      @(negedge vif.clk);
      if (!ctl.rst_n) begin
        open.delete();
        continue;
      end
      if (vif.awvalid && vif.awready) begin
        tmx_store_burst burst = new();
        burst.address = vif.awaddr;
        burst.len = int'(vif.awlen);
        burst.cycle = ctl.cycle + 1;
        burst.beats = 0;
        open.push_back(burst);
        if (vif.awid == 8) store_log.push_back(burst);
      end
      if (vif.wvalid && vif.wready && open.size() > 0) begin
        tmx_store_burst burst = open[0];
        addr_t beat = {burst.address[39:6], 6'd0} + addr_t'(64 * burst.beats);
        for (int b = 0; b < 64; b++) if (vif.wstrb[b]) burst.bytes.push_back(beat + addr_t'(b));
        burst.beats++;
        if (burst.beats > burst.len) void'(open.pop_front());
      end
    end
  endtask

  task automatic start_store_log();
    store_log.delete();
    store_logging = 1'b1;
    fork
      store_monitor();
    join_none
  endtask

  task automatic stop_store_log();
    store_logging = 1'b0;
    env.cycles(2);
  endtask

  static function bit in_rows(addr_t at, addr_t base, int unsigned rows, longint unsigned stride,
                              longint unsigned row_bytes);
    longint unsigned offset;
    if (at < base) return 1'b0;
    offset = at - base;
    if (rows == 1) return offset < row_bytes;
    return offset / stride < rows && offset % stride < row_bytes;
  endfunction

  // Output and scale bytes of a job
  static function bit job_writes(tmx_gemm_job job, addr_t at);
    tmx_fp_job fp;
    longint unsigned row_bytes = longint'(job.n) * d_element_bytes(job.fmt_d);
    if ($cast(fp, job)) row_bytes = fp.d_row_bytes();
    if (in_rows(at, job.d_address, job.m, job.d_stride, row_bytes)) return 1'b1;
    if (fp != null && tmx_fp::output_is_mx(fp.fmt_d))
      return in_rows(at, fp.sd_address, fp.m, fp.sd_stride, (fp.n + 31) / 32);
    return 1'b0;
  endfunction

  // Point a placed job's output, and the scale address in its record, elsewhere
  function void move_outputs(tmx_gemm_job job, addr_t d_address, addr_t sd_address);
    tmx_fp_job fp;
    job.d_address = d_address;
    if (!$cast(fp, job) || !tmx_fp::output_is_mx(fp.fmt_d)) return;
    fp.sd_address = sd_address;
    env.poke_word(fp.p_address - EXT_BYTES + 8, sd_address[31:0]);
    env.poke_byte(fp.p_address - EXT_BYTES + 14, sd_address[39:32]);
  endfunction

  // Descriptors of jobs placed by the test, after the tail
  function void queue_placed(tmx_gemm_job jobs[$]);
    foreach (jobs[i]) begin
      tmx_fp_job fp;
      if (env.free_slots() == 0) begin
        tmx_report::error("test wrote more jobs than the ring holds");
        return;
      end
      env.write_descriptor(jobs[i], env.tail);
      if ($cast(fp, jobs[i])) env.fp_jobs[env.tail] = fp;
      else if (env.fp_jobs.exists(env.tail)) env.fp_jobs.delete(env.tail);
      env.tail = env.advance(env.tail);
      tmx_report::info(
          $sformatf(
          "job at slot %0d: %s, D %h", jobs[i].ring_index, jobs[i].describe(), jobs[i].d_address));
    end
  endfunction

  // Stores of a batch must go out in job order. A burst may belong to any
  // job whose outputs hold all of its strobed bytes. A job writes each of
  // its bytes once, so a job is struck from a burst when another burst that
  // only that job can own strobes one of the same bytes.
  function void check_store_order(string label, tmx_gemm_job jobs[$]);
    int strobed_by[addr_t][$];
    bit changed = 1'b1;
    int low = 0;
    int setter = -1;
    int late = 0;
    int counts[] = new[jobs.size()];

    foreach (store_log[i]) begin
      store_log[i].owners.delete();
      foreach (jobs[j]) begin
        bit holds = 1'b1;
        foreach (store_log[i].bytes[b])
        if (!job_writes(jobs[j], store_log[i].bytes[b])) begin
          holds = 1'b0;
          break;
        end
        if (holds) store_log[i].owners.push_back(j);
      end
      foreach (store_log[i].bytes[b]) strobed_by[store_log[i].bytes[b]].push_back(i);
    end

    while (changed) begin
      changed = 1'b0;
      foreach (store_log[i]) begin
        if (store_log[i].owners.size() < 2) continue;
        for (int c = store_log[i].owners.size() - 1; c >= 0; c--) begin
          int owner = store_log[i].owners[c];
          bit struck = 1'b0;
          foreach (store_log[i].bytes[b]) begin
            int others[$] = strobed_by[store_log[i].bytes[b]];
            foreach (others[k])
            if (others[k] != i && store_log[others[k]].owners.size() == 1 &&
                  store_log[others[k]].owners[0] == owner)
              struck = 1'b1;
            if (struck) break;
          end
          if (struck && store_log[i].owners.size() > 1) begin
            store_log[i].owners.delete(c);
            changed = 1'b1;
          end
        end
      end
    end

    // Earliest owner at or after the job of the bursts before
    foreach (store_log[i]) begin
      int pick = -1;
      foreach (store_log[i].owners[c])
      if (store_log[i].owners[c] >= low && (pick < 0 || store_log[i].owners[c] < pick))
        pick = store_log[i].owners[c];
      if (store_log[i].owners.size() == 0) begin
        tmx_report::error($sformatf(
                          "%s: store burst %h (%0d beats) at cycle %0d strobes bytes of no job",
                          label,
                          store_log[i].address,
                          store_log[i].len + 1,
                          store_log[i].cycle
                          ));
        continue;
      end
      if (pick < 0 && late > 0) begin
        late++;
        continue;
      end
      if (pick < 0) begin
        late++;
        tmx_report::error($sformatf(
                          "%s: store burst %h (%0d beats) of slot %0d at cycle %0d comes after burst %h (%0d beats) of slot %0d at cycle %0d",
                          label,
                          store_log[i].address,
                          store_log[i].len + 1,
                          jobs[store_log[i].owners[0]].ring_index,
                          store_log[i].cycle,
                          store_log[setter].address,
                          store_log[setter].len + 1,
                          jobs[low].ring_index,
                          store_log[setter].cycle
                          ));
        continue;
      end
      setter = i;
      low = pick;
      counts[pick]++;
    end
    if (late > 1)
      tmx_report::error($sformatf("%s: %0d store bursts out of job order", label, late));
    foreach (jobs[j])
    tmx_report::info($sformatf(
                     "%s: slot %0d stored in %0d bursts", label, jobs[j].ring_index, counts[j]));
  endfunction

  // Write data taken on about one cycle in four, responses within 30 cycles
  function void slow_write_data();
    env.axi.w_ready_pct = 25;
    env.axi.write_latency_fixed = -1;
    env.axi.write_latency_min = 0;
    env.axi.write_latency_max = 30;
    env.axi.read_latency_fixed = -1;
    env.axi.read_latency_min = 2;
    env.axi.read_latency_max = 30;
    env.axi.long_latency_pct = 0;
    env.axi.throttle = 1'b0;
  endfunction

  // A GEMM whose last D rows store late, then a 1x1x1 FP16 job with MXFP4
  // output whose scale byte lies in the GEMM's last D row, with no fence.
  // Every store burst of the GEMM must have its address before any of the
  // MX job, and the scale byte must end with the MX job's value.
  task automatic test_mx_store_order();
    int unsigned rows[$];
    int unsigned depths[$];
    int unsigned strides[$];
    int unsigned offsets[$];
    memory_mode_from_plusargs();
    slow_write_data();
    env.axi.once_check = 1'b0;
    start(8);

    // Rows of 16 INT32 columns, the last one starting on a line unless the offset says otherwise
    rows = '{16, 16, 16, 16, env.blk};
    depths = '{
        6 * env.chunk_bytes,
        3 * env.chunk_bytes,
        6 * env.chunk_bytes,
        6 * env.chunk_bytes,
        3 * env.chunk_bytes
    };
    strides = '{91, 91, 75, 127, 91};
    offsets = '{5, 5, 63, 0, 20};
    foreach (rows[round]) begin
      tmx_gemm_job jobs[$];
      tmx_gemm_job gemm = shaped(rows[round], 16, depths[round], OUT_INT32);
      tmx_fp_job mx = fp_job(PAIR_FP16, 0, 0, ACC_FP32, 1, 1, 1, OUT_MXFP4);
      string label = $sformatf("mx store order %0d", round);
      longint unsigned last_row = longint'(gemm.m - 1) * strides[round];
      longint unsigned span = last_row + 64;
      addr_t base;
      addr_t d_address;

      gemm.d_pad = strides[round] - 64;
      gemm.irq = 1'b0;
      mx.irq = 1'b1;
      env.place(gemm);
      env.place(mx);
      base = env.allocate(span + 128, 0);
      d_address = base + addr_t'((64 - (base + addr_t'(last_row)) % 64) % 64);
      env.fill_dirty(d_address, span);
      move_outputs(gemm, d_address, '0);
      move_outputs(mx, mx.d_address, d_address + addr_t'(last_row + offsets[round]));
      tmx_report::info($sformatf(
                       "%s: %0d x 16 x %0d GEMM, d_stride %0d, last row at %h, scale byte at %h",
                       label,
                       gemm.m,
                       gemm.k,
                       gemm.d_stride,
                       d_address + addr_t'(last_row),
                       mx.sd_address
                       ));
      jobs.push_back(gemm);
      jobs.push_back(mx);
      queue_placed(jobs);
      start_store_log();
      env.doorbell();
      env.run_and_check(label);
      stop_store_log();
      check_store_order(label, jobs);
    end
  endtask

  // Random GEMMs with INT, float and MX outputs whose D regions and scales
  // overlap each other's inside one area, under random write backpressure.
  // The image must be that of the jobs applied in ring order, and their
  // stores must go out in job order.
  task automatic test_store_order_random();
    int batches;
    if (!$value$plusargs("BATCHES=%d", batches)) batches = 4;
    memory_mode_from_plusargs();
    env.axi.once_check = 1'b0;
    start(8);
    for (int batch = 0; batch < batches; batch++) begin
      tmx_gemm_job jobs[$];
      string label = $sformatf("store order random %0d", batch);
      int count = 4 + $urandom_range(3);
      longint unsigned spans[$];
      longint unsigned scale_spans[$];
      longint unsigned area = 256;
      addr_t base;

      env.axi.w_ready_pct = 10 + $urandom_range(40);
      env.axi.aw_ready_pct = 30 + $urandom_range(70);
      env.axi.write_latency_fixed = -1;
      env.axi.write_latency_min = 0;
      env.axi.write_latency_max = 10 + $urandom_range(60);

      for (int i = 0; i < count; i++) begin
        tmx_gemm_job job;
        int kind = $urandom_range(4);
        int mx_out = OUT_MXFP4 - $urandom_range(2);
        int float_out = $urandom_range(OUT_E5M2, OUT_FP32);
        int init = $urandom_range(INIT_BIAS, INIT_ZERO);
        int act = $urandom_range(ACT_LEAKY, ACT_NONE);
        bit wide = $urandom_range(2) != 0;
        int unsigned m = wide ? $urandom_range(env.blk + 9, 4) : $urandom_range(3, 1);
        int unsigned n = wide ? $urandom_range(2 * env.blk + 5, 9) : $urandom_range(8, 1);
        int unsigned k = $urandom_range(2 * env.chunk_bytes, 1);
        bit a_e5m2 = $urandom_range(1);
        bit b_e5m2 = $urandom_range(1);
        case (kind)
          0: job = shaped(m, n, k, a_e5m2 ? OUT_INT32 : OUT_INT8, INIT_BIAS);
          1: job = fp_job(PAIR_FP8, a_e5m2, b_e5m2, ACC_FP32, m, n, k, mx_out, init);
          2:
          job = fp_job(PAIR_FP16, 0, 0, b_e5m2 ? ACC_FP32 : ACC_FP16, m, n, (k + 1) / 2, float_out,
                       init, act);
          3: job = fp_job(PAIR_MXFP4, 0, 0, ACC_FP32, m, n, 2 * k, mx_out, INIT_ZERO);
          // A tiny MX job stores its scales soon after the job before it
          default:
          job = fp_job(PAIR_FP16, 0, 0, ACC_FP32, m % 3 + 1, n % 3 + 1, k % 8 + 1, mx_out, init);
        endcase
        job.irq = (i == count - 1);
        env.place(job);
        jobs.push_back(job);
        spans.push_back(longint'(job.m - 1) * job.d_stride + d_row(job));
        scale_spans.push_back(scale_span(job));
        if (spans[i] > area) area = spans[i];
        if (scale_spans[i] > area) area = scale_spans[i];
      end

      // One dirty area holds every output; each job's scales stay off its own D
      area = area + area / 4 + 64;
      base = env.allocate(area, 0);
      env.fill_dirty(base, area);
      foreach (jobs[i]) begin
        addr_t d_address = base + addr_t'($urandom_range(area - spans[i]));
        addr_t sd_address = '0;
        move_outputs(jobs[i], d_address, '0);
        if (scale_spans[i] > 0) begin
          bit clear = 1'b0;
          for (int attempt = 0; attempt < 200 && !clear; attempt++) begin
            sd_address = base + addr_t'($urandom_range(area - scale_spans[i]));
            clear = scales_clear(jobs[i], sd_address);
          end
          if (!clear) begin
            sd_address = env.allocate(scale_spans[i], $urandom_range(63));
            env.fill_dirty(sd_address, scale_spans[i]);
          end
          move_outputs(jobs[i], d_address, sd_address);
        end
      end
      queue_placed(jobs);
      start_store_log();
      env.doorbell();
      env.run_and_check(label);
      stop_store_log();
      check_store_order(label, jobs);
    end
  endtask

  static function longint unsigned d_row(tmx_gemm_job job);
    tmx_fp_job fp;
    if ($cast(fp, job)) return fp.d_row_bytes();
    return longint'(job.n) * d_element_bytes(job.fmt_d);
  endfunction

  static function longint unsigned scale_span(tmx_gemm_job job);
    tmx_fp_job fp;
    if (!$cast(fp, job) || !tmx_fp::output_is_mx(fp.fmt_d)) return 0;
    return longint'(fp.m - 1) * fp.sd_stride + (fp.n + 31) / 32;
  endfunction

  // No scale byte at this address would fall on the job's own D
  static function bit scales_clear(tmx_gemm_job job, addr_t sd_address);
    tmx_fp_job fp;
    longint unsigned row_bytes = d_row(job);
    void'($cast(fp, job));
    for (int unsigned row = 0; row < fp.m; row++) begin
      addr_t first = sd_address + addr_t'(longint'(row) * fp.sd_stride);
      for (int unsigned q = 0; q < (fp.n + 31) / 32; q++)
      if (in_rows(first + addr_t'(q), job.d_address, job.m, job.d_stride, row_bytes)) return 1'b0;
    end
    return 1'b1;
  endfunction
endclass
