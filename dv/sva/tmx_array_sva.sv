// Assertions bound to tmx_array and tmx_lane
module tmx_array_sva (
    clk,
    rst_n,
    flush,
    lane_en,
    s_dec_valid,
    s_dec_rows,
    s_dec_cols,
    s_dec_tag,
    m_gs_valid,
    m_gs_tag,
    m_gs_data,
    skip_valid,
    skip_count,
    live
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire [NLANE-1:0] lane_en;
  input wire s_dec_valid;
  input wire [LANES*DROW_W-1:0] s_dec_rows;
  input wire [LANES*DROW_W-1:0] s_dec_cols;
  input wire [TAG_W-1:0] s_dec_tag;
  input wire m_gs_valid;
  input wire [TAG_W-1:0] m_gs_tag;
  input wire [NLANE*GS_LANE_W-1:0] m_gs_data;
  input wire skip_valid;
  input wire [7:0] skip_count;
  input wire [2*NLANE-1:0] live;

  // Expected step pipeline, cleared by reset and flush like the design
  reg [ARRAY_LAT-1:0] valid_shadow;
  reg [TAG_W-1:0] tag_shadow[0:ARRAY_LAT-1];
  reg [2*NLANE-1:0] zero_shadow[0:ARRAY_LAT-1];
  reg [ARRAY_LAT-1:0] split_shadow;
  reg [NLANE-1:0] busy_shadow[0:ARRAY_LAT-1];
  reg [7:0] skips_shadow[0:ARRAY_LAT-1];
  wire [2*NLANE-1:0] zero_now;
  wire [2*NLANE-1:0] skip_now;
  wire [FMT_W-1:0] fmt_now = s_dec_tag[T_FMT_A+:FMT_W];
  wire fp8_now = (fmt_now == FMT_E4M3) || (fmt_now == FMT_E5M2) || (fmt_now == FMT_MXE4M3) ||
      (fmt_now == FMT_MXE5M2);
  wire split_now = (fmt_now == FMT_FP4) || (fmt_now == FMT_MXFP4) ||
      (s_dec_tag[T_SPARSE] && fp8_now);
  wire [NLANE-1:0] busy_now;
  integer k;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_shadow <= {ARRAY_LAT{1'b0}};
    end else begin
      valid_shadow <= {valid_shadow[ARRAY_LAT-2:0], s_dec_valid};
    end
    tag_shadow[0] <= s_dec_tag;
    split_shadow <= {split_shadow[ARRAY_LAT-2:0], split_now};
    zero_shadow[0] <= zero_now;
    busy_shadow[0] <= busy_now;
    skips_shadow[0] <= 8'($countones(skip_now));
    for (k = 1; k < ARRAY_LAT; k = k + 1) begin
      tag_shadow[k]   <= tag_shadow[k-1];
      zero_shadow[k]  <= zero_shadow[k-1];
      busy_shadow[k]  <= busy_shadow[k-1];
      skips_shadow[k] <= skips_shadow[k-1];
    end
  end

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) m_gs_valid == valid_shadow[ARRAY_LAT-1]);

  a_tag_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_gs_valid |-> m_gs_tag == tag_shadow[ARRAY_LAT-1]);

  a_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_gs_valid |-> !$isunknown(m_gs_tag));

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_gs_valid |-> !$isunknown(m_gs_data));

  a_skip_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip_valid |-> skip_count != 8'd0 && 32'(skip_count) <= 2 * NLANE);

  // A step's skipped groups are reported three cycles later, and only when
  // there are some
  a_skip_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip_valid == (valid_shadow[2] && skips_shadow[2] != 8'd0));

  a_skip_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip_valid |-> skip_count == skips_shadow[2]);

  // Zero and special flags over the A terms that a sparse group keeps: kept
  // value v of the column multiplies dense position 4(v div 2) plus its
  // index, from bits 1:0 of nibble v div 2 for even v and bits 3:2 for odd v
  function automatic bit [1:0] kept_a_flags(logic [DEC_TERMS*DEC_TERM_W-1:0] terms,
                                            logic [SPIDX_W-1:0] index, int first, int count);
    bit zero = 1'b1;
    bit special = 1'b0;
    for (int v = first; v < first + count; v++) begin
      int position = 4 * (v / 2) + int'(index[4*(v/2)+2*(v%2)+:2]);
      logic [DEC_TERM_W-1:0] term = terms[DEC_TERM_W*position+:DEC_TERM_W];
      if (!term[DT_ZERO]) zero = 1'b0;
      if (term[DT_INF] || term[DT_NAN]) special = 1'b1;
    end
    return {special, zero};
  endfunction

  // Both operands of a step are of one class (tmx_cmd rejects other pairs)
  function automatic int fmt_class(logic [FMT_W-1:0] fmt);
    case (fmt)
      FMT_INT8: return 0;
      FMT_E4M3, FMT_E5M2, FMT_MXE4M3, FMT_MXE5M2: return 1;
      FMT_FP4, FMT_MXFP4: return 2;
      FMT_FP16, FMT_BF16: return 3;
      default: return 4;
    endcase
  endfunction

  // Sparse steps come in INT8 and the plain FP8 pairs only
  a_sparse_format :
  assert property (@(posedge clk) disable iff (!rst_n) s_dec_valid && s_dec_tag[T_SPARSE] |->
      fmt_now == FMT_INT8 || fmt_now == FMT_E4M3 || fmt_now == FMT_E5M2);

  a_format_pair :
  assert property (@(posedge clk) disable iff (!rst_n) s_dec_valid |-> fmt_class(
      s_dec_tag[T_FMT_A+:FMT_W]
  ) == fmt_class(
      s_dec_tag[T_FMT_B+:FMT_W]
  ) && fmt_class(
      s_dec_tag[T_FMT_A+:FMT_W]
  ) != 4);

  genvar i, j, g;
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_row
      for (j = 0; j < LANES; j = j + 1) begin : g_col
        localparam integer LANE = i * LANES + j;
        wire in_mask = s_dec_tag[T_ROWM+i] && s_dec_tag[T_COLM+j];
        wire [GS_W-1:0] slot0 = m_gs_data[GS_LANE_W*LANE+:GS_W];
        wire [GS_W-1:0] slot1 = m_gs_data[GS_LANE_W*LANE+GS_W+:GS_W];
        wire stage_busy;

        // Zero groups without specials or NaN scales, and masked lanes. Group
        // 1 is zero on every step but FP4 and sparse FP8 steps. On sparse
        // steps A's flags cover only the A terms that the lane keeps: all 32
        // kept values on INT8 steps, 16 per group on FP8 steps.
        for (g = 0; g < 2; g = g + 1) begin : g_group
          wire [DEC_GRP_W-1:0] a_group = s_dec_rows[DROW_W*i+DR_GRP+DEC_GRP_W*g+:DEC_GRP_W];
          wire [DEC_GRP_W-1:0] b_group = s_dec_cols[DROW_W*j+DR_GRP+DEC_GRP_W*g+:DEC_GRP_W];
          wire [1:0] kept = kept_a_flags(
              s_dec_rows[DROW_W*i+DR_TERM+:DEC_TERMS*DEC_TERM_W],
              s_dec_cols[DROW_W*j+DR_IDX+:SPIDX_W],
              split_now ? 16 * g : 0,
              split_now ? 16 : 32
          );
          wire a_zero = s_dec_tag[T_SPARSE] ? kept[0] : a_group[DG_ZERO];
          wire a_special = s_dec_tag[T_SPARSE] ? kept[1] : a_group[DG_SPC];

          assign zero_now[2*LANE+g] = !in_mask ||
              (((a_zero && !b_group[DG_SPC]) || (b_group[DG_ZERO] && !a_special)) &&
               a_group[DG_SCALE+:E8M0_W] != E8M0_NAN && b_group[DG_SCALE+:E8M0_W] != E8M0_NAN);
        end
        assign busy_now[LANE] = s_dec_valid && in_mask;
        assign skip_now[2*LANE] = s_dec_valid && in_mask && zero_now[2*LANE];
        assign skip_now[2*LANE+1] = s_dec_valid && in_mask && split_now && zero_now[2*LANE+1];

        // Exactly the groups that are not skipped load, and both halves
        // follow group 0 on steps with one group
        a_live_group0 :
        assert property (@(posedge clk) disable iff (!rst_n)
            s_dec_valid |-> live[2*LANE] == (in_mask && !zero_now[2*LANE]));

        a_live_group1 :
        assert property (@(posedge clk) disable iff (!rst_n)
            s_dec_valid |-> live[2*LANE+1] ==
            (in_mask && !zero_now[split_now ? 2*LANE+1 : 2*LANE]));

        a_zero_group0_delivers_zero :
        assert property (@(posedge clk) disable iff (!rst_n)
            m_gs_valid && zero_shadow[ARRAY_LAT-1][2*LANE] |-> slot0 == {GS_W{1'b0}});

        a_zero_group1_delivers_zero :
        assert property (@(posedge clk) disable iff (!rst_n)
            m_gs_valid && (zero_shadow[ARRAY_LAT-1][2*LANE+1] || !split_shadow[ARRAY_LAT-1]) |->
            slot1 == {GS_W{1'b0}});

        // The lane clock must run while the lane has a step in flight
        assign stage_busy = busy_now[LANE] ||
            (valid_shadow[0] && busy_shadow[0][LANE]) ||
            (valid_shadow[1] && busy_shadow[1][LANE]) ||
            (valid_shadow[2] && busy_shadow[2][LANE]);

        a_lane_clock_enabled :
        assert property (@(posedge clk) disable iff (!rst_n) stage_busy |-> lane_en[LANE]);
      end
    end
  endgenerate

endmodule

// Operand isolation inside a lane, on the lane's own gated clock: each half
// holds its operand registers unless it loads, BF16 steps never load the
// last three multipliers of a quad, and the sparse select is steered only on
// sparse steps
module tmx_lane_sva #(
    parameter integer SLOT_W = 8,
    parameter integer MULTS  = 32
) (
    input wire clk,
    input wire [1:0] a_load,
    input wire [1:0] b_load,
    input wire bf16_step,
    input wire fp16_step,
    input wire dense_step,
    input wire [MULTS*SLOT_W-1:0] a_dense,
    input wire [MULTS*SLOT_W-1:0] a_pick,
    input wire [MULTS*SLOT_W-1:0] a_slots,
    input wire [MULTS*SLOT_W-1:0] b_slots
);

  localparam integer HALF_W = MULTS * SLOT_W / 2;
  localparam integer FP16_HIGH_W = 3;
  localparam integer TOP_W = SLOT_W - FP16_HIGH_W;

  a_dense_select :
  assert property (@(posedge clk) dense_step |-> a_pick == a_dense);

  genvar h, s;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_half
      a_a_held :
      assert property (@(posedge clk) !a_load[h] |=> $stable(a_slots[HALF_W*h+:HALF_W]));

      a_b_held :
      assert property (@(posedge clk) !b_load[h] |=> $stable(b_slots[HALF_W*h+:HALF_W]));
    end

    for (s = 0; s < MULTS; s = s + 1) begin : g_slot
      if (s % 4 != 0) begin : g_spare
        a_bf16_held :
        assert property (@(posedge clk) bf16_step |=> $stable(
            a_slots[SLOT_W*s+:SLOT_W]
        ) && $stable(
            b_slots[SLOT_W*s+:SLOT_W]
        ));
      end

      // A takes its FP16 high parts in quarters 2 and 3, B in 1 and 3
      if ((s % 4) / 2 == 1) begin : g_a_high
        a_a_fp16_top_held :
        assert property (@(posedge clk) fp16_step |=> $stable(
            a_slots[SLOT_W*s+FP16_HIGH_W+:TOP_W]
        ));
      end

      if ((s % 4) % 2 == 1) begin : g_b_high
        a_b_fp16_top_held :
        assert property (@(posedge clk) fp16_step |=> $stable(
            b_slots[SLOT_W*s+FP16_HIGH_W+:TOP_W]
        ));
      end
    end
  endgenerate

endmodule

bind tmx_array tmx_array_sva #(
    .LANES (LANES),
    .SPM_KB(SPM_KB)
) u_array_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .lane_en    (lane_en),
    .s_dec_valid(s_dec_valid),
    .s_dec_rows (s_dec_rows),
    .s_dec_cols (s_dec_cols),
    .s_dec_tag  (s_dec_tag),
    .m_gs_valid (m_gs_valid),
    .m_gs_tag   (m_gs_tag),
    .m_gs_data  (m_gs_data),
    .skip_valid (skip_valid),
    .skip_count (skip_count),
    .live       (live)
);

bind tmx_lane tmx_lane_sva #(
    .SLOT_W(DEC_SLOT_W),
    .MULTS (MULTS)
) u_lane_sva (
    .clk       (clk),
    .a_load    (a_take),
    .b_load    (b_load),
    .bf16_step (fmt_bf16 && (b_load != 2'b00)),
    .fp16_step (fmt_fp16 && (b_load != 2'b00)),
    .dense_step(!sparse),
    .a_dense   (s_a),
    .a_pick    (a_pick),
    .a_slots   (a_reg),
    .b_slots   (b_reg)
);
