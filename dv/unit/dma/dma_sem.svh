// SEM_SIGNAL tests, shared by the write-path and whole-unit benches. The
// semaphore job is offered as tmx_cmd does: once every earlier job has
// retired, while later jobs keep storing.

class sem_write;
  int seq;
  addr_t address;
  bit [31:0] value;
  bit accepted;
  bit done;
  bit withdrawn;
  longint done_cycle = -1;
endclass

class sem_tests extends store_tests;
  sem_write sems[$];
  sem_write current;
  int done_pulses;
  int stray_pulses;

  function new(virtual tb_dma_if vif, dma_mem mem, dma_store store);
    super.new(vif, mem, store);
  endfunction

  function void drive_idle();
    vif.sem_valid <= 0;
    vif.sem_job   <= 0;
    vif.sem_addr  <= 0;
    vif.sem_data  <= 0;
  endfunction

  // A word in a region of its own, anywhere in its 64-byte beat
  function sem_write add_sem(int seq);
    sem_write sem = new;
    sem.seq = seq;
    sem.address = region_base() + addr_t'($urandom_range(4095) & ~3);
    sem.value = $urandom;
    sems.push_back(sem);
    return sem;
  endfunction

  // Done pulses, matched to the write that was accepted. The done of a
  // semaphore job retires it, as tmx_cmd would.
  task monitor();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n && vif.sem_done_valid) begin
        done_pulses++;
        if (current == null || !current.accepted || current.done) begin
          stray_pulses++;
          store.fail("m_sem_done_valid without an accepted semaphore write");
        end else begin
          current.done = 1;
          current.done_cycle = store.cycle;
          if (store.oldest_seq == current.seq) store.oldest_seq++;
        end
      end
    end
  endtask

  // Offer one write once its job is the oldest, and hold it until taken or
  // until a drain stops its job
  task offer(sem_write sem);
    while (store.oldest_seq != sem.seq) begin
      @(posedge vif.clk);
      if (store.job_stopped(sem.seq)) begin
        sem.withdrawn = 1;
        return;
      end
    end
    current = sem;
    vif.sem_valid <= 1;
    vif.sem_job   <= 4'(sem.seq);
    vif.sem_addr  <= sem.address;
    vif.sem_data  <= sem.value;
    forever begin
      @(posedge vif.clk);
      if (vif.sem_valid && vif.sem_ready) begin
        sem.accepted = 1;
        break;
      end
      if (store.job_stopped(sem.seq)) begin
        sem.withdrawn = 1;
        break;
      end
    end
    drive_idle();
  endtask

  task wait_sem(sem_write sem, string what);
    longint start = store.cycle;
    while (!sem.done && !sem.withdrawn && !store.job_stopped(
        sem.seq
    )) begin
      @(posedge vif.clk);
      if (store.cycle - start > watchdog) begin
        store.fail($sformatf("%s: no done for the semaphore write after %0d cycles", what, watchdog
                   ));
        return;
      end
    end
  endtask

  // The word holds the value once if the write is done, at most once if it
  // was stopped, and no other byte of its beat is touched. The checked bytes
  // are then dropped from the write log so the store check does not count them.
  function void check_sem(sem_write sem, bit must_write);
    addr_t beat = {sem.address[39:6], 6'd0};
    for (int b = 0; b < 64; b++) begin
      addr_t address = beat + addr_t'(b);
      int count = mem.writes.exists(address) ? mem.writes[address] : 0;
      bit in_word = (address[39:2] == sem.address[39:2]);
      if (!in_word && count != 0)
        store.fail($sformatf("byte %h next to a semaphore written", address));
      if (in_word) begin
        if ((must_write && count != 1) || count > 1)
          store.fail($sformatf("semaphore byte %h written %0d times", address, count));
        if (count != 0 && mem.data[address] != sem.value[8*address[1:0]+:8])
          store.fail($sformatf(
                     "semaphore byte %h is %h, expected %h",
                     address,
                     mem.data[address],
                     sem.value[8*address[1:0]+:8]
                     ));
        if (must_write && !mem.acked.exists(address))
          store.fail($sformatf("semaphore done before the response of byte %h", address));
        mem.writes.delete(address);
        mem.acked.delete(address);
      end
    end
  endfunction

  // Stores before, around and after a few semaphore writes, with W held back
  // so the semaphore burst lands between store bursts that still owe beats
  task test_basic(int rounds);
    int seq = 0;
    fork
      monitor();
    join_none
    mem.w_ready_pct = 40;
    for (int r = 0; r < rounds; r++) begin
      random_jobs(seq, 2);
      void'(add_sem(seq + 2));
      seq += 3;
    end
    random_jobs(seq, 2);
    foreach (sems[i]) begin
      offer(sems[i]);
      wait_sem(sems[i], "basic");
      if (!sems[i].done) store.fail($sformatf("semaphore write %0d not done", i));
    end
    wait_done("semaphore writes");
    foreach (sems[i]) check_sem(sems[i], 1);
    if (done_pulses != rounds)
      store.fail($sformatf("%0d done pulses for %0d writes", done_pulses, rounds));
    finish_checks("semaphore");
  endtask

  // SLVERR or DECERR on the semaphore write: reported for its job with the
  // beat address, no done, later jobs stopped. The restarted job then writes.
  task test_error(bit [1:0] resp);
    sem_write failing;
    sem_write retry;
    fork
      monitor();
    join_none
    random_jobs(0, 2);
    failing = add_sem(2);
    random_jobs(3, 2);
    mem.add_fault(failing.address, failing.address + 3, resp, 1);
    store.expected_error_job  = 2;
    store.expected_error_code = (resp == 2'b11) ? 7 : 6;
    offer(failing);
    wait_done("semaphore error drain");
    if (failing.done || done_pulses != 0) store.fail("failed semaphore write reported done");
    if (store.error_reports != 1) store.fail($sformatf("%0d error reports", store.error_reports));
    if (store.flushes != 1) store.fail("no flush after the drain");
    foreach (store.blocks[i]) begin
      if (store.blocks[i].seq < 2 && !store.blocks[i].done)
        store.fail($sformatf("older job %0d block not stored", store.blocks[i].seq));
      // A later block may finish before the error, never after it
      if (store.blocks[i].seq > 2 && store.blocks[i].done &&
          store.blocks[i].done_cycle > store.drain_cycle)
        store.fail($sformatf("later job %0d reported done after the error", store.blocks[i].seq));
    end
    check_sem(failing, 0);

    // The ring restarts at the semaphore job
    store.expected_error_job = -1;
    retry = add_sem(store.oldest_seq);
    offer(retry);
    wait_sem(retry, "restart");
    random_jobs(store.oldest_seq, 1);
    wait_done("jobs after the restart");
    if (!retry.done) store.fail("restarted semaphore write not done");
    check_sem(retry, 1);
    finish_checks("semaphore error");
  endtask

  // Abort a few cycles after the write is offered, so it is caught queued,
  // out or answered. A stopped write is written once or not at all and never
  // reports done after the drain is seen.
  task test_abort();
    sem_write stopped;
    sem_write after;
    fork
      monitor();
    join_none
    mem.aw_ready_pct = 30;
    random_jobs(0, 1);
    stopped = add_sem(1);
    random_jobs(2, 2);
    fork
      offer(stopped);
    join_none
    while (store.oldest_seq != 1) @(posedge vif.clk);
    wait_cycles($urandom_range(14));
    // The bench drives drain_active from the next cycle on
    store.draining = 1;
    store.drain_cycle = store.cycle + 1;
    store.drain_seq = store.oldest_seq;
    store.mark_stops(store.cycle + 1);
    wait_done("semaphore abort drain");
    if (store.flushes != 1) store.fail("no flush after the abort");
    if (stopped.done && stopped.done_cycle > store.drain_cycle)
      store.fail("stopped semaphore write reported done after the drain began");
    $display(
        "abort: semaphore write %s",
        stopped.done ? "done before the drain" : stopped.accepted ? "stopped after acceptance" : "stopped before acceptance");
    check_sem(stopped, stopped.done);

    after = add_sem(store.oldest_seq);
    offer(after);
    wait_sem(after, "after abort");
    random_jobs(store.oldest_seq, 1);
    wait_done("jobs after abort");
    if (!after.done) store.fail("semaphore write after the abort not done");
    check_sem(after, 1);
    finish_checks("semaphore abort");
  endtask
endclass
