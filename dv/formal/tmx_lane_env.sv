// Lane (0, 0) fed as in the design, from raw bytes through tmx_unpack and
// the step control of tmx_array, against the specification's group sums of
// those bytes. FREE_CONTROL = 0 starts a new A sweep every cycle, and
// FREE_CONTROL = 1 leaves bubbles, held A rows, masks and half skips free.
// FORMATS bits: 0 INT8, 1 FP8 and MXFP8, 2 FP4 and MXFP4. SPARSE = 1 makes
// every sweep a 2:4 sparse one, and SPARSE = 2 picks dense or sparse freely
// for each sweep.
module tmx_lane_env (
    clk,
    rst_n,
    in_valid,
    in_aload,
    in_row,
    in_col,
    in_live,
    in_sparse,
    in_fmt_a,
    in_fmt_b,
    in_a,
    in_a_high,
    in_b,
    in_index,
    in_a_scales,
    in_b_scales
);

  parameter integer LANES = 2;
  parameter integer SPM_KB = 16;
  parameter integer MULTS = 2;
  parameter integer FREE_CONTROL = 1;
  parameter integer FORMATS = 7;
  // Multiplier outputs of INT8 steps cut loose and tied to the
  // specification's products
  parameter integer CUT_INT8 = 0;
  parameter integer SPARSE = 0;

  `include "tmx_defs.vh"

  localparam integer RAW_W = 8 * MULTS;
  localparam integer SCALES_W = 2 * E8M0_W;
  localparam integer PROD_W = 2 * (DEC_SLOT_W + 1);
  localparam integer LAT = ARRAY_LAT + 1;
  localparam [5:0] MODE_INT8 = 6'b000001;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_aload;
  input wire in_row;
  input wire in_col;
  input wire [1:0] in_live;
  input wire in_sparse;
  input wire [FMT_W-1:0] in_fmt_a;
  input wire [FMT_W-1:0] in_fmt_b;
  input wire [RAW_W-1:0] in_a;
  input wire [RAW_W-1:0] in_a_high;
  input wire [RAW_W-1:0] in_b;
  input wire [2*MULTS-1:0] in_index;
  input wire [SCALES_W-1:0] in_a_scales;
  input wire [SCALES_W-1:0] in_b_scales;

  // Step as the scratchpad read presents it
  wire step_valid = (FREE_CONTROL == 0) ? 1'b1 : in_valid;
  wire step_aload = (FREE_CONTROL == 0) ? 1'b1 : in_aload;
  wire step_row = (FREE_CONTROL == 0) ? 1'b1 : in_row;
  wire step_col = (FREE_CONTROL == 0) ? 1'b1 : in_col;
  wire [1:0] step_live = (FREE_CONTROL == 0) ? 2'b11 : in_live;

  // Formats hold for a sweep, and the raw A row of the specification loads
  // where tmx_unpack loads its decoded row
  reg have_a_reg;
  reg [RAW_W-1:0] a_row_reg;
  reg [RAW_W-1:0] a_high_reg;
  reg [SCALES_W-1:0] a_scales_reg;
  reg [FMT_W-1:0] fmt_a_reg;
  reg [FMT_W-1:0] fmt_b_reg;
  reg sparse_reg;

  wire new_sweep = step_valid && step_aload;
  wire a_take = new_sweep && step_row;
  wire [FMT_W-1:0] fmt_a = new_sweep ? in_fmt_a : fmt_a_reg;
  wire [FMT_W-1:0] fmt_b = new_sweep ? in_fmt_b : fmt_b_reg;
  wire [RAW_W-1:0] a_row = a_take ? in_a : a_row_reg;
  wire [RAW_W-1:0] a_high = a_take ? in_a_high : a_high_reg;
  wire sweep_sparse = (SPARSE == 0) ? 1'b0 : (SPARSE == 1) ? 1'b1 : in_sparse;
  wire sparse = new_sweep ? sweep_sparse : sparse_reg;
  wire [SCALES_W-1:0] a_scales = a_take ? in_a_scales : a_scales_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      have_a_reg <= 1'b0;
    end else if (new_sweep) begin
      have_a_reg <= step_row;
    end
  end

  always @(posedge clk) begin
    if (new_sweep) begin
      fmt_a_reg  <= in_fmt_a;
      fmt_b_reg  <= in_fmt_b;
      sparse_reg <= sweep_sparse;
    end
  end

  always @(posedge clk) begin
    if (a_take) begin
      a_row_reg <= in_a;
      a_high_reg <= in_a_high;
      a_scales_reg <= in_a_scales;
    end
  end

  // Unpack. The step's bytes open line 0 of A and of B, and the rest is zero.
  // A sparse A row of this small lane takes its upper bytes from line 0 too,
  // as tmx_array feeds a lane of fewer than 32 multipliers.
  wire [RAW_W-1:0] line_a_high = sparse ? in_a_high : {RAW_W{1'b0}};
  wire [LANES*LINE_W-1:0] line_a = {{(LANES * LINE_W - 2 * RAW_W) {1'b0}}, line_a_high, in_a};
  wire [IDX_LINE_W-1:0] line_idx = {{(IDX_LINE_W - 2 * MULTS) {1'b0}}, in_index};
  wire [LANES*LINE_W-1:0] line_b = {{(LANES * LINE_W - RAW_W) {1'b0}}, in_b};
  wire [SCL_LINE_W-1:0] scale_a = {{(SCL_LINE_W - SCALES_W) {1'b0}}, in_a_scales};
  wire [SCL_LINE_W-1:0] scale_b = {{(SCL_LINE_W - SCALES_W) {1'b0}}, in_b_scales};
  reg [TAG_W-1:0] tag;

  always @* begin
    tag = '0;
    tag[T_ROWM] = step_row;
    tag[T_COLM] = step_col;
    tag[T_FMT_A+:FMT_W] = fmt_a;
    tag[T_FMT_B+:FMT_W] = fmt_b;
    tag[T_SPARSE] = sparse;
  end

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
      .flush       (1'b0),
      .s_line_valid(step_valid),
      .s_line_aload(step_aload),
      .s_line_a    (line_a),
      .s_line_b    (line_b),
      .s_line_tag  (tag),
      .s_line_a2   ({(LANES * LINE_W) {1'b0}}),
      .s_idx       (line_idx),
      .s_scale_a   (scale_a),
      .s_scale_b   (scale_b),
      .m_dec_valid (dec_valid),
      .m_dec_aload (dec_aload),
      .m_dec_rows  (dec_rows),
      .m_dec_cols  (dec_cols),
      .m_dec_tag   (dec_tag)
  );

  // Step control of tmx_array for one lane. Group skips are free here, so
  // live stands for the zero-group decision of the array.
  reg [1:0] dec_live_reg;
  reg [1:0] a_pend_reg;
  reg [ARRAY_LAT-1:0] valid_reg;
  reg [1:0] live_reg[0:ARRAY_LAT-1];

  always @(posedge clk) begin
    dec_live_reg <= step_live;
  end

  wire [FMT_W-1:0] dec_fmt_a = dec_tag[T_FMT_A+:FMT_W];
  wire dec_fp8 = (dec_fmt_a == FMT_E4M3) || (dec_fmt_a == FMT_E5M2) ||
      (dec_fmt_a == FMT_MXE4M3) || (dec_fmt_a == FMT_MXE5M2);
  wire dec_split = (dec_fmt_a == FMT_FP4) || (dec_fmt_a == FMT_MXFP4) ||
      (dec_tag[T_SPARSE] && dec_fp8);
  wire active = dec_valid && dec_tag[T_ROWM] && dec_tag[T_COLM];
  wire [1:0] live = {2{active}} & (dec_split ? dec_live_reg : {2{dec_live_reg[0]}});
  wire [1:0] a_load = live & ({2{dec_aload}} | a_pend_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      a_pend_reg <= 2'b11;
      valid_reg  <= '0;
    end else begin
      if (dec_valid) a_pend_reg <= (a_pend_reg | {2{dec_aload}}) & ~a_load;
      valid_reg <= {valid_reg[ARRAY_LAT-2:0], dec_valid};
    end
  end

  always @(posedge clk) begin
    if (dec_valid) live_reg[0] <= live;
    for (int k = 1; k < ARRAY_LAT; k++) begin
      if (valid_reg[k-1]) live_reg[k] <= live_reg[k-1];
    end
  end

  // Lane
  wire [DROW_W-1:0] row = dec_rows[0+:DROW_W];
  wire [DROW_W-1:0] col = dec_cols[0+:DROW_W];
  wire [DEC_GRP*E8M0_W-1:0] lane_a_scales;
  wire [DEC_GRP*E8M0_W-1:0] lane_b_scales;
  wire [GS_LANE_W-1:0] lane_gs;

  genvar g, s;
  generate
    for (g = 0; g < DEC_GRP; g = g + 1) begin : g_group
      assign lane_a_scales[E8M0_W*g+:E8M0_W] = row[DR_GRP+DEC_GRP_W*g+DG_SCALE+:E8M0_W];
      assign lane_b_scales[E8M0_W*g+:E8M0_W] = col[DR_GRP+DEC_GRP_W*g+DG_SCALE+:E8M0_W];
    end
  endgenerate

  tmx_lane #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .MULTS (MULTS)
  ) u_lane (
      .clk       (clk),
      .a_load    (a_load),
      .b_load    (live),
      .mult_load ({2{valid_reg[0]}} & live_reg[0]),
      .align_load({2{valid_reg[1]}} & live_reg[1]),
      .sum_load  ({2{valid_reg[2]}} & live_reg[2]),
      .s_fmt_a   (dec_fmt_a),
      .s_sparse  (dec_tag[T_SPARSE]),
      .s_a       (row[DR_SLOT+:MULTS*DEC_SLOT_W]),
      .s_a_high  (row[DR_SLOT+MULTS*DEC_SLOT_W+:MULTS*DEC_SLOT_W]),
      .s_b       (col[DR_SLOT+:MULTS*DEC_SLOT_W]),
      .s_index   (col[DR_IDX+:2*MULTS]),
      .s_a_terms (row[DR_TERM+:2*MULTS*DEC_TERM_W]),
      .s_b_terms (col[DR_TERM+:2*MULTS*DEC_TERM_W]),
      .s_a_scales(lane_a_scales),
      .s_b_scales(lane_b_scales),
      .m_gs      (lane_gs)
  );

  // Specification of the raw bytes, one cycle ahead of the lane
  wire [GS_LANE_W-1:0] expected;

  tmx_lane_spec #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .MULTS (MULTS)
  ) u_spec (
      .fmt_a       (fmt_a),
      .fmt_b       (fmt_b),
      .sparse      (sparse),
      .a_bytes     (a_row),
      .a_high_bytes(a_high),
      .b_bytes     (in_b),
      .index       (in_index),
      .a_scales    (a_scales),
      .b_scales    (in_b_scales),
      .gs          (expected)
  );

  wire pair_legal;

  tmx_lane_sum_check #(
      .LANES  (LANES),
      .SPM_KB (SPM_KB),
      .DELAY  (LAT),
      .FORMATS(FORMATS)
  ) u_sums (
      .clk       (clk),
      .rst_n     (rst_n),
      .fmt_a     (fmt_a),
      .fmt_b     (fmt_b),
      .expected  (expected),
      .lane_gs   (lane_gs),
      .out_valid (rst_n && valid_reg[ARRAY_LAT-1]),
      .out_live  (live_reg[ARRAY_LAT-1]),
      .pair_legal(pair_legal)
  );

  // A sweep keeps its lane row mask, so a live row has its A row. Sparse
  // sweeps come in INT8 and the plain FP8 pairs only.
  wire sparse_legal = !sparse || (fmt_a == FMT_INT8) || (fmt_a == FMT_E4M3) || (fmt_a == FMT_E5M2);
  wire step_ok = !step_valid ||
      (pair_legal && sparse_legal && (new_sweep || step_row == have_a_reg));

  a_step_legal :
  assume property (@(posedge clk) !rst_n || step_ok);

  // INT8 multipliers, abstracted. Each slot's product is cut from its
  // multiplier and equals the specification's product of the step's bytes
  // wherever the slot registers hold those bytes, which is asserted here.
  // tmx_lane_mult proves that the multiplier gives that product of its
  // registers. A B byte of zero leaves the column register and the product
  // free, because tmx_unpack holds the old byte of a zero term.
  generate
    if (CUT_INT8 != 0) begin : g_cut
      reg [2*RAW_W-1:0] bytes_dec_reg;
      reg [2*RAW_W-1:0] bytes_reg;
      reg [1:0] int8_reg;

      always @(posedge clk) begin
        bytes_dec_reg <= {in_b, u_spec.a_pick};
        bytes_reg <= bytes_dec_reg;
        int8_reg <= {int8_reg[0], step_valid && step_row && step_col && fmt_a == FMT_INT8};
      end

      wire mult_stage = rst_n && valid_reg[0] && live_reg[0][0] && int8_reg[1];

      a_int8_mode :
      assert property (@(posedge clk) !mult_stage || (u_lane.mode_reg == MODE_INT8));

      for (s = 0; s < MULTS; s = s + 1) begin : g_slot
        reg [PROD_W-1:0] product_dec_reg;
        reg [PROD_W-1:0] product_reg;
        wire [7:0] a_byte = bytes_reg[8*s+:8];
        wire [7:0] b_byte = bytes_reg[RAW_W+8*s+:8];
        wire b_held = (b_byte == 8'h00);

        always @(posedge clk) begin
          product_dec_reg <= PROD_W'(u_spec.int8_product[s]);
          product_reg <= product_dec_reg;
        end

        a_int8_a_byte :
        assert property (@(posedge clk) !mult_stage ||
            (u_lane.a_reg[DEC_SLOT_W*s+:DEC_SLOT_W] == a_byte));

        a_int8_b_byte :
        assert property (@(posedge clk) !mult_stage || b_held ||
            (u_lane.b_reg[DEC_SLOT_W*s+:DEC_SLOT_W] == b_byte));

        m_int8_product :
        assume property (@(posedge clk) !mult_stage || b_held ||
            (u_lane.g_mult[s].full == product_reg));
      end
    end
  endgenerate

endmodule
