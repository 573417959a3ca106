// Decodes the A and B lines of each step into the internal row form and
// registers them for the lane grid, one cycle after the lines arrive. A rows
// and their block scales load only on the first step of a tj sweep and are
// held for the rest of it, B columns load on every step, and nothing loads on
// a bubble or for a lane row or column that the step masks off. A sparse
// A-load step brings two lines per row, and a sparse step brings the index
// bits of every B column.
module tmx_unpack (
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
  output wire m_dec_valid;
  output wire m_dec_aload;
  output wire [LANES*DROW_W-1:0] m_dec_rows;
  output wire [LANES*DROW_W-1:0] m_dec_cols;
  output wire [TAG_W-1:0] m_dec_tag;

  localparam integer NIBBLE_W = DEC_SLOT_W / 2;

  reg valid_reg;
  reg aload_reg;
  reg [TAG_W-1:0] tag_reg;

  wire [LANES-1:0] row_mask = s_line_tag[T_ROWM+:LANES];
  wire [LANES-1:0] col_mask = s_line_tag[T_COLM+:LANES];
  wire [FMT_W-1:0] fmt_a = s_line_tag[T_FMT_A+:FMT_W];
  wire [FMT_W-1:0] fmt_b = s_line_tag[T_FMT_B+:FMT_W];
  wire khalf = s_line_tag[T_KHALF];
  wire sparse = s_line_tag[T_SPARSE];
  wire zero_high = s_line_tag[T_SPZHI];

  // Step control
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= 1'b0;
      aload_reg <= 1'b0;
    end else begin
      valid_reg <= s_line_valid;
      aload_reg <= s_line_valid && s_line_aload;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      tag_reg <= {TAG_W{1'b0}};
    end else if (s_line_valid) begin
      tag_reg <= s_line_tag;
    end
  end

  assign m_dec_valid = valid_reg;
  assign m_dec_aload = aload_reg;
  assign m_dec_tag   = tag_reg;

  genvar i, j, t, g;
  generate
    // A rows. Zero terms load as zero rather than keeping the old operand,
    // because B changes on every step of the sweep and a held non-zero A
    // operand would keep its multiplier switching.
    for (i = 0; i < LANES; i = i + 1) begin : g_row
      wire [DROW_W-1:0] row_next;
      wire [2*DEC_SLOTS-1:0] unused_hold;
      reg [DROW_W-1:0] row_reg;

      tmx_unpack_line #(
          .LANES (LANES),
          .SPM_KB(SPM_KB),
          .COLUMN(0)
      ) u_line (
          .fmt      (fmt_a),
          .khalf    (khalf),
          .sparse   (sparse),
          .zero_high(zero_high),
          .line     (s_line_a[LINE_W*i+:LINE_W]),
          .line_high(s_line_a2[LINE_W*i+:LINE_W]),
          .index    ({SPIDX_W{1'b0}}),
          .scale    (s_scale_a[2*E8M0_W*i+:2*E8M0_W]),
          .row      (row_next),
          .hold     (unused_hold)
      );

      always @(posedge clk) begin
        if (s_line_valid && s_line_aload && row_mask[i]) begin
          row_reg <= row_next;
        end
      end

      assign m_dec_rows[DROW_W*i+:DROW_W] = row_reg;
    end

    // B columns. The nibbles, sign and exponent of a zero term keep their old
    // value, so sparse B costs no operand toggles. The zero and special flags
    // load every step and the lane discards whatever the held fields give.
    for (j = 0; j < LANES; j = j + 1) begin : g_col
      wire [DROW_W-1:0] col_next;
      wire [2*DEC_SLOTS-1:0] hold;
      wire load = s_line_valid && col_mask[j];

      tmx_unpack_line #(
          .LANES (LANES),
          .SPM_KB(SPM_KB),
          .COLUMN(1)
      ) u_line (
          .fmt      (fmt_b),
          .khalf    (khalf),
          .sparse   (sparse),
          .zero_high(1'b0),
          .line     (s_line_b[LINE_W*j+:LINE_W]),
          .line_high({LINE_W{1'b0}}),
          .index    (s_idx[SPIDX_W*j+:SPIDX_W]),
          .scale    (s_scale_b[2*E8M0_W*j+:2*E8M0_W]),
          .row      (col_next),
          .hold     (hold)
      );

      for (t = 0; t < 2 * DEC_SLOTS; t = t + 1) begin : g_nibble
        localparam integer BASE = DR_SLOT + NIBBLE_W * t;
        reg [NIBBLE_W-1:0] nibble_reg;

        always @(posedge clk) begin
          if (load && !hold[t]) begin
            nibble_reg <= col_next[BASE+:NIBBLE_W];
          end
        end

        assign m_dec_cols[DROW_W*j+BASE+:NIBBLE_W] = nibble_reg;
      end

      for (t = 0; t < DEC_TERMS; t = t + 1) begin : g_term
        localparam integer BASE = DR_TERM + DEC_TERM_W * t;
        wire zero_next = col_next[BASE+DT_ZERO];
        reg [DEC_EXP_W-1:0] exp_reg;
        reg sign_reg;
        reg zero_reg;
        reg inf_reg;
        reg nan_reg;

        always @(posedge clk) begin
          if (load) begin
            zero_reg <= zero_next;
            inf_reg  <= col_next[BASE+DT_INF];
            nan_reg  <= col_next[BASE+DT_NAN];
            if (!zero_next) begin
              exp_reg  <= col_next[BASE+DT_EXP+:DEC_EXP_W];
              sign_reg <= col_next[BASE+DT_SIGN];
            end
          end
        end

        assign m_dec_cols[DROW_W*j+BASE+DT_EXP+:DEC_EXP_W] = exp_reg;
        assign m_dec_cols[DROW_W*j+BASE+DT_SIGN] = sign_reg;
        assign m_dec_cols[DROW_W*j+BASE+DT_ZERO] = zero_reg;
        assign m_dec_cols[DROW_W*j+BASE+DT_INF] = inf_reg;
        assign m_dec_cols[DROW_W*j+BASE+DT_NAN] = nan_reg;
      end

      for (g = 0; g < DEC_GRP; g = g + 1) begin : g_group
        localparam integer BASE = DR_GRP + DEC_GRP_W * g;
        reg [DEC_GRP_W-1:0] group_reg;

        always @(posedge clk) begin
          if (load) begin
            group_reg <= col_next[BASE+:DEC_GRP_W];
          end
        end

        assign m_dec_cols[DROW_W*j+BASE+:DEC_GRP_W] = group_reg;
      end

      // Index bits load on sparse steps only and are held on dense ones,
      // which do not read the index store
      reg [SPIDX_W-1:0] index_reg;

      always @(posedge clk) begin
        if (load && sparse) begin
          index_reg <= col_next[DR_IDX+:SPIDX_W];
        end
      end

      assign m_dec_cols[DROW_W*j+DR_XSLOT+:DEC_SLOTS*DEC_SLOT_W] = {DEC_SLOTS * DEC_SLOT_W{1'b0}};
      assign m_dec_cols[DROW_W*j+DR_IDX+:SPIDX_W] = index_reg;

      wire unused_col = ^col_next[DR_XSLOT+:DEC_SLOTS*DEC_SLOT_W];
    end
  endgenerate

endmodule
