// Single tmx_lane of MULTS multipliers, fed decoded operands through the
// formal check harness (whose specification assertions run here too) and
// scored against the reference model's group sums. Each named case is a list
// of steps with its own formats, bubbles, held A rows and half skips.
module tb_solo_lane #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128,
    parameter integer MULTS  = 32,
    parameter integer ROUNDS = 300
) (
    input  wire clk,
    input  wire start,
    output reg  done,
    output int  passed,
    output int  failed
);


  `include "tmx_defs.vh"

  localparam integer RAW_W = 8 * MULTS;
  localparam integer JUNK_W = MULTS * DEC_SLOT_W + 2 * MULTS * DEC_TERM_W;
  localparam integer WIDE_OK = (MULTS >= 4) ? 1 : 0;

  reg rst_n;
  reg in_valid;
  reg in_aload;
  reg [1:0] in_live;
  reg in_sparse;
  reg [FMT_W-1:0] in_fmt_a;
  reg [FMT_W-1:0] in_fmt_b;
  reg [RAW_W-1:0] in_a;
  reg [RAW_W-1:0] in_a_high;
  reg [RAW_W-1:0] in_b;
  reg [2*MULTS-1:0] in_index;
  reg [2*E8M0_W-1:0] in_a_scales;
  reg [2*E8M0_W-1:0] in_b_scales;
  reg [JUNK_W-1:0] in_junk_a;
  reg [JUNK_W-1:0] in_junk_b;
  reg [FMT_W-1:0] in_junk_fmt;

  tmx_lane_check #(
      .LANES       (LANES),
      .SPM_KB      (SPM_KB),
      .MULTS       (MULTS),
      .FREE_CONTROL(1),
      .FORMATS     ((MULTS >= 4) ? 15 : 7),
      .SPARSE      (1)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_aload   (in_aload),
      .in_live    (in_live),
      .in_sparse  (in_sparse),
      .in_fmt_a   (in_fmt_a),
      .in_fmt_b   (in_fmt_b),
      .in_a       (in_a),
      .in_a_high  (in_a_high),
      .in_b       (in_b),
      .in_index   (in_index),
      .in_a_scales(in_a_scales),
      .in_b_scales(in_b_scales),
      .in_junk_a  (in_junk_a),
      .in_junk_b  (in_junk_b),
      .in_junk_fmt(in_junk_fmt)
  );

  // One step of a case
  typedef struct {
    bit valid;
    bit aload;
    bit [1:0] live;
    bit sparse;
    bit [FMT_W-1:0] fmt_a;
    bit [FMT_W-1:0] fmt_b;
    bit [RAW_W-1:0] a;
    bit [RAW_W-1:0] a_high;
    bit [RAW_W-1:0] b;
    bit [2*MULTS-1:0] index;
    bit [2*E8M0_W-1:0] a_scales;
    bit [2*E8M0_W-1:0] b_scales;
  } step_t;

  step_t steps[$];

  function automatic bit is_mx(bit [FMT_W-1:0] fmt);
    return fmt == FMT_MXE4M3 || fmt == FMT_MXE5M2 || fmt == FMT_MXFP4;
  endfunction

  function automatic bit is_fp4(bit [FMT_W-1:0] fmt);
    return fmt == FMT_FP4 || fmt == FMT_MXFP4;
  endfunction

  function automatic bit is_wide(bit [FMT_W-1:0] fmt);
    return fmt == FMT_FP16 || fmt == FMT_BF16;
  endfunction

  // Expected group sums of one step from the reference model. Group g of an
  // FP4 step is nibbles g*MULTS to g*MULTS+MULTS-1.
  function automatic bit [GS_LANE_W-1:0] model_sums(bit [FMT_W-1:0] fa, bit [FMT_W-1:0] fb,
                                                    bit [RAW_W-1:0] a, bit [RAW_W-1:0] b,
                                                    bit [2*E8M0_W-1:0] sa, bit [2*E8M0_W-1:0] sb);
    bit [GS_LANE_W-1:0] out = '0;
    int groups = is_fp4(fa) ? 2 : 1;
    int n = is_wide(fa) ? MULTS / 4 : MULTS;
    for (int g = 0; g < groups; g++) begin
      bit [15:0] ea[] = new[n];
      bit [15:0] eb[] = new[n];
      bit [7:0] xa = is_mx(fa) ? sa[8*g+:8] : 8'd127;
      bit [7:0] xb = is_mx(fb) ? sb[8*g+:8] : 8'd127;
      for (int k = 0; k < n; k++) begin
        if (is_fp4(fa)) begin
          ea[k] = {12'd0, a[4*(g*MULTS+k)+:4]};
          eb[k] = {12'd0, b[4*(g*MULTS+k)+:4]};
        end else if (is_wide(fa)) begin
          ea[k] = a[16*k+:16];
          eb[k] = b[16*k+:16];
        end else begin
          ea[k] = {8'd0, a[8*k+:8]};
          eb[k] = {8'd0, b[8*k+:8]};
        end
      end
      out[GS_W*g+:GS_W] = tmx_model_pkg::tmx_gs_pack(
          tmx_model_pkg::tmx_group_sum(int'(fa), int'(fb), ea, eb, xa, xb));
    end
    return out;
  endfunction

  // Expected sums of a sparse step from the model's sparse group sum, which
  // takes 64 dense A elements, 32 kept values and their indices. The lane's
  // values sit at the front with zeros behind them. An FP8 lane of fewer than
  // 32 multipliers splits its groups at MULTS/2, so each of its groups is
  // moved into model group 0 on its own: whole pairs where a group holds
  // them, and otherwise the one kept value with a zero beside it whose index
  // points at an A element set to zero, which then takes no part.
  function automatic bit [GS_LANE_W-1:0] model_sparse_sums(
      bit [FMT_W-1:0] fa, bit [FMT_W-1:0] fb, bit [RAW_W-1:0] a, bit [RAW_W-1:0] a_high,
      bit [RAW_W-1:0] b, bit [2*MULTS-1:0] index);
    bit [GS_LANE_W-1:0] out = '0;
    bit [7:0] dense[2*MULTS];
    int half = MULTS / 2;
    for (int t = 0; t < MULTS; t++) begin
      dense[t] = a[8*t+:8];
      dense[MULTS+t] = a_high[8*t+:8];
    end
    for (int g = 0; g < ((fa == FMT_INT8) ? 1 : 2); g++) begin
      bit [15:0] ea[] = new[64];
      bit [15:0] ev[] = new[32];
      bit [63:0] idx = '0;
      int model_group = g;
      foreach (ea[t]) ea[t] = 16'd0;
      foreach (ev[k]) ev[k] = 16'd0;
      if (fa == FMT_INT8 || MULTS == DEC_SLOTS) begin
        for (int t = 0; t < 2 * MULTS; t++) ea[t] = {8'd0, dense[t]};
        for (int k = 0; k < MULTS; k++) ev[k] = {8'd0, b[8*k+:8]};
        idx[2*MULTS-1:0] = index;
      end else if (half >= 2) begin
        model_group = 0;
        for (int m = g * half; m < (g + 1) * half; m++) begin
          int q = (m - g * half) / 2;
          ev[2*q+m%2] = {8'd0, b[8*m+:8]};
          idx[4*q+2*(m%2)+:2] = index[2*m+:2];
          for (int r = 0; r < 4; r++) ea[4*q+r] = {8'd0, dense[4*(m/2)+r]};
        end
      end else begin
        bit [1:0] pick = index[2*g+:2];
        model_group = 0;
        for (int r = 0; r < 4; r++) ea[r] = {8'd0, dense[r]};
        ev[0] = {8'd0, b[8*g+:8]};
        ea[pick+2'd1] = 16'd0;
        idx[3:0] = {pick + 2'd1, pick};
      end
      out[GS_W*g+:GS_W] = tmx_model_pkg::tmx_gs_pack(
          tmx_model_pkg::tmx_sparse_group_sum(int'(fa), int'(fb), ea, ev, idx, model_group));
    end
    return out;
  endfunction

  // Operand values
  function automatic bit [15:0] element(bit [FMT_W-1:0] fmt, int kind);
    bit [15:0] r = 16'($urandom);
    case (kind)
      0: return is_fp4(fmt) ? {12'd0, r[3:0]} : is_wide(fmt) ? r : {8'd0, r[7:0]};
      1: return 16'd0;
      default: begin
        // Largest finite, smallest subnormal or a special, by format
        case (fmt)
          FMT_INT8: return (r[0]) ? 16'h0080 : 16'h007F;
          FMT_E4M3, FMT_MXE4M3: return {8'd0, r[15], (r[0]) ? 7'h7E : (r[1]) ? 7'h01 : 7'h7F};
          FMT_E5M2, FMT_MXE5M2: return {8'd0, r[15], (r[0]) ? 7'h7B : (r[1]) ? 7'h01 : 7'h7C};
          FMT_FP4, FMT_MXFP4: return {12'd0, r[15], (r[0]) ? 3'h7 : 3'h1};
          FMT_FP16: return {r[15], (r[0]) ? 15'h7BFF : (r[1]) ? 15'h0001 : 15'h7C00};
          default: return {r[15], (r[0]) ? 15'h7F7F : (r[1]) ? 15'h0001 : 15'h7F80};
        endcase
      end
    endcase
  endfunction

  function automatic bit [RAW_W-1:0] operand_row(bit [FMT_W-1:0] fmt, int zero_pct,
                                                 int extreme_pct);
    bit [RAW_W-1:0] row = '0;
    int n = is_fp4(fmt) ? 2 * MULTS : is_wide(fmt) ? MULTS / 4 : MULTS;
    int width = is_fp4(fmt) ? 4 : is_wide(fmt) ? 16 : 8;
    for (int k = 0; k < n; k++) begin
      int kind = ($urandom_range(99) < zero_pct) ? 1 : ($urandom_range(99) < extreme_pct) ? 2 : 0;
      bit [15:0] v = element(fmt, kind);
      for (int bit_index = 0; bit_index < width; bit_index++) row[width*k+bit_index] = v[bit_index];
    end
    return row;
  endfunction

  function automatic bit [2*E8M0_W-1:0] scale_pair(int nan_pct);
    bit [2*E8M0_W-1:0] s;
    for (int g = 0; g < 2; g++) begin
      s[8*g+:8] = ($urandom_range(99) < nan_pct) ? 8'hFF : 8'($urandom_range(254));
    end
    return s;
  endfunction

  // A random operand pair of the given class: 0 INT8, 1 FP8, 2 MXFP8, 3 FP4,
  // 4 MXFP4, 5 FP16, 6 BF16
  task automatic pick_formats(int kind, output bit [FMT_W-1:0] fa, output bit [FMT_W-1:0] fb);
    case (kind)
      0: begin
        fa = FMT_INT8;
        fb = FMT_INT8;
      end
      1: begin
        fa = ($urandom_range(1) != 0) ? FMT_E4M3 : FMT_E5M2;
        fb = ($urandom_range(1) != 0) ? FMT_E4M3 : FMT_E5M2;
      end
      2: begin
        fa = ($urandom_range(1) != 0) ? FMT_MXE4M3 : FMT_MXE5M2;
        fb = ($urandom_range(1) != 0) ? FMT_MXE4M3 : FMT_MXE5M2;
      end
      3: begin
        fa = FMT_FP4;
        fb = FMT_FP4;
      end
      4: begin
        fa = FMT_MXFP4;
        fb = FMT_MXFP4;
      end
      5: begin
        fa = FMT_FP16;
        fb = FMT_FP16;
      end
      default: begin
        fa = FMT_BF16;
        fb = FMT_BF16;
      end
    endcase
  endtask

  // Random sweeps: a new A row and format pair, then B rows with bubbles
  // and, on FP4 steps, halves that skip on their own
  task automatic random_sweeps(int kinds_mask, int count, int zero_pct, int extreme_pct,
                               int bubble_pct, int half_pct);
    for (int w = 0; w < count; w++) begin
      int kind;
      bit [FMT_W-1:0] fa;
      bit [FMT_W-1:0] fb;
      bit [RAW_W-1:0] a;
      bit [2*E8M0_W-1:0] sa;
      int length = $urandom_range(6, 1);
      do kind = $urandom_range(6); while (!kinds_mask[kind] || (kind >= 5 && WIDE_OK == 0));
      pick_formats(kind, fa, fb);
      a  = operand_row(fa, zero_pct, extreme_pct);
      sa = scale_pair(5);
      for (int n = 0; n < length; n++) begin
        step_t st;
        while ($urandom_range(
            99
        ) < bubble_pct) begin
          st = '{default: '0};
          steps.push_back(st);
        end
        st.valid = 1;
        st.aload = (n == 0);
        st.live  = 2'b11;
        if ($urandom_range(99) < half_pct) st.live = 2'($urandom_range(2, 1));
        st.fmt_a = fa;
        st.fmt_b = fb;
        st.a = a;
        st.b = operand_row(fb, zero_pct, extreme_pct);
        st.a_scales = sa;
        st.b_scales = scale_pair(5);
        steps.push_back(st);
      end
    end
  endtask

  // Sparse INT8 and FP8 sweeps among dense ones, with equal indices now and
  // then, held A rows, bubbles and half skips
  task automatic sparse_sweeps(int count, int zero_pct, int extreme_pct, int bubble_pct,
                               int half_pct, int equal_pct);
    for (int w = 0; w < count; w++) begin
      bit [FMT_W-1:0] fa;
      bit [FMT_W-1:0] fb;
      bit [RAW_W-1:0] a;
      bit [RAW_W-1:0] a_high;
      bit sparse = $urandom_range(3) != 0;
      int length = $urandom_range(6, 1);
      pick_formats($urandom_range(1), fa, fb);
      a = operand_row(fa, zero_pct, extreme_pct);
      a_high = operand_row(fa, zero_pct, extreme_pct);
      for (int n = 0; n < length; n++) begin
        step_t st = '{default: '0};
        while ($urandom_range(99) < bubble_pct) steps.push_back(st);
        st.valid = 1;
        st.aload = (n == 0);
        st.live  = 2'b11;
        if ($urandom_range(99) < half_pct) st.live = 2'($urandom_range(2, 1));
        st.sparse = sparse;
        st.fmt_a = fa;
        st.fmt_b = fb;
        st.a = a;
        st.a_high = a_high;
        st.b = operand_row(fb, zero_pct, extreme_pct);
        for (int m = 0; m < MULTS; m++) begin
          st.index[2*m+:2] = 2'($urandom);
          if (m % 2 == 1 && $urandom_range(99) < equal_pct) st.index[2*m+:2] = st.index[2*m-2+:2];
        end
        st.a_scales = scale_pair(5);
        st.b_scales = scale_pair(5);
        steps.push_back(st);
      end
    end
  endtask

  // A directed step: one sweep of one step
  function automatic step_t one_step(bit [FMT_W-1:0] fa, bit [FMT_W-1:0] fb, bit [RAW_W-1:0] a,
                                     bit [RAW_W-1:0] b, bit [7:0] sa0, bit [7:0] sb0, bit [7:0] sa1,
                                     bit [7:0] sb1);
    step_t st;
    st.valid = 1;
    st.aload = 1;
    st.live = 2'b11;
    st.fmt_a = fa;
    st.fmt_b = fb;
    st.a = a;
    st.b = b;
    st.a_scales = {sa1, sa0};
    st.b_scales = {sb1, sb0};
    return st;
  endfunction

  // Run the queued steps, then score them against the model
  int errors;
  int checked;
  int nonzero;
  int special;
  bit [GS_LANE_W-1:0] expect_pipe[ARRAY_LAT];
  bit valid_pipe[ARRAY_LAT];
  bit [1:0] live_pipe[ARRAY_LAT];
  bit [FMT_W-1:0] held_fmt_a;
  bit [FMT_W-1:0] held_fmt_b;
  bit [RAW_W-1:0] held_a;
  bit [RAW_W-1:0] held_a_high;
  bit held_sparse;
  bit [2*E8M0_W-1:0] held_a_scales;

  task automatic run_steps();
    foreach (valid_pipe[k]) valid_pipe[k] = 0;
    while (steps.size() != 0 || valid_pipe[0] || valid_pipe[1] || valid_pipe[2] || valid_pipe[3]) begin
      step_t st = '{default: '0};
      bit [1:0] live;
      if (steps.size() != 0) st = steps.pop_front();
      @(negedge clk);
      if (valid_pipe[ARRAY_LAT-1]) begin
        bit [GS_LANE_W-1:0] got = u_check.lane_gs;
        bit [GS_LANE_W-1:0] want = expect_pipe[ARRAY_LAT-1];
        for (int g = 0; g < 2; g++) begin
          if (!live_pipe[ARRAY_LAT-1][g]) continue;
          checked++;
          if (want[GS_W*g+GS_SPC+:GS_SPC_W] != SPC_FINITE) special++;
          else if (want[GS_W*g+GS_MANT+:GS_MANT_W] != 0) nonzero++;
          if (got[GS_W*g+:GS_W] !== want[GS_W*g+:GS_W]) begin
            errors++;
            if (errors <= 5)
              $display(
                  "lane %0d group %0d: spc %0d exp %0d mant %0d, model spc %0d exp %0d mant %0d",
                  MULTS,
                  g,
                  got[GS_W*g+GS_SPC+:GS_SPC_W],
                  $signed(
                      got[GS_W*g+GS_EXP+:GS_EXP_W]
                  ),
                  $signed(
                      got[GS_W*g+GS_MANT+:GS_MANT_W]
                  ),
                  want[GS_W*g+GS_SPC+:GS_SPC_W],
                  $signed(
                      want[GS_W*g+GS_EXP+:GS_EXP_W]
                  ),
                  $signed(
                      want[GS_W*g+GS_MANT+:GS_MANT_W]
                  )
              );
          end
        end
      end
      for (int k = ARRAY_LAT - 1; k > 0; k--) begin
        valid_pipe[k]  = valid_pipe[k-1];
        live_pipe[k]   = live_pipe[k-1];
        expect_pipe[k] = expect_pipe[k-1];
      end
      in_valid = st.valid;
      in_aload = st.aload;
      in_live = st.live;
      in_sparse = st.sparse;
      in_fmt_a = st.fmt_a;
      in_fmt_b = st.fmt_b;
      in_a = st.a;
      in_a_high = st.a_high;
      in_b = st.b;
      in_index = st.index;
      in_a_scales = st.a_scales;
      in_b_scales = st.b_scales;
      for (int w = 0; w < JUNK_W; w++) begin
        in_junk_a[w] = 1'($urandom);
        in_junk_b[w] = 1'($urandom);
      end
      in_junk_fmt = 4'($urandom);
      if (!st.valid) begin
        in_fmt_a  = 4'($urandom);
        in_sparse = 1'($urandom);
        for (int w = 0; w < RAW_W; w++) begin
          in_a[w] = 1'($urandom);
          in_a_high[w] = 1'($urandom);
          in_b[w] = 1'($urandom);
        end
        for (int w = 0; w < 2 * MULTS; w++) in_index[w] = 1'($urandom);
      end
      if (st.valid && st.aload) begin
        held_fmt_a = st.fmt_a;
        held_fmt_b = st.fmt_b;
        held_a = st.a;
        held_a_high = st.a_high;
        held_sparse = st.sparse;
        held_a_scales = st.a_scales;
      end
      live = (is_fp4(held_fmt_a) || (held_sparse && held_fmt_a != FMT_INT8)) ?
          st.live : {2{st.live[0]}};
      valid_pipe[0] = st.valid;
      live_pipe[0] = live;
      if (st.valid && held_sparse)
        expect_pipe[0] = model_sparse_sums(
            held_fmt_a, held_fmt_b, held_a, held_a_high, st.b, st.index
        );
      else if (st.valid)
        expect_pipe[0] = model_sums(
            held_fmt_a, held_fmt_b, held_a, st.b, held_a_scales, st.b_scales
        );
    end
  endtask

  task automatic finish_case(string name, int min_checked);
    if (errors == 0 && checked >= min_checked) begin
      passed++;
      $display("PASS %s (lane of %0d, %0d group sums checked, %0d non-zero, %0d special)", name,
               MULTS, checked, nonzero, special);
    end else begin
      failed++;
      $display("FAIL %s (lane of %0d, %0d errors, %0d group sums checked)", name, MULTS, errors,
               checked);
    end
    errors  = 0;
    checked = 0;
    nonzero = 0;
    special = 0;
  endtask


  // Element k of a row, by element width
  function automatic void put(ref bit [RAW_W-1:0] row, input int width, input int k,
                              input bit [15:0] value);
    for (int b = 0; b < width; b++) row[width*k+b] = value[b];
  endfunction

  // Slots 4t+1 to 4t+3 of the operand registers, which BF16 must not touch
  function automatic bit [2*MULTS*DEC_SLOT_W-1:0] held_slices();
    bit [2*MULTS*DEC_SLOT_W-1:0] v = '0;
    for (int s = 0; s < MULTS; s++) begin
      if (s % 4 != 0) begin
        v[DEC_SLOT_W*s+:DEC_SLOT_W] = u_check.u_lane.a_reg[DEC_SLOT_W*s+:DEC_SLOT_W];
        v[DEC_SLOT_W*(MULTS+s)+:DEC_SLOT_W] = u_check.u_lane.b_reg[DEC_SLOT_W*s+:DEC_SLOT_W];
      end
    end
    return v;
  endfunction

  function automatic bit [2*MULTS*DEC_SLOT_W-1:0] used_slices();
    bit [2*MULTS*DEC_SLOT_W-1:0] v = '0;
    for (int s = 0; s < MULTS; s += 4) begin
      v[DEC_SLOT_W*s+:DEC_SLOT_W] = u_check.u_lane.a_reg[DEC_SLOT_W*s+:DEC_SLOT_W];
      v[DEC_SLOT_W*(MULTS+s)+:DEC_SLOT_W] = u_check.u_lane.b_reg[DEC_SLOT_W*s+:DEC_SLOT_W];
    end
    return v;
  endfunction

  task automatic directed_cases();
    bit [RAW_W-1:0] a;
    bit [RAW_W-1:0] b;
    bit [2*MULTS*DEC_SLOT_W-1:0] held_start;
    bit [2*MULTS*DEC_SLOT_W-1:0] used_start;

    // E4M3 subnormals next to big_value products: 0x03 * 0x7A (1.875) summed
    // exactly beside 0x58 * 0x58 and truncated to zero beside 0x7E * 0x7E,
    // then random subnormals against random big_value values
    a = '0;
    b = '0;
    put(a, 8, 0, 16'h03);
    put(b, 8, 0, 16'h7A);
    put(a, 8, 1, 16'h58);
    put(b, 8, 1, 16'h58);
    steps.push_back(one_step(FMT_E4M3, FMT_E4M3, a, b, 127, 127, 127, 127));
    put(a, 8, 1, 16'h7E);
    put(b, 8, 1, 16'h7E);
    steps.push_back(one_step(FMT_E4M3, FMT_E4M3, a, b, 127, 127, 127, 127));
    for (int n = 0; n < 40; n++) begin
      a = '0;
      b = '0;
      for (int k = 0; k < MULTS; k++) begin
        put(a, 8, k, {
            8'd0,
            1'($urandom),
            (k % 3 == 0) ? {4'h0, 3'($urandom)} : {4'($urandom_range(
                15, 12
            )), 3'($urandom_range(
                6
            ))}
            });
        put(b, 8, k, {
            8'd0,
            1'($urandom),
            (k % 2 == 0) ? {4'h0, 3'($urandom)} : {4'($urandom_range(
                15, 10
            )), 3'($urandom_range(
                6
            ))}
            });
      end
      steps.push_back(one_step(FMT_E4M3, FMT_E4M3, a, b, 127, 127, 127, 127));
    end
    run_steps();
    finish_case("e4m3_subnormals_with_large", 42);

    // FP16 subnormals grouped with big_value operands, and BF16 the same way
    for (int n = 0; n < 60; n++) begin
      bit [FMT_W-1:0] f = (n % 3 == 2) ? FMT_BF16 : FMT_FP16;
      a = '0;
      b = '0;
      for (int k = 0; k < MULTS / 4; k++) begin
        bit [15:0] tiny_value = (f == FMT_FP16) ? {1'($urandom), 5'd0, 10'($urandom)} :
            {1'($urandom), 8'd0, 7'($urandom)};
        bit [15:0] big_value = (f == FMT_FP16) ? {1'($urandom), 5'($urandom_range(
            30, 24
        )), 10'($urandom)} : {1'($urandom), 8'($urandom_range(
            254, 200
        )), 7'($urandom)};
        put(a, 16, k, (k % 2 == 0) ? tiny_value : big_value);
        put(b, 16, k, (k % 3 == 0) ? tiny_value : big_value);
      end
      steps.push_back(one_step(f, f, a, b, 127, 127, 127, 127));
    end
    run_steps();
    finish_case("fp16_subnormals_with_large", 60);

    // Near-total cancellation: +256 and -256, four products of 0.875 places
    // that truncate to zero and one of -2 places, so the truncated bits
    // decide the sign; then the same without the negative one (exact zero)
    a = '0;
    b = '0;
    put(a, 8, 0, 16'h58);
    put(b, 8, 0, 16'h58);
    put(a, 8, 1, 16'hD8);
    put(b, 8, 1, 16'h58);
    for (int k = 2; k < 6; k++) begin
      put(a, 8, k, 16'h1E);
      put(b, 8, k, 16'h20);
    end
    put(a, 8, 6, 16'hA8);
    put(b, 8, 6, 16'h20);
    steps.push_back(one_step(FMT_E4M3, FMT_E4M3, a, b, 127, 127, 127, 127));
    put(a, 8, 6, 16'h00);
    steps.push_back(one_step(FMT_E4M3, FMT_E4M3, a, b, 127, 127, 127, 127));
    for (int n = 0; n < 40; n++) begin
      bit [FMT_W-1:0] f = (n % 2 == 0) ? FMT_E4M3 : FMT_E5M2;
      a = operand_row(f, 30, 0);
      b = operand_row(f, 30, 0);
      put(a, 8, 0, 16'h7A);
      put(b, 8, 0, 16'h7A);
      put(a, 8, 1, 16'hFA);
      put(b, 8, 1, 16'h7A);
      steps.push_back(one_step(f, f, a, b, 127, 127, 127, 127));
    end
    run_steps();
    finish_case("fp8_cancellation_sign", 42);

    // E5M2 infinity times zero in either order, and opposite infinities
    a = operand_row(FMT_E5M2, 20, 0);
    b = operand_row(FMT_E5M2, 20, 0);
    put(a, 8, 3, 16'h7C);
    put(b, 8, 3, 16'h80);
    steps.push_back(one_step(FMT_E5M2, FMT_E5M2, a, b, 127, 127, 127, 127));
    put(a, 8, 3, 16'h00);
    put(b, 8, 3, 16'hFC);
    steps.push_back(one_step(FMT_E5M2, FMT_E5M2, a, b, 127, 127, 127, 127));
    put(a, 8, 3, 16'h3C);
    put(b, 8, 3, 16'h7C);
    put(a, 8, 9, 16'hBC);
    put(b, 8, 9, 16'h7C);
    steps.push_back(one_step(FMT_E5M2, FMT_E5M2, a, b, 127, 127, 127, 127));
    put(a, 8, 9, 16'h3C);
    steps.push_back(one_step(FMT_E5M2, FMT_E5M2, a, b, 127, 127, 127, 127));
    run_steps();
    finish_case("e5m2_inf_times_zero", 4);

    // E4M3 NaN of either sign against finite values and zeros
    for (int n = 0; n < 8; n++) begin
      a = operand_row(FMT_E4M3, 20, 0);
      b = operand_row(FMT_E4M3, 20, 0);
      if (n % 2 == 0) put(a, 8, $urandom_range(MULTS - 1), (n % 4 < 2) ? 16'h7F : 16'hFF);
      else put(b, 8, $urandom_range(MULTS - 1), (n % 4 < 2) ? 16'h7F : 16'hFF);
      steps.push_back(one_step(FMT_E4M3, FMT_E4M3, a, b, 127, 127, 127, 127));
    end
    run_steps();
    finish_case("e4m3_nan", 8);

    // E8M0 NaN scale, on an all-zero MXE4M3 block and on finite blocks of
    // every MX format, in either group of an MXFP4 step
    steps.push_back(one_step(FMT_MXE4M3, FMT_MXE4M3, '0, '0, 8'hFF, 127, 127, 127));
    steps.push_back(one_step(
                    FMT_MXE5M2,
                    FMT_MXE4M3,
                    operand_row(
                        FMT_MXE5M2, 10, 0
                    ),
                    operand_row(
                        FMT_MXE4M3, 10, 0
                    ),
                    127,
                    8'hFF,
                    127,
                    127
                    ));
    steps.push_back(one_step(
                    FMT_MXFP4,
                    FMT_MXFP4,
                    operand_row(
                        FMT_MXFP4, 10, 0
                    ),
                    operand_row(
                        FMT_MXFP4, 10, 0
                    ),
                    100,
                    130,
                    8'hFF,
                    127
                    ));
    steps.push_back(one_step(
                    FMT_MXFP4,
                    FMT_MXFP4,
                    operand_row(
                        FMT_MXFP4, 10, 0
                    ),
                    operand_row(
                        FMT_MXFP4, 10, 0
                    ),
                    8'hFF,
                    130,
                    120,
                    140
                    ));
    run_steps();
    finish_case("e8m0_nan_scale", 6);

    // Two MXFP4 groups in one step with 2^20 between neighbouring block
    // scales: 32 products 1.0 * 1.0 in group 0 at scale 127 and one in group
    // 1 with an A scale of 147; then random blocks with far-apart scales
    a = '0;
    b = '0;
    for (int k = 0; k < 32; k++) begin
      put(a, 4, k, 16'h2);
      put(b, 4, k, 16'h2);
    end
    put(a, 4, 32, 16'h2);
    put(b, 4, 32, 16'h2);
    steps.push_back(one_step(FMT_MXFP4, FMT_MXFP4, a, b, 127, 127, 147, 127));
    for (int n = 0; n < 60; n++) begin
      bit [7:0] base = 8'($urandom_range(200, 20));
      steps.push_back(one_step(
                      FMT_MXFP4,
                      FMT_MXFP4,
                      operand_row(
                          FMT_MXFP4, 20, 0
                      ),
                      operand_row(
                          FMT_MXFP4, 20, 0
                      ),
                      base,
                      8'($urandom_range(
                          254
                      )),
                      base + 8'd20,
                      8'($urandom_range(
                          254))
                      ));
    end
    run_steps();
    finish_case("mxfp4_two_groups_2p20", 120);

    // BF16 holds the last three multipliers of each quad: fill them with
    // FP8 values, then run BF16 sweeps and compare
    for (int n = 0; n < 4; n++) begin
      steps.push_back(one_step(
                      FMT_E4M3,
                      FMT_E4M3,
                      operand_row(
                          FMT_E4M3, 0, 0
                      ),
                      operand_row(
                          FMT_E4M3, 0, 0
                      ),
                      127,
                      127,
                      127,
                      127
                      ));
    end
    run_steps();
    held_start = held_slices();
    used_start = used_slices();
    random_sweeps(64, 20, 10, 10, 20, 0);
    run_steps();
    if (held_slices() != held_start) begin
      errors++;
      $display("BF16 steps changed the operand registers of unused quad slots");
    end
    if (used_slices() == used_start) begin
      errors++;
      $display("BF16 steps left the used slots unchanged too, so the check proves nothing");
    end
    finish_case("bf16_held_slices", 20);

    // A zero term next to an old infinity: term 5 holds +inf in B, then zero
    // in B on the next step against the same finite A
    a = operand_row(FMT_E5M2, 0, 0);
    put(a, 8, 5, 16'h3C);
    b = operand_row(FMT_E5M2, 0, 0);
    put(b, 8, 5, 16'h7C);
    steps.push_back(one_step(FMT_E5M2, FMT_E5M2, a, b, 127, 127, 127, 127));
    put(b, 8, 5, 16'h00);
    begin
      step_t st = one_step(FMT_E5M2, FMT_E5M2, a, b, 127, 127, 127, 127);
      st.aload = 0;
      steps.push_back(st);
      put(b, 8, 5, 16'h80);
      st.b = b;
      steps.push_back(st);
    end
    run_steps();
    finish_case("zero_term_after_inf", 3);
  endtask

  initial begin
    done = 0;
    passed = 0;
    failed = 0;
    errors = 0;
    checked = 0;
    nonzero = 0;
    special = 0;
    rst_n = 0;
    in_valid = 0;
    in_aload = 0;
    in_live = 0;
    in_sparse = 0;
    in_a_high = '0;
    in_index = '0;
    in_fmt_a = 0;
    in_fmt_b = 0;
    in_a = '0;
    in_b = '0;
    in_a_scales = '0;
    in_b_scales = '0;
    in_junk_a = '0;
    in_junk_b = '0;
    in_junk_fmt = '0;
    wait (start);
    repeat (2) @(negedge clk);
    rst_n = 1;

    if (MULTS == DEC_SLOTS) directed_cases();

    // Every format class, random values with zeros and extremes
    random_sweeps(127, ROUNDS, 20, 10, 20, 0);
    run_steps();
    finish_case($sformatf("random_formats_%0d", MULTS), ROUNDS);

    // FP4 halves that skip on their own, held A rows and bubbles
    random_sweeps(24, ROUNDS / 2, 30, 10, 30, 40);
    run_steps();
    finish_case($sformatf("fp4_half_skips_%0d", MULTS), ROUNDS / 2);

    // 2:4 sparse INT8 and FP8 among dense sweeps, then with specials and
    // zeros at pruned and kept positions alike
    sparse_sweeps(ROUNDS / 2, 20, 10, 20, 30, 25);
    run_steps();
    finish_case($sformatf("sparse_steps_%0d", MULTS), ROUNDS / 2);

    sparse_sweeps(ROUNDS / 2, 30, 60, 20, 30, 25);
    run_steps();
    finish_case($sformatf("sparse_specials_%0d", MULTS), ROUNDS / 2);

    // Specials and NaN scales everywhere
    random_sweeps(126, ROUNDS / 2, 30, 60, 0, 20);
    run_steps();
    finish_case($sformatf("specials_%0d", MULTS), ROUNDS / 2);

    done = 1;
  end

endmodule
