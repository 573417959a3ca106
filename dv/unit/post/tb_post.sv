// Post-processor unit testbench, expected values from the reference model
// Testbench arithmetic mixes int with bus widths on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_post;

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  import tmx_model_pkg::tmx_post_element;
  import tmx_model_pkg::tmx_post_activate;
  import tmx_model_pkg::tmx_post_mx_block;

  localparam integer SEG = 2 * LANES;
  localparam integer COUNT_W = $clog2(SEG + 1);
  localparam bit [31:0] ONE = 32'h3F80_0000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  logic flush;
  logic sleep;

  always #1 clk = ~clk;

  // Inputs
  logic blk_valid;
  logic blk_par;
  logic [PJOB_W-1:0] blk_info;
  logic prm_valid;
  logic prm_par;
  logic [BLK_W-1:0] prm_col;
  logic [PARAM_W-1:0] prm_data;
  logic drn_valid;
  logic [SEG*32-1:0] drn_data;
  logic [BLK_W-1:0] drn_col;
  logic [COUNT_W-1:0] drn_count;
  logic drn_rowend;
  logic drn_blkend;
  logic drn_par;
  logic out_ready;
  logic sout_ready;

  // Outputs
  wire drn_ready;
  wire out_valid;
  wire [AXI_DW-1:0] out_data;
  wire [6:0] out_bytes;
  wire out_last;
  wire sout_valid;
  wire [SOUT_W-1:0] sout_data;
  wire [SOUT_CNT_W-1:0] sout_count;
  wire prm_free_valid;
  wire prm_free_par;
  wire stall_store;

  tmx_post #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_post (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .sleep           (sleep),
      .s_blk_valid     (blk_valid),
      .s_blk_par       (blk_par),
      .s_blk_info      (blk_info),
      .s_prm_valid     (prm_valid),
      .s_prm_par       (prm_par),
      .s_prm_col       (prm_col),
      .s_prm_data      (prm_data),
      .s_drn_valid     (drn_valid),
      .s_drn_ready     (drn_ready),
      .s_drn_data      (drn_data),
      .s_drn_col       (drn_col),
      .s_drn_count     (drn_count),
      .s_drn_rowend    (drn_rowend),
      .s_drn_blkend    (drn_blkend),
      .s_drn_par       (drn_par),
      .m_out_valid     (out_valid),
      .m_out_ready     (out_ready),
      .m_out_data      (out_data),
      .m_out_bytes     (out_bytes),
      .m_out_last      (out_last),
      .m_sout_valid    (sout_valid),
      .m_sout_ready    (sout_ready),
      .m_sout_data     (sout_data),
      .m_sout_count    (sout_count),
      .m_prm_free_valid(prm_free_valid),
      .m_prm_free_par  (prm_free_par),
      .stall_store     (stall_store)
  );

  // One block of work with its expected output
  class block_c;
    int fmt;
    int acc;
    int act;
    bit [7:0] clamp_lo;
    bit [7:0] clamp_hi;
    bit [31:0] lo_f;
    bit [31:0] hi_f;
    bit [31:0] leaky;
    int rows;
    int cols;
    longint drive_cycles;
    bit [31:0] value[][];
    bit [31:0] scale[BLK];
    bit [31:0] mult[BLK];
    bit [5:0] shift[BLK];
    byte unsigned row_bytes[][];
    byte unsigned scales[][];

    function new(int fmt_d, int acc_mode, int act_kind, int nrows, int ncols);
      fmt = fmt_d;
      acc = acc_mode;
      act = act_kind;
      rows = nrows;
      cols = ncols;
      clamp_lo = 8'h80;
      clamp_hi = 8'h7F;
      lo_f = 32'hFF80_0000;
      hi_f = 32'h7F80_0000;
      leaky = 32'h3DCC_CCCD;
      value = new[rows];
      foreach (value[r]) begin
        value[r] = new[BLK];
        foreach (value[r][c]) value[r][c] = 32'h0;
      end
      foreach (scale[c]) begin
        scale[c] = ONE;
        mult[c] = 32'h4000_0000;
        shift[c] = 6'd31;
      end
    endfunction

    function bit is_mx();
      return fmt == OUT_MXE4M3 || fmt == OUT_MXE5M2 || fmt == OUT_MXFP4;
    endfunction

    function int row_length();
      case (fmt)
        OUT_INT32, OUT_FP32: return 4 * cols;
        OUT_FP16, OUT_BF16: return 2 * cols;
        OUT_MXFP4: return (cols + 1) / 2;
        default: return cols;
      endcase
    endfunction

    // Expected bytes and scale records from the reference model
    function void expect_all();
      row_bytes = new[rows];
      scales = new[rows];
      for (int r = 0; r < rows; r++) begin
        row_bytes[r] = new[row_length()];
        foreach (row_bytes[r][i]) row_bytes[r][i] = 8'h00;
        if (is_mx()) begin
          int blocks = (cols + 31) / 32;
          scales[r] = new[blocks];
          for (int q = 0; q < blocks; q++) begin
            int n = (cols - 32 * q < 32) ? cols - 32 * q : 32;
            bit [31:0] y[] = new[n];
            bit [7:0] elems[];
            bit [7:0] scale_byte;
            for (int i = 0; i < n; i++) begin
              int c = 32 * q + i;
              y[i] = tmx_post_activate(acc, act, value[r][c], scale[c], lo_f, hi_f, leaky);
            end
            tmx_post_mx_block(fmt, y, scale_byte, elems);
            scales[r][q] = scale_byte;
            for (int i = 0; i < n; i++) begin
              int c = 32 * q + i;
              if (fmt == OUT_MXFP4) row_bytes[r][c/2] |= (elems[i][3:0] << (4 * (c % 2)));
              else row_bytes[r][c] = elems[i];
            end
          end
        end else begin
          scales[r] = new[0];
          for (int c = 0; c < cols; c++) begin
            bit [31:0] code = tmx_post_element(fmt, acc, act, value[r][c], scale[c], $signed(mult[c]),
                                               shift[c], $signed(clamp_lo), $signed(clamp_hi),
                                               lo_f, hi_f, leaky);
            case (fmt)
              OUT_INT32, OUT_FP32: for (int i = 0; i < 4; i++) row_bytes[r][4*c+i] = code[8*i+:8];
              OUT_FP16, OUT_BF16: for (int i = 0; i < 2; i++) row_bytes[r][2*c+i] = code[8*i+:8];
              default: row_bytes[r][c] = code[7:0];
            endcase
          end
        end
      end
    endfunction
  endclass

  // Test state
  string test_name;
  int errors;
  int ready_pct;
  int sout_pct;
  int drive_pct;
  longint cycle;
  longint max_cycles;
  int rows_checked;
  int beats_checked;
  int records_checked;
  int releases;
  int elements_checked;
  int directed_checks;
  bit verbose;
  bit at_negedge;
  byte unsigned got_row[$];
  int interrupts;

  block_c blocks[$];
  block_c expect_rows_block[$];
  int expect_rows_index[$];
  block_c expect_rec_block[$];
  int expect_rec_index[$];
  bit parity_free[2];
  int released_par[$];

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, what);
  endtask

  // Random values
  function automatic bit [31:0] rand_fp32(int lo_exp, int hi_exp);
    int e = $urandom_range(hi_exp - lo_exp) + lo_exp;
    bit [31:0] bits;
    bits[31] = $urandom_range(1);
    bits[22:0] = $urandom();
    if (e < -126) bits[30:23] = 8'd0;
    else if (e > 127) bits[30:23] = 8'hFF;
    else bits[30:23] = e + 127;
    return bits;
  endfunction

  function automatic bit [31:0] rand_special32();
    case ($urandom_range(7))
      0: return 32'h7F80_0000;
      1: return 32'hFF80_0000;
      2: return 32'h7FC0_0000 | $urandom_range(255);
      3: return 32'h0000_0000;
      4: return 32'h8000_0000;
      5: return {$urandom_range(1) ? 1'b1 : 1'b0, 8'h00, 23'($urandom())};
      6: return {$urandom_range(1) ? 1'b1 : 1'b0, 8'hFE, 23'($urandom())};
      default: return {$urandom_range(1) ? 1'b1 : 1'b0, 8'h01, 23'($urandom())};
    endcase
  endfunction

  function automatic bit [31:0] rand_fp16();
    bit [15:0] h = $urandom();
    if ($urandom_range(7) == 0) h[14:10] = 5'h1F;
    if ($urandom_range(7) == 0) h[14:10] = 5'h00;
    return {16'h0, h};
  endfunction

  function automatic bit [31:0] rand_acc(int acc);
    case (acc)
      ACC_INT32: begin
        int shift = $urandom_range(31);
        return $urandom() >>> shift;
      end
      ACC_FP16: return rand_fp16();
      default: return ($urandom_range(9) == 0) ? rand_special32() : rand_fp32(-150, 128);
    endcase
  endfunction

  // A value of the output format's range with a chosen rounding tail: the
  // bits below the target's last place are a tie, a tie plus or minus one,
  // zero, or all ones.
  function automatic bit [31:0] tail_value(int fmt);
    int man;
    int emin;
    int emax;
    int e;
    int keep;
    bit [22:0] fraction;
    bit [31:0] bits;
    case (fmt)
      OUT_FP16: begin
        man = 10;
        emin = -14;
        emax = 15;
      end
      OUT_BF16: begin
        man = 7;
        emin = -126;
        emax = 127;
      end
      OUT_E4M3, OUT_MXE4M3: begin
        man = 3;
        emin = -6;
        emax = 8;
      end
      OUT_E5M2, OUT_MXE5M2: begin
        man = 2;
        emin = -14;
        emax = 15;
      end
      default: begin
        man = 1;
        emin = 0;
        emax = 2;
      end
    endcase
    e = emin - man - 2 + $urandom_range(emax - emin + man + 3);
    if (e < -126) e = -126;
    if (e > 127) e = 127;
    keep = man - ((e < emin) ? emin - e : 0);
    fraction = $urandom();
    if (keep >= 0 && keep < 23) begin
      bit [22:0] tail;
      case ($urandom_range(5))
        0: tail = 23'h40_0000;
        1: tail = 23'h40_0001;
        2: tail = 23'h3F_FFFF;
        3: tail = 23'h00_0000;
        4: tail = 23'h7F_FFFF;
        default: tail = 23'h00_0001;
      endcase
      fraction = (fraction & ~(23'h7F_FFFF >> keep)) | (tail >> keep);
    end
    bits = {1'($urandom_range(1)), 8'(e + 127), fraction};
    if (fmt == OUT_BF16 && $urandom_range(7) == 0) bits[30:23] = 8'd0;
    return bits;
  endfunction

  function automatic bit [22:0] tail_bits(int keep);
    bit [22:0] fraction = $urandom();
    bit [22:0] tail;
    if (keep < 0 || keep >= 23) return fraction;
    case ($urandom_range(5))
      0: tail = 23'h40_0000;
      1: tail = 23'h40_0001;
      2: tail = 23'h3F_FFFF;
      3: tail = 23'h00_0000;
      4: tail = 23'h7F_FFFF;
      default: tail = 23'h00_0001;
    endcase
    return (fraction & ~(23'h7F_FFFF >> keep)) | (tail >> keep);
  endfunction

  // An integer whose bits below the 24th significant one are a tie, a tie
  // plus or minus one, or zero
  function automatic bit [31:0] int_tie_value();
    int shift = $urandom_range(1, 7);
    longint top = (64'd1 << 23) | $urandom_range(0, (1 << 23) - 1);
    longint half = 64'd1 << (shift - 1);
    longint value;
    case ($urandom_range(3))
      0: value = (top << shift) + half;
      1: value = (top << shift) + half - 1;
      2: value = (top << shift) + half + 1;
      default: value = top << shift;
    endcase
    if ($urandom_range(1)) value = -value;
    return 32'(value);
  endfunction

  // An INT32 accumulator value whose requantized quotient lies near the INT8
  // range, with a tail of a tie, a tie plus or minus one, zero or all ones
  // below the shift
  function automatic bit [31:0] requantize_tie_value(int shift);
    longint top = $urandom_range(0, 140);
    longint half = (shift == 0) ? 0 : 64'd1 << (shift - 1);
    longint value;
    case ((shift == 0) ? 3 : $urandom_range(4))
      0: value = (top << shift) + half;
      1: value = (top << shift) + half - 1;
      2: value = (top << shift) + half + 1;
      3: value = top << shift;
      default: value = (top << shift) + (64'd1 << shift) - 1;
    endcase
    if ($urandom_range(1)) value = -value;
    return 32'(value);
  endfunction

  // A value near 1 whose product with the power of two scale keeps
  // scale_exp + 149 fraction bits as an FP32 subnormal
  function automatic bit [31:0] subnormal_tie_value(bit [31:0] scale);
    int e = (scale[30:23] == 0) ? $clog2(scale[22:0]) - 149 : int'(scale[30:23]) - 127;
    return {1'($urandom_range(1)), 8'd127, tail_bits(e + 149)};
  endfunction

  // Clamp bounds, NaN and signed zeros included
  function automatic bit [31:0] clamp_bound();
    case ($urandom_range(5))
      0: return 32'h7FC0_0000 | $urandom_range(255);
      1: return $urandom_range(1) ? 32'h8000_0000 : 32'h0000_0000;
      2: return $urandom_range(1) ? 32'hFF80_0000 : 32'h7F80_0000;
      default: return rand_fp32(-3, 3);
    endcase
  endfunction

  // Block generators
  function automatic int rand_float_fmt();
    int list[5] = '{OUT_FP32, OUT_FP16, OUT_BF16, OUT_E4M3, OUT_E5M2};
    return list[$urandom_range(4)];
  endfunction

  function automatic int rand_mx_fmt();
    int list[3] = '{OUT_MXE4M3, OUT_MXE5M2, OUT_MXFP4};
    return list[$urandom_range(2)];
  endfunction

  function automatic int rand_rows();
    return ($urandom_range(3) == 0) ? $urandom_range(BLK - 1) + 1 : BLK;
  endfunction

  function automatic int rand_cols();
    return ($urandom_range(2) == 0) ? $urandom_range(BLK - 1) + 1 : BLK;
  endfunction

  function automatic block_c make_block(string kind);
    block_c b;
    int fmt;
    int acc;
    int act;
    case (kind)
      "int": begin
        b = new($urandom_range(1) ? OUT_INT8 : OUT_INT32, ACC_INT32, $urandom_range(2), rand_rows(),
                rand_cols());
        b.clamp_lo = $urandom_range(255);
        b.clamp_hi = $urandom_range(255);
        foreach (b.value[r, c]) b.value[r][c] = rand_acc(ACC_INT32);
        foreach (b.mult[c]) begin
          b.mult[c]  = $urandom();
          b.shift[c] = $urandom_range(63);
        end
      end
      "requantize_ties": begin
        // A power of two multiplier 2^k with the shift raised by k leaves
        // the quotient of value / 2^(shift - k) and its tie in place, while
        // the product grows up to 62 bits
        int base[BLK];
        b = new(OUT_INT8, ACC_INT32, $urandom_range(2), rand_rows(), rand_cols());
        b.clamp_lo = $urandom_range(255);
        b.clamp_hi = $urandom_range(255);
        foreach (b.mult[c]) begin
          int k = ($urandom_range(3) == 0) ? 0 : $urandom_range(31);
          base[c] = $urandom_range(24);
          b.mult[c] = (k == 31 || $urandom_range(1)) ? -(longint'(1) << k) : (longint'(1) << k);
          b.shift[c] = base[c] + k;
        end
        foreach (b.value[r, c]) b.value[r][c] = requantize_tie_value(base[c]);
      end
      "ties": begin
        int list[4] = '{OUT_FP16, OUT_BF16, OUT_E4M3, OUT_E5M2};
        case ($urandom_range(2))
          0: begin
            // INT32 values of 25 to 31 bits rounded to FP32 by the scale step
            b = new(OUT_FP32, ACC_INT32, ACT_NONE, BLK, BLK);
            foreach (b.value[r, c]) b.value[r][c] = int_tie_value();
          end
          1: begin
            // Products that land in the FP32 subnormal range, with a power of
            // two scale per column
            b = new(OUT_FP32, ACC_FP32, ACT_NONE, BLK, BLK);
            foreach (b.scale[c]) begin
              int e = -149 + $urandom_range(26);
              b.scale[c] = (e < -126) ? (32'd1 << (e + 149)) : {1'b0, 8'(e + 127), 23'd0};
            end
            foreach (b.value[r, c]) b.value[r][c] = subnormal_tie_value(b.scale[c]);
          end
          default: begin
            b = new(list[$urandom_range(3)], ACC_FP32, ACT_NONE, BLK, BLK);
            foreach (b.value[r, c]) b.value[r][c] = tail_value(b.fmt);
          end
        endcase
      end
      "scale": begin
        b = new(OUT_FP32, $urandom_range(2), ACT_NONE, rand_rows(), rand_cols());
        foreach (b.value[r, c]) b.value[r][c] = rand_acc(b.acc);
        foreach (b.scale[c]) b.scale[c] = ($urandom_range(7) == 0) ? rand_special32() : rand_fp32(-150, 128);
      end
      "special": begin
        b = new(rand_float_fmt(), $urandom_range(2), $urandom_range(3), rand_rows(), rand_cols());
        foreach (b.value[r, c])
          b.value[r][c] = (b.acc == ACC_FP32) ? rand_special32() : rand_acc(b.acc);
        foreach (b.scale[c]) b.scale[c] = ($urandom_range(3) == 0) ? rand_special32() : ONE;
        b.leaky = ($urandom_range(1)) ? rand_special32() : rand_fp32(-20, 2);
      end
      "leaky": begin
        b = new(rand_float_fmt(), ACC_FP32, ACT_LEAKY, rand_rows(), rand_cols());
        foreach (b.value[r, c])
          b.value[r][c] = ($urandom_range(9) == 0) ? rand_special32() : rand_fp32(-140, 127);
        foreach (b.scale[c]) b.scale[c] = rand_fp32(-4, 4);
        case ($urandom_range(3))
          0: b.leaky = rand_special32();
          1: b.leaky = rand_fp32(-149, -100);
          default: b.leaky = rand_fp32(-10, 3);
        endcase
      end
      "clamp": begin
        b = new(rand_float_fmt(), $urandom_range(1) ? ACC_FP32 : ACC_FP16, $urandom_range(1) ? ACT_CLAMP :
                ACT_RELU, rand_rows(), rand_cols());
        foreach (b.value[r, c]) b.value[r][c] = ($urandom_range(3) == 0) ? rand_special32() :
            rand_acc(b.acc);
        if (b.acc == ACC_FP16) foreach (b.value[r, c]) b.value[r][c] = rand_fp16();
        b.lo_f = clamp_bound();
        b.hi_f = clamp_bound();
      end
      "mx": begin
        b = new(rand_mx_fmt(), $urandom_range(2) == 0 ? ACC_FP16 : ACC_FP32, $urandom_range(3),
                rand_rows(), rand_cols());
        for (int r = 0; r < b.rows; r++) begin
          for (int q = 0; q < BLK / 32; q++) begin
            int lo = -140 + $urandom_range(260);
            int kind = $urandom_range(9);
            for (int i = 0; i < 32; i++) begin
              bit [31:0] v;
              if (b.acc == ACC_FP16) v = rand_fp16();
              else if (kind == 0) v = 32'h0;
              else if (kind == 1 && $urandom_range(15) == 0) v = rand_special32();
              else if (kind == 2) v = tail_value(b.fmt);
              else v = rand_fp32(lo - $urandom_range(12), lo);
              b.value[r][32*q+i] = v;
            end
          end
        end
        foreach (b.scale[c]) b.scale[c] = ($urandom_range(3) == 0) ? rand_fp32(-2, 2) : ONE;
        b.lo_f = rand_fp32(-3, 3);
        b.hi_f = rand_fp32(-3, 3);
        b.leaky = rand_fp32(-6, 0);
      end
      default: begin
        case ($urandom_range(3))
          0: b = make_block("int");
          1: b = make_block("mx");
          2: b = make_block("leaky");
          default: b = make_block("clamp");
        endcase
        if (b.fmt != OUT_INT8 && b.fmt != OUT_INT32 && $urandom_range(1)) begin
          b.acc = $urandom_range(2);
          foreach (b.value[r, c]) b.value[r][c] = rand_acc(b.acc);
        end
      end
    endcase
    return b;
  endfunction

  // Directed blocks
  function automatic block_c readme_fp16_block(int fmt);
    block_c b = new(fmt, ACC_FP16, ACT_NONE, 2, SEG);
    for (int c = 0; c < SEG; c++) begin
      b.value[0][c] = (c % 2) ? 32'h7BFF : 32'h7C00;
      b.value[1][c] = (c % 2) ? 32'hFBFF : 32'hFC00;
    end
    return b;
  endfunction

  function automatic block_c readme_mx_block();
    block_c b = new(OUT_MXE4M3, ACC_FP32, ACT_NONE, 1, 32);
    for (int c = 0; c < 32; c++) b.value[0][c] = 32'h3F80_0000 + (c << 18);
    b.value[0][5] = 32'h447A_0000;  // 1000.0
    return b;
  endfunction

  // Small and huge blocks side by side, zero blocks and an infinity in FP4
  function automatic block_c mixed_mx_block(int fmt);
    block_c b = new(fmt, ACC_FP32, ACT_NONE, 4, BLK);
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < BLK; c++) begin
        int q = c / 32;
        bit [31:0] v;
        case ((q + r) % 4)
          0: v = rand_fp32(-30, -25);
          1: v = rand_fp32(90, 100);
          2: v = 32'h0;
          default: v = rand_fp32(-2, 2);
        endcase
        b.value[r][c] = v;
      end
    end
    b.value[1][3] = 32'h7F80_0000;
    b.value[2][BLK-1] = 32'hFF80_0000;
    b.value[3][7] = 32'h7FC0_0001;
    return b;
  endfunction

  // Drivers change their signals on the falling edge, so the design samples
  // them at the next rising edge without a race.
  task automatic send_block_info(block_c b, bit par);
    if (at_negedge) at_negedge = 1'b0;
    else @(negedge clk);
    blk_info = '0;
    blk_info[PJ_FMT_D+:FMT_W] = b.fmt;
    blk_info[PJ_ACC+:ACC_W] = b.acc;
    blk_info[PJ_ACT+:3] = b.act;
    blk_info[PJ_CLAMP_LO+:8] = b.clamp_lo;
    blk_info[PJ_CLAMP_HI+:8] = b.clamp_hi;
    blk_info[PJ_COLS+:ROWS_W] = b.cols;
    blk_info[PJ_ROWS+:ROWS_W] = b.rows;
    blk_info[PJ_CLAMP_LO_F+:32] = b.lo_f;
    blk_info[PJ_CLAMP_HI_F+:32] = b.hi_f;
    blk_info[PJ_LEAKY+:32] = b.leaky;
    blk_par = par;
    blk_valid = 1'b1;
    @(negedge clk);
    blk_valid = 1'b0;
    for (int c = 0; c < BLK; c++) begin
      prm_data = {$urandom(), $urandom(), $urandom(), $urandom()};
      prm_data[P_SCALE+:32] = b.scale[c];
      prm_data[P_MULT+:32] = b.mult[c];
      prm_data[P_SHIFT+:6] = b.shift[c];
      prm_par = par;
      prm_col = c;
      prm_valid = 1'b1;
      @(negedge clk);
    end
    prm_valid = 1'b0;
  endtask

  task automatic send_segments(block_c b, bit par);
    int segs = (b.cols + SEG - 1) / SEG;
    longint start = cycle;
    for (int r = 0; r < b.rows; r++) begin
      for (int s = 0; s < segs; s++) begin
        bit taken;
        while ($urandom_range(99) >= drive_pct) @(negedge clk);
        for (int e = 0; e < SEG; e++) begin
          int c = s * SEG + e;
          drn_data[e*32+:32] = (c < b.cols) ? b.value[r][c] : $urandom();
        end
        drn_col = s * SEG;
        drn_count = (s == segs - 1) ? b.cols - s * SEG : SEG;
        drn_rowend = (s == segs - 1);
        drn_blkend = (s == segs - 1) && (r == b.rows - 1);
        drn_par = par;
        drn_valid = 1'b1;
        do begin
          taken = drn_ready;
          @(negedge clk);
        end while (!taken);
        drn_valid = 1'b0;
        drn_data = {SEG{$urandom()}};
      end
    end
    b.drive_cycles = cycle - start;
  endtask

  // The parameters of the next block load while the current block streams,
  // as they do behind tmx_acc, so blocks of different formats meet in the
  // pipeline without a gap.
  task automatic run_blocks();
    bit loaded[] = new[blocks.size()];
    fork
      begin
        foreach (blocks[i]) begin
          bit par = i % 2;
          blocks[i].expect_all();
          while (!parity_free[par]) @(posedge clk);
          parity_free[par] = 1'b0;
          send_block_info(blocks[i], par);
          loaded[i] = 1'b1;
        end
      end
      begin
        foreach (blocks[i]) begin
          block_c b = blocks[i];
          bit par = i % 2;
          while (!loaded[i]) @(negedge clk);
          if (verbose)
            $display("cycle %0d: block %0d parity %0d format %0d acc %0d act %0d, %0d x %0d", cycle, i,
                     par, b.fmt, b.acc, b.act, b.rows, b.cols);
          for (int r = 0; r < b.rows; r++) begin
            expect_rows_block.push_back(b);
            expect_rows_index.push_back(r);
            if (b.is_mx()) begin
              expect_rec_block.push_back(b);
              expect_rec_index.push_back(r);
            end
          end
          released_par.push_back(par);
          send_segments(b, par);
        end
      end
    join
  endtask

  // Flush or reset in mid-traffic. Everything in flight is dropped, and the
  // next block's information arrives in the first cycle after.
  task automatic interrupt(bit hard);
    @(negedge clk);
    drn_valid = 1'b0;
    blk_valid = 1'b0;
    prm_valid = 1'b0;
    if (hard) rst_n = 1'b0;
    else flush = 1'b1;
    repeat (hard ? 3 : 1) @(negedge clk);
    rst_n = 1'b1;
    flush = 1'b0;
    expect_rows_block.delete();
    expect_rows_index.delete();
    expect_rec_block.delete();
    expect_rec_index.delete();
    released_par.delete();
    parity_free = '{1'b1, 1'b1};
    got_row.delete();
    at_negedge = 1'b1;
    interrupts++;
  endtask

  // Output monitor

  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (out_valid && out_ready) begin
        beats_checked++;
        if (out_bytes < 1 || out_bytes > 64) fail($sformatf("beat of %0d bytes", out_bytes));
        if (!out_last && out_bytes != 64) fail($sformatf("inner beat of %0d bytes", out_bytes));
        for (int i = 0; i < out_bytes; i++) got_row.push_back(out_data[8*i+:8]);
        if (out_last) begin
          if (verbose) $display("cycle %0d: row of %0d bytes", cycle, got_row.size());
          check_row();
          got_row.delete();
        end
      end
      if (sout_valid && sout_ready) check_record();
      if (prm_free_valid) begin
        if (released_par.size() == 0) fail("parity released without a block");
        else begin
          automatic int par = released_par.pop_front();
          if (prm_free_par != par) fail($sformatf("released parity %0d, expected %0d", prm_free_par, par));
          parity_free[prm_free_par] = 1'b1;
          releases++;
        end
      end
    end
  end

  task automatic check_row();
    block_c b;
    int r;
    if (expect_rows_block.size() == 0) begin
      fail("output row without a block");
      return;
    end
    b = expect_rows_block.pop_front();
    r = expect_rows_index.pop_front();
    rows_checked++;
    if (got_row.size() != b.row_bytes[r].size()) begin
      fail($sformatf("fmt %0d row %0d: %0d bytes, expected %0d", b.fmt, r, got_row.size(),
                     b.row_bytes[r].size()));
      return;
    end
    foreach (got_row[i]) begin
      elements_checked++;
      if (got_row[i] != b.row_bytes[r][i]) begin
        int c = (b.fmt == OUT_INT32 || b.fmt == OUT_FP32) ? i / 4 :
            (b.fmt == OUT_FP16 || b.fmt == OUT_BF16) ? i / 2 : (b.fmt == OUT_MXFP4) ? 2 * i : i;
        fail($sformatf(
             "fmt %0d acc %0d act %0d row %0d byte %0d (column %0d): got %02h, expected %02h (acc %08h scale %08h)",
             b.fmt, b.acc, b.act, r, i, c, got_row[i], b.row_bytes[r][i], b.value[r][c], b.scale[c]));
        return;
      end
    end
  endtask

  task automatic check_record();
    block_c b;
    int r;
    if (expect_rec_block.size() == 0) begin
      fail("scale record without an MX block");
      return;
    end
    b = expect_rec_block.pop_front();
    r = expect_rec_index.pop_front();
    records_checked++;
    if (sout_count != b.scales[r].size()) begin
      fail($sformatf("row %0d: %0d scale bytes, expected %0d", r, sout_count, b.scales[r].size()));
    end
    foreach (b.scales[r][q]) begin
      if (sout_data[8*q+:8] != b.scales[r][q]) begin
        fail($sformatf("fmt %0d row %0d scale %0d: got %02h, expected %02h", b.fmt, r, q,
                       sout_data[8*q+:8], b.scales[r][q]));
      end
    end
  endtask

  // Ready drivers
  always @(posedge clk) begin
    out_ready  <= ($urandom_range(99) < ready_pct);
    sout_ready <= ($urandom_range(99) < sout_pct);
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("ERROR: watchdog at cycle %0d", cycle);
      $display("TEST %s FAIL", test_name);
      $finish;
    end
  end

  // Segment throughput: cycles from the first accepted segment to the last
  longint first_accept;
  longint last_accept;
  int accepted;
  int ready_low;

  always @(posedge clk) begin
    if (rst_n && drn_valid && drn_ready) begin
      if (accepted == 0) first_accept = cycle;
      last_accept = cycle;
      accepted++;
    end
    if (rst_n && drn_valid && !drn_ready) ready_low++;
  end

  // Spec figures stated in the numerical specification, checked next to the model
  task automatic check_spec_figures();
    bit [7:0] elems[];
    bit [7:0] scale_byte;
    bit [31:0] y[] = new[32];
    expect_value("FP16 +inf to E4M3", tmx_post_element(OUT_E4M3, ACC_FP16, ACT_NONE, 32'h7C00, ONE, 0, 0,
                                                       0, 0, 0, 0, 0), 32'h7F);
    expect_value("FP16 +inf to E5M2", tmx_post_element(OUT_E5M2, ACC_FP16, ACT_NONE, 32'h7C00, ONE, 0, 0,
                                                       0, 0, 0, 0, 0), 32'h7C);
    expect_value("FP16 65504 to E4M3", tmx_post_element(OUT_E4M3, ACC_FP16, ACT_NONE, 32'h7BFF, ONE, 0, 0,
                                                        0, 0, 0, 0, 0), 32'h7E);
    expect_value("FP16 65504 to E5M2", tmx_post_element(OUT_E5M2, ACC_FP16, ACT_NONE, 32'h7BFF, ONE, 0, 0,
                                                        0, 0, 0, 0, 0), 32'h7B);
    foreach (y[i]) y[i] = 32'h3F80_0000;
    y[5] = 32'h447A_0000;
    tmx_post_mx_block(OUT_MXE4M3, y, scale_byte, elems);
    expect_value("MXE4M3 block of 1000, scale", scale_byte, 128);
    expect_value("MXE4M3 block of 1000, element", elems[5], 8'h7E);
  endtask

  task automatic expect_value(string what, bit [31:0] got, bit [31:0] expected);
    directed_checks++;
    if (got != expected) fail($sformatf("model %s: %0h, expected %0h", what, got, expected));
  endtask

  // Test sequences
  task automatic build_test();
    int count;
    if (!$value$plusargs("blocks=%d", count)) count = 8;
    case (test_name)
      "readme": begin
        blocks.push_back(readme_fp16_block(OUT_E4M3));
        blocks.push_back(readme_fp16_block(OUT_E5M2));
        blocks.push_back(readme_mx_block());
        blocks.push_back(mixed_mx_block(OUT_MXE4M3));
        blocks.push_back(mixed_mx_block(OUT_MXE5M2));
        blocks.push_back(mixed_mx_block(OUT_MXFP4));
      end
      "flush", "reset": begin
        for (int i = 0; i < 3; i++) blocks.push_back(make_block("random"));
      end
      "rate": begin
        block_c b = new(OUT_FP32, ACC_FP32, ACT_LEAKY, BLK, BLK);
        foreach (b.value[r, c]) b.value[r][c] = rand_fp32(-10, 10);
        blocks.push_back(b);
        b = new(OUT_MXE4M3, ACC_FP32, ACT_NONE, BLK, BLK);
        foreach (b.value[r, c]) b.value[r][c] = rand_fp32(-10, 10);
        blocks.push_back(b);
        b = new(OUT_MXFP4, ACC_FP32, ACT_NONE, BLK, BLK);
        foreach (b.value[r, c]) b.value[r][c] = rand_fp32(-10, 10);
        blocks.push_back(b);
        b = new(OUT_INT8, ACC_INT32, ACT_CLAMP, BLK, BLK);
        foreach (b.value[r, c]) b.value[r][c] = rand_acc(ACC_INT32);
        blocks.push_back(b);
        b = new(OUT_BF16, ACC_FP16, ACT_LEAKY, BLK, BLK);
        foreach (b.value[r, c]) b.value[r][c] = rand_fp16();
        blocks.push_back(b);
      end
      default: begin
        for (int i = 0; i < count; i++) blocks.push_back(make_block(test_name));
      end
    endcase
  endtask

  initial begin
    int rate_segments;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("sout=%d", sout_pct)) sout_pct = 100;
    if (!$value$plusargs("drive=%d", drive_pct)) drive_pct = 100;
    max_cycles = 2_000_000;
    errors = 0;
    cycle = 0;
    accepted = 0;
    parity_free = '{1'b1, 1'b1};
    rst_n = 1'b0;
    flush = 1'b0;
    sleep = 1'b1;
    blk_valid = 1'b0;
    prm_valid = 1'b0;
    drn_valid = 1'b0;
    blk_info = '0;
    blk_par = 1'b0;
    prm_par = 1'b0;
    prm_col = '0;
    prm_data = '0;
    drn_data = '0;
    drn_col = '0;
    drn_count = '0;
    drn_rowend = 1'b0;
    drn_blkend = 1'b0;
    drn_par = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Asleep out of reset, woken before the first segment
    repeat (3) @(posedge clk);
    sleep = 1'b0;

    check_spec_figures();
    build_test();
    if (test_name == "flush" || test_name == "reset") begin
      for (int round = 0; round < 6; round++) begin
        fork
          run_blocks();
        join_none
        repeat ($urandom_range(50, 50 + 2 * BLK * BLK / SEG)) @(posedge clk);
        disable fork;
        interrupt(test_name == "reset");
        blocks.delete();
        for (int i = 0; i < 3; i++) blocks.push_back(make_block("random"));
      end
    end
    run_blocks();
    while ((expect_rows_block.size() != 0 || expect_rec_block.size() != 0 || released_par.size() != 0) &&
           cycle < max_cycles)
      @(posedge clk);
    repeat (20) @(posedge clk);
    if (out_valid || sout_valid) fail("output left over after the last block");
    sleep = 1'b1;
    repeat (10) @(posedge clk);

    if (test_name == "rate") begin
      automatic longint span = last_accept - first_accept + 1;
      $display("rate: %0d segments of %0d elements accepted in %0d cycles, ready low %0d cycles",
               accepted, SEG, span, ready_low);
      foreach (blocks[i]) begin
        automatic int segments = blocks[i].rows * ((blocks[i].cols + SEG - 1) / SEG);
        $display("rate: block %0d (format %0d): %0d segments of %0d elements in %0d cycles", i,
                 blocks[i].fmt, segments, SEG, blocks[i].drive_cycles);
        rate_segments += segments;
        if (blocks[i].drive_cycles != segments)
          fail($sformatf("block %0d took %0d cycles for %0d segments", i, blocks[i].drive_cycles,
                         segments));
      end
      if (accepted != rate_segments) fail("segment count");
      if (span != accepted) fail($sformatf("%0d segments took %0d cycles across the blocks", accepted, span));
      if (ready_low != 0) fail($sformatf("drain ready low for %0d cycles at full output rate", ready_low));
    end

    $display("%s: %0d rows, %0d bytes, %0d beats, %0d scale records, %0d releases, %0d model figures, %0d interrupts",
             test_name, rows_checked, elements_checked, beats_checked, records_checked, releases,
             directed_checks, interrupts);
    if ((test_name == "flush" || test_name == "reset") && interrupts == 0) fail("no interrupt applied");
    if (rows_checked == 0) fail("no row checked");
    if (errors == 0) $display("TEST %s PASS", test_name);
    else $display("TEST %s FAIL", test_name);
    $finish;
  end

endmodule
