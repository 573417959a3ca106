// Top-level tests of convolution, attention, K x N GEMM, fences and semaphores

class tmx_nn_tests extends tmx_fp_tests;
  int unsigned pair_turn = 0;
  int unsigned trans_turn[3] = '{0, 0, 0};
  int unsigned trans_group_offset = 0;

  function new(tmx_env environment);
    super.new(environment);
  endfunction

  task automatic run(string name);
    case (name)
      "nn_random": test_nn_random();
      "conv_int8_directed": test_conv_int8();
      "gemm_bkn_int8_directed": test_gemm_bkn_int8();
      "conv_mxfp8_3x3_c48": test_conv_mxfp8_c48();
      "nn_directed": test_nn_directed();
      "load_rate_trans_b": test_load_rate_trans_b();
      "load_rate_im2col_a": test_load_rate_im2col_a();
      "fence_long_write": test_fence_long_write();
      "sem_producer_consumer": test_sem_producer_consumer();
      "sem_wait_abort": test_sem_wait_abort();
      "sem_signal_slverr": test_sem_signal_slverr();
      "sem_signal_abort": test_sem_signal_abort();
      "reject_nn": test_reject_nn();
      "sem_wait_qchannel": test_sem_wait_qchannel();
      default: super.run(name);
    endcase
  endtask

  // Job kinds

  // formats: any, plain (no MX operand) or mx (MX operands only)
  static function tmx_pair_e random_pair(int int8_percent, string formats = "any");
    int roll = $urandom_range(99);
    if (formats == "mx") return $urandom_range(1) ? PAIR_MX8 : PAIR_MXFP4;
    if (roll < int8_percent) return PAIR_INT8;
    if (formats == "plain") begin
      case ($urandom_range(3))
        0: return PAIR_FP8;
        1: return PAIR_FP4;
        2: return PAIR_FP16;
        default: return PAIR_BF16;
      endcase
    end
    case ($urandom_range(5))
      0: return PAIR_FP8;
      1: return PAIR_MX8;
      2: return PAIR_FP4;
      3: return PAIR_MXFP4;
      4: return PAIR_FP16;
      default: return PAIR_BF16;
    endcase
  endfunction

  // The next pair of the rotation, or a random one
  function tmx_pair_e next_pair(int int8_percent, string formats);
    tmx_pair_e every_pair[7] = '{PAIR_INT8, PAIR_FP8, PAIR_MX8, PAIR_FP4, PAIR_MXFP4, PAIR_FP16, PAIR_BF16};
    if (formats != "each") return random_pair(int8_percent, formats);
    pair_turn++;
    return every_pair[pair_turn % 7];
  endfunction

  // Modes, profiles and pads from the floating-point generator, then the opcode
  function tmx_nn_job nn_job(int opcode, tmx_pair_e pair);
    tmx_nn_job job = new();
    bit done = 1'b0;
    env.size_fp_job(job);
    job.pair = pair;
    job.pair_fixed = 1'b1;
    for (int attempt = 0; attempt < 16 && !done; attempt++) begin
      done = job.randomize();
      if (!done) tmx_report::info($sformatf("nn job randomization attempt %0d failed", attempt));
    end
    if (!done) tmx_report::error("nn job randomization failed 16 times");
    job.opcode = opcode;
    job.b_kn = (opcode == OP_GEMM);
    // Prior C is a GEMM start value, and only with B as Bᵀ in the tests here
    if (job.init == INIT_PRIOR) job.init = INIT_BIAS;
    job.irq = 1'b0;
    job.batch_pad = ($urandom_range(2) == 0) ? 0 : $urandom_range(200);
    return job;
  endfunction

  function void set_conv(tmx_nn_job job, int unsigned batch, int unsigned ih, int unsigned iw,
                         int unsigned c_in, int unsigned c_out, int unsigned kernel_h,
                         int unsigned kernel_w, int unsigned stride_y, int unsigned stride_x,
                         int unsigned dil_y, int unsigned dil_x, int unsigned pad_top,
                         int unsigned pad_left, int unsigned oh = 0, int unsigned ow = 0);
    job.batch = batch;
    job.ih = ih;
    job.iw = iw;
    job.c_in = c_in;
    job.n = c_out;
    job.kernel_h = kernel_h;
    job.kernel_w = kernel_w;
    job.stride_y = stride_y;
    job.stride_x = stride_x;
    job.dil_y = dil_y;
    job.dil_x = dil_x;
    job.pad_top = pad_top;
    job.pad_left = pad_left;
    job.oh = (oh != 0) ? oh : tmx_nn_job::natural_size(ih, kernel_h, stride_y, dil_y, pad_top);
    job.ow = (ow != 0) ? ow : tmx_nn_job::natural_size(iw, kernel_w, stride_x, dil_x, pad_left);
    job.set_conv_shape();
    job.make_params();
  endfunction

  function void set_matrix(tmx_nn_job job, int unsigned batch, int unsigned m, int unsigned n,
                           int unsigned k);
    job.batch = batch;
    job.m = m;
    job.n = n;
    job.k = k;
    job.make_params();
  endfunction

  static function int unsigned pick_kernel();
    int roll = $urandom_range(9);
    if (roll < 3) return 1;
    if (roll < 5) return 2;
    if (roll < 9) return 3;
    return 5;
  endfunction

  static function int unsigned pick_channels();
    int roll = $urandom_range(9);
    if (roll < 4) return $urandom_range(31, 1);
    if (roll < 5) return 32;
    if (roll < 8) return $urandom_range(63, 33);
    return $urandom_range(70, 64);
  endfunction

  // Random convolution with ragged outputs and channel counts, small enough for the layout build
  function tmx_nn_job random_conv(tmx_pair_e pair);
    tmx_nn_job job = nn_job(OP_CONV, pair);
    int unsigned max_rows = (env.blk > 32) ? 2 * env.blk + 20 : 70;
    int unsigned max_k_bytes = (env.blk > 32) ? 3 * env.chunk_bytes + 64 : 500;
    int bits = tmx_fp::operand_bits(job.fmt_a);
    for (int attempt = 0; attempt < 50; attempt++) begin
      int unsigned kernel_h = pick_kernel();
      int unsigned kernel_w = ($urandom_range(2) == 0) ? pick_kernel() : kernel_h;
      int unsigned stride_y = $urandom_range(3, 1);
      int unsigned stride_x = ($urandom_range(2) == 0) ? $urandom_range(3, 1) : stride_y;
      int unsigned dil_y = ($urandom_range(3) == 0) ? $urandom_range(3, 2) : 1;
      int unsigned dil_x = ($urandom_range(3) == 0) ? $urandom_range(3, 2) : 1;
      int unsigned pad_top = $urandom_range(kernel_h);
      int unsigned pad_left = $urandom_range(kernel_w);
      int unsigned ih = $urandom_range(9, 1);
      int unsigned iw = $urandom_range(9, 1);
      int unsigned batch = ($urandom_range(2) == 0) ? $urandom_range(3, 2) : 1;
      int unsigned c_in = pick_channels();
      int unsigned c_out = ($urandom_range(3) == 0) ? $urandom_range(45, 33) : $urandom_range(31, 1);
      int unsigned oh = tmx_nn_job::natural_size(ih, kernel_h, stride_y, dil_y, pad_top);
      int unsigned ow = tmx_nn_job::natural_size(iw, kernel_w, stride_x, dil_x, pad_left);
      // FP4 pixels must start on a byte, so FP4 channel counts are even
      if (bits == 4 && c_in % 2 == 1) c_in = c_in + 1;
      // Now and then an output row or column that lies wholly in the padding
      if ($urandom_range(4) == 0) oh = oh + 1;
      if ($urandom_range(4) == 0) ow = ow + 1;
      if (batch * oh * ow > max_rows) continue;
      if (kernel_h * kernel_w * 32 * ((c_in + 31) / 32) * bits / 8 > max_k_bytes) continue;
      set_conv(job, batch, ih, iw, c_in, c_out, kernel_h, kernel_w, stride_y, stride_x, dil_y,
               dil_x, pad_top, pad_left, oh, ow);
      return job;
    end
    tmx_report::info("random convolution: no drawn shape fits in 50 tries, using the fixed shape");
    set_conv(job, 1, 5, 4, 20, 7, 3, 3, 1, 1, 1, 1, 1, 1);
    return job;
  endfunction

  function tmx_nn_job random_attention(int opcode, tmx_pair_e pair);
    tmx_nn_job job = nn_job(opcode, pair);
    int unsigned limit = (env.blk > 32) ? 2 * env.blk + 10 : 40;
    int unsigned depth = (env.blk > 32) ? 3 * env.chunk_bytes + 40 : 200;
    depth = depth * 8 / tmx_fp::operand_bits(job.fmt_a);
    set_matrix(job, $urandom_range(3, 1), $urandom_range(limit, 1), $urandom_range(limit, 1),
               $urandom_range(depth, 1));
    return job;
  endfunction

  function tmx_nn_job random_bkn(tmx_pair_e pair);
    tmx_nn_job job = nn_job(OP_GEMM, pair);
    int unsigned limit = (env.blk > 32) ? 2 * env.blk + 10 : 70;
    int unsigned depth = (env.blk > 32) ? 3 * env.chunk_bytes + 40 : 400;
    depth = depth * 8 / tmx_fp::operand_bits(job.fmt_a);
    set_matrix(job, 1, $urandom_range(limit, 1), $urandom_range(limit, 1), $urandom_range(depth, 1));
    return job;
  endfunction

  // K x N B drawn by transposer set. Each element width takes its own turns
  // through the last-set row counts (a whole set, one row, all but one,
  // another odd or even count) and through the group counts of a block
  // column (one, even, odd, all), and the values inside a class are random.
  // N is now and then behind a whole block column and K behind a whole chunk.
  // A batch of 0 draws 1 to 3 ATTN_PV entries.
  function tmx_nn_job random_trans(tmx_pair_e pair, int unsigned max_m, int unsigned batch);
    int opcode = ($urandom_range(1) == 0) ? OP_ATTN_PV : OP_GEMM;
    tmx_nn_job job = nn_job(opcode, pair);
    int bits = tmx_fp::operand_bits(job.fmt_b);
    int width = (bits == 4) ? 0 : (bits == 8) ? 1 : 2;
    int unsigned turn = trans_turn[width];
    int unsigned set_rows = 256 / bits;
    int unsigned chunk_k = env.chunk_bytes * 8 / bits;
    int max_groups = (env.blk * bits + 255) / 256;
    int groups;
    int unsigned last;
    int unsigned columns;
    int unsigned k;
    int unsigned n;
    trans_turn[width]++;

    case (turn % 5)
      0: last = set_rows;
      1: last = 1;
      2: last = set_rows - 1;
      3: last = 2 * $urandom_range(set_rows / 2 - 2, 1) + 1;
      default: last = 2 * $urandom_range(set_rows / 2 - 1, 1);
    endcase
    k = last;
    if ($urandom_range(1) != 0) k += set_rows * $urandom_range(chunk_k / set_rows - 1, 1);
    if ($urandom_range(2) == 0) k += chunk_k;

    // Even and odd counts below the maximum (2, 4, 6 and 3, 5, 7 for 16-bit elements)
    case ((turn + trans_group_offset) % 4)
      0: groups = 1;
      1: groups = (max_groups >= 3) ? 2 * $urandom_range((max_groups - 1) / 2, 1) : max_groups;
      2: groups = (max_groups >= 4) ? 2 * $urandom_range((max_groups - 2) / 2, 1) + 1 : 1;
      default: groups = max_groups;
    endcase
    columns = set_rows * (groups - 1);
    columns += ($urandom_range(3) == 0) ? set_rows : $urandom_range(set_rows - 1, 1);
    // A 4-bit set is 64 columns wide, wider than a layout-build block
    if (columns > env.blk) columns = $urandom_range(env.blk, 1);
    n = ($urandom_range(2) == 0) ? env.blk + columns : columns;

    if (batch == 0) batch = $urandom_range(3, 1);
    set_matrix(job, (opcode == OP_ATTN_PV) ? batch : 1, $urandom_range(max_m, 1), n, k);
    return job;
  endfunction

  // Pads that keep the K x N row stride, the scale row stride and the batch
  // stride off a multiple of their rows
  function void odd_strides(tmx_nn_job job);
    longint unsigned row = tmx_fp::row_bytes(tmx_fp::operand_bits(job.fmt_b), job.n);
    job.b_pad = $urandom_range(200, 1);
    if (row > 1 && (row + job.b_pad) % row == 0) job.b_pad++;
    job.sb_pad = $urandom_range(70, 1);
    if (job.n > 1 && (job.n + job.sb_pad) % job.n == 0) job.sb_pad++;
    job.batch_pad = $urandom_range(200, 1);
  endfunction

  // The new job kinds need the whole specification, whatever the release list says
  function void full_semantics();
    env.model.full_acceptance = 1'b1;
  endfunction

  task automatic nn_batch(string label, tmx_gemm_job jobs[$], longint budget = 600000);
    last_irq(jobs);
    env.submit(jobs);
    env.run_and_check(label, budget);
  endtask

  // Random convolution, attention and K x N GEMM jobs. +KIND picks one kind,
  // or mix (no K x N B) and mixkn (K x N B only) with plain GEMMs between.
  // trans draws ATTN_PV and b_kn jobs shaped by transposer set.
  // +FORMATS (any, plain or mx) limits the operands of CONV, ATTN_PV and b_kn,
  // and each takes every operand pair in turn from a random first one.
  // +STRIDE=odd pads every K x N B off a multiple of its row, +PV_BATCH fixes
  // the ATTN_PV entries of trans jobs and +ROWS caps their M.
  task automatic test_nn_random();
    int batches;
    string kind;
    string formats;
    string stride;
    int unsigned pv_batch;
    int unsigned rows;
    if (!$value$plusargs("BATCHES=%d", batches)) batches = 4;
    if (!$value$plusargs("KIND=%s", kind)) kind = "mix";
    if (!$value$plusargs("FORMATS=%s", formats)) formats = "any";
    if (!$value$plusargs("STRIDE=%s", stride)) stride = "any";
    if (!$value$plusargs("PV_BATCH=%d", pv_batch)) pv_batch = 0;
    if (!$value$plusargs("ROWS=%d", rows)) rows = (env.blk > 32) ? 2 * env.blk + 10 : 40;
    if (formats != "any" && formats != "plain" && formats != "mx" && formats != "each")
      tmx_report::error($sformatf("unknown operand set %s", formats));
    if (stride != "any" && stride != "odd") tmx_report::error($sformatf("unknown stride kind %s", stride));
    if (formats == "each") pair_turn = $urandom_range(6);
    if (kind == "trans") begin
      foreach (trans_turn[w]) trans_turn[w] = $urandom_range(4);
      trans_group_offset = $urandom_range(3);
    end
    memory_mode_from_plusargs();
    full_semantics();
    start(6);
    for (int b = 0; b < batches; b++) begin
      tmx_gemm_job jobs[$];
      int count = 1 + $urandom_range(2);
      for (int i = 0; i < count; i++) begin
        string this_kind = kind;
        if (kind == "mix") begin
          case ($urandom_range(2))
            0: this_kind = "conv";
            1: this_kind = "qk";
            default: this_kind = "gemm";
          endcase
        end
        if (kind == "mixkn") begin
          case ($urandom_range(2))
            0: this_kind = "pv";
            1: this_kind = "bkn";
            default: this_kind = "gemm";
          endcase
        end
        begin
          tmx_nn_job job = null;
          case (this_kind)
            "conv": jobs.push_back(random_conv(next_pair(35, formats)));
            "qk": jobs.push_back(random_attention(OP_ATTN_QK, random_pair(30)));
            "pv": job = random_attention(OP_ATTN_PV, next_pair(30, formats));
            "bkn": job = random_bkn(next_pair(30, formats));
            "trans": job = random_trans(next_pair(30, formats), rows, pv_batch);
            "gemm": jobs.push_back(env.random_fp_job());
            default: tmx_report::error($sformatf("unknown job kind %s", this_kind));
          endcase
          if (job != null) begin
            if (stride == "odd") odd_strides(job);
            jobs.push_back(job);
          end
        end
      end
      nn_batch($sformatf("%s batch %0d", kind, b), jobs);
      if ($urandom_range(2) == 0) env.axi.set_mode_random($urandom_range(5));
    end
  endtask

  // INT8 convolutions with strides, dilations, padding and channel tails, for ConvInteger
  task automatic test_conv_int8();
    memory_mode_from_plusargs();
    full_semantics();
    start(6);
    for (int round = 0; round < 5; round++) begin
      tmx_gemm_job jobs[$];
      tmx_nn_job job = nn_job(OP_CONV, PAIR_INT8);
      job.fmt_d = (round % 2 == 0) ? OUT_INT32 : OUT_INT8;
      job.init = (round == 1) ? INIT_ZERO : INIT_BIAS;
      job.act = (round == 3) ? ACT_CLAMP : (round == 1) ? ACT_RELU : ACT_NONE;
      case (round)
        0: set_conv(job, 2, 7, 6, 40, 20, 3, 3, 2, 2, 1, 1, 1, 1);
        1: set_conv(job, 1, 9, 8, 3, 33, 3, 3, 1, 1, 2, 2, 2, 2);
        2: set_conv(job, 2, 6, 7, 33, 9, 1, 1, 2, 2, 1, 1, 0, 0);
        3: set_conv(job, 1, 8, 7, 17, 12, 5, 3, 1, 2, 2, 1, 2, 1);
        default: set_conv(job, 3, 4, 5, 64, 7, 2, 2, 2, 1, 1, 3, 1, 0);
      endcase
      jobs.push_back(job);
      nn_batch($sformatf("conv int8 %0d", round), jobs);
    end
  endtask

  // INT8 GEMM with B stored K x N, for MatMulInteger
  task automatic test_gemm_bkn_int8();
    memory_mode_from_plusargs();
    full_semantics();
    start(6);
    for (int round = 0; round < 4; round++) begin
      tmx_gemm_job jobs[$];
      tmx_nn_job job = nn_job(OP_GEMM, PAIR_INT8);
      job.fmt_d = (round % 2 == 0) ? OUT_INT32 : OUT_INT8;
      job.init = (round < 2) ? INIT_ZERO : INIT_BIAS;
      job.act = ACT_NONE;
      case (round)
        0: set_matrix(job, 1, env.blk + 5, env.blk + 3, 2 * env.chunk_bytes + 9);
        1: set_matrix(job, 1, 7, 45, 70);
        2: set_matrix(job, 1, 2 * env.blk, 3, env.chunk_bytes);
        default: set_matrix(job, 1, 13, 2 * env.blk + 1, 33);
      endcase
      jobs.push_back(job);
      nn_batch($sformatf("gemm b_kn int8 %0d", round), jobs);
    end
  endtask

  // 3x3 MXE4M3 convolution over 48 channels, activation scales drawn per pixel and block
  task automatic test_conv_mxfp8_c48();
    memory_mode_from_plusargs();
    full_semantics();
    start(4);
    for (int round = 0; round < 2; round++) begin
      tmx_gemm_job jobs[$];
      tmx_nn_job job = nn_job(OP_CONV, PAIR_MX8);
      job.fmt_a = FMT_MXE4M3;
      job.fmt_b = (round == 0) ? FMT_MXE4M3 : FMT_MXE5M2;
      job.acc = ACC_FP32;
      job.fmt_d = (round == 0) ? OUT_FP32 : OUT_BF16;
      job.init = INIT_ZERO;
      job.act = ACT_NONE;
      job.a_profile = PROF_TYPICAL;
      job.b_profile = PROF_TYPICAL;
      job.sb_kind = SCALE_NEAR;
      job.pixel_scales = 1'b1;
      set_conv(job, 1, 6, 6, 48, 40, 3, 3, 1, 1, 1, 1, 1, 1);
      unit_scales(job);
      jobs.push_back(job);
      nn_batch($sformatf("mxfp8 conv 3x3 c48 %0d", round), jobs);
    end
  endtask

  // MX operands with B stored K x N, one B scale group per 32 K rows, and a
  // transposed B whose scales take the extreme values 0, 254 and 0xFF
  task automatic directed_kn_mx();
    tmx_gemm_job jobs[$];
    tmx_nn_job job = nn_job(OP_ATTN_PV, PAIR_MX8);
    tmx_nn_job extreme;
    set_matrix(job, 2, env.blk + 5, env.blk + 3, 2 * env.chunk_bytes + 40);
    jobs.push_back(job);
    job = nn_job(OP_GEMM, PAIR_MXFP4);
    set_matrix(job, 1, 37, 2 * env.blk + 1, 6 * env.chunk_bytes + 64);
    jobs.push_back(job);
    extreme = nn_job(OP_GEMM, PAIR_MX8);
    extreme.sb_kind = SCALE_ENDS;
    set_matrix(extreme, 1, 19, env.blk + 9, 3 * env.chunk_bytes + 17);
    jobs.push_back(extreme);
    last_irq(jobs);
    env.submit(jobs, 1'b0);

    // Scale bytes at SB + (k div 32) * sb_stride + n: 0 and 254 in one group row, a NaN scale in another
    for (int unsigned n = 0; n < extreme.n; n++) begin
      env.poke_byte(extreme.sb_address + addr_t'(n), (n % 2 == 0) ? 8'd0 : 8'd254);
    end
    env.poke_byte(extreme.sb_address + addr_t'(2 * extreme.sb_stride + extreme.n / 2), 8'hFF);
    env.doorbell();
    env.run_and_check("directed MX K x N");
  endtask

  // A few of each kind at the build's block size; +KIND=kn runs the K x N B ones
  task automatic test_nn_directed();
    string kind;
    if (!$value$plusargs("KIND=%s", kind)) kind = "";
    memory_mode_from_plusargs();
    full_semantics();
    start(6);
    if (kind == "kn") begin
      tmx_gemm_job jobs[$];
      tmx_nn_job job = nn_job(OP_ATTN_PV, PAIR_BF16);
      set_matrix(job, 3, 20, env.blk + 4, 40);
      jobs.push_back(job);
      job = nn_job(OP_GEMM, PAIR_INT8);
      job.fmt_d = OUT_INT32;
      job.act = ACT_NONE;
      set_matrix(job, 1, env.blk + 3, env.blk + 17, env.chunk_bytes + 30);
      jobs.push_back(job);
      job = nn_job(OP_GEMM, PAIR_FP4);
      set_matrix(job, 1, 33, 71, 4 * env.chunk_bytes + 64);
      jobs.push_back(job);
      nn_batch("directed K x N", jobs);
      directed_kn_mx();
      return;
    end
    begin
      tmx_gemm_job jobs[$];
      tmx_nn_job job = nn_job(OP_CONV, PAIR_INT8);
      job.fmt_d = OUT_INT8;
      job.init = INIT_BIAS;
      job.act = ACT_RELU;
      set_conv(job, 2, 10, 9, 40, 37, 3, 3, 1, 1, 1, 1, 1, 1);
      jobs.push_back(job);
      job = nn_job(OP_CONV, PAIR_FP8);
      set_conv(job, 1, 7, 7, 48, 20, 3, 3, 2, 2, 1, 1, 1, 1);
      jobs.push_back(job);
      nn_batch("directed conv", jobs);
    end
    begin
      tmx_gemm_job jobs[$];
      tmx_nn_job job = nn_job(OP_ATTN_QK, PAIR_FP8);
      set_matrix(job, 2, env.blk + 9, env.blk - 3, 70);
      jobs.push_back(job);
      job = nn_job(OP_ATTN_QK, PAIR_MX8);
      set_matrix(job, 3, 20, env.blk + 4, 2 * env.chunk_bytes + 40);
      jobs.push_back(job);
      nn_batch("directed attention", jobs);
    end
  endtask

  // Load rates, in bytes of scratchpad operand per cycle of the stream and in bus bytes

  function void report_rate(string name, int id, longint unsigned operand_bytes);
    longint first = env.axi.id_first_ar[id];
    longint last = env.axi.id_last_r[id];
    real cycles;
    if (first < 0 || last < first) begin
      tmx_report::error($sformatf("%s: no reads on ID %0d", name, id));
      return;
    end
    cycles = real'(last - first + 1);
    tmx_report::info($sformatf(
                     "%s: ID %0d from cycle %0d to %0d, %0d beats, %0d operand bytes",
                     name,
                     id,
                     first,
                     last,
                     env.axi.id_beats[id],
                     operand_bytes
                     ));
    $display("RESULT %s_operand_bytes_per_cycle = %0.2f bytes/cycle (no stated target)", name,
             real'(operand_bytes) / cycles);
    $display("RESULT %s_bus_bytes_per_cycle = %0.2f bytes/cycle (no stated target)", name,
             real'(env.axi.id_beats[id] * 64) / cycles);
  endfunction

  task automatic rate_job(tmx_gemm_job job, string label);
    tmx_gemm_job jobs[$];
    job.a_pad = 0;
    job.b_pad = 0;
    job.d_pad = 0;
    job.a_offset = 0;
    job.b_offset = 0;
    job.d_offset = 0;
    job.irq = 1'b1;
    jobs.push_back(job);
    env.submit(jobs, 1'b0);
    env.axi.clear_stats();
    env.doorbell();
    env.run_and_check(label, 2000000);
  endtask

  // Eight rows of A keep compute short, so the B stream sets the pace
  task automatic test_load_rate_trans_b();
    int unsigned columns = env.blk;
    int unsigned depth = 4 * env.chunk_bytes;
    tmx_nn_job job;
    tmx_gemm_job packed_job;
    env.axi.set_mode_fixed();
    full_semantics();
    start(4);
    job = nn_job(OP_GEMM, PAIR_INT8);
    job.fmt_d = OUT_INT32;
    job.init = INIT_ZERO;
    job.act = ACT_NONE;
    set_matrix(job, 1, 8, columns, depth);
    rate_job(job, "transposed B rate");
    report_rate("load_rate_transposed_b", 2, longint'(columns) * depth);
    packed_job = shaped(8, columns, depth, OUT_INT32);
    packed_job.b_layout = B_PACKED;
    rate_job(packed_job, "packed B rate");
    report_rate("load_rate_packed_b", 2, longint'(columns) * depth);
  endtask

  // Eight output channels keep compute short, so the A stream sets the pace
  task automatic test_load_rate_im2col_a();
    tmx_nn_job job;
    tmx_gemm_job plain;
    int unsigned side = (env.blk > 32) ? 16 : 8;
    full_semantics();
    env.axi.set_mode_fixed();
    start(4);
    job = nn_job(OP_CONV, PAIR_INT8);
    job.fmt_d = OUT_INT32;
    job.init = INIT_ZERO;
    job.act = ACT_NONE;
    set_conv(job, 1, side, side, 64, 8, 3, 3, 1, 1, 1, 1, 1, 1);
    rate_job(job, "im2col A rate");
    report_rate("load_rate_im2col_a", 1, longint'(job.m) * job.k);
    plain = shaped(job.m, 8, job.k, OUT_INT32);
    rate_job(plain, "row-major A rate");
    report_rate("load_rate_row_major_a", 1, longint'(plain.m) * plain.k);
  endtask

  // Fences: writes reach memory only with their response, which comes late

  task automatic test_fence_long_write();
    full_semantics();
    memory_mode_from_plusargs();
    env.axi.commit_at_response = 1'b1;
    env.axi.write_latency_fixed = 400 + $urandom_range(200);
    start(8);
    for (int round = 0; round < 3; round++) begin
      tmx_gemm_job jobs[$];
      tmx_gemm_job first = shaped(env.blk + 3, 20 + $urandom_range(30), 40 + $urandom_range(60),
                                  OUT_INT8, INIT_BIAS, ACT_NONE);
      tmx_gemm_job second = shaped(5 + $urandom_range(20), 3 + $urandom_range(30), first.n,
                                   OUT_INT32, INIT_ZERO);
      tmx_sem_job fence = new(OP_FENCE);
      first.irq = 1'b0;
      second.irq = 1'b1;
      env.place(first);
      env.place(second);
      // The second job's A is the first job's output, a partial view of it in round 2
      second.a_address = first.d_address;
      second.a_stride = first.d_stride;
      jobs.push_back(first);
      if (round == 1) jobs.push_back(fence);
      else second.fence = 1'b1;
      jobs.push_back(second);
      foreach (jobs[i]) begin
        env.write_descriptor(jobs[i], env.tail);
        env.tail = env.advance(env.tail);
        tmx_report::info($sformatf("job at slot %0d: %s", jobs[i].ring_index, jobs[i].describe()));
      end
      env.doorbell();
      env.run_and_check($sformatf("fence with late write response %0d", round));
    end
  endtask

  // Semaphores: the testbench is a second engine on the same memory words

  function addr_t semaphore_word();
    addr_t word = env.allocate(128, 0) + addr_t'(4 * $urandom_range(15));
    env.poke_word(word, 32'h0);
    return word;
  endfunction

  task automatic wait_word(addr_t address, bit [31:0] value, longint budget, string label,
                           output bit ok);
    longint deadline = ctl.cycle + budget;
    ok = 1'b0;
    while (ctl.cycle < deadline) begin
      if (env.mem.read_word(address) == value) begin
        ok = 1'b1;
        break;
      end
      env.cycles(10);
    end
    if (!ok)
      tmx_report::error($sformatf(
                        "%s: word %h never became %h (holds %h)",
                        label,
                        address,
                        value,
                        env.mem.read_word(address)
                        ));
  endtask

  // Rounds of: the engine computes and signals, the testbench consumes and
  // answers, the engine waits for the answer and consumes the testbench's data
  task automatic test_sem_producer_consumer();
    full_semantics();
    memory_mode_from_plusargs();
    // Late write responses with late commits: a signal that overtakes the
    // producer's stores shows up before the producer's output does
    env.axi.commit_at_response = 1'b1;
    env.axi.write_latency_min = 100;
    env.axi.write_latency_max = 300;
    start(8);
    for (int round = 0; round < 3; round++) begin
      tmx_gemm_job jobs[$];
      tmx_ring_result stage;
      tmx_ring_result rest;
      addr_t ready_word = semaphore_word();
      addr_t answer_word = semaphore_word();
      bit [31:0] token = 32'h5E00_0000 | 32'(round);
      tmx_gemm_job producer = shaped(env.blk + 2, 12 + $urandom_range(20), 40 + $urandom_range(50),
                                     OUT_INT8, INIT_BIAS);
      tmx_gemm_job consumer = shaped(9 + $urandom_range(20), 5 + $urandom_range(20), producer.n,
                                     OUT_INT32, INIT_ZERO);
      tmx_sem_job signal = new(OP_SEM_SIGNAL, ready_word, token);
      tmx_sem_job wait_answer = new(OP_SEM_WAIT, answer_word, token + 32'h100);
      bit ok;
      bit seen;
      bit [31:0] value;
      byte unsigned answer[];
      producer.irq = 1'b0;
      consumer.irq = 1'b1;
      wait_answer.mask = (round == 2) ? 32'h0000_FFFF : '1;
      env.place(producer);
      env.place(consumer);
      jobs.push_back(producer);
      jobs.push_back(signal);
      jobs.push_back(wait_answer);
      jobs.push_back(consumer);
      foreach (jobs[i]) begin
        env.write_descriptor(jobs[i], env.tail);
        env.tail = env.advance(env.tail);
        tmx_report::info($sformatf("job at slot %0d: %s", jobs[i].ring_index, jobs[i].describe()));
      end
      env.axi.watch(consumer.a_address, consumer.a_bytes, "consumer A before the answer");
      env.doorbell();

      // The model stops at the wait, with the producer's output and the signal in its image
      stage = env.predict();
      if (!stage.waiting || stage.head != wait_answer.ring_index)
        tmx_report::error($sformatf("sem round %0d: model did not stop at the wait", round));
      wait_word(ready_word, token, 200000, $sformatf("sem round %0d signal", round), ok);
      if (!ok) break;
      env.check_image($sformatf("sem round %0d at the signal", round));
      env.cycles(200 + $urandom_range(400));
      env.axil.read(REG_RING_HEAD, value);
      if (value != wait_answer.ring_index)
        tmx_report::error($sformatf(
                          "sem round %0d: head %0d while the wait at %0d cannot pass",
                          round,
                          value,
                          wait_answer.ring_index
                          ));

      // Second engine: the consumer's A is the producer's output with every byte negated
      answer = new[consumer.a_bytes];
      foreach (answer[i]) begin
        longint unsigned row = i / consumer.a_stride;
        longint unsigned col = i % consumer.a_stride;
        answer[i] = env.mem.read_byte(producer.d_address + addr_t'(row * producer.d_stride + col));
        answer[i] = 8'(-answer[i]);
      end
      env.poke(consumer.a_address, answer);
      env.axi.unwatch();
      // A word that matches only under the mask in the last round
      env.poke_word(answer_word, (round == 2) ? (token + 32'h100) | 32'hAB00_0000 : token + 32'h100);

      rest = env.model.run(env.ring_base, env.ring_size, wait_answer.ring_index, env.tail);
      rest.retired += stage.retired;
      env.wait_irq(200000, seen);
      if (!seen) tmx_report::error($sformatf("sem round %0d: no interrupt after the answer", round));
      env.axil.read(REG_IRQ_STATUS, value);
      env.axil.write(REG_IRQ_STATUS, value);
      if (value & (IRQ_ERROR | IRQ_ABORT))
        tmx_report::error($sformatf("sem round %0d: IRQ_STATUS %h", round, value));
      env.finish_batch($sformatf("sem round %0d", round), rest);
    end
  endtask

  // A wait that never matches is aborted; no later job loads, and a restart completes it
  task automatic test_sem_wait_abort();
    tmx_gemm_job jobs[$];
    addr_t word = semaphore_word();
    tmx_sem_job wait_job = new(OP_SEM_WAIT, word, 32'h0000_0002);
    tmx_gemm_job later = shaped(env.blk + 1, 14, 60, OUT_INT8, INIT_BIAS);
    tmx_gemm_job earlier = shaped(10, 9, 50, OUT_INT32);
    longint polls[$];
    bit [31:0] status;
    full_semantics();
    memory_mode_from_plusargs();
    env.axi.drain_expected = 1'b1;
    start(8);
    wait_job.mask = 32'h0000_0002;
    env.poke_word(word, 32'hFFFF_FFFD);
    earlier.irq = 1'b0;
    later.irq = 1'b1;
    jobs.push_back(earlier);
    jobs.push_back(wait_job);
    jobs.push_back(later);
    env.submit(jobs, 1'b0);
    env.forbid_reads(later, "job behind a waiting semaphore");
    env.axi.log_reads = 1'b1;
    env.axi.ar_log.delete();
    env.doorbell();
    env.cycles(3000 + $urandom_range(2000));
    env.axil.read(REG_RING_HEAD, status);
    if (status != wait_job.ring_index)
      tmx_report::error($sformatf("sem abort: head %0d, the wait is at %0d", status, wait_job.ring_index));

    // Polls of the word, at least 64 cycles from the end of one to the next
    begin
      longint last_done = -1;
      foreach (env.axi.ar_log[i]) begin
        tmx_read_record record = env.axi.ar_log[i];
        if (record.id != 0 || record.address != {word[39:6], 6'd0}) continue;
        if (last_done >= 0 && record.cycle - last_done < 64)
          tmx_report::error($sformatf(
                            "sem abort: poll at %0d only %0d cycles after the previous one ended",
                            record.cycle,
                            record.cycle - last_done
                            ));
        polls.push_back(record.cycle);
        last_done = record.done_cycle;
      end
    end
    tmx_report::info($sformatf("sem abort: %0d polls before the abort", polls.size()));
    if (polls.size() < 3) tmx_report::error("sem abort: fewer than 3 polls of the semaphore word");

    // No poll once the drain has begun; the register write itself takes a few cycles
    begin
      longint abort_cycle = ctl.cycle;
      abort_now("sem abort");
      foreach (env.axi.ar_log[i]) begin
        if (env.axi.ar_log[i].id == 0 && env.axi.ar_log[i].address == {word[39:6], 6'd0} &&
            env.axi.ar_log[i].cycle > abort_cycle + 20)
          tmx_report::error($sformatf(
                            "sem abort: poll at %0d after the abort at %0d",
                            env.axi.ar_log[i].cycle,
                            abort_cycle
                            ));
      end
    end
    env.axi.log_reads = 1'b0;
    env.axil.expect_reg(REG_RING_HEAD, wait_job.ring_index, 32'hFFFF, "sem abort head at the wait");
    env.axi.unwatch();
    env.poke_word(word, 32'h0000_0002);
    env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
    env.run_and_check("sem abort restart");
  endtask

  // The semaphore write fails: the signal is the failing job, earlier jobs retire
  task automatic test_sem_signal_slverr();
    full_semantics();
    memory_mode_from_plusargs();
    env.axi.drain_expected = 1'b1;
    start(8);
    for (int round = 0; round < 2; round++) begin
      tmx_gemm_job jobs[$];
      addr_t word = semaphore_word();
      tmx_sem_job signal = new(OP_SEM_SIGNAL, word, 32'hC0DE_0000 + 32'(round));
      tmx_gemm_job earlier = shaped(env.blk + 4, 17, 70, OUT_INT8, INIT_BIAS);
      tmx_gemm_job later = shaped(12, 10, 40, OUT_INT32);
      bit seen;
      bit [31:0] status;
      bit [31:0] low;
      bit [31:0] high;
      earlier.irq = 1'b0;
      signal.irq = 1'b0;
      later.irq = 1'b1;
      jobs.push_back(earlier);
      jobs.push_back(signal);
      jobs.push_back(later);
      env.submit(jobs, 1'b0);
      env.axi.write_errors[word[39:6]] = (round == 0) ? 2'b10 : 2'b11;
      env.axi.error_bursts.delete();
      env.doorbell();
      env.wait_irq(200000, seen);
      while (seen) begin
        env.axil.read(REG_IRQ_STATUS, status);
        env.axil.write(REG_IRQ_STATUS, status);
        if (status & (IRQ_ERROR | IRQ_ABORT)) break;
        env.wait_irq(200000, seen);
      end
      if (!seen || !(status & IRQ_ERROR))
        tmx_report::error($sformatf("sem slverr %0d: no error interrupt", round));
      env.axil.read(REG_ERR_ADDR_LO, low);
      env.axil.read(REG_ERR_ADDR_HI, high);
      if ({high[7:0], low} != word)
        tmx_report::error($sformatf(
                          "sem slverr %0d: ERR_ADDR %h, the semaphore word is at %h",
                          round,
                          {high[7:0], low},
                          word
                          ));
      settle_halt($sformatf("sem slverr %0d", round), (round == 0) ? ERR_WR_SLVERR : ERR_WR_DECERR);
      env.axil.expect_reg(REG_RING_HEAD, signal.ring_index, 32'hFFFF, "sem slverr head at the signal");
      env.axi.write_errors.delete();
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
      env.run_and_check($sformatf("sem slverr %0d restart", round));
      if (env.mem.read_word(word) != signal.value)
        tmx_report::error($sformatf("sem slverr %0d: word not written after restart", round));
    end
  endtask

  // A quiesce request while a wait polls is denied, and accepted once the ring is idle
  task automatic test_sem_wait_qchannel();
    tmx_gemm_job jobs[$];
    addr_t word = semaphore_word();
    tmx_sem_job wait_job = new(OP_SEM_WAIT, word, 32'h0000_0077);
    tmx_gemm_job later = shaped(11, 13, 45, OUT_INT32);
    bit denied = 1'b0;
    bit accepted;
    full_semantics();
    memory_mode_from_plusargs();
    start(4);
    later.irq = 1'b1;
    jobs.push_back(wait_job);
    jobs.push_back(later);
    env.submit(jobs);
    env.cycles(400 + $urandom_range(600));
    ctl.qreqn = 1'b0;
    for (int i = 0; i < 50; i++) begin
      @(negedge ctl.clk);
      if (!ctl.qacceptn) tmx_report::error("sem qch: accepted while a wait polls");
      if (ctl.qdeny) begin
        denied = 1'b1;
        break;
      end
    end
    @(posedge ctl.clk);
    #1;
    if (!denied) tmx_report::error("sem qch: no deny within 50 cycles");
    if (!ctl.qactive) tmx_report::error("sem qch: qactive low while a wait polls");
    env.cycles(500);
    if (!ctl.qdeny || !ctl.qacceptn) tmx_report::error("sem qch: deny not held");
    ctl.qreqn = 1'b1;
    env.cycles(10);
    if (ctl.qdeny) tmx_report::error("sem qch: qdeny stuck after qreqn rose");
    env.poke_word(word, 32'h0000_0077);
    env.run_and_check("sem qch wait released");
    env.cycles(20);
    quiesce("sem qch after the wait", accepted);
    if (!accepted) tmx_report::error("sem qch: idle block did not accept");
    wake("sem qch after the wait");
  endtask
  // An abort while the signal waits for an older job leaves the word alone
  task automatic test_sem_signal_abort();
    full_semantics();
    memory_mode_from_plusargs();
    env.axi.drain_expected = 1'b1;
    start(8);
    for (int round = 0; round < 2; round++) begin
      tmx_gemm_job jobs[$];
      addr_t word = semaphore_word();
      tmx_sem_job signal = new(OP_SEM_SIGNAL, word, 32'hAB00_0000 + 32'(round));
      tmx_gemm_job earlier = shaped(2 * env.blk, env.blk + 7, 3 * env.chunk_bytes, OUT_INT32);
      bit [31:0] value;
      earlier.irq = 1'b0;
      signal.irq = 1'b1;
      jobs.push_back(earlier);
      jobs.push_back(signal);
      env.submit(jobs);
      env.cycles(200 + $urandom_range(600));
      env.axil.read(REG_RING_HEAD, value);
      if (value != earlier.ring_index) begin
        tmx_report::error($sformatf("sem abort %0d: the first job retired before the abort", round));
      end
      abort_now($sformatf("sem signal abort %0d", round));
      env.axil.read(REG_RING_HEAD, value);
      if (value == earlier.ring_index && env.mem.read_word(word) != 32'h0)
        tmx_report::error($sformatf(
                          "sem abort %0d: word %h written while an earlier job had not retired",
                          round,
                          env.mem.read_word(word)
                          ));
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
      env.run_and_check($sformatf("sem signal abort %0d restart", round));
    end
  endtask

  // Each descriptor that the full specification rejects halts the ring at
  // itself. With +RELEASE the kinds are MX operands on ATTN_PV and on b_kn,
  // which an earlier release rejected, and they must run to the model's
  // result, and a 2:4 sparse GEMM, which this release rejects.
  task automatic test_reject_nn();
    bit release_list = $test$plusargs("RELEASE");
    if (!release_list) full_semantics();
    memory_mode_from_plusargs();
    start(6);
    for (int kind = release_list ? 8 : 0; kind < (release_list ? 11 : 7); kind++) begin
      tmx_gemm_job jobs[$];
      tmx_gemm_job bad;
      tmx_ring_result expected;
      int code;
      jobs.push_back(shaped(9, 11, 70, OUT_INT32));
      case (kind)
        0: begin
          tmx_nn_job conv = nn_job(OP_CONV, PAIR_FP4);
          set_conv(conv, 1, 4, 4, 7, 5, 3, 3, 1, 1, 1, 1, 1, 1);
          bad = conv;
          code = ERR_SHAPE;
        end
        1: begin
          tmx_nn_job conv = nn_job(OP_CONV, PAIR_INT8);
          set_conv(conv, 1, 6, 6, 8, 5, 3, 3, 1, 1, 1, 1, 1, 1);
          conv.init = INIT_PRIOR;
          bad = conv;
          code = ERR_FORMAT;
        end
        2: begin
          tmx_nn_job attention = nn_job(OP_ATTN_QK, PAIR_INT8);
          set_matrix(attention, 2, 7, 9, 40);
          attention.init = INIT_PRIOR;
          bad = attention;
          code = ERR_FORMAT;
        end
        3: begin
          tmx_nn_job attention = nn_job(OP_ATTN_QK, PAIR_FP8);
          set_matrix(attention, 1, 7, 9, 40);
          bad = attention;
          code = ERR_SHAPE;
        end
        4: begin
          tmx_sem_job misaligned = new(OP_SEM_SIGNAL, semaphore_word() + 40'd2, 32'h1);
          bad = misaligned;
          code = ERR_SHAPE;
        end
        5: begin
          tmx_nn_job conv = nn_job(OP_CONV, PAIR_INT8);
          set_conv(conv, 1, 6, 6, 8, 5, 3, 3, 1, 1, 1, 1, 1, 1);
          conv.kernel_w = 0;
          bad = conv;
          code = ERR_SHAPE;
        end
        6: begin
          tmx_nn_job conv = nn_job(OP_CONV, PAIR_INT8);
          set_conv(conv, 1, 6, 6, 8, 5, 3, 3, 1, 1, 1, 1, 1, 1);
          bad = conv;
          code = ERR_SHAPE;
        end
        7: begin
          tmx_nn_job conv = nn_job(OP_CONV, PAIR_MX8);
          set_conv(conv, 1, 5, 5, 40, 6, 3, 3, 1, 1, 1, 1, 1, 1);
          bad = conv;
          code = ERR_FORMAT;
        end
        8: begin
          tmx_nn_job kn = nn_job(OP_GEMM, PAIR_MXFP4);
          set_matrix(kn, 1, 9, 12, 70);
          bad = kn;
          code = ERR_NONE;
        end
        9: begin
          tmx_nn_job attention = nn_job(OP_ATTN_PV, PAIR_MX8);
          set_matrix(attention, 2, 7, 9, 40);
          bad = attention;
          code = ERR_NONE;
        end
        default: begin
          tmx_nn_job sparse_gemm = nn_job(OP_GEMM, PAIR_INT8);
          set_matrix(sparse_gemm, 1, 9, 12, 70);
          sparse_gemm.sparse = 1'b1;
          bad = sparse_gemm;
          code = ERR_FORMAT;
        end
      endcase

      // This release runs MX operands on ATTN_PV and b_kn like any other pair
      if (code == ERR_NONE) begin
        jobs.push_back(bad);
        jobs.push_back(shaped(4, 4, 4, OUT_INT32));
        nn_batch($sformatf("release nn %0d", kind), jobs);
        continue;
      end
      bad.irq = 1'b0;
      jobs.push_back(bad);
      jobs.push_back(shaped(4, 4, 4, OUT_INT32));
      jobs[0].irq = 1'b0;
      jobs[2].irq = 1'b1;
      env.submit(jobs, 1'b0);
      // The environment takes a rejection of a generated job for a model fault
      env.fp_jobs.delete(bad.ring_index);
      if (bad.opcode != OP_SEM_SIGNAL) env.forbid_reads(bad, "rejected job");
      env.forbid_reads(jobs[2], "job after a rejected one");
      // Attention batch 0, and a convolution of 3 x 3000 x 2000 output pixels
      if (kind == 3)
        env.poke_word(env.ring_base + addr_t'(DESC_BYTES * bad.ring_index + 8), {8'd0, 24'(bad.k)});
      if (kind == 6) begin
        env.poke_word(env.ring_base + addr_t'(DESC_BYTES * bad.ring_index + 4), {16'd2000, 16'd3000});
        env.poke_word(env.ring_base + addr_t'(DESC_BYTES * bad.ring_index + 60),
                      {8'h00, 8'(bad.clamp_hi), 8'(bad.clamp_lo), 8'd3});
      end
      env.doorbell();
      expected = env.predict();
      if (expected.err_index != bad.ring_index || expected.err_code != code)
        tmx_report::error($sformatf(
                          "reject nn %0d: model gives code %0d at slot %0d, the specification %0d at %0d",
                          kind,
                          expected.err_code,
                          expected.err_index,
                          code,
                          bad.ring_index
                          ));
      wait_error($sformatf("reject nn %0d", kind), expected);
      begin
        tmx_gemm_job good[$];
        good.push_back(shaped(7, 5, 50, OUT_INT8, INIT_BIAS, ACT_CLAMP));
        env.place(good[0]);
        env.write_descriptor(good[0], bad.ring_index);
        env.axi.unwatch();
        env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
        env.run_and_check($sformatf("reject nn %0d restart", kind));
      end
    end
  endtask
endclass
