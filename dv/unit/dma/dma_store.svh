// Store side of the DMA bench, with the tmx_cmd half of the drain

class st_block;
  int seq;
  bit [3:0] job;
  addr_t address;
  int rows;
  int bytes;
  int unsigned stride;
  bit [7:0] payload[];
  // MX output scales: count bytes per row at scale_address + row * scale_stride
  bit has_scale;
  addr_t scale_address;
  int unsigned scale_stride;
  int scale_count;
  bit [7:0] scales[];
  bit done;
  bit shared;
  longint done_cycle;
  longint stop_cycle = -1;
  bit stopped;

  function addr_t row_address(int row);
    return address + addr_t'(row) * stride;
  endfunction

  function addr_t scale_row_address(int row);
    return scale_address + addr_t'(row) * scale_stride;
  endfunction
endclass

typedef class dma_load;

class dma_store;
  virtual tb_dma_if vif;
  dma_mem mem;
  dma_load load;
  int scmd_width;

  st_block blocks[$];
  int cmd_index;
  int data_index;
  int data_row;
  int data_byte;
  int scale_index;
  int scale_row;
  int sout_bytes = 4;

  // Job bookkeeping as tmx_cmd keeps it
  int oldest_seq;
  int next_seq;
  bit draining;
  int drain_seq;
  int flushes;
  int max_in_flight = 4;

  // Knobs
  int cmd_valid_pct = 60;
  int out_valid_pct = 70;
  int sout_valid_pct = 70;
  int row_period = 0;
  longint row_offer_cycle;

  // Results
  int errors;
  int dones;
  longint cycle;
  longint first_beat_cycle;
  longint last_row_cycle;
  longint first_row_cycle = -1;
  int rows_taken;
  int error_reports;
  int expected_error_job = -1;
  int expected_error_code = -1;
  int expected_error_job2 = -1;
  int expected_error_code2 = -1;
  longint stall_cycles;
  longint drain_cycle = -1;
  int stop_events;
  int drop_stall;
  int drop_stall_limit = 8;

  function new(virtual tb_dma_if vif, dma_mem mem, int scmd_width);
    this.vif = vif;
    this.mem = mem;
    this.scmd_width = scmd_width;
    first_beat_cycle = -1;
  endfunction

  function void fail(string text);
    errors++;
    $display("[%0d] store: ERROR %s", cycle, text);
  endfunction

  function bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  // One block of rows, payload random
  function st_block add_block(int seq, addr_t address, int rows, int bytes, int unsigned stride);
    st_block block = new;
    block.seq = seq;
    block.job = seq[3:0];
    block.address = address;
    block.rows = rows;
    block.bytes = bytes;
    block.stride = stride;
    block.payload = new[rows * bytes];
    foreach (block.payload[i]) block.payload[i] = 8'($urandom);
    blocks.push_back(block);
    if (seq >= next_seq) next_seq = seq + 1;
    return block;
  endfunction

  // Scale records for a block, one per row with count bytes
  function void add_scales(st_block block, addr_t address, int unsigned stride, int count);
    block.has_scale = 1;
    block.scale_address = address;
    block.scale_stride = stride;
    block.scale_count = count;
    block.scales = new[block.rows * count];
    foreach (block.scales[i]) block.scales[i] = 8'($urandom);
  endfunction

  function bit job_stopped(int seq);
    return draining && seq >= drain_seq;
  endfunction

  function int age(int seq);
    return seq - oldest_seq;
  endfunction

  function bit [255:0] command(st_block block);
    bit [255:0] value = 0;
    value[3:0] = block.job;
    value[4+:40] = block.address;
    value[44+:10] = 10'(block.rows);
    value[54+:12] = 12'(block.bytes);
    value[66+:32] = block.stride;
    value[98] = block.has_scale;
    value[99+:40] = block.scale_address;
    value[139+:32] = block.scale_stride;
    return value;
  endfunction

  function void drive_idle();
    vif.st_valid <= 0;
    vif.st_cmd <= 0;
    vif.out_valid <= 0;
    vif.out_data <= 0;
    vif.out_bytes <= 0;
    vif.out_last <= 0;
    vif.sout_valid <= 0;
    vif.sout_data <= 0;
    vif.sout_count <= 0;
    vif.drain_active <= 0;
    vif.drain_job <= 0;
    vif.oldest_job <= 0;
    vif.flush <= 0;
  endfunction

  // Drop everything in flight, as a flush or reset does to tmx_seq and tmx_post
  function void abandon();
    for (int i = cmd_index; i < blocks.size(); i++) blocks[i].stopped = 1;
    for (int i = data_index; i < blocks.size(); i++) blocks[i].stopped = 1;
    foreach (blocks[i]) if (!blocks[i].done) blocks[i].stopped = 1;
    cmd_index = blocks.size();
    data_index = blocks.size();
    data_row = 0;
    data_byte = 0;
    scale_index = blocks.size();
    scale_row = 0;
    draining = 0;
    mem.write_error_given = 0;
  endfunction

  function void retire();
    while (oldest_seq < next_seq) begin
      bit open = 0;
      bit any = 0;
      foreach (blocks[i]) begin
        if (blocks[i].seq == oldest_seq && !blocks[i].stopped) begin
          any = 1;
          if (!blocks[i].done) open = 1;
        end
      end
      if (load != null) begin
        if (load.pending(oldest_seq)) open = 1;
        foreach (load.loads[i]) if (load.loads[i].seq == oldest_seq) any = 1;
      end
      if (open || !any || job_stopped(oldest_seq)) break;
      oldest_seq++;
    end
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        if (vif.st_valid && vif.st_ready) fail("store command taken in reset");
        if (vif.out_valid && vif.out_ready) fail("output beat taken in reset");
        drive_idle();
        // Present the next command in reset so that it meets the first
        // cycle after reset
        if (cmd_index < blocks.size()) begin
          vif.st_valid <= 1;
          vif.st_cmd   <= command(blocks[cmd_index]);
        end
        continue;
      end
      sample ();
      drive();
    end
  endtask

  function void sample ();
    // Store command taken
    if (vif.st_valid && vif.st_ready) cmd_index++;

    // Row beat taken
    if (vif.out_valid && vif.out_ready) begin
      st_block block = blocks[data_index];
      int count = vif.out_bytes;
      if (first_beat_cycle < 0) first_beat_cycle = cycle;
      data_byte += count;
      if (vif.out_last) begin
        data_byte = 0;
        data_row++;
        rows_taken++;
        last_row_cycle = cycle;
        if (first_row_cycle < 0) first_row_cycle = cycle;
        if (data_row == block.rows) begin
          data_row = 0;
          data_index++;
        end
      end
    end
    if (vif.out_valid && !vif.out_ready) stall_cycles++;

    // Scale record taken
    if (vif.sout_valid && vif.sout_ready) begin
      scale_row++;
      if (scale_row == blocks[scale_index].rows) begin
        scale_row = 0;
        scale_index++;
      end
    end

    // Rows of a stopped block whose command is in must keep flowing once
    // the rows of older running jobs have gone out on W
    if (vif.out_valid && !vif.out_ready && draining && data_index < cmd_index && job_stopped(
            blocks[data_index].seq
        ) && older_rows_sent(
            data_index
        )) begin
      drop_stall++;
      if (drop_stall == drop_stall_limit)
        fail($sformatf(
             "rows of stopped job %0d held for %0d cycles", blocks[data_index].job, drop_stall));
    end else begin
      drop_stall = 0;
    end

    // Block stored
    if (vif.st_done_valid) begin
      int found = -1;
      foreach (blocks[i]) begin
        // A done computed before the block saw the drain may still arrive
        if (found < 0 && !blocks[i].done && !blocks[i].stopped && !stopped_for(blocks[i], 1))
          found = i;
      end
      if (found < 0) begin
        fail($sformatf("m_st_done for job %0d with no block pending", vif.st_done_job));
      end else if (blocks[found].job != vif.st_done_job) begin
        fail($sformatf(
             "m_st_done job %0d, expected %0d (block at %h)",
             vif.st_done_job,
             blocks[found].job,
             blocks[found].address
             ));
      end else if (found >= cmd_index) begin
        fail("m_st_done before the block's command was sent");
      end else begin
        blocks[found].done = 1;
        blocks[found].done_cycle = cycle;
        dones++;
        if (!block_written(blocks[found]))
          fail($sformatf(
               "m_st_done for job %0d before every write response of its block at %h",
               vif.st_done_job,
               blocks[found].address
               ));
      end
    end

    // Error report, answered with a drain as tmx_cmd would. A second
    // expected error may come from an older job and widens the drain.
    if (vif.err_valid) begin
      int code = vif.err_code;
      bit second = (expected_error_job2 >= 0) && (vif.err_job == 4'(expected_error_job2));
      int want = second ? expected_error_code2 : expected_error_code;
      int seq = oldest_seq + ((int'(vif.err_job) - oldest_seq) & 15);
      error_reports++;
      if (!second && vif.err_job != 4'(expected_error_job))
        fail($sformatf("error for job %0d, expected job %0d", vif.err_job, expected_error_job));
      if (code != want) fail($sformatf("error code %0d, expected %0d", code, want));
      if (code == 4 || code == 5) begin
        if (!(vif.err_addr inside {mem.read_error_addr}) ||
            (expected_error_job2 < 0 && mem.read_error_addr[0] != vif.err_addr))
          fail($sformatf("error address %h does not match the failed read", vif.err_addr));
      end else if (!(vif.err_addr inside {mem.write_error_addr}) ||
                   (expected_error_job2 < 0 && mem.write_error_addr[0] != vif.err_addr)) begin
        fail($sformatf("error address %h does not match the failed burst", vif.err_addr));
      end
      if (!draining) begin
        draining = 1;
        drain_cycle = cycle;
        drain_seq = seq;
        mark_stops(cycle);
      end else if (seq < drain_seq) begin
        drain_seq = seq;
        mark_stops(cycle);
      end
    end

    retire();
  endfunction

  function void drive();
    bit quiet_now = vif.quiet;
    mem.zero_beats_ok = draining;
    vif.flush <= 0;

    // Drain end: older jobs retired and nothing left on the bus
    if (draining && oldest_seq >= drain_seq && quiet_now && !vif.flush) begin
      vif.flush <= 1;
      flushes++;
      abandon();
      oldest_seq = drain_seq;
      vif.st_valid <= 0;
      vif.out_valid <= 0;
      vif.sout_valid <= 0;
      vif.drain_active <= 0;
      vif.oldest_job <= 4'(oldest_seq);
      return;
    end
    vif.drain_active <= draining;
    vif.drain_job <= 4'(drain_seq);
    vif.oldest_job <= 4'(oldest_seq);

    // Store commands, at most four jobs in flight
    if (!(vif.st_valid && !vif.st_ready)) begin
      if (cmd_index < blocks.size() && age(
              blocks[cmd_index].seq
          ) < max_in_flight && chance(
              cmd_valid_pct
          )) begin
        vif.st_valid <= 1;
        vif.st_cmd   <= command(blocks[cmd_index]);
      end else begin
        vif.st_valid <= 0;
      end
    end

    drive_scales();

    // Output rows, in block order
    if (!(vif.out_valid && !vif.out_ready)) begin
      bit offer = 0;
      if (data_index < blocks.size() && age(blocks[data_index].seq) < max_in_flight) begin
        if (row_period > 0) offer = (data_byte != 0) || (cycle >= row_offer_cycle);
        else offer = chance(out_valid_pct);
      end
      if (offer) begin
        st_block block = blocks[data_index];
        int left = block.bytes - data_byte;
        int count = (left > 64) ? 64 : left;
        bit [511:0] beat = 0;
        if (row_period > 0 && data_byte == 0)
          row_offer_cycle = (row_offer_cycle == 0) ? cycle + row_period : row_offer_cycle + row_period;
        for (int b = 0; b < count; b++)
        beat[8*b+:8] = block.payload[data_row*block.bytes+data_byte+b];
        // Bytes past the valid count are junk on purpose
        for (int b = count; b < 64; b++) beat[8*b+:8] = 8'($urandom);
        vif.out_valid <= 1;
        vif.out_data  <= beat;
        vif.out_bytes <= 7'(count);
        vif.out_last  <= (left <= 64);
      end else begin
        vif.out_valid <= 0;
      end
    end
  endfunction

  function void drive_scales();
    if (vif.sout_valid && !vif.sout_ready) return;
    while (scale_index < blocks.size() && !blocks[scale_index].has_scale) scale_index++;
    if (scale_index < blocks.size() && age(
            blocks[scale_index].seq
        ) < max_in_flight && chance(
            sout_valid_pct
        )) begin
      st_block block = blocks[scale_index];
      bit [31:0] record = $urandom;
      // Bytes past the count are junk on purpose
      for (int q = 0; q < block.scale_count; q++)
      record[8*q+:8] = block.scales[scale_row*block.scale_count+q];
      vif.sout_valid <= 1;
      vif.sout_data  <= record;
      vif.sout_count <= 3'(block.scale_count);
    end else begin
      vif.sout_valid <= 0;
    end
  endfunction

  // Record when each block and load of a stopped job became stopped, for a
  // drain and for every widening of it
  function void mark_stops(longint at);
    stop_events++;
    foreach (blocks[i])
    if (blocks[i].seq >= drain_seq && !blocks[i].done && blocks[i].stop_cycle < 0)
      blocks[i].stop_cycle = at;
    if (load != null) load.mark_stops(drain_seq, at);
  endfunction

  // Stopped for longer than the given number of cycles
  function bit stopped_for(st_block block, int slack);
    return job_stopped(block.seq) && block.stop_cycle >= 0 && cycle > block.stop_cycle + slack;
  endfunction

  function bit older_rows_sent(int index);
    for (int i = 0; i < index; i++) begin
      if (blocks[i].stopped || job_stopped(blocks[i].seq)) continue;
      for (int r = 0; r < blocks[i].rows; r++)
      for (int b = 0; b < blocks[i].bytes; b++)
      if (!mem.writes.exists(blocks[i].row_address(r) + addr_t'(b))) return 0;
    end
    return 1;
  endfunction

  function bit block_written(st_block block);
    for (int r = 0; r < block.rows; r++) begin
      for (int b = 0; b < block.bytes; b++) begin
        addr_t address = block.row_address(r) + addr_t'(b);
        if (!mem.acked.exists(address)) return 0;
      end
    end
    if (block.has_scale)
      for (int r = 0; r < block.rows; r++)
      for (int q = 0; q < block.scale_count; q++)
      if (!mem.acked.exists(block.scale_row_address(r) + addr_t'(q))) return 0;
    return 1;
  endfunction

  // Beats of a block that follow each other go out as the fewest bursts of at
  // most 16 beats that stay inside 4 KB lines
  function void check_bursts(st_block block);
    check_rows_bursts(block, "block", block.address, block.rows, block.bytes, block.stride);
    if (block.has_scale)
      check_rows_bursts(block, "scales of block", block.scale_address, block.rows,
                        block.scale_count, block.scale_stride);
  endfunction

  function void check_rows_bursts(st_block block, string what, addr_t address, int rows, int bytes,
                                  int unsigned stride);
    bit touched[bit [33:0]];
    bit [33:0] first;
    bit [33:0] last;
    int expected = 0;
    int actual = 0;
    int run = 0;
    for (int r = 0; r < rows; r++) begin
      addr_t start = address + addr_t'(r) * stride;
      addr_t stop = start + addr_t'(bytes) - 1;
      for (bit [33:0] beat = start[39:6]; beat <= stop[39:6]; beat++) touched[beat] = 1;
    end
    void'(touched.first(first));
    void'(touched.last(last));
    for (bit [33:0] beat = first; beat <= last; beat++) begin
      if (!touched.exists(beat)) begin
        run = 0;
      end else begin
        if (run == 0 || run == 16 || beat[5:0] == 0) begin
          expected++;
          run = 0;
        end
        run++;
      end
    end
    foreach (mem.aw_log[i])
    if (mem.aw_log[i][39:6] >= first && mem.aw_log[i][39:6] <= last) actual++;
    if (actual != expected)
      fail($sformatf(
           "%s at %h (%0d rows of %0d, stride %0d) took %0d bursts, expected %0d",
           what,
           address,
           rows,
           bytes,
           stride,
           actual,
           expected
           ));
  endfunction

  // Block whose rows or scale rows hold the beat, or -1
  function int block_of(addr_t beat);
    foreach (blocks[i]) begin
      st_block block = blocks[i];
      addr_t   last = block.row_address(block.rows - 1) + addr_t'(block.bytes) - 1;
      if (beat + 63 >= block.address && beat <= last) return i;
      if (block.has_scale) begin
        last = block.scale_row_address(block.rows - 1) + addr_t'(block.scale_count) - 1;
        if (beat + 63 >= block.scale_address && beat <= last) return i;
      end
    end
    return -1;
  endfunction

  // Store bursts get their addresses in block order. Each block's rows and
  // scale rows must lie in regions of their own.
  function void check_block_order();
    int latest = -1;
    foreach (mem.aw_log[i]) begin
      int owner = block_of(mem.aw_log[i]);
      if (owner < 0) begin
        fail($sformatf("burst at %h belongs to no block", mem.aw_log[i]));
      end else if (owner < latest) begin
        fail($sformatf(
             "burst at %h of block %0d (job %0d) at cycle %0d follows a burst of block %0d",
             mem.aw_log[i],
             owner,
             blocks[owner].job,
             mem.aw_cycle[i],
             latest
             ));
        return;
      end else begin
        latest = owner;
      end
    end
  endfunction

  function bit all_done();
    foreach (blocks[i]) if (!blocks[i].done && !blocks[i].stopped) return 0;
    return 1;
  endfunction

  // Every byte of a finished block written once with its value, a stopped
  // block's bytes at most once and only with its value, nothing else touched.
  function void check_memory();
    bit owned[addr_t];
    int checked = 0;
    foreach (blocks[i]) begin
      st_block block = blocks[i];
      for (int r = 0; r < block.rows; r++) begin
        addr_t row = block.row_address(r);
        for (int b = 0; b < block.bytes; b++) begin
          addr_t address = row + addr_t'(b);
          bit [7:0] value = block.payload[r*block.bytes+b];
          int count = mem.writes.exists(address) ? mem.writes[address] : 0;
          owned[address] = 1;
          if (block.done && count != 1) begin
            if (checked < 8)
              fail($sformatf(
                   "job %0d row %0d byte %0d at %h written %0d times",
                   block.job,
                   r,
                   b,
                   address,
                   count
                   ));
            checked++;
          end else if (!block.done && count > 1) begin
            if (checked < 8)
              fail($sformatf("stopped job byte at %h written %0d times", address, count));
            checked++;
          end else if (count != 0 && mem.data[address] != value) begin
            if (checked < 8)
              fail($sformatf(
                   "job %0d row %0d byte %0d at %h is %h, expected %h",
                   block.job,
                   r,
                   b,
                   address,
                   mem.data[address],
                   value
                   ));
            checked++;
          end
        end
      end
      if (block.has_scale) begin
        for (int r = 0; r < block.rows; r++) begin
          for (int q = 0; q < block.scale_count; q++) begin
            addr_t address = block.scale_row_address(r) + addr_t'(q);
            bit [7:0] value = block.scales[r*block.scale_count+q];
            int count = mem.writes.exists(address) ? mem.writes[address] : 0;
            owned[address] = 1;
            if ((block.done && count != 1) || (!block.done && count > 1) ||
                (count != 0 && mem.data[address] != value)) begin
              if (checked < 8)
                fail($sformatf(
                     "job %0d scale row %0d byte %0d at %h written %0d times, %h, expected %h",
                     block.job,
                     r,
                     q,
                     address,
                     count,
                     mem.data.exists(
                         address
                     ) ? mem.data[address] : 8'h0,
                     value
                     ));
              checked++;
            end
          end
        end
      end
    end
    foreach (blocks[i]) if (blocks[i].done && !blocks[i].shared) check_bursts(blocks[i]);

    // After the drain starts, only the beat already waiting on W may still
    // carry strobes for a stopped job
    if (drain_cycle >= 0) begin
      bit [33:0] late_beats[$];
      int late_bursts = 0;
      foreach (blocks[i]) begin
        if (blocks[i].stopped && !blocks[i].done) begin
          for (int r = 0; r < blocks[i].rows; r++) begin
            for (int b = 0; b < blocks[i].bytes; b++) begin
              addr_t address = blocks[i].row_address(r) + addr_t'(b);
              if (mem.written_at.exists(
                      address
                  ) && mem.written_at[address] > blocks[i].stop_cycle + 1) begin
                bit [33:0] beat = address[39:6];
                if (!(beat inside {late_beats})) late_beats.push_back(beat);
              end
            end
          end
          if (blocks[i].has_scale) begin
            for (int r = 0; r < blocks[i].rows; r++) begin
              for (int q = 0; q < blocks[i].scale_count; q++) begin
                addr_t address = blocks[i].scale_row_address(r) + addr_t'(q);
                if (mem.written_at.exists(
                        address
                    ) && mem.written_at[address] > blocks[i].stop_cycle + 1) begin
                  bit [33:0] beat = address[39:6];
                  if (!(beat inside {late_beats})) late_beats.push_back(beat);
                end
              end
            end
          end
        end
      end
      foreach (mem.aw_log[i]) begin
        begin
          foreach (blocks[k]) begin
            if (blocks[k].stopped && !blocks[k].done && mem.aw_cycle[i] > blocks[k].stop_cycle + 1 &&
                ((mem.aw_log[i] + 63 >= blocks[k].address &&
                  mem.aw_log[i] <= blocks[k].row_address(
                    blocks[k].rows - 1
                ) + blocks[k].bytes - 1) ||
                    (blocks[k].has_scale && mem.aw_log[i] + 63 >= blocks[k].scale_address &&
                     mem.aw_log[i] <= blocks[k].scale_row_address(
                    blocks[k].rows - 1
                ) + blocks[k].scale_count - 1))) begin
              late_bursts++;
              break;
            end
          end
        end
      end
      $display("drain at cycle %0d: %0d beats and %0d bursts of stopped jobs after it",
               drain_cycle, late_beats.size(), late_bursts);
      // Only an address already presented may still be taken, once per
      // start or widening of the drain
      if (late_bursts > stop_events)
        fail($sformatf("%0d bursts of stopped jobs issued after the drain began", late_bursts));
      if (late_beats.size() > stop_events)
        fail($sformatf(
             "%0d beats of stopped jobs written with strobes after the drain began",
             late_beats.size()
             ));
    end

    foreach (mem.writes[address]) begin
      if (!owned.exists(address)) begin
        if (checked < 8) fail($sformatf("byte at %h written outside every row", address));
        checked++;
      end
    end
    if (checked > 8) fail($sformatf("%0d byte mismatches in all", checked));
  endfunction
endclass
