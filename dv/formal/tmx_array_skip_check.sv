// Group skip decision of tmx_array against the zero-group rule, for any
// decoded step
module tmx_array_skip_check (
    clk,
    rst_n,
    flush,
    s_dec_valid,
    s_dec_rows,
    s_dec_cols,
    s_dec_tag,
    live,
    skip_valid,
    skip_count
);

  parameter integer LANES = 1;
  parameter integer SPM_KB = 16;
  parameter integer MULTS = 32;

  `include "tmx_defs.vh"

  localparam integer COUNT_W = 8;
  localparam integer COUNT_LAT = 3;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire s_dec_valid;
  input wire [LANES*DROW_W-1:0] s_dec_rows;
  input wire [LANES*DROW_W-1:0] s_dec_cols;
  input wire [TAG_W-1:0] s_dec_tag;
  input wire [2*NLANE-1:0] live;
  input wire skip_valid;
  input wire [COUNT_W-1:0] skip_count;

  wire [FMT_W-1:0] fmt_a = s_dec_tag[T_FMT_A+:FMT_W];
  wire sparse = s_dec_tag[T_SPARSE];
  wire fp4 = (fmt_a == FMT_FP4) || (fmt_a == FMT_MXFP4);
  wire split = fp4 || (sparse && fmt_a != FMT_INT8);

  // Kept value v of a lane multiplies dense A term 4(v div 2) plus the index
  // in bits 1:0 (even v) or 3:2 (odd v) of nibble v div 2. A sparse INT8
  // group keeps all MULTS values, and sparse FP8 group g the values
  // g*MULTS/2 to (g+1)*MULTS/2-1.
  function automatic [1:0] kept_flags(input [DROW_W-1:0] row, input [DROW_W-1:0] col,
                                      input integer group, input one_group);
    integer v;
    reg [4*DEC_TERM_W-1:0] quad;
    reg [1:0] index;
    reg [DEC_TERM_W-1:0] term;
    reg zero;
    reg special;
    begin
      zero = 1'b1;
      special = 1'b0;
      for (v = 0; v < MULTS; v = v + 1) begin
        quad  = row[DR_TERM+DEC_TERM_W*4*(v/2)+:4*DEC_TERM_W];
        index = col[DR_IDX+4*(v/2)+2*(v%2)+:2];
        term  = quad[DEC_TERM_W*index+:DEC_TERM_W];
        if (one_group || (v / (MULTS / 2) == group)) begin
          zero = zero && term[DT_ZERO];
          special = special || term[DT_INF] || term[DT_NAN];
        end
      end
      kept_flags = {special, zero};
    end
  endfunction

  // Sparse steps come only in INT8, E4M3 and E5M2, as tmx_cmd admits them
  always @* begin
    if (sparse) begin
      assume (fmt_a == FMT_INT8 || fmt_a == FMT_E4M3 || fmt_a == FMT_E5M2);
    end
  end

  wire [2*NLANE-1:0] skip_expected;

  genvar i, j, g;
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_row
      for (j = 0; j < LANES; j = j + 1) begin : g_col
        localparam integer LANE = i * LANES + j;
        wire [DROW_W-1:0] row = s_dec_rows[DROW_W*i+:DROW_W];
        wire [DROW_W-1:0] col = s_dec_cols[DROW_W*j+:DROW_W];
        wire active = s_dec_valid && s_dec_tag[T_ROWM+i] && s_dec_tag[T_COLM+j];
        wire [1:0] zero;

        for (g = 0; g < 2; g = g + 1) begin : g_group
          wire [DEC_GRP_W-1:0] a_group = row[DR_GRP+DEC_GRP_W*g+:DEC_GRP_W];
          wire [DEC_GRP_W-1:0] b_group = col[DR_GRP+DEC_GRP_W*g+:DEC_GRP_W];
          wire [1:0] kept = kept_flags(row, col, g, !split);
          wire a_zero = sparse ? kept[0] : a_group[DG_ZERO];
          wire a_special = sparse ? kept[1] : a_group[DG_SPC];
          wire nan_scale = (a_group[DG_SCALE+:E8M0_W] == E8M0_NAN) ||
              (b_group[DG_SCALE+:E8M0_W] == E8M0_NAN);

          assign zero[g] = ((a_zero && !b_group[DG_SPC]) || (b_group[DG_ZERO] && !a_special)) &&
              !nan_scale;
        end

        assign skip_expected[2*LANE]   = active && zero[0];
        assign skip_expected[2*LANE+1] = active && split && zero[1];

        always @* begin
          assert (live[2*LANE] == (active && !zero[0]));
          assert (live[2*LANE+1] == (active && !(split ? zero[1] : zero[0])));
        end
      end
    end
  endgenerate

  // Skip count of every step with skipped groups, three cycles later
  function automatic [COUNT_W-1:0] ones(input [2*NLANE-1:0] bits);
    integer b;
    begin
      ones = {COUNT_W{1'b0}};
      for (b = 0; b < 2 * NLANE; b = b + 1) begin
        ones = ones + {{(COUNT_W - 1) {1'b0}}, bits[b]};
      end
    end
  endfunction

  reg [COUNT_LAT-1:0] valid_reg;
  reg [COUNT_W-1:0] count_reg[0:COUNT_LAT-1];
  reg started_reg = 1'b0;
  integer k;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    if (!rst_n || flush) begin
      valid_reg <= {COUNT_LAT{1'b0}};
    end else begin
      valid_reg <= {valid_reg[COUNT_LAT-2:0], s_dec_valid && skip_expected != {2 * NLANE{1'b0}}};
    end
    count_reg[0] <= ones(skip_expected);
    for (k = 1; k < COUNT_LAT; k = k + 1) begin
      count_reg[k] <= count_reg[k-1];
    end
  end

  always @* begin
    if (!started_reg) begin
      assume (!rst_n);
    end
    if (started_reg && rst_n) begin
      assert (skip_valid == valid_reg[COUNT_LAT-1]);
      if (skip_valid) begin
        assert (skip_count == count_reg[COUNT_LAT-1]);
      end
    end
  end

endmodule

bind tmx_array tmx_array_skip_check #(
    .LANES (LANES),
    .SPM_KB(SPM_KB),
    .MULTS (MULTS)
) u_skip_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .s_dec_valid(s_dec_valid),
    .s_dec_rows (s_dec_rows),
    .s_dec_cols (s_dec_cols),
    .s_dec_tag  (s_dec_tag),
    .live       (live),
    .skip_valid (skip_valid),
    .skip_count (skip_count)
);
