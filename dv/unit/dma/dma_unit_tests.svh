// Tests of the whole DMA unit: loads, descriptors and stores together

class unit_tests extends store_tests;
  dma_load load;
  int chunk;
  int blk = 128;
  int chunk_bytes = 256;
  bit nibbles;
  // Share of random plain loads given several planes, and MX jobs whose B
  // tiles and B scales are stored K x N
  int plane_pct;
  bit trans_b;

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
    ld_load tile;
    case ($urandom_range(
        5
    ))
      0, 1: stride = bytes;
      2, 3: stride = bytes + $urandom_range(64, 1);
      default: stride = bytes + $urandom_range(3000, 65);
    endcase
    if ($urandom_range(2) == 0) address += 4096 - $urandom_range(bytes + 64, 1);
    else address += $urandom_range(4095);
    tile = load.add_load(seq, kind, half, address, rows, bytes, stride);
    tile.flags[0] = nibbles && ($urandom_range(1) == 0);
    random_planes(tile);
  endfunction

  // Planes for a plain load, by plane_pct: a plane is 1 to rows + 2 rows,
  // and planes follow each other back to back (so rows stay contiguous
  // across the edge), with an unaligned gap, or at any distance
  function void random_planes(ld_load tile);
    if ($urandom_range(99) >= plane_pct) return;
    tile.pl_rows = $urandom_range(tile.rows + 2, 1);
    case ($urandom_range(3))
      0: tile.pl_stride = addr_t'(tile.pl_rows) * tile.stride;
      1: tile.pl_stride = addr_t'(tile.pl_rows) * tile.stride + addr_t'($urandom_range(5000, 1));
      default: tile.pl_stride = addr_t'($urandom_range(20000, tile.bytes));
    endcase
  endfunction

  function ld_load add_planes(int seq, int kind, bit half, addr_t address, int rows, int bytes,
                              int unsigned stride, int pl_rows, addr_t pl_stride);
    ld_load tile = load.add_load(seq, kind, half, address, rows, bytes, stride);
    tile.pl_rows = pl_rows;
    tile.pl_stride = pl_stride;
    return tile;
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

  // Scale tile of one chunk. Row-major A scales sit K/32 bytes apart, packed
  // B scales back to back.
  function ld_load add_scale(int seq, int kind, bit half, addr_t address, int rows, int bytes,
                             int unsigned stride, bit pair);
    ld_load scale = load.add_load(seq, kind, half, address, rows, bytes, stride);
    scale.flags[1] = pair;
    return scale;
  endfunction

  function void random_scale(int seq, int kind, bit half);
    bit pair = $urandom_range(1);
    int full = pair ? 2 * chunk_bytes / 32 : chunk_bytes / 32;
    int bytes = ($urandom_range(3) == 0) ? $urandom_range(full, 1) : full;
    int rows = ($urandom_range(2) == 0) ? $urandom_range(blk, 1) : blk;
    int unsigned stride;
    addr_t address = region_base() + $urandom_range(4095);
    case ($urandom_range(
        5
    ))
      0, 1: stride = bytes;
      2, 3: stride = bytes + $urandom_range(64);
      4: stride = full * $urandom_range(8, 1);
      default: stride = bytes + $urandom_range(3000, 65);
    endcase
    if (trans_b && kind == KIND_SCALE_B) begin
      void'(random_trans_scale(seq, half, pair));
      return;
    end
    random_planes(add_scale(seq, kind, half, address, rows, bytes, stride, pair));
  endfunction

  // Transposed B scales: K blocks of the chunk as rows, one byte per column
  function ld_load add_trans_scale(int seq, bit half, addr_t address, int columns, int blocks,
                                   int unsigned stride, bit pair);
    ld_load scale = add_scale(seq, KIND_SCALE_B, half, address, blocks, columns, stride, pair);
    scale.flags[3] = 1;
    scale.tr_scale = 1;
    return scale;
  endfunction

  function ld_load random_trans_scale(int seq, bit half, bit pair);
    int full = pair ? 2 * chunk_bytes / 32 : chunk_bytes / 32;
    int blocks = ($urandom_range(2) == 0) ? $urandom_range(full, 1) : full;
    int columns = ($urandom_range(2) == 0) ? $urandom_range(blk, 1) : blk;
    int unsigned stride;
    addr_t address = region_base() + $urandom_range(4095);
    case ($urandom_range(4))
      0: stride = columns;
      1: stride = columns + $urandom_range(64, 1);
      2: stride = $urandom_range(70, 1);
      default: stride = columns + $urandom_range(5000, 65);
    endcase
    return add_trans_scale(seq, half, address, columns, blocks, stride, pair);
  endfunction

  function void random_prior(int seq);
    bit c16 = $urandom_range(1);
    int columns = ($urandom_range(2) == 0) ? $urandom_range(blk, 1) : blk;
    int bytes = columns * (c16 ? 2 : 4);
    int rows = ($urandom_range(2) == 0) ? $urandom_range(blk, 1) : blk;
    int unsigned stride = ($urandom_range(1) == 0) ? bytes : bytes + 4 * $urandom_range(200);
    addr_t address = region_base() + $urandom_range(4095);
    ld_load prior = load.add_load(seq, KIND_PRIOR, 0, address, rows, bytes, stride);
    prior.flags[0] = c16;
    random_planes(prior);
  endfunction

  // MX jobs: tiles with both scale sets per chunk, some with a prior C and
  // parameters, then their output blocks
  function void mx_jobs(int first_seq, int jobs);
    for (int j = 0; j < jobs; j++) begin
      int seq = first_seq + j;
      int chunks = $urandom_range(2, 1);
      if ($urandom_range(1) == 0) random_prior(seq);
      if ($urandom_range(1) == 0) random_params(seq, seq[0]);
      for (int c = 0; c < chunks; c++) begin
        random_tile(seq, KIND_A, chunk[0]);
        if (trans_b) void'(add_trans(seq, chunk[0], $urandom_range(1) ? 0 : 1));
        else random_tile(seq, KIND_B, chunk[0]);
        random_scale(seq, KIND_SCALE_A, chunk[0]);
        random_scale(seq, KIND_SCALE_B, chunk[0]);
        chunk++;
      end
      random_block(seq);
      if ($urandom_range(3) != 0) random_scales(store.blocks[$]);
    end
    for (int d = 0; d < 4; d++) load.dsc_queue.push_back(region_base() + 64 * $urandom_range(60));
  endfunction

  // Scale tiles in every read shape
  task test_scale();
    int slices = chunk_bytes / 32;
    int seq = 0;
    addr_t base;
    nibbles = 1;
    // Row-major A, K = 1024: spans of rows 32 bytes apart
    base = region_base();
    void'(add_scale(seq, KIND_SCALE_A, 0, base + 8, blk, slices, 32, 0));
    void'(add_scale(seq, KIND_SCALE_B, 0, region_base(), blk, slices, slices, 0));
    seq++;
    // FP4 pairs, row-major A and packed B
    void'(add_scale(seq, KIND_SCALE_A, 1, region_base() + 16, blk, 2 * slices, 32, 1));
    void'(add_scale(seq, KIND_SCALE_B, 1, region_base(), blk, 2 * slices, 2 * slices, 1));
    seq++;
    // Ragged K and rows, unaligned starts across beats
    void'(add_scale(seq, KIND_SCALE_A, 0, region_base() + 61, blk - 3, 3, 20, 0));
    void'(add_scale(seq, KIND_SCALE_B, 0, region_base() + 4096 - 5, 5, 5, 5, 1));
    seq++;
    void'(add_scale(seq, KIND_SCALE_A, 1, region_base() + 33, 1, 2 * slices - 1, 64, 1));
    void'(add_scale(seq, KIND_SCALE_B, 1, region_base() + 7, blk / 2 + 1, 1, 1, 0));
    seq++;
    // Rows too far apart for a span, read one by one
    void'(add_scale(seq, KIND_SCALE_A, 0, region_base() + 100, blk, slices, slices + 65, 0));
    void'(add_scale(seq, KIND_SCALE_B, 0, region_base() + 3, blk - 1, 2 * slices, 4096 + 9, 1));
    seq++;
    // A span at its widest gap, and rows closer than a line
    void'(add_scale(seq, KIND_SCALE_A, 1, region_base() + 50, blk, slices, slices + 64, 0));
    void'(add_scale(seq, KIND_SCALE_B, 1, region_base() + 1, blk, slices, 12, 0));
    seq++;
    // Scales next to their tiles
    for (int c = 0; c < 4; c++) begin
      random_tile(seq, KIND_A, chunk[0]);
      random_tile(seq, KIND_B, chunk[0]);
      random_scale(seq, KIND_SCALE_A, chunk[0]);
      random_scale(seq, KIND_SCALE_B, chunk[0]);
      chunk++;
      seq++;
    end
    wait_done("scale");
    finish_checks("scale");
  endtask

  // Prior C of 32-bit and 16-bit values, with tmx_acc holding pc_ready low
  // most of the time in the second half
  task test_prior();
    int seq = 0;
    void'(load.add_load(seq, KIND_PRIOR, 0, region_base(), blk, 4 * blk, 4 * blk));
    begin
      ld_load prior = load.add_load(
          seq, KIND_PRIOR, 0, region_base() + 6, blk - 1, 2 * blk - 6, 2 * blk + 10
      );
      prior.flags[0] = 1;
    end
    void'(load.add_load(seq + 1, KIND_PRIOR, 0, region_base() + 60, 3, 4 * 5, 4 * 5 + 16));
    for (int i = 0; i < 6; i++) random_prior(seq + 2 + i);
    wait_done("prior");
    load.pc_ready_pct = 15;
    for (int i = 0; i < 4; i++) random_prior(seq + 8 + i);
    for (int i = 0; i < 2; i++) random_params(seq + 12 + i, i);
    wait_done("prior backpressure");
    finish_checks("prior");
  endtask

  // rready may drop for one cycle at a time only. A tiles in spans of rows
  // with an odd number of lines make same-bank pairs at row ends, and the A
  // ports are refused one cycle in sixteen as compute A-load steps do, with
  // read data at full rate (mode 0) or three beats in four (mode 1).
  task test_rready(int mode);
    mem.ar_ready_pct = 100;
    mem.read_latency_min = 20;
    mem.read_latency_max = 40;
    if (mode == 0) mem.r_valid_pct = 100;
    else mem.throttle = 1;
    load.compute_period = 16;
    load.ld_valid_pct   = 100;
    for (int c = 0; c < 8; c++) begin
      int bytes = 32 * (2 * $urandom_range(3) + 1) - $urandom_range(10);
      int lines = (bytes + 31) / 32;
      void'(load.add_load(
          c,
          KIND_A,
          chunk[0],
          region_base() + $urandom_range(
              63
          ),
          blk,
          bytes,
          32 * lines + $urandom_range(
              bytes + 64 - 32 * lines)
      ));
      chunk++;
    end
    wait_done("rready");
    $display("rready: longest hold %0d cycles", mem.rready_run_max);
    if (mem.rready_run_max > 1)
      store.fail($sformatf("rready held low for %0d cycles in a row", mem.rready_run_max));
    finish_checks("rready");
  endtask

  // A convolution layer for im2col loads. Element sizes are in half bytes
  // (1 for FP4, 2 for 8-bit, 4 for 16-bit formats).
  int cv_halves, cv_cin, cv_cp, cv_r, cv_s, cv_sy, cv_sx, cv_dy, cv_dx, cv_pt, cv_pl;
  int cv_ih, cv_iw, cv_oh, cv_ow, cv_batch;
  addr_t cv_x, cv_sa;
  int unsigned cv_stride, cv_sstride;

  function void conv_layer(int halves, int max_cin, int max_kernel, bit wide);
    int pb, pr;
    cv_halves = halves;
    cv_cin = $urandom_range(max_cin, 1);
    if (halves == 1 && cv_cin[0]) cv_cin++;
    cv_cp = 32 * ((cv_cin + 31) / 32);
    cv_r = $urandom_range(max_kernel, 1);
    cv_s = $urandom_range(max_kernel, 1);
    cv_sy = $urandom_range(3, 1);
    cv_sx = $urandom_range(3, 1);
    cv_dy = $urandom_range(2, 1);
    cv_dx = $urandom_range(2, 1);
    cv_pt = $urandom_range(3);
    cv_pl = $urandom_range(3);
    pb = $urandom_range(3);
    pr = $urandom_range(3);
    cv_ih = cv_dy * (cv_r - 1) + 1 + $urandom_range(wide ? 14 : 6);
    cv_iw = cv_dx * (cv_s - 1) + 1 + $urandom_range(wide ? 14 : 6);
    cv_oh = (cv_ih + cv_pt + pb - cv_dy * (cv_r - 1) - 1) / cv_sy + 1;
    cv_ow = (cv_iw + cv_pl + pr - cv_dx * (cv_s - 1) - 1) / cv_sx + 1;
    cv_batch = $urandom_range(3, 1);
    cv_x = region_base() + $urandom_range(4095);
    cv_sa = region_base() + $urandom_range(4095);
    cv_stride = cv_iw * cv_cin * halves / 2 + ($urandom_range(1) ? 0 : $urandom_range(70));
    cv_sstride = cv_iw * (cv_cp / 32) + ($urandom_range(1) ? 0 : $urandom_range(40));
  endfunction

  // One im2col tile of the layer: rows from output pixel m0, chunk ck. The
  // scale load walks the same pixels over the scale bytes of the chunk.
  function ld_load add_conv(int seq, bit half, int m0, int rows, int ck, bit scale, bit pair);
    int tap_bytes = scale ? cv_cp / 32 : cv_cp * cv_halves / 2;
    int read_bytes = scale ? cv_cp / 32 : cv_cin * cv_halves / 2;
    int chunk = scale ? (pair ? 2 * load.slices : load.slices) : chunk_bytes;
    int start = ck * chunk;
    int total = cv_r * cv_s * tap_bytes;
    int tap = start / tap_bytes;
    ld_load tile;
    tile = load.add_load(seq, scale ? KIND_SCALE_A : KIND_A, half, scale ? cv_sa : cv_x, rows,
                         (total - start < chunk) ? total - start : chunk,
                         scale ? cv_sstride : cv_stride);
    tile.conv = 1;
    tile.flags[2] = 1;
    tile.flags[1] = scale && pair;
    tile.cv_b = m0 / (cv_oh * cv_ow);
    tile.cv_oy = (m0 / cv_ow) % cv_oh;
    tile.cv_ox = m0 % cv_ow;
    tile.cv_r = tap / cv_s;
    tile.cv_s = tap % cv_s;
    tile.cv_c0 = start % tap_bytes;
    tile.cv_oh = cv_oh;
    tile.cv_ow = cv_ow;
    tile.cv_ih = cv_ih;
    tile.cv_iw = cv_iw;
    tile.cv_ks = cv_s;
    tile.cv_sy = cv_sy;
    tile.cv_sx = cv_sx;
    tile.cv_dy = cv_dy;
    tile.cv_dx = cv_dx;
    tile.cv_pt = cv_pt;
    tile.cv_pl = cv_pl;
    tile.cv_pix = scale ? cv_cp / 32 : read_bytes;
    tile.cv_cbytes = read_bytes;
    tile.cv_tbytes = tap_bytes;
    tile.cv_img = addr_t'(cv_ih) * (scale ? cv_sstride : cv_stride);
    tile.mark_conv_beats();
    return tile;
  endfunction

  // Random layers in FP4, 8-bit and 16-bit elements, with MX scales for
  // the first two. Tiles start anywhere, so they cross image boundaries.
  function void conv_jobs(int layers, int halves_only);
    for (int j = 0; j < layers; j++) begin
      int halves = halves_only ? halves_only : (1 << $urandom_range(2));
      int m, rows, m0, chunks, ck;
      conv_layer(halves, (j % 3 == 0) ? 80 : 40, 3, j % 2);
      m = cv_batch * cv_oh * cv_ow;
      m0 = $urandom_range(m - 1);
      rows = (m - m0 < blk) ? m - m0 : $urandom_range(blk, blk / 2);
      chunks = (cv_r * cv_s * cv_cp * halves / 2 + chunk_bytes - 1) / chunk_bytes;
      ck = $urandom_range(chunks - 1);
      void'(add_conv(j, chunk[0], m0, rows, ck, 0, 0));
      if (halves <= 2) void'(add_conv(j, chunk[0], m0, rows, ck, 1, halves == 1));
      chunk++;
    end
  endfunction

  // MX convolutions: im2col A data and scales with plain B tiles and B
  // scales on the same streams, so each stream switches walks every chunk
  task test_conv_mx(int layers);
    for (int j = 0; j < layers; j++) begin
      int halves = $urandom_range(1) ? 1 : 2;
      int m, rows, m0, chunks, ck;
      conv_layer(halves, 80, 3, j % 2);
      m = cv_batch * cv_oh * cv_ow;
      m0 = $urandom_range(m - 1);
      rows = (m - m0 < blk) ? m - m0 : $urandom_range(blk, blk / 2);
      chunks = (cv_r * cv_s * cv_cp * halves / 2 + chunk_bytes - 1) / chunk_bytes;
      ck = $urandom_range(chunks - 1);
      void'(add_conv(j, chunk[0], m0, rows, ck, 0, 0));
      random_tile(j, KIND_B, chunk[0]);
      void'(add_conv(j, chunk[0], m0, rows, ck, 1, halves == 1));
      random_scale(j, KIND_SCALE_B, chunk[0]);
      chunk++;
    end
    wait_done("conv mx");
    finish_checks("conv mx");
  endtask

  task test_conv(int layers, int halves_only = 0);
    conv_jobs(layers, halves_only);
    wait_done("conv");
    finish_checks("conv");
  endtask

  // An error response on a source beat of job 2's im2col A load stops it
  // and the later jobs with a clean drain
  task test_conv_error(bit [1:0] resp);
    ld_load victim;
    addr_t beats[$];
    addr_t beat;
    int victim_seq = 2;
    conv_jobs(5, 0);
    foreach (load.loads[i])
      if (load.loads[i].seq == victim_seq && load.loads[i].kind == KIND_A && victim == null)
        victim = load.loads[i];
    foreach (victim.cv_beats[b]) beats.push_back(b);
    if (beats.size() == 0) begin
      store.fail("the victim load reads no beat");
      return;
    end
    beat = beats[beats.size()/2] << 6;
    mem.add_fault(beat, beat + 63, resp, 0);
    store.expected_error_job  = victim_seq;
    store.expected_error_code = (resp == 2'b11) ? 5 : 4;
    wait_done("conv error drain");
    if (store.error_reports != 1) store.fail($sformatf("%0d error reports", store.error_reports));
    if (store.flushes != 1) store.fail("no flush after the drain");
    store.expected_error_job = -1;
    finish_checks("conv error");
  endtask

  // Load rate of im2col A tiles: 3x3 kernel over cin channels of 8-bit
  // elements, 32x32 input with padding 1, at 120 cycles of read latency and
  // three beats in four
  task test_conv_rate(int cin);
    int bytes = 0;
    mem.throttle = 1;
    mem.read_latency_min = 120;
    mem.read_latency_max = 120;
    load.spw_ready_pct = 100;
    load.ld_valid_pct = 100;
    cv_halves = 2;
    cv_cin = cin;
    cv_cp = 32 * ((cin + 31) / 32);
    cv_r = 3;
    cv_s = 3;
    cv_sy = 1;
    cv_sx = 1;
    cv_dy = 1;
    cv_dx = 1;
    cv_pt = 1;
    cv_pl = 1;
    cv_ih = 32;
    cv_iw = 32;
    cv_oh = 32;
    cv_ow = 32;
    cv_batch = 1;
    cv_x = region_base();
    cv_stride = cv_iw * cin;
    for (int c = 0; c < 4; c++) begin
      ld_load tile = add_conv(c, chunk[0], c * blk, blk, c % ((9 * cv_cp + chunk_bytes - 1) /
                              chunk_bytes), 0, 0);
      bytes += tile.rows * tile.bytes;
      chunk++;
    end
    wait_done("conv rate");
    $display("conv rate: %0d bytes in %0d cycles from the first command, %0.2f bytes per cycle",
             bytes, load.last_line_cycle - load.first_cmd_cycle,
             real'(bytes) / real'(load.last_line_cycle - load.first_cmd_cycle));
    finish_checks("conv rate");
  endtask

  // Transposed B tiles with ragged K and N, between plain B tiles
  function ld_load add_trans(int seq, bit half, int width);
    ld_load tile;
    int e = (width == 0) ? 64 : (width == 1 ? 32 : 16);
    int k_max = chunk_bytes * 2 / ((width == 0) ? 1 : (width == 1 ? 2 : 4));
    int cols = $urandom_range(blk, 1);
    int k = $urandom_range(k_max, 1);
    int col_bytes;
    addr_t address = region_base() + $urandom_range(4095);
    tile = load.add_load(seq, KIND_B, half, address, cols, 32 * ((k + e - 1) / e), 0);
    tile.trans = 1;
    tile.flags[3] = 1;
    tile.tr_width = width;
    tile.tr_k = k;
    tile.tr_cols = cols;
    col_bytes = tile.tr_col_bytes();
    case ($urandom_range(2))
      0: tile.stride = col_bytes;
      1: tile.stride = col_bytes + $urandom_range(64, 1);
      default: tile.stride = col_bytes + $urandom_range(3000, 65);
    endcase
    return tile;
  endfunction

  task test_trans(int tiles, int width_only = -1);
    for (int j = 0; j < tiles; j++) begin
      int width = (width_only >= 0) ? width_only : $urandom_range(2);
      if ($urandom_range(3) == 0) random_tile(j, KIND_B, chunk[0]);
      else void'(add_trans(j, chunk[0], width));
      random_tile(j, KIND_A, chunk[0]);
      chunk++;
    end
    wait_done("trans");
    finish_checks("trans");
  endtask

  // Load rate of transposed 8-bit B tiles, 128 columns by 256 K rows, at 120
  // cycles of read latency and three beats in four
  task test_trans_rate();
    int bytes = 0;
    mem.throttle = 1;
    mem.read_latency_min = 120;
    mem.read_latency_max = 120;
    load.spw_ready_pct = 100;
    load.ld_valid_pct = 100;
    for (int c = 0; c < 4; c++) begin
      ld_load tile = load.add_load(c, KIND_B, chunk[0], region_base(), blk, chunk_bytes, 0);
      tile.trans = 1;
      tile.flags[3] = 1;
      tile.tr_width = 1;
      tile.tr_k = chunk_bytes;
      tile.tr_cols = blk;
      tile.stride = 4 * blk;
      bytes += tile.tr_k * tile.tr_col_bytes();
      chunk++;
    end
    wait_done("trans rate");
    $display("trans rate: %0d bytes in %0d cycles from the first command, %0.2f bytes per cycle",
             bytes, load.last_line_cycle - load.first_cmd_cycle,
             real'(bytes) / real'(load.last_line_cycle - load.first_cmd_cycle));
    finish_checks("trans rate");
  endtask

  // Transposed B scales in every read shape, between plain scale loads and
  // B tiles of both layouts on the same half
  task test_scale_trans();
    int slices = chunk_bytes / 32;
    int seq = 0;
    // 8-bit and FP4 pairs over a whole tile, rows too far apart for a span
    void'(add_trans_scale(seq, 0, region_base() + 3, blk, slices, 4096 + 17, 0));
    void'(add_trans_scale(seq, 1, region_base(), blk, 2 * slices, 2 * blk, 1));
    seq++;
    // Ragged width and K: a partial last group, odd block counts with pairs
    void'(add_trans_scale(seq, 0, region_base() + 61, 2 * load.lanes + 3, 3, 300, 1));
    void'(add_trans_scale(seq, 1, region_base() + 7, load.lanes - 1, 1, 40, 0));
    seq++;
    void'(add_trans_scale(seq, 0, region_base() + 130, blk - 1, 2 * slices - 1, blk + 5, 1));
    void'(add_trans_scale(seq, 1, region_base(), 1, slices, 1, 0));
    seq++;
    // Rows close enough for a span, and a span across a 4 KB boundary
    void'(add_trans_scale(seq, 0, region_base() + 9, load.lanes + 1, slices, load.lanes + 40, 0));
    void'(add_trans_scale(seq, 1, region_base() + 4096 - 100, blk, 2 * slices, blk + 64, 1));
    seq++;
    // Every row in its own page
    void'(add_trans_scale(seq, 0, region_base() + 4096 - 3, blk / 2 + 1, slices, 4096, 1));
    seq++;
    // Next to plain scales and B tiles of both layouts
    for (int c = 0; c < 10; c++) begin
      bit pair = $urandom_range(1);
      if ($urandom_range(1)) void'(add_trans(seq, chunk[0], pair ? 0 : 1));
      else random_tile(seq, KIND_B, chunk[0]);
      random_scale(seq, KIND_SCALE_A, chunk[0]);
      if ($urandom_range(2) == 0) random_scale(seq, KIND_SCALE_B, chunk[0]);
      else void'(random_trans_scale(seq, chunk[0], pair));
      chunk++;
      seq++;
    end
    wait_done("scale trans");
    finish_checks("scale trans");
  endtask

  // Load time of transposed MXFP4 B scales, a full tile of K blocks by BLK
  // columns from a K x N scale array four tiles wide, at 120 cycles of read
  // latency and three beats in four
  task test_scale_trans_rate();
    int slices = chunk_bytes / 32;
    mem.throttle = 1;
    mem.read_latency_min = 120;
    mem.read_latency_max = 120;
    load.ssw_ready_pct = 100;
    load.ld_valid_pct = 100;
    for (int c = 0; c < 4; c++)
      void'(add_trans_scale(c, c[0], region_base(), blk, 2 * slices, 4 * blk, 1));
    wait_done("scale trans rate");
    $display("scale trans rate: 4 tiles in %0d cycles from the first command, %0d cycles per tile",
             load.last_line_cycle - load.first_cmd_cycle,
             (load.last_line_cycle - load.first_cmd_cycle) / 4);
    finish_checks("scale trans rate");
  endtask

  // Plain loads of every stream in several planes
  task test_plane();
    int slices = chunk_bytes / 32;
    int seq = 0;
    addr_t base;
    ld_load tile;
    // Ragged last plane, unaligned plane stride, rows read one by one
    void'(add_planes(seq, KIND_A, 0, region_base() + 5, blk, chunk_bytes, chunk_bytes + 100, 3,
                     addr_t'(5000)));
    void'(add_planes(seq, KIND_B, 0, region_base() + 33, blk - 1, 40, 40, 5, addr_t'(333)));
    void'(add_planes(seq, KIND_SCALE_A, 0, region_base() + 1, blk, slices, 32, 7, addr_t'(1001)));
    tile = add_planes(seq, KIND_SCALE_B, 0, region_base() + 2, blk, 2 * slices, 2 * slices, 4,
                      addr_t'(77));
    tile.flags[1] = 1;
    seq++;
    // Planes back to back, so rows stay contiguous across each edge
    void'(add_planes(seq, KIND_A, 1, region_base() + 17, blk, 48, 48, 4, addr_t'(4 * 48)));
    void'(add_planes(seq, KIND_B, 1, region_base(), blk, chunk_bytes, chunk_bytes, 8,
                     addr_t'(8 * chunk_bytes)));
    seq++;
    // A plane edge on a 4 KB boundary: plane 1 starts 10 bytes before it
    base = region_base();
    void'(add_planes(seq, KIND_A, 0, base + 4096 - 10 - 2000, 20, 100, 100, 10, addr_t'(2000)));
    base = region_base();
    void'(add_planes(seq, KIND_B, 0, base + 4096 - 3 - 700, 9, 70, 80, 3, addr_t'(700)));
    base = region_base();
    void'(add_planes(seq, KIND_SCALE_B, 0, base + 4096 - 5 - 64, 2 * load.lanes + 1, slices,
                     slices, load.lanes, addr_t'(64)));
    seq++;
    // Planes of one row, and one plane larger than the load
    void'(add_planes(seq, KIND_A, 1, region_base() + 9, blk / 2, 33, 33, 1, addr_t'(4097)));
    void'(add_planes(seq, KIND_B, 1, region_base() + 9, blk, 65, 70, blk + 1, addr_t'(12345)));
    seq++;
    // Prior C in planes of 16-bit and 32-bit values, and parameters whose
    // single row is one plane
    void'(add_planes(seq, KIND_PRIOR, 0, region_base() + 6, blk, 4 * blk, 4 * blk + 4, 6,
                     addr_t'(6 * (4 * blk + 4) + 44)));
    seq++;
    tile = add_planes(seq, KIND_PRIOR, 0, region_base() + 40, blk - 3, 2 * blk - 6, 2 * blk, 9,
                      addr_t'(3000));
    tile.flags[0] = 1;
    void'(add_planes(seq, KIND_PARAM, 0, region_base() + 16, 1, 16 * blk, 16 * blk, 1,
                     addr_t'(99)));
    seq++;
    // Random plain loads, most of them in planes
    plane_pct = 70;
    nibbles = 1;
    mx_jobs(seq, 6);
    wait_done("plane");
    finish_checks("plane");
  endtask

  task test_mx_mixed(int jobs);
    nibbles = 1;
    mx_jobs(0, jobs);
    wait_done("mx mixed");
    finish_checks("mx mixed");
  endtask

  // Read error on a load of the given kind in one job while the jobs before
  // it store
  task test_read_error(bit [1:0] resp, int kind = KIND_A);
    ld_load victim;
    int victim_seq = 2;
    if (kind == KIND_A) mixed_jobs(0, 6);
    else mx_jobs(0, 6);
    if (kind == KIND_PRIOR) begin
      // Every job of this test gets a prior C
      foreach (load.loads[i])
      if (load.loads[i].seq == victim_seq && load.loads[i].kind == KIND_PRIOR)
        victim = load.loads[i];
      if (victim == null) begin
        random_prior(victim_seq);
        victim = load.loads[$];
        load.loads.pop_back();
        foreach (load.loads[i])
        if (load.loads[i].seq == victim_seq) begin
          load.loads.insert(i, victim);
          break;
        end
      end
    end
    foreach (load.loads[i])
      if (load.loads[i].seq == victim_seq && load.loads[i].kind == kind && victim == null)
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
    mixed_jobs(0, 2);
    vif.rst_n <= 1;
    wait_done("after reset");
    finish_checks("reset");
  endtask
endclass
