// AXI4 memory slave on m_axi

class tmx_read_record;
  bit [3:0] id;
  addr_t address;
  int len;
  longint cycle;
  longint done_cycle = -1;
endclass

class tmx_read_burst;
  tmx_read_record record;
  bit [3:0] id;
  addr_t address;
  int len;
  int beat;
  longint ready_cycle;
  bit failed;
endclass

class tmx_write_burst;
  bit [3:0] id;
  addr_t address;
  int len;
  int beat;
  bit [1:0] resp;
  line_index_t held_lines[$];
  line_t held_data[$];
  bit [63:0] held_strobes[$];
endclass

class tmx_write_beat;
  line_t data;
  bit [63:0] strobe;
  bit last;
endclass

class tmx_write_resp;
  bit [3:0] id;
  bit [1:0] resp;
  longint ready_cycle;
  // Beats held back until the response, when writes commit late
  line_index_t lines[$];
  line_t data[$];
  bit [63:0] strobes[$];
endclass


class tmx_axi_mem;
  virtual tmx_axi_if vif;
  virtual tmx_ctl_if ctl;
  tmx_mem mem;

  // Timing knobs
  int read_latency_min = 2;
  int read_latency_max = 40;
  int read_latency_fixed = -1;
  int write_latency_min = 0;
  int write_latency_max = 40;
  int write_latency_fixed = -1;
  int ar_ready_pct = 80;
  int aw_ready_pct = 80;
  int w_ready_pct = 80;
  int r_valid_pct = 80;
  int b_valid_pct = 80;
  bit throttle = 1'b0;
  bit reorder = 1'b1;
  bit interleave = 1'b1;
  int long_latency_pct = 3;
  // Added to every read of an ID, to slow one stream against the others
  int id_extra_latency[16];
  // Read data of these IDs is held back until the bit is cleared
  bit [15:0] hold_ids = '0;

  // Injected errors by line, with the response to give
  bit [1:0] read_errors[line_index_t];
  bit [1:0] write_errors[line_index_t];
  addr_t error_bursts[$];

  // Limits from the specification
  int max_reads = 16;
  int max_writes = 4;
  int max_len = 15;

  // All-low strobe beats are legal only in a drain
  bit drain_expected = 1'b0;
  int empty_beats;

  // Regions of stopped jobs. Once stop_cycle is set (by the test, or at the
  // first error response while stop_armed), an address first presented more
  // than stop_window cycles later, or a W beat with strobes set, must not
  // touch them. The window covers the report to tmx_cmd and its drain signal.
  addr_t stop_low[$];
  addr_t stop_high[$];
  string stop_label[$];
  bit stop_armed = 1'b0;
  longint stop_cycle = -1;
  int stop_window = 8;
  longint ar_valid_since;
  longint aw_valid_since;
  int late_reads;
  int late_writes;

  // Address ranges that no read may touch, with a label each
  addr_t watch_low[$];
  addr_t watch_high[$];
  string watch_label[$];

  // Bytes written since the last clear, to catch a second write
  bit once_check = 1'b1;
  bit written[addr_t];

  // Write burst addresses, for tests that count bursts
  addr_t aw_log[$];

  // Read bursts with their address cycle, kept only while logging is on
  bit log_reads = 1'b0;
  tmx_read_record ar_log[$];

  // Write data reaches memory only with its write response, so a read that
  // overtakes the response sees the old bytes
  bit commit_at_response = 1'b0;

  // Per-ID read activity: first address, last data beat, beats
  longint id_first_ar[16];
  longint id_last_r[16];
  longint id_beats[16];

  // Statistics
  int reads_seen;
  int writes_seen;
  int peak_reads;
  int peak_writes;
  longint read_beats;
  longint write_beats;
  longint first_ar_cycle;
  longint last_b_cycle;

  // Channel state
  tmx_read_burst reads[$];
  tmx_read_burst current_read;
  tmx_write_burst write_queue[$];
  tmx_write_beat beat_queue[$];
  tmx_write_resp responses[$];
  tmx_write_resp current_resp;
  int outstanding_writes;
  longint last_resp_cycle[16];
  longint last_read_cycle[16];

  // Cycles the presented read beat has waited for rready
  int r_wait;

  // Stability checks
  bit ar_pending;
  bit [66:0] ar_payload;
  bit aw_pending;
  bit [66:0] aw_payload;
  bit w_pending;
  bit [576:0] w_payload;

  // Next outputs
  bit next_arready;
  bit next_awready;
  bit next_wready;
  bit next_rvalid;
  bit [3:0] next_rid;
  line_t next_rdata;
  bit [1:0] next_rresp;
  bit next_rlast;
  bit next_bvalid;
  bit [3:0] next_bid;
  bit [1:0] next_bresp;

  function new(virtual tmx_axi_if axi_vif, virtual tmx_ctl_if ctl_vif, tmx_mem memory);
    vif = axi_vif;
    ctl = ctl_vif;
    mem = memory;
    clear_stats();
    flush();
  endfunction

  function void clear_stats();
    reads_seen = 0;
    writes_seen = 0;
    peak_reads = 0;
    peak_writes = 0;
    read_beats = 0;
    write_beats = 0;
    first_ar_cycle = -1;
    last_b_cycle = -1;
    empty_beats = 0;
    for (int i = 0; i < 16; i++) begin
      id_first_ar[i] = -1;
      id_last_r[i] = -1;
      id_beats[i] = 0;
    end
  endfunction

  // Drop every burst in flight, as a reset of the fabric does
  function void flush();
    reads.delete();
    current_read = null;
    write_queue.delete();
    beat_queue.delete();
    responses.delete();
    current_resp = null;
    outstanding_writes = 0;
    for (int i = 0; i < 16; i++) begin
      last_resp_cycle[i] = 0;
      last_read_cycle[i] = 0;
    end
    r_wait = 0;
    ar_pending = 1'b0;
    aw_pending = 1'b0;
    w_pending = 1'b0;
    next_arready = 1'b0;
    next_awready = 1'b0;
    next_wready = 1'b0;
    next_rvalid = 1'b0;
    next_rid = '0;
    next_rdata = '0;
    next_rresp = '0;
    next_rlast = 1'b0;
    next_bvalid = 1'b0;
    next_bid = '0;
    next_bresp = '0;
  endfunction

  function void set_mode_fixed();
    read_latency_fixed = 120;
    write_latency_fixed = 48;
    throttle = 1'b1;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    r_valid_pct = 100;
    b_valid_pct = 100;
    reorder = 1'b0;
    interleave = 1'b0;
    long_latency_pct = 0;
  endfunction

  function void set_mode_fast();
    read_latency_fixed = 1;
    write_latency_fixed = 0;
    throttle = 1'b0;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    r_valid_pct = 100;
    b_valid_pct = 100;
    reorder = 1'b0;
    interleave = 1'b0;
    long_latency_pct = 0;
  endfunction

  function void set_mode_random(int style);
    read_latency_fixed = -1;
    write_latency_fixed = -1;
    throttle = (style % 3 == 2);
    reorder = 1'b1;
    interleave = (style % 2 == 0);
    ar_ready_pct = 40 + $urandom_range(60);
    aw_ready_pct = 40 + $urandom_range(60);
    w_ready_pct = 40 + $urandom_range(60);
    r_valid_pct = 40 + $urandom_range(60);
    b_valid_pct = 40 + $urandom_range(60);
    read_latency_min = $urandom_range(20);
    read_latency_max = read_latency_min + $urandom_range(150);
    write_latency_min = $urandom_range(20);
    write_latency_max = write_latency_min + $urandom_range(100);
    long_latency_pct = 3;
  endfunction

  function bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function int pick_read_latency();
    if (read_latency_fixed >= 0) return read_latency_fixed;
    if (chance(long_latency_pct)) return 200 + $urandom_range(300);
    return $urandom_range(read_latency_max, read_latency_min);
  endfunction

  function int pick_write_latency();
    if (write_latency_fixed >= 0) return write_latency_fixed;
    if (chance(long_latency_pct)) return 150 + $urandom_range(200);
    return $urandom_range(write_latency_max, write_latency_min);
  endfunction

  function void fail(string message);
    tmx_report::error($sformatf("axi slave: %s", message));
  endfunction

  // Address checks seen from the slave side
  function void check_address(string channel, bit [3:0] id, addr_t address, bit [7:0] len,
                              bit [2:0] size, bit [1:0] burst, bit [3:0] cache, bit [2:0] prot);
    addr_t last;
    if (address[5:0] != 0)
      fail($sformatf("%s id %0d addr %h is not 64-byte aligned", channel, id, address));
    if (cache != 4'b0011 || prot != 3'b000)
      fail($sformatf("%s id %0d addr %h cache %b prot %b", channel, id, address, cache, prot));
    if (channel == "AR" && id > 4) fail($sformatf("AR id %0d is not a read stream", id));
    if (channel == "AW" && id != 8 && id != 9)
      fail($sformatf("AW id %0d is not a write stream", id));
    if (len > max_len)
      fail($sformatf("%s id %0d addr %h len %0d above %0d", channel, id, address, len, max_len));
    if (size != 3'd6)
      fail($sformatf("%s id %0d addr %h size %0d is not 64 bytes", channel, id, address, size));
    if (burst != 2'b01)
      fail($sformatf("%s id %0d addr %h burst %0d is not INCR", channel, id, address, burst));
    last = {address[39:6], 6'd0} + addr_t'(64 * (int'(len) + 1)) - 1;
    if (last[39:12] != address[39:12])
      fail($sformatf("%s id %0d addr %h len %0d crosses 4 KB", channel, id, address, len));
  endfunction

  // The fabric resets at the rising edge that samples rst_n, so that a
  // reset between a falling and a rising edge drops the bursts as well
  task run();
    forever begin
      @(negedge vif.clk);
      if (!ctl.rst_n) flush();
      else sample ();
      @(posedge vif.clk);
      if (!ctl.rst_n) flush();
      #1;
      drive();
    end
  endtask

  function void drive();
    vif.arready = next_arready;
    vif.awready = next_awready;
    vif.wready = next_wready;
    vif.rvalid = next_rvalid;
    vif.rid = next_rid;
    vif.rdata = next_rdata;
    vif.rresp = next_rresp;
    vif.rlast = next_rlast;
    vif.bvalid = next_bvalid;
    vif.bid = next_bid;
    vif.bresp = next_bresp;
  endfunction

  // Handshakes seen here happen at the next rising edge
  function void sample ();
    longint now = ctl.cycle + 1;

    // Read address
    if (ar_pending) begin
      if (!vif.arvalid) fail("arvalid dropped before arready");
      else if ({vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arcache, vif.arprot}
               != ar_payload)
        fail($sformatf("AR payload changed while waiting (addr %h)", vif.araddr));
    end
    if (vif.arvalid && !ar_pending) ar_valid_since = now;
    ar_pending = vif.arvalid && !vif.arready;
    ar_payload = {
      vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arcache, vif.arprot
    };
    if (vif.arvalid && vif.arready) accept_read(now);

    // Read data. The block may hold a beat back for one cycle only.
    if (vif.rvalid && !vif.rready) begin
      r_wait++;
    end else begin
      if (r_wait >= 2 && current_read != null)
        fail($sformatf(
             "rready low for %0d cycles on id %0d beat %h (burst %h)",
             r_wait,
             current_read.id,
             {current_read.address[39:6], 6'd0} + addr_t'(64 * current_read.beat),
             current_read.address
             ));
      r_wait = 0;
    end
    if (vif.rvalid && vif.rready) begin
      if (vif.rresp != 2'b00 && stop_armed && stop_cycle < 0) stop_cycle = now;
      read_beats++;
      id_beats[vif.rid]++;
      id_last_r[vif.rid] = now;
      current_read.beat++;
      if (current_read.beat > current_read.len) begin
        if (current_read.record != null) current_read.record.done_cycle = now;
        foreach (reads[i]) begin
          if (reads[i] == current_read) begin
            reads.delete(i);
            break;
          end
        end
        current_read = null;
      end
      next_rvalid = 1'b0;
    end else if (vif.rvalid) begin
      next_rvalid = 1'b1;
    end

    // Write address
    if (aw_pending) begin
      if (!vif.awvalid) fail("awvalid dropped before awready");
      else if ({vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awcache, vif.awprot}
               != aw_payload)
        fail($sformatf("AW payload changed while waiting (addr %h)", vif.awaddr));
    end
    if (vif.awvalid && !aw_pending) aw_valid_since = now;
    aw_pending = vif.awvalid && !vif.awready;
    aw_payload = {
      vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awcache, vif.awprot
    };
    if (vif.awvalid && vif.awready) accept_write(now);

    // Write data
    if (w_pending) begin
      if (!vif.wvalid) fail("wvalid dropped before wready");
      else if ({vif.wdata, vif.wstrb, vif.wlast} != w_payload)
        fail("W payload changed while waiting");
    end
    w_pending = vif.wvalid && !vif.wready;
    w_payload = {vif.wdata, vif.wstrb, vif.wlast};
    if (vif.wvalid && vif.wready) begin
      tmx_write_beat beat = new();
      if (write_queue.size() == 0 && !(vif.awvalid && vif.awready))
        fail("W beat sent before its burst address");
      beat.data   = vif.wdata;
      beat.strobe = vif.wstrb;
      beat.last   = vif.wlast;
      beat_queue.push_back(beat);
      write_beats++;
    end
    merge_writes(now);

    // Write response
    if (vif.bvalid && vif.bready) begin
      if (vif.bresp != 2'b00 && stop_armed && stop_cycle < 0) stop_cycle = now;
      outstanding_writes--;
      if (current_resp != null)
        foreach (current_resp.lines[i])
        mem.write_line(current_resp.lines[i], current_resp.data[i], current_resp.strobes[i]);
      current_resp = null;
      next_bvalid  = 1'b0;
      last_b_cycle = now;
    end

    choose_outputs(now);
  endfunction

  function void accept_read(longint now);
    tmx_read_burst burst = new();
    int others = 0;
    check_address("AR", vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arcache,
                  vif.arprot);
    foreach (watch_low[i]) begin
      addr_t last = vif.araddr + addr_t'(64 * (int'(vif.arlen) + 1)) - 1;
      if (vif.araddr <= watch_high[i] && last >= watch_low[i])
        fail($sformatf("read %h len %0d touches %s", vif.araddr, vif.arlen, watch_label[i]));
    end
    if (stopped(vif.araddr, 64 * (int'(vif.arlen) + 1), ar_valid_since, "read")) late_reads++;
    burst.id = vif.arid;
    burst.address = vif.araddr;
    burst.len = int'(vif.arlen);
    burst.beat = 0;
    burst.failed = 1'b0;
    burst.ready_cycle = now + pick_read_latency() + id_extra_latency[vif.arid];
    // Keep each ID in order
    if (burst.ready_cycle < last_read_cycle[burst.id])
      burst.ready_cycle = last_read_cycle[burst.id];
    last_read_cycle[burst.id] = burst.ready_cycle;
    reads.push_back(burst);
    reads_seen++;
    if (first_ar_cycle < 0) first_ar_cycle = now;
    if (id_first_ar[burst.id] < 0) id_first_ar[burst.id] = now;
    if (log_reads) begin
      tmx_read_record record = new();
      record.id = burst.id;
      record.address = burst.address;
      record.len = burst.len;
      record.cycle = now;
      ar_log.push_back(record);
      burst.record = record;
    end
    if (reads.size() > peak_reads) peak_reads = reads.size();
    if (reads.size() > max_reads)
      fail($sformatf("%0d reads outstanding, limit %0d", reads.size(), max_reads));
    // One slot stays free for descriptor fetches
    foreach (reads[i]) if (reads[i].id != 0) others++;
    if (others > max_reads - 1)
      fail($sformatf("%0d operand reads outstanding, limit %0d", others, max_reads - 1));
  endfunction

  function void accept_write(longint now);
    tmx_write_burst burst = new();
    check_address("AW", vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awcache,
                  vif.awprot);
    if (stopped(vif.awaddr, 64 * (int'(vif.awlen) + 1), aw_valid_since, "write")) late_writes++;
    burst.id = vif.awid;
    burst.address = vif.awaddr;
    burst.len = int'(vif.awlen);
    burst.beat = 0;
    burst.resp = 2'b00;
    aw_log.push_back(vif.awaddr);
    write_queue.push_back(burst);
    outstanding_writes++;
    writes_seen++;
    if (outstanding_writes > peak_writes) peak_writes = outstanding_writes;
    if (outstanding_writes > max_writes)
      fail($sformatf("%0d writes outstanding, limit %0d", outstanding_writes, max_writes));
  endfunction

  // Apply W beats to the oldest burst that still wants data
  function void merge_writes(longint now);
    while (beat_queue.size() > 0 && write_queue.size() > 0) begin
      tmx_write_burst burst = write_queue[0];
      tmx_write_beat beat = beat_queue.pop_front();
      addr_t beat_address = {burst.address[39:6], 6'd0} + addr_t'(64 * burst.beat);
      bit [63:0] below = '0;
      bit is_last = (burst.beat == burst.len);
      if (burst.beat == 0) begin
        for (int b = 0; b < 64; b++) below[b] = (b < int'(burst.address[5:0]));
        if ((beat.strobe & below) != 0)
          fail($sformatf(
               "W strobes below the start address %h (wstrb %h)", burst.address, beat.strobe));
      end
      if (beat.last != is_last)
        fail($sformatf(
             "WLAST %0b on beat %0d of burst %h len %0d",
             beat.last,
             burst.beat,
             burst.address,
             burst.len
             ));
      if (beat.strobe != 0 && stopped(beat_address, 64, now, "W beat")) late_writes++;
      if (beat.strobe == 0) begin
        empty_beats++;
        if (!drain_expected)
          fail($sformatf(
               "all-low strobes outside a drain (burst %h beat %0d)", burst.address, burst.beat));
      end
      if (once_check) begin
        for (int b = 0; b < 64; b++) begin
          if (!beat.strobe[b]) continue;
          if (written.exists(beat_address + addr_t'(b)))
            fail($sformatf("byte %h written twice", beat_address + addr_t'(b)));
          written[beat_address+addr_t'(b)] = 1'b1;
        end
      end
      if (write_errors.exists(beat_address[39:6])) begin
        burst.resp = write_errors[beat_address[39:6]];
      end else if (commit_at_response) begin
        burst.held_lines.push_back(beat_address[39:6]);
        burst.held_data.push_back(beat.data);
        burst.held_strobes.push_back(beat.strobe);
      end else begin
        mem.write_line(beat_address[39:6], beat.data, beat.strobe);
      end
      burst.beat++;
      if (is_last) begin
        tmx_write_resp resp = new();
        void'(write_queue.pop_front());
        resp.lines = burst.held_lines;
        resp.data = burst.held_data;
        resp.strobes = burst.held_strobes;
        resp.id = burst.id;
        resp.resp = burst.resp;
        resp.ready_cycle = now + pick_write_latency();
        if (resp.ready_cycle < last_resp_cycle[resp.id])
          resp.ready_cycle = last_resp_cycle[resp.id];
        last_resp_cycle[resp.id] = resp.ready_cycle;
        if (burst.resp != 2'b00) error_bursts.push_back(burst.address);
        responses.push_back(resp);
      end
    end
  endfunction

  function void choose_outputs(longint now);
    // Address and write data readiness
    next_arready = chance(ar_ready_pct);
    next_awready = chance(aw_ready_pct);
    next_wready  = chance(w_ready_pct);
    if (throttle && ((now + 1) % 4 == 3)) next_wready = 1'b0;

    // Read data: hold a beat until taken, else pick the next one. Beats of
    // different IDs may interleave, each ID stays in order.
    if (!next_rvalid) begin
      if (current_read == null || (interleave && chance(25))) begin
        int candidates[$];
        bit [15:0] seen = '0;
        foreach (reads[i]) begin
          if (!seen[reads[i].id]) begin
            seen[reads[i].id] = 1'b1;
            if (reads[i].ready_cycle <= now + 1 && !hold_ids[reads[i].id]) candidates.push_back(i);
          end
        end
        if (candidates.size() > 0) begin
          int pick = reorder ? candidates[$urandom_range(candidates.size()-1)] : candidates[0];
          current_read = reads[pick];
        end
      end
      if (current_read != null && chance(r_valid_pct) && !(throttle && ((now + 1) % 4 == 3))) begin
        addr_t beat_address = {current_read.address[39:6], 6'd0} + addr_t'(64 * current_read.beat);
        next_rvalid = 1'b1;
        next_rid = current_read.id;
        next_rdata = mem.read_line(beat_address[39:6]);
        next_rlast = (current_read.beat == current_read.len);
        next_rresp = 2'b00;
        if (read_errors.exists(beat_address[39:6])) begin
          next_rresp = read_errors[beat_address[39:6]];
          if (!current_read.failed) error_bursts.push_back(current_read.address);
          current_read.failed = 1'b1;
        end
      end
    end

    // Write response, oldest ready first
    if (!next_bvalid && current_resp == null) begin
      foreach (responses[i]) begin
        if (responses[i].ready_cycle <= now + 1) begin
          current_resp = responses[i];
          responses.delete(i);
          break;
        end
      end
    end
    if (!next_bvalid && current_resp != null && chance(b_valid_pct)) begin
      next_bvalid = 1'b1;
      next_bid = current_resp.id;
      next_bresp = current_resp.resp;
    end
  endfunction

  function bit stopped(addr_t address, int bytes, longint since, string what);
    addr_t last = address + addr_t'(bytes) - 1;
    if (stop_cycle < 0 || since <= stop_cycle + stop_window) return 1'b0;
    foreach (stop_low[i]) begin
      if (address <= stop_high[i] && last >= stop_low[i]) begin
        fail($sformatf(
             "%s %h at cycle %0d touches %s, %0d cycles after the stop at %0d",
             what,
             address,
             since,
             stop_label[i],
             since - stop_cycle,
             stop_cycle
             ));
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void stop_region(addr_t low, longint unsigned bytes, string label);
    if (bytes == 0) return;
    stop_low.push_back(low);
    stop_high.push_back(low + addr_t'(bytes) - 1);
    stop_label.push_back(label);
  endfunction

  function void stop_clear();
    stop_low.delete();
    stop_high.delete();
    stop_label.delete();
    stop_armed = 1'b0;
    stop_cycle = -1;
  endfunction

  function void watch(addr_t low, longint unsigned bytes, string label);
    watch_low.push_back(low);
    watch_high.push_back(low + addr_t'(bytes) - 1);
    watch_label.push_back(label);
  endfunction

  function void unwatch();
    watch_low.delete();
    watch_high.delete();
    watch_label.delete();
  endfunction

  function int reads_in_flight();
    return reads.size();
  endfunction

  function int writes_in_flight();
    return outstanding_writes;
  endfunction
endclass
