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
    for (int i = 0; i < 2048; i++)
    model.image.write_word(desc.c + addr_t'(4 * i), (desc.acc == ACC_FP16) ?
                               {16'($urandom) & 16'hBFFF, 16'($urandom) & 16'hBFFF} :
                               random_fp32(100, 150));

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

  function automatic void random_post(tmx_model model, tmx_desc desc, bit integer_output);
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
    int errors = 0;
    for (int entry = 0; entry < entries; entry++) begin
      for (longint unsigned row = 0; row < desc.m; row++) begin
        addr_t row_address = desc.d + addr_t'(longint'(entry) * desc.d_batch_stride +
                                              row * desc.d_stride);
        addr_t scale_address = desc.sd + addr_t'(longint'(entry) * desc.sd_batch_stride +
                                                  row * desc.sd_stride);
        for (longint unsigned b = 0; b < desc.row_bytes(); b++)
        expected[row_address+addr_t'(b)] = 1'b1;
        if (desc.mx_output())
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
    random_post(model, desc, 1'b1);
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
    random_post(model, desc, 1'b1);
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

  initial begin
    tmx_model model = new(2, 16);
    int jobs = 40;
    int int8_jobs = 20;
    int seed = 1;
    int errors = 0;
    string path = "model.fpvec";
    string int8_path = "model.vectors";
    void'($value$plusargs("JOBS=%d", jobs));
    void'($value$plusargs("INT8JOBS=%d", int8_jobs));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("FPVECTORS=%s", path));
    void'($value$plusargs("VECTORS=%s", int8_path));
    void'($urandom(seed));
    if (tmx_model_selfcheck() != 0) $fatal(1, "model self-check failed");
    model.full_acceptance = 1'b1;
    model.track_stores = 1'b1;

    model.fp_dump_fd = $fopen(path, "w");
    for (int job = 0; job < jobs; job++) one_job(model, job);
    $fclose(model.fp_dump_fd);
    model.fp_dump_fd = 0;
    $display("%0d floating-point jobs written to %s", jobs, path);

    model.dump_fd = $fopen(int8_path, "w");
    for (int job = 0; job < int8_jobs; job++) begin
      errors += int8_conv_job(model, job);
      errors += int8_matrix_job(model, job);
    end
    $fclose(model.dump_fd);
    $display("%0d convolutions and %0d matrix jobs written to %s", int8_jobs, int8_jobs, int8_path);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end
endmodule
