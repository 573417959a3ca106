// AXI4 slave memory for the DMA unit testbench

typedef bit [39:0] addr_t;

function automatic bit [7:0] fill_byte(addr_t address);
  return address[7:0] ^ {address[14:8], address[15]} ^ (address[23:16] * 8'd3) ^ 8'h5a;
endfunction

class mem_burst;
  bit [3:0] id;
  addr_t address;
  int len;
  int beat;
  bit [1:0] resp;
  longint due;
  addr_t written[$];
  addr_t word;
endclass

class mem_fault;
  addr_t low;
  addr_t high;
  bit [1:0] resp;
  bit write;
  bit used;
endclass

class dma_mem;
  virtual tb_dma_if vif;
  string name = "mem";

  bit [7:0] data[addr_t];
  int unsigned writes[addr_t];
  // Bytes whose burst has had its write response
  bit acked[addr_t];
  longint written_at[addr_t];
  addr_t aw_log[$];
  longint aw_cycle[$];
  bit zero_beats_ok;
  bit write_error_given;

  // Timing and backpressure
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int ar_ready_pct = 70;
  int r_valid_pct = 80;
  int b_valid_pct = 80;
  int read_latency_min = 8;
  int read_latency_max = 120;
  int write_latency_min = 2;
  int write_latency_max = 60;
  bit throttle = 0;
  int b_hold = 0;

  // Limits of the specification
  int max_reads = 16;
  int max_writes = 4;

  // Injected faults and the responses given
  mem_fault faults[$];
  addr_t write_error_addr[$];
  bit [1:0] write_error_resp[$];
  addr_t read_error_addr[$];

  int violations;
  longint cycle;
  int peak_writes;
  int peak_reads;
  // Longest run of cycles with a read beat offered and rready low
  int rready_run;
  int rready_run_max;
  longint write_bursts;
  longint read_bursts;

  // Channel state
  mem_burst aw_queue[$];
  mem_burst b_queue[$];
  mem_burst reads[$];
  mem_burst r_current;
  int writes_open;
  int reads_open;
  int reads_open_data;
  int w_beat;

  function new(virtual tb_dma_if vif);
    this.vif = vif;
  endfunction

  function void violation(string text);
    violations++;
    $display("[%0d] %s: AXI violation: %s", cycle, name, text);
  endfunction

  function bit [7:0] peek(addr_t address);
    if (data.exists(address)) return data[address];
    return fill_byte(address);
  endfunction

  function void add_fault(addr_t low, addr_t high, bit [1:0] resp, bit write);
    mem_fault fault = new;
    fault.low   = low;
    fault.high  = high;
    fault.resp  = resp;
    fault.write = write;
    faults.push_back(fault);
  endfunction

  function bit [1:0] fault_for(addr_t address, int len, bit write);
    addr_t last = address + 64 * (len + 1) - 1;
    foreach (faults[i]) begin
      if (!faults[i].used && faults[i].write == write && address <= faults[i].high &&
          last >= faults[i].low) begin
        faults[i].used = 1;
        return faults[i].resp;
      end
    end
    return 2'b00;
  endfunction

  function bit check_burst(string channel, addr_t address, int len, int size, int burst);
    bit ok = 1;
    if (size != 6) begin
      violation($sformatf("%s size %0d", channel, size));
      ok = 0;
    end
    if (burst != 1) begin
      violation($sformatf("%s burst type %0d", channel, burst));
      ok = 0;
    end
    if (address[5:0] != 0) begin
      violation($sformatf("%s address %h not beat aligned", channel, address));
      ok = 0;
    end
    if (len > 15) begin
      violation($sformatf("%s len %0d", channel, len));
      ok = 0;
    end
    if ((address & 40'hfff) + 64 * (len + 1) > 4096) begin
      violation($sformatf("%s at %h len %0d crosses 4 KB", channel, address, len));
      ok = 0;
    end
    return ok;
  endfunction

  function void reset();
    aw_queue.delete();
    b_queue.delete();
    reads.delete();
    r_current = null;
    writes_open = 0;
    reads_open = 0;
    reads_open_data = 0;
    write_error_given = 0;
    w_beat = 0;
  endfunction

  function void drive_idle();
    vif.awready <= 0;
    vif.wready <= 0;
    vif.bvalid <= 0;
    vif.bid <= 0;
    vif.bresp <= 0;
    vif.arready <= 0;
    vif.rvalid <= 0;
    vif.rid <= 0;
    vif.rdata <= 0;
    vif.rresp <= 0;
    vif.rlast <= 0;
  endfunction

  function bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        reset();
        drive_idle();
        continue;
      end
      sample ();
      drive();
    end
  endtask

  function void sample ();
    // Write address
    if (vif.awvalid && vif.awready) begin
      mem_burst burst = new;
      burst.id = vif.awid;
      burst.address = vif.awaddr;
      burst.len = vif.awlen;
      void'(check_burst("AW", vif.awaddr, vif.awlen, vif.awsize, vif.awburst));
      if (vif.awcache != 4'b0011 || vif.awprot != 0)
        violation($sformatf("AW cache %b prot %b", vif.awcache, vif.awprot));
      burst.resp = fault_for(burst.address, burst.len, 1);
      aw_log.push_back(burst.address);
      aw_cycle.push_back(cycle);
      aw_queue.push_back(burst);
      writes_open++;
      write_bursts++;
      if (writes_open > peak_writes) peak_writes = writes_open;
      if (writes_open > max_writes) violation($sformatf("%0d writes outstanding", writes_open));
    end

    // Write data, in address order
    if (vif.wvalid && vif.wready) begin
      if (aw_queue.size() == 0) begin
        violation("W beat before its address");
      end else begin
        mem_burst burst = aw_queue[0];
        addr_t base = burst.address + 64 * w_beat;
        if (vif.wlast != (w_beat == burst.len))
          violation($sformatf("wlast %0d on beat %0d of len %0d", vif.wlast, w_beat, burst.len));
        // The write path stops a job at its own error response, before the
        // drain starts
        if (vif.wstrb == 0 && !zero_beats_ok && !write_error_given)
          violation($sformatf("beat at %h with no strobes", base));
        for (int b = 63; b >= 0; b--) if (vif.wstrb[b]) burst.word = (base + b) & ~addr_t'(3);
        if (burst.resp == 2'b00) begin
          for (int b = 0; b < 64; b++) begin
            if (vif.wstrb[b]) begin
              data[base+b] = vif.wdata[8*b+:8];
              if (writes.exists(base + b)) writes[base+b]++;
              else writes[base+b] = 1;
              written_at[base+b] = cycle;
              burst.written.push_back(base + b);
            end
          end
        end
        if (w_beat == burst.len) begin
          burst.due = cycle +
              (throttle ? write_latency_max : $urandom_range(write_latency_max, write_latency_min));
          b_queue.push_back(burst);
          void'(aw_queue.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
    end

    // Write response
    if (vif.bvalid && vif.bready) begin
      mem_burst burst = b_queue.pop_front();
      writes_open--;
      foreach (burst.written[i]) acked[burst.written[i]] = 1;
      if (burst.resp != 2'b00) begin
        write_error_given = 1;
        // A SEM_SIGNAL error names its word, other bursts their address
        write_error_addr.push_back((burst.id == 4'd9) ? burst.word : burst.address);
        write_error_resp.push_back(burst.resp);
      end
    end

    // Read address
    if (vif.arvalid && vif.arready) begin
      mem_burst burst = new;
      burst.id = vif.arid;
      burst.address = vif.araddr;
      burst.len = vif.arlen;
      void'(check_burst("AR", vif.araddr, vif.arlen, vif.arsize, vif.arburst));
      burst.resp = fault_for(burst.address, burst.len, 0);
      burst.due  = cycle + $urandom_range(read_latency_max, read_latency_min);
      reads.push_back(burst);
      reads_open++;
      if (burst.id != 0) reads_open_data++;
      read_bursts++;
      if (reads_open > peak_reads) peak_reads = reads_open;
      if (reads_open > max_reads) violation($sformatf("%0d reads outstanding", reads_open));
      // One read slot is kept for ID 0
      if (reads_open_data > max_reads - 1)
        violation($sformatf("%0d reads outstanding on data IDs", reads_open_data));
    end

    if (vif.rvalid && !vif.rready) rready_run++;
    else rready_run = 0;
    if (rready_run > rready_run_max) rready_run_max = rready_run;

    // Read data
    if (vif.rvalid && vif.rready) begin
      if (r_current.resp != 2'b00 && r_current.beat == 0)
        read_error_addr.push_back(r_current.address);
      if (r_current.beat == r_current.len) begin
        foreach (reads[i]) begin
          if (reads[i] == r_current) begin
            reads.delete(i);
            break;
          end
        end
        reads_open--;
        if (r_current.id != 0) reads_open_data--;
        r_current = null;
      end else begin
        r_current.beat++;
        // Let another ID cut in between beats
        if (chance(30)) r_current = null;
      end
    end
  endfunction

  // The oldest burst of each ID is eligible once due, so IDs return in order
  // on their own and are mixed with each other.
  function mem_burst pick_read();
    mem_burst ready[$];
    bit [15:0] seen;
    foreach (reads[i]) begin
      if (!seen[reads[i].id]) begin
        seen[reads[i].id] = 1;
        if (reads[i].due <= cycle) ready.push_back(reads[i]);
      end
    end
    if (ready.size() == 0) return null;
    return ready[$urandom_range(ready.size()-1)];
  endfunction

  function void drive();
    bit w_slot;
    vif.awready <= chance(aw_ready_pct);
    w_slot = throttle ? (cycle % 4 != 0) : chance(w_ready_pct);
    vif.wready  <= w_slot;
    vif.arready <= chance(ar_ready_pct);

    // Write response
    if (!(vif.bvalid && !vif.bready)) begin
      mem_burst ready_burst = (b_queue.size() != 0) ? b_queue[0] : null;
      // With b_hold set, responses wait until that many are due and then
      // come back to back
      bit held = 0;
      if (b_hold > 0) begin
        int due = 0;
        foreach (b_queue[i]) if (b_queue[i].due <= cycle) due++;
        held = (due < b_hold) && (ready_burst != null) && (cycle - ready_burst.due < 200) &&
               !(vif.bvalid && vif.bready);
      end
      if (ready_burst != null && ready_burst.due <= cycle && !held && (throttle || chance(
              b_valid_pct
          ))) begin
        vif.bvalid <= 1;
        vif.bid <= ready_burst.id;
        vif.bresp <= ready_burst.resp;
      end else begin
        vif.bvalid <= 0;
      end
    end

    // Read data: keep a presented beat until taken
    if (!(vif.rvalid && !vif.rready)) begin
      if (r_current == null && chance(r_valid_pct)) r_current = pick_read();
      if (r_current != null && (throttle ? (cycle % 4 != 0) : chance(r_valid_pct))) begin
        addr_t base = r_current.address + 64 * r_current.beat;
        bit [511:0] line;
        for (int b = 0; b < 64; b++) line[8*b+:8] = peek(base + b);
        vif.rvalid <= 1;
        vif.rid <= r_current.id;
        vif.rdata <= line;
        vif.rresp <= r_current.resp;
        vif.rlast <= (r_current.beat == r_current.len);
      end else begin
        vif.rvalid <= 0;
      end
    end
  endfunction
endclass
