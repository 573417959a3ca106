// Load model against the job model's operand accessors, and worked cases
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package tmx_load_check_pkg;
  import tmx_model_pkg::*;
  import tmx_load_model_pkg::*;

  class tmx_mem_source extends tmx_load_source;
    tmx_mem image;

    function new(tmx_mem image);
      this.image = image;
    endfunction

    virtual function bit [7:0] read_byte(bit [39:0] address);
      return image.read_byte(address);
    endfunction
  endclass

  virtual class tmx_load_check_base;
    pure virtual function int run(tmx_model model, int jobs);
  endclass

  class tmx_load_check #(
      int LANES  = 8,
      int SPM_KB = 128
  ) extends tmx_load_check_base;
    `include "tmx_defs.vh"

tmx_load_ref #(LANES, SPM_KB) reference;
    int errors;
    int lines_compared;
    string what;

    function new();
      reference = new;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 10) $display("load model: %s: %s", what, text);
    endfunction

    // Command fields
    function bit [511:0] command(int kind, bit [39:0] address, int rows, int bytes,
                                 longint unsigned stride, bit [LFLAGS_W-1:0] flags);
      bit [511:0] value = '0;
      value[L_KIND+:LK_W] = kind;
      value[L_ADDR+:AXI_AW] = address;
      value[L_ROWS+:LROWS_W] = rows;
      value[L_BYTES+:LBYTES_W] = bytes;
      value[L_STRIDE+:32] = stride;
      value[L_FLAGS+:LFLAGS_W] = flags;
      return value;
    endfunction

    function void set_planes(ref bit [511:0] value, input int rows, input bit [39:0] stride);
      value[L_PL_ROWS+:LROWS_W]  = rows;
      value[L_PL_STRIDE+:AXI_AW] = stride;
    endfunction

    // Lines of a load, as a map from (row, slice)
    function void lines_of(bit [511:0] value, tmx_load_source memory,
                           ref bit [255:0] lines[longint]);
      tmx_load_line_t list[$];
      string problem = reference.load_lines(value, memory, list);
      lines.delete();
      if (problem != "") fail({"load rejected: ", problem});
      foreach (list[i]) begin
        longint index = longint'(list[i].row) * 65536 + list[i].slice;
        if (lines.exists(index))
          fail($sformatf("row %0d slice %0d listed twice", list[i].row, list[i].slice));
        lines[index] = list[i].data;
      end
    endfunction

    function void compare(const ref bit [255:0] lines[longint], input int row, input int slice,
                          input bit [255:0] want, input string kind_name);
      longint index = longint'(row) * 65536 + slice;
      lines_compared++;
      if (!lines.exists(index))
        fail($sformatf("%s row %0d slice %0d missing", kind_name, row, slice));
      else if (lines[index] != want)
        fail($sformatf(
             "%s row %0d slice %0d: load model %h, job model %h",
             kind_name,
             row,
             slice,
             lines[index],
             want
             ));
    endfunction

    function void count(const ref bit [255:0] lines[longint], input int want,
                        input string kind_name);
      if (lines.size() != want)
        fail($sformatf("%s: %0d lines, expected %0d", kind_name, lines.size(), want));
    endfunction

    static function longint unsigned row_bytes(int fmt, longint unsigned elements);
      return (elements * tmx_model::element_width(fmt) + 7) / 8;
    endfunction

    static function bit [255:0] put(bit [255:0] line, int width, int index, bit [15:0] value);
      case (width)
        4: line[4*index+:4] = value[3:0];
        8: line[8*index+:8] = value[7:0];
        default: line[16*index+:16] = value;
      endcase
      return line;
    endfunction

    // Operand lines of one A or B tile against the job model's elements
    function void check_tile(tmx_model model, tmx_desc desc, int unsigned batch_index,
                             int unsigned first_row, int unsigned k0, int rows, int slices,
                             const ref bit [255:0] lines[longint], input bit operand_a,
                             input string kind_name);
      int width = tmx_model::element_width(operand_a ? desc.fmt_a : desc.fmt_b);
      int per_line = LINE_W / width;
      count(lines, rows * slices, kind_name);
      for (int row = 0; row < rows; row++) begin
        for (int slice = 0; slice < slices; slice++) begin
          bit [255:0] want = '0;
          for (int i = 0; i < per_line; i++) begin
            int unsigned k = k0 + slice * per_line + i;
            if (k >= desc.k) continue;
            want = put(want, width, i, operand_a ?
                       model.a_element(desc, batch_index, first_row + row, k) :
                       model.b_element(desc, batch_index, first_row + row, k));
          end
          compare(lines, row, slice, want, kind_name);
        end
      end
    endfunction

    // Operand loads of one chunk of one block, built as the sequencer sends
    // them, against the elements and scales of the job model
    function void check_chunk(tmx_model model, tmx_desc desc, int unsigned batch_index,
                              int unsigned m0, int unsigned n0, int unsigned k0);
      tmx_mem_source memory = new(model.image);
      bit [255:0] lines[longint];
      bit [511:0] value;
      bit [511:0] a_command;
      int width_a = tmx_model::element_width(desc.fmt_a);
      int width_b = tmx_model::element_width(desc.fmt_b);
      int per_chunk = model.chunk_elements(desc.fmt_a);
      int k_count = (desc.k - k0 < per_chunk) ? desc.k - k0 : per_chunk;
      int rows = (desc.m - m0 < BLK) ? desc.m - m0 : BLK;
      int columns = (desc.n - n0 < BLK) ? desc.n - n0 : BLK;
      int slices;
      int blocks = (k_count + 31) / 32;
      longint unsigned chunk_byte = row_bytes(desc.fmt_a, k0);
      longint unsigned bytes = row_bytes(desc.fmt_a, desc.k) - chunk_byte;
      bit last_chunk = k0 + per_chunk >= desc.k;
      bit attention = desc.opcode == OP_ATTN_QK || desc.opcode == OP_ATTN_PV;
      bit b_along_k = desc.opcode == OP_ATTN_PV || (desc.opcode == OP_GEMM && desc.b_kn);
      bit pair = width_a == 4;
      bit [LFLAGS_W-1:0] flags;
      if (bytes > CHUNK_BYTES) bytes = CHUNK_BYTES;
      slices = (bytes + LINE_BYTES - 1) / LINE_BYTES;

      // A tile
      flags = '0;
      flags[LF_NIBBLE] = width_a == 4 && desc.k % 2 == 1 && last_chunk;
      if (desc.opcode == OP_CONV) begin
        longint unsigned tap_bytes = row_bytes(desc.fmt_a, desc.padded_channels());
        longint unsigned pixels = longint'(desc.oh) * desc.ow;
        flags[LF_CONV] = 1'b1;
        value = command(LD_A, desc.a, rows, bytes, desc.a_stride, flags);
        value[L_CV_B+:BATCH_W] = m0 / pixels;
        value[L_CV_OY+:DIM_W] = (m0 % pixels) / desc.ow;
        value[L_CV_OX+:DIM_W] = m0 % desc.ow;
        value[L_CV_R+:GEO_W] = (chunk_byte / tap_bytes) / desc.kernel_w;
        value[L_CV_S+:GEO_W] = (chunk_byte / tap_bytes) % desc.kernel_w;
        value[L_CV_C0+:CVB_W] = chunk_byte % tap_bytes;
        value[L_CV_OH+:DIM_W] = desc.oh;
        value[L_CV_OW+:DIM_W] = desc.ow;
        value[L_CV_IH+:DIM_W] = desc.ih;
        value[L_CV_IW+:DIM_W] = desc.iw;
        value[L_CV_KS+:GEO_W] = desc.kernel_w;
        value[L_CV_SY+:GEO_W] = desc.stride_y;
        value[L_CV_SX+:GEO_W] = desc.stride_x;
        value[L_CV_DY+:GEO_W] = desc.dil_y;
        value[L_CV_DX+:GEO_W] = desc.dil_x;
        value[L_CV_PT+:GEO_W] = desc.pad_top;
        value[L_CV_PL+:GEO_W] = desc.pad_left;
        value[L_CV_PIX+:CVB_W] = row_bytes(desc.fmt_a, desc.c_in);
        value[L_CV_CBYTES+:CVB_W] = row_bytes(desc.fmt_a, desc.c_in);
        value[L_CV_TBYTES+:CVB_W] = tap_bytes;
        value[L_CV_IMG+:AXI_AW] = longint'(desc.ih) * desc.a_stride;
      end else begin
        bit [39:0] first = desc.a + 40'(longint'(m0) * desc.a_stride + chunk_byte);
        if (attention) first += 40'(longint'(batch_index) * desc.a_batch_stride);
        value = command(LD_A, first, rows, bytes, desc.a_stride, flags);
      end
      a_command = value;
      lines_of(value, memory, lines);
      check_tile(model, desc, batch_index, m0, k0, rows, slices, lines, 1'b1, "A");

      // B tile
      flags = '0;
      flags[LF_NIBBLE] = width_b == 4 && desc.k % 2 == 1 && last_chunk;
      if (b_along_k) begin
        bit [39:0] first = desc.b + 40'(longint'(k0) * desc.b_stride + row_bytes(desc.fmt_b, n0));
        if (attention) first += 40'(longint'(batch_index) * desc.b_batch_stride);
        flags = '0;
        flags[LF_TRANS] = 1'b1;
        value = command(LD_B, first, k_count, row_bytes(desc.fmt_b, columns), desc.b_stride, flags);
        value[L_CV_PIX+:CVB_W] = (width_b == 4) ? 0 : (width_b == 8) ? 1 : 2;
        value[L_CV_CBYTES+:CVB_W] = columns;
      end else if (desc.opcode == OP_ATTN_QK) begin
        value = command(
            LD_B,
            desc.b + 40'(longint'(batch_index) * desc.b_batch_stride +
                                           longint'(n0) * desc.b_stride + chunk_byte),
            columns,
            bytes,
            desc.b_stride,
            flags
        );
      end else begin
        value = command(LD_B, model.b_address(desc, n0, chunk_byte), columns, bytes, desc.b_stride,
                        flags);
      end
      lines_of(value, memory, lines);
      check_tile(model, desc, batch_index, n0, k0, columns, slices, lines, 1'b0,
                 b_along_k ? "transposed B" : "B");
      if (!tmx_model::mx_format(desc.fmt_a)) return;

      // A scales
      flags = '0;
      flags[LF_PAIR] = pair;
      if (desc.opcode == OP_CONV) begin
        int unsigned tap_scales = desc.padded_channels() / 32;
        flags[LF_CONV] = 1'b1;
        value = a_command;
        value[L_FLAGS+:LFLAGS_W] = flags;
        value[L_KIND+:LK_W] = LD_SCALE_A;
        value[L_ADDR+:AXI_AW] = desc.sa;
        value[L_BYTES+:LBYTES_W] = blocks;
        value[L_STRIDE+:32] = desc.sa_stride;
        value[L_CV_B+:BATCH_W] = m0 / (desc.oh * desc.ow);
        value[L_CV_OY+:DIM_W] = (m0 % (desc.oh * desc.ow)) / desc.ow;
        value[L_CV_OX+:DIM_W] = m0 % desc.ow;
        value[L_CV_R+:GEO_W] = ((k0 / 32) / tap_scales) / desc.kernel_w;
        value[L_CV_S+:GEO_W] = ((k0 / 32) / tap_scales) % desc.kernel_w;
        value[L_CV_C0+:CVB_W] = (k0 / 32) % tap_scales;
        value[L_CV_PIX+:CVB_W] = tap_scales;
        value[L_CV_CBYTES+:CVB_W] = tap_scales;
        value[L_CV_TBYTES+:CVB_W] = tap_scales;
        value[L_CV_IMG+:AXI_AW] = longint'(desc.ih) * desc.sa_stride;
        value[L_ROWS+:LROWS_W] = rows;
      end else begin
        bit [39:0] first = desc.sa + 40'(longint'(m0) * desc.sa_stride + k0 / 32);
        if (attention) first += 40'(longint'(batch_index) * desc.sa_batch_stride);
        value = command(LD_SCALE_A, first, rows, blocks, desc.sa_stride, flags);
      end
      lines_of(value, memory, lines);
      check_scales(model, desc, batch_index, m0, k0, rows, lines, 1'b1);

      // B scales
      flags = '0;
      flags[LF_PAIR] = pair;
      if (b_along_k) begin
        bit [39:0] first = desc.sb + 40'(longint'(k0 / 32) * desc.sb_stride + n0);
        if (attention) first += 40'(longint'(batch_index) * desc.sb_batch_stride);
        flags[LF_TRANS] = 1'b1;
        value = command(LD_SCALE_B, first, blocks, columns, desc.sb_stride, flags);
      end else begin
        bit [39:0] first = desc.sb + 40'(longint'(n0 / BLK) * desc.sb_blk_stride +
                                          longint'(k0 / per_chunk) * desc.sb_chunk_stride);
        if (attention) first += 40'(longint'(batch_index) * desc.sb_batch_stride);
        value = command(LD_SCALE_B, first, columns, blocks, desc.sb_stride, flags);
      end
      lines_of(value, memory, lines);
      check_scales(model, desc, batch_index, n0, k0, columns, lines, 1'b0);
    endfunction

    // Prior C and parameters of one block, as the load commands of a block
    // with those start values and post parameters name them
    function void check_block_loads(tmx_model model, tmx_desc desc, int unsigned m0,
                                    int unsigned n0);
      tmx_mem_source memory = new(model.image);
      bit [255:0] lines[longint];
      bit [LFLAGS_W-1:0] flags = '0;
      int rows = (desc.m - m0 < BLK) ? desc.m - m0 : BLK;
      int columns = (desc.n - n0 < BLK) ? desc.n - n0 : BLK;
      int size = (desc.acc == ACC_FP16) ? 2 : 4;
      int per_line = LINE_BYTES / size;
      int slices = (columns * size + LINE_BYTES - 1) / LINE_BYTES;
      flags[LF_C16] = desc.acc == ACC_FP16;
      lines_of(command(
               LD_PRIOR,
               desc.c + 40'(longint'(m0) * desc.c_stride + n0 * size),
               rows,
               columns * size,
               desc.c_stride,
               flags
               ), memory, lines);
      count(lines, rows * slices, "prior C");
      for (int row = 0; row < rows; row++) begin
        for (int slice = 0; slice < slices; slice++) begin
          bit [255:0] want = '0;
          for (int i = 0; i < per_line; i++) begin
            int column = slice * per_line + i;
            bit [31:0] value;
            if (column >= columns) break;
            value = model.prior_c(desc, m0 + row, n0 + column);
            if (size == 2) want[16*i+:16] = value[15:0];
            else want[32*i+:32] = value;
          end
          compare(lines, row, slice, want, "prior C");
        end
      end

      lines_of(command(LD_PARAM, desc.p + 40'(16 * n0), 1, 16 * columns, 16 * columns, '0), memory,
               lines);
      count(lines, columns, "parameters");
      for (int column = 0; column < columns; column++)
      compare(lines, column, 0, 256'(model.param_record(desc, n0 + column)), "parameters");
    endfunction

    function void check_scales(tmx_model model, tmx_desc desc, int unsigned batch_index,
                               int unsigned first_row, int unsigned k0, int rows,
                               const ref bit [255:0] lines[longint], input bit operand_a);
      bit pair = tmx_model::element_width(desc.fmt_a) == 4;
      int groups = (rows + LANES - 1) / LANES;
      count(lines, groups * SLICES, operand_a ? "A scales" : "B scales");
      for (int group = 0; group < groups; group++) begin
        for (int slice = 0; slice < SLICES; slice++) begin
          bit [255:0] want = '0;
          for (int i = 0; i < LANES; i++) begin
            int row = group * LANES + i;
            for (int half = 0; half < (pair ? 2 : 1); half++) begin
              int unsigned k = k0 + 32 * ((pair ? 2 * slice : slice) + half);
              if (row >= rows || k >= desc.k) continue;
              want[16*i+8*half+:8] = operand_a ? model.a_scale(desc, batch_index, first_row + row, k
                  ) : model.b_scale(desc, batch_index, first_row + row, k);
            end
          end
          compare(lines, group, slice, want, operand_a ? "A scales" : "B scales");
        end
      end
    endfunction

    // Every chunk of the first and last block row and column, other blocks
    // only at their first chunk
    function void check_job(tmx_model model, tmx_desc desc, string name);
      int per_chunk = model.chunk_elements(desc.fmt_a);
      int entries = (desc.opcode == OP_ATTN_QK || desc.opcode == OP_ATTN_PV) ? desc.batch : 1;
      what = name;
      if (desc.opcode == OP_CONV) desc.conv_shape();
      for (int entry = 0; entry < entries; entry++)
      for (int unsigned m0 = 0; m0 < desc.m; m0 += BLK)
      for (int unsigned n0 = 0; n0 < desc.n; n0 += BLK)
      for (int unsigned k0 = 0; k0 < desc.k; k0 += per_chunk) begin
        bit border = m0 == 0 || n0 == 0 || m0 + BLK >= desc.m || n0 + BLK >= desc.n;
        if (border || k0 == 0) check_chunk(model, desc, entry, m0, n0, k0);
        if (k0 == 0 && entry == 0 && desc.opcode == OP_GEMM) check_block_loads(model, desc, m0, n0);
      end
    endfunction

    function automatic int pick_format();
      int formats[7] = '{FMT_INT8, FMT_E4M3, FMT_E5M2, FMT_FP4, FMT_MXE4M3, FMT_MXFP4, FMT_FP16};
      int fmt = formats[$urandom_range(0, 6)];
      if (fmt == FMT_FP16 && $urandom_range(0, 1)) fmt = FMT_BF16;
      if (fmt == FMT_MXE4M3 && $urandom_range(0, 1)) fmt = FMT_MXE5M2;
      return fmt;
    endfunction

    // Random operands in the background image: the model's memory reads a
    // fixed hash wherever nothing was written, which is enough for addressing
    function void random_job(tmx_model model, int index);
      tmx_desc desc = new();
      int pick = $urandom_range(0, 4);
      int fmt = pick_format();
      int width;
      addr_t base = 40'h50_0000_0000 + addr_t'(index) * 40'h100_0000;
      desc.opcode = (pick == 0) ? OP_CONV : (pick == 1) ? OP_ATTN_QK : (pick == 2) ? OP_ATTN_PV :
          OP_GEMM;
      desc.b_kn = desc.opcode == OP_GEMM && $urandom_range(0, 1);
      desc.fmt_a = fmt;
      desc.fmt_b = fmt;
      desc.acc = (fmt == FMT_INT8) ? ACC_INT32 : $urandom_range(ACC_FP32, ACC_FP16);
      desc.c = base + 40'h80_0000 + addr_t'($urandom_range(0, 4095));
      desc.p = base + 40'hA0_0000 + addr_t'($urandom_range(0, 4095));
      width = tmx_model::element_width(fmt);
      desc.batch = $urandom_range(1, 3);
      desc.m = $urandom_range(0, 2) == 0 ? $urandom_range(BLK + 1, 3 * BLK) :
          $urandom_range(1, BLK);
      desc.n = $urandom_range(0, 2) == 0 ? $urandom_range(BLK + 1, 2 * BLK + 3) :
          $urandom_range(1, BLK);
      desc.k = $urandom_range(0, 1) ? $urandom_range(1, 80) :
          $urandom_range(1, 3 * model.chunk_elements(fmt));
      desc.a = base + addr_t'($urandom_range(0, 4095));
      desc.b = base + 40'h20_0000 + addr_t'($urandom_range(0, 4095));
      desc.sa = base + 40'h40_0000 + addr_t'($urandom_range(0, 4095));
      desc.sb = base + 40'h60_0000 + addr_t'($urandom_range(0, 4095));
      desc.a_stride = row_bytes(fmt, desc.k) + $urandom_range(0, 100);
      desc.sa_stride = (desc.k + 31) / 32 + $urandom_range(0, 70);
      if (desc.opcode == OP_ATTN_PV || desc.b_kn) begin
        desc.b_stride  = row_bytes(fmt, desc.n) + $urandom_range(0, 100);
        desc.sb_stride = desc.n + $urandom_range(0, 70);
      end else if (desc.opcode == OP_ATTN_QK) begin
        desc.b_stride = row_bytes(fmt, desc.k) + $urandom_range(0, 100);
        desc.sb_stride = SLICES * 2 + $urandom_range(0, 40);
        desc.sb_chunk_stride = BLK * desc.sb_stride + $urandom_range(0, 300);
        desc.sb_blk_stride = 4 * desc.sb_chunk_stride + $urandom_range(0, 300);
      end else begin
        desc.b_stride = CHUNK_BYTES + $urandom_range(0, 40);
        desc.b_chunk_stride = BLK * desc.b_stride + $urandom_range(0, 300);
        desc.b_blk_stride = 4 * desc.b_chunk_stride + $urandom_range(0, 300);
        desc.sb_stride = SLICES * 2 + $urandom_range(0, 40);
        desc.sb_chunk_stride = BLK * desc.sb_stride + $urandom_range(0, 300);
        desc.sb_blk_stride = 4 * desc.sb_chunk_stride + $urandom_range(0, 300);
      end
      desc.c_stride = desc.n * 4 + $urandom_range(0, 100);
      desc.a_batch_stride = $urandom_range(0, 1 << 20);
      desc.b_batch_stride = $urandom_range(0, 1 << 20);
      desc.sa_batch_stride = $urandom_range(0, 1 << 16);
      desc.sb_batch_stride = $urandom_range(0, 1 << 16);
      if (desc.opcode == OP_CONV) begin
        desc.c_in = $urandom_range(0, 3) == 0 ? $urandom_range(33, 80) : $urandom_range(1, 20);
        if (width == 4) desc.c_in = 2 * ((desc.c_in + 1) / 2);
        desc.kernel_h = $urandom_range(1, 3);
        desc.kernel_w = $urandom_range(1, 4);
        desc.stride_y = $urandom_range(1, 3);
        desc.stride_x = $urandom_range(1, 3);
        desc.dil_y = $urandom_range(1, 2);
        desc.dil_x = $urandom_range(1, 2);
        desc.pad_top = $urandom_range(0, 3);
        desc.pad_left = $urandom_range(0, 3);
        desc.ih = $urandom_range(1, 12);
        desc.iw = $urandom_range(1, 12);
        desc.oh = $urandom_range(1, 9);
        desc.ow = $urandom_range(1, 9);
        desc.c_out = desc.n;
        desc.a_stride = row_bytes(fmt, longint'(desc.iw) * desc.c_in) + $urandom_range(0, 50);
        desc.sa_stride = desc.iw * desc.padded_channels() / 32 + $urandom_range(0, 50);
        desc.conv_shape();
      end
      check_job(model, desc, $sformatf("job %0d (%s)", index, desc.describe()));
    endfunction

    // Worked cases with hand-written expected lines
    function void worked_cases();
      tmx_mem image = new;
      tmx_mem_source memory = new(image);
      bit [255:0] lines[longint];
      bit [511:0] value;
      bit [LFLAGS_W-1:0] flags;
      tmx_load_range_t ranges[$];
      bit [255:0] want;
      what = "worked cases";

      // Five rows of 8 bytes in planes of two rows: rows at 0x1000, 0x1010,
      // 0x1100, 0x1110 and 0x1200
      for (int plane = 0; plane < 3; plane++)
      for (int row = 0; row < 2; row++)
      for (int b = 0; b < 8; b++)
      image.write_byte(40'h1000 + 40'(256 * plane + 16 * row + b), 8'(16 * (2 * plane + row) + b));
      value = command(LD_A, 40'h1000, 5, 8, 16, '0);
      set_planes(value, 2, 40'h100);
      lines_of(value, memory, lines);
      count(lines, 5, "planes");
      compare(lines, 2, 0, 256'h27_26_25_24_23_22_21_20, "planes");
      compare(lines, 4, 0, 256'h47_46_45_44_43_42_41_40, "planes");
      reference.read_ranges(value, ranges);
      if (ranges.size() != 5 || ranges[1].last != 40'h1017 || ranges[4].first != 40'h1200 ||
          ranges[0].last != 40'h1010)
        fail("plane read ranges");

      // Odd FP4 K: three bytes per row, the last one keeps its low nibble
      image.write_byte(40'h2000, 8'hA1);
      image.write_byte(40'h2001, 8'hB2);
      image.write_byte(40'h2002, 8'hC3);
      flags = '0;
      flags[LF_NIBBLE] = 1'b1;
      lines_of(command(LD_B, 40'h2000, 1, 3, 3, flags), memory, lines);
      compare(lines, 0, 0, 256'h03_B2_A1, "nibble");

      // 8-bit B stored along K: three K rows of three columns, 5 bytes apart,
      // element (k, n) = 0x10 k + n
      for (int k = 0; k < 3; k++)
      for (int n = 0; n < 3; n++) image.write_byte(40'h3000 + 40'(5 * k + n), 8'(16 * k + n));
      flags = '0;
      flags[LF_TRANS] = 1'b1;
      value = command(LD_B, 40'h3000, 3, 3, 5, flags);
      value[L_CV_PIX+:CVB_W] = 1;
      value[L_CV_CBYTES+:CVB_W] = 3;
      lines_of(value, memory, lines);
      count(lines, 3, "transposed 8-bit");
      compare(lines, 2, 0, 256'h22_12_02, "transposed 8-bit");

      // FP4 along K: column 1 takes the high nibbles
      image.write_byte(40'h4000, 8'h21);
      image.write_byte(40'h4010, 8'h43);
      value = command(LD_B, 40'h4000, 2, 1, 16, flags);
      value[L_CV_PIX+:CVB_W] = 0;
      value[L_CV_CBYTES+:CVB_W] = 2;
      lines_of(value, memory, lines);
      compare(lines, 0, 0, 256'h31, "transposed FP4");
      compare(lines, 1, 0, 256'h42, "transposed FP4");

      // FP16 along K: little-endian pairs
      image.write_byte(40'h5000, 8'h34);
      image.write_byte(40'h5001, 8'h12);
      image.write_byte(40'h5040, 8'h78);
      image.write_byte(40'h5041, 8'h56);
      value = command(LD_B, 40'h5000, 2, 2, 64, flags);
      value[L_CV_PIX+:CVB_W] = 2;
      value[L_CV_CBYTES+:CVB_W] = 1;
      lines_of(value, memory, lines);
      compare(lines, 0, 0, 256'h5678_1234, "transposed FP16");

      // FP4 scale pairs: five scale bytes fill slices 0 to 2, the high byte
      // of slice 2 is zero and later slices are zero
      for (int b = 0; b < 5; b++) image.write_byte(40'h6000 + 40'(b), 8'(8'h80 + b));
      flags = '0;
      flags[LF_PAIR] = 1'b1;
      lines_of(command(LD_SCALE_A, 40'h6000, 1, 5, 64, flags), memory, lines);
      count(lines, SLICES, "scale pairs");
      compare(lines, 0, 1, 256'h8382, "scale pairs");
      compare(lines, 0, 2, 256'h0084, "scale pairs");
      if (SLICES > 3) compare(lines, 0, 3, 256'h0, "scale pairs");

      // 8-bit scales of row LANES+1 land in group 1 at bits 16
      for (int b = 0; b < 2; b++)
      image.write_byte(40'h7000 + 40'(100 * (LANES + 1) + b), 8'(8'h40 + b));
      lines_of(command(LD_SCALE_B, 40'h7000, LANES + 2, 2, 100, '0), memory, lines);
      count(lines, 2 * SLICES, "scale rows");
      want = lines[65536+1];
      if (want[16+:16] != 16'h0041 || want[32+:16] != 16'h0) fail("scale row of group 1");

      // Parameter records at P + 16 n
      for (int b = 0; b < 32; b++) image.write_byte(40'h8000 + 40'(b), 8'(b));
      lines_of(command(LD_PARAM, 40'h8000, 1, 32, 32, '0), memory, lines);
      count(lines, 2, "parameters");
      compare(lines, 1, 0, 256'h1F1E1D1C_1B1A1918_17161514_13121110, "parameters");

      // im2col with padding: 2x2 input of 3 channels, 3x3 kernel, padding
      // 1, pixel (0, 0, 0) reads tap (1, 1) at input pixel (0, 0)
      for (int b = 0; b < 12; b++) image.write_byte(40'h9000 + 40'(b), 8'(8'hD0 + b));
      flags = '0;
      flags[LF_CONV] = 1'b1;
      value = command(LD_A, 40'h9000, 1, 9 * 32, 6, flags);
      value[L_CV_OH+:DIM_W] = 2;
      value[L_CV_OW+:DIM_W] = 2;
      value[L_CV_IH+:DIM_W] = 2;
      value[L_CV_IW+:DIM_W] = 2;
      value[L_CV_KS+:GEO_W] = 3;
      value[L_CV_SY+:GEO_W] = 1;
      value[L_CV_SX+:GEO_W] = 1;
      value[L_CV_DY+:GEO_W] = 1;
      value[L_CV_DX+:GEO_W] = 1;
      value[L_CV_PT+:GEO_W] = 1;
      value[L_CV_PL+:GEO_W] = 1;
      value[L_CV_PIX+:CVB_W] = 3;
      value[L_CV_CBYTES+:CVB_W] = 3;
      value[L_CV_TBYTES+:CVB_W] = 32;
      value[L_CV_IMG+:AXI_AW] = 12;
      lines_of(value, memory, lines);
      count(lines, 9, "im2col");
      for (int tap = 0; tap < 9; tap++) begin
        want = '0;
        if (tap == 4) want = 256'hD2_D1_D0;
        if (tap == 5) want = 256'hD5_D4_D3;
        if (tap == 7) want = 256'hD8_D7_D6;
        if (tap == 8) want = 256'hDB_DA_D9;
        compare(lines, 0, tap, want, "im2col");
      end

      // 2:4 index tile of three column-strided columns with a short row:
      // the first column holds the index byte 0x0D of the interface
      // example, and column c sits at bits 64*(c mod LANES) of the line of
      // group c div LANES, given in parts of 256 bits
      begin
        int parts = (IDX_LINE_W + 255) / 256;
        bit [7:0] index_bytes[3][3] = '{'{8'h0D, 8'h4E, 8'h93}, '{8'hE4, 8'h00, 8'hFF},
                                        '{8'h1B, 8'h72, 8'hA5}};
        for (int column = 0; column < 3; column++)
        for (int b = 0; b < 3; b++)
        image.write_byte(40'hA000 + 40'(5 * column + b), index_bytes[column][b]);
        value = command(LD_INDEX, 40'hA000, 3, 3, 5, '0);
        lines_of(value, memory, lines);
        count(lines, ((3 + LANES - 1) / LANES) * SSLICES * parts, "index");
        for (int group = 0; group < (3 + LANES - 1) / LANES; group++)
        for (int k = 0; k < SSLICES; k++)
        for (int part = 0; part < parts; part++) begin
          want = '0;
          for (int column = group * LANES; column < group * LANES + LANES && column < 3; column++) begin
            int at = 64 * (column % LANES) - 256 * part;
            if (k == 0 && at >= 0 && at < 256)
              for (int b = 0; b < 3; b++) want[at+8*b+:8] = index_bytes[column][b];
          end
          compare(lines, group, k * parts + part, want, "index");
        end
      end
    endfunction

    virtual function int run(tmx_model model, int jobs);
      errors = 0;
      lines_compared = 0;
      worked_cases();
      for (int job = 0; job < jobs; job++) random_job(model, job);
      $display("load model: %0d jobs, %0d lines compared with the job model, %0d errors", jobs,
               lines_compared, errors);
      return errors;
    endfunction
  endclass

endpackage
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
