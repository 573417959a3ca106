// Random jobs through the reference model alone, for the Python cross-checks
module tmx_model_vectors;
  import tmx_model_pkg::*;

  // Operand pairs of the acceptance table
  localparam int PAIRS = 12;
  localparam int PAIR_A[PAIRS] = '{1, 1, 2, 2, 4, 4, 5, 3, 6, 7, 8, 0};
  localparam int PAIR_B[PAIRS] = '{1, 2, 1, 2, 4, 5, 5, 3, 6, 7, 8, 0};

  // Zeros, tiny values and plain random bits, and in some jobs specials. A
  // special in every dot product would leave few finite results to check.
  bit with_specials;

  function automatic bit [15:0] random_element(int fmt);
    int pick = $urandom_range(0, 999);
    bit [15:0] value = 16'($urandom);
    int width = tmx_model::operand_bits(fmt);
    if (with_specials && pick < 3) begin
      case (fmt)
        FMT_E4M3, FMT_MXE4M3: return 16'h7F;
        FMT_E5M2, FMT_MXE5M2: return value[0] ? 16'h7C : 16'hFC;
        FMT_FP16: return value[0] ? 16'h7C00 : 16'hFC00;
        FMT_BF16: return value[0] ? 16'h7F80 : 16'hFF81;
        default: ;
      endcase
    end
    pick = pick / 10;
    if (pick < 15) return 16'h0;
    if (pick < 30) begin
      case (width)
        8: return {8'h0, value[7], 3'h0, value[3:0]};
        16: return (fmt == FMT_FP16) ? {value[15], 5'h0, value[9:0]} : {value[15], 8'h0, value[6:0]};
        default: ;
      endcase
    end
    case (width)
      4: return {12'h0, value[3:0]};
      8: return {8'h0, value[7:0]};
      default: ;
    endcase

    // Keep 16-bit values mostly finite and BF16 within a few binades
    if (fmt == FMT_FP16 && value[14:10] == 5'h1F) value[14] = 1'b0;
    if (fmt == FMT_BF16) begin
      if (value[14:7] == 8'hFF) value[14] = 1'b0;
      if (pick < 80) value[14:7] = 8'($urandom_range(110, 145));
    end
    return value;
  endfunction

  function automatic void put_element(tmx_model model, addr_t address, int fmt, int unsigned k,
                                      bit [15:0] value);
    byte unsigned old;
    case (tmx_model::operand_bits(fmt))
      4: begin
        old = model.image.read_byte(address);
        model.image.write_byte(address, k[0] ? {value[3:0], old[3:0]} : {old[7:4], value[3:0]});
      end
      16: begin
        model.image.write_byte(address, value[7:0]);
        model.image.write_byte(address + 40'd1, value[15:8]);
      end
      default: model.image.write_byte(address, value[7:0]);
    endcase
  endfunction

  function automatic bit [31:0] random_fp32(int low, int high);
    return {1'($urandom_range(0, 1)), 8'($urandom_range(low, high)), 23'($urandom)};
  endfunction

  task automatic one_job(tmx_model model, int index);
    tmx_desc desc = new();
    int pair = $urandom_range(0, PAIRS - 1);
    addr_t base = 40'h20_0000_0000 + addr_t'(index) * 40'h100_0000;

    // Descriptor
    desc.opcode = OP_GEMM;
    desc.fmt_a = PAIR_A[pair];
    desc.fmt_b = PAIR_B[pair];
    desc.acc = (desc.fmt_a == FMT_INT8) ? ACC_INT32 : $urandom_range(ACC_FP32, ACC_FP16);
    desc.fmt_d = $urandom_range(OUT_FP32, OUT_MXFP4);
    desc.init = $urandom_range(INIT_ZERO, INIT_PRIOR);
    desc.act = $urandom_range(ACT_NONE, ACT_LEAKY);
    desc.m = $urandom_range(1, 6);
    desc.n = $urandom_range(1, 70);
    desc.k = $urandom_range(1, 300);
    desc.a = base;
    desc.a_stride = 1024;
    desc.b = base + 40'h10_0000;
    desc.b_stride = 1000;
    desc.b_blk_stride = longint'(model.blk) * 1000;
    desc.b_chunk_stride = model.chunk_bytes;
    desc.d = base + 40'h20_0000;
    desc.d_stride = 4 * desc.n + 3;
    desc.p = base + 40'h30_0040;
    desc.c = base + 40'h40_0000;
    desc.c_stride = 300;
    desc.has_ext = 1'b1;
    desc.sa = base + 40'h50_0000;
    desc.sa_stride = 20;
    desc.sb = base + 40'h60_0000;
    desc.sb_stride = 30;
    desc.sb_blk_stride = longint'(model.blk) * 30;
    desc.sb_chunk_stride = 9;
    desc.sd = base + 40'h70_0000;
    desc.sd_stride = 5;
    desc.clamp_lo_f = $urandom_range(0, 1) ? 32'hC000_0000 : random_fp32(120, 130);
    desc.clamp_hi_f = $urandom_range(0, 1) ? 32'h4080_0000 : 32'h7F80_0000;
    desc.leaky = $urandom_range(0, 1) ? 32'h3DCC_CCCD : random_fp32(100, 140);

    // Operands
    with_specials = $urandom_range(0, 3) == 0;
    for (int unsigned row = 0; row < desc.m; row++)
    for (int unsigned i = 0; i < desc.k; i++)
    put_element(model, desc.a + addr_t'(row * desc.a_stride +
                                        tmx_model::element_offset(desc.fmt_a, i)), desc.fmt_a, i,
                random_element(desc.fmt_a));
    for (int unsigned col = 0; col < desc.n; col++)
    for (int unsigned i = 0; i < desc.k; i++)
    put_element(model, model.b_address(desc, col, int'(tmx_model::element_offset(desc.fmt_b, i))),
                desc.fmt_b, i, random_element(desc.fmt_b));

    // Scales, with NaN and extreme bytes now and then
    for (int i = 0; i < 4096; i++) begin
      int pick = $urandom_range(0, 199);
      byte unsigned value = 8'($urandom_range(112, 142));
      if (pick == 0 && with_specials) value = 8'hFF;
      else if (pick < 4) value = 8'($urandom_range(0, 1) ? 0 : 254);
      model.image.write_byte(desc.sa + addr_t'(i), value);
      model.image.write_byte(desc.sb + addr_t'(i), 8'($urandom_range(115, 140)));
    end

    // Parameters and prior C
    for (int unsigned col = 0; col < desc.n; col++) begin
      addr_t record = desc.p + addr_t'(PARAM_BYTES * col);
      model.image.write_word(record, (desc.acc == ACC_INT32) ? 32'($urandom_range(0, 2000)) - 1000 :
                                 random_fp32(100, 150));
      case ($urandom_range(0, 9))
        0, 1: model.image.write_word(record + 40'd4, 32'h3F80_0000);
        2: model.image.write_word(record + 40'd4, $urandom_range(0, 1) ? 32'h8000_0000 : 32'h0);
        default: model.image.write_word(record + 40'd4, random_fp32(100, 150));
      endcase
    end
    for (int i = 0; i < 2048; i++) begin
      bit [31:0] word = (desc.acc == ACC_FP16) ?
          {16'($urandom) & 16'hBFFF, 16'($urandom) & 16'hBFFF} : random_fp32(100, 150);

      // Infinite and NaN start values now and then
      if (with_specials && $urandom_range(0, 99) < 2) begin
        bit [31:0] special = (desc.acc == ACC_FP16) ? 32'h7C00 : 32'h7F80_0000;
        if ($urandom_range(0, 1)) special = (desc.acc == ACC_FP16) ? 32'h7E01 : 32'hFFC0_0001;
        if ($urandom_range(0, 1)) special ^= (desc.acc == ACC_FP16) ? 32'h8000 : 32'h8000_0000;
        word = (desc.acc == ACC_FP16) ? {word[31:16], special[15:0]} : special;
      end
      model.image.write_word(desc.c + addr_t'(4 * i), word);
    end

    model.compute(desc, 0, 1'b0);
  endtask

  // Random bytes over a region, a line at a time
  function automatic void fill_random(tmx_model model, addr_t address, longint unsigned length);
    for (addr_t line = address >> 6; line <= (address + addr_t'(length)) >> 6; line++) begin
      line_t data;
      for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom;
      model.image.write_line(line[33:0], data, '1);
    end
  endfunction

  function automatic void fill_scales(tmx_model model, addr_t address, longint unsigned length);
    for (longint unsigned i = 0; i < length; i++) begin
      int pick = $urandom_range(0, 199);
      byte unsigned value = 8'($urandom_range(112, 142));
      if (pick == 0 && with_specials) value = 8'hFF;
      else if (pick < 4) value = 8'($urandom_range(0, 1) ? 0 : 254);
      model.image.write_byte(address + addr_t'(i), value);
    end
  endfunction

  // Bᵀ strides, plain (N rows of rowbytes) or packed (chunk tiles contiguous)
  function automatic void weight_layout(tmx_model model, tmx_desc desc, int unsigned k_bytes);
    longint unsigned chunks = (k_bytes + model.chunk_bytes - 1) / model.chunk_bytes;
    if ($urandom_range(0, 1)) begin
      desc.b_stride = k_bytes + $urandom_range(0, 40);
      desc.b_blk_stride = longint'(model.blk) * desc.b_stride;
      desc.b_chunk_stride = model.chunk_bytes;
    end else begin
      desc.b_stride = model.chunk_bytes;
      desc.b_chunk_stride = longint'(model.blk) * model.chunk_bytes;
      desc.b_blk_stride = chunks * desc.b_chunk_stride;
    end
  endfunction

  function automatic void random_post(tmx_desc desc, bit integer_output);
    if (integer_output) begin
      desc.fmt_d = $urandom_range(OUT_INT32, OUT_INT8);
      desc.act = $urandom_range(ACT_NONE, ACT_CLAMP);
      desc.clamp_lo = $urandom_range(0, 60) - 100;
      desc.clamp_hi = $urandom_range(0, 100);
    end else begin
      desc.fmt_d = $urandom_range(OUT_FP32, OUT_MXFP4);
      desc.act = $urandom_range(ACT_NONE, ACT_LEAKY);
      desc.clamp_lo_f = $urandom_range(0, 1) ? 32'hC000_0000 : random_fp32(120, 130);
      desc.clamp_hi_f = $urandom_range(0, 1) ? 32'h4080_0000 : 32'h7F80_0000;
      desc.leaky = $urandom_range(0, 1) ? 32'h3DCC_CCCD : random_fp32(100, 140);
    end
    desc.init = $urandom_range(INIT_ZERO, INIT_BIAS);
  endfunction

  function automatic void random_params(tmx_model model, tmx_desc desc);
    for (int unsigned col = 0; col < desc.n; col++) begin
      addr_t record = desc.p + addr_t'(PARAM_BYTES * col);
      if (desc.acc == ACC_INT32) begin
        model.image.write_word(record, 32'($urandom_range(0, 2000)) - 1000);
        model.image.write_word(record + 40'd8, 32'($urandom_range(1, 40000)) - 10000);
        model.image.write_word(record + 40'd12, 32'($urandom_range(0, 24)) | (32'($urandom) << 6));
      end else begin
        model.image.write_word(record, random_fp32(100, 150));
      end
      case ($urandom_range(0, 9))
        0, 1: model.image.write_word(record + 40'd4, 32'h3F80_0000);
        2: model.image.write_word(record + 40'd4, $urandom_range(0, 1) ? 32'h8000_0000 : 32'h0);
        default: model.image.write_word(record + 40'd4, random_fp32(100, 150));
      endcase
    end
  endfunction

  // Every byte of D and of the MX output scales, from the memory layouts
  function automatic int check_write_set(tmx_model model, tmx_desc desc, string what);
    bit expected[addr_t];
    int entries = (desc.opcode == OP_ATTN_QK || desc.opcode == OP_ATTN_PV) ? desc.batch : 1;
    longint unsigned scale_bytes = (desc.n + 31) / 32;
    longint unsigned row_bytes;
    bit mx_output = desc.fmt_d == OUT_MXE4M3 || desc.fmt_d == OUT_MXE5M2 || desc.fmt_d == OUT_MXFP4;
    int errors = 0;
    case (desc.fmt_d)
      OUT_INT32, OUT_FP32: row_bytes = 4 * longint'(desc.n);
      OUT_FP16, OUT_BF16: row_bytes = 2 * longint'(desc.n);
      OUT_MXFP4: row_bytes = (longint'(desc.n) + 1) / 2;
      default: row_bytes = desc.n;
    endcase
    for (int entry = 0; entry < entries; entry++) begin
      for (longint unsigned row = 0; row < desc.m; row++) begin
        addr_t row_address = desc.d + addr_t'(longint'(entry) * desc.d_batch_stride +
                                              row * desc.d_stride);
        addr_t scale_address = desc.sd + addr_t'(longint'(entry) * desc.sd_batch_stride +
                                                  row * desc.sd_stride);
        for (longint unsigned b = 0; b < row_bytes; b++) expected[row_address+addr_t'(b)] = 1'b1;
        if (mx_output)
          for (longint unsigned b = 0; b < scale_bytes; b++)
          expected[scale_address+addr_t'(b)] = 1'b1;
      end
    end
    foreach (expected[address])
    if (!model.stored.exists(address)) begin
      if (errors++ == 0) $display("%s: byte %h of the output not written", what, address);
    end
    foreach (model.stored[address])
    if (!expected.exists(address)) begin
      if (errors++ == 0) $display("%s: byte %h written outside the output", what, address);
    end
    return errors;
  endfunction

  function automatic int run_job(tmx_model model, tmx_desc desc, string what);
    int code = model.check(desc);
    if (code != ERR_NONE) begin
      $display("%s: rejected with code %0d (%s)", what, code, desc.describe());
      return 1;
    end
    model.stored.delete();
    model.execute(desc, 1'b0);
    return check_write_set(model, desc, what);
  endfunction

  // INT8 convolution with random geometry, for ConvInteger
  function automatic int int8_conv_job(tmx_model model, int index);
    tmx_desc desc = new();
    addr_t base = 40'h30_0000_0000 + addr_t'(index) * 40'h100_0000;
    desc.opcode = OP_CONV;
    desc.fmt_a = FMT_INT8;
    desc.fmt_b = FMT_INT8;
    desc.acc = ACC_INT32;
    random_post(desc, 1'b1);
    desc.batch = $urandom_range(1, 3);
    desc.c_in = $urandom_range(0, 3) == 0 ? $urandom_range(33, 80) : $urandom_range(1, 20);
    desc.c_out = $urandom_range(1, 40);
    desc.kernel_h = $urandom_range(1, 3);
    desc.kernel_w = $urandom_range(0, 4) == 0 ? $urandom_range(4, 7) : $urandom_range(1, 3);
    desc.stride_y = $urandom_range(1, 3);
    desc.stride_x = $urandom_range(1, 3);
    desc.dil_y = $urandom_range(1, 3);
    desc.dil_x = $urandom_range(1, 2);
    desc.pad_top = $urandom_range(0, 3);
    desc.pad_left = $urandom_range(0, 4) == 0 ? $urandom_range(4, 15) : $urandom_range(0, 2);
    desc.ih = $urandom_range(1, 12);
    desc.iw = $urandom_range(1, 12);
    desc.oh = $urandom_range(1, 7);
    desc.ow = $urandom_range(1, 7);

    // Now and then the largest kernel, stride and padding fields
    if ($urandom_range(0, 5) == 0) begin
      desc.c_in = $urandom_range(1, 8);
      desc.kernel_h = 15;
      desc.stride_y = $urandom_range(0, 1) ? 15 : 1;
      desc.stride_x = 15;
      desc.pad_top = 15;
      desc.ih = $urandom_range(10, 20);
    end
    desc.conv_shape();
    desc.a = base + addr_t'($urandom_range(0, 63));
    desc.a_stride = desc.iw * desc.c_in + $urandom_range(0, 50);
    desc.b = base + 40'h20_0000 + addr_t'($urandom_range(0, 63));
    weight_layout(model, desc, desc.k);
    desc.d = base + 40'h80_0000 + addr_t'($urandom_range(0, 63));
    desc.d_stride = desc.row_bytes() + $urandom_range(0, 9);
    desc.p = base + 40'hC0_0000;
    fill_random(model, desc.a, longint'(desc.batch) * desc.ih * desc.a_stride);
    fill_random(model, desc.b, 40'h20_0000);
    random_params(model, desc);
    return run_job(model, desc, $sformatf("int8 conv %0d", index));
  endfunction

  // INT8 GEMM with B stored K by N, and INT8 attention batches
  function automatic int int8_matrix_job(tmx_model model, int index);
    tmx_desc desc = new();
    addr_t base = 40'h40_0000_0000 + addr_t'(index) * 40'h100_0000;
    int pick = $urandom_range(0, 2);
    desc.opcode = (pick == 0) ? OP_GEMM : (pick == 1) ? OP_ATTN_QK : OP_ATTN_PV;
    desc.b_kn = (desc.opcode == OP_GEMM) ? 1'b1 : 1'($urandom_range(0, 1));
    desc.fmt_a = FMT_INT8;
    desc.fmt_b = FMT_INT8;
    desc.acc = ACC_INT32;
    random_post(desc, 1'b1);
    desc.batch = (desc.opcode == OP_GEMM) ? $urandom_range(0, 9) : $urandom_range(1, 4);
    desc.m = $urandom_range(1, 40);
    desc.n = $urandom_range(1, 40);
    desc.k = $urandom_range(0, 3) == 0 ? $urandom_range(100, 300) : $urandom_range(1, 70);
    desc.a = base + addr_t'($urandom_range(0, 63));
    desc.a_stride = desc.k + $urandom_range(0, 30);
    desc.b = base + 40'h20_0000 + addr_t'($urandom_range(0, 63));
    desc.b_stride = ((desc.opcode == OP_ATTN_QK) ? desc.k : desc.n) + $urandom_range(0, 30);
    desc.d = base + 40'h80_0000 + addr_t'($urandom_range(0, 63));
    desc.d_stride = desc.row_bytes() + $urandom_range(0, 9);
    desc.a_batch_stride = desc.m * desc.a_stride + $urandom_range(0, 100);
    desc.b_batch_stride = longint'(desc.b_stride) * ((desc.opcode == OP_ATTN_QK) ? desc.n : desc.k)
        + $urandom_range(0, 100);
    desc.d_batch_stride = desc.m * desc.d_stride + $urandom_range(0, 100);
    desc.p = base + 40'hC0_0000;
    fill_random(model, desc.a, 40'h20_0000);
    fill_random(model, desc.b, 40'h20_0000);
    random_params(model, desc);
    return run_job(model, desc, $sformatf("int8 matrix %0d", index));
  endfunction

  // Sparse value and index tensors, column-strided or packed by chunk tile
  function automatic void sparse_layout(tmx_model model, tmx_desc desc, addr_t base);
    longint unsigned chunks = (desc.k + model.chunk_bytes - 1) / model.chunk_bytes;
    longint unsigned value_bytes = 2 * ((desc.k + 3) / 4);
    longint unsigned index_bytes = (desc.k + 7) / 8;
    desc.has_ext = 1'b1;
    desc.b = base + 40'h20_0000 + addr_t'($urandom_range(0, 63));
    desc.sb = base + 40'h60_0000 + addr_t'($urandom_range(0, 63));
    if ($urandom_range(0, 1)) begin
      desc.b_stride = value_bytes + $urandom_range(0, 40);
      desc.b_blk_stride = longint'(model.blk) * desc.b_stride;
      desc.b_chunk_stride = model.chunk_bytes / 2;
      desc.sb_stride = index_bytes + $urandom_range(0, 20);
      desc.sb_blk_stride = longint'(model.blk) * desc.sb_stride;
      desc.sb_chunk_stride = model.chunk_bytes / 8;
    end else begin
      desc.b_stride = model.chunk_bytes / 2;
      desc.b_chunk_stride = longint'(model.blk) * desc.b_stride;
      desc.b_blk_stride = chunks * desc.b_chunk_stride;
      desc.sb_stride = model.chunk_bytes / 8;
      desc.sb_chunk_stride = longint'(model.blk) * desc.sb_stride;
      desc.sb_blk_stride = chunks * desc.sb_chunk_stride;
    end
    fill_random(model, desc.b, 40'h20_0000);
    fill_random(model, desc.sb, 40'h10_0000);
  endfunction

  // Sparse INT8 GEMM, for MatMulInteger on the decompressed B
  function automatic int sparse_gemm_job(tmx_model model, int index);
    tmx_desc desc = new();
    addr_t base = 40'h50_0000_0000 + addr_t'(index) * 40'h100_0000;
    desc.opcode = OP_GEMM;
    desc.sparse = 1'b1;
    desc.fmt_a = FMT_INT8;
    desc.fmt_b = FMT_INT8;
    desc.acc = ACC_INT32;
    random_post(desc, 1'b1);
    desc.m = $urandom_range(1, 40);
    desc.n = $urandom_range(1, 70);
    desc.k = $urandom_range(0, 3) == 0 ? $urandom_range(100, 600) : $urandom_range(1, 70);
    desc.a = base + addr_t'($urandom_range(0, 63));
    desc.a_stride = desc.k + $urandom_range(0, 30);
    desc.d = base + 40'h80_0000 + addr_t'($urandom_range(0, 63));
    desc.d_stride = desc.row_bytes() + $urandom_range(0, 9);
    desc.p = base + 40'hC0_0000;
    sparse_layout(model, desc, base);
    fill_random(model, desc.a, 40'h20_0000);
    random_params(model, desc);
    return run_job(model, desc, $sformatf("sparse int8 gemm %0d", index));
  endfunction

  // Sparse INT8 convolution, for ConvInteger on the decompressed weights
  function automatic int sparse_conv_job(tmx_model model, int index);
    tmx_desc desc = new();
    addr_t base = 40'h60_0000_0000 + addr_t'(index) * 40'h100_0000;
    desc.opcode = OP_CONV;
    desc.sparse = 1'b1;
    desc.fmt_a = FMT_INT8;
    desc.fmt_b = FMT_INT8;
    desc.acc = ACC_INT32;
    random_post(desc, 1'b1);
    desc.batch = $urandom_range(1, 2);
    desc.c_in = $urandom_range(0, 3) == 0 ? $urandom_range(33, 70) : $urandom_range(1, 20);
    desc.c_out = $urandom_range(1, 40);
    desc.kernel_h = $urandom_range(1, 3);
    desc.kernel_w = $urandom_range(1, 3);
    desc.stride_y = $urandom_range(1, 2);
    desc.stride_x = $urandom_range(1, 2);
    desc.dil_y = $urandom_range(1, 2);
    desc.dil_x = $urandom_range(1, 2);
    desc.pad_top = $urandom_range(0, 2);
    desc.pad_left = $urandom_range(0, 2);
    desc.ih = $urandom_range(1, 10);
    desc.iw = $urandom_range(1, 10);
    desc.oh = $urandom_range(1, 6);
    desc.ow = $urandom_range(1, 6);
    desc.conv_shape();
    desc.a = base + addr_t'($urandom_range(0, 63));
    desc.a_stride = desc.iw * desc.c_in + $urandom_range(0, 50);
    desc.d = base + 40'h80_0000 + addr_t'($urandom_range(0, 63));
    desc.d_stride = desc.row_bytes() + $urandom_range(0, 9);
    desc.p = base + 40'hC0_0000;
    sparse_layout(model, desc, base);
    fill_random(model, desc.a, longint'(desc.batch) * desc.ih * desc.a_stride);
    random_params(model, desc);
    return run_job(model, desc, $sformatf("sparse int8 conv %0d", index));
  endfunction

  // FP8 sparse GEMM against the dense GEMM on its decompressed B, both in the
  // model. The two must agree bit for bit when every group has two distinct
  // positions and A holds no infinity or NaN at a pruned position. A kept
  // value at or past K meets a zero of A in the sparse job but has no place
  // in the dense B, so those values are written as zeros here.
  function automatic int sparse_fp8_pair_job(tmx_model model, int index, ref int compared);
    tmx_desc desc = new();
    tmx_desc dense = new();
    addr_t base = 40'h70_0000_0000 + addr_t'(index) * 40'h100_0000;
    int unsigned groups;
    int unsigned value_tile = model.chunk_bytes / 2;
    int unsigned index_tile = model.chunk_bytes / 8;
    int errors = 0;
    bit [3:0] nibbles[];
    byte unsigned values[];
    desc.opcode = OP_GEMM;
    desc.sparse = 1'b1;
    desc.fmt_a = $urandom_range(FMT_E4M3, FMT_E5M2);
    desc.fmt_b = $urandom_range(FMT_E4M3, FMT_E5M2);
    desc.acc = $urandom_range(ACC_FP32, ACC_FP16);
    random_post(desc, 1'b0);
    desc.m = $urandom_range(1, 12);
    desc.n = $urandom_range(1, 40);
    desc.k = $urandom_range(0, 2) == 0 ? $urandom_range(65, 300) : $urandom_range(1, 64);
    groups = (desc.k + 3) / 4;
    desc.a = base + addr_t'($urandom_range(0, 63));
    desc.a_stride = desc.k + $urandom_range(0, 20);
    desc.d = base + 40'h80_0000 + addr_t'($urandom_range(0, 63));
    desc.d_stride = desc.row_bytes() + $urandom_range(0, 9);
    desc.p = base + 40'hC0_0040;
    random_ext(desc, base);
    sparse_layout(model, desc, base);
    for (int unsigned row = 0; row < desc.m; row++)
    for (int unsigned i = 0; i < desc.k; i++) begin
      bit [15:0] element = random_element(desc.fmt_a);
      tmx_elem_t elem = elem_decode(element, desc.fmt_a);
      // Specials of A stay rare, or hardly a job would keep them off the pruned positions
      if ((elem.kind == NUM_INF || elem.kind == NUM_NAN) && $urandom_range(0, 19) != 0) element = 16'h0;
      model.image.write_byte(desc.a + addr_t'(row * desc.a_stride + i), 8'(element));
    end
    random_params(model, desc);

    // Two distinct positions in every group, and the values as stored
    nibbles = new[desc.n * groups];
    values = new[desc.n * 2 * groups];
    for (int unsigned col = 0; col < desc.n; col++) begin
      addr_t value_base = desc.b + addr_t'(longint'(col % model.blk) * desc.b_stride +
                                           longint'(col / model.blk) * desc.b_blk_stride);
      addr_t index_base = desc.sb + addr_t'(longint'(col % model.blk) * desc.sb_stride +
                                            longint'(col / model.blk) * desc.sb_blk_stride);
      for (int unsigned q = 0; q < groups; q++) begin
        int first = $urandom_range(0, 3);
        int second = (first + 1 + $urandom_range(0, 2)) % 4;
        addr_t at = index_base + addr_t'(longint'((q / 2) / index_tile) * desc.sb_chunk_stride +
                                         (q / 2) % index_tile);
        byte unsigned old_byte = model.image.read_byte(at);
        nibbles[col*groups+q] = {2'(second), 2'(first)};
        if (q % 2 == 0) model.image.write_byte(at, {old_byte[7:4], 2'(second), 2'(first)});
        else model.image.write_byte(at, {2'(second), 2'(first), old_byte[3:0]});
        for (int slot = 0; slot < 2; slot++) begin
          int unsigned j = 2 * q + slot;
          addr_t value_at = value_base + addr_t'(longint'(j / value_tile) * desc.b_chunk_stride +
                                                 j % value_tile);
          if (4 * q + ((slot == 0) ? first : second) >= desc.k) model.image.write_byte(value_at, 8'h00);
          values[col*2*groups+j] = model.image.read_byte(value_at);
        end
      end
    end

    // A specials at pruned positions leave the two jobs apart
    for (int unsigned row = 0; row < desc.m; row++)
    for (int unsigned i = 0; i < desc.k; i++) begin
      tmx_elem_t elem = elem_decode(16'(model.image.read_byte(desc.a + addr_t'(row * desc.a_stride + i))),
                                    desc.fmt_a);
      if (elem.kind != NUM_INF && elem.kind != NUM_NAN) continue;
      for (int unsigned col = 0; col < desc.n; col++) begin
        bit [3:0] nibble = nibbles[col*groups+i/4];
        if (nibble[1:0] != i % 4 && nibble[3:2] != i % 4) return 0;
      end
    end

    // The dense job on the decompressed B, its own D
    dense.opcode = OP_GEMM;
    dense.fmt_a = desc.fmt_a;
    dense.fmt_b = desc.fmt_b;
    dense.fmt_d = desc.fmt_d;
    dense.acc = desc.acc;
    dense.init = desc.init;
    dense.act = desc.act;
    dense.m = desc.m;
    dense.n = desc.n;
    dense.k = desc.k;
    dense.a = desc.a;
    dense.a_stride = desc.a_stride;
    dense.p = desc.p;
    dense.has_ext = 1'b1;
    dense.clamp_lo_f = desc.clamp_lo_f;
    dense.clamp_hi_f = desc.clamp_hi_f;
    dense.leaky = desc.leaky;
    dense.b = base + 40'hA0_0000 + addr_t'($urandom_range(0, 63));
    dense.b_stride = desc.k + $urandom_range(0, 20);
    dense.b_blk_stride = longint'(model.blk) * dense.b_stride;
    dense.b_chunk_stride = model.chunk_bytes;
    dense.d = base + 40'hB0_0000 + addr_t'($urandom_range(0, 63));
    dense.d_stride = desc.d_stride;
    dense.sd = base + 40'hB8_0000 + addr_t'($urandom_range(0, 63));
    dense.sd_stride = desc.sd_stride;
    for (int unsigned col = 0; col < desc.n; col++) begin
      addr_t row_base = dense.b + addr_t'(longint'(col) * dense.b_stride);
      for (int unsigned i = 0; i < desc.k; i++) model.image.write_byte(row_base + addr_t'(i), 8'h00);
      for (int unsigned q = 0; q < groups; q++)
      for (int slot = 0; slot < 2; slot++) begin
        bit [3:0] nibble = nibbles[col*groups+q];
        int unsigned position = 4 * q + nibble[2*slot+:2];
        if (position < desc.k)
          model.image.write_byte(row_base + addr_t'(position), values[col*2*groups+2*q+slot]);
      end
    end

    errors += run_job(model, desc, $sformatf("sparse fp8 %0d", index));
    errors += run_job(model, dense, $sformatf("dense twin of sparse fp8 %0d", index));
    for (int unsigned row = 0; row < desc.m; row++) begin
      for (longint unsigned b = 0; b < desc.row_bytes(); b++) begin
        byte unsigned one = model.image.read_byte(desc.d + addr_t'(row * desc.d_stride + b));
        byte unsigned two = model.image.read_byte(dense.d + addr_t'(row * dense.d_stride + b));
        if (one == two) continue;
        $display("sparse fp8 %0d: D row %0d byte %0d sparse %02h dense %02h (%s)", index, row, b,
                 one, two, desc.describe());
        return errors + 1;
      end
      if (desc.mx_output())
        for (int unsigned b = 0; b < (desc.n + 31) / 32; b++) begin
          byte unsigned one = model.image.read_byte(desc.sd + addr_t'(row * desc.sd_stride + b));
          byte unsigned two = model.image.read_byte(dense.sd + addr_t'(row * dense.sd_stride + b));
          if (one == two) continue;
          $display("sparse fp8 %0d: D scale row %0d byte %0d sparse %02h dense %02h", index, row, b,
                   one, two);
          return errors + 1;
        end
    end
    compared++;
    return errors;
  endfunction

  function automatic void random_pair(tmx_desc desc);
    int pair = $urandom_range(0, PAIRS - 1);
    desc.fmt_a = PAIR_A[pair];
    desc.fmt_b = PAIR_B[pair];
    desc.acc = (desc.fmt_a == FMT_INT8) ? ACC_INT32 : $urandom_range(ACC_FP32, ACC_FP16);
  endfunction

  function automatic void random_ext(tmx_desc desc, addr_t base);
    desc.has_ext = 1'b1;
    desc.sa = base + 40'h50_0000 + addr_t'($urandom_range(0, 63));
    desc.sb = base + 40'h60_0000 + addr_t'($urandom_range(0, 63));
    desc.sd = base + 40'h70_0000 + addr_t'($urandom_range(0, 63));
    desc.sd_stride = (desc.n + 31) / 32 + $urandom_range(0, 5);
  endfunction

  // Floating-point and MX convolution, for the im2col and arithmetic checks
  function automatic int fp_conv_job(tmx_model model, int index);
    tmx_desc desc = new();
    addr_t base = 40'h50_0000_0000 + addr_t'(index) * 40'h100_0000;
    int unsigned blocks;
    int unsigned chunk_elements;
    desc.opcode = OP_CONV;
    random_pair(desc);
    random_post(desc, 1'b0);
    desc.batch = $urandom_range(1, 2);
    desc.c_in = $urandom_range(0, 2) == 0 ? $urandom_range(33, 50) : $urandom_range(1, 24);
    if (tmx_model::operand_bits(desc.fmt_a) == 4) desc.c_in = 2 * ((desc.c_in + 1) / 2);
    desc.c_out = $urandom_range(0, 3) == 0 ? $urandom_range(33, 40) : $urandom_range(1, 12);
    desc.kernel_h = $urandom_range(1, 3);
    desc.kernel_w = $urandom_range(1, 3);
    desc.stride_y = $urandom_range(1, 2);
    desc.stride_x = $urandom_range(1, 3);
    desc.dil_y = $urandom_range(1, 2);
    desc.dil_x = $urandom_range(1, 2);
    desc.pad_top = $urandom_range(0, 2);
    desc.pad_left = $urandom_range(0, 2);
    desc.ih = $urandom_range(1, 7);
    desc.iw = $urandom_range(1, 7);
    desc.oh = $urandom_range(1, 4);
    desc.ow = $urandom_range(1, 4);
    desc.conv_shape();
    blocks = desc.padded_channels() / 32;
    chunk_elements = model.chunk_elements(desc.fmt_b);
    desc.a = base + addr_t'($urandom_range(0, 63));
    desc.a_stride = tmx_model::element_offset(desc.fmt_a, desc.iw * desc.c_in) + $urandom_range(0, 20);
    desc.b = base + 40'h20_0000 + addr_t'($urandom_range(0, 63));
    weight_layout(model, desc, tmx_model::element_offset(desc.fmt_b, desc.k));
    desc.d = base + 40'h80_0000 + addr_t'($urandom_range(0, 63));
    desc.d_stride = desc.row_bytes() + $urandom_range(0, 9);
    desc.p = base + 40'hC0_0040;
    random_ext(desc, base);
    desc.sa_stride = desc.iw * blocks + $urandom_range(0, 7);
    desc.sb_stride = (desc.k + 31) / 32 + $urandom_range(0, 7);
    desc.sb_blk_stride = longint'(model.blk) * desc.sb_stride;
    desc.sb_chunk_stride = chunk_elements / 32;

    // Input pixels, weights with a zero channel tail, and scales
    with_specials = $urandom_range(0, 3) == 0;
    for (int unsigned image_row = 0; image_row < desc.batch * desc.ih; image_row++)
    for (int unsigned i = 0; i < desc.iw * desc.c_in; i++)
    put_element(model, desc.a + addr_t'(longint'(image_row) * desc.a_stride +
                                        tmx_model::element_offset(desc.fmt_a, i)), desc.fmt_a, i,
                random_element(desc.fmt_a));
    for (int unsigned col = 0; col < desc.n; col++)
    for (int unsigned i = 0; i < desc.k; i++)
    put_element(model, model.b_address(desc, col, int'(tmx_model::element_offset(desc.fmt_b, i))),
                desc.fmt_b, i, (i % desc.padded_channels() < desc.c_in) ?
                random_element(desc.fmt_b) : 16'h0);
    fill_scales(model, desc.sa, longint'(desc.batch) * desc.ih * desc.sa_stride);
    fill_scales(model, desc.sb, 2 * longint'(desc.sb_blk_stride));
    random_params(model, desc);
    return run_job(model, desc, $sformatf("fp conv %0d", index));
  endfunction

  // Floating-point and MX attention batches and transposed-B GEMMs. Operands
  // and scales are placed by the memory layouts and read back through the
  // model's accessors, which checks the batch strides and transposed reads.
  function automatic int fp_matrix_job(tmx_model model, int index);
    tmx_desc desc = new();
    addr_t base = 40'h60_0000_0000 + addr_t'(index) * 40'h100_0000;
    int pick = $urandom_range(0, 2);
    int entries;
    int errors = 0;
    bit b_rows_k;
    bit [15:0] a_values[];
    bit [15:0] b_values[];
    bit [7:0] a_scales[];
    bit [7:0] b_scales[];
    int unsigned groups;
    desc.opcode = (pick == 0) ? OP_GEMM : (pick == 1) ? OP_ATTN_QK : OP_ATTN_PV;
    desc.b_kn = (desc.opcode == OP_GEMM);
    b_rows_k = desc.opcode != OP_ATTN_QK;
    random_pair(desc);
    random_post(desc, 1'b0);
    desc.batch = (desc.opcode == OP_GEMM) ? $urandom_range(0, 9) : $urandom_range(1, 3);
    entries = (desc.opcode == OP_GEMM) ? 1 : desc.batch;
    desc.m = $urandom_range(1, 12);
    desc.n = $urandom_range(1, 40);
    desc.k = $urandom_range(0, 2) == 0 ? $urandom_range(65, 200) : $urandom_range(1, 64);
    groups = (desc.k + 31) / 32;
    desc.a = base + addr_t'($urandom_range(0, 63));
    desc.a_stride = tmx_model::element_offset(desc.fmt_a, desc.k + 1) + $urandom_range(0, 20);
    desc.b = base + 40'h20_0000 + addr_t'($urandom_range(0, 63));
    desc.b_stride = tmx_model::element_offset(desc.fmt_b, (b_rows_k ? desc.n : desc.k) + 1) +
        $urandom_range(0, 20);
    desc.d = base + 40'h80_0000 + addr_t'($urandom_range(0, 63));
    desc.d_stride = desc.row_bytes() + $urandom_range(0, 9);
    desc.p = base + 40'hC0_0040;
    random_ext(desc, base);
    desc.sa_stride = groups + $urandom_range(0, 7);
    desc.sb_stride = b_rows_k ? desc.n + $urandom_range(0, 7) : groups + $urandom_range(0, 7);
    desc.sb_blk_stride = longint'(model.blk) * desc.sb_stride;
    desc.sb_chunk_stride = model.chunk_elements(desc.fmt_b) / 32;
    if (desc.opcode != OP_GEMM) begin
      desc.a_batch_stride = desc.m * desc.a_stride + $urandom_range(0, 100);
      desc.b_batch_stride = desc.b_stride * (b_rows_k ? desc.k : desc.n) + $urandom_range(0, 100);
      desc.d_batch_stride = desc.m * desc.d_stride + $urandom_range(0, 100);
      desc.sa_batch_stride = desc.m * desc.sa_stride + $urandom_range(0, 50);
      desc.sb_batch_stride = 2 * longint'(desc.sb_blk_stride) + $urandom_range(0, 50);
      desc.sd_batch_stride = desc.m * desc.sd_stride + $urandom_range(0, 50);
    end

    // Place every element and scale at its address
    with_specials = $urandom_range(0, 3) == 0;
    a_values = new[entries * desc.m * desc.k];
    b_values = new[entries * desc.n * desc.k];
    a_scales = new[entries * desc.m * groups];
    b_scales = new[entries * desc.n * groups];
    for (int entry = 0; entry < entries; entry++) begin
      for (int unsigned row = 0; row < desc.m; row++) begin
        for (int unsigned i = 0; i < desc.k; i++) begin
          int at = (entry * desc.m + row) * desc.k + i;
          a_values[at] = random_element(desc.fmt_a);
          put_element(model, desc.a + addr_t'(entry * desc.a_batch_stride + row * desc.a_stride +
                                              tmx_model::element_offset(desc.fmt_a, i)),
                      desc.fmt_a, i, a_values[at]);
        end
        for (int unsigned g = 0; g < groups; g++) begin
          int at = (entry * desc.m + row) * groups + g;
          a_scales[at] = 8'($urandom_range(110, 145));
          model.image.write_byte(desc.sa + addr_t'(entry * desc.sa_batch_stride +
                                                   row * desc.sa_stride + g), a_scales[at]);
        end
      end
      for (int unsigned col = 0; col < desc.n; col++) begin
        for (int unsigned i = 0; i < desc.k; i++) begin
          int at = (entry * desc.n + col) * desc.k + i;
          b_values[at] = random_element(desc.fmt_b);
          if (b_rows_k)
            put_element(model, desc.b + addr_t'(entry * desc.b_batch_stride + i * desc.b_stride +
                                                tmx_model::element_offset(desc.fmt_b, col)),
                        desc.fmt_b, col, b_values[at]);
          else
            put_element(model, desc.b + addr_t'(entry * desc.b_batch_stride + col * desc.b_stride +
                                                tmx_model::element_offset(desc.fmt_b, i)),
                        desc.fmt_b, i, b_values[at]);
        end
        for (int unsigned g = 0; g < groups; g++) begin
          int at = (entry * desc.n + col) * groups + g;
          int unsigned k = 32 * g;
          int unsigned chunk = model.chunk_elements(desc.fmt_b);
          b_scales[at] = 8'($urandom_range(110, 145));
          if (b_rows_k)
            model.image.write_byte(desc.sb + addr_t'(entry * desc.sb_batch_stride +
                                                     g * desc.sb_stride + col), b_scales[at]);
          else
            model.image.write_byte(desc.sb + addr_t'(entry * desc.sb_batch_stride +
                                                     (col % model.blk) * desc.sb_stride +
                                                     (col / model.blk) * desc.sb_blk_stride +
                                                     (k / chunk) * desc.sb_chunk_stride +
                                                     (k % chunk) / 32), b_scales[at]);
        end
      end
    end

    // Read back through the model
    for (int entry = 0; entry < entries && errors == 0; entry++) begin
      for (int unsigned row = 0; row < desc.m; row++)
      for (int unsigned i = 0; i < desc.k; i++) begin
        bit [15:0] got = model.a_element(desc, entry, row, i);
        bit [7:0] scale_got = model.a_scale(desc, entry, row, i);
        bit [7:0] scale_want = tmx_model::mx_format(desc.fmt_a) ?
            a_scales[(entry*desc.m+row)*groups+i/32] : 8'd127;
        if (got != a_values[(entry*desc.m+row)*desc.k+i] || scale_got != scale_want) begin
          if (errors++ == 0)
            $display("fp matrix %0d: A[%0d][%0d][%0d] reads %h scale %h, placed %h scale %h", index,
                     entry, row, i, got, scale_got, a_values[(entry*desc.m+row)*desc.k+i],
                     scale_want);
        end
      end
      for (int unsigned col = 0; col < desc.n; col++)
      for (int unsigned i = 0; i < desc.k; i++) begin
        bit [15:0] got = model.b_element(desc, entry, col, i);
        bit [7:0] scale_got = model.b_scale(desc, entry, col, i);
        bit [7:0] scale_want = tmx_model::mx_format(desc.fmt_b) ?
            b_scales[(entry*desc.n+col)*groups+i/32] : 8'd127;
        if (got != b_values[(entry*desc.n+col)*desc.k+i] || scale_got != scale_want) begin
          if (errors++ == 0)
            $display("fp matrix %0d: B[%0d][k %0d][n %0d] reads %h scale %h, placed %h scale %h",
                     index, entry, i, col, got, scale_got, b_values[(entry*desc.n+col)*desc.k+i],
                     scale_want);
        end
      end
    end
    random_params(model, desc);
    return errors + run_job(model, desc, $sformatf("fp matrix %0d", index));
  endfunction

  // Hand-worked MXE4M3 convolution: a 3x3 image of ones over 48 channels,
  // A scales 2^1 on channels 0 to 31 and 2^3 on 32 to 47, unit weights and
  // one zero-padded pixel on every side. A tap inside the image adds
  // 32*2 + 16*8 = 192, so the corner, edge and centre outputs are 4, 6 and 9
  // taps of it.
  function automatic int conv_worked_example(tmx_model model);
    tmx_desc desc = new();
    addr_t base = 40'h70_0000_0000;
    int errors = 0;
    desc.opcode = OP_CONV;
    desc.fmt_a = FMT_MXE4M3;
    desc.fmt_b = FMT_MXE4M3;
    desc.fmt_d = OUT_FP32;
    desc.acc = ACC_FP32;
    desc.init = INIT_ZERO;
    desc.act = ACT_NONE;
    desc.batch = 1;
    desc.ih = 3;
    desc.iw = 3;
    desc.oh = 3;
    desc.ow = 3;
    desc.c_in = 48;
    desc.c_out = 1;
    desc.kernel_h = 3;
    desc.kernel_w = 3;
    desc.stride_y = 1;
    desc.stride_x = 1;
    desc.dil_y = 1;
    desc.dil_x = 1;
    desc.pad_top = 1;
    desc.pad_left = 1;
    desc.conv_shape();
    desc.a = base;
    desc.a_stride = 3 * 48;
    desc.b = base + 40'h1_0000;
    desc.b_stride = 640;
    desc.b_blk_stride = 640 * model.blk;
    desc.b_chunk_stride = model.chunk_bytes;
    desc.d = base + 40'h2_0000;
    desc.d_stride = 4;
    desc.p = base + 40'h3_0040;
    desc.has_ext = 1'b1;
    desc.sa = base + 40'h4_0000;
    desc.sa_stride = 6;
    desc.sb = base + 40'h5_0000;
    desc.sb_stride = 18;
    desc.sb_blk_stride = 18 * model.blk;
    desc.sb_chunk_stride = model.chunk_bytes / 32;
    desc.sd = base + 40'h6_0000;
    desc.sd_stride = 1;
    if (desc.k != 576) errors++;

    for (int i = 0; i < 9 * 48; i++) model.image.write_byte(desc.a + addr_t'(i), 8'h38);
    for (int pixel = 0; pixel < 9; pixel++) begin
      model.image.write_byte(desc.sa + addr_t'(2 * pixel), 8'd128);
      model.image.write_byte(desc.sa + addr_t'(2 * pixel + 1), 8'd130);
    end
    for (int k = 0; k < 576; k++)
    model.image.write_byte(model.b_address(desc, 0, k), (k % 64 < 48) ? 8'h38 : 8'h00);
    for (int i = 0; i < 18; i++) model.image.write_byte(desc.sb + addr_t'(i), 8'd127);
    model.image.write_word(desc.p + 40'd4, 32'h3F80_0000);

    errors += run_job(model, desc, "conv worked example");
    for (int row = 0; row < 9; row++) begin
      int taps = ((row / 3 == 1) ? 3 : 2) * ((row % 3 == 1) ? 3 : 2);
      bit [31:0] want = (taps == 4) ? 32'h4440_0000 : (taps == 6) ? 32'h4490_0000 :
          32'h44D8_0000;
      bit [31:0] got = model.image.read_word(desc.d + addr_t'(4 * row));
      if (got != want) begin
        $display("conv worked example: D[%0d] %h, worked value %h", row, got, want);
        errors++;
      end
    end
    return errors;
  endfunction

  // Reject codes of malformed descriptors, from the interface specification
  function automatic int expect_code(tmx_model model, tmx_desc desc, int want, string what);
    int got = model.check(desc);
    if (got == want) return 0;
    $display("reject table: %s gives code %0d, expected %0d", what, got, want);
    return 1;
  endfunction

  function automatic tmx_desc good_conv();
    tmx_desc desc = new();
    desc.opcode = OP_CONV;
    desc.fmt_a = FMT_INT8;
    desc.fmt_b = FMT_INT8;
    desc.fmt_d = OUT_INT32;
    desc.acc = ACC_INT32;
    desc.batch = 1;
    desc.ih = 4;
    desc.iw = 4;
    desc.oh = 4;
    desc.ow = 4;
    desc.c_in = 3;
    desc.c_out = 8;
    desc.kernel_h = 3;
    desc.kernel_w = 3;
    desc.stride_y = 1;
    desc.stride_x = 1;
    desc.dil_y = 1;
    desc.dil_x = 1;
    desc.d_stride = 32;
    desc.conv_shape();
    return desc;
  endfunction

  function automatic tmx_desc good_attention(int opcode);
    tmx_desc desc = new();
    desc.opcode = opcode;
    desc.fmt_a = FMT_E4M3;
    desc.fmt_b = FMT_E5M2;
    desc.fmt_d = OUT_FP16;
    desc.acc = ACC_FP32;
    desc.m = 5;
    desc.n = 7;
    desc.k = 9;
    desc.batch = 2;
    desc.d_stride = 14;
    return desc;
  endfunction

  function automatic int reject_table(tmx_model model);
    tmx_desc desc;
    int errors = 0;
    model.full_acceptance = 1'b1;

    desc = good_conv();
    errors += expect_code(model, desc, ERR_NONE, "conv");
    desc.opcode = 7;
    errors += expect_code(model, desc, ERR_OPCODE, "opcode 7");
    desc = good_conv();
    desc.init = INIT_PRIOR;
    errors += expect_code(model, desc, ERR_FORMAT, "conv with prior C");
    desc.stride_x = 0;
    errors += expect_code(model, desc, ERR_FORMAT, "conv with prior C and zero stride");
    for (int field = 0; field < 13; field++) begin
      desc = good_conv();
      case (field)
        0: desc.oh = 0;
        1: desc.ow = 0;
        2: desc.ih = 0;
        3: desc.iw = 0;
        4: desc.c_in = 0;
        5: desc.c_out = 0;
        6: desc.kernel_h = 0;
        7: desc.kernel_w = 0;
        8: desc.stride_y = 0;
        9: desc.stride_x = 0;
        10: desc.dil_y = 0;
        11: desc.dil_x = 0;
        default: desc.batch = 0;
      endcase
      desc.conv_shape();
      errors += expect_code(model, desc, ERR_SHAPE, $sformatf("conv with zero field %0d", field));
    end
    desc = good_conv();
    desc.d_stride = 31;
    errors += expect_code(model, desc, ERR_SHAPE, "conv with d_stride below C_out*esize");
    desc = good_conv();
    desc.fmt_a = FMT_FP4;
    desc.fmt_b = FMT_FP4;
    desc.acc = ACC_FP32;
    desc.fmt_d = OUT_FP32;
    errors += expect_code(model, desc, ERR_SHAPE, "FP4 conv with C_in 3");
    desc.c_in = 4;
    errors += expect_code(model, desc, ERR_NONE, "FP4 conv with C_in 4");
    desc.fmt_a = FMT_MXFP4;
    desc.fmt_b = FMT_MXFP4;
    desc.c_in = 33;
    errors += expect_code(model, desc, ERR_SHAPE, "MXFP4 conv with C_in 33");
    desc = good_conv();
    desc.batch = 255;
    desc.oh = 273;
    desc.ow = 241;
    desc.d_stride = 64;
    errors += expect_code(model, desc, ERR_NONE, "conv with batch*OH*OW = 2^24-1");
    desc.ow = 242;
    errors += expect_code(model, desc, ERR_SHAPE, "conv with batch*OH*OW = 2^24+254");
    desc.oh = 65535;
    desc.ow = 65535;
    errors += expect_code(model, desc, ERR_SHAPE, "conv with batch*OH*OW above 2^32");

    for (int opcode = OP_ATTN_QK; opcode <= OP_ATTN_PV; opcode++) begin
      desc = good_attention(opcode);
      errors += expect_code(model, desc, ERR_NONE, "attention");
      desc.b_kn = 1'b1;
      errors += expect_code(model, desc, ERR_NONE, "attention with b_kn");
      desc.batch = 0;
      errors += expect_code(model, desc, ERR_SHAPE, "attention with zero batch");
      desc = good_attention(opcode);
      desc.init = INIT_PRIOR;
      errors += expect_code(model, desc, ERR_FORMAT, "attention with prior C");
      desc = good_attention(opcode);
      desc.acc = ACC_INT32;
      errors += expect_code(model, desc, ERR_FORMAT, "FP8 attention with INT32 accumulation");
      desc = good_attention(opcode);
      desc.d_stride = 13;
      errors += expect_code(model, desc, ERR_SHAPE, "attention with short d_stride");
      desc = good_attention(opcode);
      desc.k = 0;
      errors += expect_code(model, desc, ERR_SHAPE, "attention with zero K");
    end

    // 2:4 sparse B: GEMM with Bᵀ and CONV, INT8 x INT8 and the FP8 pairs
    desc = good_conv();
    desc.sparse = 1'b1;
    errors += expect_code(model, desc, ERR_NONE, "sparse INT8 conv");
    desc.kernel_w = 0;
    desc.conv_shape();
    errors += expect_code(model, desc, ERR_SHAPE, "sparse conv with zero kernel width");
    for (int fmt_a = FMT_INT8; fmt_a <= FMT_BF16; fmt_a++) begin
      for (int fmt_b = FMT_INT8; fmt_b <= FMT_BF16; fmt_b++) begin
        bit fp8_pair = (fmt_a == FMT_E4M3 || fmt_a == FMT_E5M2) &&
            (fmt_b == FMT_E4M3 || fmt_b == FMT_E5M2);
        bit int8_pair = fmt_a == FMT_INT8 && fmt_b == FMT_INT8;
        desc = good_attention(OP_GEMM);
        desc.sparse = 1'b1;
        desc.fmt_a = fmt_a;
        desc.fmt_b = fmt_b;
        if (int8_pair) begin
          desc.acc = ACC_INT32;
          desc.fmt_d = OUT_INT8;
          desc.d_stride = 7;
        end
        errors += expect_code(model, desc, (fp8_pair || int8_pair) ? ERR_NONE : ERR_FORMAT,
                              $sformatf("sparse GEMM %0d x %0d", fmt_a, fmt_b));
      end
    end
    desc = good_attention(OP_GEMM);
    desc.sparse = 1'b1;
    desc.acc = ACC_FP16;
    desc.init = INIT_PRIOR;
    desc.act = ACT_LEAKY;
    desc.fmt_d = OUT_MXE4M3;
    errors += expect_code(model, desc, ERR_NONE, "sparse FP8 GEMM, FP16 prior C, MX output");
    desc.b_kn = 1'b1;
    errors += expect_code(model, desc, ERR_FORMAT, "sparse GEMM with b_kn");
    desc = good_attention(OP_GEMM);
    desc.sparse = 1'b1;
    desc.k = 0;
    errors += expect_code(model, desc, ERR_SHAPE, "sparse GEMM with zero K");
    for (int opcode = OP_ATTN_QK; opcode <= OP_ATTN_PV; opcode++) begin
      desc = good_attention(opcode);
      desc.sparse = 1'b1;
      errors += expect_code(model, desc, ERR_FORMAT, "sparse attention");
    end
    desc = new();
    desc.opcode = OP_FENCE;
    desc.sparse = 1'b1;
    errors += expect_code(model, desc, ERR_NONE, "FENCE with the sparse bit");
    model.full_acceptance = 1'b0;
    model.release_sparse = 1'b0;
    desc = good_conv();
    desc.sparse = 1'b1;
    errors += expect_code(model, desc, ERR_FORMAT, "sparse conv without sparse in the release");
    model.release_sparse = 1'b1;
    errors += expect_code(model, desc, ERR_NONE, "sparse conv in the release");
`ifdef TMX_SPARSE_REJECT
    model.release_sparse = 1'b0;
`endif
    model.full_acceptance = 1'b1;

    desc = good_attention(OP_GEMM);
    desc.b_kn = 1'b1;
    errors += expect_code(model, desc, ERR_NONE, "GEMM with b_kn");
    for (int opcode = OP_SEM_WAIT; opcode <= OP_SEM_SIGNAL; opcode++) begin
      desc = new();
      desc.opcode = opcode;
      desc.fmt_a = 15;
      desc.acc = 3;
      desc.sem_address = 40'h12_3456_7804;
      errors += expect_code(model, desc, ERR_NONE, "semaphore with bad format fields");
      desc.sem_address = 40'h12_3456_7806;
      errors += expect_code(model, desc, ERR_SHAPE, "semaphore at a misaligned address");
    end

    // This release, which runs every job of the specification
    model.full_acceptance = 1'b0;
    desc = good_conv();
    errors += expect_code(model, desc, ERR_NONE, "INT8 conv in this release");
    desc.init = INIT_PRIOR;
    errors += expect_code(model, desc, ERR_FORMAT, "conv with prior C in this release");
    desc = good_conv();
    desc.fmt_a = FMT_MXE4M3;
    desc.fmt_b = FMT_MXE5M2;
    desc.acc = ACC_FP32;
    desc.fmt_d = OUT_FP32;
    errors += expect_code(model, desc, ERR_NONE, "MX conv in this release");
    desc.stride_y = 0;
    errors += expect_code(model, desc, ERR_SHAPE, "MX conv with zero stride in this release");
    desc = good_attention(OP_ATTN_PV);
    desc.fmt_a = FMT_MXE4M3;
    desc.fmt_b = FMT_MXE4M3;
    desc.k = 0;
    errors += expect_code(model, desc, ERR_SHAPE, "MX ATTN_PV with zero K in this release");
    desc = good_attention(OP_ATTN_PV);
    errors += expect_code(model, desc, ERR_NONE, "FP8 ATTN_PV in this release");
    desc.fmt_a = FMT_MXE4M3;
    desc.fmt_b = FMT_MXE4M3;
    errors += expect_code(model, desc, ERR_NONE, "MX ATTN_PV in this release");
    desc = good_attention(OP_ATTN_QK);
    desc.fmt_a = FMT_MXE4M3;
    desc.fmt_b = FMT_MXE4M3;
    errors += expect_code(model, desc, ERR_NONE, "MX ATTN_QK in this release");
    desc.init = INIT_PRIOR;
    errors += expect_code(model, desc, ERR_FORMAT, "ATTN_QK with prior C in this release");
    desc = good_attention(OP_GEMM);
    desc.b_kn = 1'b1;
    errors += expect_code(model, desc, ERR_NONE, "FP8 GEMM with b_kn in this release");
    desc.fmt_a = FMT_MXFP4;
    desc.fmt_b = FMT_MXFP4;
    errors += expect_code(model, desc, ERR_NONE, "MXFP4 GEMM with b_kn in this release");
    desc.b_kn = 1'b0;
    errors += expect_code(model, desc, ERR_NONE, "MXFP4 GEMM without b_kn in this release");
    desc = new();
    desc.opcode = OP_SEM_SIGNAL;
    errors += expect_code(model, desc, ERR_NONE, "SEM_SIGNAL in this release");
    desc.sem_address = 40'h2;
    errors += expect_code(model, desc, ERR_SHAPE, "misaligned SEM_SIGNAL in this release");
    desc.opcode = OP_FENCE;
    errors += expect_code(model, desc, ERR_NONE, "FENCE in this release");
    desc.opcode = OP_SEM_WAIT;
    desc.sem_address = 40'h1;
    errors += expect_code(model, desc, ERR_SHAPE, "misaligned SEM_WAIT in this release");
    desc.opcode = 9;
    errors += expect_code(model, desc, ERR_OPCODE, "opcode 9 in this release");
    model.full_acceptance = 1'b1;
    return errors;
  endfunction

  // Descriptor words of the interface specification through decode()
  function automatic int decode_table(tmx_model model);
    addr_t at = 40'h72_0000_0000;
    addr_t params = 40'h72_0001_0040;
    bit [31:0] words[16];
    tmx_desc desc;
    int errors = 0;

    // CONV, with an MX operand so that the extension record is read
    words = '{32'h0000_4401, 32'h0007_0005, 32'h000B_0009, 32'h1000_0001, 32'h2000_0002,
              32'h3000_0003, params[31:0], 32'h7204_0302, 32'd300, 32'd64, 32'd80, 32'd2048,
              32'd4096, 32'h0018_0028, 32'h2143_2132, 32'h007F_8003};
    for (int w = 0; w < 16; w++) model.image.write_word(at + addr_t'(4 * w), words[w]);
    for (int w = 0; w < 16; w++)
    model.image.write_word(params - 40'd64 + addr_t'(4 * w), 32'h100 + 32'(w));
    desc = model.decode(at, 3);
    if (desc.opcode != OP_CONV || desc.fmt_a != FMT_MXE4M3 || desc.fmt_b != FMT_MXE4M3 ||
        desc.oh != 5 || desc.ow != 7 || desc.ih != 9 || desc.iw != 11 || desc.c_in != 40 ||
        desc.c_out != 24 || desc.kernel_h != 2 || desc.kernel_w != 3 || desc.stride_y != 1 ||
        desc.stride_x != 2 || desc.dil_y != 3 || desc.dil_x != 4 || desc.pad_top != 1 ||
        desc.pad_left != 2 || desc.batch != 3 || desc.clamp_lo != -128 || desc.clamp_hi != 127 ||
        desc.a != 40'h02_1000_0001 || desc.b != 40'h03_2000_0002 || desc.d != 40'h04_3000_0003 ||
        desc.p != params || desc.a_stride != 300 || desc.b_stride != 64 || desc.d_stride != 80 ||
        desc.b_blk_stride != 2048 || desc.b_chunk_stride != 4096 || desc.m != 105 ||
        desc.n != 24 || desc.k != 384 || desc.sa != 40'h03_0000_0100 || desc.sa_stride != 32'h104)
    begin
      $display("decode table: CONV decodes as %s", desc.describe());
      errors++;
    end

    // ATTN_PV with the attention batch strides
    words = '{32'h0012_1103, 32'h0021_0013, 32'h0400_0045, 32'h1000_0001, 32'h2000_0002,
              32'h3000_0003, params[31:0], 32'h7204_0302, 32'd100, 32'd200, 32'd300, 32'd5000,
              32'd6000, 32'd7000, 32'h0, 32'h0040_F000};
    for (int w = 0; w < 16; w++) model.image.write_word(at + addr_t'(4 * w), words[w]);
    desc = model.decode(at, 4);
    if (desc.opcode != OP_ATTN_PV || desc.m != 19 || desc.n != 33 || desc.k != 69 ||
        desc.batch != 4 || desc.a_stride != 100 || desc.b_stride != 200 || desc.d_stride != 300 ||
        desc.a_batch_stride != 5000 || desc.b_batch_stride != 6000 ||
        desc.d_batch_stride != 7000 || desc.sa_batch_stride != 32'h10C ||
        desc.sb_batch_stride != 32'h10D || desc.sd_batch_stride != 32'h10E ||
        desc.clamp_lo != -16 || desc.clamp_hi != 64) begin
      $display("decode table: ATTN_PV decodes as %s", desc.describe());
      errors++;
    end

    // SEM_SIGNAL
    words = '{32'h0000_0006, 32'hCAFE_F00D, 32'h0, 32'h1234_5678, 32'h0, 32'h0, 32'h0, 32'h0000_009A,
              32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0};
    for (int w = 0; w < 16; w++) model.image.write_word(at + addr_t'(4 * w), words[w]);
    desc = model.decode(at, 5);
    if (desc.opcode != OP_SEM_SIGNAL || desc.sem_value != 32'hCAFE_F00D ||
        desc.sem_address != 40'h9A_1234_5678) begin
      $display("decode table: SEM_SIGNAL decodes as %s", desc.describe());
      errors++;
    end
    return errors;
  endfunction

  // SEM_SIGNAL writes its four bytes and nothing else
  function automatic int sem_signal_write(tmx_model model);
    tmx_desc desc = new();
    int errors = 0;
    desc.opcode = OP_SEM_SIGNAL;
    desc.sem_value = 32'hA5C3_0F71;
    desc.sem_address = 40'h71_0000_0104;
    model.stored.delete();
    model.execute(desc, 1'b0);
    if (model.image.read_word(desc.sem_address) != desc.sem_value || model.stored.size() != 4)
      errors++;
    for (int b = 0; b < 4; b++) if (!model.stored.exists(desc.sem_address + addr_t'(b))) errors++;
    if (errors != 0) $display("SEM_SIGNAL: write set or value wrong");
    return errors;
  endfunction

  initial begin
    tmx_model model;
    tmx_load_check_pkg::tmx_load_check_base load_check;
    tmx_load_check_pkg::tmx_load_check #(2, 16) layout_check;
    tmx_load_check_pkg::tmx_load_check #(8, 128) ship_check;
    int load_jobs = 40;
    int lanes = 2;
    int spm_kb = 16;
    int jobs = 40;
    int int8_jobs = 20;
    int conv_jobs = 8;
    int seed = 1;
    int errors = 0;
    string path = "model.fpvec";
    string int8_path = "model.vectors";
    string sparse_path = "model.spvec";
    int sparse_jobs = 12;
    void'($value$plusargs("JOBS=%d", jobs));
    void'($value$plusargs("INT8JOBS=%d", int8_jobs));
    void'($value$plusargs("CONVJOBS=%d", conv_jobs));
    void'($value$plusargs("SPARSEJOBS=%d", sparse_jobs));
    void'($value$plusargs("SPVECTORS=%s", sparse_path));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("FPVECTORS=%s", path));
    void'($value$plusargs("VECTORS=%s", int8_path));
    void'($value$plusargs("LANES=%d", lanes));
    void'($value$plusargs("SPM_KB=%d", spm_kb));
    void'($value$plusargs("LOADJOBS=%d", load_jobs));
    void'($urandom(seed));
    model = new(lanes, spm_kb);
    $display("model of the %0d-lane build with %0d KB, block %0d, chunk %0d bytes", lanes, spm_kb,
             model.blk, model.chunk_bytes);
    if (tmx_model_selfcheck() != 0) $fatal(1, "model self-check failed");
    model.full_acceptance = 1'b1;
    model.track_stores = 1'b1;

    errors += reject_table(model);
    errors += sem_signal_write(model);
    errors += decode_table(model);
    errors += conv_worked_example(model);
    $display("reject table, SEM_SIGNAL, decode table and worked convolution: %0d errors", errors);

    // DMA load commands against the operand accessors
    if (lanes == 2 && spm_kb == 16) begin
      layout_check = new;
      load_check = layout_check;
    end else if (lanes == 8 && spm_kb == 128) begin
      ship_check = new;
      load_check = ship_check;
    end else begin
      $fatal(1, "no load model for %0d lanes and %0d KB", lanes, spm_kb);
    end
    errors += load_check.run(model, load_jobs);

    model.fp_dump_fd = $fopen(path, "w");
    for (int job = 0; job < jobs; job++) one_job(model, job);
    for (int job = 0; job < conv_jobs; job++) begin
      errors += fp_conv_job(model, job);
      errors += fp_matrix_job(model, job);
    end
    $fclose(model.fp_dump_fd);
    model.fp_dump_fd = 0;
    $display("%0d GEMMs, %0d convolutions and %0d matrix jobs written to %s", jobs, conv_jobs,
             conv_jobs, path);

    model.dump_fd = $fopen(int8_path, "w");
    for (int job = 0; job < int8_jobs; job++) begin
      errors += int8_conv_job(model, job);
      errors += int8_matrix_job(model, job);
    end
    $fclose(model.dump_fd);
    $display("%0d convolutions and %0d matrix jobs written to %s", int8_jobs, int8_jobs, int8_path);

    model.dump_fd = 0;
    model.sparse_dump_fd = $fopen(sparse_path, "w");
    for (int job = 0; job < sparse_jobs; job++) begin
      errors += sparse_gemm_job(model, job);
      errors += sparse_conv_job(model, job);
    end
    $fclose(model.sparse_dump_fd);
    model.sparse_dump_fd = 0;
    $display("%0d sparse GEMMs and %0d sparse convolutions written to %s", sparse_jobs, sparse_jobs,
             sparse_path);
    begin
      int compared = 0;
      for (int job = 0; job < 4 * sparse_jobs; job++)
        errors += sparse_fp8_pair_job(model, job, compared);
      $display("%0d of %0d FP8 sparse GEMMs matched their dense twins", compared, 4 * sparse_jobs);
      if (compared == 0) begin
        $display("no FP8 sparse GEMM could be compared with a dense twin");
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end
endmodule
