// Assertions bound to tmx_unpack
module tmx_unpack_sva (
    clk,
    rst_n,
    flush,
    s_line_valid,
    s_line_aload,
    s_line_a,
    s_line_b,
    s_line_tag,
    s_line_a2,
    s_idx,
    s_scale_a,
    s_scale_b,
    m_dec_valid,
    m_dec_aload,
    m_dec_rows,
    m_dec_cols,
    m_dec_tag
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  localparam integer NIBBLES = 2 * DEC_SLOTS;
  localparam integer WIDE_TERMS = 8;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire s_line_valid;
  input wire s_line_aload;
  input wire [LANES*LINE_W-1:0] s_line_a;
  input wire [LANES*LINE_W-1:0] s_line_b;
  input wire [TAG_W-1:0] s_line_tag;
  input wire [LANES*LINE_W-1:0] s_line_a2;
  input wire [IDX_LINE_W-1:0] s_idx;
  input wire [SCL_LINE_W-1:0] s_scale_a;
  input wire [SCL_LINE_W-1:0] s_scale_b;
  input wire m_dec_valid;
  input wire m_dec_aload;
  input wire [LANES*DROW_W-1:0] m_dec_rows;
  input wire [LANES*DROW_W-1:0] m_dec_cols;
  input wire [TAG_W-1:0] m_dec_tag;

  // Format rules, written from the decoded-row layout
  function automatic bit is_mx(input logic [FMT_W-1:0] fmt);
    return fmt == FMT_MXE4M3 || fmt == FMT_MXE5M2 || fmt == FMT_MXFP4;
  endfunction

  function automatic bit is_fp4(input logic [FMT_W-1:0] fmt);
    return fmt == FMT_FP4 || fmt == FMT_MXFP4;
  endfunction

  function automatic bit is_byte(input logic [FMT_W-1:0] fmt);
    return fmt == FMT_INT8 || fmt == FMT_E4M3 || fmt == FMT_E5M2 || fmt == FMT_MXE4M3 ||
        fmt == FMT_MXE5M2;
  endfunction

  function automatic bit is_wide(input logic [FMT_W-1:0] fmt);
    return fmt == FMT_FP16 || fmt == FMT_BF16;
  endfunction

  // A sparse row of A carries 64 terms from two lines
  function automatic int terms_used(input logic [FMT_W-1:0] fmt, input bit sparse_row);
    if (sparse_row) return DEC_TERMS;
    if (is_fp4(fmt)) return DEC_TERMS;
    if (is_byte(fmt)) return DEC_SLOTS;
    if (is_wide(fmt)) return WIDE_TERMS;
    return 0;
  endfunction

  // Term that owns nibble n, or -1 when the nibble must always be zero
  function automatic int nibble_owner(input logic [FMT_W-1:0] fmt, input int n);
    if (is_fp4(fmt)) return n;
    if (is_byte(fmt)) return n / 2;
    if (fmt == FMT_FP16) return n / 8;
    if (fmt == FMT_BF16 && (n / 2) % 4 == 0) return n / 8;
    return -1;
  endfunction

  // Zero flags from the raw line: both signs of zero count, INT8 has one zero
  function automatic logic [DEC_TERMS-1:0] zero_terms(input logic [FMT_W-1:0] fmt, input logic half,
                                                      input logic [LINE_W-1:0] line);
    logic [DEC_TERMS-1:0] zero = '1;
    for (int t = 0; t < DEC_TERMS; t++) begin
      if (fmt == FMT_INT8 && t < DEC_SLOTS) zero[t] = (line[8*t+:8] == 8'd0);
      else if (is_byte(fmt) && t < DEC_SLOTS) zero[t] = (line[8*t+:7] == 7'd0);
      else if (is_fp4(fmt)) zero[t] = (line[4*t+:3] == 3'd0);
      else if (is_wide(fmt) && t < WIDE_TERMS) zero[t] = (line[16*(8*half+t)+:15] == 15'd0);
    end
    return zero;
  endfunction

  // Zero flags of a sparse row of A: lower line terms 0 to 31, upper line
  // terms 32 to 63, and an upper line past K reads as zeros
  function automatic logic [DEC_TERMS-1:0] zero_terms_sparse(
      input logic [FMT_W-1:0] fmt, input logic [LINE_W-1:0] line,
      input logic [LINE_W-1:0] line_high, input logic zero_high);
    logic [DEC_TERMS-1:0] zero = '1;
    for (int t = 0; t < DEC_TERMS; t++) begin
      logic [7:0] value = (t < DEC_SLOTS) ? line[8*t+:8] : line_high[8*(t-DEC_SLOTS)+:8];
      if (t >= DEC_SLOTS && zero_high) value = 8'd0;
      zero[t] = (fmt == FMT_INT8) ? (value == 8'd0) : (value[6:0] == 7'd0);
    end
    return zero;
  endfunction

  // Layout rules that hold for every decoded row or column. Bit 0: a zero
  // term of a row has zero nibbles, sign and exponent. 1: unused terms are
  // zero with no special flag. 2, 3: group zero and special flags. 4: scales
  // of unscaled groups are 127. 5: at most one of zero, infinity, NaN. 6:
  // nibbles of a row that no term owns are zero. 7: nonzero INT8 terms have
  // sign and exponent 0. 8: every nonzero finite floating-point significand
  // has its leading one in place, and FP16 quads repeat their parts in the
  // operand's order. 9: the extra slots are zero in columns and in dense
  // rows, and the index field is zero in rows. Columns hold the fields of
  // zero terms, so bits 0 and 6 are checked on rows only. On sparse steps
  // terms 32 to 63 of a row sit in the extra slots, INT8 rows form one group
  // over all 64 terms, and FP8 columns two groups of 16 kept values.
  localparam integer RULES = 10;

  // Operand slot of byte term t, in the extra slots for terms 32 to 63
  function automatic logic [DEC_SLOT_W-1:0] byte_slot(input logic [DROW_W-1:0] row, input int t);
    if (t >= DEC_SLOTS) return row[DR_XSLOT+DEC_SLOT_W*(t-DEC_SLOTS)+:DEC_SLOT_W];
    return row[DR_SLOT+DEC_SLOT_W*t+:DEC_SLOT_W];
  endfunction

  function automatic bit significand_fault(
      input logic [FMT_W-1:0] fmt, input logic [DROW_W-1:0] row, input int t, input bit column);
    logic [DEC_SLOT_W-1:0] slot [4];
    logic [DEC_SLOT_W-1:0] low;
    logic [DEC_SLOT_W-1:0] high;
    for (int q = 0; q < 4; q++) slot[q] = row[DR_SLOT+DEC_SLOT_W*((4*t+q)%DEC_SLOTS)+:DEC_SLOT_W];
    if (is_fp4(fmt)) begin
      logic [3:0] nibble = row[DR_SLOT+4*t+:4];
      return nibble[3:1] != 3'b001;
    end
    if (is_byte(fmt) && fmt != FMT_INT8) begin
      logic [DEC_SLOT_W-1:0] value = byte_slot(row, t);
      return value[DEC_SLOT_W-1:3] != 5'b00001;
    end
    if (fmt == FMT_BF16) return !slot[0][DEC_SLOT_W-1];
    if (fmt == FMT_FP16) begin
      low  = slot[0];
      high = column ? slot[1] : slot[2];
      if (column && (slot[2] != low || slot[3] != high)) return 1;
      if (!column && (slot[1] != low || slot[3] != high)) return 1;
      return high[DEC_SLOT_W-1:2] != 6'b000001;
    end
    return 0;
  endfunction

  function automatic logic [RULES-1:0] row_faults(input logic [FMT_W-1:0] fmt,
                                                  input logic [DROW_W-1:0] row, input bit column,
                                                  input bit sparse);
    logic [RULES-1:0] fault = '0;
    logic [DEC_TERMS-1:0] zero;
    logic [DEC_TERMS-1:0] special;
    bit sparse_row = sparse && !column;
    for (int t = 0; t < DEC_TERMS; t++) begin
      logic [DEC_TERM_W-1:0] term = row[DR_TERM+DEC_TERM_W*t+:DEC_TERM_W];
      zero[t] = term[DT_ZERO];
      special[t] = term[DT_INF] || term[DT_NAN];
      if (t >= terms_used(fmt, sparse_row) && (!term[DT_ZERO] || term[DT_INF] || term[DT_NAN]))
        fault[1] = 1;
      if (int'(term[DT_ZERO]) + int'(term[DT_INF]) + int'(term[DT_NAN]) > 1) fault[5] = 1;
      if (fmt == FMT_INT8 && !term[DT_ZERO] && (term[DT_SIGN] || term[DT_EXP+:DEC_EXP_W] != 0))
        fault[7] = 1;
      if (!column && term[DT_ZERO] && (term[DT_SIGN] || term[DT_EXP+:DEC_EXP_W] != 0)) fault[0] = 1;
      if (t < terms_used(
              fmt, sparse_row
          ) && !term[DT_ZERO] && !term[DT_INF] && !term[DT_NAN] && significand_fault(
              fmt, row, t, column
          ))
        fault[8] = 1;
      if (sparse_row && t >= DEC_SLOTS && term[DT_ZERO] && byte_slot(row, t) != 0) fault[0] = 1;
    end
    if ((column || !sparse) && row[DR_XSLOT+:DEC_SLOTS*DEC_SLOT_W] != 0) fault[9] = 1;
    if (!column && row[DR_IDX+:SPIDX_W] != 0) fault[9] = 1;
    if (!column) begin
      for (int n = 0; n < NIBBLES; n++) begin
        int owner = nibble_owner(fmt, n);
        logic [3:0] nibble = row[DR_SLOT+4*n+:4];
        if (owner < 0 && nibble != 0) fault[6] = 1;
        if (owner >= 0 && zero[owner] && nibble != 0) fault[0] = 1;
      end
    end
    for (int g = 0; g < DEC_GRP; g++) begin
      logic [DEC_GRP_W-1:0] group = row[DR_GRP+DEC_GRP_W*g+:DEC_GRP_W];
      bit scaled = is_mx(fmt) && (g == 0 || is_fp4(fmt));
      bit zero_expect = &zero[DEC_GRP_TERMS*g+:DEC_GRP_TERMS];
      bit special_expect = |special[DEC_GRP_TERMS*g+:DEC_GRP_TERMS];
      if (sparse_row && fmt == FMT_INT8) begin
        zero_expect = (g == 0) ? &zero : 1'b1;
        special_expect = 1'b0;
      end else if (sparse && column && fmt != FMT_INT8) begin
        zero_expect = &zero[DEC_GRP_TERMS/2*g+:DEC_GRP_TERMS/2];
        special_expect = |special[DEC_GRP_TERMS/2*g+:DEC_GRP_TERMS/2];
      end
      if (group[DG_ZERO] != zero_expect) fault[2] = 1;
      if (group[DG_SPC] != special_expect) fault[3] = 1;
      if (!scaled && group[DG_SCALE+:E8M0_W] != E8M0_ONE) fault[4] = 1;
    end
    return fault;
  endfunction

  wire [LANES-1:0] row_mask = m_dec_tag[T_ROWM+:LANES];
  wire [LANES-1:0] col_mask = m_dec_tag[T_COLM+:LANES];
  wire [FMT_W-1:0] fmt_a = m_dec_tag[T_FMT_A+:FMT_W];
  wire [FMT_W-1:0] fmt_b = m_dec_tag[T_FMT_B+:FMT_W];
  wire sparse = m_dec_tag[T_SPARSE];
  wire line_sparse = s_line_tag[T_SPARSE];
  wire line_zero_high = s_line_tag[T_SPZHI];
  wire [FMT_W-1:0] line_fmt_a = s_line_tag[T_FMT_A+:FMT_W];
  wire [FMT_W-1:0] line_fmt_b = s_line_tag[T_FMT_B+:FMT_W];
  wire line_half = s_line_tag[T_KHALF];

  // Step control
  a_valid_follows :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      flush
  ) |-> m_dec_valid == $past(
      s_line_valid
  ));

  a_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n && flush) |-> !m_dec_valid);

  a_aload_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_dec_aload |-> m_dec_valid);

  a_tag_follows :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && m_dec_valid |-> m_dec_tag == $past(
      s_line_tag
  ));

  a_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_dec_valid |-> !$isunknown(m_dec_tag));

  // Holding on bubbles and within a sweep
  a_rows_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_line_valid && s_line_aload) |=> $stable(
      m_dec_rows
  ));

  a_cols_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !s_line_valid |=> $stable(m_dec_cols));

  genvar i, n;
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_lane
      wire [DROW_W-1:0] row = m_dec_rows[DROW_W*i+:DROW_W];
      wire [DROW_W-1:0] col = m_dec_cols[DROW_W*i+:DROW_W];
      wire [RULES-1:0] row_fault = row_faults(fmt_a, row, 1'b0, sparse);
      wire [RULES-1:0] col_fault = row_faults(fmt_b, col, 1'b1, sparse);
      wire [DEC_TERMS-1:0] row_zero;
      wire [DEC_TERMS-1:0] col_zero;
      logic [DEC_TERMS-1:0] row_zero_expect;
      logic [DEC_TERMS-1:0] col_zero_expect;
      logic [2*E8M0_W-1:0] row_scale_expect;
      logic [2*E8M0_W-1:0] col_scale_expect;
      logic [DROW_W-1:0] col_last;
      logic [SPIDX_W-1:0] col_index_expect;
      logic col_index_held;

      for (n = 0; n < DEC_TERMS; n = n + 1) begin : g_term
        assign row_zero[n] = row[DR_TERM+DEC_TERM_W*n+DT_ZERO];
        assign col_zero[n] = col[DR_TERM+DEC_TERM_W*n+DT_ZERO];
      end

      // Expected flags and scales, taken from the inputs of the loading step
      always_ff @(posedge clk) begin
        if (s_line_valid) begin
          col_zero_expect  <= zero_terms(line_fmt_b, line_half, s_line_b[LINE_W*i+:LINE_W]);
          col_scale_expect <= s_scale_b[2*E8M0_W*i+:2*E8M0_W];
          if (line_sparse) col_index_expect <= s_idx[SPIDX_W*i+:SPIDX_W];
          if (s_line_aload) begin
            row_zero_expect <= line_sparse ? zero_terms_sparse(
                line_fmt_a, s_line_a[LINE_W*i+:LINE_W], s_line_a2[LINE_W*i+:LINE_W], line_zero_high
            ) : zero_terms(
                line_fmt_a, line_half, s_line_a[LINE_W*i+:LINE_W]
            );
            row_scale_expect <= s_scale_a[2*E8M0_W*i+:2*E8M0_W];
          end
        end
        col_last <= col;
        col_index_held <= !(s_line_valid && line_sparse);
      end

      a_rows_known :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_valid && row_mask[i] |-> !$isunknown(
          row
      ));

      a_cols_known :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_valid && col_mask[i] |-> !$isunknown(
          col
      ));

      // Layout rules
      a_row_zero_slots :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_aload && row_mask[i] |-> !row_fault[0]);

      a_row_unused_terms :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_aload && row_mask[i] |-> !row_fault[1]);

      a_col_unused_terms :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_valid && col_mask[i] |-> !col_fault[1]);

      a_row_group_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_aload && row_mask[i] |-> !row_fault[2]);

      a_col_group_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_valid && col_mask[i] |-> !col_fault[2]);

      a_row_group_special :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_aload && row_mask[i] |-> !row_fault[3]);

      a_col_group_special :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_valid && col_mask[i] |-> !col_fault[3]);

      a_row_scale_one :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_aload && row_mask[i] |-> !row_fault[4]);

      a_col_scale_one :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_valid && col_mask[i] |-> !col_fault[4]);

      a_row_flags_exclusive :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_aload && row_mask[i] |-> !row_fault[5]);

      a_col_flags_exclusive :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_valid && col_mask[i] |-> !col_fault[5]);

      a_row_spare_slots :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_aload && row_mask[i] |-> !row_fault[6]);

      a_row_int8_terms :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_aload && row_mask[i] |-> !row_fault[7]);

      a_col_int8_terms :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_valid && col_mask[i] |-> !col_fault[7]);

      a_row_significands :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_aload && row_mask[i] |-> !row_fault[8]);

      a_col_significands :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_valid && col_mask[i] |-> !col_fault[8]);

      a_row_slot_fields :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_aload && row_mask[i] |-> !row_fault[9]);

      a_col_slot_fields :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_valid && col_mask[i] |-> !col_fault[9]);

      // Index bits of a sparse step's columns, from the index store
      a_col_index :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_valid && col_mask[i] && sparse |-> col[DR_IDX+:SPIDX_W] == col_index_expect);

      a_col_index_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          col_index_held |-> col[DR_IDX+:SPIDX_W] == col_last[DR_IDX+:SPIDX_W]);

      // Zero flags and scale pickup against the raw inputs
      a_row_zero_flags :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_aload && row_mask[i] |-> row_zero == row_zero_expect);

      a_col_zero_flags :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_valid && col_mask[i] |-> col_zero == col_zero_expect);

      a_row_scale_pickup :
      assert property (@(posedge clk) disable iff (!rst_n) m_dec_aload && row_mask[i] && is_mx(
          fmt_a
      ) |-> row[DR_GRP+DG_SCALE+:E8M0_W] == row_scale_expect[0+:E8M0_W] && (!is_fp4(
          fmt_a
      ) || row[DR_GRP+DEC_GRP_W+DG_SCALE+:E8M0_W] == row_scale_expect[E8M0_W+:E8M0_W]));

      a_col_scale_pickup :
      assert property (@(posedge clk) disable iff (!rst_n) m_dec_valid && col_mask[i] && is_mx(
          fmt_b
      ) |-> col[DR_GRP+DG_SCALE+:E8M0_W] == col_scale_expect[0+:E8M0_W] && (!is_fp4(
          fmt_b
      ) || col[DR_GRP+DEC_GRP_W+DG_SCALE+:E8M0_W] == col_scale_expect[E8M0_W+:E8M0_W]));

      // A zero B term keeps the old value of every nibble it owns, and a
      // nibble that no term owns is loaded as zero
      for (n = 0; n < NIBBLES; n = n + 1) begin : g_nibble
        wire [3:0] nibble = col[DR_SLOT+4*n+:4];
        wire [3:0] nibble_last = col_last[DR_SLOT+4*n+:4];
        wire [31:0] owner = nibble_owner(fmt_b, n);
        wire spare = $signed(owner) < 0;
        wire held = !spare && col_zero[owner[5:0]];

        a_col_zero_held :
        assert property (@(posedge clk) disable iff (!rst_n)
            m_dec_valid && col_mask[i] && held |-> nibble == nibble_last);

        a_col_spare_zero :
        assert property (@(posedge clk) disable iff (!rst_n)
            m_dec_valid && col_mask[i] && spare |-> nibble == 4'd0);
      end
    end
  endgenerate

endmodule

bind tmx_unpack tmx_unpack_sva #(
    .LANES (LANES),
    .SPM_KB(SPM_KB)
) u_unpack_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .s_line_valid(s_line_valid),
    .s_line_aload(s_line_aload),
    .s_line_a    (s_line_a),
    .s_line_b    (s_line_b),
    .s_line_tag  (s_line_tag),
    .s_line_a2   (s_line_a2),
    .s_idx       (s_idx),
    .s_scale_a   (s_scale_a),
    .s_scale_b   (s_scale_b),
    .m_dec_valid (m_dec_valid),
    .m_dec_aload (m_dec_aload),
    .m_dec_rows  (m_dec_rows),
    .m_dec_cols  (m_dec_cols),
    .m_dec_tag   (m_dec_tag)
);
