// Transaction-level reference model of the Tuloma-MXU job semantics
package tmx_model_pkg;

  typedef bit [39:0] addr_t;
  typedef bit [33:0] line_index_t;
  typedef bit [511:0] line_t;

  // Register offsets
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CONFIG = 12'h004;
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_RING_BASE_LO = 12'h010;
  localparam bit [11:0] REG_RING_BASE_HI = 12'h014;
  localparam bit [11:0] REG_RING_SIZE = 12'h018;
  localparam bit [11:0] REG_RING_HEAD = 12'h01C;
  localparam bit [11:0] REG_RING_TAIL = 12'h020;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h024;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h028;
  localparam bit [11:0] REG_ERR_CODE = 12'h02C;
  localparam bit [11:0] REG_ERR_INDEX = 12'h030;
  localparam bit [11:0] REG_ERR_ADDR_LO = 12'h034;
  localparam bit [11:0] REG_ERR_ADDR_HI = 12'h038;
  localparam bit [11:0] REG_IDLE_DELAY = 12'h03C;
  localparam bit [11:0] REG_CNT_CTRL = 12'h040;
  localparam bit [11:0] REG_CNT_BUSY = 12'h044;
  localparam bit [11:0] REG_CNT_STALL_BANK = 12'h048;
  localparam bit [11:0] REG_CNT_STALL_LOAD = 12'h04C;
  localparam bit [11:0] REG_CNT_STALL_DRAIN = 12'h050;
  localparam bit [11:0] REG_CNT_STALL_STORE = 12'h054;
  localparam bit [11:0] REG_CNT_ZERO_SKIP = 12'h058;
  localparam bit [11:0] REG_CNT_JOBS = 12'h05C;

  localparam bit [31:0] ID_VALUE = 32'h544D_5801;

  localparam bit [31:0] CTRL_ENABLE = 32'h1;
  localparam bit [31:0] CTRL_ABORT = 32'h2;
  localparam bit [31:0] CTRL_RESTART = 32'h4;

  localparam bit [31:0] STATUS_BUSY = 32'h1;
  localparam bit [31:0] STATUS_HALTED = 32'h2;
  localparam bit [31:0] STATUS_QUIESCED = 32'h4;
  localparam bit [31:0] STATUS_PENDING = 32'h8;
  localparam bit [31:0] STATUS_DRAINING = 32'h10;

  localparam bit [31:0] IRQ_DONE = 32'h1;
  localparam bit [31:0] IRQ_ERROR = 32'h2;
  localparam bit [31:0] IRQ_ABORT = 32'h4;

  localparam int ERR_NONE = 0;
  localparam int ERR_OPCODE = 1;
  localparam int ERR_FORMAT = 2;
  localparam int ERR_SHAPE = 3;
  localparam int ERR_RD_SLVERR = 4;
  localparam int ERR_RD_DECERR = 5;
  localparam int ERR_WR_SLVERR = 6;
  localparam int ERR_WR_DECERR = 7;
  localparam int ERR_ABORT = 8;

  localparam int OP_GEMM = 0;
  localparam int OP_CONV = 1;
  localparam int OP_FENCE = 4;

  localparam int FMT_INT8 = 0;
  localparam int FMT_E4M3 = 1;
  localparam int OUT_INT32 = 0;
  localparam int OUT_INT8 = 1;
  localparam int OUT_FP32 = 2;
  localparam int ACC_INT32 = 0;
  localparam int ACC_FP32 = 1;
  localparam int INIT_ZERO = 0;
  localparam int INIT_BIAS = 1;
  localparam int INIT_PRIOR = 2;
  localparam int ACT_NONE = 0;
  localparam int ACT_RELU = 1;
  localparam int ACT_CLAMP = 2;
  localparam int ACT_LEAKY = 3;

  localparam int DESC_BYTES = 64;
  localparam int PARAM_BYTES = 16;

  // Sparse memory image, one 64-byte line per entry
  class tmx_mem;
    line_t lines[line_index_t];

    // Lines never written read as a fixed hash of their index, so that the
    // design and the model agree on memory that nobody initialized.
    static function line_t background(line_index_t index);
      line_t value;
      bit [63:0] state;
      state = {30'h0, index} ^ 64'h9E37_79B9_7F4A_7C15;
      for (int w = 0; w < 8; w++) begin
        state = state * 64'h5851_F42D_4C95_7F2D + 64'h1405_7B7E_F767_814F;
        value[64*w+:64] = state ^ (state >> 29);
      end
      return value;
    endfunction

    function line_t read_line(line_index_t index);
      if (lines.exists(index)) return lines[index];
      return background(index);
    endfunction

    function void write_line(line_index_t index, line_t data, bit [63:0] strobe);
      line_t value;
      if (strobe == '1) begin
        lines[index] = data;
        return;
      end
      value = read_line(index);
      for (int b = 0; b < 64; b++) if (strobe[b]) value[8*b+:8] = data[8*b+:8];
      lines[index] = value;
    endfunction

    function byte unsigned read_byte(addr_t address);
      line_t value = read_line(address[39:6]);
      return value[8*address[5:0]+:8];
    endfunction

    function void write_byte(addr_t address, byte unsigned data);
      line_t value = read_line(address[39:6]);
      value[8*address[5:0]+:8] = data;
      lines[address[39:6]] = value;
    endfunction

    function bit [31:0] read_word(addr_t address);
      bit [31:0] value;
      for (int b = 0; b < 4; b++) value[8*b+:8] = read_byte(address + addr_t'(b));
      return value;
    endfunction

    function void write_word(addr_t address, bit [31:0] data);
      for (int b = 0; b < 4; b++) write_byte(address + addr_t'(b), data[8*b+:8]);
    endfunction

    // Byte runs go line by line
    function void read_bytes(addr_t address, int length, ref byte unsigned data[]);
      line_t value;
      line_index_t index;
      int done;
      data = new[length];
      done = 0;
      while (done < length) begin
        addr_t at = address + addr_t'(done);
        int offset = int'(at[5:0]);
        int count = 64 - offset;
        if (count > length - done) count = length - done;
        value = read_line(at[39:6]);
        for (int b = 0; b < count; b++) data[done+b] = value[8*(offset+b)+:8];
        done += count;
      end
    endfunction

    function void write_bytes(addr_t address, const ref byte unsigned data[]);
      line_t value;
      bit [63:0] strobe;
      int done;
      done = 0;
      while (done < data.size()) begin
        addr_t at = address + addr_t'(done);
        int offset = int'(at[5:0]);
        int count = 64 - offset;
        if (count > data.size() - done) count = data.size() - done;
        value  = '0;
        strobe = '0;
        for (int b = 0; b < count; b++) begin
          value[8*(offset+b)+:8] = data[done+b];
          strobe[offset+b] = 1'b1;
        end
        write_line(at[39:6], value, strobe);
        done += count;
      end
    endfunction

    function void copy_from(tmx_mem other);
      lines = other.lines;
    endfunction
  endclass

  // Decoded descriptor
  class tmx_desc;
    int unsigned index;
    addr_t address;
    int opcode;
    int fmt_a;
    int fmt_b;
    int fmt_d;
    int acc;
    int init;
    int act;
    bit irq;
    bit fence;
    bit b_kn;
    int unsigned m;
    int unsigned n;
    int unsigned k;
    int unsigned batch;
    addr_t a;
    addr_t b;
    addr_t d;
    addr_t p;
    addr_t c;
    longint unsigned a_stride;
    longint unsigned b_stride;
    longint unsigned d_stride;
    longint unsigned b_blk_stride;
    longint unsigned b_chunk_stride;
    longint unsigned c_stride;
    int clamp_lo;
    int clamp_hi;

    function int esize();
      return (fmt_d == OUT_INT32) ? 4 : 1;
    endfunction

    function string describe();
      return $sformatf(
          "idx %0d op %0d fmt %0d/%0d/%0d acc %0d init %0d act %0d irq %0b M %0d N %0d K %0d A %h/%0d B %h/%0d/%0d/%0d D %h/%0d P %h clamp %0d..%0d",
          index,
          opcode,
          fmt_a,
          fmt_b,
          fmt_d,
          acc,
          init,
          act,
          irq,
          m,
          n,
          k,
          a,
          a_stride,
          b,
          b_stride,
          b_blk_stride,
          b_chunk_stride,
          d,
          d_stride,
          p,
          clamp_lo,
          clamp_hi
      );
    endfunction
  endclass

  // Outcome of a run of the ring
  class tmx_ring_result;
    int unsigned head;
    int unsigned retired;
    bit irq_done;
    int err_code;
    int unsigned err_index;
    addr_t err_address;
  endclass

  class tmx_model;
    int lanes;
    int spm_kb;
    int blk;
    int chunk_bytes;
    int slices;

    tmx_mem image;

    // Bytes that may also hold their old value (interrupted jobs)
    byte unsigned loose[addr_t];

    // Vector dump for the Python cross-check
    int dump_fd;
    longint unsigned dump_limit;

    function new(int lanes_value, int spm_kb_value);
      lanes = lanes_value;
      spm_kb = spm_kb_value;
      blk = (spm_kb < 32) ? 32 : spm_kb;
      chunk_bytes = spm_kb * 1024 / (4 * blk);
      slices = chunk_bytes / 32;
      image = new();
      dump_fd = 0;
      dump_limit = 64'd4_000_000;
    endfunction

    function bit [31:0] config_value();
      return {4'($clog2(slices)), 4'($clog2(blk)), 16'(spm_kb), 8'(lanes)};
    endfunction

    // Descriptor decode
    function tmx_desc decode(addr_t address, int unsigned index);
      tmx_desc desc = new();
      bit [31:0] word[16];
      for (int w = 0; w < 16; w++) word[w] = image.read_word(address + addr_t'(4 * w));
      desc.index = index;
      desc.address = address;
      desc.opcode = int'(word[0][3:0]);
      desc.fmt_a = int'(word[0][11:8]);
      desc.fmt_b = int'(word[0][15:12]);
      desc.fmt_d = int'(word[0][19:16]);
      desc.acc = int'(word[0][21:20]);
      desc.init = int'(word[0][23:22]);
      desc.act = int'(word[0][26:24]);
      desc.irq = word[0][27];
      desc.fence = word[0][28];
      desc.b_kn = word[0][29];
      desc.m = word[1][15:0];
      desc.n = word[1][31:16];
      desc.k = word[2][23:0];
      desc.batch = word[2][31:24];
      desc.a = {word[7][7:0], word[3]};
      desc.b = {word[7][15:8], word[4]};
      desc.d = {word[7][23:16], word[5]};
      desc.p = {word[7][31:24], word[6]};
      desc.a_stride = word[8];
      desc.b_stride = word[9];
      desc.d_stride = word[10];
      desc.b_blk_stride = word[11];
      desc.b_chunk_stride = word[12];
      desc.c = {word[15][7:0], word[13]};
      desc.c_stride = word[14];
      desc.clamp_lo = int'($signed(word[15][15:8]));
      desc.clamp_hi = int'($signed(word[15][23:16]));
      return desc;
    endfunction

    // Rejection before any memory traffic
    function int check(tmx_desc desc);
      if (desc.opcode != OP_GEMM) return ERR_OPCODE;
      if (desc.fmt_a != FMT_INT8 || desc.fmt_b != FMT_INT8 || desc.acc != ACC_INT32)
        return ERR_FORMAT;
      if (desc.fmt_d != OUT_INT32 && desc.fmt_d != OUT_INT8) return ERR_FORMAT;
      if (desc.init != INIT_ZERO && desc.init != INIT_BIAS) return ERR_FORMAT;
      if (desc.act != ACT_NONE && desc.act != ACT_RELU && desc.act != ACT_CLAMP) return ERR_FORMAT;
      if (desc.b_kn) return ERR_FORMAT;
      if (desc.m == 0 || desc.n == 0 || desc.k == 0) return ERR_SHAPE;
      if (desc.d_stride < longint'(desc.n) * desc.esize()) return ERR_SHAPE;
      return ERR_NONE;
    endfunction

    function addr_t b_address(tmx_desc desc, int unsigned n, int unsigned k);
      return desc.b + addr_t'(longint'(n % blk) * desc.b_stride + longint'(n / blk) * desc.b_blk_stride
                     + longint'(k / chunk_bytes) * desc.b_chunk_stride + longint'(k % chunk_bytes));
    endfunction

    // INT8 requantization
    static function int requantize(int acc_value, int mult, int shift, int act, int clamp_lo,
                                   int clamp_hi);
      longint product;
      longint quotient;
      longint remainder;
      longint half;
      longint y;
      product = longint'(acc_value) * longint'(mult);
      if (shift == 0) begin
        y = product;
      end else begin
        quotient = product >>> shift;
        remainder = product - (quotient <<< shift);
        half = 64'sd1 <<< (shift - 1);
        if (remainder > half || (remainder == half && quotient[0])) quotient = quotient + 1;
        y = quotient;
      end
      if (act == ACT_RELU && y < 0) y = 0;
      if (act == ACT_CLAMP) begin
        if (y < clamp_lo) y = clamp_lo;
        if (y > clamp_hi) y = clamp_hi;
      end
      if (y > 127) y = 127;
      if (y < -128) y = -128;
      return int'(y);
    endfunction

    // One GEMM job into the expected image. With interrupted set, every
    // output byte may also keep its old value.
    function void execute(tmx_desc desc, bit interrupted);
      byte unsigned a_row[];
      byte unsigned b_run[];
      int a_values[];
      int b_values[];
      int sums[];
      int bias[];
      int mult[];
      int shift[];
      bit need_params;
      int unsigned m = desc.m;
      int unsigned n = desc.n;
      int unsigned k = desc.k;

      // Operands
      a_values = new[m * k];
      for (int unsigned row = 0; row < m; row++) begin
        image.read_bytes(desc.a + addr_t'(longint'(row) * desc.a_stride), int'(k), a_row);
        for (int unsigned col = 0; col < k; col++) a_values[row*k+col] = int'($signed(a_row[col]));
      end
      b_values = new[n * k];
      for (int unsigned col = 0; col < n; col++) begin
        for (int unsigned base = 0; base < k; base += chunk_bytes) begin
          int length = (k - base < chunk_bytes) ? int'(k - base) : chunk_bytes;
          image.read_bytes(b_address(desc, col, base), length, b_run);
          for (int i = 0; i < length; i++) b_values[col*k+base+i] = int'($signed(b_run[i]));
        end
      end

      // Parameters
      need_params = (desc.init == INIT_BIAS) || (desc.fmt_d != OUT_INT32);
      bias = new[n];
      mult = new[n];
      shift = new[n];
      for (int unsigned col = 0; col < n; col++) begin
        bias[col]  = 0;
        mult[col]  = 0;
        shift[col] = 0;
        if (need_params) begin
          addr_t record = desc.p + addr_t'(PARAM_BYTES * col);
          if (desc.init == INIT_BIAS) bias[col] = int'(image.read_word(record));
          mult[col]  = int'(image.read_word(record + 40'd8));
          shift[col] = int'(image.read_word(record + 40'd12) & 32'h3F);
        end
      end

      // Products, wrapping modulo 2^32
      sums = new[m * n];
      for (int unsigned row = 0; row < m; row++) begin
        for (int unsigned col = 0; col < n; col++) begin
          int total = 0;
          int a_base = int'(row * k);
          int b_base = int'(col * k);
          for (int unsigned i = 0; i < k; i++) total += a_values[a_base+i] * b_values[b_base+i];
          sums[row*n+col] = total;
        end
      end

      dump(desc, a_values, b_values, sums, bias, mult, shift);

      // Post and store
      for (int unsigned row = 0; row < m; row++) begin
        addr_t row_address = desc.d + addr_t'(longint'(row) * desc.d_stride);
        for (int unsigned col = 0; col < n; col++) begin
          int value = sums[row*n+col] + bias[col];
          if (desc.fmt_d == OUT_INT32) begin
            for (int b = 0; b < 4; b++)
            store(row_address + addr_t'(4 * col + b), value[8*b+:8], interrupted);
          end else begin
            int y = requantize(
                value, mult[col], shift[col], desc.act, desc.clamp_lo, desc.clamp_hi
            );
            store(row_address + addr_t'(col), y[7:0], interrupted);
          end
        end
      end
    endfunction

    function void store(addr_t address, byte unsigned value, bit interrupted);
      byte unsigned old = image.read_byte(address);
      if (interrupted) begin
        if (!loose.exists(address)) loose[address] = old;
      end else if (loose.exists(address)) begin
        loose.delete(address);
      end
      image.write_byte(address, value);
    endfunction

    // Every byte of an interrupted job's output may hold old or new data
    function void loosen(tmx_desc desc);
      execute(desc, 1'b1);
    endfunction

    function void dump(tmx_desc desc, const ref int a_values[], const ref int b_values[],
                       const ref int sums[], const ref int bias[], const ref int mult[],
                       const ref int shift[]);
      longint unsigned size;
      if (dump_fd == 0) return;
      size = longint'(desc.m) * desc.k + longint'(desc.k) * desc.n + longint'(desc.m) * desc.n;
      if (size > dump_limit) return;
      $fwrite(dump_fd, "job %0d %0d %0d %0d %0d %0d %0d %0d\n", desc.m, desc.n, desc.k, desc.fmt_d,
              desc.init, desc.act, desc.clamp_lo, desc.clamp_hi);
      for (int unsigned row = 0; row < desc.m; row++) begin
        for (int unsigned i = 0; i < desc.k; i++) $fwrite(dump_fd, "%0d ", a_values[row*desc.k+i]);
        $fwrite(dump_fd, "\n");
      end
      // B goes out K by N, the way MatMulInteger takes it
      for (int unsigned i = 0; i < desc.k; i++) begin
        for (int unsigned col = 0; col < desc.n; col++)
        $fwrite(dump_fd, "%0d ", b_values[col*desc.k+i]);
        $fwrite(dump_fd, "\n");
      end
      for (int unsigned col = 0; col < desc.n; col++)
      $fwrite(dump_fd, "%0d %0d %0d\n", bias[col], mult[col], shift[col]);
      for (int unsigned row = 0; row < desc.m; row++) begin
        for (int unsigned col = 0; col < desc.n; col++) begin
          int value = sums[row*desc.n+col] + bias[col];
          int y = value;
          if (desc.fmt_d == OUT_INT8)
            y = requantize(value, mult[col], shift[col], desc.act, desc.clamp_lo, desc.clamp_hi);
          $fwrite(dump_fd, "%0d %0d ", sums[row*desc.n+col], y);
        end
        $fwrite(dump_fd, "\n");
      end
    endfunction

    // Walk the ring from head to tail. Jobs before a rejected descriptor
    // retire, and the ring halts at it.
    function tmx_ring_result run(addr_t ring_base, int unsigned ring_size, int unsigned head,
                                 int unsigned tail);
      tmx_ring_result result = new();
      int unsigned index = head;
      result.head = head;
      result.retired = 0;
      result.irq_done = 1'b0;
      result.err_code = ERR_NONE;
      result.err_index = 0;
      result.err_address = '0;
      while (index != tail) begin
        addr_t address = ring_base + addr_t'(DESC_BYTES * index);
        tmx_desc desc = decode(address, index);
        int code = check(desc);
        if (code != ERR_NONE) begin
          result.err_code = code;
          result.err_index = index;
          result.err_address = address;
          break;
        end
        execute(desc, 1'b0);
        result.retired++;
        if (desc.irq) result.irq_done = 1'b1;
        index = (index + 1 == ring_size) ? 0 : index + 1;
        result.head = index;
      end
      return result;
    endfunction
  endclass

endpackage
