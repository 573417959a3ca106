// The LANES x LANES grid of lanes. Lane (i, j) takes decoded A row i and B
// column j and produces the group sum of output element (i, j) of the step's
// sub-tile, ARRAY_LAT cycles after the step arrives. A lane whose A or B group
// is all zero, or that the step masks off, keeps its operands and pipeline
// still and delivers an exact zero. The valid, tag and per-lane control bits
// travel beside the lanes on the free-running clock.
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

  `include "tmx_defs.vh"

  localparam integer COUNT_W = 8;
  localparam integer ROW_COUNT_W = $clog2(LANES + 1);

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
  // works on: operands (0), products (1), aligned rows (2) and group sum (3).
  reg [ARRAY_LAT-1:0] valid_reg;
  reg [TAG_W-1:0] tag_reg[0:ARRAY_LAT-1];
  reg [NLANE-1:0] live_reg[0:ARRAY_LAT-1];

  // Lanes that must load A at their next live step
  reg [NLANE-1:0] a_pend_reg;

  // Skip counter pipeline
  reg skip_step_reg;
  reg [NLANE-1:0] skip_reg;
  reg row_count_valid_reg;
  reg [LANES*ROW_COUNT_W-1:0] row_count_reg;
  reg skip_valid_reg;
  reg [COUNT_W-1:0] skip_count_reg;

  wire [LANES-1:0] row_mask = s_dec_tag[T_ROWM+:LANES];
  wire [LANES-1:0] col_mask = s_dec_tag[T_COLM+:LANES];
  wire [FMT_W-1:0] fmt_a = s_dec_tag[T_FMT_A+:FMT_W];
  wire [FMT_W-1:0] fmt_b = s_dec_tag[T_FMT_B+:FMT_W];
  wire signed_a = (fmt_a == FMT_INT8);
  wire signed_b = (fmt_b == FMT_INT8);
  wire float_a = (fmt_a == FMT_E4M3) || (fmt_a == FMT_E5M2) || (fmt_a == FMT_MXE4M3) ||
      (fmt_a == FMT_MXE5M2);
  wire float_b = (fmt_b == FMT_E4M3) || (fmt_b == FMT_E5M2) || (fmt_b == FMT_MXE4M3) ||
      (fmt_b == FMT_MXE5M2);
  wire float_step = float_a && float_b;

  wire [NLANE-1:0] live;
  wire [NLANE-1:0] skip;
  wire [NLANE-1:0] a_load;

  // Per-lane step decision. A lane skips when either group is all zero,
  // unless the other group holds an infinity or NaN or a scale is NaN.
  genvar i, j, k;
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_row
      for (j = 0; j < LANES; j = j + 1) begin : g_col
        localparam integer LANE = i * LANES + j;
        wire [DEC_GRP_W-1:0] a_group = s_dec_rows[DROW_W*i+DR_GRP+:DEC_GRP_W];
        wire [DEC_GRP_W-1:0] b_group = s_dec_cols[DROW_W*j+DR_GRP+:DEC_GRP_W];
        wire scale_nan = (a_group[DG_SCALE+:E8M0_W] == E8M0_NAN) ||
            (b_group[DG_SCALE+:E8M0_W] == E8M0_NAN);
        wire zero_group = (a_group[DG_ZERO] && !b_group[DG_SPC]) ||
            (b_group[DG_ZERO] && !a_group[DG_SPC]);
        wire active = s_dec_valid && row_mask[i] && col_mask[j];
        wire lane_clk;
        wire [GS_LANE_W-1:0] lane_gs;

        assign skip[LANE]   = active && zero_group && !scale_nan;
        assign live[LANE]   = active && !(zero_group && !scale_nan);
        assign a_load[LANE] = live[LANE] && (s_dec_aload || a_pend_reg[LANE]);

        tmx_cg u_cg (
            .clk    (clk),
            .en     (lane_en[LANE]),
            .test_en(test_en),
            .gclk   (lane_clk)
        );

        tmx_lane #(
            .LANES (LANES),
            .SPM_KB(SPM_KB),
            .MULTS (DEC_SLOTS)
        ) u_lane (
            .clk       (lane_clk),
            .a_load    (a_load[LANE]),
            .b_load    (live[LANE]),
            .mult_load (valid_reg[0] && live_reg[0][LANE]),
            .align_load(valid_reg[1] && live_reg[1][LANE]),
            .sum_load  (valid_reg[2] && live_reg[2][LANE]),
            .s_float   (float_step),
            .s_signed_a(signed_a),
            .s_signed_b(signed_b),
            .s_a       (s_dec_rows[DROW_W*i+DR_SLOT+:DEC_SLOTS*DEC_SLOT_W]),
            .s_b       (s_dec_cols[DROW_W*j+DR_SLOT+:DEC_SLOTS*DEC_SLOT_W]),
            .s_a_terms (s_dec_rows[DROW_W*i+DR_TERM+:DEC_SLOTS*DEC_TERM_W]),
            .s_b_terms (s_dec_cols[DROW_W*j+DR_TERM+:DEC_SLOTS*DEC_TERM_W]),
            .s_a_scale (a_group[DG_SCALE+:E8M0_W]),
            .s_b_scale (b_group[DG_SCALE+:E8M0_W]),
            .m_gs      (lane_gs)
        );

        assign m_gs_data[GS_LANE_W*LANE+:GS_LANE_W] =
            live_reg[ARRAY_LAT-1][LANE] ? lane_gs : {GS_LANE_W{1'b0}};
      end
    end
  endgenerate

  // FP4 terms and the second group of a row wait for the FP4 lane
  wire [2*LANES-1:0] unused_fp4;

  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_fp4
      localparam integer SPARE = DROW_W * i + DR_TERM + DEC_SLOTS * DEC_TERM_W;
      localparam integer SPARE_W = (DEC_TERMS - DEC_SLOTS) * DEC_TERM_W;
      localparam integer GROUP1 = DROW_W * i + DR_GRP + DEC_GRP_W;

      assign unused_fp4[2*i]   = ^{s_dec_rows[SPARE+:SPARE_W], s_dec_rows[GROUP1+:DEC_GRP_W]};
      assign unused_fp4[2*i+1] = ^{s_dec_cols[SPARE+:SPARE_W], s_dec_cols[GROUP1+:DEC_GRP_W]};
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
    if (s_dec_valid) begin
      tag_reg[0] <= s_dec_tag;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      live_reg[0] <= {NLANE{1'b0}};
    end else if (s_dec_valid) begin
      live_reg[0] <= live;
    end
  end

  generate
    for (k = 1; k < ARRAY_LAT; k = k + 1) begin : g_stage
      always @(posedge clk) begin
        if (valid_reg[k-1]) begin
          tag_reg[k] <= tag_reg[k-1];
        end
      end

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          live_reg[k] <= {NLANE{1'b0}};
        end else if (valid_reg[k-1]) begin
          live_reg[k] <= live_reg[k-1];
        end
      end
    end
  endgenerate

  assign m_gs_valid = valid_reg[ARRAY_LAT-1];
  assign m_gs_tag   = tag_reg[ARRAY_LAT-1];

  // A lane that misses the A load of its sweep, because it was skipped or
  // masked, loads A at its next live step instead.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      a_pend_reg <= {NLANE{1'b1}};
    end else if (s_dec_valid) begin
      a_pend_reg <= (a_pend_reg | {NLANE{s_dec_aload}}) & ~a_load;
    end
  end

  // Skip counter, one lane row per adder in the first stage
  function [ROW_COUNT_W-1:0] count_ones;
    input [LANES-1:0] bits;
    integer b;
    begin
      count_ones = {ROW_COUNT_W{1'b0}};
      for (b = 0; b < LANES; b = b + 1) begin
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
      skip_step_reg <= s_dec_valid && (skip != {NLANE{1'b0}});
      row_count_valid_reg <= skip_step_reg;
      skip_valid_reg <= row_count_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s_dec_valid && (skip != {NLANE{1'b0}})) begin
      skip_reg <= skip;
    end
  end

  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_count
      always @(posedge clk) begin
        if (skip_step_reg) begin
          row_count_reg[ROW_COUNT_W*i+:ROW_COUNT_W] <= count_ones(skip_reg[LANES*i+:LANES]);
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

endmodule
