// Assertions bound to tmx_unpack
module tmx_unpack_sva (
    clk,
    rst_n,
    flush,
    s_line_valid,
    s_line_aload,
    s_line_b,
    s_line_tag,
    m_dec_valid,
    m_dec_aload,
    m_dec_rows,
    m_dec_cols,
    m_dec_tag
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire s_line_valid;
  input wire s_line_aload;
  input wire [LANES*LINE_W-1:0] s_line_b;
  input wire [TAG_W-1:0] s_line_tag;
  input wire m_dec_valid;
  input wire m_dec_aload;
  input wire [LANES*DROW_W-1:0] m_dec_rows;
  input wire [LANES*DROW_W-1:0] m_dec_cols;
  input wire [TAG_W-1:0] m_dec_tag;

  wire [LANES-1:0] row_mask = m_dec_tag[T_ROWM+:LANES];
  wire [LANES-1:0] col_mask = m_dec_tag[T_COLM+:LANES];
  wire int8_b = (m_dec_tag[T_FMT_B+:FMT_W] == FMT_INT8);
  wire fp8_b = (m_dec_tag[T_FMT_B+:FMT_W] == FMT_E4M3) || (m_dec_tag[T_FMT_B+:FMT_W] == FMT_E5M2);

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
  assert property (@(posedge clk) disable iff (!rst_n) $past(flush) |-> !m_dec_valid);

  a_aload_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_dec_aload |-> m_dec_valid);

  a_tag_follows :
  assert property (@(posedge clk) disable iff (!rst_n) m_dec_valid |-> m_dec_tag == $past(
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

  genvar i, t;
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_lane
      wire [DROW_W-1:0] row = m_dec_rows[DROW_W*i+:DROW_W];
      wire [DROW_W-1:0] col = m_dec_cols[DROW_W*i+:DROW_W];
      wire [DEC_GRP_TERMS-1:0] row_zero;
      wire [DEC_GRP_TERMS-1:0] col_zero;
      wire [DEC_GRP_TERMS-1:0] row_slot_clear;
      wire [DEC_GRP_TERMS-1:0] line_byte_zero;
      wire [DEC_GRP_TERMS-1:0] line_fp8_zero;
      reg [DEC_GRP_TERMS-1:0] col_byte_zero;
      reg [DEC_GRP_TERMS-1:0] col_fp8_zero;

      for (t = 0; t < DEC_GRP_TERMS; t = t + 1) begin : g_term
        // A zero B term keeps its old operand
        wire [DEC_SLOT_W-1:0] col_slot = col[DR_SLOT+DEC_SLOT_W*t+:DEC_SLOT_W];
        reg  [DEC_SLOT_W-1:0] col_slot_last;

        always @(posedge clk) begin
          col_slot_last <= col_slot;
        end

        a_col_zero_held :
        assert property (@(posedge clk) disable iff (!rst_n)
            m_dec_valid && col_mask[i] && col_zero[t] |-> col_slot == col_slot_last);

        assign row_zero[t] = row[DR_TERM+DEC_TERM_W*t+DT_ZERO];
        assign col_zero[t] = col[DR_TERM+DEC_TERM_W*t+DT_ZERO];
        assign row_slot_clear[t] = !row_zero[t] ||
            (row[DR_SLOT+DEC_SLOT_W*t+:DEC_SLOT_W] == {DEC_SLOT_W{1'b0}});
        assign line_byte_zero[t] =
            (s_line_b[LINE_W*i+DEC_SLOT_W*t+:DEC_SLOT_W] == {DEC_SLOT_W{1'b0}});
        assign line_fp8_zero[t] =
            (s_line_b[LINE_W*i+DEC_SLOT_W*t+:DEC_SLOT_W-1] == {(DEC_SLOT_W - 1) {1'b0}});
      end

      always @(posedge clk) begin
        col_byte_zero <= line_byte_zero;
        col_fp8_zero  <= line_fp8_zero;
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

      // Zero A terms are loaded as zero, not held
      a_row_zero_loaded :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_aload && row_mask[i] |-> &row_slot_clear);

      a_row_group_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_valid && row_mask[i] |-> row[DR_GRP+DG_ZERO] == &row_zero);

      a_col_group_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_valid && col_mask[i] |-> col[DR_GRP+DG_ZERO] == &col_zero);

      a_col_zero_flags :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_valid && col_mask[i] && int8_b |-> col_zero == col_byte_zero);

      // Both signs of an FP8 zero are zero
      a_col_fp8_zero_flags :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_dec_valid && col_mask[i] && fp8_b |-> col_zero == col_fp8_zero);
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
    .s_line_b    (s_line_b),
    .s_line_tag  (s_line_tag),
    .m_dec_valid (m_dec_valid),
    .m_dec_aload (m_dec_aload),
    .m_dec_rows  (m_dec_rows),
    .m_dec_cols  (m_dec_cols),
    .m_dec_tag   (m_dec_tag)
);
