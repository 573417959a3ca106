// Unpack testbench for the 2:4 sparse decode: random sparse and dense steps
// into tmx_unpack, every decoded sparse term checked against the reference
// model's element decode
// Integer formats and bit-vector fields mix on purpose, so width lint is off
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_unpack;

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  localparam integer STEPS = 4000;
  localparam integer BYTES = LINE_W / 8;

  reg clk;
  reg rst_n;
  reg flush;
  reg line_valid;
  reg line_aload;
  reg [LANES*LINE_W-1:0] line_a;
  reg [LANES*LINE_W-1:0] line_a2;
  reg [LANES*LINE_W-1:0] line_b;
  reg [IDX_LINE_W-1:0] line_idx;
  reg [TAG_W-1:0] line_tag;
  reg [SCL_LINE_W-1:0] scale_a;
  reg [SCL_LINE_W-1:0] scale_b;
  wire dec_valid;
  wire dec_aload;
  wire [LANES*DROW_W-1:0] dec_rows;
  wire [LANES*DROW_W-1:0] dec_cols;
  wire [TAG_W-1:0] dec_tag;

  tmx_unpack #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_unpack (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .s_line_valid(line_valid),
      .s_line_aload(line_aload),
      .s_line_a    (line_a),
      .s_line_b    (line_b),
      .s_line_tag  (line_tag),
      .s_line_a2   (line_a2),
      .s_idx       (line_idx),
      .s_scale_a   (scale_a),
      .s_scale_b   (scale_b),
      .m_dec_valid (dec_valid),
      .m_dec_aload (dec_aload),
      .m_dec_rows  (dec_rows),
      .m_dec_cols  (dec_cols),
      .m_dec_tag   (dec_tag)
  );

  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  int passed;
  int failed_steps;
  int failed;
  int checks;
  int sparse_rows;
  int sparse_cols;
  int zero_high_rows;
  int special_terms;
  int subnormal_terms;

  function automatic void fail(string what);
    failed++;
    if (failed <= 20) $display("FAIL: %s", what);
  endfunction

  // x * 2^e, exact for the magnitudes of 8-bit formats
  function automatic real scaled(real x, int e);
    real value = x;
    for (int n = 0; n < e; n++) value = value * 2.0;
    for (int n = 0; n > e; n--) value = value / 2.0;
    return value;
  endfunction

  // Operand bytes, with zeros, specials and subnormals well represented
  function automatic bit [7:0] random_byte(int fmt);
    int pick = $urandom_range(0, 15);
    bit [7:0] sign = $urandom_range(0, 1) ? 8'h80 : 8'h00;
    if (pick < 4) return 8'h00;
    if (pick == 4) return 8'h80;
    if (pick == 5 && fmt != FMT_INT8) return sign | 8'(($urandom_range(0, 1) ? 8'h07 : 8'h03) & $urandom);
    if (pick == 6 && fmt == FMT_E4M3) return sign | 8'h7F;
    if (pick == 6 && fmt == FMT_E5M2) return sign | 8'(8'h7C + $urandom_range(0, 3));
    return 8'($urandom);
  endfunction

  function automatic bit [LINE_W-1:0] random_line(int fmt, bit all_zero);
    bit [LINE_W-1:0] line;
    for (int b = 0; b < BYTES; b++) line[8*b+:8] = all_zero ? 8'h00 : random_byte(fmt);
    return line;
  endfunction

  // One decoded term against the model's decode of its byte
  function automatic void check_term(string where, int fmt, bit [7:0] raw,
                                     bit [DEC_TERM_W-1:0] term, bit [DEC_SLOT_W-1:0] slot,
                                     bit check_slot);
    tmx_model_pkg::tmx_elem_t elem;
    bit zero;
    bit infinite;
    bit nan;
    checks++;
    if (fmt == FMT_INT8) begin
      if (term[DT_ZERO] != (raw == 8'h00) || term[DT_INF] || term[DT_NAN])
        fail($sformatf("%s: INT8 byte %h gave term %h", where, raw, term));
      if ((raw != 8'h00 || check_slot) && (term[DT_SIGN] || term[DT_EXP+:DEC_EXP_W] != 0))
        fail($sformatf("%s: INT8 byte %h with sign or exponent, term %h", where, raw, term));
      if (check_slot && slot != raw) fail($sformatf("%s: INT8 byte %h in slot %h", where, raw, slot));
      return;
    end
    elem = tmx_model_pkg::elem_decode({8'h00, raw}, fmt);
    zero = elem.kind == tmx_model_pkg::NUM_ZERO;
    infinite = elem.kind == tmx_model_pkg::NUM_INF;
    nan = elem.kind == tmx_model_pkg::NUM_NAN;
    if (infinite || nan) special_terms++;
    if (elem.kind == tmx_model_pkg::NUM_FINITE && elem.mag < ((fmt == FMT_E4M3) ? 8 : 4))
      subnormal_terms++;
    if (term[DT_ZERO] != zero || term[DT_INF] != infinite || term[DT_NAN] != nan) begin
      fail($sformatf("%s: format %0d byte %h flags zero %b inf %b nan %b, model kind %0d", where,
                     fmt, raw, term[DT_ZERO], term[DT_INF], term[DT_NAN], elem.kind));
      return;
    end
    if (elem.kind == tmx_model_pkg::NUM_INF && term[DT_SIGN] != elem.sign)
      fail($sformatf("%s: format %0d byte %h infinity sign", where, fmt, raw));
    if (elem.kind == tmx_model_pkg::NUM_FINITE) begin
      int exponent = $signed(term[DT_EXP+:DEC_EXP_W]);
      real got = scaled(real'(slot), exponent - 3);
      real want = scaled(real'(elem.mag), elem.exp);
      if (term[DT_SIGN] != elem.sign)
        fail($sformatf("%s: format %0d byte %h sign %b, model %b", where, fmt, raw, term[DT_SIGN],
                       elem.sign));
      if (check_slot && (got != want || slot[7:3] != 5'b00001))
        fail($sformatf("%s: format %0d byte %h gave slot %h exponent %0d, model %0d * 2^%0d",
                       where, fmt, raw, slot, exponent, elem.mag, elem.exp));
    end
    if (zero && check_slot && (slot != 0 || term[DT_SIGN] || term[DT_EXP+:DEC_EXP_W] != 0))
      fail($sformatf("%s: zero byte %h left slot %h or fields behind", where, raw, slot));
  endfunction

  function automatic bit is_special(int fmt, bit [7:0] raw);
    tmx_model_pkg::tmx_elem_t elem;
    if (fmt == FMT_INT8) return 0;
    elem = tmx_model_pkg::elem_decode({8'h00, raw}, fmt);
    return elem.kind == tmx_model_pkg::NUM_INF || elem.kind == tmx_model_pkg::NUM_NAN;
  endfunction

  function automatic void check_group(string where, bit [DEC_GRP_W-1:0] group, bit zero,
                                      bit special);
    checks++;
    if (group[DG_ZERO] != zero || group[DG_SPC] != special ||
        group[DG_SCALE+:E8M0_W] != E8M0_ONE)
      fail($sformatf("%s: group flags zero %b special %b scale %h, expected %b %b 7f", where,
                     group[DG_ZERO], group[DG_SPC], group[DG_SCALE+:E8M0_W], zero, special));
  endfunction

  // Sparse row of A: terms 0 to 31 from the lower line, 32 to 63 from the
  // upper line in the extra slots, or zeros past K
  function automatic void check_sparse_row(int lane, int fmt, bit zero_high,
                                           bit [LINE_W-1:0] low, bit [LINE_W-1:0] high,
                                           bit [DROW_W-1:0] row);
    bit all_zero[2] = '{1, 1};
    bit any_special[2] = '{0, 0};
    string where = $sformatf("row %0d", lane);
    sparse_rows++;
    if (zero_high) zero_high_rows++;
    for (int t = 0; t < DEC_TERMS; t++) begin
      bit [7:0] raw = (t < DEC_SLOTS) ? low[8*t+:8] : (zero_high ? 8'h00 : high[8*(t-DEC_SLOTS)+:8]);
      bit [DEC_SLOT_W-1:0] slot = (t < DEC_SLOTS) ? row[DR_SLOT+DEC_SLOT_W*t+:DEC_SLOT_W] :
          row[DR_XSLOT+DEC_SLOT_W*(t-DEC_SLOTS)+:DEC_SLOT_W];
      check_term($sformatf("%s term %0d", where, t), fmt, raw,
                 row[DR_TERM+DEC_TERM_W*t+:DEC_TERM_W], slot, 1);
      if (!((fmt == FMT_INT8) ? raw == 0 : raw[6:0] == 0)) all_zero[t/DEC_GRP_TERMS] = 0;
      if (is_special(fmt, raw)) any_special[t/DEC_GRP_TERMS] = 1;
    end
    if (fmt == FMT_INT8) begin
      check_group({where, " group 0"}, row[DR_GRP+:DEC_GRP_W], all_zero[0] && all_zero[1], 0);
      check_group({where, " group 1"}, row[DR_GRP+DEC_GRP_W+:DEC_GRP_W], 1, 0);
    end else begin
      check_group({where, " group 0"}, row[DR_GRP+:DEC_GRP_W], all_zero[0], any_special[0]);
      check_group({where, " group 1"}, row[DR_GRP+DEC_GRP_W+:DEC_GRP_W], all_zero[1],
                  any_special[1]);
    end
    checks++;
    if (row[DR_IDX+:SPIDX_W] != 0) fail({where, ": index field not zero"});
  endfunction

  // Sparse column of B: kept values as terms 0 to 31, the index bits, and
  // for FP8 two groups of 16 kept values. A zero term keeps its old slot.
  function automatic void check_sparse_col(int lane, int fmt, bit [LINE_W-1:0] values,
                                           bit [SPIDX_W-1:0] index, bit [DROW_W-1:0] col);
    bit all_zero[2] = '{1, 1};
    bit any_special[2] = '{0, 0};
    string where = $sformatf("column %0d", lane);
    int half = (fmt == FMT_INT8) ? DEC_SLOTS : DEC_SLOTS / 2;
    sparse_cols++;
    for (int t = 0; t < DEC_TERMS; t++) begin
      bit [DEC_TERM_W-1:0] term = col[DR_TERM+DEC_TERM_W*t+:DEC_TERM_W];
      if (t < DEC_SLOTS) begin
        bit [7:0] raw = values[8*t+:8];
        bit zero = (fmt == FMT_INT8) ? raw == 0 : raw[6:0] == 0;
        check_term($sformatf("%s term %0d", where, t), fmt, raw, term,
                   col[DR_SLOT+DEC_SLOT_W*t+:DEC_SLOT_W], !zero);
        if (!zero) all_zero[t/half] = 0;
        if (is_special(fmt, raw)) any_special[t/half] = 1;
      end else begin
        checks++;
        if (!term[DT_ZERO] || term[DT_INF] || term[DT_NAN])
          fail($sformatf("%s term %0d not flagged zero", where, t));
      end
    end
    if (fmt == FMT_INT8) begin
      check_group({where, " group 0"}, col[DR_GRP+:DEC_GRP_W], all_zero[0], 0);
      check_group({where, " group 1"}, col[DR_GRP+DEC_GRP_W+:DEC_GRP_W], 1, 0);
    end else begin
      check_group({where, " group 0"}, col[DR_GRP+:DEC_GRP_W], all_zero[0], any_special[0]);
      check_group({where, " group 1"}, col[DR_GRP+DEC_GRP_W+:DEC_GRP_W], all_zero[1],
                  any_special[1]);
    end
    checks += 2;
    if (col[DR_IDX+:SPIDX_W] != index) fail({where, ": wrong index bits"});
    if (col[DR_XSLOT+:DEC_SLOTS*DEC_SLOT_W] != 0) fail({where, ": extra slots not zero"});
  endfunction

  // Stimulus and checks. Each step is driven at a falling edge and its
  // decoded rows and columns are checked at the next one.
  bit [LANES*DROW_W-1:0] rows_last;
  bit [SPIDX_W-1:0] col_index_last[LANES];

  initial begin
    automatic int dense_formats[9] = '{
        FMT_INT8,
        FMT_E4M3,
        FMT_E5M2,
        FMT_FP4,
        FMT_MXE4M3,
        FMT_MXE5M2,
        FMT_MXFP4,
        FMT_FP16,
        FMT_BF16
    };
    passed = 0;
    failed_steps = 0;
    failed = 0;
    checks = 0;
    rst_n = 0;
    flush = 0;
    line_valid = 0;
    line_aload = 0;
    line_a = '0;
    line_a2 = '0;
    line_b = '0;
    line_idx = '0;
    line_tag = '0;
    scale_a = '0;
    scale_b = '0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    rows_last = dec_rows;

    for (int n = 0; n < STEPS; n++) begin
      automatic int failed_before = failed;
      automatic bit valid = $urandom_range(0, 7) != 0;
      automatic bit sparse = $urandom_range(0, 3) != 0;
      automatic bit aload = $urandom_range(0, 2) == 0;
      automatic bit zero_high = sparse && $urandom_range(0, 3) == 0;
      int fmt_a;
      int fmt_b;
      bit [LANES-1:0] row_mask;
      bit [LANES-1:0] col_mask;
      bit [DROW_W-1:0] row;
      bit [DROW_W-1:0] col;

      // Sparse pairs are INT8 x INT8 or FP8 x FP8, mixed included
      if (sparse) begin
        case ($urandom_range(0, 2))
          0: begin
            fmt_a = FMT_INT8;
            fmt_b = FMT_INT8;
          end
          default: begin
            fmt_a = $urandom_range(0, 1) ? FMT_E4M3 : FMT_E5M2;
            fmt_b = $urandom_range(0, 1) ? FMT_E4M3 : FMT_E5M2;
          end
        endcase
      end else begin
        fmt_a = dense_formats[$urandom_range(0, 8)];
        fmt_b = fmt_a;
      end
      row_mask = LANES'($urandom);
      col_mask = LANES'($urandom);
      if ($urandom_range(0, 3) != 0) begin
        row_mask = '1;
        col_mask = '1;
      end

      line_valid = valid;
      line_aload = aload;
      line_tag = TAG_W'({$urandom, $urandom, $urandom});
      line_tag[T_ROWM+:LANES] = row_mask;
      line_tag[T_COLM+:LANES] = col_mask;
      line_tag[T_FMT_A+:FMT_W] = FMT_W'(fmt_a);
      line_tag[T_FMT_B+:FMT_W] = FMT_W'(fmt_b);
      line_tag[T_SPARSE] = sparse;
      line_tag[T_SPZHI] = zero_high;
      for (int i = 0; i < LANES; i++) begin
        line_a[LINE_W*i+:LINE_W]  = random_line(fmt_a, $urandom_range(0, 9) == 0);
        line_a2[LINE_W*i+:LINE_W] = random_line(fmt_a, $urandom_range(0, 9) == 0);
        line_b[LINE_W*i+:LINE_W]  = random_line(fmt_b, $urandom_range(0, 9) == 0);
      end
      line_idx = IDX_LINE_W'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                              $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                              $urandom, $urandom, $urandom, $urandom});
      scale_a = SCL_LINE_W'({$urandom, $urandom, $urandom, $urandom});
      scale_b = SCL_LINE_W'({$urandom, $urandom, $urandom, $urandom});
      for (int j = 0; j < LANES; j++) col_index_last[j] = dec_cols[DROW_W*j+DR_IDX+:SPIDX_W];
      rows_last = dec_rows;

      @(negedge clk);

      for (int i = 0; i < LANES; i++) begin
        row = dec_rows[DROW_W*i+:DROW_W];
        col = dec_cols[DROW_W*i+:DROW_W];

        // A rows load on A-load steps in their mask and hold otherwise
        if (valid && aload && row_mask[i]) begin
          if (sparse)
            check_sparse_row(i, fmt_a, zero_high, line_a[LINE_W*i+:LINE_W],
                             line_a2[LINE_W*i+:LINE_W], row);
          else begin
            checks++;
            if (row[DR_XSLOT+:DEC_SLOTS*DEC_SLOT_W] != 0 || row[DR_IDX+:SPIDX_W] != 0)
              fail($sformatf("dense row %0d: extra slots or index field not zero", i));
          end
        end else begin
          checks++;
          if (row != rows_last[DROW_W*i+:DROW_W])
            fail($sformatf("row %0d changed without an A-load step", i));
        end

        // Index bits load on sparse steps only
        if (valid && col_mask[i] && sparse)
          check_sparse_col(i, fmt_b, line_b[LINE_W*i+:LINE_W], line_idx[SPIDX_W*i+:SPIDX_W], col);
        else begin
          checks++;
          if (col[DR_IDX+:SPIDX_W] != col_index_last[i])
            fail($sformatf("column %0d index bits changed without a sparse step", i));
        end
      end
      if (failed == failed_before) passed++;
      else failed_steps++;
    end

    $display("%0d checks on %0d sparse rows (%0d with the upper line past K) and %0d sparse columns",
             checks, sparse_rows, zero_high_rows, sparse_cols);
    $display("%0d special and %0d subnormal terms seen", special_terms, subnormal_terms);
    if (sparse_rows == 0 || zero_high_rows == 0 || sparse_cols == 0 || special_terms == 0 ||
        subnormal_terms == 0) begin
      fail("stimulus missed a case it must cover");
      failed_steps++;
    end
    $display("%0d passed, %0d failed", passed, failed_steps);
    if (failed != 0) $fatal(1, "unpack tests failed");
    $finish;
  end

endmodule
