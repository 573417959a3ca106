// Tests of the whole DMA unit: loads, descriptors and stores together

class unit_tests extends store_tests;
  dma_load load;
  int chunk;
  int blk = 128;
  int chunk_bytes = 256;

  function new(virtual tb_dma_if vif, dma_mem mem, dma_store store, dma_load load);
    super.new(vif, mem, store);
    this.load = load;
  endfunction

  // A tile of up to 128 rows of up to 256 bytes, in its own region
  function void random_tile(int seq, int kind, bit half);
    int bytes = $urandom_range(chunk_bytes, 1);
    int rows = $urandom_range(blk, 1);
    int unsigned stride;
    addr_t address = region_base();
    case ($urandom_range(
        5
    ))
      0, 1: stride = bytes;
      2, 3: stride = bytes + $urandom_range(64, 1);
      default: stride = bytes + $urandom_range(3000, 65);
    endcase
    if ($urandom_range(2) == 0) address += 4096 - $urandom_range(bytes + 64, 1);
    else address += $urandom_range(4095);
    void'(load.add_load(seq, kind, half, address, rows, bytes, stride));
  endfunction

  function void random_params(int seq, bit parity);
    int columns = $urandom_range(blk, 1);
    addr_t address = region_base() + 16 * $urandom_range(255);
    void'(load.add_load(seq, 2, parity, address, 1, 16 * columns, 16 * columns));
  endfunction

  // Each job loads one or two chunks and its parameters, then stores blocks
  function void mixed_jobs(int first_seq, int jobs);
    for (int j = 0; j < jobs; j++) begin
      int seq = first_seq + j;
      int chunks = $urandom_range(2, 1);
      random_params(seq, seq[0]);
      for (int c = 0; c < chunks; c++) begin
        random_tile(seq, 0, chunk[0]);
        random_tile(seq, 1, chunk[0]);
        chunk++;
      end
      for (int b = $urandom_range(2, 1); b > 0; b--) random_block(seq);
    end
    for (int d = 0; d < 6; d++) load.dsc_queue.push_back(region_base() + 64 * $urandom_range(60));
  endfunction

  task test_mixed(int jobs);
    mixed_jobs(0, jobs);
    wait_done("mixed");
    finish_checks("mixed");
  endtask

  // Rows at most 64 bytes apart, read as their covering span
  task test_span();
    for (int j = 0; j < 4; j++) begin
      void'(load.add_load(j, 0, chunk[0], region_base() + 5, blk, 16, 32));
      void'(load.add_load(j, 1, chunk[0], region_base() + 40, blk / 2, 40, 100));
      chunk++;
      void'(load.add_load(j, 0, chunk[0], region_base() + 4096 - 300, blk - 3, 17, 33));
      void'(load.add_load(j, 1, chunk[0], region_base(), blk, chunk_bytes, chunk_bytes));
      chunk++;
    end
    wait_done("span");
    finish_checks("span");
  endtask

  // Read error on the A tile of one job while the jobs before it store
  task test_read_error(bit [1:0] resp);
    ld_load victim;
    int victim_seq = 2;
    mixed_jobs(0, 6);
    foreach (load.loads[i])
      if (load.loads[i].seq == victim_seq && load.loads[i].kind == 0 && victim == null)
        victim = load.loads[i];
    mem.add_fault(victim.row_address(victim.rows - 1), victim.row_address(victim.rows - 1
                  ) + addr_t'(victim.bytes) - 1, resp, 0);
    store.expected_error_job  = victim_seq;
    store.expected_error_code = (resp == 2'b11) ? 5 : 4;
    wait_done("read error drain");
    if (store.error_reports != 1) store.fail($sformatf("%0d error reports", store.error_reports));
    if (store.flushes != 1) store.fail("no flush after the drain");
    foreach (store.blocks[i]) begin
      if (store.blocks[i].seq < victim_seq && !store.blocks[i].done)
        store.fail($sformatf("older job %0d block not stored", store.blocks[i].seq));
      // Stores of later jobs do not wait for this job's loads on this bench
      if (store.blocks[i].seq > victim_seq && store.blocks[i].done &&
          store.blocks[i].stop_cycle >= 0 &&
          store.blocks[i].done_cycle > store.blocks[i].stop_cycle + 1)
        store.fail($sformatf("later job %0d reported done in the drain", store.blocks[i].seq));
    end
    store.expected_error_job = -1;
    mixed_jobs(victim_seq, 1);
    wait_done("clean job after flush");
    finish_checks("read error");
  endtask

  // A read error and a write error on two jobs, arriving in either order:
  // the drain ends at the earlier job. With read_first the read error hits
  // the earlier job.
  task test_two_errors(bit read_first);
    ld_load read_victim;
    st_block write_victim;
    int read_seq = read_first ? 1 : 3;
    int write_seq = read_first ? 3 : 1;
    mixed_jobs(0, 6);
    foreach (load.loads[i])
      if (load.loads[i].seq == read_seq && load.loads[i].kind == 0 && read_victim == null)
        read_victim = load.loads[i];
    foreach (store.blocks[i]) if (store.blocks[i].seq == write_seq) write_victim = store.blocks[i];
    mem.add_fault(read_victim.row_address(read_victim.rows - 1), read_victim.row_address(
                  read_victim.rows - 1), 2'b10, 0);
    mem.add_fault(write_victim.row_address(0), write_victim.row_address(0), 2'b11, 1);
    store.expected_error_job   = 1;
    store.expected_error_code  = read_first ? 4 : 7;
    store.expected_error_job2  = 3;
    store.expected_error_code2 = read_first ? 7 : 4;
    wait_done("two errors");
    if (store.error_reports < 1 || store.error_reports > 2)
      store.fail($sformatf("%0d error reports", store.error_reports));
    if (store.drain_seq != 1) store.fail($sformatf("drain ended at job %0d", store.drain_seq));
    foreach (store.blocks[i])
      if (store.blocks[i].seq == 0 && !store.blocks[i].done) store.fail("job 0 block not stored");
    finish_checks("two errors");
  endtask

  task test_unit_abort();
    mixed_jobs(0, 8);
    wait_cycles($urandom_range(4000, 500));
    store.draining = 1;
    store.drain_cycle = store.cycle + 1;
    store.drain_seq = store.oldest_seq;
    store.mark_stops(store.cycle + 1);
    wait_done("abort drain");
    if (store.flushes != 1) store.fail("no flush after the abort");
    mixed_jobs(store.oldest_seq, 2);
    wait_done("jobs after abort");
    finish_checks("abort");
  endtask

  task test_unit_reset();
    mixed_jobs(0, 6);
    wait_cycles($urandom_range(3000, 500));
    $display("[%0d] reset in mid-traffic", store.cycle);
    // Agents stop sampling once they see reset, so drop their state after that
    vif.rst_n <= 0;
    wait_cycles(1);
    store.abandon();
    load.abandon();
    wait_cycles(3);
    mem.writes.delete();
    store.blocks.delete();
    load.loads.delete();
    load.dsc_queue.delete();
    load.dsc_sent.delete();
    load.dsc_index = 0;
    load.dsc_done = 0;
    load.cmd_index = 0;
    store.cmd_index = 0;
    store.data_index = 0;
    store.oldest_seq = 0;
    store.next_seq = 0;
    store.cmd_valid_pct = 100;
    load.ld_valid_pct = 100;
    mixed_jobs(0, 2);
    vif.rst_n <= 1;
    wait_done("after reset");
    finish_checks("reset");
  endtask
endclass
