// Transposer shapes that the jobs of a ring ask for

class tmx_trans_cov;
  int shape_code;
  int last_code;
  int tail_code;
  int scale_groups;
  int scale_blocks;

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

  function new();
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
endclass
