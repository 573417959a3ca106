// DMA load commands and the lines each one writes
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package tmx_load_model_pkg;

  // Memory image a load reads from
  virtual class tmx_load_source;
    pure virtual function bit [7:0] read_byte(bit [39:0] address);
  endclass

  // One written unit of a load. The row is the destination row (scratchpad
  // and prior C), the row group (scale and index store) or the column
  // (parameters), and the slice is the K slice, the C line or 0 for a
  // parameter record. An index line is wider than 256 bits in the shipped
  // build, so it is given as parts of 256 bits: part p of the line of sparse
  // slice k has slice k * IDX_PARTS + p.
  typedef struct {
    int row;
    int slice;
    bit [255:0] data;
  } tmx_load_line_t;

  // Bytes a load may read, first to last
  typedef struct {
    bit [39:0] first;
    bit [39:0] last;
  } tmx_load_range_t;

  // Build-independent handle, so a bench of either size can hold one
  virtual class tmx_load_expect;
    pure virtual function string load_lines(bit [511:0] command, tmx_load_source memory,
                                            ref tmx_load_line_t lines[$]);
    pure virtual function void read_ranges(bit [511:0] command, ref tmx_load_range_t ranges[$]);
    pure virtual function string describe(bit [511:0] command);
    pure virtual function int kind(bit [511:0] command);
    pure virtual function int half(bit [511:0] command);
    pure virtual function int rows_per_group();
  endclass

  class tmx_load_ref #(
      int LANES  = 8,
      int SPM_KB = 128
  ) extends tmx_load_expect;
    `include "tmx_defs.vh"

    typedef struct {
      int kind;
      int half;
      bit [39:0] address;
      int rows;
      int bytes;
      longint unsigned stride;
      bit [LFLAGS_W-1:0] flags;
      int plane_rows;
      bit [39:0] plane_stride;
      longint cv_b;
      longint cv_oy;
      longint cv_ox;
      longint cv_r;
      longint cv_s;
      longint cv_c0;
      longint cv_oh;
      longint cv_ow;
      longint cv_ih;
      longint cv_iw;
      longint cv_ks;
      longint cv_sy;
      longint cv_sx;
      longint cv_dy;
      longint cv_dx;
      longint cv_pt;
      longint cv_pl;
      longint cv_pix;
      longint cv_cbytes;
      longint cv_tbytes;
      bit [39:0] cv_img;
    } command_t;

    function command_t unpack(bit [511:0] command);
      command_t c;
      c.kind = command[L_KIND+:LK_W];
      c.half = command[L_HALF];
      c.address = command[L_ADDR+:AXI_AW];
      c.rows = command[L_ROWS+:LROWS_W];
      c.bytes = command[L_BYTES+:LBYTES_W];
      c.stride = command[L_STRIDE+:32];
      c.flags = command[L_FLAGS+:LFLAGS_W];
      c.plane_rows = command[L_PL_ROWS+:LROWS_W];
      c.plane_stride = command[L_PL_STRIDE+:AXI_AW];
      c.cv_b = command[L_CV_B+:BATCH_W];
      c.cv_oy = command[L_CV_OY+:DIM_W];
      c.cv_ox = command[L_CV_OX+:DIM_W];
      c.cv_r = command[L_CV_R+:GEO_W];
      c.cv_s = command[L_CV_S+:GEO_W];
      c.cv_c0 = command[L_CV_C0+:CVB_W];
      c.cv_oh = command[L_CV_OH+:DIM_W];
      c.cv_ow = command[L_CV_OW+:DIM_W];
      c.cv_ih = command[L_CV_IH+:DIM_W];
      c.cv_iw = command[L_CV_IW+:DIM_W];
      c.cv_ks = command[L_CV_KS+:GEO_W];
      c.cv_sy = command[L_CV_SY+:GEO_W];
      c.cv_sx = command[L_CV_SX+:GEO_W];
      c.cv_dy = command[L_CV_DY+:GEO_W];
      c.cv_dx = command[L_CV_DX+:GEO_W];
      c.cv_pt = command[L_CV_PT+:GEO_W];
      c.cv_pl = command[L_CV_PL+:GEO_W];
      c.cv_pix = command[L_CV_PIX+:CVB_W];
      c.cv_cbytes = command[L_CV_CBYTES+:CVB_W];
      c.cv_tbytes = command[L_CV_TBYTES+:CVB_W];
      c.cv_img = command[L_CV_IMG+:AXI_AW];
      return c;
    endfunction

    virtual function int kind(bit [511:0] command);
      return command[L_KIND+:LK_W];
    endfunction

    virtual function int half(bit [511:0] command);
      return command[L_HALF];
    endfunction

    virtual function int rows_per_group();
      return LANES;
    endfunction

    function bit is_scale(command_t c);
      return c.kind == LD_SCALE_A || c.kind == LD_SCALE_B;
    endfunction

    function bit conv(command_t c);
      return c.flags[LF_CONV];
    endfunction

    function bit trans(command_t c);
      return c.flags[LF_TRANS];
    endfunction

    virtual function string describe(bit [511:0] command);
      command_t c = unpack(command);
      string text;
      text = $sformatf(
          "kind %0d half %0d at %h, %0d rows of %0d bytes, stride %0d, flags %b",
          c.kind,
          c.half,
          c.address,
          c.rows,
          c.bytes,
          c.stride,
          c.flags
      );
      if (conv(c))
        text = {
          text,
          $sformatf(
              ", pixel (%0d, %0d, %0d) of %0dx%0d from %0dx%0d, tap (%0d, %0d) byte %0d, S %0d, strides %0d %0d, dilations %0d %0d, padding %0d %0d, pixel %0d, bytes %0d of %0d, image %0d",
              c.cv_b,
              c.cv_oy,
              c.cv_ox,
              c.cv_oh,
              c.cv_ow,
              c.cv_ih,
              c.cv_iw,
              c.cv_r,
              c.cv_s,
              c.cv_c0,
              c.cv_ks,
              c.cv_sy,
              c.cv_sx,
              c.cv_dy,
              c.cv_dx,
              c.cv_pt,
              c.cv_pl,
              c.cv_pix,
              c.cv_cbytes,
              c.cv_tbytes,
              c.cv_img
          )
        };
      else if (trans(c))
        text = {text, $sformatf(", width code %0d, %0d columns", c.cv_pix[1:0], c.cv_cbytes)};
      else if (c.plane_rows != 0)
        text = {text, $sformatf(", planes of %0d rows %0d apart", c.plane_rows, c.plane_stride)};
      return text;
    endfunction

    // Row walks
    function bit [39:0] row_address(command_t c, int row);
      longint unsigned plane = 0;
      longint unsigned in_plane = row;
      if (c.plane_rows != 0) begin
        plane = row / c.plane_rows;
        in_plane = row % c.plane_rows;
      end
      return c.address + 40'(plane * c.plane_stride) + 40'(in_plane * c.stride);
    endfunction

    // Byte of an im2col row: the row is the pixel that many places after the
    // first one, and the bytes run from byte C0 of tap (R, S) on, tap after
    // tap. A padded pixel or the channel tail reads nothing.
    function bit conv_source(command_t c, int row, int offset, output bit [39:0] at);
      longint pixel;
      longint image;
      longint oy;
      longint ox;
      longint position;
      longint tap;
      longint tap_byte;
      longint iy;
      longint ix;
      at = '0;
      pixel = (c.cv_b * c.cv_oh + c.cv_oy) * c.cv_ow + c.cv_ox + row;
      image = pixel / (c.cv_oh * c.cv_ow);
      oy = (pixel / c.cv_ow) % c.cv_oh;
      ox = pixel % c.cv_ow;
      position = (c.cv_r * c.cv_ks + c.cv_s) * c.cv_tbytes + c.cv_c0 + offset;
      tap = position / c.cv_tbytes;
      tap_byte = position % c.cv_tbytes;
      iy = oy * c.cv_sy + (tap / c.cv_ks) * c.cv_dy - c.cv_pt;
      ix = ox * c.cv_sx + (tap % c.cv_ks) * c.cv_dx - c.cv_pl;
      if (iy < 0 || iy >= c.cv_ih || ix < 0 || ix >= c.cv_iw || tap_byte >= c.cv_cbytes) return 0;
      at = c.address + 40'(image * c.cv_img) + 40'(iy * c.stride) + 40'(ix * c.cv_pix + tap_byte);
      return 1;
    endfunction

    // Source of byte offset of a row that is walked by rows or by im2col
    function bit row_source(command_t c, int row, int offset, output bit [39:0] at);
      at = '0;
      if (offset >= c.bytes) return 0;
      if (conv(c)) return conv_source(c, row, offset, at);
      at = row_address(c, row) + 40'(offset);
      return 1;
    endfunction

    function bit [7:0] row_byte(command_t c, tmx_load_source memory, int row, int offset);
      bit [39:0] at;
      if (!row_source(c, row, offset, at)) return 8'h00;
      return memory.read_byte(at);
    endfunction

    // Element width of a transposed load in bits
    function int trans_bits(command_t c);
      case (c.cv_pix[1:0])
        2'd0: return 4;
        2'd1: return 8;
        2'd2: return 16;
        default: return 0;
      endcase
    endfunction

    // Scale byte of column n and 32-element block q, stored along K
    function bit [7:0] trans_scale(command_t c, tmx_load_source memory, int column, int block);
      if (block >= c.rows) return 8'h00;
      return memory.read_byte(c.address + 40'(longint'(block) * c.stride) + 40'(column));
    endfunction

    function string check_command(command_t c);
      if (c.kind > LD_INDEX) return "unknown load kind";
      if (c.rows == 0) return "zero rows";
      if (c.bytes == 0) return "zero bytes per row";
      if (conv(c) && trans(c)) return "LF_CONV and LF_TRANS together";
      if (conv(c) && c.kind != LD_A && c.kind != LD_SCALE_A)
        return "LF_CONV on a load other than A";
      if (trans(c) && c.kind != LD_B && c.kind != LD_SCALE_B)
        return "LF_TRANS on a load other than B";
      if (conv(c) && (c.cv_oh == 0 || c.cv_ow == 0 || c.cv_ks == 0 || c.cv_tbytes == 0))
        return "im2col geometry with a zero OH, OW, S or tap size";
      if (trans(c) && c.kind == LD_B && trans_bits(c) == 0) return "transposed width code 3";
      if ((c.kind == LD_A || c.kind == LD_B) && c.flags[LF_NIBBLE] && (conv(c) || trans(c)))
        return "LF_NIBBLE on an im2col or transposed load";
      if (c.kind == LD_PARAM && (c.rows != 1 || c.bytes % 16 != 0))
        return "parameter load that is not one row of whole records";
      if (c.kind == LD_INDEX && c.bytes > CHUNK_BYTES / 8)
        return "index row longer than the index tile of a chunk";
      return "";
    endfunction

    // Scratchpad lines of an A or B tile
    function void tile_lines(command_t c, tmx_load_source memory, ref tmx_load_line_t lines[$]);
      int slices = (c.bytes + LINE_BYTES - 1) / LINE_BYTES;
      for (int row = 0; row < c.rows; row++) begin
        for (int slice = 0; slice < slices; slice++) begin
          tmx_load_line_t line;
          line.row   = row;
          line.slice = slice;
          line.data  = '0;
          for (int b = 0; b < LINE_BYTES; b++)
          line.data[8*b+:8] = row_byte(c, memory, row, LINE_BYTES * slice + b);

          // Odd FP4 K: the spare nibble of the row's last byte
          if (c.kind != LD_PRIOR && c.flags[LF_NIBBLE] && slice == slices - 1)
            line.data[8*((c.bytes-1)%LINE_BYTES)+4+:4] = 4'h0;
          lines.push_back(line);
        end
      end
    endfunction

    // Bt lines of a B tile stored along K: column n of the tile, slice l
    // holds the elements of K rows l*E to l*E+E-1 with E elements per line
    function void trans_lines(command_t c, tmx_load_source memory, ref tmx_load_line_t lines[$]);
      int bits = trans_bits(c);
      int per_line = LINE_W / bits;
      int slices = (c.rows + per_line - 1) / per_line;
      for (int column = 0; column < c.cv_cbytes; column++) begin
        longint unsigned offset = longint'(column) * bits / 8;
        for (int slice = 0; slice < slices; slice++) begin
          tmx_load_line_t line;
          line.row   = column;
          line.slice = slice;
          line.data  = '0;
          for (int i = 0; i < per_line; i++) begin
            int k = slice * per_line + i;
            bit [39:0] at = c.address + 40'(longint'(k) * c.stride) + 40'(offset);
            bit [7:0] low;
            if (k >= c.rows) break;
            low = memory.read_byte(at);
            case (bits)
              4: line.data[4*i+:4] = column[0] ? low[7:4] : low[3:0];
              8: line.data[8*i+:8] = low;
              default: line.data[16*i+:16] = {memory.read_byte(at + 40'd1), low};
            endcase
          end
          lines.push_back(line);
        end
      end
    endfunction

    // Scale store lines: row r of group g at bits 16*(r mod LANES), block
    // 2l (or l) of slice l in the low byte and block 2l+1 in the high byte
    // with LF_PAIR. Every slice of the chunk is written, zero past the row.
    function void scale_lines(command_t c, tmx_load_source memory, ref tmx_load_line_t lines[$]);
      bit pair = c.flags[LF_PAIR];
      int count = (trans(c)) ? c.bytes : c.rows;
      int groups = (count + LANES - 1) / LANES;
      for (int group = 0; group < groups; group++) begin
        for (int slice = 0; slice < SLICES; slice++) begin
          tmx_load_line_t line;
          line.row   = group;
          line.slice = slice;
          line.data  = '0;
          for (int i = 0; i < LANES; i++) begin
            int row = group * LANES + i;
            int block = pair ? 2 * slice : slice;
            if (row >= count) break;
            if (trans(c)) begin
              line.data[16*i+:8] = trans_scale(c, memory, row, block);
              if (pair) line.data[16*i+8+:8] = trans_scale(c, memory, row, block + 1);
            end else begin
              line.data[16*i+:8] = row_byte(c, memory, row, block);
              if (pair) line.data[16*i+8+:8] = row_byte(c, memory, row, block + 1);
            end
          end
          lines.push_back(line);
        end
      end
    endfunction

    // Index store lines: line {g, k} holds index bytes 8k to 8k+7 of column
    // c of group g at bits SPIDX_W*(c mod LANES), zero past the row's length
    // and for columns past the tile's rows. Every sparse slice of the chunk
    // is written.
    localparam int IDX_PARTS = (IDX_LINE_W + 255) / 256;

    function void index_lines(command_t c, tmx_load_source memory, ref tmx_load_line_t lines[$]);
      int groups = (c.rows + LANES - 1) / LANES;
      for (int group = 0; group < groups; group++) begin
        for (int k = 0; k < SSLICES; k++) begin
          bit [IDX_LINE_W-1:0] full = '0;
          for (int i = 0; i < LANES; i++) begin
            int column = group * LANES + i;
            if (column >= c.rows) break;
            for (int b = 0; b < SPIDX_W / 8; b++)
            full[SPIDX_W*i+8*b+:8] = row_byte(c, memory, column, (SPIDX_W / 8) * k + b);
          end
          for (int part = 0; part < IDX_PARTS; part++) begin
            tmx_load_line_t line;
            line.row   = group;
            line.slice = k * IDX_PARTS + part;
            line.data  = '0;
            for (int bit_index = 0; bit_index < 256; bit_index++)
            if (256 * part + bit_index < IDX_LINE_W)
              line.data[bit_index] = full[256*part+bit_index];
            lines.push_back(line);
          end
        end
      end
    endfunction

    // Parameter records, one per 16 bytes, numbered row after row
    function void record_lines(command_t c, tmx_load_source memory, ref tmx_load_line_t lines[$]);
      int records = c.bytes / 16;
      for (int row = 0; row < c.rows; row++) begin
        for (int column = 0; column < records; column++) begin
          tmx_load_line_t line;
          line.row   = row * records + column;
          line.slice = 0;
          line.data  = '0;
          for (int b = 0; b < 16; b++)
          line.data[8*b+:8] = row_byte(c, memory, row, 16 * column + b);
          lines.push_back(line);
        end
      end
    endfunction

    // Every line the load writes, in destination order. The returned text is
    // empty for a well-formed command and names the fault otherwise.
    virtual function string load_lines(bit [511:0] command, tmx_load_source memory,
                                       ref tmx_load_line_t lines[$]);
      command_t c = unpack(command);
      string problem = check_command(c);
      lines.delete();
      if (problem != "") return problem;
      case (c.kind)
        LD_A, LD_PRIOR: tile_lines(c, memory, lines);
        LD_B:
        if (trans(c)) trans_lines(c, memory, lines);
        else tile_lines(c, memory, lines);
        LD_PARAM: record_lines(c, memory, lines);
        LD_INDEX: index_lines(c, memory, lines);
        default: scale_lines(c, memory, lines);
      endcase
      return "";
    endfunction

    // Byte ranges a load may read: every source byte, and for row walks the
    // gap up to the next row where the two are at most 64 bytes apart
    function void walk_ranges(bit [39:0] first, int rows, int bytes, longint unsigned stride,
                              int plane_rows, bit [39:0] plane_stride,
                              ref tmx_load_range_t ranges[$]);
      command_t c;
      c.address = first;
      c.stride = stride;
      c.plane_rows = plane_rows;
      c.plane_stride = plane_stride;
      for (int row = 0; row < rows; row++) begin
        tmx_load_range_t range;
        range.first = row_address(c, row);
        range.last  = range.first + 40'(bytes - 1);
        if (row + 1 < rows) begin
          bit [39:0] next = row_address(c, row + 1);
          if (next > range.last && next - range.last <= 65) range.last = next;
        end
        ranges.push_back(range);
      end
    endfunction

    virtual function void read_ranges(bit [511:0] command, ref tmx_load_range_t ranges[$]);
      command_t c = unpack(command);
      ranges.delete();
      if (check_command(c) != "") return;
      if (conv(c)) begin
        for (int row = 0; row < c.rows; row++) begin
          for (int offset = 0; offset < c.bytes; offset++) begin
            bit [39:0] at;
            if (conv_source(c, row, offset, at)) begin
              if (ranges.size() != 0 && ranges[$].last + 40'd1 == at) ranges[$].last = at;
              else ranges.push_back('{first: at, last: at});
            end
          end
        end
      end else if (trans(c) && c.kind == LD_B) begin
        // One row walk per 32-byte column group
        longint unsigned total = (longint'(c.cv_cbytes) * trans_bits(c) + 7) / 8;
        for (longint unsigned group = 0; group < total; group += LINE_BYTES) begin
          longint unsigned width = (total - group < LINE_BYTES) ? total - group : LINE_BYTES;
          walk_ranges(c.address + 40'(group), c.rows, width, c.stride, 0, 0, ranges);
        end
      end else if (trans(c)) begin
        walk_ranges(c.address, c.rows, c.bytes, c.stride, 0, 0, ranges);
      end else begin
        walk_ranges(c.address, c.rows, c.bytes, c.stride, c.plane_rows, c.plane_stride, ranges);
      end
    endfunction
  endclass

endpackage
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
