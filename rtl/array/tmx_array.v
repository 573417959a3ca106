// The LANES x LANES grid of lanes. Lane (i, j) takes decoded A row i and B
// column j and produces the group sums of output element (i, j) of the step's
// sub-tile, ARRAY_LAT cycles after the step arrives. A group whose A or B
// group is all zero, or a lane that the step masks off, keeps its operands and
// pipeline still and delivers an exact zero. On sparse steps A's side of that
// rule looks only at the A terms that column j's indices select for the lane.
// The two groups of an FP4 step skip on their own, and so do the two groups of
// a sparse FP8 step. The valid, tag and per-lane control bits travel beside
// the lanes on the free-running clock.
module tmx_array (
    clk,
    rst_n,
    flush,
    test_en,
    lane_en,
    s_dec_valid,
    s_dec_aload,
    s_dec_rows,
    s_dec_cols,
    s_dec_tag,
    m_gs_valid,
    m_gs_tag,
    m_gs_data,
    skip_valid,
    skip_count
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;
  // Below 32 every lane takes only the first MULTS slots and 2*MULTS terms of
  // its row and column. This makes a smaller array for layout, whose group
  // sums cover only those terms.
  parameter integer MULTS = 32;

  `include "tmx_defs.vh"

  localparam integer COUNT_W = 8;
  localparam integer ROW_COUNT_W = $clog2(2 * LANES + 1);

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire test_en;
  input wire [NLANE-1:0] lane_en;
  input wire s_dec_valid;
  input wire s_dec_aload;
  input wire [LANES*DROW_W-1:0] s_dec_rows;
  input wire [LANES*DROW_W-1:0] s_dec_cols;
  input wire [TAG_W-1:0] s_dec_tag;
  output wire m_gs_valid;
  output wire [TAG_W-1:0] m_gs_tag;
  output wire [NLANE*GS_LANE_W-1:0] m_gs_data;
  output wire skip_valid;
  output wire [COUNT_W-1:0] skip_count;

  // Step pipeline beside the lanes. Stage k holds the step that lane stage k
  // works on: operands (0), products (1), aligned rows (2) and group sums (3).
  // Each lane has two live bits per stage, one per half. The halves move
  // together except on FP4 steps, where half g carries group g.
  reg [ARRAY_LAT-1:0] valid_reg;
  reg [TAG_W-1:0] tag_reg[0:ARRAY_LAT-1];
  reg [2*NLANE-1:0] live_reg[0:ARRAY_LAT-1];

  // Lane halves that must load A at their next live step
  reg [2*NLANE-1:0] a_pend_reg;

  // Skip counter pipeline
  reg skip_step_reg;
  reg [2*NLANE-1:0] skip_reg;
  reg row_count_valid_reg;
  reg [LANES*ROW_COUNT_W-1:0] row_count_reg;
  reg skip_valid_reg;
  reg [COUNT_W-1:0] skip_count_reg;

  wire [LANES-1:0] row_mask = s_dec_tag[T_ROWM+:LANES];
  wire [LANES-1:0] col_mask = s_dec_tag[T_COLM+:LANES];
  wire [FMT_W-1:0] fmt_a = s_dec_tag[T_FMT_A+:FMT_W];
  wire fp4_step = (fmt_a == FMT_FP4) || (fmt_a == FMT_MXFP4);
  wire fp8_step = (fmt_a == FMT_E4M3) || (fmt_a == FMT_E5M2) || (fmt_a == FMT_MXE4M3) ||
      (fmt_a == FMT_MXE5M2);
  wire sparse_step = s_dec_tag[T_SPARSE];
  wire split_step = fp4_step || (sparse_step && fp8_step);

  wire [2*NLANE-1:0] live;
  wire [2*NLANE-1:0] skip;
  wire [2*NLANE-1:0] a_load;

  // Per-lane step decision. A group is skipped when either operand's group
  // is all zero, unless the other one holds an infinity or NaN or a scale is
  // NaN. Group 1 only exists on FP4 and sparse FP8 steps.
  genvar i, j, g, k;

  // Sparse A rows hold 2*DEC_SLOTS dense terms, the upper half in the extra
  // slots. A lane of MULTS multipliers takes terms MULTS to 2*MULTS-1 as its
  // high slots, which for a smaller lane are ordinary slots.
  wire [MULTS*DEC_SLOT_W-1:0] a_high[0:LANES-1];

  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_high
      if (MULTS == DEC_SLOTS) begin : g_extra
        assign a_high[i] = s_dec_rows[DROW_W*i+DR_XSLOT+:DEC_SLOTS*DEC_SLOT_W];
      end else begin : g_slots
        assign a_high[i] = s_dec_rows[DROW_W*i+DR_SLOT+MULTS*DEC_SLOT_W+:MULTS*DEC_SLOT_W];
      end
    end
  endgenerate

  // Per-term flags of every A row, and the dense positions that the indices
  // of every B column select (two of each group of four, as the lane's 4:1
  // select picks them). A sparse group of lane (i, j) keeps only the A terms
  // in both sets.
  wire [2*MULTS-1:0] a_term_live[0:LANES-1];
  wire [2*MULTS-1:0] a_term_special[0:LANES-1];
  wire [2*MULTS-1:0] kept_mask[0:LANES-1];

  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_term_flags
      for (k = 0; k < 2 * MULTS; k = k + 1) begin : g_term
        wire [DEC_TERM_W-1:0] term = s_dec_rows[DROW_W*i+DR_TERM+DEC_TERM_W*k+:DEC_TERM_W];

        assign a_term_live[i][k] = !term[DT_ZERO];
        assign a_term_special[i][k] = term[DT_INF] || term[DT_NAN];
      end
    end

    for (j = 0; j < LANES; j = j + 1) begin : g_kept_mask
      for (k = 0; k < MULTS / 2; k = k + 1) begin : g_quad
        wire [3:0] pair = s_dec_cols[DROW_W*j+DR_IDX+4*k+:4];

        assign kept_mask[j][4*k+:4] = (4'b0001 << pair[1:0]) | (4'b0001 << pair[3:2]);
      end
    end
  endgenerate

  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_row
      for (j = 0; j < LANES; j = j + 1) begin : g_col
        localparam integer LANE = i * LANES + j;
        wire active = s_dec_valid && row_mask[i] && col_mask[j];
        wire [1:0] zero_group;
        wire lane_clk;
        wire [GS_LANE_W-1:0] lane_gs;
        wire [DEC_GRP*E8M0_W-1:0] a_scales;
        wire [DEC_GRP*E8M0_W-1:0] b_scales;

        // Kept A terms. An INT8 step has one group over every multiplier,
        // and a sparse FP8 step one per lane half, whose multipliers take
        // the lower and the upper MULTS dense positions.
        wire [2*MULTS-1:0] kept_live = a_term_live[i] & kept_mask[j];
        wire [2*MULTS-1:0] kept_special = a_term_special[i] & kept_mask[j];
        wire low_zero = ~|kept_live[MULTS-1:0];
        wire high_zero = ~|kept_live[2*MULTS-1:MULTS];
        wire low_special = |kept_special[MULTS-1:0];
        wire high_special = |kept_special[2*MULTS-1:MULTS];
        wire [1:0] kept_group_zero = {high_zero, split_step ? low_zero : low_zero && high_zero};
        wire [1:0] kept_group_special = {
          high_special, split_step ? low_special : low_special || high_special
        };

        for (g = 0; g < DEC_GRP; g = g + 1) begin : g_group
          wire [DEC_GRP_W-1:0] a_group = s_dec_rows[DROW_W*i+DR_GRP+DEC_GRP_W*g+:DEC_GRP_W];
          wire [DEC_GRP_W-1:0] b_group = s_dec_cols[DROW_W*j+DR_GRP+DEC_GRP_W*g+:DEC_GRP_W];
          wire scale_nan = (a_group[DG_SCALE+:E8M0_W] == E8M0_NAN) ||
              (b_group[DG_SCALE+:E8M0_W] == E8M0_NAN);
          wire a_zero = sparse_step ? kept_group_zero[g] : a_group[DG_ZERO];
          wire a_special = sparse_step ? kept_group_special[g] : a_group[DG_SPC];

          assign zero_group[g] = ((a_zero && !b_group[DG_SPC]) || (b_group[DG_ZERO] && !a_special)) &&
              !scale_nan;
          assign a_scales[E8M0_W*g+:E8M0_W] = a_group[DG_SCALE+:E8M0_W];
          assign b_scales[E8M0_W*g+:E8M0_W] = b_group[DG_SCALE+:E8M0_W];
        end

        assign skip[2*LANE] = active && zero_group[0];
        assign skip[2*LANE+1] = active && split_step && zero_group[1];
        assign live[2*LANE] = active && !zero_group[0];
        assign live[2*LANE+1] = active && (split_step ? !zero_group[1] : !zero_group[0]);
        assign a_load[2*LANE+:2] = live[2*LANE+:2] & ({2{s_dec_aload}} | a_pend_reg[2*LANE+:2]);

        tmx_cg u_cg (
            .clk    (clk),
            .en     (lane_en[LANE]),
            .test_en(test_en),
            .gclk   (lane_clk)
        );

        tmx_lane #(
            .LANES (LANES),
            .SPM_KB(SPM_KB),
            .MULTS (MULTS)
        ) u_lane (
            .clk       (lane_clk),
            .a_load    (a_load[2*LANE+:2]),
            .b_load    (live[2*LANE+:2]),
            .mult_load ({2{valid_reg[0]}} & live_reg[0][2*LANE+:2]),
            .align_load({2{valid_reg[1]}} & live_reg[1][2*LANE+:2]),
            .sum_load  ({2{valid_reg[2]}} & live_reg[2][2*LANE+:2]),
            .s_fmt_a   (fmt_a),
            .s_sparse  (sparse_step),
            .s_a       (s_dec_rows[DROW_W*i+DR_SLOT+:MULTS*DEC_SLOT_W]),
            .s_a_high  (a_high[i]),
            .s_b       (s_dec_cols[DROW_W*j+DR_SLOT+:MULTS*DEC_SLOT_W]),
            .s_index   (s_dec_cols[DROW_W*j+DR_IDX+:2*MULTS]),
            .s_a_terms (s_dec_rows[DROW_W*i+DR_TERM+:2*MULTS*DEC_TERM_W]),
            .s_b_terms (s_dec_cols[DROW_W*j+DR_TERM+:2*MULTS*DEC_TERM_W]),
            .s_a_scales(a_scales),
            .s_b_scales(b_scales),
            .m_gs      (lane_gs)
        );

        assign m_gs_data[GS_LANE_W*LANE+:GS_W] =
            live_reg[ARRAY_LAT-1][2*LANE] ? lane_gs[0+:GS_W] : {GS_W{1'b0}};
        assign m_gs_data[GS_LANE_W*LANE+GS_W+:GS_W] =
            live_reg[ARRAY_LAT-1][2*LANE+1] ? lane_gs[GS_W+:GS_W] : {GS_W{1'b0}};
      end
    end
  endgenerate

  // Step pipeline
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {ARRAY_LAT{1'b0}};
    end else begin
      valid_reg <= {valid_reg[ARRAY_LAT-2:0], s_dec_valid};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      tag_reg[0] <= {TAG_W{1'b0}};
    end else if (s_dec_valid) begin
      tag_reg[0] <= s_dec_tag;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      live_reg[0] <= {2 * NLANE{1'b0}};
    end else if (s_dec_valid) begin
      live_reg[0] <= live;
    end
  end

  generate
    for (k = 1; k < ARRAY_LAT; k = k + 1) begin : g_stage
      always @(posedge clk) begin
        if (!rst_n || flush) begin
          tag_reg[k] <= {TAG_W{1'b0}};
        end else if (valid_reg[k-1]) begin
          tag_reg[k] <= tag_reg[k-1];
        end
      end

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          live_reg[k] <= {2 * NLANE{1'b0}};
        end else if (valid_reg[k-1]) begin
          live_reg[k] <= live_reg[k-1];
        end
      end
    end
  endgenerate

  assign m_gs_valid = valid_reg[ARRAY_LAT-1];
  assign m_gs_tag   = tag_reg[ARRAY_LAT-1];

  // A lane half that misses the A load of its sweep, because it was skipped
  // or masked, loads A at its next live step instead.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      a_pend_reg <= {2 * NLANE{1'b1}};
    end else if (s_dec_valid) begin
      a_pend_reg <= (a_pend_reg | {2 * NLANE{s_dec_aload}}) & ~a_load;
    end
  end

  // Skipped groups, one lane row per adder in the first stage
  function [ROW_COUNT_W-1:0] count_ones;
    input [2*LANES-1:0] bits;
    integer b;
    begin
      count_ones = {ROW_COUNT_W{1'b0}};
      for (b = 0; b < 2 * LANES; b = b + 1) begin
        count_ones = count_ones + {{(ROW_COUNT_W - 1) {1'b0}}, bits[b]};
      end
    end
  endfunction

  function [COUNT_W-1:0] add_rows;
    input [LANES*ROW_COUNT_W-1:0] counts;
    integer r;
    begin
      add_rows = {COUNT_W{1'b0}};
      for (r = 0; r < LANES; r = r + 1) begin
        add_rows = add_rows + {{(COUNT_W - ROW_COUNT_W) {1'b0}}, counts[ROW_COUNT_W*r+:ROW_COUNT_W]};
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      skip_step_reg <= 1'b0;
      row_count_valid_reg <= 1'b0;
      skip_valid_reg <= 1'b0;
    end else begin
      skip_step_reg <= s_dec_valid && (skip != {2 * NLANE{1'b0}});
      row_count_valid_reg <= skip_step_reg;
      skip_valid_reg <= row_count_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s_dec_valid && (skip != {2 * NLANE{1'b0}})) begin
      skip_reg <= skip;
    end
  end

  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_count
      always @(posedge clk) begin
        if (skip_step_reg) begin
          row_count_reg[ROW_COUNT_W*i+:ROW_COUNT_W] <= count_ones(skip_reg[2*LANES*i+:2*LANES]);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (row_count_valid_reg) begin
      skip_count_reg <= add_rows(row_count_reg);
    end
  end

  assign skip_valid = skip_valid_reg;
  assign skip_count = skip_count_reg;

  // B columns carry no extra slots and A rows no index bits
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_sparse_unused
      wire unused_sparse = ^{s_dec_rows[i*DROW_W+DR_IDX+:SPIDX_W],
                             s_dec_cols[i*DROW_W+DR_XSLOT+:DEC_SLOTS*DEC_SLOT_W]};
    end
  endgenerate

endmodule
