// Transposed and im2col loads under stress, and their load rates

class xfer_tests extends unit_tests;

  function new(virtual tb_dma_if vif, dma_mem mem, dma_store store, dma_load load);
    super.new(vif, mem, store, load);
  endfunction

  // A transposed B tile whose N and K both end inside a set: N is not a
  // multiple of E columns where the tile allows it, and K not of E rows
  function ld_load add_ragged_trans(int seq, bit half, int width);
    ld_load tile;
    int e = (width == 0) ? 64 : (width == 1 ? 32 : 16);
    int k_max = chunk_bytes * 2 / ((width == 0) ? 1 : (width == 1 ? 2 : 4));
    int cols = $urandom_range(blk, 1);
    int k = $urandom_range(k_max, 1);
    int col_bytes;
    addr_t address = region_base() + $urandom_range(4095);
    if (cols % e == 0 && cols > 1) cols -= $urandom_range((cols < e) ? cols - 1 : e - 1, 1);
    if (k % e == 0) k -= $urandom_range(e - 1, 1);
    tile = load.add_load(seq, KIND_B, half, address, cols, 32 * ((k + e - 1) / e), 0);
    tile.trans = 1;
    tile.flags[3] = 1;
    tile.tr_width = width;
    tile.tr_k = k;
    tile.tr_cols = cols;
    col_bytes = tile.tr_col_bytes();
    case ($urandom_range(3))
      0: tile.stride = col_bytes;
      1: tile.stride = col_bytes + $urandom_range(64, 1);
      2: tile.stride = (col_bytes < 96) ? 96 : col_bytes + 1;
      default: tile.stride = col_bytes + $urandom_range(3000, 65);
    endcase
    return tile;
  endfunction

  // Ragged transposed tiles of one element width, back to back on both
  // halves, with long and varying read latency, read data on 70% of cycles
  // and scratchpad ports refused on 30%
  task test_trans_ragged(int width, int tiles);
    mem.read_latency_min = 40;
    mem.read_latency_max = 200;
    mem.r_valid_pct = 70;
    load.spw_ready_pct = 70;
    for (int j = 0; j < tiles; j++) begin
      void'(add_ragged_trans(j, chunk[0], width));
      if ($urandom_range(3) == 0) random_tile(j, KIND_A, chunk[0]);
      chunk++;
    end
    wait_done("trans ragged");
    finish_checks("trans ragged");
  endtask

  // rready may drop for one cycle at a time only. Full transposed tiles of
  // one shape stream back to back at full read rate.
  task test_trans_rready(int width);
    mem.ar_ready_pct = 100;
    mem.read_latency_min = 20;
    mem.read_latency_max = 40;
    mem.r_valid_pct = 100;
    load.spw_ready_pct = 100;
    load.ld_valid_pct = 100;
    for (int c = 0; c < 6; c++) begin
      ld_load tile = load.add_load(c, KIND_B, chunk[0], region_base(), blk, chunk_bytes, 0);
      tile.trans = 1;
      tile.flags[3] = 1;
      tile.tr_width = width;
      tile.tr_k = chunk_bytes * 8 / ((width == 0) ? 4 : (width == 1 ? 8 : 16));
      tile.tr_cols = blk;
      tile.stride = tile.tr_col_bytes();
      chunk++;
    end
    wait_done("trans rready");
    $display("trans rready: longest hold %0d cycles", mem.rready_run_max);
    if (mem.rready_run_max > 1)
      store.fail($sformatf("rready held low for %0d cycles in a row", mem.rready_run_max));
    finish_checks("trans rready");
  endtask

  // A 48-channel 8-bit layer with stride 2 and dilation 2 in both
  // directions, every chunk of several tiles, with MXFP8 scales
  task test_conv_s2_d2();
    int m;
    int chunks;
    int seq = 0;
    cv_halves = 2;
    cv_cin = 48;
    cv_cp = 64;
    cv_r = 3;
    cv_s = 3;
    cv_sy = 2;
    cv_sx = 2;
    cv_dy = 2;
    cv_dx = 2;
    cv_pt = 2;
    cv_pl = 1;
    cv_ih = 19;
    cv_iw = 23;
    cv_oh = (cv_ih + cv_pt + 2 - cv_dy * (cv_r - 1) - 1) / cv_sy + 1;
    cv_ow = (cv_iw + cv_pl + 2 - cv_dx * (cv_s - 1) - 1) / cv_sx + 1;
    cv_batch = 2;
    cv_x = region_base() + 21;
    cv_sa = region_base() + 7;
    cv_stride = cv_iw * cv_cin + 9;
    cv_sstride = cv_iw * (cv_cp / 32) + 3;
    m = cv_batch * cv_oh * cv_ow;
    chunks = (cv_r * cv_s * cv_cp + chunk_bytes - 1) / chunk_bytes;
    for (int m0 = 0; m0 < m; m0 += blk) begin
      int rows = (m - m0 < blk) ? m - m0 : blk;
      for (int ck = 0; ck < chunks; ck++) begin
        void'(add_conv(seq, chunk[0], m0, rows, ck, 0, 0));
        void'(add_conv(seq, chunk[0], m0, rows, ck, 1, 0));
        seq++;
        chunk++;
      end
    end
    wait_done("conv s2 d2");
    finish_checks("conv s2 d2");
  endtask

  // Layers whose taps are whole lines, so the A tiles are read tap-major,
  // with the strides, dilations, padding, unaligned starts and tiles inside
  // an output row of the random layers, under varying read latency and
  // refused scratchpad ports
  task test_conv_tap(int layers);
    mem.read_latency_min = 20;
    mem.read_latency_max = 200;
    mem.r_valid_pct = 80;
    load.spw_ready_pct = 80;
    for (int j = 0; j < layers; j++) begin
      int halves = 1 << $urandom_range(2);
      int m, rows, m0, chunks, ck;
      conv_layer(halves, 32, 3, j % 2);
      cv_cin = 32 * ((halves == 1) ? 2 * $urandom_range(2, 1) : $urandom_range(4, 1));
      cv_cp = cv_cin;
      cv_stride = cv_iw * cv_cin * halves / 2 + ($urandom_range(1) ? 0 : $urandom_range(70));
      m = cv_batch * cv_oh * cv_ow;
      m0 = $urandom_range(m - 1);
      rows = (m - m0 < blk) ? m - m0 : $urandom_range(blk, blk / 2);
      chunks = (cv_r * cv_s * cv_cp * halves / 2 + chunk_bytes - 1) / chunk_bytes;
      ck = $urandom_range(chunks - 1);
      void'(add_conv(j, chunk[0], m0, rows, ck, 0, 0));
      if (halves <= 2) void'(add_conv(j, chunk[0], m0, rows, ck, 1, halves == 1));
      chunk++;
    end
    wait_done("conv tap");
    finish_checks("conv tap");
  endtask

  // Load rate of 8-bit im2col A tiles with stride 2: 3x3 kernel, 64x64
  // input with padding 1, so a 32x32 output as the stride-1 rate test has
  task test_conv_rate_s2(int cin);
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
    cv_sy = 2;
    cv_sx = 2;
    cv_dy = 1;
    cv_dx = 1;
    cv_pt = 1;
    cv_pl = 1;
    cv_ih = 64;
    cv_iw = 64;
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
    wait_done("conv rate s2");
    $display("conv rate s2: %0d bytes in %0d cycles from the first command, %0.2f bytes per cycle",
             bytes, load.last_line_cycle - load.first_cmd_cycle,
             real'(bytes) / real'(load.last_line_cycle - load.first_cmd_cycle));
    finish_checks("conv rate s2");
  endtask

endclass
