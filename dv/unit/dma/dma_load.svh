// Load side of the DMA bench and its line model

// Load kinds as the load command encodes them
localparam int KIND_A = 0;
localparam int KIND_B = 1;
localparam int KIND_PARAM = 2;
localparam int KIND_PRIOR = 3;
localparam int KIND_SCALE_A = 4;
localparam int KIND_SCALE_B = 5;
localparam int KIND_INDEX = 6;

class ld_load;
  int seq;
  bit [3:0] job;
  int kind;
  bit [3:0] flags;
  int cmd_order;
  bit half;
  addr_t address;
  int rows;
  int bytes;
  int unsigned stride;
  bit written[int];
  int groups;
  int records;
  bit done;
  longint stop_cycle = -1;
  dma_ref_load ref_load;

  // im2col geometry of an LF_CONV load, in the units of the load command
  bit conv;
  int cv_b, cv_oy, cv_ox, cv_r, cv_s, cv_c0;
  int cv_oh, cv_ow, cv_ih, cv_iw, cv_ks, cv_sy, cv_sx, cv_dy, cv_dx, cv_pt, cv_pl;
  int cv_pix, cv_cbytes, cv_tbytes;
  addr_t cv_img;
  bit cv_beats[addr_t];

  // Planes of a plain load: row i starts at address + (i / pl_rows) *
  // pl_stride + (i % pl_rows) * stride, and pl_rows 0 is one plane
  int pl_rows;
  addr_t pl_stride;

  // Transposed B scales (b_kn layout): rows are the K blocks of the chunk
  // and bytes the columns, the scale of K block j and column n at address +
  // j * stride + n
  bit tr_scale;

  // Transposed B load: source rows run along K, tr_k of them, each holding
  // tr_cols columns of 4, 8 or 16 bits (width code 0, 1, 2). The destination
  // rows are the columns and its lines the K slices.
  bit trans;
  int tr_width, tr_k, tr_cols;

  function int tr_col_bytes();
    return (tr_width == 0) ? (tr_cols + 1) / 2 : tr_cols * (tr_width == 1 ? 1 : 2);
  endfunction

  function int tr_elems();
    return (tr_width == 0) ? 64 : (tr_width == 1 ? 32 : 16);
  endfunction


  function addr_t row_address(int row);
    if (pl_rows > 0)
      return address + addr_t'(row / pl_rows) * pl_stride + addr_t'(row % pl_rows) * stride;
    return address + addr_t'(row) * stride;
  endfunction

  // Byte of a destination row, from the CONV definition of the interface
  // specification. Row m is the output pixel m places after the first, and
  // byte d is byte (start + d) mod TBYTES of tap (start + d) div TBYTES,
  // where the chunk starts at byte C0 of tap (R, S). Padded pixels and the
  // channel tail read nothing.
  function bit source(int row, int offset, output addr_t at);
    longint pixel, image, oy, ox, position, tap, tap_byte, r, s, iy, ix;
    at = 0;
    if (offset >= bytes) return 0;
    if (!conv) begin
      at = row_address(row) + addr_t'(offset);
      return 1;
    end
    pixel = (longint'(cv_b) * cv_oh + cv_oy) * cv_ow + cv_ox + row;
    image = pixel / (longint'(cv_oh) * cv_ow);
    oy = (pixel / cv_ow) % cv_oh;
    ox = pixel % cv_ow;
    position = longint'(cv_r * cv_ks + cv_s) * cv_tbytes + cv_c0 + offset;
    tap = position / cv_tbytes;
    tap_byte = position % cv_tbytes;
    r = tap / cv_ks;
    s = tap % cv_ks;
    iy = oy * cv_sy + r * cv_dy - cv_pt;
    ix = ox * cv_sx + s * cv_dx - cv_pl;
    if (iy < 0 || iy >= cv_ih || ix < 0 || ix >= cv_iw || tap_byte >= cv_cbytes) return 0;
    at = address + addr_t'(image) * cv_img + addr_t'(iy) * stride + addr_t'(ix * cv_pix + tap_byte);
    return 1;
  endfunction

  // Beats that hold a source byte, the only ones an im2col load may read
  function void mark_conv_beats();
    addr_t at;
    for (int r = 0; r < rows; r++)
    for (int d = 0; d < bytes; d++) if (source(r, d, at)) cv_beats[at>>6] = 1;
  endfunction

  function int lines();
    return (bytes + 31) / 32;
  endfunction

  function bit is_scale();
    return kind == KIND_SCALE_A || kind == KIND_SCALE_B;
  endfunction

  function bit is_index();
    return kind == KIND_INDEX;
  endfunction

  function bit rows_written(int first, int last);
    for (int r = first; r <= last; r++)
    for (int l = 0; l < lines(); l++) if (!written.exists(r * 64 + l)) return 0;
    return 1;
  endfunction
endclass

class dma_load;
  virtual tb_dma_if vif;
  dma_mem mem;
  dma_store store;
  int lanes;
  int blk_w;
  int slice_w;

  ld_load loads[$];
  dma_ref reference;
  int cmd_index;
  ld_load active[4];
  ld_load active_param[2];
  ld_load active_scale[4];
  ld_load active_prior;
  ld_load active_index[2];
  int slices;
  int sslices;
  int idx_line_w;

  // Descriptor reads
  addr_t dsc_queue[$];
  addr_t dsc_sent[$];
  int dsc_index;
  int dsc_done;

  // Knobs
  int ld_valid_pct = 60;
  int spw_ready_pct = 70;
  // With a period set, the A ports are refused for one cycle in every period,
  // as a compute read of the A banks on an A-load step does, and every other
  // port is always ready
  int compute_period = 0;
  int ssw_ready_pct = 70;
  int isw_ready_pct = 70;
  int isw_refusals;
  int pc_ready_pct = 70;
  int dsc_valid_pct = 20;

  bit trace;
  int late_reads;
  int late_lines;
  int late_line_limit = 16;
  int errors;
  int lines_seen;
  longint first_cmd_cycle = -1;
  longint first_line_cycle = -1;
  longint last_line_cycle;
  int reports;
  longint cycle;

  function new(virtual tb_dma_if vif, dma_mem mem, dma_store store, int lanes, int blk_w,
               int slice_w);
    this.vif = vif;
    this.mem = mem;
    this.store = store;
    this.lanes = lanes;
    this.blk_w = blk_w;
    this.slice_w = slice_w;
  endfunction

  function void fail(string text);
    errors++;
    store.errors++;
    $display("[%0d] load: ERROR %s", cycle, text);
  endfunction

  function bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function ld_load add_load(int seq, int kind, bit half, addr_t address, int rows, int bytes,
                            int unsigned stride);
    ld_load load = new;
    load.seq = seq;
    load.job = seq[3:0];
    load.kind = kind;
    load.half = half;
    load.address = address;
    load.rows = rows;
    load.bytes = bytes;
    load.stride = stride;
    loads.push_back(load);
    if (seq >= store.next_seq) store.next_seq = seq + 1;
    return load;
  endfunction

  function void mark_stops(int first_seq, longint at);
    foreach (loads[i])
    if (loads[i].seq >= first_seq && !loads[i].done && loads[i].stop_cycle < 0)
      loads[i].stop_cycle = at;
  endfunction

  // Stopped for longer than the given number of cycles
  function bit stopped_for(ld_load load, int slack);
    return store.job_stopped(load.seq) && load.stop_cycle >= 0 &&
        store.cycle > load.stop_cycle + slack;
  endfunction

  function bit in_load(ld_load load, addr_t beat);
    return reference.beat_allowed(load.ref_load, beat);
  endfunction

  function bit pending(int seq);
    foreach (loads[i]) if (loads[i].seq == seq && !loads[i].done) return 1;
    return 0;
  endfunction

  function bit all_done();
    foreach (loads[i]) if (!loads[i].done && !store.job_stopped(loads[i].seq)) return 0;
    return dsc_done == dsc_queue.size();
  endfunction

  // Expected lines, records and readable beats come from the reference
  // checker, which models the load commands from their specification
  function int scale_groups(ld_load load);
    if (load.is_index()) return (load.rows + lanes - 1) / lanes;
    if (load.tr_scale) return (load.bytes + lanes - 1) / lanes;
    return (load.rows + lanes - 1) / lanes;
  endfunction

  // Reads may touch only the beats that hold bytes of a load or descriptor
  function bit reference_beat(addr_t beat);
    foreach (loads[i]) if (reference.beat_allowed(loads[i].ref_load, beat)) return 1;
    foreach (dsc_queue[i]) if (dsc_queue[i][39:6] == beat[39:6]) return 1;
    return 0;
  endfunction

  function void reference_done(ld_load load, int first, int last);
    string text;
    if (load == null) return;
    text = reference.missing_rows(load.ref_load, first, last);
    if (text != "") fail({"reference: reported with ", text});
  endfunction

  function bit [511:0] command(ld_load load);
    bit [511:0] value = 0;
    value[3:0] = load.job;
    value[4+:3] = 3'(load.kind);
    value[7] = load.half;
    value[8+:40] = load.address;
    value[48+:10] = 10'(load.rows);
    value[58+:12] = 12'(load.bytes);
    value[70+:32] = load.stride;
    value[102+:4] = 4'(load.flags);
    if (load.trans) begin
      value[48+:10] = 10'(load.tr_k);
      value[58+:12] = 12'(load.tr_col_bytes());
      value[264+:18] = 18'(load.tr_width);
      value[282+:18] = 18'(load.tr_cols);
    end
    if (load.tr_scale) begin
      value[264+:18] = load.flags[1] ? 18'd0 : 18'd1;
      value[282+:18] = 18'(load.bytes);
    end
    if (load.pl_rows > 0) begin
      value[114+:10] = 10'(load.pl_rows);
      value[318+:40] = load.pl_stride;
    end
    if (load.conv) begin
      value[106+:8] = 8'(load.cv_b);
      value[114+:16] = 16'(load.cv_oy);
      value[130+:16] = 16'(load.cv_ox);
      value[146+:4] = 4'(load.cv_r);
      value[150+:4] = 4'(load.cv_s);
      value[154+:18] = 18'(load.cv_c0);
      value[172+:16] = 16'(load.cv_oh);
      value[188+:16] = 16'(load.cv_ow);
      value[204+:16] = 16'(load.cv_ih);
      value[220+:16] = 16'(load.cv_iw);
      value[236+:4] = 4'(load.cv_ks);
      value[240+:4] = 4'(load.cv_sy);
      value[244+:4] = 4'(load.cv_sx);
      value[248+:4] = 4'(load.cv_dy);
      value[252+:4] = 4'(load.cv_dx);
      value[256+:4] = 4'(load.cv_pt);
      value[260+:4] = 4'(load.cv_pl);
      value[264+:18] = 18'(load.cv_pix);
      value[282+:18] = 18'(load.cv_cbytes);
      value[300+:18] = 18'(load.cv_tbytes);
      value[318+:40] = load.cv_img;
    end
    return value;
  endfunction

  function int target(ld_load load);
    return (load.kind == 2) ? 4 + load.half : 2 * load.half + load.kind;
  endfunction

  function bit target_free(ld_load load);
    if (load.kind == KIND_PARAM) return active_param[load.half] == null;
    if (load.kind == KIND_PRIOR) return active_prior == null;
    if (load.is_index()) return active_index[load.half] == null;
    if (load.is_scale()) return active_scale[2*load.half+load.kind-KIND_SCALE_A] == null;
    return active[target(load)] == null;
  endfunction

  function void set_active(ld_load load, ld_load value);
    if (load.kind == KIND_PARAM) active_param[load.half] = value;
    else if (load.kind == KIND_PRIOR) active_prior = value;
    else if (load.is_index()) active_index[load.half] = value;
    else if (load.is_scale()) active_scale[2*load.half+load.kind-KIND_SCALE_A] = value;
    else active[target(load)] = value;
  endfunction

  function void drive_idle();
    vif.ld_valid <= 0;
    vif.ld_cmd <= 0;
    vif.spw_ready <= 0;
    vif.ssw_ready <= 0;
    vif.isw_ready <= 0;
    vif.pc_ready <= 0;
    vif.dsc_valid <= 0;
    vif.dsc_addr <= 0;
  endfunction

  function void abandon();
    foreach (loads[i]) if (!loads[i].done) loads[i].done = 1;
    for (int t = 0; t < 4; t++) active[t] = null;
    active_param[0] = null;
    active_param[1] = null;
    for (int t = 0; t < 4; t++) active_scale[t] = null;
    active_prior = null;
    active_index[0] = null;
    active_index[1] = null;
    cmd_index = loads.size();
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        if (vif.ld_valid && vif.ld_ready) fail("load command taken in reset");
        if (vif.dsc_valid && vif.dsc_ready) fail("descriptor request taken in reset");
        drive_idle();
        if (cmd_index < loads.size() && target_free(loads[cmd_index])) begin
          vif.ld_valid <= 1;
          vif.ld_cmd   <= command(loads[cmd_index]);
        end
        continue;
      end
      sample ();
      drive();
    end
  endtask

  // Reports of a stopped job stop with its lines
  function void check_report(ld_load load, string kind);
    if (load != null && stopped_for(load, late_line_limit))
      fail($sformatf("%s report for stopped job %0d late in the drain", kind, load.job));
  endfunction

  function void complete(ld_load load);
    if (trace)
      $display(
          "[%0d] load job %0d kind %0d half %0d complete", cycle, load.job, load.kind, load.half
      );
    load.done = 1;
    set_active(load, null);
  endfunction

  function void sample ();
    if (vif.flush) begin
      abandon();
      vif.ld_valid <= 0;
      return;
    end

    // Once the drain starts, a stopped job issues no new read and its data
    // is dropped. One address already presented may still be taken.
    if (vif.arvalid && vif.arready && store.draining) begin
      foreach (loads[i]) begin
        if (stopped_for(loads[i], 1) && in_load(loads[i], vif.araddr)) begin
          late_reads++;
          if (late_reads > store.stop_events)
            fail($sformatf(
                 "read at %h for stopped job %0d after the drain began", vif.araddr, loads[i].job));
          break;
        end
      end
    end

    // Every read beat holds bytes of a load or of a descriptor
    if (vif.arvalid && vif.arready) begin
      for (int k = 0; k <= vif.arlen; k++) begin
        addr_t beat = vif.araddr + addr_t'(64 * k);
        if (!reference_beat(beat))
          fail($sformatf("reference: read of beat %h holds no byte of a load", beat));
      end
    end

    if (vif.ld_valid && vif.ld_ready && cmd_index < loads.size()) begin
      if (trace)
        $display(
            "[%0d] load job %0d kind %0d half %0d at %h, %0d rows of %0d, stride %0d",
            cycle,
            loads[cmd_index].job,
            loads[cmd_index].kind,
            loads[cmd_index].half,
            loads[cmd_index].address,
            loads[cmd_index].rows,
            loads[cmd_index].bytes,
            loads[cmd_index].stride
        );
      if (first_cmd_cycle < 0) first_cmd_cycle = cycle;
      loads[cmd_index].cmd_order = cmd_index;
      loads[cmd_index].ref_load = reference.take_command(vif.ld_cmd);
      set_active(loads[cmd_index], loads[cmd_index]);
      cmd_index++;
    end

    // Scratchpad lines, A on ports 0 and 1 and B on ports 2 and 3
    for (int p = 0; p < 4; p++) begin
      if (vif.spw_valid[p] && vif.spw_ready[p]) begin
        int row = (vif.spw_row >> (p * blk_w)) & ((1 << blk_w) - 1);
        int slice = (vif.spw_slice >> (p * slice_w)) & ((1 << slice_w) - 1);
        bit [255:0] data = vif.spw_data[256*p+:256];
        ld_load load = active[2*vif.spw_half[p]+vif.spw_opb[p]];
        lines_seen++;
        if (first_line_cycle < 0) first_line_cycle = cycle;
        last_line_cycle = cycle;
        if (load == null) begin
          fail($sformatf(
               "line half %0d opb %0d row %0d slice %0d with no load",
               vif.spw_half[p],
               vif.spw_opb[p],
               row,
               slice
               ));
        end else if (row >= load.rows || slice >= load.lines()) begin
          fail($sformatf(
               "job %0d line row %0d slice %0d outside %0d rows of %0d bytes",
               load.job,
               row,
               slice,
               load.rows,
               load.bytes
               ));
        end else if (load.written.exists(row * 64 + slice)) begin
          fail($sformatf("job %0d line row %0d slice %0d written twice", load.job, row, slice));
        end else begin
          string text = reference.check_line(load.ref_load, row, slice, data);
          if (text != "")
            fail($sformatf("job %0d kind %0d, reference: %s", load.job, load.kind, text));
          load.written[row*64+slice] = 1;
          if (stopped_for(load, late_line_limit)) begin
            late_lines++;
            if (late_lines == 1)
              fail($sformatf("line of stopped job %0d written late in the drain", load.job));
          end
        end
      end
    end

    // A row groups, in order
    if (vif.agrp_valid) begin
      ld_load load = active[2*vif.agrp_half];
      reports++;
      check_report(load, "A group");
      if (load == null) begin
        fail($sformatf("A group report for idle half %0d", vif.agrp_half));
      end else begin
        int first = load.groups * lanes;
        int last = first + lanes - 1;
        if (last >= load.rows) last = load.rows - 1;
        if (first >= load.rows) fail($sformatf("job %0d: too many A group reports", load.job));
        else if (!load.rows_written(first, last))
          fail($sformatf("job %0d: A rows %0d..%0d reported before written", load.job, first, last
               ));
        reference_done(load, first, last);
        load.groups++;
        if (load.groups * lanes >= load.rows) complete(load);
      end
    end

    if (vif.bdone_valid) begin
      ld_load load = active[2*vif.bdone_half+1];
      reports++;
      check_report(load, "B done");
      if (load == null) fail($sformatf("B done for idle half %0d", vif.bdone_half));
      else if (!load.rows_written(0, load.rows - 1))
        fail($sformatf("job %0d: B reported before all lines were written", load.job));
      else complete(load);
      reference_done(load, 0, 32'h7FFF_FFFF);
    end

    // Parameter records, then their done
    if (vif.prm_valid) begin
      ld_load load = active_param[vif.prm_par];
      if (load == null) begin
        fail($sformatf("parameter record for idle parity %0d", vif.prm_par));
      end else begin
        int column = int'(vif.prm_col) & ((1 << blk_w) - 1);
        string text = reference.check_line(load.ref_load, column, 0, 256'(vif.prm_data));
        if (text != "") fail($sformatf("job %0d parameters, reference: %s", load.job, text));
        if (column != load.records)
          fail($sformatf("parameter column %0d, expected %0d", column, load.records));
        load.records++;
      end
    end
    if (vif.pdone_valid) begin
      ld_load load = active_param[vif.pdone_par];
      reports++;
      check_report(load, "parameter done");
      if (load == null) fail($sformatf("parameter done for idle parity %0d", vif.pdone_par));
      else if (load.records != load.bytes / 16)
        fail($sformatf("parameter done after %0d of %0d records", load.records, load.bytes / 16));
      else complete(load);
      reference_done(load, 0, 32'h7FFF_FFFF);
    end

    // Scale store lines
    if (vif.ssw_valid && vif.ssw_ready) begin
      ld_load load = active_scale[2*vif.ssw_half+vif.ssw_op];
      int group = vif.ssw_grp;
      int slice = int'(vif.ssw_slice) & ((1 << slice_w) - 1);
      lines_seen++;
      last_line_cycle = cycle;
      if (load == null) begin
        fail($sformatf(
             "scale line half %0d op %0d group %0d slice %0d with no load",
             vif.ssw_half,
             vif.ssw_op,
             group,
             slice
             ));
      end else if (group >= scale_groups(load) || slice >= slices) begin
        fail($sformatf(
             "job %0d scale line group %0d slice %0d outside %0d rows",
             load.job,
             group,
             slice,
             load.rows
             ));
      end else if (load.written.exists(group * 64 + slice)) begin
        fail($sformatf(
             "job %0d scale line group %0d slice %0d written twice", load.job, group, slice));
      end else begin
        bit [255:0] got = 0;
        string text;
        for (int b = 0; b < 2 * lanes; b++) got[8*b+:8] = vif.ssw_data[8*b+:8];
        text = reference.check_line(load.ref_load, group, slice, got);
        if (text != "")
          fail($sformatf("job %0d kind %0d scale line, reference: %s", load.job, load.kind, text));
        load.written[group*64+slice] = 1;
        if (stopped_for(load, late_line_limit)) begin
          late_lines++;
          if (late_lines == 1)
            fail($sformatf("scale line of stopped job %0d written late in the drain", load.job));
        end
      end
    end
    // Index store lines, each checked as parts of 256 bits
    if (vif.isw_valid && !vif.isw_ready) isw_refusals++;
    if (vif.isw_valid && vif.isw_ready) begin
      ld_load load = active_index[vif.isw_half];
      int group = vif.isw_grp;
      int slice = int'(vif.isw_slice) & ((1 << $clog2(sslices)) - 1);
      lines_seen++;
      last_line_cycle = cycle;
      if (load == null) begin
        fail($sformatf(
             "index line half %0d group %0d slice %0d with no load", vif.isw_half, group, slice));
      end else if (group >= scale_groups(load) || slice >= sslices) begin
        fail($sformatf(
             "job %0d index line group %0d slice %0d outside %0d rows",
             load.job,
             group,
             slice,
             load.rows
             ));
      end else if (load.written.exists(group * 64 + slice)) begin
        fail($sformatf(
             "job %0d index line group %0d slice %0d written twice", load.job, group, slice));
      end else begin
        int parts = (idx_line_w + 255) / 256;
        for (int part = 0; part < parts; part++) begin
          bit [255:0] got = 0;
          string text;
          for (int b = 0; b < 256 && 256 * part + b < idx_line_w; b++)
          got[b] = vif.isw_data[256*part+b];
          text = reference.check_line(load.ref_load, group, slice * parts + part, got);
          if (text != "")
            fail($sformatf("job %0d index line, reference: %s", load.job, text));
        end
        load.written[group*64+slice] = 1;
        if (stopped_for(load, late_line_limit)) begin
          late_lines++;
          if (late_lines == 1)
            fail($sformatf("index line of stopped job %0d written late in the drain", load.job));
        end
      end
    end

    if (vif.sdone_valid) begin
      ld_load load = null;
      reports++;
      // Scale and index commands finish in command order, so the oldest
      // active one of the half is the one reported
      for (int op = 0; op < 3; op++) begin
        ld_load candidate = (op == 2) ? active_index[vif.sdone_half] :
            active_scale[2*vif.sdone_half+op];
        if (candidate != null && (load == null || candidate.seq < load.seq ||
                                  (candidate.seq == load.seq && candidate.cmd_order < load.cmd_order)))
          load = candidate;
      end
      check_report(load, "scale done");
      reference_done(load, 0, 32'h7FFF_FFFF);
      if (load == null) begin
        fail($sformatf("scale done for idle half %0d", vif.sdone_half));
      end else begin
        for (int g = 0; g < scale_groups(load); g++)
        for (int l = 0; l < (load.is_index() ? sslices : slices); l++)
        if (!load.written.exists(g * 64 + l)) begin
          fail($sformatf(
               "job %0d: scale done before group %0d slice %0d was written", load.job, g, l));
          g = scale_groups(load);
          break;
        end
        complete(load);
      end
    end

    // Prior C lines, then their done
    if (vif.pc_valid && vif.pc_ready) begin
      ld_load load = active_prior;
      int row = int'(vif.pc_row) & ((1 << blk_w) - 1);
      int line = int'(vif.pc_line) & ((1 << (blk_w - 3)) - 1);
      lines_seen++;
      if (load == null) begin
        fail($sformatf("prior C line row %0d line %0d with no load", row, line));
      end else if (row >= load.rows || line >= load.lines()) begin
        fail($sformatf(
             "job %0d prior C row %0d line %0d outside %0d rows of %0d bytes",
             load.job,
             row,
             line,
             load.rows,
             load.bytes
             ));
      end else if (load.written.exists(row * 64 + line)) begin
        fail($sformatf("job %0d prior C row %0d line %0d sent twice", load.job, row, line));
      end else begin
        string text = reference.check_line(load.ref_load, row, line, vif.pc_data);
        if (text != "") fail($sformatf("job %0d prior C, reference: %s", load.job, text));
        load.written[row*64+line] = 1;
        if (vif.pc_c16 != load.flags[0])
          fail($sformatf(
               "job %0d prior C c16 %0d, expected %0d", load.job, vif.pc_c16, load.flags[0]));
      end
    end
    if (vif.cdone_valid) begin
      ld_load load = active_prior;
      reports++;
      check_report(load, "prior C done");
      if (load == null) fail("prior C done with no load");
      else if (!load.rows_written(0, load.rows - 1))
        fail($sformatf("job %0d: prior C done before every line was sent", load.job));
      else complete(load);
      reference_done(load, 0, 32'h7FFF_FFFF);
    end

    // Descriptors, in request order
    if (vif.dsc_valid && vif.dsc_ready) begin
      dsc_sent.push_back(dsc_queue[dsc_index]);
      dsc_index++;
    end
    if (vif.dsc_rsp_valid) begin
      if (dsc_sent.size() == 0) begin
        fail("descriptor response with no request");
      end else begin
        addr_t address = dsc_sent.pop_front();
        bit [511:0] want;
        for (int b = 0; b < 64; b++) want[8*b+:8] = mem.peek(address + addr_t'(b));
        if (vif.dsc_rsp_data != want || vif.dsc_rsp_resp != 0)
          fail($sformatf("descriptor at %h wrong (resp %0d)", address, vif.dsc_rsp_resp));
        dsc_done++;
      end
    end
  endfunction

  function void drive();
    bit [3:0] ready;
    for (int p = 0; p < 4; p++) ready[p] = chance(spw_ready_pct);
    if (compute_period > 0) ready = (cycle % compute_period == 0) ? 4'b1100 : 4'b1111;
    vif.spw_ready <= ready;
    vif.ssw_ready <= chance(ssw_ready_pct);
    vif.isw_ready <= chance(isw_ready_pct);
    vif.pc_ready  <= chance(pc_ready_pct);

    if (!(vif.ld_valid && !vif.ld_ready)) begin
      if (cmd_index < loads.size() && store.age(
              loads[cmd_index].seq
          ) < store.max_in_flight && target_free(
              loads[cmd_index]
          ) && chance(
              ld_valid_pct
          )) begin
        vif.ld_valid <= 1;
        vif.ld_cmd   <= command(loads[cmd_index]);
      end else begin
        vif.ld_valid <= 0;
      end
    end

    if (!(vif.dsc_valid && !vif.dsc_ready)) begin
      // tmx_cmd fetches no descriptor during a drain
      if (dsc_index < dsc_queue.size() && !store.draining && chance(dsc_valid_pct)) begin
        vif.dsc_valid <= 1;
        vif.dsc_addr  <= dsc_queue[dsc_index];
      end else begin
        vif.dsc_valid <= 0;
      end
    end
  endfunction
endclass
