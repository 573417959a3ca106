// 2:4 sparse B loads: value tiles and index tiles

class sparse_tests extends xfer_tests;

  function new(virtual tb_dma_if vif, dma_mem mem, dma_store store, dma_load load);
    super.new(vif, mem, store, load);
  endfunction

  // Value and index tensors of one sparse B in the Bt address form. Packed
  // weights place each chunk's tile in one piece, and the column-strided
  // form keeps a whole column of K in one run.
  addr_t value_base;
  addr_t index_base;
  longint unsigned value_stride;
  longint unsigned value_chunk_stride;
  longint unsigned value_blk_stride;
  longint unsigned index_stride;
  longint unsigned index_chunk_stride;
  longint unsigned index_blk_stride;

  function void sparse_layout(int k, int n, bit packed_tiles, int skew);
    int chunks = (k + chunk_bytes - 1) / chunk_bytes;
    int blocks = (n + blk - 1) / blk;
    value_base = region_base() + addr_t'(skew);
    index_base = region_base() + addr_t'(skew);
    if (packed_tiles) begin
      value_stride = chunk_bytes / 2;
      value_chunk_stride = blk * chunk_bytes / 2;
      value_blk_stride = chunks * value_chunk_stride;
      index_stride = chunk_bytes / 8;
      index_chunk_stride = blk * chunk_bytes / 8;
      index_blk_stride = chunks * index_chunk_stride;
    end else begin
      value_stride = 2 * ((k + 3) / 4);
      value_chunk_stride = chunk_bytes / 2;
      value_blk_stride = blk * value_stride;
      index_stride = (k + 7) / 8;
      index_chunk_stride = chunk_bytes / 8;
      index_blk_stride = blk * index_stride;
    end
    // The tensors of one job must fit their regions
    if (blocks * value_blk_stride >= (1 << 22) || blocks * index_blk_stride >= (1 << 22))
      store.fail($sformatf("sparse layout of K %0d N %0d does not fit a region", k, n));
  endfunction

  // Value tile and index tile of block column nb and chunk c
  function ld_load add_values(int seq, bit half, int k, int n, int nb, int c);
    int kc = (k - c * chunk_bytes < chunk_bytes) ? k - c * chunk_bytes : chunk_bytes;
    int rows = (n - nb * blk < blk) ? n - nb * blk : blk;
    addr_t address = value_base + addr_t'(nb) * value_blk_stride + addr_t'(c) * value_chunk_stride;
    return load.add_load(seq, KIND_B, half, address, rows, 2 * ((kc + 3) / 4), value_stride);
  endfunction

  function ld_load add_index(int seq, bit half, int k, int n, int nb, int c);
    int kc = (k - c * chunk_bytes < chunk_bytes) ? k - c * chunk_bytes : chunk_bytes;
    int rows = (n - nb * blk < blk) ? n - nb * blk : blk;
    addr_t address = index_base + addr_t'(nb) * index_blk_stride + addr_t'(c) * index_chunk_stride;
    return load.add_load(seq, KIND_INDEX, half, address, rows, (kc + 7) / 8, index_stride);
  endfunction

  // One sparse job: for every block column and chunk an A tile, the value
  // tile and the index tile on one half, then its output blocks
  function void sparse_job(int seq, int k, int n, bit packed_tiles, int skew);
    int chunks = (k + chunk_bytes - 1) / chunk_bytes;
    int blocks = (n + blk - 1) / blk;
    sparse_layout(k, n, packed_tiles, skew);
    for (int nb = 0; nb < blocks; nb++) begin
      for (int c = 0; c < chunks; c++) begin
        random_tile(seq, KIND_A, chunk[0]);
        if ($urandom_range(1) == 0) begin
          void'(add_values(seq, chunk[0], k, n, nb, c));
          void'(add_index(seq, chunk[0], k, n, nb, c));
        end else begin
          void'(add_index(seq, chunk[0], k, n, nb, c));
          void'(add_values(seq, chunk[0], k, n, nb, c));
        end
        chunk++;
      end
    end
    random_block(seq);
  endfunction

  function void random_sparse_job(int seq);
    int k;
    int n = ($urandom_range(2) == 0) ? $urandom_range(2 * blk, 1) : blk;
    bit packed_tiles = $urandom_range(1);
    case ($urandom_range(3))
      0: k = $urandom_range(chunk_bytes, 1);
      1: k = chunk_bytes * $urandom_range(2, 1);
      default: k = $urandom_range(2 * chunk_bytes + 40, chunk_bytes + 1);
    endcase
    sparse_job(seq, k, n, packed_tiles, ($urandom_range(2) == 0) ? $urandom_range(4095) : 0);
  endfunction

  function void sparse_jobs(int first_seq, int jobs);
    for (int j = 0; j < jobs; j++) random_sparse_job(first_seq + j);
    for (int d = 0; d < 4; d++) load.dsc_queue.push_back(region_base() + 64 * $urandom_range(60));
  endfunction

  // Directed shapes first: a full packed tile, K tails of every residue,
  // partial tiles and a column-strided B, then random sparse jobs between
  // MX jobs whose scale tiles share the scale stream
  task test_index();
    int seq = 0;
    sparse_job(seq++, chunk_bytes, blk, 1, 0);
    sparse_job(seq++, 4 * chunk_bytes, blk, 1, 0);
    sparse_job(seq++, 102, blk - 1, 1, 0);
    sparse_job(seq++, chunk_bytes + 27, 20, 1, 64);
    sparse_job(seq++, 1, 1, 1, 3);
    sparse_job(seq++, chunk_bytes - 3, blk + 9, 0, 0);
    sparse_job(seq++, 4 * chunk_bytes, blk, 0, 0);
    sparse_job(seq++, 2 * chunk_bytes + 45, 2 * blk, 0, 4090);
    wait_done("index directed");
    for (int j = 0; j < 3; j++) begin
      random_sparse_job(seq++);
      mx_jobs(seq++, 1);
    end
    sparse_jobs(seq, 4);
    wait_done("index random");
    finish_checks("index");
  endtask

  // The index store refuses most lines, as compute reads of its RAM do
  task test_index_stall();
    load.isw_ready_pct = 20;
    sparse_jobs(0, 6);
    wait_done("index stall");
    if (load.isw_refusals == 0) store.fail("no index line was refused");
    $display("index stall: %0d refused index line cycles", load.isw_refusals);
    finish_checks("index stall");
  endtask

  // Read error on the index tile of one job while the jobs before it store
  task test_index_error(bit [1:0] resp);
    ld_load victim;
    int victim_seq = 2;
    sparse_jobs(0, 6);
    foreach (load.loads[i])
    if (load.loads[i].seq == victim_seq && load.loads[i].is_index() && victim == null)
      victim = load.loads[i];
    mem.add_fault(victim.row_address(victim.rows - 1),
                  victim.row_address(victim.rows - 1) + addr_t'(victim.bytes) - 1, resp, 0);
    store.expected_error_job  = victim_seq;
    store.expected_error_code = (resp == 2'b11) ? 5 : 4;
    wait_done("index error drain");
    if (store.error_reports != 1) store.fail($sformatf("%0d error reports", store.error_reports));
    if (store.flushes != 1) store.fail("no flush after the drain");
    // The store model matches the reported address to the failed read
    if (mem.read_error_addr.size() == 0 || !load.in_load(victim, mem.read_error_addr[0]))
      store.fail("the failed read is no read of the index tile");
    foreach (store.blocks[i])
    if (store.blocks[i].seq < victim_seq && !store.blocks[i].done)
      store.fail($sformatf("older job %0d block not stored", store.blocks[i].seq));
    store.expected_error_job = -1;
    sparse_jobs(victim_seq, 1);
    wait_done("clean sparse job after flush");
    finish_checks("index error");
  endtask

  // Abort while index bursts are outstanding, at full read latency so that
  // the drain has responses to wait for
  task test_index_abort();
    longint start;
    mem.read_latency_min = 100;
    mem.read_latency_max = 120;
    sparse_jobs(0, 6);
    pick_index_victim();
    start = store.cycle;
    while (!index_read_open()) begin
      @(posedge vif.clk);
      if (store.cycle - start > watchdog) begin
        store.fail("no index read was ever outstanding");
        return;
      end
    end
    wait_cycles($urandom_range(3));
    $display("[%0d] abort with %0d scale stream reads outstanding", store.cycle, scale_reads_open());
    store.draining = 1;
    store.drain_cycle = store.cycle + 1;
    store.drain_seq = store.oldest_seq;
    store.mark_stops(store.cycle + 1);
    wait_done("index abort drain");
    if (store.flushes != 1) store.fail("no flush after the abort");
    mem.read_latency_min = 8;
    sparse_jobs(store.oldest_seq, 2);
    wait_done("sparse jobs after abort");
    finish_checks("index abort");
  endtask

  function int scale_reads_open();
    int count = 0;
    foreach (mem.reads[i]) if (mem.reads[i].id == 4'd3) count++;
    return count;
  endfunction

  // The abort waits for a read of one index tile from the middle of the
  // traffic, or of a later one, to have its address accepted and not all of
  // its data returned
  int victim_order;

  function void pick_index_victim();
    int orders[$];
    foreach (load.loads[i]) if (load.loads[i].is_index()) orders.push_back(i);
    victim_order = orders[$urandom_range(orders.size() / 2, 1)];
  endfunction

  function bit index_read_open();
    foreach (mem.reads[i])
    foreach (load.loads[j])
    if (j >= victim_order && load.loads[j].is_index() && !load.loads[j].done &&
        load.loads[j].ref_load != null && load.in_load(load.loads[j], mem.reads[i].address))
      return 1;
    return 0;
  endfunction

  // Reset while index tiles load, then sparse jobs from the first cycle
  // after reset
  task test_index_reset();
    longint start;
    sparse_jobs(0, 6);
    pick_index_victim();
    start = store.cycle;
    while (!index_read_open()) begin
      @(posedge vif.clk);
      if (store.cycle - start > watchdog) begin
        store.fail("no index read was ever outstanding");
        return;
      end
    end
    $display("[%0d] reset with index reads outstanding", store.cycle);
    vif.rst_n <= 0;
    wait_cycles(1);
    store.abandon();
    load.abandon();
    wait_cycles(3);
    mem.writes.delete();
    mem.acked.delete();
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
    sparse_jobs(0, 2);
    vif.rst_n <= 1;
    wait_done("index after reset");
    finish_checks("index reset");
  endtask

  // Load rate of packed 128-column index tiles at 120 cycles of read latency
  // and three beats in four, with the index store always ready
  task test_index_rate();
    int bytes = 0;
    mem.throttle = 1;
    mem.read_latency_min = 120;
    mem.read_latency_max = 120;
    load.isw_ready_pct = 100;
    load.ld_valid_pct = 100;
    for (int c = 0; c < 4; c++) begin
      ld_load tile = load.add_load(c, KIND_INDEX, chunk[0], region_base(), blk, chunk_bytes / 8,
                                   chunk_bytes / 8);
      bytes += tile.rows * tile.bytes;
      chunk++;
    end
    wait_done("index rate");
    $display("index rate: %0d bytes in %0d cycles from the first command, %0.2f bytes per cycle",
             bytes, load.last_line_cycle - load.first_cmd_cycle,
             real'(bytes) / real'(load.last_line_cycle - load.first_cmd_cycle));
    finish_checks("index rate");
  endtask
endclass
