// Transposer shapes that the jobs of a ring ask for

class tmx_trans_cov;
  int shape_code;
  int last_code;
  int tail_code;
  int scale_groups;
  int scale_blocks;

  // Sparse jobs read their index tensor from the model's image
  tmx_mem image;
  int pair_code;
  int acc_code;
  int pair_acc_code;
  int output_code;
  int init_code;
  int opcode_code;
  int k_tail_code;
  int index_code;
  int first_position;
  int second_position;
  int order_code;
  int value_code;

  // Format pair, accumulation and output of a sparse job, -1 outside the family
  int int8_output;
  int fp8_pair_acc;
  int fp8_output;

  // Dense jobs on a ring run that holds a sparse job, and neighbours of one kind each
  int dense_pair;
  int adjacent_order;
  int adjacent_pair;

  // Width index (0 for 4-bit, 1 for 8-bit, 2 for 16-bit elements) times 16,
  // plus the 32-byte groups of one block column's row segment. Only the
  // shipped build has more than two groups.
  covergroup cg_trans_shape;
    cp_shape: coverpoint shape_code {
      bins w4_one = {0 * 16 + 1}; bins w4_two = {0 * 16 + 2};
      bins w8_one = {1 * 16 + 1}; bins w8_two = {1 * 16 + 2};
      bins w8_three = {1 * 16 + 3}; bins w8_four = {1 * 16 + 4};
      bins w16_one = {2 * 16 + 1}; bins w16_even = {2 * 16 + 2, 2 * 16 + 4, 2 * 16 + 6};
      bins w16_odd = {2 * 16 + 3, 2 * 16 + 5, 2 * 16 + 7}; bins w16_eight = {2 * 16 + 8};
    }
  endgroup

  // Rows of the last set of a load, by width: a whole set, one row, the set
  // size less one, and other odd and even counts
  covergroup cg_trans_last;
    cp_last: coverpoint last_code {
      bins w4_whole = {0 * 8 + 0}; bins w4_one = {0 * 8 + 1}; bins w4_top = {0 * 8 + 2};
      bins w4_odd = {0 * 8 + 3}; bins w4_even = {0 * 8 + 4};
      bins w8_whole = {1 * 8 + 0}; bins w8_one = {1 * 8 + 1}; bins w8_top = {1 * 8 + 2};
      bins w8_odd = {1 * 8 + 3}; bins w8_even = {1 * 8 + 4};
      bins w16_whole = {2 * 8 + 0}; bins w16_one = {2 * 8 + 1}; bins w16_top = {2 * 8 + 2};
      bins w16_odd = {2 * 8 + 3}; bins w16_even = {2 * 8 + 4};
    }
  endgroup

  // Columns of the last group of a block column: whole, part of a group, and
  // an odd FP4 count whose spare nibble must stay unwritten
  covergroup cg_trans_tail;
    cp_tail: coverpoint tail_code {
      bins w4_whole = {0 * 4 + 0}; bins w4_part = {0 * 4 + 1}; bins w4_odd = {0 * 4 + 2};
      bins w8_whole = {1 * 4 + 0}; bins w8_part = {1 * 4 + 1};
      bins w16_whole = {2 * 4 + 0}; bins w16_part = {2 * 4 + 1};
    }
  endgroup

  // Transposed B-scale loads, read in column order: groups of 32 columns,
  // and the K blocks of the chunk (one, or another odd or even count)
  covergroup cg_trans_scale;
    cp_groups: coverpoint scale_groups {bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};}
    cp_blocks: coverpoint scale_blocks {bins one = {1}; bins odd = {2}; bins even = {3};}
  endgroup

  // Sparse jobs by operand pair (INT8, then E4M3 and E5M2 A by B), by
  // accumulation, and by output within the pair's family (INT8 outputs 0 to
  // 9, FP8 outputs 2 to 9 as 12 to 19)
  covergroup cg_sparse_job;
    cp_pair: coverpoint pair_code {
      bins int8 = {0}; bins e4m3_e4m3 = {1}; bins e4m3_e5m2 = {2}; bins e5m2_e4m3 = {3};
      bins e5m2_e5m2 = {4};
    }
    cp_pair_acc: coverpoint pair_acc_code {
      bins int8_int32 = {0 * 4 + 0};
      bins e4m3_e4m3_fp32 = {1 * 4 + 1}; bins e4m3_e4m3_fp16 = {1 * 4 + 2};
      bins e4m3_e5m2_fp32 = {2 * 4 + 1}; bins e4m3_e5m2_fp16 = {2 * 4 + 2};
      bins e5m2_e4m3_fp32 = {3 * 4 + 1}; bins e5m2_e4m3_fp16 = {3 * 4 + 2};
      bins e5m2_e5m2_fp32 = {4 * 4 + 1}; bins e5m2_e5m2_fp16 = {4 * 4 + 2};
    }
    cp_output: coverpoint output_code {
      bins int8_int32 = {0}; bins int8_int8 = {1}; bins int8_fp32 = {2}; bins int8_fp16 = {3};
      bins int8_bf16 = {4}; bins int8_e4m3 = {5}; bins int8_e5m2 = {6}; bins int8_mxe4m3 = {7};
      bins int8_mxe5m2 = {8}; bins int8_mxfp4 = {9};
      bins fp8_fp32 = {12}; bins fp8_fp16 = {13}; bins fp8_bf16 = {14}; bins fp8_e4m3 = {15};
      bins fp8_e5m2 = {16}; bins fp8_mxe4m3 = {17}; bins fp8_mxe5m2 = {18}; bins fp8_mxfp4 = {19};
    }
    cp_init: coverpoint init_code {bins zero = {0}; bins bias = {1}; bins prior = {2};}
    cp_opcode: coverpoint opcode_code {bins gemm = {0}; bins conv = {1};}
    cp_k_tail: coverpoint k_tail_code {bins whole = {0}; bins one = {1}; bins two = {2}; bins three = {3};}
    cp_int8_output: coverpoint int8_output {
      bins int32 = {0}; bins int8 = {1}; bins fp32 = {2}; bins fp16 = {3}; bins bf16 = {4};
      bins e4m3 = {5}; bins e5m2 = {6}; bins mxe4m3 = {7}; bins mxe5m2 = {8}; bins mxfp4 = {9};
    }
    cp_fp8_pair_acc: coverpoint fp8_pair_acc {
      bins e4m3_e4m3_fp32 = {0}; bins e4m3_e4m3_fp16 = {1}; bins e4m3_e5m2_fp32 = {2};
      bins e4m3_e5m2_fp16 = {3}; bins e5m2_e4m3_fp32 = {4}; bins e5m2_e4m3_fp16 = {5};
      bins e5m2_e5m2_fp32 = {6}; bins e5m2_e5m2_fp16 = {7};
    }
    cp_fp8_output: coverpoint fp8_output {
      bins fp32 = {2}; bins fp16 = {3}; bins bf16 = {4}; bins e4m3 = {5}; bins e5m2 = {6};
      bins mxe4m3 = {7}; bins mxe5m2 = {8}; bins mxfp4 = {9};
    }
    cx_fp8: cross cp_fp8_pair_acc, cp_fp8_output;
  endgroup

  // Sparse jobs whose output matched that of the dense job on the
  // decompressed B, by pair, accumulation and output
  covergroup cg_sparse_equiv;
    cp_int8_output: coverpoint int8_output {
      bins int32 = {0}; bins int8 = {1}; bins fp32 = {2}; bins fp16 = {3}; bins bf16 = {4};
      bins e4m3 = {5}; bins e5m2 = {6}; bins mxe4m3 = {7}; bins mxe5m2 = {8}; bins mxfp4 = {9};
    }
    cp_fp8_pair_acc: coverpoint fp8_pair_acc {
      bins e4m3_e4m3_fp32 = {0}; bins e4m3_e4m3_fp16 = {1}; bins e4m3_e5m2_fp32 = {2};
      bins e4m3_e5m2_fp16 = {3}; bins e5m2_e4m3_fp32 = {4}; bins e5m2_e4m3_fp16 = {5};
      bins e5m2_e5m2_fp32 = {6}; bins e5m2_e5m2_fp16 = {7};
    }
    cp_fp8_output: coverpoint fp8_output {
      bins fp32 = {2}; bins fp16 = {3}; bins bf16 = {4}; bins e4m3 = {5}; bins e5m2 = {6};
      bins mxe4m3 = {7}; bins mxe5m2 = {8}; bins mxfp4 = {9};
    }
    cx_fp8: cross cp_fp8_pair_acc, cp_fp8_output;
  endgroup

  // Pair of every dense compute job that runs beside a sparse job, and
  // neighbouring dense and sparse jobs of one pair and accumulation, in
  // either order
  covergroup cg_sparse_ring;
    cp_dense_pair: coverpoint dense_pair {
      bins int8 = {0}; bins fp8 = {1}; bins mxfp8 = {2}; bins fp4 = {3}; bins mxfp4 = {4};
      bins fp16 = {5}; bins bf16 = {6};
    }
  endgroup

  covergroup cg_sparse_adjacent;
    cp_order: coverpoint adjacent_order {bins dense_sparse = {0}; bins sparse_dense = {1};}
    cp_pair: coverpoint adjacent_pair {
      bins int8 = {0}; bins e4m3_e4m3 = {1}; bins e4m3_e5m2 = {2}; bins e5m2_e4m3 = {3};
      bins e5m2_e5m2 = {4};
    }
    cx_order_pair: cross cp_order, cp_pair;
  endgroup

  // One sample per group of four: the six distinct position pairs, the
  // four equal pairs, each slot's position, and which values are zero
  covergroup cg_sparse_group;
    cp_index: coverpoint index_code {
      bins pair_01 = {1}; bins pair_02 = {2}; bins pair_03 = {3}; bins pair_12 = {6};
      bins pair_13 = {7}; bins pair_23 = {11};
      bins equal_0 = {0}; bins equal_1 = {5}; bins equal_2 = {10}; bins equal_3 = {15};
    }
    cp_first: coverpoint first_position {bins p0 = {0}; bins p1 = {1}; bins p2 = {2}; bins p3 = {3};}
    cp_second: coverpoint second_position {bins p0 = {0}; bins p1 = {1}; bins p2 = {2}; bins p3 = {3};}
    cp_order: coverpoint order_code {bins ascending = {0}; bins descending = {1};}
    cp_values: coverpoint value_code {
      bins both_nonzero = {0}; bins second_only = {1}; bins first_only = {2}; bins both_zero = {3};
    }
    cx_first_second: cross cp_first, cp_second;
  endgroup

  function new();
    cg_sparse_job = new();
    cg_sparse_group = new();
    cg_sparse_equiv = new();
    cg_sparse_ring = new();
    cg_sparse_adjacent = new();
    cg_trans_shape = new();
    cg_trans_last = new();
    cg_trans_tail = new();
    cg_trans_scale = new();
  endfunction

  static function int row_class(int unsigned rows, int unsigned set_rows);
    if (rows == set_rows) return 0;
    if (rows == 1) return 1;
    if (rows == set_rows - 1) return 2;
    return (rows % 2 == 1) ? 3 : 4;
  endfunction

  // One sample per block column and K chunk of a job whose B runs along K.
  // Every batch entry of an ATTN_PV repeats the loads of the first.
  function void sample(tmx_desc desc, int blk, int per_chunk);
    int bits;
    int width;
    int unsigned set_rows;
    if (desc.sparse) sample_sparse(desc, blk, per_chunk);
    if (!(desc.opcode == OP_ATTN_PV || (desc.opcode == OP_GEMM && desc.b_kn))) return;
    bits = tmx_model::element_width(desc.fmt_b);
    width = (bits == 4) ? 0 : (bits == 8) ? 1 : 2;
    set_rows = 256 / bits;
    for (int unsigned n0 = 0; n0 < desc.n; n0 += blk) begin
      int unsigned columns = (desc.n - n0 < blk) ? desc.n - n0 : blk;
      int unsigned groups = (columns + set_rows - 1) / set_rows;
      int unsigned tail = columns % set_rows;
      shape_code = width * 16 + int'(groups);
      cg_trans_shape.sample();
      tail_code = width * 4 + ((tail == 0) ? 0 : (bits == 4 && columns % 2 == 1) ? 2 : 1);
      cg_trans_tail.sample();
      for (int unsigned k0 = 0; k0 < desc.k; k0 += per_chunk) begin
        int unsigned rows = (desc.k - k0 < per_chunk) ? desc.k - k0 : per_chunk;
        int unsigned last = rows % set_rows;
        last_code = width * 8 + row_class((last == 0) ? set_rows : last, set_rows);
        cg_trans_last.sample();
        if (tmx_model::mx_format(desc.fmt_b)) begin
          int unsigned blocks = (rows + 31) / 32;
          scale_groups = int'((columns + 31) / 32);
          scale_blocks = (blocks == 1) ? 1 : (blocks % 2 == 1) ? 2 : 3;
          cg_trans_scale.sample();
        end
      end
    end
  endfunction

  static function bit zero_value(int fmt, bit [7:0] bits);
    if (fmt == FMT_INT8) return bits == 0;
    return bits[6:0] == 0;
  endfunction

  // The job, then every group of its value and index tensors. Nothing is
  // sampled without the image, which leaves the bins empty.
  function void sample_sparse(tmx_desc desc, int blk, int per_chunk);
    int unsigned groups = (desc.k + 3) / 4;
    int unsigned value_chunk = per_chunk / 2;
    int unsigned index_chunk = per_chunk / 8;
    if (image == null) return;
    if (desc.fmt_a == FMT_INT8) pair_code = 0;
    else pair_code = 1 + 2 * (desc.fmt_a == FMT_E5M2) + (desc.fmt_b == FMT_E5M2);
    acc_code = desc.acc;
    pair_acc_code = 4 * pair_code + acc_code;
    output_code = (desc.fmt_a == FMT_INT8) ? desc.fmt_d : 10 + desc.fmt_d;
    init_code = desc.init;
    opcode_code = (desc.opcode == OP_CONV);
    k_tail_code = desc.k % 4;
    set_combination(desc.fmt_a, desc.fmt_b, desc.acc, desc.fmt_d);
    cg_sparse_job.sample();
    for (int unsigned col = 0; col < desc.n; col++) begin
      longint unsigned value_row = longint'(col % blk) * desc.b_stride + longint'(col / blk) * desc.b_blk_stride;
      longint unsigned index_row = longint'(col % blk) * desc.sb_stride + longint'(col / blk) * desc.sb_blk_stride;
      for (int unsigned q = 0; q < groups; q++) begin
        int unsigned i = q / 2;
        int unsigned j = 2 * q;
        bit [7:0] index_byte = image.read_byte(desc.sb + addr_t'(index_row +
            longint'(i / index_chunk) * desc.sb_chunk_stride + i % index_chunk));
        bit [3:0] nibble = q[0] ? index_byte[7:4] : index_byte[3:0];
        bit [7:0] first_value = image.read_byte(desc.b + addr_t'(value_row +
            longint'(j / value_chunk) * desc.b_chunk_stride + j % value_chunk));
        bit [7:0] second_value = image.read_byte(desc.b + addr_t'(value_row +
            longint'((j + 1) / value_chunk) * desc.b_chunk_stride + (j + 1) % value_chunk));
        first_position = nibble[1:0];
        second_position = nibble[3:2];
        order_code = first_position > second_position;
        index_code = (first_position < second_position) ? 4 * first_position + second_position :
            4 * second_position + first_position;
        value_code = 2 * zero_value(desc.fmt_b, second_value) + zero_value(desc.fmt_b, first_value);
        cg_sparse_group.sample();
      end
    end
  endfunction

  // INT8 by output, and FP8 by pair and accumulation (A E5M2 is 4, B E5M2
  // is 2, FP16 accumulation is 1) and output
  function void set_combination(int fmt_a, int fmt_b, int acc, int fmt_d);
    int8_output = -1;
    fp8_pair_acc = -1;
    fp8_output = -1;
    if (fmt_a == FMT_INT8) begin
      int8_output = fmt_d;
      return;
    end
    fp8_pair_acc = 4 * (fmt_a == FMT_E5M2) + 2 * (fmt_b == FMT_E5M2) + (acc == ACC_FP16);
    fp8_output = fmt_d;
  endfunction

  function void sample_equivalence(int fmt_a, int fmt_b, int acc, int fmt_d);
    set_combination(fmt_a, fmt_b, acc, fmt_d);
    cg_sparse_equiv.sample();
  endfunction

  static function int pair_of(int fmt);
    case (fmt)
      FMT_INT8: return 0;
      FMT_E4M3, FMT_E5M2: return 1;
      FMT_MXE4M3, FMT_MXE5M2: return 2;
      FMT_FP4: return 3;
      FMT_MXFP4: return 4;
      FMT_FP16: return 5;
      default: return 6;
    endcase
  endfunction

  // The compute jobs of one ring run in slot order
  function void sample_ring(tmx_desc descs[$]);
    tmx_desc compute[$];
    bit any_sparse = 1'b0;
    foreach (descs[i]) begin
      if (descs[i].opcode > OP_ATTN_PV) continue;
      compute.push_back(descs[i]);
      any_sparse |= descs[i].sparse;
    end
    if (!any_sparse) return;
    foreach (compute[i]) begin
      tmx_desc left;
      tmx_desc right;
      if (!compute[i].sparse) begin
        dense_pair = pair_of(compute[i].fmt_a);
        cg_sparse_ring.sample();
      end
      if (i == 0) continue;
      left = compute[i-1];
      right = compute[i];
      if (left.sparse == right.sparse || left.fmt_a != right.fmt_a || left.fmt_b != right.fmt_b ||
          left.acc != right.acc)
        continue;
      adjacent_order = left.sparse;
      adjacent_pair = (left.fmt_a == FMT_INT8) ? 0 :
          1 + 2 * (left.fmt_a == FMT_E5M2) + (left.fmt_b == FMT_E5M2);
      cg_sparse_adjacent.sample();
    end
  endfunction
endclass
