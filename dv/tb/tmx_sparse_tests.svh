// Top-level tests of 2:4 sparse B

typedef enum int {
  GROUP_DISTINCT,
  GROUP_EQUAL,
  GROUP_ZERO,
  GROUP_ONE,
  GROUP_TAIL
} tmx_group_kind_e;

// Kept values and index nibbles of one job's B, column by column, as the
// tests write them over the tensors that the environment placed
class tmx_sparse_b;
  int unsigned n;
  int unsigned groups;
  bit [7:0] values[];
  bit [3:0] nibbles[];

  function new(int unsigned columns, int unsigned depth);
    n = columns;
    groups = (depth + 3) / 4;
    values = new[n * 2 * groups];
    nibbles = new[n * groups];
  endfunction

  function bit [1:0] position(int unsigned col, int unsigned q, int slot);
    bit [3:0] nibble = nibbles[col*groups+q];
    return (slot == 0) ? nibble[1:0] : nibble[3:2];
  endfunction

  function bit [7:0] value(int unsigned col, int unsigned q, int slot);
    return values[col*2*groups+2*q+slot];
  endfunction
endclass

class tmx_sparse_tests extends tmx_ring_tests;
  // Index tiles load on the scale stream's AXI ID
  localparam int INDEX_ID = 3;

  function new(tmx_env environment);
    super.new(environment);
    env.trans_cov.image = env.model.image;
  endfunction

  task automatic run(string name);
    case (name)
      "sparse_equal_indices": test_sparse_groups("equal indices", GROUP_EQUAL);
      "sparse_zero_groups": test_sparse_zero_groups();
      "sparse_one_nonzero": test_sparse_groups("one nonzero", GROUP_ONE);
      "sparse_k_tail": test_sparse_k_tail();
      "sparse_conv_c3": test_sparse_conv_c3();
      "sparse_fp8_a_specials": test_sparse_a_specials();
      "sparse_index_error": test_sparse_index_error();
      "sparse_index_abort": test_sparse_index_abort();
      "sparse_index_qchannel": test_sparse_index_qchannel();
      "reject_sparse": test_reject_sparse();
      "sparse_dense_back_to_back": test_sparse_back_to_back();
      "sparse_random_chunks": test_sparse_random_chunks();
      "sparse_dense_equiv_sweep": test_sparse_equiv_sweep();
      "latency_sparse_64x64x64": test_sparse_latency64();
      "utilization_sparse_int8_256":
      test_util_sparse(PAIR_INT8, ACC_INT32, OUT_INT8, "int8_int8_out", 75.0);
      "utilization_sparse_fp8_256":
      test_util_sparse(PAIR_FP8, ACC_FP32, OUT_E4M3, "e4m3_e4m3_out", 75.0);
      "utilization_sparse_int8_int32out_256":
      test_util_sparse(PAIR_INT8, ACC_INT32, OUT_INT32, "int8_int32_out", 0.0);
      "utilization_sparse_fp8_fp32out_256":
      test_util_sparse(PAIR_FP8, ACC_FP32, OUT_FP32, "e4m3_fp32_out", 0.0);
      "utilization_sparse_conv3x3_c64": test_util_sparse_conv();
      "toggle_sparse_int8": test_toggle_sparse();
      default: super.run(name);
    endcase
  endtask

  // Job set-up

  function void make_sparse(tmx_fp_job job);
    job.sparse = 1'b1;
    job.b_kn = 1'b0;
    job.sp_pattern = SP_RANDOM;
    job.sp_packed = 1'b1;
    job.sp_a_special = SPA_NONE;
    job.force_ext = 1'b1;
  endfunction

  function tmx_fp_job sparse_gemm(tmx_pair_e pair, bit a_e5m2, bit b_e5m2, int unsigned m,
                                  int unsigned n, int unsigned k, int fmt_d,
                                  int init = INIT_ZERO, int act = ACT_NONE);
    int acc = (pair == PAIR_INT8) ? ACC_INT32 : ($urandom_range(1) ? ACC_FP32 : ACC_FP16);
    tmx_fp_job job = fp_job(pair, a_e5m2, b_e5m2, acc, m, n, k, fmt_d, init, act);
    make_sparse(job);
    return job;
  endfunction

  function tmx_nn_job sparse_conv(tmx_pair_e pair, int unsigned side, int unsigned c_in,
                                  int unsigned c_out, int unsigned stride);
    tmx_nn_job job = nn_job(OP_CONV, pair);
    set_conv(job, 1, side, side, c_in, c_out, 3, 3, stride, stride, 1, 1, 1, 1);
    make_sparse(job);
    return job;
  endfunction

  static function int random_output(tmx_pair_e pair);
    if (pair == PAIR_INT8) return $urandom_range(OUT_MXFP4, OUT_INT32);
    return $urandom_range(OUT_MXFP4, OUT_FP32);
  endfunction

  static function int random_act(int fmt_d);
    if (fmt_d == OUT_INT32 || fmt_d == OUT_INT8) return $urandom_range(ACT_CLAMP, ACT_NONE);
    return $urandom_range(ACT_LEAKY, ACT_NONE);
  endfunction

  function void random_pattern(tmx_fp_job job);
    case ($urandom_range(4))
      0: job.sp_pattern = SP_RANDOM;
      1: job.sp_pattern = SP_EQUAL;
      2: job.sp_pattern = SP_ZERO_GROUPS;
      3: job.sp_pattern = SP_ONE_NONZERO;
      default: job.sp_pattern = SP_MIXED;
    endcase
    job.sp_packed = ($urandom_range(3) != 0);
    if (job.fmt_a == FMT_INT8) return;
    case ($urandom_range(3))
      0: job.sp_a_special = SPA_NONE;
      1: job.sp_a_special = SPA_PRUNED;
      2: job.sp_a_special = SPA_KEPT;
      default: job.sp_a_special = SPA_BOTH;
    endcase
  endfunction

  // Addresses of the interface specification's 2:4 layout

  function addr_t value_address(tmx_fp_job job, int unsigned col, int unsigned j);
    int unsigned per_chunk = env.chunk_bytes / 2;
    return job.b_address + addr_t'(longint'(col % env.blk) * job.b_stride +
                                   longint'(col / env.blk) * job.b_blk_stride +
                                   longint'(j / per_chunk) * job.b_chunk_stride + j % per_chunk);
  endfunction

  function addr_t index_address(tmx_fp_job job, int unsigned col, int unsigned i);
    int unsigned per_chunk = env.chunk_bytes / 8;
    return job.sb_address + addr_t'(longint'(col % env.blk) * job.sb_stride +
                                    longint'(col / env.blk) * job.sb_blk_stride +
                                    longint'(i / per_chunk) * job.sb_chunk_stride + i % per_chunk);
  endfunction

  // Compressed B by group kind

  // Zero of INT8 is the zero byte, of FP8 either signed zero
  static function bit is_zero(int fmt, bit [7:0] bits);
    if (fmt == FMT_INT8) return bits == 0;
    return bits[6:0] == 0;
  endfunction

  static function bit [7:0] nonzero(int fmt);
    return 8'(tmx_fp::make(fmt, CLS_NORMAL, 1'b0));
  endfunction

  // Positions of a group that hold real data: inside K and, for a
  // convolution, inside the tap's channels
  function int unsigned live_positions(tmx_fp_job job, int unsigned q, ref bit [1:0] live[$]);
    tmx_nn_job conv;
    bit is_conv = 1'b0;
    if ($cast(conv, job)) is_conv = conv.opcode == OP_CONV;
    live.delete();
    for (int p = 0; p < 4; p++) begin
      int unsigned at = 4 * q + p;
      if (at >= job.k) continue;
      if (is_conv && at % conv.padded_channels() >= conv.c_in) continue;
      live.push_back(2'(p));
    end
    return live.size();
  endfunction

  // One group. A tail group keeps two nonzero values wherever K ends: past
  // K, or on the same position when only one is left.
  function void draw_group(tmx_sparse_b image, tmx_fp_job job, int unsigned col, int unsigned q,
                           tmx_group_kind_e kind);
    bit [1:0] live[$];
    bit [1:0] p0 = 2'($urandom_range(3));
    bit [1:0] p1 = 2'($urandom_range(3));
    bit [7:0] v0 = nonzero(job.fmt_b);
    bit [7:0] v1 = nonzero(job.fmt_b);
    int unsigned count = live_positions(job, q, live);
    if (count == 0) kind = GROUP_ZERO;
    case (kind)
      GROUP_EQUAL: begin
        p0 = live[$urandom_range(count-1)];
        p1 = p0;
      end
      GROUP_ZERO: begin
        v0 = 8'h00;
        v1 = ($urandom_range(1) == 0 || job.fmt_b == FMT_INT8) ? 8'h00 : 8'h80;
      end
      GROUP_ONE: begin
        p0 = live[$urandom_range(count-1)];
        if ($urandom_range(1)) begin
          v1 = 8'h00;
        end else begin
          p1 = p0;
          p0 = 2'($urandom_range(3));
          v0 = 8'h00;
        end
      end
      GROUP_TAIL: begin
        p0 = live[$urandom_range(count-1)];
        if (count == 1) p1 = ($urandom_range(1) == 0) ? p0 : 2'(3 - $urandom_range(3 - int'(p0) - 1));
        else
          do p1 = live[$urandom_range(count-1)]; while (p1 == p0);
      end
      default: begin
        if (count == 1) begin
          p0 = live[0];
          v1 = 8'h00;
        end else begin
          p0 = live[$urandom_range(count-1)];
          do p1 = live[$urandom_range(count-1)]; while (p1 == p0);
        end
      end
    endcase
    image.values[col*2*image.groups+2*q] = v0;
    image.values[col*2*image.groups+2*q+1] = v1;
    image.nibbles[col*image.groups+q] = {p1, p0};
  endfunction

  // Every group of the given kind with the given chance, the others distinct,
  // and the last group of a partial K with both values nonzero
  function tmx_sparse_b draw_b(tmx_fp_job job, tmx_group_kind_e kind, int percent);
    tmx_sparse_b image = new(job.n, job.k);
    for (int unsigned col = 0; col < job.n; col++)
    for (int unsigned q = 0; q < image.groups; q++) begin
      tmx_group_kind_e this_kind = ($urandom_range(99) < percent) ? kind : GROUP_DISTINCT;
      if (job.k % 4 != 0 && q == image.groups - 1) this_kind = GROUP_TAIL;
      draw_group(image, job, col, q, this_kind);
    end
    return image;
  endfunction

  // The value and index rows go over the placed tensors one chunk tile at a
  // time, so the bytes past each row keep what the environment put there
  function void write_b(tmx_fp_job job, tmx_sparse_b image);
    int unsigned value_chunk = env.chunk_bytes / 2;
    int unsigned index_chunk = env.chunk_bytes / 8;
    int unsigned value_bytes = 2 * image.groups;
    int unsigned index_bytes = (image.groups + 1) / 2;
    for (int unsigned col = 0; col < image.n; col++) begin
      for (int unsigned j0 = 0; j0 < value_bytes; j0 += value_chunk) begin
        int unsigned length = (value_bytes - j0 < value_chunk) ? value_bytes - j0 : value_chunk;
        byte unsigned piece[] = new[length];
        foreach (piece[j]) piece[j] = image.values[col*value_bytes+j0+j];
        env.poke(value_address(job, col, j0), piece);
      end
      for (int unsigned i0 = 0; i0 < index_bytes; i0 += index_chunk) begin
        int unsigned length = (index_bytes - i0 < index_chunk) ? index_bytes - i0 : index_chunk;
        byte unsigned piece[] = new[length];
        foreach (piece[i]) begin
          int unsigned q = 2 * (i0 + i);
          bit [3:0] high = (q + 1 < image.groups) ? image.nibbles[col*image.groups+q+1] : 4'h0;
          piece[i] = {high, image.nibbles[col*image.groups+q]};
        end
        env.poke(index_address(job, col, i0), piece);
      end
    end
  endfunction

  // Ring helpers

  // The jobs are placed and their descriptors written with the bell held
  task automatic place_jobs(tmx_gemm_job jobs[$]);
    last_irq(jobs);
    env.submit(jobs, 1'b0);
  endtask

  task automatic ring_and_check(string label, longint budget = 600000);
    env.doorbell();
    env.run_and_check(label, budget);
  endtask

  // The same descriptor again at the tail, on the operands already in memory
  task automatic rerun(tmx_fp_job job, string label);
    job.irq = 1'b1;
    env.fp_jobs[env.tail] = job;
    env.write_descriptor(job, env.tail);
    env.tail = env.advance(env.tail);
    env.doorbell();
    env.run_and_check(label);
  endtask

  // The sparse sum of the interface specification, computed here from the
  // bytes in memory, against the model's INT32 result of an INT8 GEMM
  function void check_int8_sum(tmx_fp_job job, tmx_sparse_b image, string label);
    int bad = 0;
    if (job.fmt_a != FMT_INT8 || job.fmt_d != OUT_INT32 || job.init == INIT_PRIOR) return;
    for (int unsigned row = 0; row < job.m; row++) begin
      byte unsigned a_row[];
      env.model.image.read_bytes(job.a_address + addr_t'(longint'(row) * job.a_stride), int'(job.k), a_row);
      for (int unsigned col = 0; col < job.n; col++) begin
        bit [31:0] sum = (job.init == INIT_BIAS) ? 32'(job.bias[col]) : 32'h0;
        bit [31:0] got;
        for (int unsigned q = 0; q < image.groups; q++)
        for (int slot = 0; slot < 2; slot++) begin
          int unsigned at = 4 * q + image.position(col, q, slot);
          if (at < job.k)
            sum += 32'(int'($signed(8'(a_row[at]))) * int'($signed(image.value(col, q, slot))));
        end
        got = env.model.image.read_word(job.d_address + addr_t'(longint'(row) * job.d_stride + 4 * col));
        if (got != sum) begin
          bad++;
          if (bad <= 4)
            tmx_report::error($sformatf(
                              "%s: model D[%0d][%0d] = %0d, the sparse sum is %0d",
                              label,
                              row,
                              col,
                              $signed(got),
                              $signed(sum)
                              ));
        end
      end
    end
    if (bad == 0)
      tmx_report::info($sformatf("%s: model INT32 results equal the sparse sums (%0d x %0d)", label,
                                 job.m, job.n));
  endfunction

  // Directed group patterns

  // GEMMs whose groups are mostly of one kind, in INT8 and the FP8 pairs,
  // with ragged shapes across block columns and chunks
  task automatic test_sparse_groups(string label, tmx_group_kind_e kind);
    full_semantics();
    memory_mode_from_plusargs();
    start(8);
    for (int round = 0; round < 4; round++) begin
      tmx_gemm_job jobs[$];
      tmx_fp_job job[3];
      tmx_sparse_b image[3];
      job[0] = sparse_gemm(PAIR_INT8, 0, 0, env.blk + 3, env.blk + 5, 2 * env.chunk_bytes + 12 + round,
                           OUT_INT32, (round % 2) ? INIT_BIAS : INIT_ZERO);
      job[1] = sparse_gemm(PAIR_FP8, round[0], round[1], 2 * env.blk - 1, env.lanes + 3,
                           env.chunk_bytes + 64 + round, OUT_FP32);
      job[2] = sparse_gemm(PAIR_INT8, 0, 0, 9, 2 * env.blk + 1, 3 * env.chunk_bytes - 4 * round - 1,
                           random_output(PAIR_INT8), INIT_BIAS);
      job[2].act = random_act(job[2].fmt_d);
      foreach (job[i]) begin
        job[i].sp_pattern = (kind == GROUP_EQUAL) ? SP_EQUAL : SP_ONE_NONZERO;
        jobs.push_back(job[i]);
      end
      place_jobs(jobs);
      foreach (job[i]) begin
        image[i] = draw_b(job[i], kind, (round == 3) ? 100 : 60);
        write_b(job[i], image[i]);
      end
      ring_and_check($sformatf("%s round %0d", label, round));
      foreach (job[i]) check_int8_sum(job[i], image[i], $sformatf("%s round %0d job %0d", label, round, i));
    end
  endtask

  // All-zero value groups, and whole zero slices of A and B, which must be
  // skipped and counted
  task automatic test_sparse_zero_groups();
    bit [31:0] skipped_before;
    bit [31:0] skipped_after;
    full_semantics();
    memory_mode_from_plusargs();
    start(8);
    env.axil.read(REG_CNT_ZERO_SKIP, skipped_before);
    for (int round = 0; round < 3; round++) begin
      tmx_gemm_job jobs[$];
      tmx_fp_job job[2];
      tmx_sparse_b image[2];
      job[0] = sparse_gemm(PAIR_INT8, 0, 0, env.blk + 7, env.blk + 2, 2 * env.chunk_bytes + 30, OUT_INT32);
      job[1] = sparse_gemm(PAIR_FP8, round == 1, round == 2, env.blk, 2 * env.lanes + 1, env.chunk_bytes + 100,
                           (round == 0) ? OUT_FP32 : OUT_BF16);
      foreach (job[i]) begin
        job[i].sp_pattern = SP_ZERO_GROUPS;
        jobs.push_back(job[i]);
      end
      place_jobs(jobs);
      foreach (job[i]) begin
        image[i] = draw_b(job[i], GROUP_ZERO, 40);
        // Every third column loses its first and last 64 positions
        for (int unsigned col = 0; col < job[i].n; col += 3)
        for (int unsigned q = 0; q < image[i].groups; q++)
        if (q < 16 || q >= image[i].groups - 16) draw_group(image[i], job[i], col, q, GROUP_ZERO);
        write_b(job[i], image[i]);
        // Every fourth row of A loses its first 64 positions
        for (int unsigned row = 0; row < job[i].m; row += 4) begin
          byte unsigned zeros[] = new[64];
          env.poke(job[i].a_address + addr_t'(longint'(row) * job[i].a_stride), zeros);
        end
      end
      ring_and_check($sformatf("zero groups round %0d", round));
      check_int8_sum(job[0], image[0], $sformatf("zero groups round %0d", round));
    end
    env.axil.read(REG_CNT_ZERO_SKIP, skipped_after);
    tmx_report::info($sformatf("zero groups: CNT_ZERO_SKIP %0d to %0d", skipped_before, skipped_after));
    if (skipped_after == skipped_before)
      tmx_report::error("zero groups: CNT_ZERO_SKIP did not move over jobs with all-zero groups");
  endtask

  // K mod 4 of 1, 2 and 3 with both values of the last group nonzero, with
  // the upper A line of the last slice inside and wholly past K. The depths
  // also walk through every output format of both pairs and every FP8 pair
  // and accumulation.
  task automatic test_sparse_k_tail();
    int unsigned depths[$];
    full_semantics();
    memory_mode_from_plusargs();
    start(8);
    depths = '{5, 27, 33, 65, 102, env.chunk_bytes + 2, 2 * env.chunk_bytes + 63, 3, env.chunk_bytes + 97};
    foreach (depths[d]) begin
      tmx_gemm_job jobs[$];
      tmx_fp_job job[3];
      tmx_sparse_b image[3];
      job[0] = sparse_gemm(PAIR_INT8, 0, 0, env.blk + 1, env.blk + 4, depths[d], OUT_INT32,
                           (d % 2) ? INIT_BIAS : INIT_ZERO);
      job[1] = sparse_gemm(PAIR_FP8, d % 2, (d / 2) % 2, 2 * env.lanes + 3, env.blk - 1, depths[d],
                           OUT_FP32 + d % 8);
      job[1].acc = ((d / 4) % 2) ? ACC_FP16 : ACC_FP32;
      job[1].make_params();
      job[2] = sparse_gemm(PAIR_INT8, 0, 0, 7, env.lanes + 1, depths[d], (d + 1) % 10, INIT_BIAS);
      job[2].act = random_act(job[2].fmt_d);
      foreach (job[i]) jobs.push_back(job[i]);
      place_jobs(jobs);
      foreach (job[i]) begin
        image[i] = draw_b(job[i], GROUP_DISTINCT, 0);
        write_b(job[i], image[i]);
      end
      ring_and_check($sformatf("K %0d (K mod 4 = %0d)", depths[d], depths[d] % 4));
      check_int8_sum(job[0], image[0], $sformatf("K %0d", depths[d]));
    end
  endtask

  // 3 x 3 convolutions over 3 input channels: every tap holds one group of
  // three channels and seven groups of channel tail
  task automatic test_sparse_conv_c3();
    full_semantics();
    memory_mode_from_plusargs();
    start(8);
    for (int round = 0; round < 4; round++) begin
      tmx_gemm_job jobs[$];
      tmx_nn_job job = sparse_conv((round < 2) ? PAIR_INT8 : PAIR_FP8, 5 + round, 3,
                                   env.blk + 5 - 4 * round, 1 + round % 2);
      tmx_sparse_b image;
      if (job.k != 9 * 32) tmx_report::error($sformatf("conv c3: K %0d, not 288", job.k));
      jobs.push_back(job);
      place_jobs(jobs);
      image = draw_b(job, (round % 2) ? GROUP_EQUAL : GROUP_ONE, 30);
      // Channels 0 to 2 keep two nonzero values in most taps
      for (int unsigned col = 0; col < job.n; col++)
      for (int unsigned tap = 0; tap < 9; tap++)
      if ($urandom_range(3) != 0) draw_group(image, job, col, 8 * tap, GROUP_DISTINCT);
      write_b(job, image);
      ring_and_check($sformatf("conv c3 round %0d: %s", round, job.describe()));
    end
  endtask

  // FP8 A infinities and NaNs

  // Every column keeps the same positions in a group, so one A element is
  // pruned or kept for every column at once. Rows 4r hold specials at pruned
  // positions only, 4r+1 at one kept position, 4r+2 both, 4r+3 none. With
  // FP32 output the model's rows must then be finite, infinite or NaN as the
  // specification says, before the design is compared with the model.
  task automatic test_sparse_a_specials();
    full_semantics();
    memory_mode_from_plusargs();
    start(8);
    for (int round = 0; round < 4; round++) begin
      tmx_gemm_job jobs[$];
      bit a_e5m2 = round[0];
      int fmt_d = (round < 2) ? OUT_FP32 : OUT_E4M3;
      tmx_fp_job job = sparse_gemm(PAIR_FP8, a_e5m2, round == 2, 12, env.blk + 3, 2 * env.chunk_bytes + 37, fmt_d);
      tmx_fp_job generated = sparse_gemm(PAIR_FP8, a_e5m2, 0, env.lanes + 2, 20, env.chunk_bytes + 9,
                                         OUT_FP32);
      tmx_sparse_b image;
      bit kept_nan[int unsigned];
      job.acc = (round == 3) ? ACC_FP16 : ACC_FP32;
      job.a_profile = PROF_TYPICAL;
      job.init = INIT_ZERO;
      job.act = ACT_NONE;
      job.make_params();
      unit_scales(job);
      generated.sp_a_special = SPA_BOTH;
      generated.sp_pattern = SP_MIXED;
      jobs.push_back(job);
      jobs.push_back(generated);
      place_jobs(jobs);

      image = draw_b(job, GROUP_DISTINCT, 0);
      for (int unsigned q = 0; q < image.groups; q++) begin
        bit [3:0] shared = image.nibbles[q];
        for (int unsigned col = 0; col < job.n; col++) begin
          image.nibbles[col*image.groups+q] = shared;
          if (is_zero(job.fmt_b, image.values[col*2*image.groups+2*q]))
            image.values[col*2*image.groups+2*q] = nonzero(job.fmt_b);
          if (is_zero(job.fmt_b, image.values[col*2*image.groups+2*q+1]))
            image.values[col*2*image.groups+2*q+1] = nonzero(job.fmt_b);
        end
      end
      write_b(job, image);

      for (int unsigned row = 0; row < job.m; row++) begin
        int kind = row % 4;
        if (kind == 0 || kind == 2) begin
          repeat (3) begin
            int unsigned q = $urandom_range(job.k / 4 - 1);
            bit [1:0] p0 = image.position(0, q, 0);
            bit [1:0] p1 = image.position(0, q, 1);
            bit [1:0] pruned;
            do pruned = 2'($urandom_range(3)); while (pruned == p0 || pruned == p1);
            env.poke_byte(job.a_address + addr_t'(longint'(row) * job.a_stride + 4 * q + pruned),
                          8'(special(job.fmt_a)));
          end
        end
        if (kind == 1 || kind == 2) begin
          int unsigned q = $urandom_range(job.k / 4 - 1);
          bit [15:0] value = special(job.fmt_a);
          env.poke_byte(job.a_address + addr_t'(longint'(row) * job.a_stride + 4 * q + image.position(0, q, 0)),
                        8'(value));
          kept_nan[row] = tmx_fp::classify(job.fmt_a, value) == CLS_NAN;
        end
      end

      ring_and_check($sformatf("a specials round %0d", round));
      if (fmt_d != OUT_FP32 || job.acc != ACC_FP32) continue;
      for (int unsigned row = 0; row < job.m; row++)
      for (int unsigned col = 0; col < job.n; col++) begin
        bit [31:0] bits = env.model.image.read_word(job.d_address + addr_t'(longint'(row) * job.d_stride + 4 * col));
        tmx_class_e got = tmx_fp::classify_out(OUT_FP32, bits);
        tmx_class_e want = CLS_NORMAL;
        bit finite = got != CLS_INF && got != CLS_NAN;
        bit ok = finite;
        string wanted = "a finite value";
        if (kept_nan.exists(row)) begin
          want = kept_nan[row] ? CLS_NAN : CLS_INF;
          ok = got == want;
          wanted = want.name();
        end
        if (!ok)
          tmx_report::error($sformatf(
                            "a specials round %0d: model D[%0d][%0d] = %h is %s, the specification gives %s",
                            round,
                            row,
                            col,
                            bits,
                            got.name(),
                            wanted
                            ));
      end
    end
  endtask

  // E4M3 has no infinity, so its A specials are NaNs
  function bit [15:0] special(int fmt);
    bit sign = $urandom_range(1);
    if (tmx_fp::has_inf(fmt) && $urandom_range(1)) return tmx_fp::infinity(fmt, sign);
    return tmx_fp::nan(fmt, sign);
  endfunction

  // Errors, abort and quiesce on the index tile

  function void stop_sparse_job(tmx_fp_job job, string label);
    stop_job(job, label);
    env.axi.stop_region(job.sb_address, job.sb_bytes, {label, " indices"});
  endfunction

  // SLVERR and DECERR on one index beat of a sparse job between an earlier
  // job, which must retire complete, and a later one, which must be stopped
  // with the failing job
  task automatic test_sparse_index_error();
    full_semantics();
    memory_mode_from_plusargs();
    env.axi.drain_expected = 1'b1;
    start(8);
    for (int round = 0; round < 4; round++) begin
      tmx_gemm_job jobs[$];
      tmx_fp_job earlier;
      tmx_fp_job failing;
      tmx_fp_job later;
      int unsigned col;
      int unsigned byte_index;
      int code = (round % 2 == 0) ? ERR_RD_SLVERR : ERR_RD_DECERR;
      string label = $sformatf("index error %0d", round);
      addr_t target;
      bit [31:0] low;
      bit [31:0] high;

      if (round % 2 == 0) earlier = fp_job(PAIR_INT8, 0, 0, ACC_INT32, env.blk + 3, 11, 60, OUT_INT32);
      else earlier = sparse_gemm(PAIR_FP8, 0, 1, env.blk + 3, 13, 70, OUT_FP32);
      case (round)
        0: begin
          failing = sparse_gemm(PAIR_INT8, 0, 0, env.blk + 5, env.blk + 5, 2 * env.chunk_bytes + 10, OUT_INT8,
                                INIT_BIAS);
          col = env.blk + 1;
          byte_index = env.chunk_bytes / 8 + 3;
        end
        1: begin
          failing = sparse_gemm(PAIR_FP8, 1, 0, 20, env.blk - 3, env.chunk_bytes + 33, OUT_BF16);
          col = 0;
          byte_index = 0;
        end
        2: begin
          tmx_nn_job conv = sparse_conv(PAIR_INT8, 6, 20, env.blk + 2, 1);
          failing = conv;
          col = conv.n - 1;
          byte_index = (conv.k + 7) / 8 - 1;
        end
        default: begin
          failing = sparse_gemm(PAIR_FP8, 0, 0, env.blk, 2 * env.blk - 1, 3 * env.chunk_bytes - 5, OUT_FP32);
          failing.sp_packed = 1'b0;
          col = env.blk / 2;
          byte_index = env.chunk_bytes / 16;
        end
      endcase
      later = sparse_gemm(PAIR_INT8, 0, 0, 12, 21, 40, OUT_INT32);
      earlier.irq = 1'b0;
      failing.irq = 1'b0;
      later.irq = 1'b1;
      jobs.push_back(earlier);
      jobs.push_back(failing);
      jobs.push_back(later);
      env.submit(jobs, 1'b0);
      target = index_address(failing, col, byte_index);
      env.axi.read_errors[target[39:6]] = (code == ERR_RD_SLVERR) ? 2'b10 : 2'b11;
      env.axi.error_bursts.delete();
      stop_sparse_job(failing, $sformatf("failing job %0d", failing.ring_index));
      stop_sparse_job(later, $sformatf("later job %0d", later.ring_index));
      env.axi.stop_armed = 1'b1;
      env.doorbell();

      wait_stop(label, IRQ_ERROR);
      if (env.axi.stop_cycle < 0) tmx_report::error($sformatf("%s: no error response was given", label));
      env.axil.read(REG_ERR_ADDR_LO, low);
      env.axil.read(REG_ERR_ADDR_HI, high);
      if (!env.error_address_known({high[7:0], low}))
        tmx_report::error($sformatf(
                          "%s: ERR_ADDR %h is not the address of a failed burst (index beat %h)",
                          label,
                          {high[7:0], low},
                          {target[39:6], 6'd0}
                          ));
      settle_halt(label, code);
      env.axil.expect_reg(REG_RING_HEAD, failing.ring_index, 32'hFFFF, {label, " head at the failing job"});

      env.axi.stop_clear();
      env.axi.read_errors.delete();
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
      env.run_and_check({label, " restart"});
    end
  endtask

  task automatic wait_index_read(string label, longint budget, output bit found);
    found = 1'b0;
    for (longint i = 0; i < budget && !found; i++) begin
      env.cycles(1);
      found = reads_on(INDEX_ID) > 0;
    end
    if (!found) tmx_report::error($sformatf("%s: no index read within %0d cycles", label, budget));
  endtask

  // Abort while index reads are outstanding, then a restart of the same jobs
  task automatic test_sparse_index_abort();
    full_semantics();
    memory_mode_from_plusargs();
    env.axi.drain_expected = 1'b1;
    start(8);
    for (int round = 0; round < 3; round++) begin
      tmx_gemm_job jobs[$];
      tmx_fp_job first;
      tmx_fp_job second;
      string label = $sformatf("index abort %0d", round);
      bit found;
      bit [31:0] value;
      case (round)
        0: first = sparse_gemm(PAIR_INT8, 0, 0, env.blk + 4, env.blk + 7, 2 * env.chunk_bytes + 20, OUT_INT32);
        1: first = sparse_gemm(PAIR_FP8, 1, 1, 2 * env.blk, env.blk + 9, 3 * env.chunk_bytes, OUT_E5M2);
        default: first = sparse_conv(PAIR_FP8, 6, 40, 2 * env.blk - 3, 2);
      endcase
      second = sparse_gemm(PAIR_INT8, 0, 0, 10, 19, 70, OUT_INT8, INIT_BIAS);
      first.irq = 1'b0;
      second.irq = 1'b1;
      jobs.push_back(first);
      jobs.push_back(second);

      // A slow scale stream keeps the index reads outstanding across the register write
      env.axi.read_latency_min = 60;
      env.axi.read_latency_max = 150;
      env.axi.id_extra_latency[INDEX_ID] = 150;
      env.submit(jobs);
      wait_index_read(label, 20000, found);
      env.cycles($urandom_range(round * 30));
      env.axil.read(REG_RING_HEAD, value);
      tmx_report::info($sformatf("%s: %0d index reads outstanding, head %0d", label, reads_on(INDEX_ID), value));
      stop_sparse_job(first, "first job");
      stop_sparse_job(second, "second job");
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_ABORT);
      env.axi.stop_cycle = ctl.cycle;
      // The round tests nothing of its own when the reads ended first
      if (reads_on(INDEX_ID) == 0)
        tmx_report::error($sformatf("%s: index reads done before the abort took effect", label));
      wait_stop(label, IRQ_ABORT);
      settle_halt(label, ERR_ABORT);
      begin
        addr_t descriptor = env.ring_base + addr_t'(DESC_BYTES * env.head);
        env.axil.expect_reg(REG_ERR_ADDR_LO, descriptor[31:0], '1, {label, " ERR_ADDR_LO"});
        env.axil.expect_reg(REG_ERR_ADDR_HI, {24'h0, descriptor[39:32]}, '1, {label, " ERR_ADDR_HI"});
      end
      env.axil.expect_reg(REG_RING_HEAD, first.ring_index, 32'hFFFF, {label, " head at the first job"});

      env.axi.stop_clear();
      env.axi.id_extra_latency[INDEX_ID] = 0;
      memory_mode_from_plusargs();
      env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
      env.run_and_check({label, " restart"});
    end
  endtask

  // A quiesce request while index reads are outstanding is denied, the job
  // completes, and the idle block then accepts and wakes for the next job
  task automatic test_sparse_index_qchannel();
    full_semantics();
    memory_mode_from_plusargs();
    start(6);
    for (int round = 0; round < 2; round++) begin
      tmx_gemm_job jobs[$];
      tmx_fp_job job;
      string label = $sformatf("index qch %0d", round);
      bit found;
      bit denied = 1'b0;
      bit accepted;
      if (round == 0) job = sparse_gemm(PAIR_FP8, 0, 0, env.blk + 2, env.blk + 5, env.chunk_bytes + 30, OUT_FP16);
      else job = sparse_gemm(PAIR_INT8, 0, 0, 2 * env.blk - 1, env.blk + 11, 2 * env.chunk_bytes + 1, OUT_INT8);
      job.irq = 1'b1;
      jobs.push_back(job);
      env.axi.read_latency_min = 60;
      env.axi.read_latency_max = 150;
      env.axi.id_extra_latency[INDEX_ID] = 120;
      env.submit(jobs);
      wait_index_read(label, 20000, found);
      ctl.qreqn = 1'b0;
      for (int i = 0; i < 50; i++) begin
        @(negedge ctl.clk);
        if (!ctl.qacceptn) tmx_report::error($sformatf("%s: accepted with index reads outstanding", label));
        if (ctl.qdeny) begin
          denied = 1'b1;
          break;
        end
      end
      @(posedge ctl.clk);
      #1;
      if (!denied) tmx_report::error($sformatf("%s: no deny within 50 cycles", label));
      if (!ctl.qactive) tmx_report::error($sformatf("%s: qactive low while a job runs", label));
      env.run_and_check(label);
      if (!ctl.qdeny) tmx_report::error($sformatf("%s: qdeny dropped before qreqn rose", label));
      ctl.qreqn = 1'b1;
      env.cycles(10);
      if (ctl.qdeny) tmx_report::error($sformatf("%s: qdeny stuck after qreqn rose", label));
      env.axi.id_extra_latency[INDEX_ID] = 0;
      memory_mode_from_plusargs();
      env.cycles(20);
      quiesce({label, " idle"}, accepted);
      if (!accepted) tmx_report::error($sformatf("%s: idle block did not accept", label));
      wake({label, " idle"});
      jobs.delete();
      jobs.push_back(sparse_gemm(PAIR_INT8, 0, 0, 9, 14, 50, OUT_INT32));
      place_jobs(jobs);
      ring_and_check({label, " after wake"});
    end
  endtask

  // Unsupported sparse combinations

  // Each job is placed dense and its descriptor written again with the
  // sparse bit, so nothing of it may be read, the extension record included
  task automatic test_reject_sparse();
    string names[13] = '{
        "MXE4M3 GEMM", "MXFP4 GEMM", "FP4 GEMM", "FP16 GEMM", "BF16 GEMM", "INT8 b_kn GEMM",
        "E4M3 b_kn GEMM", "INT8 ATTN_QK", "E4M3 ATTN_PV", "INT8 x E4M3 GEMM", "E5M2 x INT8 GEMM",
        "MXE5M2 CONV", "FP16 CONV"
    };
    full_semantics();
    memory_mode_from_plusargs();
    start(6);
    for (int kind = 0; kind < 13; kind++) begin
      tmx_gemm_job jobs[$];
      tmx_fp_job bad;
      tmx_ring_result expected;
      string label = $sformatf("reject sparse %s", names[kind]);
      jobs.push_back(shaped(9, 11, 70, OUT_INT32));
      case (kind)
        0: bad = fp_job(PAIR_MX8, 0, 0, ACC_FP32, 7, 9, 70, OUT_FP32);
        1: bad = fp_job(PAIR_MXFP4, 0, 0, ACC_FP32, 7, 9, 70, OUT_FP32);
        2: bad = fp_job(PAIR_FP4, 0, 0, ACC_FP16, 7, 9, 70, OUT_FP16);
        3: bad = fp_job(PAIR_FP16, 0, 0, ACC_FP32, 7, 9, 70, OUT_FP32);
        4: bad = fp_job(PAIR_BF16, 0, 0, ACC_FP32, 7, 9, 70, OUT_BF16);
        5, 6: begin
          tmx_nn_job kn = nn_job(OP_GEMM, (kind == 5) ? PAIR_INT8 : PAIR_FP8);
          set_matrix(kn, 1, 9, 12, 70);
          bad = kn;
        end
        7: begin
          tmx_nn_job attention = nn_job(OP_ATTN_QK, PAIR_INT8);
          set_matrix(attention, 2, 7, 9, 40);
          bad = attention;
        end
        8: begin
          tmx_nn_job attention = nn_job(OP_ATTN_PV, PAIR_FP8);
          set_matrix(attention, 2, 7, 9, 40);
          bad = attention;
        end
        9, 10: bad = fp_job(PAIR_INT8, 0, 0, ACC_INT32, 7, 9, 70, OUT_INT32);
        11: begin
          tmx_nn_job conv = nn_job(OP_CONV, PAIR_MX8);
          set_conv(conv, 1, 5, 5, 40, 6, 3, 3, 1, 1, 1, 1, 1, 1);
          bad = conv;
        end
        default: begin
          tmx_nn_job conv = nn_job(OP_CONV, PAIR_FP16);
          set_conv(conv, 1, 5, 5, 12, 6, 3, 3, 1, 1, 1, 1, 1, 1);
          bad = conv;
        end
      endcase
      bad.irq = 1'b0;
      jobs.push_back(bad);
      jobs.push_back(shaped(4, 4, 4, OUT_INT32));
      jobs[0].irq = 1'b0;
      jobs[2].irq = 1'b1;
      env.submit(jobs, 1'b0);
      env.fp_jobs.delete(bad.ring_index);

      bad.sparse = 1'b1;
      if (kind == 9) begin
        bad.fmt_b = FMT_E4M3;
      end
      if (kind == 10) begin
        bad.fmt_a = FMT_E5M2;
        bad.acc = ACC_FP32;
        bad.fmt_d = OUT_FP32;
      end
      env.write_descriptor(bad, bad.ring_index);
      env.forbid_reads(bad, "rejected sparse job");
      env.axi.watch(bad.p_address - EXT_BYTES, EXT_BYTES, "rejected sparse job extension record");
      env.forbid_reads(jobs[2], "job after a rejected one");
      env.doorbell();
      expected = env.predict();
      if (expected.err_index != bad.ring_index || expected.err_code != ERR_FORMAT)
        tmx_report::error($sformatf(
                          "%s: model gives code %0d at slot %0d, the specification ERR_FORMAT at %0d",
                          label,
                          expected.err_code,
                          expected.err_index,
                          bad.ring_index
                          ));
      wait_error(label, expected);

      // A sparse job the release accepts takes the slot
      begin
        tmx_fp_job good = sparse_gemm(PAIR_INT8, 0, 0, 7, 5, 50, OUT_INT8, INIT_BIAS, ACT_CLAMP);
        env.place(good);
        env.write_descriptor(good, bad.ring_index);
        env.axi.unwatch();
        env.axil.write(REG_CTRL, CTRL_ENABLE | CTRL_RESTART);
        env.run_and_check({label, " restart"});
      end
    end
  endtask

  // Dense and sparse jobs of the same formats, accumulation and output back
  // to back with no gap: dense, sparse, sparse, dense, sparse, dense, dense,
  // sparse, which covers every order of the two kinds
  task automatic test_sparse_back_to_back();
    tmx_pair_e pairs[5] = '{PAIR_INT8, PAIR_FP8, PAIR_FP8, PAIR_FP8, PAIR_FP8};
    bit order[8] = '{0, 1, 1, 0, 1, 0, 0, 1};
    full_semantics();
    memory_mode_from_plusargs();
    start(10);
    foreach (pairs[p]) begin
      tmx_gemm_job jobs[$];
      bit a_e5m2 = (p == 2 || p == 4);
      bit b_e5m2 = (p == 3 || p == 4);
      int fmt_d = (p == 0) ? OUT_INT8 : (p == 1) ? OUT_E4M3 : OUT_FP32;
      int acc = (p == 0) ? ACC_INT32 : (p >= 3) ? ACC_FP16 : ACC_FP32;
      int unsigned depth = env.chunk_bytes + 40 + 8 * p;
      foreach (order[i]) begin
        tmx_fp_job job = fp_job(pairs[p], a_e5m2, b_e5m2, acc, env.blk + 3, env.blk, depth, fmt_d, INIT_BIAS);
        if (order[i]) make_sparse(job);
        jobs.push_back(job);
      end
      last_irq(jobs);
      env.submit(jobs);
      env.run_and_check($sformatf("back to back %s a_e5m2 %0d b_e5m2 %0d", pairs[p].name(), a_e5m2, b_e5m2),
                        1000000);
    end
  endtask

  // Random sparse GEMMs and convolutions over one to four chunks, with
  // ragged edges, every pattern, packed and column-strided B, and dense jobs
  // of the same formats between them
  task automatic test_sparse_random_chunks();
    tmx_pair_e dense_pairs[7] = '{PAIR_FP16, PAIR_MXFP4, PAIR_MX8, PAIR_BF16, PAIR_FP4, PAIR_INT8, PAIR_FP8};
    int batches;
    if (!$value$plusargs("BATCHES=%d", batches)) batches = 4;
    full_semantics();
    memory_mode_from_plusargs();
    start(12);
    for (int b = 0; b < batches; b++) begin
      tmx_gemm_job jobs[$];
      int count = 2 + $urandom_range(2);
      for (int i = 0; i < count; i++) begin
        tmx_pair_e pair = ($urandom_range(2) == 0) ? PAIR_INT8 : PAIR_FP8;
        int fmt_d = random_output(pair);
        tmx_fp_job job;
        if ($urandom_range(3) == 0) begin
          job = sparse_conv(pair, 3 + $urandom_range(5), 1 + $urandom_range(70), 1 + $urandom_range(2 * env.blk),
                            1 + $urandom_range(1));
        end else begin
          int unsigned chunks = 1 + $urandom_range(3);
          int unsigned depth = chunks * env.chunk_bytes - $urandom_range(env.chunk_bytes / 2);
          int init = $urandom_range(INIT_PRIOR, INIT_ZERO);
          job = sparse_gemm(pair, $urandom_range(1), $urandom_range(1), 1 + $urandom_range(2 * env.blk + 5),
                            1 + $urandom_range(2 * env.blk + 5), depth, fmt_d, init, random_act(fmt_d));
        end
        random_pattern(job);
        jobs.push_back(job);
        // A dense job of the same formats follows now and then, or comes first
        if ($urandom_range(2) == 0) begin
          tmx_fp_job dense = fp_job(pair, job.fmt_a == FMT_E5M2, job.fmt_b == FMT_E5M2, job.acc,
                                    1 + $urandom_range(env.blk), 1 + $urandom_range(env.blk),
                                    1 + $urandom_range(2 * env.chunk_bytes), job.fmt_d, INIT_ZERO);
          if ($urandom_range(1)) jobs.push_back(dense);
          else jobs.insert(jobs.size() - 1, dense);
        end
      end
      // Two dense jobs of other pairs, which walk through all seven pairs
      // every four batches
      for (int i = 0; i < 2; i++) begin
        tmx_pair_e pair = dense_pairs[(2 * b + i) % 7];
        tmx_fp_job dense = fp_job(pair, $urandom_range(1), $urandom_range(1), ACC_FP32,
                                  1 + $urandom_range(env.blk + 4), 1 + $urandom_range(env.blk + 4),
                                  1 + $urandom_range(env.chunk_bytes + 40), OUT_FP32);
        if (pair == PAIR_INT8) begin
          dense.acc = ACC_INT32;
          dense.fmt_d = OUT_INT32;
        end else begin
          dense.acc = $urandom_range(1) ? ACC_FP16 : ACC_FP32;
          dense.fmt_d = $urandom_range(OUT_MXFP4, OUT_FP32);
        end
        dense.make_params();
        jobs.insert($urandom_range(jobs.size()), dense);
      end
      last_irq(jobs);
      env.submit(jobs);
      env.run_and_check($sformatf("random chunks batch %0d", b), 1000000);
      if ($urandom_range(3) == 0) env.axi.set_mode_random($urandom_range(5));
    end
  endtask

  // Dense equivalence over every pair, accumulation and output

  // A sparse job of one combination with distinct indices and no A infinity
  // or NaN at a pruned position, a GEMM or now and then a convolution
  function tmx_fp_job equiv_job(tmx_pair_e pair, bit a_e5m2, bit b_e5m2, int acc, int fmt_d);
    tmx_profile_e profiles[5] = '{PROF_TYPICAL, PROF_WIDE, PROF_SUBNORMAL, PROF_SPARSE, PROF_EXTREME};
    tmx_sp_pattern_e patterns[3] = '{SP_RANDOM, SP_ZERO_GROUPS, SP_ONE_NONZERO};
    tmx_fp_job job;
    if ($urandom_range(3) == 0) begin
      job = sparse_conv(pair, 3 + $urandom_range(4), 1 + $urandom_range(40), 1 + $urandom_range(env.blk + 8),
                        1 + $urandom_range(1));
      job.init = $urandom_range(INIT_BIAS, INIT_ZERO);
    end else begin
      job = sparse_gemm(pair, a_e5m2, b_e5m2, 1 + $urandom_range(env.blk + 8), 1 + $urandom_range(env.blk + 8),
                        1 + $urandom_range(2 * env.chunk_bytes + 40), fmt_d, $urandom_range(INIT_PRIOR, INIT_ZERO));
      if (pair == PAIR_FP8 && $urandom_range(1)) job.sp_a_special = SPA_KEPT;
    end
    job.fmt_a = tmx_fp_job::format_of_pair(pair, a_e5m2);
    job.fmt_b = tmx_fp_job::format_of_pair(pair, b_e5m2);
    job.acc = acc;
    job.fmt_d = fmt_d;
    job.act = random_act(fmt_d);
    job.make_params();
    job.a_profile = profiles[$urandom_range(4)];
    job.sp_pattern = patterns[$urandom_range(2)];
    job.sp_packed = ($urandom_range(3) != 0);
    return job;
  endfunction

  // INT8 with every output, then the four FP8 pairs with both accumulations
  // and every output: 74 combinations, five sparse jobs and their dense
  // twins on each ring run. Both memory images must match bit for bit, in
  // the model and in the design. A drawn job that breaks the conditions
  // runs without a twin and its combination is drawn again.
  task automatic test_sparse_equiv_sweep();
    tmx_fp_job pending[$];
    int compared = 0;
    int redrawn = 0;
    int total;
    full_semantics();
    memory_mode_from_plusargs();
    start(12);
    for (int fmt_d = OUT_INT32; fmt_d <= OUT_MXFP4; fmt_d++)
    pending.push_back(equiv_job(PAIR_INT8, 0, 0, ACC_INT32, fmt_d));
    for (int code = 0; code < 8; code++)
    for (int fmt_d = OUT_FP32; fmt_d <= OUT_MXFP4; fmt_d++)
    pending.push_back(equiv_job(PAIR_FP8, code[2], code[1], code[0] ? ACC_FP16 : ACC_FP32, fmt_d));
    total = pending.size();
    pending.shuffle();

    for (int round = 0; pending.size() > 0 && round < 40; round++) begin
      tmx_gemm_job sparse_list[$];
      tmx_gemm_job twin_list[$];
      tmx_fp_job pairs[$];
      while (sparse_list.size() < 5 && pending.size() > 0) sparse_list.push_back(pending.pop_front());
      env.submit(sparse_list, 1'b0);
      foreach (sparse_list[i]) begin
        tmx_fp_job job;
        void'($cast(job, sparse_list[i]));
        if (!env.dense_equivalence_holds(job)) begin
          tmx_report::info($sformatf("slot %0d breaks the conditions of dense equivalence, drawn again",
                                     job.ring_index));
          pending.push_back(equiv_job(job.pair, job.fmt_a == FMT_E5M2, job.fmt_b == FMT_E5M2, job.acc,
                                      job.fmt_d));
          redrawn++;
          continue;
        end
        begin
          tmx_fp_job twin = env.dense_equivalent(job);
          twin_list.push_back(twin);
          pairs.push_back(job);
          pairs.push_back(twin);
        end
      end
      if (twin_list.size() == 0) twin_list.push_back(shaped(4, 4, 4, OUT_INT32));
      last_irq(twin_list);
      env.submit(twin_list);
      env.run_and_check($sformatf("equivalence sweep round %0d", round));
      for (int i = 0; i < pairs.size(); i += 2) begin
        string label = $sformatf("formats %0d x %0d acc %0d out %0d, sparse slot %0d against dense slot %0d",
                                 pairs[i].fmt_a, pairs[i].fmt_b, pairs[i].acc, pairs[i].fmt_d,
                                 pairs[i].ring_index, pairs[i+1].ring_index);
        if (compare_outputs(pairs[i], pairs[i+1], env.model.image, {label, " in the model"}) == 0 &&
            compare_outputs(pairs[i], pairs[i+1], env.mem, {label, " in the design"}) == 0) begin
          env.trans_cov.sample_equivalence(pairs[i].fmt_a, pairs[i].fmt_b, pairs[i].acc, pairs[i].fmt_d);
          compared++;
        end
      end
    end
    tmx_report::info($sformatf("equivalence sweep: %0d of %0d combinations matched their dense twins, %0d redrawn",
                               compared, total, redrawn));
    if (compared != total)
      tmx_report::error($sformatf("equivalence sweep: %0d combinations did not match", total - compared));
  endtask

  // Targets under the conditions of the GEMM targets

  task automatic test_sparse_latency64();
    env.axi.set_mode_fixed();
    full_semantics();
    start(4);
    for (int round = 0; round < 2; round++) begin
      tmx_gemm_job jobs[$];
      string output_name = (round == 0) ? "int32_out" : "int8_out";
      tmx_fp_job job = sparse_gemm(PAIR_INT8, 0, 0, 64, 64, 64, (round == 0) ? OUT_INT32 : OUT_INT8);
      longint cycles;
      target_layout(job);
      job.irq = 1'b1;
      jobs.push_back(job);
      env.submit(jobs, 1'b0);
      env.doorbell();
      begin
        longint bell = env.axil.last_write_cycle;
        env.run_and_check({"sparse latency64 ", output_name});
        cycles = env.irq_cycle - bell;
      end
      report_figure({"latency_sparse_64x64x64_", output_name, "_cycles"}, real'(cycles), "cycles", "<= 1500",
                    cycles <= 1500);
    end
  endtask

  // A sparse step covers 64 dense K positions, so the ideal chunk of the
  // shipped build is 1,024 steps at 4,096 dense MACs a cycle
  task automatic test_util_sparse(tmx_pair_e pair, int acc, int fmt_d, string label, real target);
    tmx_fp_job job;
    env.axi.set_mode_fixed();
    full_semantics();
    start(4);
    job = sparse_gemm(pair, 0, 0, 256, 256, 1024, fmt_d);
    job.acc = acc;
    job.make_params();
    target_layout(job);
    job.sp_packed = 1'b1;
    measure(job, {"utilization_sparse_256x256x1024_", label}, ideal_steps(256, 256, 1024, 64), target);
  endtask

  task automatic test_util_sparse_conv();
    tmx_nn_job job;
    env.axi.set_mode_fixed();
    full_semantics();
    start(4);
    job = nn_job(OP_CONV, PAIR_INT8);
    target_layout(job);
    job.batch_pad = 0;
    job.fmt_d = OUT_INT8;
    job.init = INIT_BIAS;
    job.act = ACT_NONE;
    set_conv(job, 1, 32, 32, 64, 128, 3, 3, 1, 1, 1, 1, 1, 1);
    make_sparse(job);
    if (job.m != 1024) tmx_report::error($sformatf("convolution gives %0d output pixels, not 1024", job.m));
    measure(job, "utilization_sparse_conv3x3_c64", ideal_steps(job.m, job.n, job.k, 64), 0.0);
  endtask

  // Lane-array register toggles of a sparse INT8 job against its dense
  // equivalent. Both run the same dense MACs, so the ratio is also that of
  // toggles per dense MAC. Each measured job follows one of the other kind.
  task automatic test_toggle_sparse();
    tmx_gemm_job jobs[$];
    tmx_fp_job sparse;
    tmx_fp_job dense;
    tmx_gemm_job equivalent;
    string sparse_window;
    string dense_window;
    env.axi.set_mode_fast();
    full_semantics();
    start(8);
    toggle_open();
    sparse = sparse_gemm(PAIR_INT8, 0, 0, env.blk, env.blk, 2 * env.chunk_bytes, OUT_INT32);
    target_layout(sparse);
    sparse.a_profile = PROF_TYPICAL;
    jobs.push_back(sparse);
    place_jobs(jobs);
    ring_and_check("sparse warm-up");
    equivalent = env.dense_equivalent(sparse);
    if (!$cast(dense, equivalent)) begin
      tmx_report::error("toggle sparse: the dense equivalent is not a floating-point job record");
      return;
    end
    jobs.delete();
    jobs.push_back(dense);
    place_jobs(jobs);
    ring_and_check("dense warm-up");

    toggle_mark();
    rerun(sparse, "sparse measured");
    sparse_window = toggle_save("sparse");
    toggle_mark();
    rerun(dense, "dense measured");
    dense_window = toggle_save("dense");
    tmx_report::info($sformatf("toggle sparse: %0d dense MACs in each job",
                               longint'(sparse.m) * sparse.n * sparse.k));
    toggle_check({"ratio sparse_int8_lane_register_toggles_per_dense_mac u_array regs ", sparse_window, " ",
                  dense_window, " none"});
    toggle_close();
  endtask
endclass
