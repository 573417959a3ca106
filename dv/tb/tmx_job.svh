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

  function int esize();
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

  function void make_params();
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

  function string describe();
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
