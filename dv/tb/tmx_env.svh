// Test environment: stimulus placement, ring handling and scoreboard

class tmx_report;
  static int errors = 0;
  static int max_errors = 30;
  static virtual tmx_ctl_if ctl;
  static int results_fd = 0;

  static function void error(string message);
    errors++;
    if (errors <= max_errors) $display("ERROR @%0d: %s", ctl.cycle, message);
    if (errors == max_errors) $display("ERROR: further errors are counted but not printed");
  endfunction

  static function void info(string message);
    $display("INFO @%0d: %s", ctl.cycle, message);
  endfunction

  // Measured figure against its target, printed for the results file
  static function void figure(string name, real value, string unit, string target, bit met);
    string verdict = "MET";
    if (!met) verdict = "MISSED";
    $display("RESULT %s = %0.2f %s (target %s) %s", name, value, unit, target, verdict);
  endfunction
endclass

class tmx_cov;
  int m_class;
  int n_class;
  int k_class;
  int fmt_d;
  int init;
  int act;
  int b_layout;
  bit d_gap;
  bit a_aligned;
  bit d_aligned;

  covergroup cg_job;
    cp_m: coverpoint m_class {
      bins tiny = {0}; bins below_block = {1}; bins block_multiple = {2}; bins ragged_above = {3};
    }
    cp_n: coverpoint n_class {
      bins tiny = {0}; bins below_block = {1}; bins block_multiple = {2}; bins ragged_above = {3};
    }
    cp_k: coverpoint k_class {
      bins tiny = {0};
      bins below_slice = {1};
      bins ragged = {2};
      bins slice_multiple = {3};
      bins chunk_multiple = {4};
    }
    cp_fmt: coverpoint fmt_d {bins int32 = {OUT_INT32}; bins int8 = {OUT_INT8};}
    cp_init: coverpoint init {bins zero = {INIT_ZERO}; bins bias = {INIT_BIAS};}
    cp_act: coverpoint act {
      bins none = {ACT_NONE}; bins relu = {ACT_RELU}; bins clamp = {ACT_CLAMP};
    }
    cx_fmt_init: cross cp_fmt, cp_init;
    cx_m_n: cross cp_m, cp_n;
  endgroup

  // Memory layout of the operands and the output
  covergroup cg_layout;
    cp_b_layout: coverpoint b_layout {bins plain = {0}; bins packed_tiles = {1}; bins other = {2};}
    cp_d_gap: coverpoint d_gap {bins dense_rows = {0}; bins padded_rows = {1};}
    cp_a_aligned: coverpoint a_aligned {bins unaligned = {0}; bins aligned = {1};}
    cp_d_aligned: coverpoint d_aligned {bins unaligned = {0}; bins aligned = {1};}
    cp_fmt_d: coverpoint fmt_d {bins int32 = {OUT_INT32}; bins int8 = {OUT_INT8};}
    cx_gap_fmt: cross cp_d_gap, cp_fmt_d;
  endgroup

  function new();
    cg_job = new();
    cg_layout = new();
  endfunction

  static function int edge_class(int unsigned value, int blk);
    if (value <= 3) return 0;
    if (value < blk) return 1;
    if (value % blk == 0) return 2;
    return 3;
  endfunction

  function void sample (tmx_desc desc, int blk, int chunk_bytes);
    m_class = edge_class(desc.m, blk);
    n_class = edge_class(desc.n, blk);
    if (desc.k <= 3) k_class = 0;
    else if (desc.k < 32) k_class = 1;
    else if (desc.k % 32 != 0) k_class = 2;
    else if (desc.k % chunk_bytes != 0) k_class = 3;
    else k_class = 4;
    fmt_d = desc.fmt_d;
    init  = desc.init;
    act   = desc.act;
    if (desc.b_chunk_stride == chunk_bytes && desc.b_blk_stride == blk * desc.b_stride)
      b_layout = 0;
    else if (desc.b_stride == chunk_bytes) b_layout = 1;
    else b_layout = 2;
    d_gap = desc.d_stride > desc.n * desc.esize();
    a_aligned = desc.a[5:0] == 0;
    d_aligned = desc.d[5:0] == 0;
    cg_job.sample();
    cg_layout.sample();
  endfunction
endclass

// Special values of operands, scales and outputs
class tmx_fp_cov;
  int operand_code;
  int scale_code;
  int output_code;
  int block_code;
  int pair;
  int acc;
  int fmt_d;
  int init;
  int act;

  // Operand format times value class, only the pairs a format can hold
  covergroup cg_operand;
    cp_value: coverpoint operand_code {
      bins int8_zero = {0 * 8 + CLS_ZERO};
      bins int8_other = {0 * 8 + CLS_NORMAL};
      bins int8_extreme = {0 * 8 + CLS_MAX};
      bins e4m3_zero = {1 * 8 + CLS_ZERO};
      bins e4m3_subnormal = {1 * 8 + CLS_SUB};
      bins e4m3_normal = {1 * 8 + CLS_NORMAL};
      bins e4m3_max = {1 * 8 + CLS_MAX};
      bins e4m3_nan = {1 * 8 + CLS_NAN};
      bins e5m2_zero = {2 * 8 + CLS_ZERO};
      bins e5m2_subnormal = {2 * 8 + CLS_SUB};
      bins e5m2_normal = {2 * 8 + CLS_NORMAL};
      bins e5m2_max = {2 * 8 + CLS_MAX};
      bins e5m2_inf = {2 * 8 + CLS_INF};
      bins e5m2_nan = {2 * 8 + CLS_NAN};
      bins fp4_zero = {3 * 8 + CLS_ZERO};
      bins fp4_subnormal = {3 * 8 + CLS_SUB};
      bins fp4_normal = {3 * 8 + CLS_NORMAL};
      bins fp4_max = {3 * 8 + CLS_MAX};
      bins mxe4m3_zero = {4 * 8 + CLS_ZERO};
      bins mxe4m3_subnormal = {4 * 8 + CLS_SUB};
      bins mxe4m3_normal = {4 * 8 + CLS_NORMAL};
      bins mxe4m3_max = {4 * 8 + CLS_MAX};
      bins mxe4m3_nan = {4 * 8 + CLS_NAN};
      bins mxe5m2_zero = {5 * 8 + CLS_ZERO};
      bins mxe5m2_subnormal = {5 * 8 + CLS_SUB};
      bins mxe5m2_normal = {5 * 8 + CLS_NORMAL};
      bins mxe5m2_max = {5 * 8 + CLS_MAX};
      bins mxe5m2_inf = {5 * 8 + CLS_INF};
      bins mxe5m2_nan = {5 * 8 + CLS_NAN};
      bins mxfp4_zero = {6 * 8 + CLS_ZERO};
      bins mxfp4_subnormal = {6 * 8 + CLS_SUB};
      bins mxfp4_normal = {6 * 8 + CLS_NORMAL};
      bins mxfp4_max = {6 * 8 + CLS_MAX};
      bins fp16_zero = {7 * 8 + CLS_ZERO};
      bins fp16_subnormal = {7 * 8 + CLS_SUB};
      bins fp16_normal = {7 * 8 + CLS_NORMAL};
      bins fp16_max = {7 * 8 + CLS_MAX};
      bins fp16_inf = {7 * 8 + CLS_INF};
      bins fp16_nan = {7 * 8 + CLS_NAN};
      bins bf16_zero = {8 * 8 + CLS_ZERO};
      bins bf16_subnormal = {8 * 8 + CLS_SUB};
      bins bf16_normal = {8 * 8 + CLS_NORMAL};
      bins bf16_max = {8 * 8 + CLS_MAX};
      bins bf16_inf = {8 * 8 + CLS_INF};
      bins bf16_nan = {8 * 8 + CLS_NAN};
    }
  endgroup

  // E8M0 scale bytes of A (0) and B (1)
  covergroup cg_scale;
    cp_scale: coverpoint scale_code {
      bins a_zero = {0}; bins a_low = {1}; bins a_one = {2}; bins a_high = {3};
      bins a_top = {4}; bins a_nan = {5};
      bins b_zero = {8}; bins b_low = {9}; bins b_one = {10}; bins b_high = {11};
      bins b_top = {12}; bins b_nan = {13};
    }
  endgroup

  // Output format times stored value class; max is saturation for FP8 and INT8
  covergroup cg_output;
    cp_value: coverpoint output_code {
      bins int32_zero = {OUT_INT32 * 8 + CLS_ZERO};
      bins int32_other = {OUT_INT32 * 8 + CLS_NORMAL};
      bins int8_zero = {OUT_INT8 * 8 + CLS_ZERO};
      bins int8_other = {OUT_INT8 * 8 + CLS_NORMAL};
      bins int8_saturated = {OUT_INT8 * 8 + CLS_MAX};
      bins fp32_zero = {OUT_FP32 * 8 + CLS_ZERO};
      bins fp32_subnormal = {OUT_FP32 * 8 + CLS_SUB};
      bins fp32_normal = {OUT_FP32 * 8 + CLS_NORMAL};
      bins fp32_inf = {OUT_FP32 * 8 + CLS_INF};
      bins fp32_nan = {OUT_FP32 * 8 + CLS_NAN};
      bins fp16_zero = {OUT_FP16 * 8 + CLS_ZERO};
      bins fp16_subnormal = {OUT_FP16 * 8 + CLS_SUB};
      bins fp16_normal = {OUT_FP16 * 8 + CLS_NORMAL};
      bins fp16_inf = {OUT_FP16 * 8 + CLS_INF};
      bins fp16_nan = {OUT_FP16 * 8 + CLS_NAN};
      bins bf16_zero = {OUT_BF16 * 8 + CLS_ZERO};
      bins bf16_subnormal = {OUT_BF16 * 8 + CLS_SUB};
      bins bf16_normal = {OUT_BF16 * 8 + CLS_NORMAL};
      bins bf16_inf = {OUT_BF16 * 8 + CLS_INF};
      bins bf16_nan = {OUT_BF16 * 8 + CLS_NAN};
      bins e4m3_zero = {OUT_E4M3 * 8 + CLS_ZERO};
      bins e4m3_subnormal = {OUT_E4M3 * 8 + CLS_SUB};
      bins e4m3_normal = {OUT_E4M3 * 8 + CLS_NORMAL};
      bins e4m3_saturated = {OUT_E4M3 * 8 + CLS_MAX};
      bins e4m3_nan = {OUT_E4M3 * 8 + CLS_NAN};
      bins e5m2_zero = {OUT_E5M2 * 8 + CLS_ZERO};
      bins e5m2_subnormal = {OUT_E5M2 * 8 + CLS_SUB};
      bins e5m2_normal = {OUT_E5M2 * 8 + CLS_NORMAL};
      bins e5m2_saturated = {OUT_E5M2 * 8 + CLS_MAX};
      bins e5m2_inf = {OUT_E5M2 * 8 + CLS_INF};
      bins e5m2_nan = {OUT_E5M2 * 8 + CLS_NAN};
      bins mxe4m3_zero = {OUT_MXE4M3 * 8 + CLS_ZERO};
      bins mxe4m3_subnormal = {OUT_MXE4M3 * 8 + CLS_SUB};
      bins mxe4m3_normal = {OUT_MXE4M3 * 8 + CLS_NORMAL};
      bins mxe4m3_saturated = {OUT_MXE4M3 * 8 + CLS_MAX};
      bins mxe4m3_nan = {OUT_MXE4M3 * 8 + CLS_NAN};
      bins mxe5m2_zero = {OUT_MXE5M2 * 8 + CLS_ZERO};
      bins mxe5m2_normal = {OUT_MXE5M2 * 8 + CLS_NORMAL};
      bins mxe5m2_saturated = {OUT_MXE5M2 * 8 + CLS_MAX};
      bins mxe5m2_inf = {OUT_MXE5M2 * 8 + CLS_INF};
      bins mxe5m2_nan = {OUT_MXE5M2 * 8 + CLS_NAN};
      bins mxfp4_zero = {OUT_MXFP4 * 8 + CLS_ZERO};
      bins mxfp4_subnormal = {OUT_MXFP4 * 8 + CLS_SUB};
      bins mxfp4_normal = {OUT_MXFP4 * 8 + CLS_NORMAL};
      bins mxfp4_max = {OUT_MXFP4 * 8 + CLS_MAX};
    }
  endgroup

  // MX output blocks by their scale byte: 0 for an all-zero block, 254 - emax
  // at the top of the range, 0xFF for an MXFP4 block with a special value.
  // A finite block maximum stays below 2^128, so 254 itself never occurs.
  covergroup cg_mx_block;
    cp_block: coverpoint block_code {
      bins mxe4m3_zero_scale = {0}; bins mxe4m3_mid = {1}; bins mxe4m3_top = {2};
      bins mxe5m2_zero_scale = {4}; bins mxe5m2_mid = {5}; bins mxe5m2_top = {6};
      bins mxfp4_zero_scale = {8}; bins mxfp4_mid = {9}; bins mxfp4_top = {10};
      bins mxfp4_special = {11};
    }
  endgroup

  // Job modes
  covergroup cg_fp_job;
    cp_pair: coverpoint pair {
      bins int8 = {PAIR_INT8}; bins fp8 = {PAIR_FP8}; bins mx8 = {PAIR_MX8};
      bins fp4 = {PAIR_FP4}; bins mxfp4 = {PAIR_MXFP4}; bins fp16 = {PAIR_FP16};
      bins bf16 = {PAIR_BF16};
    }
    cp_acc: coverpoint acc {bins int32 = {0}; bins fp32 = {1}; bins fp16 = {2};}
    cp_fmt_d: coverpoint fmt_d {
      bins int32 = {OUT_INT32}; bins int8 = {OUT_INT8}; bins fp32 = {OUT_FP32};
      bins fp16 = {OUT_FP16}; bins bf16 = {OUT_BF16}; bins e4m3 = {OUT_E4M3};
      bins e5m2 = {OUT_E5M2}; bins mxe4m3 = {OUT_MXE4M3}; bins mxe5m2 = {OUT_MXE5M2};
      bins mxfp4 = {OUT_MXFP4};
    }
    cp_init: coverpoint init {bins zero = {INIT_ZERO}; bins bias = {INIT_BIAS}; bins prior = {INIT_PRIOR};}
    cp_act: coverpoint act {
      bins none = {ACT_NONE}; bins relu = {ACT_RELU}; bins clamp = {ACT_CLAMP}; bins leaky = {ACT_LEAKY};
    }
    cx_acc_init: cross cp_acc, cp_init;
    cx_pair_init: cross cp_pair, cp_init;
  endgroup

  function new();
    cg_operand = new();
    cg_scale = new();
    cg_output = new();
    cg_mx_block = new();
    cg_fp_job = new();
  endfunction

  // One sample per value class present in the tensor
  function void sample_operands(int fmt, const ref bit [15:0] values[]);
    bit [7:0] seen = '0;
    foreach (values[i]) seen[tmx_fp::classify(fmt, values[i])] = 1'b1;
    for (int cls = 0; cls < 8; cls++) begin
      if (!seen[cls]) continue;
      operand_code = fmt * 8 + cls;
      cg_operand.sample();
    end
  endfunction

  static function int scale_class(bit [7:0] value);
    if (value == 0) return 0;
    if (value < 127) return 1;
    if (value == 127) return 2;
    if (value < 254) return 3;
    if (value == 254) return 4;
    return 5;
  endfunction

  function void sample_scales(int operand, const ref bit [7:0] values[]);
    bit [7:0] seen = '0;
    foreach (values[i]) seen[scale_class(values[i])] = 1'b1;
    for (int cls = 0; cls < 6; cls++) begin
      if (!seen[cls]) continue;
      scale_code = operand * 8 + cls;
      cg_scale.sample();
    end
  endfunction

  function void sample_job(tmx_fp_job job);
    pair = job.pair;
    acc = job.acc;
    fmt_d = job.fmt_d;
    init = job.init;
    act = job.act;
    cg_fp_job.sample();
  endfunction

  // Output classes from the expected image
  function void sample_outputs(tmx_fp_job job, tmx_mem image);
    bit [15:0] seen = '0;
    bit [15:0] blocks = '0;
    int bits = tmx_fp::output_bits(job.fmt_d);
    int top = (job.fmt_d == OUT_MXE4M3) ? 254 - 8 : (job.fmt_d == OUT_MXE5M2) ? 254 - 15 : 254 - 2;
    for (int unsigned row = 0; row < job.m; row++) begin
      addr_t base = job.d_address + addr_t'(longint'(row) * job.d_stride);
      for (int unsigned col = 0; col < job.n; col++) begin
        bit [31:0] value = '0;
        addr_t at = base + addr_t'((longint'(col) * bits) / 8);
        for (int b = 0; b < (bits + 7) / 8; b++) value[8*b+:8] = image.read_byte(at + addr_t'(b));
        if (bits == 4) value = (col % 2 == 0) ? value & 32'hF : (value >> 4) & 32'hF;
        seen[tmx_fp::classify_out(job.fmt_d, value)] = 1'b1;
      end
      if (tmx_fp::output_is_mx(job.fmt_d)) begin
        for (int unsigned q = 0; q < (job.n + 31) / 32; q++) begin
          bit [7:0] value = image.read_byte(
              job.sd_address + addr_t'(longint'(row) * job.sd_stride + q));
          int kind = (value == 0) ? 0 : (value == top) ? 2 : (value == 8'hFF) ? 3 : 1;
          blocks[(job.fmt_d-OUT_MXE4M3)*4+kind] = 1'b1;
        end
      end
    end
    for (int cls = 0; cls < 8; cls++) begin
      if (!seen[cls]) continue;
      output_code = job.fmt_d * 8 + cls;
      cg_output.sample();
    end
    for (int code = 0; code < 12; code++) begin
      if (!blocks[code]) continue;
      block_code = code;
      cg_mx_block.sample();
    end
  endfunction
endclass

class tmx_env;
  int lanes;
  int spm_kb;
  int blk;
  int chunk_bytes;
  virtual tmx_ctl_if ctl;
  tmx_mem mem;
  tmx_axi_mem axi;
  tmx_axil_drv axil;
  tmx_model model;
  tmx_cov cov;
  tmx_fp_cov fp_cov;
  tmx_trans_cov trans_cov;
  tmx_fp_job fp_jobs[int unsigned];

  // Ring as software sees it
  addr_t ring_base;
  int unsigned ring_size;
  int unsigned tail;
  int unsigned head;
  bit [31:0] jobs_retired;
  tmx_desc slots[int unsigned];

  // Bump allocator for operands
  addr_t next_free;

  longint irq_cycle;

  string fp_vectors;

  function new(int lanes_value, int spm_kb_value, virtual tmx_axi_if axi_vif,
               virtual tmx_axil_if axil_vif, virtual tmx_ctl_if ctl_vif);
    lanes = lanes_value;
    spm_kb = spm_kb_value;
    ctl = ctl_vif;
    model = new(lanes, spm_kb);
    if ($value$plusargs("FPVECTORS=%s", fp_vectors)) model.fp_dump_fd = $fopen(fp_vectors, "w");
    blk = model.blk;
    chunk_bytes = model.chunk_bytes;
    mem = new();
    axi = new(axi_vif, ctl_vif, mem);
    axil = new(axil_vif, ctl_vif);
    cov = new();
    fp_cov = new();
    trans_cov = new();
    next_free = 40'h12_3400_0000 + addr_t'($urandom_range(1023) * 64);
    ring_size = 0;
    tail = 0;
    head = 0;
    jobs_retired = 0;
  endfunction

  task automatic cycles(int count);
    repeat (count) begin
      @(posedge ctl.clk);
      #1;
    end
  endtask

  // Reset of the block and of the fabric around it
  task automatic reset(int length = 8, bit probe = 1'b0);
    ctl.rst_n = 1'b0;
    // Register requests held through reset must not be taken
    if (probe) begin
      axil.vif.awvalid = 1'b1;
      axil.vif.awaddr  = REG_RING_TAIL;
      axil.vif.wvalid  = 1'b1;
      axil.vif.wdata   = 32'h1;
      axil.vif.wstrb   = 4'hF;
      axil.vif.arvalid = 1'b1;
      axil.vif.araddr  = REG_ID;
    end
    cycles(length);
    if (probe) axil.idle();
    ctl.rst_n = 1'b1;
    ctl.resets++;
    ring_size = 0;
    tail = 0;
    head = 0;
    jobs_retired = 0;
  endtask

  // Memory writes go to the design's memory and the model's image alike
  function void poke(addr_t address, const ref byte unsigned data[]);
    mem.write_bytes(address, data);
    model.image.write_bytes(address, data);
  endfunction

  function void poke_byte(addr_t address, byte unsigned value);
    byte unsigned data[] = new[1];
    data[0] = value;
    poke(address, data);
  endfunction

  function void poke_word(addr_t address, bit [31:0] value);
    mem.write_word(address, value);
    model.image.write_word(address, value);
  endfunction

  function addr_t allocate(longint unsigned bytes, int unsigned offset);
    addr_t start;
    start = {next_free[39:6], 6'd0} + addr_t'(64 * $urandom_range(3)) + addr_t'(offset);
    next_free = start + addr_t'(bytes) + 64;
    return start;
  endfunction

  function byte unsigned element(tmx_data_kind_e kind, int unsigned row, int unsigned col,
                                 int unsigned depth);
    int unsigned last_group = (depth - 1) / 32;
    case (kind)
      DATA_EXTREME: begin
        case ($urandom_range(
            5
        ))
          0: return 8'h80;
          1: return 8'h7F;
          2: return 8'h81;
          3: return 8'h00;
          default: return $urandom_range(255);
        endcase
      end
      DATA_SPARSE: begin
        if ($urandom_range(1) == 0) return 8'h00;
        return ($urandom_range(1) == 0) ? 8'h80 + $urandom_range(3) : 8'h7F - $urandom_range(3);
      end
      DATA_ZERO_EDGE: begin
        if (col / 32 == 0 || col / 32 == last_group) return 8'h00;
        if (row % 5 == 3) return 8'h00;
        return $urandom_range(255);
      end
      DATA_SMALL: return 8'($urandom_range(6)) - 8'd3;
      default: return $urandom_range(255);
    endcase
  endfunction

  // Operands, parameters and a dirty output area in memory
  function void place(tmx_gemm_job job);
    tmx_fp_job fp_job;
    tmx_nn_job nn_job;
    tmx_sem_job sem_job;
    if ($cast(sem_job, job)) return;
    if ($cast(nn_job, job)) begin
      place_nn(nn_job);
      return;
    end
    if ($cast(fp_job, job)) begin
      place_fp(fp_job);
      return;
    end
    place_int8(job);
  endfunction

  function void place_int8(tmx_gemm_job job);
    byte unsigned region[];
    longint unsigned bytes;
    int unsigned b_tiles = (job.n + blk - 1) / blk;
    int unsigned chunks = (job.k + chunk_bytes - 1) / chunk_bytes;
    int unsigned tile_cols = (job.n < blk) ? job.n : blk;

    // A, row-major with padded rows
    job.a_stride = job.k + job.a_pad;
    bytes = longint'(job.m - 1) * job.a_stride + job.k;
    job.a_address = allocate(bytes, job.a_offset);
    job.a_bytes = bytes;
    region = new[bytes];
    foreach (region[i]) region[i] = $urandom_range(255);
    for (int unsigned row = 0; row < job.m; row++) begin
      for (int unsigned col = 0; col < job.k; col++) begin
        int at = int'(longint'(row) * job.a_stride + col);
        byte unsigned value = element(job.a_data, row, col, job.k);
        region[at] = value;
      end
    end
    poke(job.a_address, region);

    // B, held as B transposed in one of three layouts
    case (job.b_layout)
      B_PLAIN: begin
        job.b_stride = job.k + job.b_pad;
        job.b_blk_stride = longint'(blk) * job.b_stride;
        job.b_chunk_stride = chunk_bytes;
        bytes = longint'(job.n - 1) * job.b_stride + job.k;
      end
      B_PACKED: begin
        job.b_stride = chunk_bytes + job.b_pad;
        job.b_chunk_stride = longint'(tile_cols) * job.b_stride + job.b_pad;
        job.b_blk_stride = longint'(chunks) * job.b_chunk_stride + job.b_pad;
        bytes = longint'(b_tiles) * job.b_blk_stride;
      end
      default: begin
        job.b_stride = chunk_bytes + job.b_pad;
        job.b_blk_stride = longint'(tile_cols) * job.b_stride + job.b_pad;
        job.b_chunk_stride = longint'(b_tiles) * job.b_blk_stride + job.b_pad;
        bytes = longint'(chunks) * job.b_chunk_stride;
      end
    endcase
    job.b_address = allocate(bytes, job.b_offset);
    job.b_bytes = bytes;
    region = new[bytes];
    foreach (region[i]) region[i] = $urandom_range(255);
    for (int unsigned col = 0; col < job.n; col++) begin
      for (int unsigned depth = 0; depth < job.k; depth++) begin
        int at = int'(longint'(col % blk) * job.b_stride + longint'(col / blk) * job.b_blk_stride
                      + longint'(depth / chunk_bytes) * job.b_chunk_stride + (depth % chunk_bytes));
        byte unsigned value = element(job.b_data, col, depth, job.k);
        region[at] = value;
      end
    end
    poke(job.b_address, region);

    // Parameters, 16 bytes per column
    job.p_address = allocate(longint'(job.n) * PARAM_BYTES, job.p_offset * 4);
    region = new[job.n * PARAM_BYTES];
    for (int unsigned col = 0; col < job.n; col++) begin
      bit [31:0] shift_word = {
        $urandom_range(3) == 0 ? 26'($urandom()) : 26'h0, 6'(job.shift[col])
      };
      bit [127:0] record = {shift_word, job.mult[col], $urandom(), job.bias[col]};
      for (int b = 0; b < PARAM_BYTES; b++) region[col*PARAM_BYTES+b] = record[8*b+:8];
    end
    poke(job.p_address, region);

    // Output area starts dirty
    job.d_stride = longint'(job.n) * job.esize() + job.d_pad;
    bytes = longint'(job.m - 1) * job.d_stride + longint'(job.n) * job.esize();
    job.d_address = allocate(bytes, job.d_offset);
    region = new[bytes];
    foreach (region[i]) region[i] = $urandom_range(255);
    poke(job.d_address, region);
  endfunction

  // Element bits at element k of a row that starts at byte offset base
  static function void put_element(ref byte unsigned region[], input longint unsigned base,
                                   input int bits, input longint unsigned k, input bit [15:0] value);
    longint unsigned at = base + (k * bits) / 8;
    case (bits)
      4: begin
        if (k % 2 == 0) region[at] = {region[at][7:4], value[3:0]};
        else region[at] = {value[3:0], region[at][3:0]};
      end
      16: begin
        region[at]   = value[7:0];
        region[at+1] = value[15:8];
      end
      default: region[at] = value[7:0];
    endcase
  endfunction

  // Operand values of a job from its profiles
  function void make_values(tmx_fp_job job);
    int unsigned groups = (job.k + 31) / 32;
    job.a_values = new[job.m * job.k];
    job.b_values = new[job.n * job.k];
    foreach (job.a_values[i]) job.a_values[i] = tmx_fp::draw(job.fmt_a, job.a_profile);
    foreach (job.b_values[i]) job.b_values[i] = tmx_fp::draw(job.fmt_b, job.b_profile);
    zero_groups(job.a_values, job.m, job.k, job.a_profile);
    zero_groups(job.b_values, job.n, job.k, job.b_profile);
    sprinkle(job.a_values, job.fmt_a, job.a_profile);
    sprinkle(job.b_values, job.fmt_b, job.b_profile);
    job.a_scales = new[job.m * groups];
    job.b_scales = new[job.n * groups];
    foreach (job.a_scales[i]) job.a_scales[i] = tmx_fp::scale(job.sa_kind, i % groups);
    foreach (job.b_scales[i]) job.b_scales[i] = tmx_fp::scale(job.sb_kind, i % groups);
    job.c_values = new[job.m * job.n];
    foreach (job.c_values[i]) begin
      case (job.acc)
        ACC_INT32: job.c_values[i] = $urandom();
        ACC_FP16: job.c_values[i] = {16'h0, tmx_fp::draw(FMT_FP16, PROF_WIDE)};
        default: job.c_values[i] = tmx_fp_job::random_fp32(0);
      endcase
    end
  endfunction

  // Sparse operands lose whole 32-element groups as well
  static function void zero_groups(ref bit [15:0] values[], input int unsigned rows,
                                   input int unsigned depth, input tmx_profile_e profile);
    if (profile != PROF_SPARSE) return;
    for (int unsigned row = 0; row < rows; row++)
    for (int unsigned group = 0; group * 32 < depth; group++) begin
      if ($urandom_range(1)) continue;
      for (int unsigned i = group * 32; i < depth && i < group * 32 + 32; i++)
      values[row*depth+i] = 16'h0;
    end
  endfunction

  // A few infinities and NaNs in an otherwise finite tensor
  static function void sprinkle(ref bit [15:0] values[], input int fmt,
                                input tmx_profile_e profile);
    if (profile != PROF_SPECIAL || values.size() == 0) return;
    repeat (1 + $urandom_range(3)) begin
      int at = $urandom_range(values.size() - 1);
      values[at] = $urandom_range(1) ? tmx_fp::make(fmt, CLS_INF, 1'b0) :
          tmx_fp::make(fmt, CLS_NAN, 1'b0);
    end
  endfunction

  // B transposed, plain, packed or chunk-major
  function void place_bt(tmx_fp_job job);
    byte unsigned region[];
    longint unsigned bytes;
    int bits_b = tmx_fp::operand_bits(job.fmt_b);
    longint unsigned b_row = tmx_fp::row_bytes(bits_b, job.k);
    int unsigned chunk_elems = chunk_bytes * 8 / bits_b;
    int unsigned chunks = (b_row + chunk_bytes - 1) / chunk_bytes;
    int unsigned b_tiles = (job.n + blk - 1) / blk;
    int unsigned tile_cols = (job.n < blk) ? job.n : blk;
    if (job.sparse) begin
      place_sparse_b(job);
      return;
    end
    case (job.b_layout)
      B_PLAIN: begin
        job.b_stride = b_row + job.b_pad;
        job.b_blk_stride = longint'(blk) * job.b_stride;
        job.b_chunk_stride = chunk_bytes;
        bytes = longint'(job.n - 1) * job.b_stride + b_row;
      end
      B_PACKED: begin
        job.b_stride = chunk_bytes + job.b_pad;
        job.b_chunk_stride = longint'(tile_cols) * job.b_stride + job.b_pad;
        job.b_blk_stride = longint'(chunks) * job.b_chunk_stride + job.b_pad;
        bytes = longint'(b_tiles) * job.b_blk_stride;
      end
      default: begin
        job.b_stride = chunk_bytes + job.b_pad;
        job.b_blk_stride = longint'(tile_cols) * job.b_stride + job.b_pad;
        job.b_chunk_stride = longint'(b_tiles) * job.b_blk_stride + job.b_pad;
        bytes = longint'(chunks) * job.b_chunk_stride;
      end
    endcase
    job.b_address = allocate(bytes, job.b_offset);
    job.b_bytes = bytes;
    region = new[bytes];
    foreach (region[i]) region[i] = $urandom_range(255);
    for (int unsigned col = 0; col < job.n; col++) begin
      longint unsigned base = longint'(col % blk) * job.b_stride +
          longint'(col / blk) * job.b_blk_stride;
      for (int unsigned chunk = 0; chunk < chunks; chunk++)
      for (int unsigned i = chunk * chunk_elems; i < job.k && i < (chunk + 1) * chunk_elems; i++)
      put_element(region, base + longint'(chunk) * job.b_chunk_stride, bits_b, i - chunk * chunk_elems,
                  job.b_values[col*job.k+i]);
    end
    poke(job.b_address, region);
  endfunction

  // B scales in the layout of B
  function void place_bt_scales(tmx_fp_job job);
    byte unsigned region[];
    longint unsigned bytes;
    int bits_b = tmx_fp::operand_bits(job.fmt_b);
    longint unsigned b_row = tmx_fp::row_bytes(bits_b, job.k);
    int unsigned groups = (job.k + 31) / 32;
    int unsigned chunk_elems = chunk_bytes * 8 / bits_b;
    int unsigned chunks = (b_row + chunk_bytes - 1) / chunk_bytes;
    int unsigned b_tiles = (job.n + blk - 1) / blk;
    int unsigned tile_cols = (job.n < blk) ? job.n : blk;
    int unsigned scale_chunk = chunk_elems / 32;
    if (job.b_layout == B_PLAIN) begin
      job.sb_stride = groups + job.sb_pad;
      job.sb_blk_stride = longint'(blk) * job.sb_stride;
      job.sb_chunk_stride = scale_chunk;
      bytes = longint'(job.n - 1) * job.sb_stride + groups;
    end else begin
      job.sb_stride = scale_chunk + job.sb_pad;
      job.sb_chunk_stride = longint'(tile_cols) * job.sb_stride + job.sb_pad;
      job.sb_blk_stride = longint'(chunks) * job.sb_chunk_stride + job.sb_pad;
      bytes = longint'(b_tiles) * job.sb_blk_stride;
    end
    job.sb_address = allocate(bytes, $urandom_range(63));
    region = new[bytes];
    foreach (region[i]) region[i] = $urandom_range(255);
    for (int unsigned col = 0; col < job.n; col++)
    for (int unsigned g = 0; g < groups; g++) begin
      longint unsigned at = longint'(col % blk) * job.sb_stride +
          longint'(col / blk) * job.sb_blk_stride + longint'(g / scale_chunk) * job.sb_chunk_stride +
          (g % scale_chunk);
      region[at] = job.b_scales[col*groups+g];
    end
    poke(job.sb_address, region);
  endfunction

  // Extension record just below the parameter records
  function void place_params(tmx_fp_job job);
    byte unsigned region[];
    longint unsigned bytes;
    tmx_nn_job nn_job;
    bytes = EXT_BYTES + longint'(job.n) * PARAM_BYTES;
    job.p_address = allocate(bytes, job.p_offset * 4) + EXT_BYTES;
    region = new[bytes];
    foreach (region[i]) region[i] = $urandom_range(255);
    if (job.needs_ext() || job.force_ext) begin
      bit [511:0] record = {
        {3{$urandom()}},
        job.leaky,
        job.clamp_hi_f,
        job.clamp_lo_f,
        32'(job.sd_stride),
        32'(job.sb_chunk_stride),
        32'(job.sb_blk_stride),
        32'(job.sb_stride),
        32'(job.sa_stride),
        8'($urandom_range(255)),
        job.sd_address[39:32],
        job.sb_address[39:32],
        job.sa_address[39:32],
        job.sd_address[31:0],
        job.sb_address[31:0],
        job.sa_address[31:0]
      };
      record[511:480] = $urandom();
      if ($cast(nn_job, job)) begin
        record[415:384] = 32'(nn_job.sa_batch_stride);
        record[447:416] = 32'(nn_job.sb_batch_stride);
        record[479:448] = 32'(nn_job.sd_batch_stride);
      end
      for (int b = 0; b < EXT_BYTES; b++) region[b] = record[8*b+:8];
    end
    for (int unsigned col = 0; col < job.n; col++) begin
      bit [31:0] shift_word = {
        $urandom_range(3) == 0 ? 26'($urandom()) : 26'h0, 6'(job.shift[col])
      };
      bit [127:0] record = {shift_word, job.mult[col], job.scale_f[col], job.bias_f[col]};
      for (int b = 0; b < PARAM_BYTES; b++) region[EXT_BYTES+col*PARAM_BYTES+b] = record[8*b+:8];
    end
    poke(job.p_address - EXT_BYTES, region);
  endfunction

  // Operands, scales, extension record, prior C, parameters and dirty outputs
  function void place_fp(tmx_fp_job job);
    byte unsigned region[];
    longint unsigned bytes;
    int bits_a = tmx_fp::operand_bits(job.fmt_a);
    longint unsigned a_row = tmx_fp::row_bytes(bits_a, job.k);
    int unsigned groups = (job.k + 31) / 32;
    int csize = (job.acc == ACC_FP16) ? 2 : 4;
    bit mx_in = tmx_fp::is_mx(job.fmt_a);

    if (!job.values_fixed) make_values(job);
    if (job.sparse) sparsify(job);

    // A, row-major
    if (!job.reuse_a) begin
      job.a_stride = a_row + job.a_pad;
      bytes = longint'(job.m - 1) * job.a_stride + a_row;
      job.a_address = allocate(bytes, job.a_offset);
      job.a_bytes = bytes;
      region = new[bytes];
      foreach (region[i]) region[i] = $urandom_range(255);
      for (int unsigned row = 0; row < job.m; row++)
      for (int unsigned i = 0; i < job.k; i++)
      put_element(region, longint'(row) * job.a_stride, bits_a, i, job.a_values[row*job.k+i]);
      poke(job.a_address, region);
    end

    place_bt(job);

    // MX scales of A row-major, of B in the layout of B
    job.sa_address = addr_t'({$urandom(), $urandom()});
    if (!job.sparse) job.sb_address = addr_t'({$urandom(), $urandom()});
    if (mx_in) begin
      job.sa_stride = groups + job.sa_pad;
      bytes = longint'(job.m - 1) * job.sa_stride + groups;
      job.sa_address = allocate(bytes, job.s_offset);
      region = new[bytes];
      foreach (region[i]) region[i] = $urandom_range(255);
      for (int unsigned row = 0; row < job.m; row++) begin
        longint unsigned row_base = longint'(row) * job.sa_stride;
        for (int unsigned g = 0; g < groups; g++) region[row_base+g] = job.a_scales[row*groups+g];
      end
      poke(job.sa_address, region);
      place_bt_scales(job);
    end

    // Prior C
    job.c_address = addr_t'({$urandom(), $urandom()});
    job.c_stride = longint'(job.n) * csize + job.c_pad;
    if (job.init == INIT_PRIOR) begin
      bytes = longint'(job.m - 1) * job.c_stride + longint'(job.n) * csize;
      job.c_address = allocate(bytes, job.c_offset);
      region = new[bytes];
      foreach (region[i]) region[i] = $urandom_range(255);
      for (int unsigned row = 0; row < job.m; row++) begin
        longint unsigned row_base = longint'(row) * job.c_stride;
        for (int unsigned col = 0; col < job.n; col++) begin
          bit [31:0] value = job.c_values[row*job.n+col];
          for (int b = 0; b < csize; b++) region[row_base+col*csize+b] = value[8*b+:8];
        end
      end
      poke(job.c_address, region);
    end

    // Output area and its scales start dirty
    job.d_stride = job.d_row_bytes() + job.d_pad;
    bytes = longint'(job.m - 1) * job.d_stride + job.d_row_bytes();
    job.d_address = allocate(bytes, job.d_offset);
    region = new[bytes];
    foreach (region[i]) region[i] = $urandom_range(255);
    poke(job.d_address, region);
    job.sd_address = addr_t'({$urandom(), $urandom()});
    job.sd_stride = (job.n + 31) / 32 + job.sd_pad;
    job.sd_bytes = 0;
    if (tmx_fp::output_is_mx(job.fmt_d)) begin
      job.sd_bytes = longint'(job.m - 1) * job.sd_stride + (job.n + 31) / 32;
      job.sd_address = allocate(job.sd_bytes, $urandom_range(63));
      region = new[job.sd_bytes];
      foreach (region[i]) region[i] = $urandom_range(255);
      poke(job.sd_address, region);
    end

    place_params(job);
  endfunction

  // One element drawn from a profile, with a rare infinity or NaN
  static function bit [15:0] draw_element(int fmt, tmx_profile_e profile);
    if (profile == PROF_SPECIAL && $urandom_range(199) == 0)
      return $urandom_range(1) ? tmx_fp::make(fmt, CLS_INF, 1'b0) : tmx_fp::make(fmt, CLS_NAN, 1'b0);
    return tmx_fp::draw(fmt, profile);
  endfunction

  function void fill_dirty(addr_t address, longint unsigned bytes);
    byte unsigned region[] = new[bytes];
    foreach (region[i]) region[i] = $urandom_range(255);
    poke(address, region);
  endfunction

  // Convolution input, attention matrices or a K x N B, then scales, output and parameters
  function void place_nn(tmx_nn_job job);
    byte unsigned region[];
    longint unsigned bytes;
    longint unsigned row;
    longint unsigned matrix;
    int bits_a = tmx_fp::operand_bits(job.fmt_a);
    int bits_b = tmx_fp::operand_bits(job.fmt_b);
    int unsigned groups = (job.k + 31) / 32;
    int unsigned entries = (job.opcode == OP_ATTN_QK || job.opcode == OP_ATTN_PV) ? job.batch : 1;
    bit mx_in = tmx_fp::is_mx(job.fmt_a);
    bit batched = entries > 1;

    job.a_batch_stride = 0;
    job.b_batch_stride = 0;
    job.d_batch_stride = 0;
    job.sa_batch_stride = 0;
    job.sb_batch_stride = 0;
    job.sd_batch_stride = 0;

    // A: NHWC images for a convolution, else one row-major matrix per entry
    if (job.opcode == OP_CONV && job.reuse_a) begin
      // A dense twin reads the images of its sparse job
    end else if (job.opcode == OP_CONV) begin
      int unsigned image_rows = job.batch * job.ih;
      int unsigned blocks = job.padded_channels() / 32;
      row = tmx_fp::row_bytes(bits_a, longint'(job.iw) * job.c_in);
      job.a_stride = row + job.a_pad;
      bytes = longint'(image_rows - 1) * job.a_stride + row;
      job.a_address = allocate(bytes, job.a_offset);
      job.a_bytes = bytes;
      region = new[bytes];
      foreach (region[i]) region[i] = $urandom_range(255);
      for (int unsigned y = 0; y < image_rows; y++)
      for (int unsigned i = 0; i < job.iw * job.c_in; i++)
      put_element(region, longint'(y) * job.a_stride, bits_a, i,
                  draw_element(job.fmt_a, job.a_profile));
      poke(job.a_address, region);
      job.sa_address = addr_t'({$urandom(), $urandom()});
      if (mx_in) begin
        job.sa_stride = longint'(job.iw) * blocks + job.sa_pad;
        bytes = longint'(image_rows - 1) * job.sa_stride + longint'(job.iw) * blocks;
        job.sa_address = allocate(bytes, job.s_offset);
        region = new[bytes];
        foreach (region[i]) region[i] = $urandom_range(255);
        for (int unsigned y = 0; y < image_rows; y++)
        for (int unsigned x = 0; x < job.iw; x++)
        for (int unsigned cb = 0; cb < blocks; cb++) begin
          bit [7:0] value = tmx_fp::scale(job.sa_kind, cb);
          longint unsigned at = longint'(y) * job.sa_stride + x * blocks + cb;
          if (job.pixel_scales) value = 8'd112 + 8'($urandom_range(30));
          region[at] = value;
        end
        poke(job.sa_address, region);
      end
    end else begin
      row = tmx_fp::row_bytes(bits_a, job.k);
      job.a_stride = row + job.a_pad;
      matrix = longint'(job.m - 1) * job.a_stride + row;
      if (batched) job.a_batch_stride = matrix + job.batch_pad;
      bytes = longint'(entries - 1) * job.a_batch_stride + matrix;
      job.a_address = allocate(bytes, job.a_offset);
      job.a_bytes = bytes;
      region = new[bytes];
      foreach (region[i]) region[i] = $urandom_range(255);
      for (int unsigned e = 0; e < entries; e++)
      for (int unsigned r = 0; r < job.m; r++)
      for (int unsigned i = 0; i < job.k; i++)
      put_element(region, longint'(e) * job.a_batch_stride + longint'(r) * job.a_stride, bits_a, i,
                  draw_element(job.fmt_a, job.a_profile));
      poke(job.a_address, region);
      job.sa_address = addr_t'({$urandom(), $urandom()});
      if (mx_in) begin
        job.sa_stride = groups + job.sa_pad;
        matrix = longint'(job.m - 1) * job.sa_stride + groups;
        if (batched) job.sa_batch_stride = matrix + job.batch_pad;
        bytes = longint'(entries - 1) * job.sa_batch_stride + matrix;
        job.sa_address = allocate(bytes, job.s_offset);
        region = new[bytes];
        foreach (region[i]) region[i] = $urandom_range(255);
        for (int unsigned e = 0; e < entries; e++)
        for (int unsigned r = 0; r < job.m; r++)
        for (int unsigned g = 0; g < groups; g++) begin
          longint unsigned at = longint'(e) * job.sa_batch_stride + longint'(r) * job.sa_stride + g;
          region[at] = tmx_fp::scale(job.sa_kind, g);
        end
        poke(job.sa_address, region);
      end
    end

    // B: packed weights with zero channel tails, keys as rows, or K x N
    job.sb_address = addr_t'({$urandom(), $urandom()});
    if (job.opcode == OP_CONV) begin
      int unsigned padded = job.padded_channels();
      if (!job.values_fixed) begin
        job.b_values = new[job.n * job.k];
        foreach (job.b_values[i])
        job.b_values[i] = ((i % job.k) % padded < job.c_in) ? draw_element(job.fmt_b, job.b_profile) : 16'h0;
      end
      if (job.sparse) sparsify(job);
      place_bt(job);
      if (mx_in) begin
        job.b_scales = new[job.n * groups];
        foreach (job.b_scales[i]) job.b_scales[i] = tmx_fp::scale(job.sb_kind, i % groups);
        place_bt_scales(job);
      end
    end else if (job.opcode == OP_ATTN_QK) begin
      row = tmx_fp::row_bytes(bits_b, job.k);
      job.b_stride = row + job.b_pad;
      matrix = longint'(job.n - 1) * job.b_stride + row;
      if (batched) job.b_batch_stride = matrix + job.batch_pad;
      bytes = longint'(entries - 1) * job.b_batch_stride + matrix;
      job.b_address = allocate(bytes, job.b_offset);
      job.b_bytes = bytes;
      region = new[bytes];
      foreach (region[i]) region[i] = $urandom_range(255);
      for (int unsigned e = 0; e < entries; e++)
      for (int unsigned c = 0; c < job.n; c++)
      for (int unsigned i = 0; i < job.k; i++)
      put_element(region, longint'(e) * job.b_batch_stride + longint'(c) * job.b_stride, bits_b, i,
                  draw_element(job.fmt_b, job.b_profile));
      poke(job.b_address, region);
      if (mx_in) begin
        // Row-major key scales, written so that the blocked Bᵀ formula gives the same bytes
        job.sb_stride = groups + job.sb_pad;
        job.sb_blk_stride = longint'(blk) * job.sb_stride;
        job.sb_chunk_stride = (chunk_bytes * 8 / bits_b) / 32;
        matrix = longint'(job.n - 1) * job.sb_stride + groups;
        if (batched) job.sb_batch_stride = matrix + job.batch_pad;
        bytes = longint'(entries - 1) * job.sb_batch_stride + matrix;
        job.sb_address = allocate(bytes, $urandom_range(63));
        region = new[bytes];
        foreach (region[i]) region[i] = $urandom_range(255);
        for (int unsigned e = 0; e < entries; e++)
        for (int unsigned c = 0; c < job.n; c++)
        for (int unsigned g = 0; g < groups; g++) begin
          longint unsigned at = longint'(e) * job.sb_batch_stride + longint'(c) * job.sb_stride + g;
          region[at] = tmx_fp::scale(job.sb_kind, g);
        end
        poke(job.sb_address, region);
      end
    end else begin
      row = tmx_fp::row_bytes(bits_b, job.n);
      job.b_stride = row + job.b_pad;
      job.b_blk_stride = $urandom();
      job.b_chunk_stride = $urandom();
      matrix = longint'(job.k - 1) * job.b_stride + row;
      if (batched) job.b_batch_stride = matrix + job.batch_pad;
      bytes = longint'(entries - 1) * job.b_batch_stride + matrix;
      job.b_address = allocate(bytes, job.b_offset);
      job.b_bytes = bytes;
      region = new[bytes];
      foreach (region[i]) region[i] = $urandom_range(255);
      for (int unsigned e = 0; e < entries; e++)
      for (int unsigned i = 0; i < job.k; i++)
      for (int unsigned c = 0; c < job.n; c++)
      put_element(region, longint'(e) * job.b_batch_stride + longint'(i) * job.b_stride, bits_b, c,
                  draw_element(job.fmt_b, job.b_profile));
      poke(job.b_address, region);
      if (mx_in) begin
        job.sb_stride = job.n + job.sb_pad;
        job.sb_blk_stride = $urandom();
        job.sb_chunk_stride = $urandom();
        matrix = longint'(groups - 1) * job.sb_stride + job.n;
        if (batched) job.sb_batch_stride = matrix + job.batch_pad;
        bytes = longint'(entries - 1) * job.sb_batch_stride + matrix;
        job.sb_address = allocate(bytes, $urandom_range(63));
        region = new[bytes];
        foreach (region[i]) region[i] = $urandom_range(255);
        for (int unsigned e = 0; e < entries; e++)
        for (int unsigned g = 0; g < groups; g++)
        for (int unsigned c = 0; c < job.n; c++) begin
          longint unsigned at = longint'(e) * job.sb_batch_stride + longint'(g) * job.sb_stride + c;
          region[at] = tmx_fp::scale(job.sb_kind, g);
        end
        poke(job.sb_address, region);
      end
    end

    // Output and its scales start dirty
    row = job.d_row_bytes();
    job.d_stride = row + job.d_pad;
    matrix = longint'(job.m - 1) * job.d_stride + row;
    if (batched) job.d_batch_stride = matrix + job.batch_pad;
    bytes = longint'(entries - 1) * job.d_batch_stride + matrix;
    job.d_address = allocate(bytes, job.d_offset);
    fill_dirty(job.d_address, bytes);
    job.sd_address = addr_t'({$urandom(), $urandom()});
    job.sd_stride = (job.n + 31) / 32 + job.sd_pad;
    job.sd_bytes = 0;
    if (tmx_fp::output_is_mx(job.fmt_d)) begin
      matrix = longint'(job.m - 1) * job.sd_stride + (job.n + 31) / 32;
      if (batched) job.sd_batch_stride = matrix + job.batch_pad;
      job.sd_bytes = longint'(entries - 1) * job.sd_batch_stride + matrix;
      job.sd_address = allocate(job.sd_bytes, $urandom_range(63));
      fill_dirty(job.sd_address, job.sd_bytes);
    end

    place_params(job);
  endfunction

  // 2:4 sparse B

  // Kind of one group under a pattern: 0 two positions, 1 equal positions,
  // 2 zero values, 3 one nonzero value
  static function int sparse_group_kind(tmx_sp_pattern_e pattern);
    int roll = $urandom_range(99);
    case (pattern)
      SP_EQUAL: return (roll < 30) ? 1 : 0;
      SP_ZERO_GROUPS: return (roll < 30) ? 2 : 0;
      SP_ONE_NONZERO: return (roll < 30) ? 3 : 0;
      SP_MIXED: return (roll < 55) ? 0 : (roll < 70) ? 1 : (roll < 85) ? 2 : 3;
      default: return 0;
    endcase
  endfunction

  static function bit [15:0] a_special(int fmt);
    bit sign = 1'($urandom_range(1));
    if (fmt == FMT_E4M3 || $urandom_range(1)) return tmx_fp::make(fmt, CLS_NAN, 1'b0) | {8'h0, sign, 7'h0};
    return tmx_fp::make(fmt, CLS_INF, 1'b0) | {8'h0, sign, 7'h0};
  endfunction

  static function bit is_special(int fmt, bit [15:0] value);
    tmx_class_e cls = tmx_fp::classify(fmt, value);
    return fmt != FMT_INT8 && (cls == CLS_INF || cls == CLS_NAN);
  endfunction

  // Prune the drawn B to a 2:4 pattern, compress it, and leave the
  // decompressed B in b_values. With A specials asked for, some groups of
  // four get one pair of positions in every column, so that the two other
  // positions are pruned everywhere, and A gets specials next to them.
  function void sparsify(tmx_fp_job job);
    int unsigned groups = job.sp_groups();
    bit shared[];
    bit [3:0] shared_nibble[];
    if (job.sp_values.size() == 0) begin
      job.sp_values = new[job.n * 2 * groups];
      job.sp_index = new[job.n * groups];
      shared = new[groups];
      shared_nibble = new[groups];
      foreach (shared[q]) begin
        int first = $urandom_range(3);
        int second = (first + 1 + $urandom_range(2)) % 4;
        shared[q] = job.fmt_a != FMT_INT8 && job.sp_a_special != SPA_NONE && 4 * q + 3 < job.k &&
            ($urandom_range(3) == 0 || q == 0);
        shared_nibble[q] = {2'(second), 2'(first)};
      end
      for (int unsigned col = 0; col < job.n; col++) begin
        for (int unsigned q = 0; q < groups; q++) begin
          int unsigned base = col * job.k + 4 * q;
          int real_count = (job.k - 4 * q < 4) ? int'(job.k - 4 * q) : 4;
          int kind = shared[q] ? 0 : sparse_group_kind(job.sp_pattern);
          int first;
          int second;
          bit [15:0] first_value;
          bit [15:0] second_value;

          // Positions, the kept ones inside K
          first = $urandom_range(real_count - 1);
          if (kind == 1) second = first;
          else if (real_count == 1) second = 1 + $urandom_range(2);
          else second = (first + 1 + $urandom_range(real_count - 2)) % real_count;
          if (kind == 2 || kind == 3) begin
            first = $urandom_range(3);
            second = (first + 1 + $urandom_range(2)) % 4;
            if (first >= real_count) first = $urandom_range(real_count - 1);
            if (second == first) second = (first + 1) % 4;
          end
          if (shared[q]) begin
            first = shared_nibble[q][1:0];
            second = shared_nibble[q][3:2];
          end

          // Values
          first_value = job.b_values[base+first];
          second_value = (second < real_count) ? job.b_values[base+second] : 16'h0;
          if (kind == 1) second_value = tmx_fp::draw(job.fmt_b, job.b_profile);
          if (kind == 2) first_value = 16'h0;
          if (kind == 2 || kind == 3) second_value = 16'h0;
          if ($urandom_range(1)) begin
            int swap_position = first;
            bit [15:0] swap_value = first_value;
            first = second;
            second = swap_position;
            first_value = second_value;
            second_value = swap_value;
          end
          job.sp_values[col*2*groups+2*q] = first_value;
          job.sp_values[col*2*groups+2*q+1] = second_value;
          job.sp_index[col*groups+q] = {2'(second), 2'(first)};
        end
      end

      // A specials at pruned or kept positions of the shared groups
      if (job.a_values.size() == job.m * job.k)
        foreach (shared[q]) begin
          if (!shared[q]) continue;
          for (int unsigned row = 0; row < job.m; row++) begin
            int kept = $urandom_range(1) ? shared_nibble[q][3:2] : shared_nibble[q][1:0];
            int pruned = 0;
            bit at_pruned;
            while (pruned == shared_nibble[q][1:0] || pruned == shared_nibble[q][3:2]) pruned++;
            if ($urandom_range(1) && pruned < 3) begin
              pruned++;
              while (pruned == shared_nibble[q][1:0] || pruned == shared_nibble[q][3:2]) pruned++;
            end
            if ($urandom_range(2) == 0) continue;
            case (job.sp_a_special)
              SPA_PRUNED: at_pruned = 1'b1;
              SPA_KEPT: at_pruned = 1'b0;
              default: at_pruned = 1'($urandom_range(1));
            endcase
            job.a_values[row*job.k+4*q+(at_pruned ? pruned : kept)] = a_special(job.fmt_a);
          end
        end
    end

    // Decompressed B, the first value winning an equal pair
    job.b_values = new[job.n * job.k];
    foreach (job.b_values[i]) job.b_values[i] = 16'h0;
    for (int unsigned col = 0; col < job.n; col++)
    for (int unsigned q = 0; q < groups; q++) begin
      bit [3:0] nibble = job.sp_index[col*groups+q];
      for (int slot = 1; slot >= 0; slot--) begin
        int unsigned position = 4 * q + nibble[2*slot+:2];
        if (position < job.k)
          job.b_values[col*job.k+position] = job.sp_values[col*2*groups+2*q+slot];
      end
    end
  endfunction

  // Value and index tensors, packed by chunk tile or column-strided
  function void place_sparse_b(tmx_fp_job job);
    byte unsigned region[];
    longint unsigned bytes;
    longint unsigned index_bytes;
    int unsigned groups = job.sp_groups();
    int unsigned value_tile = chunk_bytes / 2;
    int unsigned index_tile = chunk_bytes / 8;
    int unsigned chunks = (job.k + chunk_bytes - 1) / chunk_bytes;
    int unsigned b_tiles = (job.n + blk - 1) / blk;
    int unsigned tile_cols = (job.n < blk) ? job.n : blk;
    if (job.sp_packed) begin
      job.b_stride = value_tile;
      job.b_chunk_stride = longint'(tile_cols) * value_tile;
      job.b_blk_stride = longint'(chunks) * job.b_chunk_stride;
      bytes = longint'(b_tiles) * job.b_blk_stride;
      job.sb_stride = index_tile;
      job.sb_chunk_stride = longint'(tile_cols) * index_tile;
      job.sb_blk_stride = longint'(chunks) * job.sb_chunk_stride;
      index_bytes = longint'(b_tiles) * job.sb_blk_stride;
    end else begin
      job.b_stride = job.sp_value_bytes() + job.b_pad;
      job.b_blk_stride = longint'(blk) * job.b_stride;
      job.b_chunk_stride = value_tile;
      bytes = longint'(job.n - 1) * job.b_stride + job.sp_value_bytes();
      job.sb_stride = job.sp_index_bytes() + job.sb_pad;
      job.sb_blk_stride = longint'(blk) * job.sb_stride;
      job.sb_chunk_stride = index_tile;
      index_bytes = longint'(job.n - 1) * job.sb_stride + job.sp_index_bytes();
    end

    job.b_address = allocate(bytes, job.b_offset);
    job.b_bytes = bytes;
    region = new[bytes];
    foreach (region[i]) region[i] = $urandom_range(255);
    for (int unsigned col = 0; col < job.n; col++) begin
      longint unsigned column_base = longint'(col % blk) * job.b_stride +
          longint'(col / blk) * job.b_blk_stride;
      for (int unsigned j = 0; j < 2 * groups; j++) begin
        longint unsigned at = column_base + longint'(j / value_tile) * job.b_chunk_stride +
            j % value_tile;
        bit [15:0] value = job.sp_values[col*2*groups+j];
        region[at] = value[7:0];
      end
    end
    poke(job.b_address, region);

    // An odd group count leaves the high nibble of the last byte free
    job.sb_address = allocate(index_bytes, $urandom_range(63));
    job.sb_bytes = index_bytes;
    region = new[index_bytes];
    foreach (region[i]) region[i] = $urandom_range(255);
    for (int unsigned col = 0; col < job.n; col++) begin
      longint unsigned column_base = longint'(col % blk) * job.sb_stride +
          longint'(col / blk) * job.sb_blk_stride;
      for (int unsigned i = 0; i < (groups + 1) / 2; i++) begin
        longint unsigned at = column_base + longint'(i / index_tile) * job.sb_chunk_stride +
            i % index_tile;
        byte unsigned old_byte = region[at];
        bit [3:0] high = old_byte[7:4];
        if (2 * i + 1 < groups) high = job.sp_index[col*groups+2*i+1];
        region[at] = {high, job.sp_index[col*groups+2*i]};
      end
    end
    poke(job.sb_address, region);
  endfunction

  // A element of a placed job, read back through the model
  function bit [15:0] placed_a(tmx_fp_job job, int unsigned row, int unsigned k);
    tmx_nn_job nn_job;
    tmx_desc desc;
    if (!$cast(nn_job, job) || job.opcode != OP_CONV) return job.a_values[row*job.k+k];
    desc = new();
    desc.opcode = OP_CONV;
    desc.fmt_a = job.fmt_a;
    desc.a = job.a_address;
    desc.a_stride = job.a_stride;
    desc.batch = nn_job.batch;
    desc.ih = nn_job.ih;
    desc.iw = nn_job.iw;
    desc.oh = nn_job.oh;
    desc.ow = nn_job.ow;
    desc.c_in = nn_job.c_in;
    desc.kernel_h = nn_job.kernel_h;
    desc.kernel_w = nn_job.kernel_w;
    desc.stride_y = nn_job.stride_y;
    desc.stride_x = nn_job.stride_x;
    desc.dil_y = nn_job.dil_y;
    desc.dil_x = nn_job.dil_x;
    desc.pad_top = nn_job.pad_top;
    desc.pad_left = nn_job.pad_left;
    desc.conv_shape();
    model.cached_valid = 1'b0;
    return model.a_element(desc, 0, row, k);
  endfunction

  // The dense job on the decompressed B gives the same bits only with two
  // distinct positions in every group, no A infinity or NaN at a pruned
  // position, and no infinity or NaN kept at or past K, where the sparse job
  // multiplies it by a zero of A and the dense B has no place for it. Call
  // after the job is placed.
  function bit dense_equivalence_holds(tmx_fp_job job);
    int unsigned groups = job.sp_groups();
    foreach (job.sp_index[i]) if (job.sp_index[i][1:0] == job.sp_index[i][3:2]) return 1'b0;
    if (job.fmt_a == FMT_INT8) return 1'b1;
    foreach (job.sp_values[j]) begin
      bit [3:0] nibble = job.sp_index[j/2];
      int unsigned position = 4 * ((j % (2 * groups)) / 2) + ((j % 2) ? nibble[3:2] : nibble[1:0]);
      if (position >= job.k && is_special(job.fmt_b, job.sp_values[j])) return 1'b0;
    end
    for (int unsigned row = 0; row < job.m; row++)
    for (int unsigned k = 0; k < job.k; k++) begin
      if (!is_special(job.fmt_a, placed_a(job, row, k))) continue;
      for (int unsigned col = 0; col < job.n; col++) begin
        bit [3:0] nibble = job.sp_index[col*groups+k/4];
        if (nibble[1:0] != k % 4 && nibble[3:2] != k % 4) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Dense job on the decompressed B of a placed sparse job, with the same A,
  // start value, parameters and output format and its own D
  function tmx_fp_job dense_equivalent(tmx_fp_job job);
    tmx_nn_job nn_job;
    tmx_fp_job twin;
    if ($cast(nn_job, job)) begin
      tmx_nn_job nn_twin = new nn_job;
      twin = nn_twin;
    end else begin
      twin = new job;
    end
    twin.sparse = 1'b0;
    twin.sp_values.delete();
    twin.sp_index.delete();
    twin.sb_bytes = 0;
    twin.values_fixed = 1'b1;
    twin.reuse_a = 1'b1;
    twin.irq = 1'b0;
    twin.b_layout = ($urandom_range(1) == 0) ? B_PLAIN : B_PACKED;
    return twin;
  endfunction

  // Sparse GEMM of a pair, drawn like any floating-point job
  function tmx_fp_job random_sparse_gemm(tmx_pair_e pair);
    tmx_fp_job job = new_fp_job();
    bit done = 1'b0;
    job.pair = pair;
    job.pair_fixed = 1'b1;
    for (int attempt = 0; attempt < 16 && !done; attempt++) done = job.randomize();
    if (!done) tmx_report::error("sparse job randomization failed 16 times");
    job.opcode = OP_GEMM;
    random_sparse_fields(job);
    return job;
  endfunction

  // Sparse convolution with a shape that fits the build's limits
  function tmx_nn_job random_sparse_conv(tmx_pair_e pair);
    tmx_nn_job job = new();
    bit done = 1'b0;
    int unsigned max_rows = (blk > 32) ? 2 * blk + 20 : 70;
    int unsigned max_k = (blk > 32) ? 3 * chunk_bytes + 64 : 500;
    bit fits = 1'b0;
    size_fp_job(job);
    job.pair = pair;
    job.pair_fixed = 1'b1;
    for (int attempt = 0; attempt < 16 && !done; attempt++) done = job.randomize();
    if (!done) tmx_report::error("sparse convolution randomization failed 16 times");
    job.opcode = OP_CONV;
    if (job.init == INIT_PRIOR) job.init = INIT_BIAS;
    for (int attempt = 0; attempt < 50; attempt++) begin
      job.kernel_h = $urandom_range(3, 1);
      job.kernel_w = ($urandom_range(2) == 0) ? $urandom_range(3, 1) : job.kernel_h;
      job.stride_y = $urandom_range(2, 1);
      job.stride_x = $urandom_range(2, 1);
      job.dil_y = ($urandom_range(3) == 0) ? 2 : 1;
      job.dil_x = ($urandom_range(3) == 0) ? 2 : 1;
      job.pad_top = $urandom_range(job.kernel_h);
      job.pad_left = $urandom_range(job.kernel_w);
      job.ih = $urandom_range(8, 1);
      job.iw = $urandom_range(8, 1);
      job.batch = ($urandom_range(2) == 0) ? 2 : 1;
      job.c_in = ($urandom_range(3) == 0) ? 3 : ($urandom_range(2) == 0) ? $urandom_range(48, 33) :
          $urandom_range(31, 1);
      job.n = ($urandom_range(3) == 0) ? $urandom_range(45, 33) : $urandom_range(31, 1);
      job.oh = tmx_nn_job::natural_size(job.ih, job.kernel_h, job.stride_y, job.dil_y, job.pad_top);
      job.ow = tmx_nn_job::natural_size(job.iw, job.kernel_w, job.stride_x, job.dil_x, job.pad_left);
      fits = job.batch * job.oh * job.ow <= max_rows &&
          job.kernel_h * job.kernel_w * job.padded_channels() <= max_k;
      if (fits) break;
    end
    if (!fits) begin
      tmx_report::info("sparse convolution: no drawn shape fits in 50 tries, using 4x4x3, 3x3 kernel");
      job.batch = 1;
      job.ih = 4;
      job.iw = 4;
      job.c_in = 3;
      job.kernel_h = 3;
      job.kernel_w = 3;
      job.oh = tmx_nn_job::natural_size(job.ih, job.kernel_h, job.stride_y, job.dil_y, job.pad_top);
      job.ow = tmx_nn_job::natural_size(job.iw, job.kernel_w, job.stride_x, job.dil_x, job.pad_left);
    end
    job.set_conv_shape();
    job.make_params();
    random_sparse_fields(job);
    return job;
  endfunction

  function void random_sparse_fields(tmx_fp_job job);
    int roll = $urandom_range(9);
    job.sparse = 1'b1;
    job.b_kn = 1'b0;
    job.irq = 1'b0;
    job.sp_pattern = tmx_sp_pattern_e'($urandom_range(4));
    job.sp_packed = $urandom_range(3) != 0;
    job.sp_a_special = SPA_NONE;
    // A convolution draws its images straight into memory, where sparsify() cannot reach them
    if (job.fmt_a != FMT_INT8 && job.opcode != OP_CONV && roll < 4)
      job.sp_a_special = tmx_sp_a_special_e'($urandom_range(3, 1));
  endfunction

  // Words that convolution and attention descriptors use differently
  function void nn_words(tmx_nn_job job, ref bit [31:0] word[16]);
    case (job.opcode)
      OP_CONV: begin
        word[1]  = {16'(job.ow), 16'(job.oh)};
        word[2]  = {16'(job.iw), 16'(job.ih)};
        word[13] = {16'(job.n), 16'(job.c_in)};
        word[14] = {
          4'(job.pad_left),
          4'(job.pad_top),
          4'(job.dil_x),
          4'(job.dil_y),
          4'(job.stride_x),
          4'(job.stride_y),
          4'(job.kernel_w),
          4'(job.kernel_h)
        };
        word[15] = {8'h00, 8'(job.clamp_hi), 8'(job.clamp_lo), 8'(job.batch)};
      end
      OP_ATTN_QK, OP_ATTN_PV: begin
        word[2]  = {8'(job.batch), 24'(job.k)};
        word[11] = 32'(job.a_batch_stride);
        word[12] = 32'(job.b_batch_stride);
        word[13] = 32'(job.d_batch_stride);
      end
      default: ;
    endcase
  endfunction

  function void write_descriptor(tmx_gemm_job job, int unsigned index);
    bit [31:0] word[16];
    byte unsigned bytes[];
    word[0] = {
      1'b0,
      job.sparse,
      job.b_kn,
      job.fence,
      job.irq,
      3'(job.act),
      2'(job.init),
      2'(job.acc),
      4'(job.fmt_d),
      4'(job.fmt_b),
      4'(job.fmt_a),
      4'h0,
      4'(job.opcode)
    };
    word[1] = {16'(job.n), 16'(job.m)};
    word[2] = {8'($urandom_range(255)), 24'(job.k)};
    word[3] = job.a_address[31:0];
    word[4] = job.b_address[31:0];
    word[5] = job.d_address[31:0];
    word[6] = job.p_address[31:0];
    word[7] = {
      job.p_address[39:32], job.d_address[39:32], job.b_address[39:32], job.a_address[39:32]
    };
    word[8] = 32'(job.a_stride);
    word[9] = 32'(job.b_stride);
    word[10] = 32'(job.d_stride);
    word[11] = 32'(job.b_blk_stride);
    word[12] = 32'(job.b_chunk_stride);
    word[13] = $urandom();
    word[14] = $urandom();
    word[15] = {8'h00, 8'(job.clamp_hi), 8'(job.clamp_lo), 8'($urandom_range(255))};
    begin
      tmx_fp_job fp_job;
      if ($cast(fp_job, job) && job.init == INIT_PRIOR) begin
        word[13] = fp_job.c_address[31:0];
        word[14] = 32'(fp_job.c_stride);
        word[15][7:0] = fp_job.c_address[39:32];
      end
    end
    begin
      tmx_nn_job  nn_job;
      tmx_sem_job sem_job;
      if ($cast(nn_job, job)) nn_words(nn_job, word);
      if ($cast(sem_job, job)) begin
        word[1] = sem_job.value;
        word[2] = sem_job.mask;
        word[3] = sem_job.address[31:0];
        word[7][7:0] = sem_job.address[39:32];
      end
    end
    bytes = new[DESC_BYTES];
    for (int w = 0; w < 16; w++) for (int b = 0; b < 4; b++) bytes[4*w+b] = word[w][8*b+:8];
    poke(ring_base + addr_t'(DESC_BYTES * index), bytes);
    job.ring_index = index;
  endfunction

  // Operand and parameter reads of this job are not allowed
  function void forbid_reads(tmx_gemm_job job, string label);
    axi.watch(job.a_address, job.a_bytes, {label, " A"});
    axi.watch(job.b_address, job.b_bytes, {label, " B"});
    axi.watch(job.p_address, longint'(job.n) * PARAM_BYTES, {label, " parameters"});
  endfunction

  function tmx_gemm_job new_job();
    tmx_gemm_job job = new();
    job.blk = blk;
    job.chunk_bytes = chunk_bytes;
    if (blk > 32) begin
      job.max_dim = 2 * blk + 20;
      job.max_k   = 3 * chunk_bytes + 40;
    end
    return job;
  endfunction

  // The solver now and then gives up on a satisfiable set, so try again
  function tmx_gemm_job random_job();
    tmx_gemm_job job = new_job();
    for (int attempt = 0; attempt < 8; attempt++) begin
      if (job.randomize()) return job;
      tmx_report::info($sformatf("job randomization attempt %0d failed", attempt));
    end
    tmx_report::error("job randomization failed 8 times");
    return job;
  endfunction

  // Shape limits follow the block, or no edge, block or large shape fits the shipped build
  function void size_fp_job(tmx_fp_job job);
    job.blk = blk;
    job.chunk_bytes = chunk_bytes;
    job.max_k_bytes = (blk > 32) ? 3 * chunk_bytes + 40 : 400;
    if (blk > 32) job.max_dim = 2 * blk + 20;
  endfunction

  function tmx_fp_job new_fp_job();
    tmx_fp_job job = new();
    size_fp_job(job);
    return job;
  endfunction

  function tmx_fp_job random_fp_job();
    tmx_fp_job job = new_fp_job();
    for (int attempt = 0; attempt < 8; attempt++) begin
      if (job.randomize()) return job;
      tmx_report::info($sformatf("job randomization attempt %0d failed", attempt));
    end
    tmx_report::error("job randomization failed 8 times");
    return job;
  endfunction

  // Ring set-up after reset: base, size, interrupts and enable
  task automatic setup_ring(int unsigned size);
    ring_size = size;
    ring_base = allocate(longint'(size) * DESC_BYTES, 0);
    axil.write(REG_RING_BASE_LO, ring_base[31:0]);
    axil.write(REG_RING_BASE_HI, {24'h0, ring_base[39:32]});
    axil.write(REG_RING_SIZE, size);
    axil.write(REG_IRQ_ENABLE, IRQ_DONE | IRQ_ERROR | IRQ_ABORT);
    axil.write(REG_CTRL, CTRL_ENABLE);
  endtask

  function int unsigned advance(int unsigned index);
    return (index + 1 == ring_size) ? 0 : index + 1;
  endfunction

  function int unsigned free_slots();
    int unsigned used = (tail >= head) ? tail - head : tail + ring_size - head;
    return ring_size - 1 - used;
  endfunction

  // Place jobs, write their descriptors after the tail, ring the doorbell
  task automatic submit(tmx_gemm_job jobs[$], bit ring_bell = 1'b1);
    foreach (jobs[i]) begin
      if (free_slots() == 0) begin
        tmx_report::error("test wrote more jobs than the ring holds");
        return;
      end
      place(jobs[i]);
      write_descriptor(jobs[i], tail);
      begin
        tmx_fp_job fp_job;
        if ($cast(fp_job, jobs[i])) begin
          fp_jobs[tail] = fp_job;
          fp_cov.sample_operands(fp_job.fmt_a, fp_job.a_values);
          fp_cov.sample_operands(fp_job.fmt_b, fp_job.b_values);
          if (tmx_fp::is_mx(fp_job.fmt_a)) begin
            fp_cov.sample_scales(0, fp_job.a_scales);
            fp_cov.sample_scales(1, fp_job.b_scales);
          end
        end else if (fp_jobs.exists(tail)) begin
          fp_jobs.delete(tail);
        end
      end
      tail = advance(tail);
      tmx_report::info($sformatf("job at slot %0d: %s", jobs[i].ring_index, jobs[i].describe()));
    end
    if (ring_bell) doorbell();
  endtask

  task automatic doorbell();
    axil.write(REG_RING_TAIL, tail);
  endtask

  // Expected image for the jobs from head up to the tail
  function tmx_ring_result predict();
    tmx_ring_result result = model.run(ring_base, ring_size, head, tail);
    tmx_desc run_descs[$];
    axi.written.delete();
    for (int unsigned index = head; index != result.head; index = advance(index)) begin
      tmx_desc desc = model.decode(ring_base + addr_t'(DESC_BYTES * index), index);
      run_descs.push_back(desc);
      cov.sample(desc, blk, chunk_bytes);
      trans_cov.sample(desc, blk, model.chunk_elements(desc.fmt_b));
      if (fp_jobs.exists(index)) begin
        fp_cov.sample_job(fp_jobs[index]);
        fp_cov.sample_outputs(fp_jobs[index], model.image);
      end
    end
    trans_cov.sample_ring(run_descs);
    // Every generated job is an accepted combination, so a rejection here is a model fault
    if (result.err_code != ERR_NONE && fp_jobs.exists(result.err_index))
      tmx_report::error($sformatf(
                        "model rejects accepted job at slot %0d with code %0d: %s",
                        result.err_index,
                        result.err_code,
                        fp_jobs[result.err_index].describe()
                        ));
    return result;
  endfunction

  // Interrupt wait with a cycle budget
  task automatic wait_irq(longint budget, output bit seen);
    longint deadline = ctl.cycle + budget;
    seen = 1'b0;
    forever begin
      @(negedge ctl.clk);
      if (ctl.irq) begin
        seen = 1'b1;
        irq_cycle = ctl.cycle;
        break;
      end
      if (ctl.cycle >= deadline) break;
    end
    @(posedge ctl.clk);
    #1;
  endtask

  // Run the ring to its tail and compare the result with the model
  task automatic run_and_check(string label, longint budget = 400000);
    tmx_ring_result expected = predict();
    bit done;
    bit [31:0] value;
    bit [31:0] status;
    bit seen;
    longint deadline = ctl.cycle + budget;
    done = 1'b0;
    while (!done) begin
      wait_irq(deadline - ctl.cycle, seen);
      if (!seen) begin
        axil.read(REG_RING_HEAD, value);
        axil.read(REG_STATUS, status);
        tmx_report::error($sformatf(
                          "%s: no interrupt within %0d cycles (head %0d status %h, expected head %0d)",
                          label,
                          budget,
                          value,
                          status,
                          expected.head
                          ));
        break;
      end
      axil.read(REG_IRQ_STATUS, status);
      axil.write(REG_IRQ_STATUS, status);
      axil.read(REG_RING_HEAD, value);
      if (status & (IRQ_ERROR | IRQ_ABORT)) begin
        if (expected.err_code == ERR_NONE)
          tmx_report::error($sformatf(
                            "%s: unexpected IRQ_STATUS %h at head %0d", label, status, value));
        done = 1'b1;
      end else if (value == expected.head && expected.err_code == ERR_NONE) begin
        done = 1'b1;
      end
    end
    finish_batch(label, expected);
  endtask

  task automatic finish_batch(string label, tmx_ring_result expected);
    bit [31:0] value;
    bit ok;
    jobs_retired += expected.retired;
    axil.expect_reg(REG_RING_HEAD, expected.head, 32'hFFFF, {label, " head"});
    axil.expect_reg(REG_CNT_JOBS, jobs_retired, '1, {label, " jobs retired"});
    if (expected.err_code == ERR_NONE) begin
      axil.poll(REG_STATUS, STATUS_BUSY | STATUS_HALTED | STATUS_PENDING | STATUS_DRAINING, 0, 50,
                value, ok);
      if (!ok) tmx_report::error($sformatf("%s: STATUS %h after the last retire", label, value));
    end else begin
      axil.expect_reg(REG_STATUS, STATUS_HALTED, STATUS_HALTED, {label, " halted"});
      axil.expect_reg(REG_ERR_CODE, expected.err_code, 32'hF, {label, " error code"});
      axil.expect_reg(REG_ERR_INDEX, expected.err_index, 32'hFFFF, {label, " error index"});
      axil.expect_reg(REG_ERR_ADDR_LO, expected.err_address[31:0], '1, {label, " error address"});
      axil.expect_reg(REG_ERR_ADDR_HI, {24'h0, expected.err_address[39:32]}, 32'hFF, {
                      label, " error address high"});
    end
    head = expected.head;
    check_image(label);
  endtask

  // Whole-memory comparison, every line either side has touched
  function void check_image(string label);
    int bad = 0;
    bit [33:0] indices[$];
    foreach (mem.lines[index]) indices.push_back(index);
    foreach (model.image.lines[index]) if (!mem.lines.exists(index)) indices.push_back(index);
    foreach (indices[i]) begin
      line_t got = mem.read_line(indices[i]);
      line_t expected = model.image.read_line(indices[i]);
      if (got == expected) continue;
      for (int b = 0; b < 64; b++) begin
        addr_t address = {indices[i], 6'd0} + addr_t'(b);
        byte unsigned got_byte = got[8*b+:8];
        byte unsigned expected_byte = expected[8*b+:8];
        if (got_byte == expected_byte) continue;
        if (model.loose.exists(address) && model.loose[address] == got_byte) continue;
        bad++;
        if (bad <= 8)
          tmx_report::error(
              $sformatf(
              "%s: memory %h expected %02h got %02h", label, address, expected_byte, got_byte));
      end
    end
    if (bad > 0) tmx_report::error($sformatf("%s: %0d bytes differ from the model", label, bad));
    else
      tmx_report::info($sformatf(
                       "%s: memory image matches the model (%0d lines)", label, indices.size()));
  endfunction

  // Output bytes of the jobs from head to the hardware head are final, the rest may be partial
  function void settle_interrupted(int unsigned hardware_head);
    int unsigned index = head;
    while (index != tail) begin
      tmx_desc desc = model.decode(ring_base + addr_t'(DESC_BYTES * index), index);
      if (model.check(desc) == ERR_NONE) begin
        if (index == hardware_head || !retired_before(index, hardware_head)) model.loosen(desc);
        else model.execute(desc, 1'b0);
      end
      index = advance(index);
    end
  endfunction

  function bit retired_before(int unsigned index, int unsigned hardware_head);
    int unsigned scan = head;
    while (scan != hardware_head) begin
      if (scan == index) return 1'b1;
      scan = advance(scan);
    end
    return 1'b0;
  endfunction

  // Error address must be that of a burst that got an error response
  function bit error_address_known(addr_t address);
    foreach (axi.error_bursts[i]) if (address == axi.error_bursts[i]) return 1'b1;
    return 1'b0;
  endfunction
endclass
