// GEMM job stimulus

typedef enum int {
  DATA_DENSE,
  DATA_EXTREME,
  DATA_SPARSE,
  DATA_ZERO_EDGE,
  DATA_SMALL
} tmx_data_kind_e;

typedef enum int {
  B_PLAIN,
  B_PACKED,
  B_CHUNK_MAJOR
} tmx_b_layout_e;

typedef enum int {
  SHAPE_TINY,
  SHAPE_SMALL,
  SHAPE_EDGE,
  SHAPE_BLOCK,
  SHAPE_LARGE
} tmx_shape_kind_e;

class tmx_gemm_job;
  // Build geometry, set before randomize
  int blk = 32;
  int chunk_bytes = 128;
  int max_dim = 80;
  int max_k = 400;

  rand tmx_shape_kind_e m_kind;
  rand tmx_shape_kind_e n_kind;
  rand tmx_shape_kind_e k_kind;
  rand int unsigned m;
  rand int unsigned n;
  rand int unsigned k;
  rand int fmt_d;
  rand int init;
  rand int act;
  rand bit irq;
  rand bit fence;
  rand tmx_data_kind_e a_data;
  rand tmx_data_kind_e b_data;
  rand tmx_b_layout_e b_layout;
  rand int unsigned a_pad;
  rand int unsigned b_pad;
  rand int unsigned d_pad;
  rand int unsigned a_offset;
  rand int unsigned b_offset;
  rand int unsigned d_offset;
  rand int unsigned p_offset;
  rand int clamp_lo;
  rand int clamp_hi;
  rand int shift_center;

  // Descriptor words beyond the random fields
  int opcode = 0;
  int fmt_a = 0;
  int fmt_b = 0;
  int acc = 0;
  bit b_kn = 1'b0;
  bit sparse = 1'b0;

  // Placement, filled in by the environment
  addr_t a_address;
  addr_t b_address;
  addr_t d_address;
  addr_t p_address;
  longint unsigned a_stride;
  longint unsigned b_stride;
  longint unsigned b_blk_stride;
  longint unsigned b_chunk_stride;
  longint unsigned d_stride;
  longint unsigned a_bytes;
  longint unsigned b_bytes;
  int unsigned ring_index;

  // Per-column parameters
  int bias[];
  int mult[];
  int shift[];

  constraint c_kinds {
    m_kind dist {
      SHAPE_TINY  := 2,
      SHAPE_SMALL := 4,
      SHAPE_EDGE  := 3,
      SHAPE_BLOCK := 2,
      SHAPE_LARGE := 2
    };
    n_kind dist {
      SHAPE_TINY  := 2,
      SHAPE_SMALL := 4,
      SHAPE_EDGE  := 3,
      SHAPE_BLOCK := 2,
      SHAPE_LARGE := 2
    };
    k_kind dist {
      SHAPE_TINY  := 2,
      SHAPE_SMALL := 4,
      SHAPE_EDGE  := 3,
      SHAPE_BLOCK := 2,
      SHAPE_LARGE := 2
    };
  }

  constraint c_shape {
    m >= 1;
    m <= max_dim;
    n >= 1;
    n <= max_dim;
    k >= 1;
    k <= max_k;
    (m_kind == SHAPE_TINY) -> m <= 3;
    (m_kind == SHAPE_SMALL) -> m < blk;
    (m_kind == SHAPE_EDGE) ->
    (m > blk && m % blk != 0 && m < 2 * blk) || m == blk - 1 || m == blk + 1;
    (m_kind == SHAPE_BLOCK) -> m % blk == 0;
    (m_kind == SHAPE_LARGE) -> m > blk;
    (n_kind == SHAPE_TINY) -> n <= 3;
    (n_kind == SHAPE_SMALL) -> n < blk;
    (n_kind == SHAPE_EDGE) ->
    (n > blk && n % blk != 0 && n < 2 * blk) || n == blk - 1 || n == blk + 1;
    (n_kind == SHAPE_BLOCK) -> n % blk == 0;
    (n_kind == SHAPE_LARGE) -> n > blk;
    (k_kind == SHAPE_TINY) -> k <= 3;
    (k_kind == SHAPE_SMALL) -> k < 32;
    (k_kind == SHAPE_EDGE) -> (k % 32 != 0) && k > 32;
    (k_kind == SHAPE_BLOCK) -> k % chunk_bytes == 0;
    (k_kind == SHAPE_LARGE) -> k > chunk_bytes;
  }

  constraint c_fence {
    fence dist {
      0 := 4,
      1 := 1
    };
  }

  constraint c_format {
    fmt_d dist {
      OUT_INT32 := 1,
      OUT_INT8  := 1
    };
    init dist {
      INIT_ZERO := 1,
      INIT_BIAS := 1
    };
    act dist {
      ACT_NONE  := 2,
      ACT_RELU  := 1,
      ACT_CLAMP := 1
    };
    clamp_lo inside {[-128 : 127]};
    clamp_hi inside {[-128 : 127]};
    clamp_lo dist {
      [-128 : -1] :/ 8,
      [0 : 127] :/ 2
    };
    (clamp_lo <= clamp_hi) dist {
      1 := 9,
      0 := 1
    };
    shift_center inside {[0 : 63]};
    shift_center dist {
      [ 0 :  7] :/ 1,
      [ 8 : 40] :/ 8,
      [41 : 63] :/ 1
    };
  }

  constraint c_layout {
    a_data dist {
      DATA_DENSE := 5,
      DATA_EXTREME := 2,
      DATA_SPARSE := 2,
      DATA_ZERO_EDGE := 1,
      DATA_SMALL := 1
    };
    b_data dist {
      DATA_DENSE := 5,
      DATA_EXTREME := 2,
      DATA_SPARSE := 2,
      DATA_ZERO_EDGE := 1,
      DATA_SMALL := 1
    };
    b_layout dist {
      B_PLAIN := 2,
      B_PACKED := 2,
      B_CHUNK_MAJOR := 1
    };
    a_pad dist {
      0 := 3,
      [1 : 15] :/ 2,
      [16 : 200] :/ 1
    };
    b_pad dist {
      0 := 3,
      [1 : 15] :/ 2,
      [16 : 200] :/ 1
    };
    d_pad dist {
      0 := 3,
      [1 : 15] :/ 2,
      [16 : 200] :/ 1
    };
    a_offset dist {
      0 := 2,
      [1 : 63] :/ 3
    };
    b_offset dist {
      0 := 2,
      [1 : 63] :/ 3
    };
    d_offset dist {
      0 := 2,
      [1 : 63] :/ 3
    };
    p_offset inside {[0 : 15]};
  }

  function void post_randomize();
    make_params();
  endfunction

  virtual function int esize();
    return (fmt_d == OUT_INT32) ? 4 : 1;
  endfunction

  function int random_shift();
    int value = shift_center + $urandom_range(6) - 3;
    if (value < 0) value = 0;
    if (value > 63) value = 63;
    return value;
  endfunction

  static function real rms(tmx_data_kind_e kind);
    case (kind)
      DATA_SMALL: return 2.0;
      DATA_SPARSE: return 90.0;
      DATA_EXTREME: return 100.0;
      default: return 74.0;
    endcase
  endfunction

  virtual function void make_params();
    real magnitude = rms(a_data) * rms(b_data) * $sqrt(real'(k));
    int  typical = $clog2(int'(magnitude / 64.0) + 1);
    bias  = new[n];
    mult  = new[n];
    shift = new[n];
    for (int col = 0; col < int'(n); col++) begin
      case ($urandom_range(
          9
      ))
        0: bias[col] = $urandom();
        1: bias[col] = 32'h7FFF_FF00 + $urandom_range(255);
        2: bias[col] = 0;
        default: bias[col] = int'($urandom_range(200000)) - 100000;
      endcase
      // A power-of-two multiplier lands some results exactly on a rounding tie
      if ($urandom_range(9) < 4) begin
        int power = $urandom_range(16);
        int extra = typical + $urandom_range(2) - 1;
        if (extra < 1) extra = 1;
        mult[col]  = ($urandom_range(3) == 0) ? -(1 << power) : (1 << power);
        shift[col] = power + extra;
        continue;
      end
      case ($urandom_range(
          9
      ))
        0: mult[col] = $urandom();
        1: mult[col] = 32'h8000_0000;
        2: mult[col] = 32'h7FFF_FFFF;
        default:
        mult[col] = int'($urandom_range(32'h7FFF_FFFF, 32'h4000_0000)) *
            (($urandom_range(3) == 0) ? -1 : 1);
      endcase
      shift[col] = random_shift();
    end
  endfunction

  virtual function string describe();
    string output_name = "int32";
    string init_name = "zero";
    if (fmt_d != OUT_INT32) output_name = "int8";
    if (init == INIT_BIAS) init_name = "bias";
    return $sformatf(
        "M %0d N %0d K %0d out %s init %s act %0d data %s/%s B %s pads %0d/%0d/%0d offsets %0d/%0d/%0d",
        m,
        n,
        k,
        output_name,
        init_name,
        act,
        a_data.name(),
        b_data.name(),
        b_layout.name(),
        a_pad,
        b_pad,
        d_pad,
        a_offset,
        b_offset,
        d_offset
    );
  endfunction

  // Fixed shape without the solver
  function void set_shape(int unsigned rows, int unsigned cols, int unsigned depth);
    m = rows;
    n = cols;
    k = depth;
    make_params();
  endfunction
endclass

// 2:4 sparse B: what the groups of four hold, and where A gets specials
typedef enum int {
  SP_RANDOM,
  SP_EQUAL,
  SP_ZERO_GROUPS,
  SP_ONE_NONZERO,
  SP_MIXED
} tmx_sp_pattern_e;

typedef enum int {
  SPA_NONE,
  SPA_PRUNED,
  SPA_KEPT,
  SPA_BOTH
} tmx_sp_a_special_e;

typedef enum int {
  PAIR_INT8,
  PAIR_FP8,
  PAIR_MX8,
  PAIR_FP4,
  PAIR_MXFP4,
  PAIR_FP16,
  PAIR_BF16
} tmx_pair_e;

// Floating-point, MX and 16-bit jobs, and INT8 jobs with every output
class tmx_fp_job extends tmx_gemm_job;
  // Operand pair, drawn before the solver runs unless fixed by the test
  tmx_pair_e pair;
  bit pair_fixed = 1'b0;
  int chunk_elems = 128;
  int max_k_bytes = 400;

  rand bit a_e5m2;
  rand bit b_e5m2;
  bit acc_fp16;
  tmx_profile_e a_profile;
  tmx_profile_e b_profile;
  tmx_scale_kind_e sa_kind;
  tmx_scale_kind_e sb_kind;
  int unsigned sa_pad;
  int unsigned sb_pad;
  int unsigned sd_pad;
  int unsigned c_pad;
  int unsigned c_offset;
  int unsigned s_offset;

  // Extension record and FP32 post parameters
  bit [31:0] clamp_lo_f;
  bit [31:0] clamp_hi_f;
  bit [31:0] leaky;
  bit [31:0] bias_f[];
  bit [31:0] scale_f[];
  bit force_ext = 1'b0;

  // Placement of the extra tensors, filled in by the environment
  addr_t sa_address;
  addr_t sb_address;
  addr_t sd_address;
  addr_t c_address;
  longint unsigned sa_stride;
  longint unsigned sb_stride;
  longint unsigned sb_blk_stride;
  longint unsigned sb_chunk_stride;
  longint unsigned sd_stride;
  longint unsigned c_stride;
  longint unsigned sd_bytes;

  // Operand values as element bits, row-major by K
  bit [15:0] a_values[];
  bit [15:0] b_values[];
  bit [7:0] a_scales[];
  bit [7:0] b_scales[];
  bit [31:0] c_values[];

  // Test hooks that fill operands after the generator
  bit values_fixed = 1'b0;

  // 2:4 sparse B. sp_values holds two kept values per group of four and
  // sp_index one nibble per group (bits 1:0 and 3:2 give the positions of
  // the first and second value), both column-major. b_values then holds the
  // decompressed B. A test may fill sp_values and sp_index itself, and the
  // environment then only places them. A test that writes the tensors in
  // memory after placement must also update them here, because the dense
  // equivalent is built from them. A specials go only into the A of a GEMM.
  tmx_sp_pattern_e sp_pattern = SP_RANDOM;
  bit sp_packed = 1'b1;
  tmx_sp_a_special_e sp_a_special = SPA_NONE;
  bit [15:0] sp_values[];
  bit [3:0] sp_index[];
  longint unsigned sb_bytes;

  // A dense twin reads the A of the job it was made from
  bit reuse_a = 1'b0;

  function void pre_randomize();
    if (!pair_fixed) begin
      int roll = $urandom_range(99);
      if (roll < 12) pair = PAIR_INT8;
      else if (roll < 34) pair = PAIR_FP8;
      else if (roll < 54) pair = PAIR_MX8;
      else if (roll < 62) pair = PAIR_FP4;
      else if (roll < 78) pair = PAIR_MXFP4;
      else if (roll < 89) pair = PAIR_FP16;
      else pair = PAIR_BF16;
    end
    chunk_elems = chunk_bytes * 8 / tmx_fp::operand_bits(format_of_pair(pair, 1'b0));
    max_k = max_k_bytes * 8 / tmx_fp::operand_bits(format_of_pair(pair, 1'b0));
  endfunction

  static function int format_of_pair(tmx_pair_e kind, bit e5m2);
    case (kind)
      PAIR_FP8: return e5m2 ? FMT_E5M2 : FMT_E4M3;
      PAIR_MX8: return e5m2 ? FMT_MXE5M2 : FMT_MXE4M3;
      PAIR_FP4: return FMT_FP4;
      PAIR_MXFP4: return FMT_MXFP4;
      PAIR_FP16: return FMT_FP16;
      PAIR_BF16: return FMT_BF16;
      default: return FMT_INT8;
    endcase
  endfunction

  constraint c_shape {
    m >= 1;
    m <= max_dim;
    n >= 1;
    n <= max_dim;
    k >= 1;
    k <= max_k;
    (m_kind == SHAPE_TINY) -> m <= 3;
    (m_kind == SHAPE_SMALL) -> m < blk;
    (m_kind == SHAPE_EDGE) ->
    (m > blk && m % blk != 0 && m < 2 * blk) || m == blk - 1 || m == blk + 1;
    (m_kind == SHAPE_BLOCK) -> m % blk == 0;
    (m_kind == SHAPE_LARGE) -> m > blk;
    (n_kind == SHAPE_TINY) -> n <= 3;
    (n_kind == SHAPE_SMALL) -> n < blk;
    (n_kind == SHAPE_EDGE) ->
    (n > blk && n % blk != 0 && n < 2 * blk) || n == blk - 1 || n == blk + 1;
    (n_kind == SHAPE_BLOCK) -> n % blk == 0;
    (n_kind == SHAPE_LARGE) -> n > blk;
    (k_kind == SHAPE_TINY) -> k <= 3;
    (k_kind == SHAPE_SMALL) -> k < 32;
    (k_kind == SHAPE_EDGE) -> (k % 32 != 0) && k > 32;
    (k_kind == SHAPE_BLOCK) -> k % chunk_elems == 0;
    (k_kind == SHAPE_LARGE) -> k > chunk_elems;
  }

  // Output, start value, activation and shift are drawn in post_randomize
  constraint c_format {
    clamp_lo inside {[-128 : 127]};
    clamp_hi inside {[-128 : 127]};
    (clamp_lo <= clamp_hi) dist {
      1 := 9,
      0 := 1
    };
  }

  // Operand profiles, scales and the placement of the extra tensors. These
  // are drawn here rather than by the solver, which fails now and then on
  // this many distributions.
  static function int pick_pad(int limit);
    return ($urandom_range(4) < 2) ? 0 : $urandom_range(limit, 1);
  endfunction

  static function tmx_profile_e pick_profile();
    int roll = $urandom_range(13);
    if (roll < 5) return PROF_TYPICAL;
    if (roll < 7) return PROF_WIDE;
    if (roll < 9) return PROF_SUBNORMAL;
    if (roll < 11) return PROF_SPARSE;
    if (roll < 13) return PROF_SPECIAL;
    return PROF_EXTREME;
  endfunction

  static function tmx_scale_kind_e pick_scale();
    int roll = $urandom_range(10);
    if (roll < 1) return SCALE_ONE;
    if (roll < 6) return SCALE_NEAR;
    if (roll < 7) return SCALE_WIDE;
    if (roll < 9) return SCALE_ENDS;
    if (roll < 10) return SCALE_NAN;
    return SCALE_GAP;
  endfunction

  function void pick_data();
    a_profile = pick_profile();
    b_profile = pick_profile();
    sa_kind = pick_scale();
    sb_kind = pick_scale();
    sa_pad = pick_pad(70);
    sb_pad = pick_pad(70);
    sd_pad = pick_pad(70);
    c_pad = pick_pad(100);
    c_offset = $urandom_range(63);
    s_offset = $urandom_range(63);
  endfunction

  // The accepted combinations of the interface specification
  function void pick_modes();
    int roll = $urandom_range(99);
    if (pair == PAIR_INT8) begin
      if (roll < 20) fmt_d = OUT_INT32;
      else if (roll < 40) fmt_d = OUT_INT8;
      else fmt_d = $urandom_range(OUT_MXFP4, OUT_FP32);
    end else begin
      if (roll < 20) fmt_d = OUT_FP32;
      else fmt_d = $urandom_range(OUT_MXFP4, OUT_FP32);
    end
    roll = $urandom_range(99);
    init = (roll < 50) ? INIT_ZERO : (roll < 75) ? INIT_BIAS : INIT_PRIOR;
    if (fmt_d == OUT_INT32 || fmt_d == OUT_INT8) act = $urandom_range(ACT_CLAMP, ACT_NONE);
    else act = $urandom_range(ACT_LEAKY, ACT_NONE);
  endfunction

  function void post_randomize();
    pick_modes();
    pick_data();
    acc_fp16 = ($urandom_range(2) == 0);
    begin
      int roll = $urandom_range(9);
      shift_center = (roll == 0) ? $urandom_range(7) : (roll == 9) ? $urandom_range(63, 41) :
          $urandom_range(40, 8);
    end
    fmt_a = format_of_pair(pair, a_e5m2);
    fmt_b = format_of_pair(pair, b_e5m2);
    acc = (pair == PAIR_INT8) ? ACC_INT32 : (acc_fp16 ? ACC_FP16 : ACC_FP32);
    if (pair == PAIR_INT8) begin
      a_profile = (a_profile == PROF_SPECIAL) ? PROF_EXTREME : a_profile;
      b_profile = (b_profile == PROF_SPECIAL) ? PROF_EXTREME : b_profile;
    end
    make_params();
  endfunction

  virtual function int esize();
    return tmx_fp::output_bits(fmt_d) / 8;
  endfunction

  function longint unsigned d_row_bytes();
    return tmx_fp::row_bytes(tmx_fp::output_bits(fmt_d), n);
  endfunction

  function bit needs_ext();
    return tmx_fp::is_mx(fmt_a) || tmx_fp::is_mx(fmt_b) || tmx_fp::output_is_mx(fmt_d) ||
        tmx_fp::output_is_float(fmt_d) || act == ACT_LEAKY || sparse;
  endfunction

  // Groups of four of a column, and the kept values and index bytes stored for it
  function int unsigned sp_groups();
    return (k + 3) / 4;
  endfunction

  function longint unsigned sp_value_bytes();
    return 2 * longint'(sp_groups());
  endfunction

  function longint unsigned sp_index_bytes();
    return (longint'(k) + 7) / 8;
  endfunction

  static function bit [31:0] random_fp32(int kind);
    int roll = $urandom_range(99);
    int fraction = $urandom_range(1_000_000);
    int power = $urandom_range(20);
    real magnitude;
    case (kind)
      // Output scale: mostly near one, with exact one, powers of two and zero
      1: begin
        if (roll < 30) return 32'h3F80_0000;
        if (roll < 70) magnitude = 0.5 + 1.5 * (fraction / 1.0e6);
        else if (roll < 90) magnitude = 2.0 ** (power % 17 - 8);
        else if (roll < 95) magnitude = 2.0 ** 40;
        else return ($urandom_range(1) == 0) ? 32'h0000_0000 : 32'h8000_0000;
        if ($urandom_range(4) == 0) magnitude = -magnitude;
        return tmx_fp::fp32(magnitude);
      end
      // Prior C and bias: results of earlier layers, with specials now and then
      default: begin
        if (roll < 4) return ($urandom_range(1) == 0) ? 32'h7F80_0000 : 32'hFF80_0000;
        if (roll < 7) return 32'h7FC0_0000 | 32'($urandom_range(255));
        if (roll < 12) return ($urandom_range(1) == 0) ? 32'h0000_0000 : 32'h8000_0000;
        if (roll < 15) return {1'($urandom_range(1)), 8'h00, 23'($urandom_range(32'h7F_FFFF, 1))};
        if (roll < 18) return {1'($urandom_range(1)), 31'h7F7F_FFFF};
        magnitude = 2.0 ** (power - 10) * (fraction / 1.0e6);
        if ($urandom_range(1)) magnitude = -magnitude;
        return tmx_fp::fp32(magnitude);
      end
    endcase
  endfunction

  virtual function void make_params();
    super.make_params();
    bias_f  = new[n];
    scale_f = new[n];
    foreach (bias_f[col]) begin
      bias_f[col]  = (acc == ACC_INT32) ? bias[col] : random_fp32(0);
      scale_f[col] = random_fp32(1);
    end
    begin
      int low_halves = $urandom_range(8);
      int high_halves = $urandom_range(16);
      clamp_lo_f = tmx_fp::fp32(-low_halves / 2.0);
      clamp_hi_f = tmx_fp::fp32(high_halves / 2.0);
    end
    if ($urandom_range(9) == 0) clamp_hi_f = tmx_fp::fp32(-4.0);
    case ($urandom_range(3))
      0: leaky = tmx_fp::fp32(0.125);
      1: leaky = tmx_fp::fp32(0.01);
      2: leaky = tmx_fp::fp32(-0.5);
      default: leaky = tmx_fp::fp32(1.0 / 3.0);
    endcase
  endfunction

  virtual function string describe();
    string names[10] = '{
        "int32", "int8", "fp32", "fp16", "bf16", "e4m3", "e5m2", "mxe4m3", "mxe5m2", "mxfp4"
    };
    string sparse_text = "";
    if (sparse)
      sparse_text = $sformatf(" sparse %s %s %s", sp_pattern.name(), sp_a_special.name(),
                              sp_packed ? "packed" : "strided");
    return $sformatf(
        "%s A %0d B %0d acc %0d M %0d N %0d K %0d out %s init %0d act %0d data %s/%s scales %s/%s B %s%s",
        pair.name(),
        fmt_a,
        fmt_b,
        acc,
        m,
        n,
        k,
        names[fmt_d],
        init,
        act,
        a_profile.name(),
        b_profile.name(),
        sa_kind.name(),
        sb_kind.name(),
        b_layout.name(),
        sparse_text
    );
  endfunction
endclass

// Convolution, attention and K x N GEMM jobs. The generator draws operands
// straight into memory, and the model reads them back from there.
class tmx_nn_job extends tmx_fp_job;
  // Images for CONV, products for ATTN_QK and ATTN_PV
  int unsigned batch = 1;

  // Convolution geometry
  int unsigned oh;
  int unsigned ow;
  int unsigned ih;
  int unsigned iw;
  int unsigned c_in;
  int unsigned kernel_h;
  int unsigned kernel_w;
  int unsigned stride_y;
  int unsigned stride_x;
  int unsigned dil_y;
  int unsigned dil_x;
  int unsigned pad_top;
  int unsigned pad_left;

  // Attention batch strides, filled in by the environment
  longint unsigned a_batch_stride;
  longint unsigned b_batch_stride;
  longint unsigned d_batch_stride;
  longint unsigned sa_batch_stride;
  longint unsigned sb_batch_stride;
  longint unsigned sd_batch_stride;
  int unsigned batch_pad;

  // Activation scales of a convolution are drawn per pixel and channel block
  bit pixel_scales = 1'b0;

  function int unsigned padded_channels();
    return 32 * ((c_in + 31) / 32);
  endfunction

  // GEMM view of a convolution
  function void set_conv_shape();
    m = batch * oh * ow;
    k = kernel_h * kernel_w * padded_channels();
  endfunction

  // Output size that just covers the padded input
  static function int unsigned natural_size(int unsigned input_size, int unsigned kernel,
                                            int unsigned stride, int unsigned dilation,
                                            int unsigned pad);
    int span = int'(input_size + 2 * pad) - int'(dilation * (kernel - 1)) - 1;
    if (span < 0) return 1;
    return unsigned'(span) / stride + 1;
  endfunction

  virtual function string describe();
    string names[4] = '{"gemm_kn", "conv", "attn_qk", "attn_pv"};
    string shape;
    if (opcode == OP_CONV)
      shape = $sformatf(
          "batch %0d in %0dx%0dx%0d out %0dx%0dx%0d kernel %0dx%0d stride %0d/%0d dil %0d/%0d pad %0d/%0d",
          batch,
          ih,
          iw,
          c_in,
          oh,
          ow,
          n,
          kernel_h,
          kernel_w,
          stride_y,
          stride_x,
          dil_y,
          dil_x,
          pad_top,
          pad_left
      );
    else shape = $sformatf("batch %0d", batch);
    return $sformatf("%s %s: %s", names[opcode], shape, super.describe());
  endfunction
endclass

// FENCE, SEM_WAIT and SEM_SIGNAL
class tmx_sem_job extends tmx_gemm_job;
  bit [31:0] value;
  bit [31:0] mask = '1;
  addr_t address;

  function new(int kind, addr_t word_address = '0, bit [31:0] word_value = '0);
    opcode = kind;
    address = word_address;
    value = word_value;
    m = 1;
    n = 1;
    k = 1;
  endfunction

  virtual function string describe();
    case (opcode)
      OP_FENCE: return "fence";
      OP_SEM_WAIT:
      return $sformatf("sem_wait %h until (word & %h) == %h", address, mask, value & mask);
      default: return $sformatf("sem_signal %h = %h", address, value);
    endcase
  endfunction
endclass
