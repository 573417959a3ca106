// Lane unit testbench: tmx_unpack and tmx_array driven together from the
// scratchpad side, dense and 2:4 sparse, and single lanes of three sizes, all
// checked against the reference model's group sums.
module tb_lane;

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  localparam integer WATCHDOG = 400000;
  localparam integer SWEEP = 16;
  localparam integer TERMS = 32;

  reg clk;
  reg rst_n;
  reg flush;
  reg test_en;
  reg line_valid;
  reg line_aload;
  reg [LANES*LINE_W-1:0] line_a;
  reg [LANES*LINE_W-1:0] line_b;
  reg [TAG_W-1:0] line_tag;
  reg [SCL_LINE_W-1:0] line_scale_a;
  reg [SCL_LINE_W-1:0] line_scale_b;
  reg [LANES*LINE_W-1:0] line_a2;
  reg [IDX_LINE_W-1:0] line_idx;
  reg [NLANE-1:0] lane_en;

  wire dec_valid;
  wire dec_aload;
  wire [LANES*DROW_W-1:0] dec_rows;
  wire [LANES*DROW_W-1:0] dec_cols;
  wire [TAG_W-1:0] dec_tag;
  wire gs_valid;
  wire [TAG_W-1:0] gs_tag;
  wire [NLANE*GS_LANE_W-1:0] gs_data;
  wire skip_valid;
  wire [7:0] skip_count;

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
      .s_scale_a   (line_scale_a),
      .s_scale_b   (line_scale_b),
      .m_dec_valid (dec_valid),
      .m_dec_aload (dec_aload),
      .m_dec_rows  (dec_rows),
      .m_dec_cols  (dec_cols),
      .m_dec_tag   (dec_tag)
  );

  tmx_array #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_array (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .test_en    (test_en),
      .lane_en    (lane_en),
      .s_dec_valid(dec_valid),
      .s_dec_aload(dec_aload),
      .s_dec_rows (dec_rows),
      .s_dec_cols (dec_cols),
      .s_dec_tag  (dec_tag),
      .m_gs_valid (gs_valid),
      .m_gs_tag   (gs_tag),
      .m_gs_data  (gs_data),
      .skip_valid (skip_valid),
      .skip_count (skip_count)
  );

  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  // Clock enables as the power controller gives them: on while a step for the
  // lane is at the array input or inside the lane
  reg [NLANE-1:0] busy_hist[ARRAY_LAT-1];
  reg enable_all;
  wire [NLANE-1:0] busy_now;

  genvar gi, gj, gs;
  generate
    for (gi = 0; gi < LANES; gi = gi + 1) begin : g_busy_row
      for (gj = 0; gj < LANES; gj = gj + 1) begin : g_busy_col
        assign busy_now[gi*LANES+gj] = dec_valid && dec_tag[T_ROWM+gi] && dec_tag[T_COLM+gj];
      end
    end
  endgenerate

  always @(posedge clk) begin
    busy_hist[0] <= busy_now;
    for (int s = 1; s < ARRAY_LAT - 1; s++) busy_hist[s] <= busy_hist[s-1];
  end

  always @* begin
    lane_en = busy_now;
    for (int s = 0; s < ARRAY_LAT - 1; s++) lane_en = lane_en | busy_hist[s];
    if (enable_all) lane_en = {NLANE{1'b1}};
  end

  // Toggle counts of every lane's registers while its watch bit is set
  reg [NLANE-1:0] watch;
  longint toggles[NLANE];
  longint toggles_start[NLANE];

  // Every register of a lane, slot by slot and then the shared ones
  localparam integer SLOT_STATE_W = 70;
  localparam integer LANE_STATE_W = 250;

  generate
    for (gi = 0; gi < LANES; gi = gi + 1) begin : g_mon_row
      for (gj = 0; gj < LANES; gj = gj + 1) begin : g_mon_col
        localparam integer L = gi * LANES + gj;
        wire [DEC_SLOTS*SLOT_STATE_W-1:0] slots;
        wire [LANE_STATE_W-1:0] shared = {
          u_array.g_row[gi].g_col[gj].u_lane.mid_reg,
          u_array.g_row[gi].g_col[gj].u_lane.sum0_reg,
          u_array.g_row[gi].g_col[gj].u_lane.sum1_reg,
          u_array.g_row[gi].g_col[gj].u_lane.exp0_mid_reg,
          u_array.g_row[gi].g_col[gj].u_lane.exp1_mid_reg,
          u_array.g_row[gi].g_col[gj].u_lane.exp0_reg,
          u_array.g_row[gi].g_col[gj].u_lane.exp1_reg,
          u_array.g_row[gi].g_col[gj].u_lane.max0_reg,
          u_array.g_row[gi].g_col[gj].u_lane.max1_reg,
          u_array.g_row[gi].g_col[gj].u_lane.count_mult_reg,
          u_array.g_row[gi].g_col[gj].u_lane.count_mid_reg,
          u_array.g_row[gi].g_col[gj].u_lane.count1_mult_reg,
          u_array.g_row[gi].g_col[gj].u_lane.count1_mid_reg
        };
        reg [DEC_SLOTS*SLOT_STATE_W-1:0] slots_last;
        reg [LANE_STATE_W-1:0] shared_last;

        for (gs = 0; gs < DEC_SLOTS; gs = gs + 1) begin : g_mon_slot
          assign slots[SLOT_STATE_W*gs+:SLOT_STATE_W] = {
            u_array.g_row[gi].g_col[gj].u_lane.a_reg[DEC_SLOT_W*gs+:DEC_SLOT_W],
            u_array.g_row[gi].g_col[gj].u_lane.b_reg[DEC_SLOT_W*gs+:DEC_SLOT_W],
            u_array.g_row[gi].g_col[gj].u_lane.key_reg[gs],
            u_array.g_row[gi].g_col[gj].u_lane.prod_exp_reg[gs],
            u_array.g_row[gi].g_col[gj].u_lane.sign_reg[gs],
            u_array.g_row[gi].g_col[gj].u_lane.prod_valid_reg[gs],
            u_array.g_row[gi].g_col[gj].u_lane.narrow_reg[gs],
            u_array.g_row[gi].g_col[gj].u_lane.prod_narrow_reg[gs],
            u_array.g_row[gi].g_col[gj].u_lane.prod_reg[gs],
            u_array.g_row[gi].g_col[gj].u_lane.sign_odd_reg[gs],
            u_array.g_row[gi].g_col[gj].u_lane.prod_sign_reg[gs],
            u_array.g_row[gi].g_col[gj].u_lane.prod_top_reg[gs/4][gs%4]
          };
        end

        always @(negedge clk) begin
          if (watch[L]) begin
            toggles[L] += $countones(slots ^ slots_last);
            toggles[L] += $countones(shared ^ shared_last);
          end
          slots_last  <= slots;
          shared_last <= shared;
        end
      end
    end
  endgenerate

  // One step as the scratchpad presents it, with the scale lines
  class lane_step;
    bit aload;
    bit [7:0] a[LANES][TERMS];
    bit [7:0] a2[LANES][TERMS];
    bit [SPIDX_W-1:0] idx[LANES];
    bit [7:0] b[LANES][TERMS];
    bit [15:0] a_scale[LANES];
    bit [15:0] b_scale[LANES];
    bit [TAG_W-1:0] tag;
  endclass

  // Expected outputs of one step
  class lane_expect;
    bit [TAG_W-1:0] tag;
    bit [NLANE*GS_LANE_W-1:0] data;
    int skips;
  endclass

  `include "tb_lane_formats.svh"

  // Expected group sums from the reference model, for the current sweep's
  // A rows and A scales. Skip counts follow the zero-group rule.
  class lane_model;
    bit [ 7:0] a_rows  [LANES] [TERMS];
    bit [ 7:0] a2_rows [LANES] [TERMS];
    bit        a_zhi;
    bit [15:0] a_scales[LANES];

    // Sparse steps: 64 dense A positions (the upper line reads as zeros past
    // K), 32 kept B values and their indices. INT8 is one group, FP8 two. A
    // group skips under the dense rule, taken over its kept B values and the
    // A elements that they select, so pruned A elements never count.
    function lane_expect apply_sparse(lane_step step);
      lane_expect e = new;
      bit [FMT_W-1:0] fmt_a = step.tag[T_FMT_A+:FMT_W];
      bit [FMT_W-1:0] fmt_b = step.tag[T_FMT_B+:FMT_W];
      int groups = (fmt_a == FMT_INT8) ? 1 : 2;
      e.tag   = step.tag;
      e.data  = '0;
      e.skips = 0;
      if (step.aload) begin
        a_rows   = step.a;
        a2_rows  = step.a2;
        a_zhi    = step.tag[T_SPZHI];
        a_scales = step.a_scale;
      end
      for (int i = 0; i < LANES; i++) begin
        for (int j = 0; j < LANES; j++) begin
          bit [15:0] a[] = new[2 * TERMS];
          bit [15:0] v[] = new[TERMS];
          if (!(step.tag[T_ROWM+i] && step.tag[T_COLM+j])) continue;
          for (int t = 0; t < TERMS; t++) begin
            a[t] = {8'd0, a_rows[i][t]};
            a[TERMS+t] = a_zhi ? 16'd0 : {8'd0, a2_rows[i][t]};
            v[t] = {8'd0, step.b[j][t]};
          end
          for (int g = 0; g < groups; g++) begin
            int v_first = (groups == 1) ? 0 : TERMS / 2 * g;
            int v_count = (groups == 1) ? TERMS : TERMS / 2;
            bit [15:0] ea[] = new[v_count];
            bit [15:0] eb[] = new[v_count];
            for (int k = 0; k < v_count; k++) begin
              int kept = v_first + k;
              int position = 4 * (kept / 2) + int'(step.idx[j][4*(kept/2)+2*(kept%2)+:2]);
              ea[k] = a[position];
              eb[k] = v[kept];
            end
            if ((all_zero(
                    fmt_a, ea
                ) && !any_special(
                    fmt_b, eb
                )) || (all_zero(
                    fmt_b, eb
                ) && !any_special(
                    fmt_a, ea
                )))
              e.skips++;
            e.data[GS_LANE_W*(i*LANES+j)+GS_W*g+:GS_W] = tmx_model_pkg::tmx_gs_pack(
                tmx_model_pkg::tmx_sparse_group_sum(int'(fmt_a), int'(fmt_b), a, v, step.idx[j], g))
                ;
          end
        end
      end
      return e;
    endfunction

    function bit [GS_LANE_W-1:0] sums(bit [7:0] a[TERMS], bit [7:0] b[TERMS], bit [FMT_W-1:0] fmt_a,
                                      bit [FMT_W-1:0] fmt_b, bit khalf, bit [15:0] sa,
                                      bit [15:0] sb);
      bit [GS_LANE_W-1:0] out = '0;
      for (int g = 0; g < fmt_groups(fmt_a); g++) begin
        bit [15:0] ea[];
        bit [15:0] eb[];
        group_elements(a, fmt_a, khalf, g, ea);
        group_elements(b, fmt_b, khalf, g, eb);
        out[GS_W*g+:GS_W] = tmx_model_pkg::tmx_gs_pack(
            tmx_model_pkg::tmx_group_sum(
                int'(fmt_a),
                int'(fmt_b),
                ea,
                eb,
                fmt_is_mx(
                    fmt_a
                ) ? sa[8*g+:8] : 8'd127,
                fmt_is_mx(
                    fmt_b) ? sb[8*g+:8] : 8'd127)
        );
      end
      return out;
    endfunction

    function lane_expect apply(lane_step step);
      lane_expect e = new;
      bit [FMT_W-1:0] fmt_a = step.tag[T_FMT_A+:FMT_W];
      bit [FMT_W-1:0] fmt_b = step.tag[T_FMT_B+:FMT_W];
      bit khalf = step.tag[T_KHALF];
      if (step.tag[T_SPARSE]) return apply_sparse(step);
      e.tag   = step.tag;
      e.data  = '0;
      e.skips = 0;
      if (step.aload) begin
        a_rows   = step.a;
        a_scales = step.a_scale;
      end
      for (int i = 0; i < LANES; i++) begin
        for (int j = 0; j < LANES; j++) begin
          if (!(step.tag[T_ROWM+i] && step.tag[T_COLM+j])) continue;
          for (int g = 0; g < fmt_groups(fmt_a); g++) begin
            bit [15:0] ea[];
            bit [15:0] eb[];
            bit a_nan = fmt_is_mx(fmt_a) && a_scales[i][8*g+:8] == 8'hFF;
            bit b_nan = fmt_is_mx(fmt_b) && step.b_scale[j][8*g+:8] == 8'hFF;
            group_elements(a_rows[i], fmt_a, khalf, g, ea);
            group_elements(step.b[j], fmt_b, khalf, g, eb);
            if (((all_zero(
                    fmt_a, ea
                ) && !any_special(
                    fmt_b, eb
                )) || (all_zero(
                    fmt_b, eb
                ) && !any_special(
                    fmt_a, ea
                ))) && !a_nan && !b_nan)
              e.skips++;
          end
          e.data[GS_LANE_W*(i*LANES+j)+:GS_LANE_W] =
              sums(a_rows[i], step.b[j], fmt_a, fmt_b, khalf, a_scales[i], step.b_scale[j]);
        end
      end
      return e;
    endfunction
  endclass

  lane_model model;
  lane_expect expect_q[$];
  int skip_q[$];
  int errors;
  int checked;
  int sb_errors = 0;
  int sb_checked = 0;
  int sb_special = 0;
  int sb_nonzero = 0;
  int sb_special_start;
  int sb_nonzero_start;
  int sb_errors_start;
  int sb_checked_start;
  int passed;
  int failed;
  longint cycle = 0;
  bit release_with_step;

  // Sparse sweep shapes. A specials go at pruned positions (no column's
  // index picks them), at kept ones (picked wherever a group holds one), or
  // anywhere.
  localparam integer SPARSE_OFF = 0;
  localparam integer SPARSE_ON = 1;
  localparam integer SPARSE_MIXED = 2;
  localparam integer SPA_NONE = 0;
  localparam integer SPA_PRUNED = 1;
  localparam integer SPA_KEPT = 2;
  localparam integer SPA_ANY = 3;

  // Rows of pruned_rows keep dense positions 0 and 1 of every group of four,
  // which every column's indices then select. PRUNE_ZERO gives them zero
  // kept and nonzero pruned elements, PRUNE_SPECIAL finite kept elements and
  // an infinity or NaN at every pruned position (FP8).
  localparam integer PRUNE_ZERO = 0;
  localparam integer PRUNE_SPECIAL = 1;

  // Byte choices
  localparam integer FILL_DENSE = 0;
  localparam integer FILL_SPARSE = 1;
  localparam integer FILL_EXTREME = 2;
  localparam integer FILL_MIN = 3;
  localparam integer FILL_ZERO = 4;
  localparam integer FILL_WIDE = 5;
  localparam integer FILL_SPECIAL = 6;
  localparam integer FILL_LARGE = 7;
  localparam integer FILL_TINY = 8;
  localparam integer FILL_GROUP = 9;

  function automatic bit fp8_finite(bit [7:0] v, bit e5m2);
    return e5m2 ? v[6:2] != 5'h1F : v[6:0] != 7'h7F;
  endfunction

  // FP8 zeros come with either sign
  function automatic bit [7:0] zero_byte(bit [FMT_W-1:0] fmt);
    return is_fp8(fmt) ? {1'($urandom), 7'h00} : 8'h00;
  endfunction

  function automatic bit [7:0] finite_byte(bit [FMT_W-1:0] fmt);
    bit [7:0] v = 8'($urandom);
    if (is_fp8(fmt)) while (!fp8_finite(v, is_e5m2(fmt))) v = 8'($urandom);
    return v;
  endfunction

  function automatic bit [7:0] nonzero_byte(bit [FMT_W-1:0] fmt);
    bit [7:0] v = finite_byte(fmt);
    while (v[6:0] == 7'h00 && (is_fp8(fmt) || v[7] == 1'b0)) v = finite_byte(fmt);
    return v;
  endfunction

  function automatic bit [7:0] large_byte(bit [FMT_W-1:0] fmt);
    if (is_e5m2(fmt)) return {1'($urandom), 5'($urandom_range(30, 25)), 2'($urandom)};
    if (is_fp8(fmt)) return {1'($urandom), 4'($urandom_range(15, 12)), 3'($urandom_range(6))};
    return 8'($urandom);
  endfunction

  function automatic bit [7:0] tiny_byte(bit [FMT_W-1:0] fmt);
    if (is_e5m2(fmt)) return {1'($urandom), 5'h00, 2'($urandom_range(3, 1))};
    if (is_fp8(fmt)) return {1'($urandom), 4'h0, 3'($urandom_range(7, 1))};
    return 8'($urandom_range(3, 1));
  endfunction

  // Infinity (most of the time) or NaN, E4M3 having only NaN
  function automatic bit [7:0] special_byte(bit [FMT_W-1:0] fmt);
    if (is_e5m2(fmt)) begin
      if ($urandom_range(4) != 0) return {1'($urandom), 7'h7C};
      return {1'($urandom), 5'h1F, 2'($urandom_range(3, 1))};
    end
    return {1'($urandom), 7'h7F};
  endfunction

  // Puts one or two infinities or NaNs into a row, with probability pct
  function automatic void add_specials(ref bit [7:0] v[TERMS], input bit [FMT_W-1:0] fmt,
                                       input int pct);
    if ($urandom_range(99) >= pct) return;
    v[$urandom_range(TERMS-1)] = special_byte(fmt);
    if ($urandom_range(1) == 0) v[$urandom_range(TERMS-1)] = special_byte(fmt);
  endfunction

  function automatic bit [7:0] fill_byte(int fill, bit [FMT_W-1:0] fmt);
    bit fp = is_fp8(fmt);
    bit e5m2 = is_e5m2(fmt);
    case (fill)
      FILL_DENSE: return finite_byte(fmt);
      FILL_SPARSE: return ($urandom_range(99) < 60) ? zero_byte(fmt) : finite_byte(fmt);
      FILL_EXTREME: begin
        case ($urandom_range(
            4
        ))
          0: return fp ? (e5m2 ? 8'hFB : 8'hFE) : 8'h80;
          1: return fp ? (e5m2 ? 8'h7B : 8'h7E) : 8'h7F;
          2: return fp ? {1'($urandom), 7'h01} : 8'hFF;
          3: return fp ? (e5m2 ? 8'h3C : 8'h38) : 8'h01;
          default: return zero_byte(fmt);
        endcase
      end
      FILL_MIN: return fp ? (e5m2 ? 8'hFB : 8'hFE) : 8'h80;
      FILL_WIDE: return ($urandom_range(1) == 0) ? large_byte(fmt) : tiny_byte(fmt);
      FILL_SPECIAL: begin
        if ($urandom_range(149) == 0) begin
          if (e5m2) return {1'($urandom), 5'h1F, 2'($urandom)};
          return {1'($urandom), 7'h7F};
        end
        return ($urandom_range(3) == 0) ? zero_byte(fmt) : finite_byte(fmt);
      end
      FILL_LARGE: return large_byte(fmt);
      FILL_TINY: return tiny_byte(fmt);
      default: return zero_byte(fmt);
    endcase
  endfunction

  // Format pairs by kind
  localparam integer KIND_INT8 = 0;
  localparam integer KIND_FP8 = 1;
  localparam integer KIND_MXFP8 = 2;
  localparam integer KIND_FP4 = 3;
  localparam integer KIND_MXFP4 = 4;
  localparam integer KIND_FP16 = 5;
  localparam integer KIND_BF16 = 6;

  task automatic pick_formats(int kind, output bit [FMT_W-1:0] fa, output bit [FMT_W-1:0] fb);
    bit pick_a = 1'($urandom);
    bit pick_b = 1'($urandom);
    case (kind)
      KIND_FP8: begin
        fa = pick_a ? FMT_E4M3 : FMT_E5M2;
        fb = pick_b ? FMT_E4M3 : FMT_E5M2;
      end
      KIND_MXFP8: begin
        fa = pick_a ? FMT_MXE4M3 : FMT_MXE5M2;
        fb = pick_b ? FMT_MXE4M3 : FMT_MXE5M2;
      end
      KIND_FP4: begin
        fa = FMT_FP4;
        fb = FMT_FP4;
      end
      KIND_MXFP4: begin
        fa = FMT_MXFP4;
        fb = FMT_MXFP4;
      end
      KIND_FP16: begin
        fa = FMT_FP16;
        fb = FMT_FP16;
      end
      KIND_BF16: begin
        fa = FMT_BF16;
        fb = FMT_BF16;
      end
      default: begin
        fa = FMT_INT8;
        fb = FMT_INT8;
      end
    endcase
  endtask

  // Two E8M0 bytes, now and then a NaN one. Formats without scales get
  // junk, which tmx_unpack must replace with 127.
  function automatic bit [15:0] scale_bytes(bit [FMT_W-1:0] fmt);
    bit [15:0] v = 16'($urandom);
    if (!fmt_is_mx(fmt)) return v;
    for (int g = 0; g < 2; g++) begin
      v[8*g+:8] = 8'($urandom_range(254));
      if ($urandom_range(99) < scale_nan_pct) v[8*g+:8] = 8'hFF;
    end
    return v;
  endfunction

  // A line of FP4, FP16 or BF16 elements: zeros, specials and extremes
  // mixed into random values as the fill asks
  function automatic void element_row(input bit [FMT_W-1:0] fmt, input int fill,
                                      output bit [7:0] row[TERMS]);
    int width = fmt_is_fp4(fmt) ? 4 : 16;
    int count = 256 / width;
    bit [255:0] bits = '0;
    int zero_pct = (fill == FILL_SPARSE) ? 60 : (fill == FILL_SPECIAL) ? 25 : 10;
    int zero_group = $urandom_range(1);
    for (int k = 0; k < count; k++) begin
      bit [15:0] v = 16'($urandom);
      if ($urandom_range(99) < zero_pct) v = {v[15], 15'd0};
      else if (fill == FILL_SPECIAL && $urandom_range(99) < 3 && fmt_is_wide(fmt))
        v = (fmt == FMT_FP16) ? {v[15], 5'h1F, (v[0] ? 10'd0 : v[10:1])} :
            {v[15], 8'hFF, (v[0] ? 7'd0 : v[7:1])};
      else if (fill == FILL_EXTREME || fill == FILL_WIDE)
        v = (fmt == FMT_FP16) ? {v[15], (v[1] ? 5'h1E : 5'h00), v[9:0]} :
            (fmt == FMT_BF16) ? {v[15], (v[1] ? 8'hFE : 8'h00), v[6:0]} : v;
      if (fmt_is_fp4(fmt)) v = {12'd0, v[15], v[2:0]};
      if (fill == FILL_GROUP && k / 32 == zero_group) v = 16'd0;
      for (int b = 0; b < width; b++) bits[width*k+b] = v[b];
    end
    for (int t = 0; t < TERMS; t++) row[t] = bits[8*t+:8];
  endfunction

  // Sweep shape for the generator
  int a_fill;
  int b_fill;
  int bubble_pct;
  int zero_a_rows_pct;
  int zero_b_cols_pct;
  bit random_masks;
  bit [LANES-1:0] fixed_row_mask;
  bit [LANES-1:0] fixed_col_mask;
  bit [LANES-1:0] zero_a_rows;
  bit hold_b_large;
  int fmt_kind;
  int scale_nan_pct;
  bit cancel_pairs;
  int special_pct;
  int sparse_mode;
  int zhi_pct;
  int equal_pct;
  int a_special_at;
  int b_special_pct;
  int b_zero_group_pct;
  int b_pair_zero_pct;
  bit [LANES-1:0] pruned_rows;
  int pruned_mode;

  task automatic drive_idle();
    line_valid = 0;
    line_scale_a = {LANES{16'($urandom)}};
    line_scale_b = {LANES{16'($urandom)}};
    line_aload = 1'($urandom);
    line_tag = TAG_W'({$urandom, $urandom, $urandom});
    for (int w = 0; w < LANES * LINE_W / 32; w++) begin
      line_a[32*w+:32]  = $urandom;
      line_b[32*w+:32]  = $urandom;
      line_a2[32*w+:32] = $urandom;
    end
    for (int w = 0; w < IDX_LINE_W / 32; w++) line_idx[32*w+:32] = $urandom;
  endtask

  task automatic bubbles(int n);
    for (int c = 0; c < n; c++) begin
      @(negedge clk);
      drive_idle();
    end
  endtask

  task automatic drive_step(lane_step step);
    lane_expect e;
    @(negedge clk);
    if (release_with_step) begin
      rst_n = 1;
      release_with_step = 0;
      expect_q.delete();
      skip_q.delete();
    end
    e = model.apply(step);
    expect_q.push_back(e);
    if (e.skips != 0) skip_q.push_back(e.skips);
    line_valid = 1;
    line_aload = step.aload;
    line_tag   = step.tag;
    // Index lines are read on sparse steps only
    for (int j = 0; j < LANES; j++) begin
      line_idx[SPIDX_W*j+:SPIDX_W] = step.tag[T_SPARSE] ? step.idx[j] : {$urandom, $urandom};
    end
    for (int i = 0; i < LANES; i++) begin
      line_scale_a[16*i+:16] = step.aload ? step.a_scale[i] : 16'($urandom);
      line_scale_b[16*i+:16] = step.b_scale[i];
    end
    for (int i = 0; i < LANES; i++) begin
      for (int t = 0; t < TERMS; t++) begin
        // A lines are only read on A-load steps, so anything else must be ignored
        line_a[LINE_W*i+8*t+:8]  = step.aload ? step.a[i][t] : 8'($urandom);
        line_a2[LINE_W*i+8*t+:8] = step.aload ? step.a2[i][t] : 8'($urandom);
        line_b[LINE_W*i+8*t+:8]  = step.b[i][t];
      end
    end
  endtask

  // One tj sweep of SWEEP steps with the current shape. In FP8 each operand
  // takes E4M3 or E5M2 at random for the sweep. With cancel_pairs, terms 0
  // and 1 of every lane are large and cancel exactly, and the other terms,
  // mostly truncated in part, decide the sign.
  // Two 2-bit positions per group of four, equal now and then, steered
  // around or onto the A positions marked special
  function automatic bit [SPIDX_W-1:0] pick_indices(bit [2*TERMS-1:0] special);
    bit [SPIDX_W-1:0] idx = '0;
    for (int q = 0; q < TERMS / 2; q++) begin
      bit [3:0] marked = special[4*q+:4];
      bit [1:0] p0 = 2'($urandom);
      bit [1:0] p1 = 2'($urandom);
      if (pruned_rows != '0) begin
        p0 = 2'($urandom_range(1));
        p1 = 2'($urandom_range(1));
      end else if (a_special_at == SPA_PRUNED && marked != 4'hF) begin
        while (marked[p0]) p0 = 2'($urandom);
        while (marked[p1]) p1 = 2'($urandom);
      end else if (a_special_at == SPA_KEPT && marked != 4'h0) begin
        while (!marked[p0]) p0 = 2'($urandom);
      end
      if ($urandom_range(99) < equal_pct) p1 = p0;
      idx[4*q+:4] = {p1, p0};
    end
    return idx;
  endfunction

  // One sparse tj sweep: A rows of 64 dense positions, 32 kept B values per
  // column with their indices
  task automatic sparse_sweep();
    lane_step step;
    bit [LANES-1:0] row_mask = random_masks ? LANES'($urandom) : fixed_row_mask;
    bit [7:0] a_keep[LANES][TERMS];
    bit [7:0] a2_keep[LANES][TERMS];
    bit [15:0] a_scale_keep[LANES];
    bit [2*TERMS-1:0] special = '0;
    bit [TAG_W-1:0] tag_bits = TAG_W'({$urandom, $urandom, $urandom});
    bit [FMT_W-1:0] fmt_a = FMT_INT8;
    bit [FMT_W-1:0] fmt_b = FMT_INT8;
    bit zhi = $urandom_range(99) < zhi_pct;
    pick_formats(fmt_kind, fmt_a, fmt_b);
    for (int i = 0; i < LANES; i++) begin
      bit zero_row = zero_a_rows[i] || ($urandom_range(99) < zero_a_rows_pct);
      bit [7:0] row[2*TERMS];
      a_scale_keep[i] = scale_bytes(fmt_a);
      for (int t = 0; t < 2 * TERMS; t++)
      row[t] = zero_row ? zero_byte(fmt_a) : fill_byte(a_fill, fmt_a);
      if (pruned_rows[i]) begin
        for (int t = 0; t < 2 * TERMS; t++) begin
          if (t % 4 < 2)
            row[t] = (pruned_mode == PRUNE_ZERO) ? zero_byte(fmt_a) : nonzero_byte(fmt_a);
          else if (pruned_mode == PRUNE_SPECIAL && is_fp8(fmt_a)) row[t] = special_byte(fmt_a);
          else row[t] = nonzero_byte(fmt_a);
        end
      end
      if (is_fp8(
              fmt_a
          ) && !zero_row && a_special_at != SPA_NONE && $urandom_range(
              99
          ) < special_pct) begin
        repeat ($urandom_range(
            3, 1
        )) begin
          int t = $urandom_range(zhi ? TERMS - 1 : 2 * TERMS - 1);
          row[t] = special_byte(fmt_a);
          special[t] = 1'b1;
        end
      end
      for (int t = 0; t < TERMS; t++) begin
        a_keep[i][t]  = row[t];
        a2_keep[i][t] = row[TERMS+t];
      end
    end
    for (int n = 0; n < SWEEP; n++) begin
      step = new;
      step.aload = (n == 0);
      step.a = a_keep;
      step.a2 = a2_keep;
      step.a_scale = a_scale_keep;
      step.tag = tag_bits;
      step.tag[T_SPARSE] = 1'b1;
      step.tag[T_SPZHI] = zhi;
      step.tag[T_KHALF] = 1'b0;
      step.tag[T_TJ+:SUB_W] = SUB_W'(n);
      step.tag[T_FMT_A+:FMT_W] = fmt_a;
      step.tag[T_FMT_B+:FMT_W] = fmt_b;
      step.tag[T_ROWM+:LANES] = row_mask;
      step.tag[T_COLM+:LANES] = random_masks ? LANES'($urandom) : fixed_col_mask;
      for (int j = 0; j < LANES; j++) begin
        bit zero_col = $urandom_range(99) < zero_b_cols_pct;
        int zero_group = ($urandom_range(99) < b_zero_group_pct) ? $urandom_range(1) : -1;
        step.b_scale[j] = scale_bytes(fmt_b);
        for (int t = 0; t < TERMS; t++) begin
          step.b[j][t] = fill_byte(b_fill, fmt_b);
          if (zero_col || t / (TERMS / 2) == zero_group) step.b[j][t] = zero_byte(fmt_b);
        end
        for (int q = 0; q < TERMS / 2; q++) begin
          int r = $urandom_range(99);
          if (r < b_pair_zero_pct) step.b[j][2*q] = zero_byte(fmt_b);
          if (r < b_pair_zero_pct / 2) step.b[j][2*q+1] = zero_byte(fmt_b);
        end
        if (is_fp8(fmt_b) && !zero_col) add_specials(step.b[j], fmt_b, b_special_pct);
        step.idx[j] = pick_indices(special);
      end
      if (bubble_pct != 0) begin
        while ($urandom_range(99) < bubble_pct) bubbles(1);
      end
      drive_step(step);
    end
  endtask

  task automatic sweep();
    lane_step step;
    bit [LANES-1:0] row_mask = random_masks ? LANES'($urandom) : fixed_row_mask;
    bit [7:0] a_keep[LANES][TERMS];
    bit [7:0] b_last[LANES][TERMS];
    bit [TAG_W-1:0] tag_bits = TAG_W'({$urandom, $urandom, $urandom});
    bit [FMT_W-1:0] fmt_a = FMT_INT8;
    bit [FMT_W-1:0] fmt_b = FMT_INT8;
    bit [15:0] a_scale_keep[LANES];
    if ((fmt_kind == KIND_INT8 || fmt_kind == KIND_FP8) &&
        (sparse_mode == SPARSE_ON || (sparse_mode == SPARSE_MIXED && $urandom_range(
            1
        ) == 1))) begin
      sparse_sweep();
      return;
    end
    pick_formats(fmt_kind, fmt_a, fmt_b);
    for (int i = 0; i < LANES; i++) begin
      bit zero_row = zero_a_rows[i] || ($urandom_range(99) < zero_a_rows_pct);
      a_scale_keep[i] = scale_bytes(fmt_a);
      if (fmt_kind >= KIND_FP4) element_row(fmt_a, a_fill, a_keep[i]);
      for (int t = 0; t < TERMS; t++) begin
        if (zero_row) a_keep[i][t] = zero_byte(fmt_a);
        else if (fmt_kind >= KIND_FP4) continue;
        else if (cancel_pairs && t < 2) a_keep[i][t] = (t == 0) ? large_byte(fmt_a) : a_keep[i][0];
        else if (cancel_pairs) a_keep[i][t] = finite_byte(fmt_a);
        else a_keep[i][t] = fill_byte(a_fill, fmt_a);
      end
      if (is_fp8(fmt_a) && !zero_row) add_specials(a_keep[i], fmt_a, special_pct);
    end
    for (int n = 0; n < SWEEP; n++) begin
      step = new;
      step.aload = (n == 0);
      step.a = a_keep;
      step.a_scale = a_scale_keep;
      step.tag = tag_bits;
      step.tag[T_SPARSE] = 1'b0;
      step.tag[T_SPZHI] = 1'b0;
      step.tag[T_TJ+:SUB_W] = SUB_W'(n);
      step.tag[T_FMT_A+:FMT_W] = fmt_a;
      step.tag[T_FMT_B+:FMT_W] = fmt_b;
      step.tag[T_ROWM+:LANES] = row_mask;
      step.tag[T_COLM+:LANES] = random_masks ? LANES'($urandom) : fixed_col_mask;
      for (int j = 0; j < LANES; j++) begin
        bit zero_col = $urandom_range(99) < zero_b_cols_pct;
        step.b_scale[j] = scale_bytes(fmt_b);
        if (fmt_kind >= KIND_FP4) element_row(fmt_b, b_fill, step.b[j]);
        for (int t = 0; t < TERMS; t++) begin
          if (zero_col) step.b[j][t] = zero_byte(fmt_b);
          else if (fmt_kind >= KIND_FP4) continue;
          else if (hold_b_large && n[0]) step.b[j][t] = (b_last[j][t] != 0 && t[0]) ? 8'h00 : 8'h80;
          else if (hold_b_large) step.b[j][t] = 8'h80;
          else if (cancel_pairs && t == 0) step.b[j][t] = large_byte(fmt_b);
          else if (cancel_pairs && t == 1) step.b[j][t] = step.b[j][0] ^ 8'h80;
          else if (cancel_pairs) step.b[j][t] = finite_byte(fmt_b);
          else step.b[j][t] = fill_byte(b_fill, fmt_b);
        end
        if (is_fp8(fmt_b) && !zero_col) add_specials(step.b[j], fmt_b, special_pct);
      end
      b_last = step.b;
      if (bubble_pct != 0) begin
        while ($urandom_range(99) < bubble_pct) bubbles(1);
      end
      drive_step(step);
    end
  endtask

  task automatic shape_default();
    a_fill = FILL_DENSE;
    b_fill = FILL_DENSE;
    bubble_pct = 0;
    zero_a_rows_pct = 0;
    zero_b_cols_pct = 0;
    random_masks = 0;
    fixed_row_mask = '1;
    fixed_col_mask = '1;
    zero_a_rows = '0;
    hold_b_large = 0;
    fmt_kind = 0;
    scale_nan_pct = 0;
    cancel_pairs = 0;
    special_pct = 0;
    sparse_mode = SPARSE_OFF;
    zhi_pct = 0;
    equal_pct = 0;
    a_special_at = SPA_NONE;
    b_special_pct = 0;
    b_zero_group_pct = 0;
    b_pair_zero_pct = 0;
    pruned_rows = '0;
    pruned_mode = PRUNE_ZERO;
    enable_all = 0;
  endtask

  // Wait for every expected output, then score the test
  task automatic finish_test(string name);
    int wait_cycles = 0;
    bubbles(1);
    while ((expect_q.size() != 0 || skip_q.size() != 0) && wait_cycles < 64) begin
      bubbles(1);
      wait_cycles++;
    end
    if (expect_q.size() != 0 || skip_q.size() != 0) begin
      $display("%s: %0d step results and %0d skip counts never arrived", name, expect_q.size(),
               skip_q.size());
      errors++;
    end
    expect_q.delete();
    skip_q.delete();
    errors += sb_errors - sb_errors_start;
    checked += sb_checked - sb_checked_start;
    if (errors == 0 && checked != 0) begin
      passed++;
      $display("PASS %s (%0d results checked, %0d array sums non-zero, %0d special)", name,
               checked, sb_nonzero - sb_nonzero_start, sb_special - sb_special_start);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors, %0d results checked)", name, errors, checked);
    end
    start_test();
  endtask

  task automatic start_test();
    errors = 0;
    checked = 0;
    sb_errors_start = sb_errors;
    sb_checked_start = sb_checked;
    sb_special_start = sb_special;
    sb_nonzero_start = sb_nonzero;
  endtask

  // Scoreboard
  always @(negedge clk) begin
    if (rst_n && gs_valid) begin
      if (expect_q.size() == 0) begin
        sb_errors++;
        $display("cycle %0d: group sums with no step outstanding", cycle);
      end else begin
        automatic lane_expect e = expect_q.pop_front();
        sb_checked++;
        if (gs_tag !== e.tag) begin
          sb_errors++;
          if (sb_errors <= 10) $display("cycle %0d: tag %h, want %h", cycle, gs_tag, e.tag);
        end
        for (int l = 0; l < NLANE; l++) begin
          if (e.data[GS_LANE_W*l+GS_SPC+:GS_SPC_W] != SPC_FINITE) sb_special++;
          else if (e.data[GS_LANE_W*l+GS_MANT+:GS_MANT_W] != 0) sb_nonzero++;
        end
        for (int l = 0; l < NLANE; l++) begin
          if (gs_data[GS_LANE_W*l+:GS_LANE_W] !== e.data[GS_LANE_W*l+:GS_LANE_W]) begin
            sb_errors++;
            if (sb_errors <= 10)
              $display(
                  "cycle %0d: lane (%0d,%0d) mant %h, want %h (raw %h)",
                  cycle,
                  l / LANES,
                  l % LANES,
                  gs_data[GS_LANE_W*l+GS_MANT+:GS_MANT_W],
                  e.data[GS_LANE_W*l+GS_MANT+:GS_MANT_W],
                  gs_data[GS_LANE_W*l+:GS_LANE_W]
              );
          end
        end
      end
    end
    if (rst_n && skip_valid) begin
      if (skip_q.size() == 0) begin
        sb_errors++;
        $display("cycle %0d: skip count %0d with none expected", cycle, skip_count);
      end else begin
        automatic int want = skip_q.pop_front();
        if (int'(skip_count) != want) begin
          sb_errors++;
          $display("cycle %0d: skip count %0d, want %0d", cycle, skip_count, want);
        end
      end
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG)) begin
      $display("watchdog: no finish after %0d cycles", WATCHDOG);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Single lanes
  reg  solo_start;
  wire solo_done  [3];
  int  solo_passed[3];
  int  solo_failed[3];

  tb_solo_lane #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .MULTS (DEC_SLOTS),
      .ROUNDS(400)
  ) u_solo_32 (
      .clk   (clk),
      .start (solo_start),
      .done  (solo_done[0]),
      .passed(solo_passed[0]),
      .failed(solo_failed[0])
  );

  tb_solo_lane #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .MULTS (4),
      .ROUNDS(400)
  ) u_solo_4 (
      .clk   (clk),
      .start (solo_start),
      .done  (solo_done[1]),
      .passed(solo_passed[1]),
      .failed(solo_failed[1])
  );

  tb_solo_lane #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .MULTS (2),
      .ROUNDS(400)
  ) u_solo_2 (
      .clk   (clk),
      .start (solo_start),
      .done  (solo_done[2]),
      .passed(solo_passed[2]),
      .failed(solo_failed[2])
  );

  // Test plan. Every action is one entry, so each task has a single call
  // site in the executor below.
  typedef enum int {
    DO_DEFAULTS,
    DO_A_FILL,
    DO_B_FILL,
    DO_BUBBLE_PCT,
    DO_ZERO_ROWS_PCT,
    DO_ZERO_COLS_PCT,
    DO_RANDOM_MASKS,
    DO_ROW_MASK,
    DO_COL_MASK,
    DO_ZERO_A_ROWS,
    DO_HOLD_B_LARGE,
    DO_ENABLE_ALL,
    DO_KIND,
    DO_SCALE_NAN_PCT,
    DO_CANCEL,
    DO_TOGGLE_MARK,
    DO_TOGGLE_RATIO,
    DO_SPECIAL_PCT,
    DO_SPARSE,
    DO_ZHI_PCT,
    DO_EQUAL_PCT,
    DO_A_SPECIAL_AT,
    DO_B_SPECIAL_PCT,
    DO_B_ZERO_GROUP_PCT,
    DO_B_PAIR_ZERO_PCT,
    DO_PRUNED_ROWS,
    DO_PRUNED_MODE,
    DO_SWEEPS,
    DO_BUBBLES,
    DO_WATCH,
    DO_CHECK_STILL,
    DO_CHECK_SKIP,
    DO_FLUSH,
    DO_RESET,
    DO_SINGLE_LANES,
    DO_FINISH
  } action_e;

  typedef struct {
    action_e action;
    int arg;
    string name;
  } plan_entry_t;

  plan_entry_t plan[$];

  function automatic void add(action_e action, int arg = 0, string name = "");
    plan_entry_t entry;
    entry.action = action;
    entry.arg = arg;
    entry.name = name;
    plan.push_back(entry);
  endfunction

  localparam integer ALL = (1 << LANES) - 1;
  localparam integer WATCH_MASKED = 1;
  localparam integer WATCH_ROWS01 = 2;
  localparam integer WATCH_ALL = 3;
  longint dense_toggles;

  function automatic void build_plan();
    // Dense random, back to back
    add(DO_DEFAULTS);
    add(DO_SWEEPS, 4);
    add(DO_FINISH, 0, "dense_random");

    // Sparse zeros in both operands, then zero B terms that keep a large
    // old operand next to large A terms
    add(DO_DEFAULTS);
    add(DO_A_FILL, FILL_SPARSE);
    add(DO_B_FILL, FILL_SPARSE);
    add(DO_SWEEPS, 4);
    add(DO_A_FILL, FILL_EXTREME);
    add(DO_HOLD_B_LARGE, 1);
    add(DO_SWEEPS, 2);
    add(DO_FINISH, 0, "sparse_zero_terms");

    // All-zero groups, on the first and last lane rows and at random
    add(DO_DEFAULTS);
    add(DO_ZERO_A_ROWS, 1 | (1 << (LANES - 1)));
    add(DO_SWEEPS, 1);
    add(DO_ZERO_A_ROWS, 0);
    add(DO_ZERO_ROWS_PCT, 30);
    add(DO_ZERO_COLS_PCT, 30);
    add(DO_SWEEPS, 4);
    add(DO_FINISH, 0, "zero_groups");

    // Extreme values, starting with -128 * -128 on every term
    add(DO_DEFAULTS);
    add(DO_A_FILL, FILL_MIN);
    add(DO_B_FILL, FILL_MIN);
    add(DO_SWEEPS, 1);
    add(DO_A_FILL, FILL_EXTREME);
    add(DO_B_FILL, FILL_EXTREME);
    add(DO_SWEEPS, 3);
    add(DO_FINISH, 0, "extreme_values");

    // Masked lanes deliver zero and keep still
    add(DO_DEFAULTS);
    add(DO_SWEEPS, 2);
    add(DO_BUBBLES, ARRAY_LAT + 2);
    add(DO_ROW_MASK, ALL & ~(1 << (LANES - 1)));
    add(DO_COL_MASK, ALL & ~1);
    add(DO_WATCH, WATCH_MASKED);
    add(DO_SWEEPS, 3);
    add(DO_BUBBLES, ARRAY_LAT + 2);
    add(DO_CHECK_STILL);
    add(DO_RANDOM_MASKS, 1);
    add(DO_SWEEPS, 4);
    add(DO_FINISH, 0, "masked_lanes");

    // Bubbles between steps, with exact and with free-running lane enables
    add(DO_DEFAULTS);
    add(DO_A_FILL, FILL_SPARSE);
    add(DO_BUBBLE_PCT, 50);
    add(DO_ZERO_COLS_PCT, 10);
    add(DO_RANDOM_MASKS, 1);
    add(DO_SWEEPS, 4);
    add(DO_ENABLE_ALL, 1);
    add(DO_SWEEPS, 2);
    add(DO_FINISH, 0, "bubbles");

    // A zero A group on lane row 0 while B loads every step. The lanes of
    // row 0 must not move at all, and row 1 shows that the count works.
    add(DO_DEFAULTS);
    add(DO_SWEEPS, 1);
    add(DO_BUBBLES, ARRAY_LAT + 2);
    add(DO_ZERO_A_ROWS, 1);
    add(DO_WATCH, WATCH_ROWS01);
    add(DO_SWEEPS, 1);
    add(DO_BUBBLE_PCT, 40);
    add(DO_SWEEPS, 1);
    add(DO_BUBBLES, ARRAY_LAT + 2);
    add(DO_CHECK_SKIP);
    add(DO_ZERO_A_ROWS, 0);
    add(DO_BUBBLE_PCT, 0);
    add(DO_SWEEPS, 1);
    add(DO_FINISH, 0, "skip_isolation");

    // Flush and reset in mid-traffic, each followed by a step in the first
    // cycle after it
    add(DO_DEFAULTS);
    add(DO_BUBBLE_PCT, 20);
    add(DO_SWEEPS, 2);
    add(DO_FLUSH);
    add(DO_SWEEPS, 1);
    add(DO_RESET);
    add(DO_BUBBLE_PCT, 0);
    add(DO_ZERO_ROWS_PCT, 20);
    add(DO_ZERO_COLS_PCT, 20);
    add(DO_SWEEPS, 2);
    add(DO_FINISH, 0, "flush_and_reset");

    // Zero skipping: half of the A groups zero against a dense run of the
    // same length, every lane watched
    add(DO_DEFAULTS);
    add(DO_SWEEPS, 1);
    add(DO_BUBBLES, ARRAY_LAT + 2);
    add(DO_WATCH, WATCH_ALL);
    add(DO_SWEEPS, 4);
    add(DO_BUBBLES, ARRAY_LAT + 2);
    add(DO_TOGGLE_MARK);
    add(DO_ZERO_A_ROWS, 32'h5555_5555 & ALL);
    add(DO_SWEEPS, 4);
    add(DO_BUBBLES, ARRAY_LAT + 2);
    add(DO_TOGGLE_RATIO);
    add(DO_FINISH, 0, "zero_skip_toggles");

    // FP8, E4M3 and E5M2 in any pairing: dense finite values
    add(DO_DEFAULTS);
    add(DO_KIND, KIND_FP8);
    add(DO_SWEEPS, 6);
    add(DO_FINISH, 0, "fp8_dense");

    // FP8 subnormals grouped with large operands, and the extremes
    add(DO_DEFAULTS);
    add(DO_KIND, KIND_FP8);
    add(DO_A_FILL, FILL_WIDE);
    add(DO_B_FILL, FILL_WIDE);
    add(DO_SWEEPS, 4);
    add(DO_A_FILL, FILL_EXTREME);
    add(DO_B_FILL, FILL_EXTREME);
    add(DO_SWEEPS, 2);
    add(DO_A_FILL, FILL_MIN);
    add(DO_B_FILL, FILL_MIN);
    add(DO_SWEEPS, 1);
    add(DO_A_FILL, FILL_LARGE);
    add(DO_B_FILL, FILL_TINY);
    add(DO_SWEEPS, 1);
    add(DO_FINISH, 0, "fp8_wide_range");

    // Near-total cancellation, where truncated bits decide the sign
    add(DO_DEFAULTS);
    add(DO_KIND, KIND_FP8);
    add(DO_CANCEL, 1);
    add(DO_SWEEPS, 4);
    add(DO_FINISH, 0, "fp8_cancellation");

    // Sparse zeros and all-zero groups, with masks and bubbles
    add(DO_DEFAULTS);
    add(DO_KIND, KIND_FP8);
    add(DO_A_FILL, FILL_SPARSE);
    add(DO_B_FILL, FILL_SPARSE);
    add(DO_ZERO_ROWS_PCT, 30);
    add(DO_ZERO_COLS_PCT, 30);
    add(DO_SWEEPS, 3);
    add(DO_RANDOM_MASKS, 1);
    add(DO_BUBBLE_PCT, 30);
    add(DO_SWEEPS, 3);
    add(DO_FINISH, 0, "fp8_sparse_zero_groups");

    // Infinities, NaNs and zeros side by side, including infinity times zero
    // and zero groups facing special groups, which must not skip
    add(DO_DEFAULTS);
    add(DO_KIND, KIND_FP8);
    add(DO_A_FILL, FILL_SPECIAL);
    add(DO_B_FILL, FILL_SPECIAL);
    add(DO_SPECIAL_PCT, 30);
    add(DO_ZERO_ROWS_PCT, 20);
    add(DO_ZERO_COLS_PCT, 20);
    add(DO_SWEEPS, 12);
    add(DO_FINISH, 0, "fp8_specials");

    // INT8 and FP8 sweeps back to back with no gap
    add(DO_DEFAULTS);
    add(DO_SWEEPS, 1);
    add(DO_KIND, KIND_FP8);
    add(DO_SWEEPS, 1);
    add(DO_KIND, KIND_INT8);
    add(DO_SWEEPS, 1);
    add(DO_KIND, KIND_FP8);
    add(DO_SWEEPS, 1);
    add(DO_FINISH, 0, "format_switch");

    // MXE4M3 and MXE5M2 in any pairing, with block scales and NaN scales
    add(DO_DEFAULTS);
    add(DO_KIND, KIND_MXFP8);
    add(DO_SCALE_NAN_PCT, 3);
    add(DO_A_FILL, FILL_SPARSE);
    add(DO_SWEEPS, 2);
    add(DO_A_FILL, FILL_DENSE);
    add(DO_ZERO_ROWS_PCT, 20);
    add(DO_SPECIAL_PCT, 20);
    add(DO_SWEEPS, 3);
    add(DO_FINISH, 0, "mxfp8_scales");

    // MXFP4 steps whose two groups skip on their own: one group of a row or
    // column all zero, next to NaN scales and whole zero rows
    add(DO_DEFAULTS);
    add(DO_KIND, KIND_MXFP4);
    add(DO_A_FILL, FILL_GROUP);
    add(DO_B_FILL, FILL_GROUP);
    add(DO_SWEEPS, 2);
    add(DO_SCALE_NAN_PCT, 5);
    add(DO_ZERO_ROWS_PCT, 20);
    add(DO_ZERO_COLS_PCT, 20);
    add(DO_B_FILL, FILL_SPARSE);
    add(DO_RANDOM_MASKS, 1);
    add(DO_BUBBLE_PCT, 20);
    add(DO_SWEEPS, 3);
    add(DO_KIND, KIND_FP4);
    add(DO_SWEEPS, 2);
    add(DO_FINISH, 0, "fp4_two_groups");

    // FP16 and BF16 on both halves of the slice, with subnormals, extremes,
    // infinities, NaNs and zero groups
    add(DO_DEFAULTS);
    add(DO_KIND, KIND_FP16);
    add(DO_SWEEPS, 2);
    add(DO_A_FILL, FILL_WIDE);
    add(DO_B_FILL, FILL_SPECIAL);
    add(DO_ZERO_COLS_PCT, 20);
    add(DO_SWEEPS, 2);
    add(DO_KIND, KIND_BF16);
    add(DO_A_FILL, FILL_DENSE);
    add(DO_B_FILL, FILL_DENSE);
    add(DO_SWEEPS, 2);
    add(DO_A_FILL, FILL_WIDE);
    add(DO_B_FILL, FILL_SPECIAL);
    add(DO_ZERO_ROWS_PCT, 20);
    add(DO_BUBBLE_PCT, 20);
    add(DO_SWEEPS, 2);
    add(DO_FINISH, 0, "fp16_bf16_halves");

    // Every format class back to back with no gap
    add(DO_DEFAULTS);
    for (int kind = KIND_INT8; kind <= KIND_BF16; kind++) begin
      add(DO_KIND, kind);
      add(DO_SWEEPS, 1);
    end
    add(DO_KIND, KIND_FP4);
    add(DO_SWEEPS, 1);
    add(DO_KIND, KIND_FP16);
    add(DO_SWEEPS, 1);
    add(DO_KIND, KIND_INT8);
    add(DO_SWEEPS, 1);
    add(DO_FINISH, 0, "format_switch_all");

    // 2:4 sparse INT8: random and equal indices, zeros, extremes, the upper
    // A line past K, masks and bubbles
    add(DO_DEFAULTS);
    add(DO_SPARSE, SPARSE_ON);
    add(DO_EQUAL_PCT, 20);
    add(DO_SWEEPS, 4);
    add(DO_A_FILL, FILL_SPARSE);
    add(DO_B_PAIR_ZERO_PCT, 40);
    add(DO_ZHI_PCT, 50);
    add(DO_SWEEPS, 4);
    add(DO_A_FILL, FILL_MIN);
    add(DO_B_FILL, FILL_MIN);
    add(DO_EQUAL_PCT, 100);
    add(DO_SWEEPS, 1);
    add(DO_A_FILL, FILL_EXTREME);
    add(DO_B_FILL, FILL_EXTREME);
    add(DO_EQUAL_PCT, 30);
    add(DO_RANDOM_MASKS, 1);
    add(DO_BUBBLE_PCT, 30);
    add(DO_ZERO_ROWS_PCT, 20);
    add(DO_ZERO_COLS_PCT, 20);
    add(DO_SWEEPS, 4);
    add(DO_FINISH, 0, "sparse_int8");

    // 2:4 sparse FP8 in all four pairs of E4M3 and E5M2, with subnormals
    // next to large values, cancellation and the upper A line past K
    add(DO_DEFAULTS);
    add(DO_SPARSE, SPARSE_ON);
    add(DO_KIND, KIND_FP8);
    add(DO_EQUAL_PCT, 20);
    add(DO_SWEEPS, 8);
    add(DO_A_FILL, FILL_WIDE);
    add(DO_B_FILL, FILL_WIDE);
    add(DO_ZHI_PCT, 40);
    add(DO_SWEEPS, 6);
    add(DO_A_FILL, FILL_EXTREME);
    add(DO_B_FILL, FILL_EXTREME);
    add(DO_SWEEPS, 2);
    add(DO_FINISH, 0, "sparse_fp8_pairs");

    // Infinities and NaNs of A only at pruned positions, which must not
    // reach the sums, then at kept positions, then anywhere with B specials
    // and zeros beside them
    add(DO_DEFAULTS);
    add(DO_SPARSE, SPARSE_ON);
    add(DO_KIND, KIND_FP8);
    add(DO_A_SPECIAL_AT, SPA_PRUNED);
    add(DO_SPECIAL_PCT, 70);
    add(DO_SWEEPS, 6);
    add(DO_A_SPECIAL_AT, SPA_KEPT);
    add(DO_B_PAIR_ZERO_PCT, 30);
    add(DO_SWEEPS, 6);
    add(DO_A_SPECIAL_AT, SPA_ANY);
    add(DO_B_SPECIAL_PCT, 30);
    add(DO_A_FILL, FILL_SPECIAL);
    add(DO_B_FILL, FILL_SPARSE);
    add(DO_EQUAL_PCT, 30);
    add(DO_ZERO_ROWS_PCT, 20);
    add(DO_ZERO_COLS_PCT, 20);
    add(DO_SWEEPS, 6);
    add(DO_FINISH, 0, "sparse_fp8_specials");

    // FP8 groups that skip on their own: one all-zero group of kept values,
    // groups with one nonzero, zero A rows, masks and bubbles
    add(DO_DEFAULTS);
    add(DO_SPARSE, SPARSE_ON);
    add(DO_KIND, KIND_FP8);
    add(DO_B_ZERO_GROUP_PCT, 50);
    add(DO_B_PAIR_ZERO_PCT, 50);
    add(DO_ZERO_ROWS_PCT, 20);
    add(DO_ZHI_PCT, 30);
    add(DO_SWEEPS, 4);
    add(DO_RANDOM_MASKS, 1);
    add(DO_BUBBLE_PCT, 30);
    add(DO_A_SPECIAL_AT, SPA_ANY);
    add(DO_SPECIAL_PCT, 20);
    add(DO_SWEEPS, 4);
    add(DO_FINISH, 0, "sparse_fp8_group_skips");

    // Sparse and dense sweeps of INT8 and FP8 back to back, with holds and
    // bubbles between them
    add(DO_DEFAULTS);
    add(DO_SPARSE, SPARSE_MIXED);
    add(DO_EQUAL_PCT, 10);
    add(DO_SWEEPS, 4);
    add(DO_KIND, KIND_FP8);
    add(DO_SWEEPS, 4);
    add(DO_BUBBLE_PCT, 40);
    add(DO_RANDOM_MASKS, 1);
    add(DO_ZERO_ROWS_PCT, 20);
    add(DO_B_ZERO_GROUP_PCT, 30);
    add(DO_SWEEPS, 4);
    add(DO_KIND, KIND_INT8);
    add(DO_SWEEPS, 4);
    add(DO_SPARSE, SPARSE_OFF);
    add(DO_KIND, KIND_FP4);
    add(DO_SWEEPS, 1);
    add(DO_SPARSE, SPARSE_ON);
    add(DO_KIND, KIND_FP8);
    add(DO_SWEEPS, 1);
    add(DO_SPARSE, SPARSE_OFF);
    add(DO_KIND, KIND_BF16);
    add(DO_SWEEPS, 1);
    add(DO_SPARSE, SPARSE_ON);
    add(DO_KIND, KIND_INT8);
    add(DO_SWEEPS, 1);
    add(DO_FINISH, 0, "sparse_dense_switch");

    // A zero A row on lane row 0 of sparse sweeps: those lanes must not move
    add(DO_DEFAULTS);
    add(DO_SPARSE, SPARSE_ON);
    add(DO_KIND, KIND_FP8);
    add(DO_SWEEPS, 1);
    add(DO_BUBBLES, ARRAY_LAT + 2);
    add(DO_ZERO_A_ROWS, 1);
    add(DO_WATCH, WATCH_ROWS01);
    add(DO_SWEEPS, 1);
    add(DO_KIND, KIND_INT8);
    add(DO_BUBBLE_PCT, 40);
    add(DO_SWEEPS, 1);
    add(DO_BUBBLES, ARRAY_LAT + 2);
    add(DO_CHECK_SKIP);
    add(DO_ZERO_A_ROWS, 0);
    add(DO_BUBBLE_PCT, 0);
    add(DO_SWEEPS, 1);
    add(DO_FINISH, 0, "sparse_skip_isolation");

    // Lane row 0 selects only zero A elements while its pruned ones are
    // nonzero, so its lanes skip and must not move. Then every row carries
    // infinities and NaNs at pruned positions only, and zero B columns must
    // still skip against them.
    add(DO_DEFAULTS);
    add(DO_SPARSE, SPARSE_ON);
    add(DO_SWEEPS, 1);
    add(DO_BUBBLES, ARRAY_LAT + 2);
    add(DO_PRUNED_ROWS, 1);
    add(DO_WATCH, WATCH_ROWS01);
    add(DO_SWEEPS, 1);
    add(DO_KIND, KIND_FP8);
    add(DO_BUBBLE_PCT, 40);
    add(DO_SWEEPS, 1);
    add(DO_BUBBLES, ARRAY_LAT + 2);
    add(DO_CHECK_SKIP);
    add(DO_PRUNED_ROWS, ALL);
    add(DO_PRUNED_MODE, PRUNE_SPECIAL);
    add(DO_ZERO_COLS_PCT, 40);
    add(DO_B_ZERO_GROUP_PCT, 40);
    add(DO_SWEEPS, 3);
    add(DO_RANDOM_MASKS, 1);
    add(DO_PRUNED_ROWS, 32'h5555_5555 & ALL);
    add(DO_PRUNED_MODE, PRUNE_ZERO);
    add(DO_SWEEPS, 2);
    add(DO_KIND, KIND_INT8);
    add(DO_SWEEPS, 2);
    add(DO_FINISH, 0, "sparse_kept_zero_skips");

    // Single lanes of 32, 4 and 2 multipliers
    add(DO_SINGLE_LANES);
  endfunction

  task automatic check_still();
    longint moved = 0;
    for (int l = 0; l < NLANE; l++) if (watch[l]) moved += toggles[l] - toggles_start[l];
    if (moved != 0) begin
      errors++;
      $display("masked lanes toggled %0d register bits", moved);
    end
  endtask

  task automatic check_skip();
    longint skipped_toggles = 0;
    longint busy_toggles = 0;
    for (int l = 0; l < LANES; l++) skipped_toggles += toggles[l] - toggles_start[l];
    for (int l = LANES; l < 2 * LANES; l++) busy_toggles += toggles[l] - toggles_start[l];
    $display("skipped row toggles %0d, busy row toggles %0d", skipped_toggles, busy_toggles);
    if (skipped_toggles != 0 || busy_toggles == 0) begin
      errors++;
      $display("skipped lanes must not toggle while a busy row does");
    end
  endtask

  // Lane register toggles with half of the A groups zero, against the same
  // number of dense steps just before
  task automatic toggle_ratio();
    longint half_toggles = 0;
    for (int l = 0; l < NLANE; l++) half_toggles += toggles[l] - toggles_start[l];
    set_watch(0);
    $display("lane register toggles: dense %0d, half of A groups zero %0d (%0d%%)", dense_toggles,
             half_toggles, (dense_toggles == 0) ? 0 : half_toggles * 100 / dense_toggles);
    if (dense_toggles == 0 || half_toggles * 100 > dense_toggles * 60) begin
      errors++;
      $display("zero skipping must keep lane register toggles within 60%% of the dense run");
    end
  endtask

  task automatic set_watch(int preset);
    toggles_start = toggles;
    for (int l = 0; l < NLANE; l++) begin
      case (preset)
        WATCH_MASKED: watch[l] = (l / LANES == LANES - 1) || (l % LANES == 0);
        WATCH_ROWS01: watch[l] = l < 2 * LANES;
        WATCH_ALL: watch[l] = 1'b1;
        default: watch[l] = 1'b0;
      endcase
    end
  endtask

  // Named cases of the single lanes count as tests of their own
  task automatic single_lanes();
    solo_start = 1;
    wait (solo_done[0] && solo_done[1] && solo_done[2]);
    for (int l = 0; l < 3; l++) begin
      passed += solo_passed[l];
      failed += solo_failed[l];
    end
  endtask

  initial begin
    model = new;
    passed = 0;
    failed = 0;
    watch = '0;
    solo_start = 0;
    release_with_step = 0;
    rst_n = 0;
    flush = 0;
    test_en = 0;
    shape_default();
    drive_idle();
    bubbles(4);
    rst_n = 1;
    start_test();
    build_plan();

    foreach (plan[p]) begin
      case (plan[p].action)
        DO_DEFAULTS: shape_default();
        DO_A_FILL: a_fill = plan[p].arg;
        DO_B_FILL: b_fill = plan[p].arg;
        DO_BUBBLE_PCT: bubble_pct = plan[p].arg;
        DO_ZERO_ROWS_PCT: zero_a_rows_pct = plan[p].arg;
        DO_ZERO_COLS_PCT: zero_b_cols_pct = plan[p].arg;
        DO_RANDOM_MASKS: random_masks = plan[p].arg != 0;
        DO_ROW_MASK: fixed_row_mask = LANES'(plan[p].arg);
        DO_COL_MASK: fixed_col_mask = LANES'(plan[p].arg);
        DO_ZERO_A_ROWS: zero_a_rows = LANES'(plan[p].arg);
        DO_HOLD_B_LARGE: hold_b_large = plan[p].arg != 0;
        DO_ENABLE_ALL: enable_all = plan[p].arg != 0;
        DO_KIND: fmt_kind = plan[p].arg;
        DO_SCALE_NAN_PCT: scale_nan_pct = plan[p].arg;
        DO_CANCEL: cancel_pairs = plan[p].arg != 0;
        DO_TOGGLE_MARK: begin
          dense_toggles = 0;
          for (int l = 0; l < NLANE; l++) dense_toggles += toggles[l] - toggles_start[l];
          set_watch(WATCH_ALL);
        end
        DO_TOGGLE_RATIO: toggle_ratio();
        DO_SPECIAL_PCT: special_pct = plan[p].arg;
        DO_SPARSE: sparse_mode = plan[p].arg;
        DO_ZHI_PCT: zhi_pct = plan[p].arg;
        DO_EQUAL_PCT: equal_pct = plan[p].arg;
        DO_A_SPECIAL_AT: a_special_at = plan[p].arg;
        DO_B_SPECIAL_PCT: b_special_pct = plan[p].arg;
        DO_B_ZERO_GROUP_PCT: b_zero_group_pct = plan[p].arg;
        DO_B_PAIR_ZERO_PCT: b_pair_zero_pct = plan[p].arg;
        DO_PRUNED_ROWS: pruned_rows = LANES'(plan[p].arg);
        DO_PRUNED_MODE: pruned_mode = plan[p].arg;
        DO_SWEEPS: repeat (plan[p].arg) sweep();
        DO_BUBBLES: bubbles(plan[p].arg);
        DO_WATCH: set_watch(plan[p].arg);
        DO_CHECK_STILL: begin
          check_still();
          set_watch(0);
        end
        DO_CHECK_SKIP: begin
          check_skip();
          set_watch(0);
        end
        DO_FLUSH: begin
          @(negedge clk);
          flush = 1;
          drive_idle();
          @(negedge clk);
          flush = 0;
          expect_q.delete();
          skip_q.delete();
        end
        DO_RESET: begin
          @(negedge clk);
          rst_n = 0;
          drive_idle();
          release_with_step = 1;
        end
        DO_SINGLE_LANES: single_lanes();
        default: finish_test(plan[p].name);
      endcase
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "lane tests failed");
    $finish;
  end

endmodule
