// Store tests shared by the write-path and whole-unit benches

class store_tests;
  virtual tb_dma_if vif;
  dma_mem mem;
  dma_store store;
  int region;
  longint watchdog = 400000;
  int failures;

  function new(virtual tb_dma_if vif, dma_mem mem, dma_store store);
    this.vif   = vif;
    this.mem   = mem;
    this.store = store;
  endfunction

  // Each block gets its own 4 MB region, some of them above 4 GB
  function addr_t region_base();
    addr_t base = addr_t'(region) << 22;
    region++;
    if (region % 3 == 0) base[39:32] = 8'($urandom_range(255, 1));
    return base;
  endfunction

  function void random_block(int seq);
    int kind = $urandom_range(9);
    int bytes;
    int rows;
    int unsigned stride;
    addr_t address = region_base();
    case ($urandom_range(
        9
    ))
      0, 1, 2: bytes = $urandom_range(64, 1);
      3, 4, 5, 6: bytes = $urandom_range(600, 65);
      7, 8: bytes = $urandom_range(1100, 500);
      default: bytes = $urandom_range(4095, 1000);
    endcase
    rows = (bytes > 1000) ? $urandom_range(6, 1) : $urandom_range(40, 1);
    if (bytes <= 64 && $urandom_range(3) == 0) rows = $urandom_range(256, 100);
    case (kind)
      0, 1, 2: stride = bytes;
      3, 4: stride = bytes + $urandom_range(64, 1);
      default: stride = bytes + $urandom_range(3000, 65);
    endcase
    if ($urandom_range(3) == 0) address += 4096 - $urandom_range(bytes + 64, 1);
    else address += $urandom_range(4095);
    void'(store.add_block(seq, address, rows, bytes, stride));
  endfunction

  // MX output scales for a block in their own region: scale rows back to
  // back, at most 64 bytes apart (one burst per sub-tile row), further apart
  // (one burst per row), or on separate 4 KB pages
  function void random_scales(st_block block);
    int count = $urandom_range(store.sout_bytes, 1);
    int unsigned stride;
    addr_t address = region_base();
    case ($urandom_range(
        5
    ))
      0: stride = count;
      1, 2: stride = count + $urandom_range(64 - count);
      3: stride = 64;
      4: stride = $urandom_range(400, 65);
      default: stride = 4096 + $urandom_range(64);
    endcase
    if ($urandom_range(2) == 0) address += 4096 - $urandom_range(stride * 3 + 8, 1);
    else address += $urandom_range(4095);
    store.add_scales(block, address, stride, count);
  endfunction

  function void random_mx_jobs(int first_seq, int jobs);
    for (int j = 0; j < jobs; j++) begin
      int count = $urandom_range(3, 1);
      for (int b = 0; b < count; b++) begin
        random_block(first_seq + j);
        if ($urandom_range(3) != 0) random_scales(store.blocks[$]);
      end
    end
  endfunction

  function void random_jobs(int first_seq, int jobs);
    for (int j = 0; j < jobs; j++) begin
      int count = $urandom_range(3, 1);
      for (int b = 0; b < count; b++) random_block(first_seq + j);
    end
  endfunction

  function void directed_jobs(int first_seq);
    addr_t base;
    // Aligned rows of 512 bytes, 8 beats each
    base = region_base();
    void'(store.add_block(first_seq, base, 16, 512, 1024));
    // Contiguous rows that merge into 16-beat bursts across a 4 KB line
    base = region_base() + 4096 - 200;
    void'(store.add_block(first_seq, base, 32, 100, 100));
    // Unaligned starts and ends, rows 40 bytes apart share beats
    base = region_base() + 13;
    void'(store.add_block(first_seq + 1, base, 64, 24, 40));
    // Single bytes
    base = region_base() + 63;
    void'(store.add_block(first_seq + 1, base, 5, 1, 64));
    // Longest row, across several 4 KB lines
    base = region_base() + 4000;
    void'(store.add_block(first_seq + 2, base, 3, 4095, 8192));
    // Row that ends exactly on a 4 KB line
    base = region_base() + 4096 - 640;
    void'(store.add_block(first_seq + 2, base, 2, 640, 4096));
    // A full 256-row block of 4-byte rows
    base = region_base() + 7;
    void'(store.add_block(first_seq + 3, base, 256, 4, 4));
    // Beat-sized rows one gap beat apart
    base = region_base();
    void'(store.add_block(first_seq + 4, base, 20, 64, 128));
    // Contiguous beat-sized rows half a beat off the grid: the 16th beat of
    // the burst comes with the last row and its second half ends the block
    base = region_base() + 32;
    void'(store.add_block(first_seq + 5, base, 16, 64, 64));
    // Rows that fill a beat exactly after an unaligned start
    base = region_base() + 32;
    void'(store.add_block(first_seq + 5, base, 12, 96, 96));
  endfunction

  // Three-row blocks, one burst per row, against a write data channel that
  // takes few beats
  function void stalled_jobs(int jobs, int max_bytes);
    mem.w_ready_pct = 8;
    mem.aw_ready_pct = 100;
    store.out_valid_pct = 100;
    for (int j = 0; j < jobs; j++) begin
      for (int b = 0; b < 6; b++) begin
        addr_t base = region_base() + $urandom_range(4095);
        void'(store.add_block(j, base, 3, $urandom_range(max_bytes, 1), 1000));
      end
    end
  endfunction

  // Output blocks of one matrix side by side, so rows of neighbouring blocks
  // share beats: INT8 N = 200 and INT32 N = 200 over three block rows
  function void tiled_jobs(int first_seq);
    for (int esize = 1; esize <= 4; esize += 3) begin
      addr_t base = region_base() + $urandom_range(63);
      int unsigned stride = 200 * esize + $urandom_range(1) * 8;
      for (int block_row = 0; block_row < 3; block_row++) begin
        addr_t row0 = base + addr_t'(block_row) * 40 * stride;
        st_block left = store.add_block(first_seq + block_row, row0, 40, 128 * esize, stride);
        st_block right = store.add_block(
            first_seq + block_row, row0 + 128 * esize, 40, 72 * esize, stride
        );
        left.shared  = 1;
        right.shared = 1;
      end
      first_seq += 3;
    end
  endfunction

  task wait_cycles(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  task reset_dut(int cycles);
    vif.rst_n <= 0;
    wait_cycles(cycles);
    vif.rst_n <= 1;
  endtask

  // Wait for every block to finish or be dropped, then for the bus to settle
  task wait_done(string what);
    longint start = store.cycle;
    while (!(store.all_done() && (store.load == null || store.load.all_done()) && vif.quiet &&
             !store.draining)) begin
      @(posedge vif.clk);
      if (store.cycle - start > watchdog) begin
        store.fail($sformatf("%s: watchdog after %0d cycles", what, watchdog));
        return;
      end
    end
    wait_cycles(4);
  endtask

  task finish_checks(string what);
    store.check_memory();
    if (mem.violations != 0) store.fail($sformatf("%0d AXI violations", mem.violations));
  endtask

  // Tests
  task test_directed();
    directed_jobs(0);
    wait_done("directed");
    finish_checks("directed");
  endtask

  task test_tiles();
    tiled_jobs(0);
    wait_done("tiles");
    finish_checks("tiles");
  endtask

  task test_random(int jobs);
    random_jobs(0, jobs);
    wait_done("random");
    finish_checks("random");
  endtask

  // SLVERR or DECERR on a burst in the middle of one job, and an error on the
  // next job that must not be reported. Mode 1 holds W back so that bursts
  // of stopped jobs still owe beats when the drain starts. Modes 2 and 3 send
  // W at full rate with a fixed response time, so responses come back to
  // back: a second error of the same job (2), or the block's last burst OK
  // right after the error (3).
  task test_error(bit [1:0] resp, int mode);
    st_block victim;
    st_block later;
    int victim_seq = 2;
    if (mode == 0) begin
      random_jobs(0, 6);
    end else begin
      stalled_jobs(6, (mode == 1) ? 300 : 64);
      if (mode != 1) begin
        mem.w_ready_pct = 100;
        mem.b_valid_pct = 100;
        mem.write_latency_min = 40;
        mem.write_latency_max = 40;
        mem.b_hold = 4;
      end
    end
    foreach (store.blocks[i]) begin
      if (store.blocks[i].seq == victim_seq && (victim == null || mode != 0))
        victim = store.blocks[i];
      if (store.blocks[i].seq == victim_seq + 1 && later == null) later = store.blocks[i];
    end
    if (mode == 0) begin
      mem.add_fault(victim.row_address(victim.rows / 2), victim.row_address(victim.rows / 2
                    ) + addr_t'(victim.bytes) - 1, resp, 1);
    end else begin
      mem.add_fault(victim.row_address(1), victim.row_address(1), resp, 1);
      if (mode != 3) mem.add_fault(victim.row_address(2), victim.row_address(2), 2'b11, 1);
    end
    mem.add_fault(later.row_address(0), later.row_address(0), 2'b10, 1);
    store.expected_error_job  = victim_seq;
    store.expected_error_code = (resp == 2'b11) ? 7 : 6;

    wait_done("error drain");
    if (victim.done) store.fail("the block that got the error was reported stored");
    if (store.error_reports != 1) store.fail($sformatf("%0d error reports", store.error_reports));
    if (store.flushes != 1) store.fail("no flush after the drain");
    foreach (store.blocks[i]) begin
      if (store.blocks[i].seq < victim_seq && !store.blocks[i].done)
        store.fail($sformatf("older job %0d block not stored", store.blocks[i].seq));
      if (store.blocks[i].seq >= victim_seq && store.blocks[i].done &&
          store.blocks[i].seq != victim_seq)
        store.fail($sformatf("later job %0d reported done", store.blocks[i].seq));
    end

    // A clean job after the flush, in fresh memory
    store.expected_error_job = -1;
    random_jobs(store.oldest_seq, 1);
    wait_done("clean job after flush");
    finish_checks("error");
  endtask

  task test_mx_random(int jobs);
    random_mx_jobs(0, jobs);
    wait_done("mx random");
    store.check_block_order();
    finish_checks("mx random");
  endtask

  // Within a block neither stream waits for the other, and across blocks each
  // waits for the other's bursts of the block ahead. With the scale records
  // held back, the rows of the first of four blocks are written and no row of
  // the other three. Then the same with the rows held back.
  function void hold_jobs(int first_seq);
    for (int j = 0; j < 4; j++) begin
      random_block(first_seq + j);
      random_scales(store.blocks[$]);
    end
  endfunction

  function int rows_written(st_block block, bit scales);
    int count = 0;
    int bytes = scales ? block.scale_count : block.bytes;
    for (int r = 0; r < block.rows; r++) begin
      addr_t row = scales ? block.scale_row_address(r) : block.row_address(r);
      for (int b = 0; b < bytes; b++) if (mem.writes.exists(row + addr_t'(b))) count++;
    end
    return count;
  endfunction

  // Hold one stream back, wait for the first block's bytes of the other, and
  // give the later blocks time to go ahead of it
  task hold_stream(bit scales, int first);
    st_block head = store.blocks[first];
    int want = head.rows * (scales ? head.scale_count : head.bytes);
    int held = 0;
    string what = "data rows";
    string other = "scale rows";
    if (scales) begin
      what  = "scale rows";
      other = "data rows";
    end
    while (rows_written(
        head, scales
    ) != want && held < 20000) begin
      wait_cycles(1);
      held++;
    end
    if (held == 20000)
      store.fail($sformatf("%s of the first block waited for the %s", what, other));
    wait_cycles(3000);
    for (int i = first + 1; i < store.blocks.size(); i++)
      if (rows_written(store.blocks[i], scales) != 0)
        store.fail($sformatf(
                   "%s of block %0d written before the %s of block %0d", what, i, other, first));
  endtask

  task test_mx_hold();
    int first;
    hold_jobs(0);
    store.sout_valid_pct = 0;
    hold_stream(0, 0);
    store.sout_valid_pct = 70;
    wait_done("mx hold records");
    first = store.blocks.size();
    hold_jobs(store.next_seq);
    store.out_valid_pct = 0;
    hold_stream(1, first);
    store.out_valid_pct = 70;
    wait_done("mx hold rows");
    store.check_block_order();
    finish_checks("mx hold");
  endtask

  // Seven blocks of fixed shapes, all but one with MX scales: one scale burst
  // per row, one per block, one per 4 KB page, and rows that share beats
  function void order_jobs(int first_seq);
    int scale_count = (store.sout_bytes < 4) ? store.sout_bytes : 4;
    st_block block;
    block = store.add_block(first_seq, region_base() + 13, 24, 200, 256);
    store.add_scales(block, region_base() + 5, 300, scale_count);
    block = store.add_block(first_seq, region_base(), 16, 64, 64);
    store.add_scales(block, region_base() + 60, 2, 1);
    void'(store.add_block(first_seq + 1, region_base() + 4096 - 200, 40, 24, 40));
    block = store.add_block(first_seq + 1, region_base() + 32, 8, 512, 1024);
    store.add_scales(block, region_base(), 64, scale_count);
    block = store.add_block(first_seq + 2, region_base() + 4000, 3, 1100, 1100);
    store.add_scales(block, region_base() + 4095, 4096, 1);
    block = store.add_block(first_seq + 3, region_base() + 7, 32, 4, 4);
    store.add_scales(block, region_base() + 1, 200, scale_count);
    block = store.add_block(first_seq + 4, region_base() + 32, 12, 96, 96);
    store.add_scales(block, region_base() + 4096 - 20, scale_count, scale_count);
  endfunction

  // The scale stream runs far ahead of the rows (lead) or far behind them,
  // while W takes few beats. Bursts must still get their addresses in block
  // order, which the bench checks from each burst's address.
  task test_mx_order(bit lead);
    order_jobs(0);
    mem.w_ready_pct = 30;
    mem.aw_ready_pct = 60;
    store.cmd_valid_pct = 100;
    store.out_valid_pct = lead ? 20 : 100;
    store.sout_valid_pct = lead ? 100 : 4;
    wait_done("mx order");
    store.check_block_order();
    finish_checks("mx order");
  endtask

  // Error response on a scale burst of one job
  task test_mx_error(bit [1:0] resp);
    st_block victim;
    int victim_seq = 2;
    random_mx_jobs(0, 6);
    foreach (store.blocks[i])
      if (store.blocks[i].seq == victim_seq && victim == null) victim = store.blocks[i];
    if (!victim.has_scale) random_scales(victim);
    mem.add_fault(victim.scale_row_address(victim.rows / 2), victim.scale_row_address(
                  victim.rows / 2), resp, 1);
    store.expected_error_job  = victim_seq;
    store.expected_error_code = (resp == 2'b11) ? 7 : 6;
    wait_done("scale error drain");
    if (victim.done) store.fail("the block whose scales got the error was reported stored");
    if (store.error_reports != 1) store.fail($sformatf("%0d error reports", store.error_reports));
    if (store.flushes != 1) store.fail("no flush after the drain");
    foreach (store.blocks[i]) begin
      if (store.blocks[i].seq < victim_seq && !store.blocks[i].done)
        store.fail($sformatf("older job %0d block not stored", store.blocks[i].seq));
      if (store.blocks[i].seq > victim_seq && store.blocks[i].done)
        store.fail($sformatf("later job %0d reported done", store.blocks[i].seq));
    end
    store.expected_error_job = -1;
    random_mx_jobs(store.oldest_seq, 1);
    wait_done("clean job after flush");
    finish_checks("scale error");
  endtask

  task test_mx_abort();
    random_mx_jobs(0, 8);
    wait_cycles($urandom_range(3000, 300));
    store.draining = 1;
    store.drain_cycle = store.cycle + 1;
    store.drain_seq = store.oldest_seq;
    store.mark_stops(store.cycle + 1);
    wait_done("mx abort drain");
    if (store.flushes != 1) store.fail("no flush after the abort");
    random_mx_jobs(store.oldest_seq, 2);
    wait_done("mx jobs after abort");
    finish_checks("mx abort");
  endtask

  // Drain of every job in flight at a random point, as an abort
  task test_abort(bit stall_w);
    if (stall_w) stalled_jobs(8, 300);
    else random_jobs(0, 8);
    wait_cycles($urandom_range(3000, 300));
    // The bench drives drain_active from the next cycle on
    store.draining = 1;
    store.drain_cycle = store.cycle + 1;
    store.drain_seq = store.oldest_seq;
    store.mark_stops(store.cycle + 1);
    wait_done("abort drain");
    if (store.flushes != 1) store.fail("no flush after the abort");
    random_jobs(store.oldest_seq, 2);
    wait_done("jobs after abort");
    finish_checks("abort");
  endtask

  // Reset in mid-traffic, then a job whose command is offered in the first
  // cycle after reset
  task test_reset();
    random_jobs(0, 6);
    wait_cycles($urandom_range(2500, 500));
    // Agents stop sampling once they see reset, so drop their state after that
    vif.rst_n <= 0;
    wait_cycles(1);
    store.abandon();
    wait_cycles(3);
    // Memory contents stay, so forget what the first jobs wrote
    mem.writes.delete();
    mem.acked.delete();
    foreach (store.blocks[i]) store.blocks[i].payload = new[0];
    store.blocks.delete();
    store.cmd_index = 0;
    store.data_index = 0;
    store.oldest_seq = 0;
    store.next_seq = 0;
    store.cmd_valid_pct = 100;
    random_jobs(0, 2);
    vif.rst_n <= 1;
    wait_done("after reset");
    finish_checks("reset");

    // Reset again while idle, with the next command offered from the first
    // reset cycle on
    vif.rst_n <= 0;
    mem.writes.delete();
    mem.acked.delete();
    store.blocks.delete();
    store.cmd_index  = 0;
    store.data_index = 0;
    store.oldest_seq = 0;
    store.next_seq   = 0;
    random_jobs(0, 1);
    wait_cycles(3);
    vif.rst_n <= 1;
    wait_done("after idle reset");
    finish_checks("idle reset");
  endtask

  // Resets of exactly one edge at random points of MX traffic, each followed
  // by new jobs from the first cycle after it, with the checkers on
  task test_reset_edge(int resets);
    store.cmd_valid_pct = 100;
    for (int n = 0; n < resets; n++) begin
      random_mx_jobs(0, 3);
      wait_cycles($urandom_range(1200, 1));
      vif.rst_n <= 0;
      wait_cycles(1);
      store.abandon();
      mem.writes.delete();
      mem.acked.delete();
      mem.aw_log.delete();
      mem.aw_cycle.delete();
      store.blocks.delete();
      store.cmd_index = 0;
      store.data_index = 0;
      store.scale_index = 0;
      store.oldest_seq = 0;
      store.next_seq = 0;
      vif.rst_n <= 1;
    end
    random_mx_jobs(0, 3);
    wait_done("after one-edge resets");
    store.check_block_order();
    finish_checks("one-edge resets");
  endtask

  // One 512-byte row every 16 cycles with a 48-cycle write response and W at
  // three beats in four. Rows are 1024 bytes apart, or packed back to back
  // so that they merge into 16-beat bursts.
  task test_rate(int rows, bit back_to_back, int row_bytes = 512, int scale_stride = 0);
    addr_t base = region_base();
    addr_t scale_base = region_base();
    int unsigned stride = back_to_back ? row_bytes : 1024;
    real per_row;
    mem.throttle = 1;
    mem.write_latency_max = 48;
    mem.aw_ready_pct = 100;
    store.row_period = 16;
    store.cmd_valid_pct = 100;
    store.sout_valid_pct = 100;
    for (int b = 0; b < rows / 128; b++) begin
      st_block block = store.add_block(
          b / 2, base + addr_t'(b) * 128 * 1024, 128, row_bytes, stride
      );
      if (scale_stride > 0)
        store.add_scales(block, scale_base + addr_t'(b) * 128 * scale_stride, scale_stride,
                         store.sout_bytes);
    end
    wait_done("rate");
    // Rows are offered on a fixed 16-cycle grid, so a path that keeps up ends
    // at most one row period behind it
    per_row = real'(store.last_row_cycle - store.first_row_cycle) / real'(store.rows_taken - 1);
    $display("rate: %0d rows, %0.3f cycles per row, %0d stall cycles", store.rows_taken, per_row,
             store.stall_cycles);
    if (per_row > 16.0 + 16.0 / real'(store.rows_taken - 1))
      store.fail($sformatf("store path takes %0.3f cycles per row", per_row));
    finish_checks("rate");
  endtask
endclass
