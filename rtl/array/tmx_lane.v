// One lane of the grid: MULTS multipliers and one carry-save adder tree that
// sum a 32-term group per step. Operands sit in the lane's own registers, so
// a lane that is skipped or masked holds its multiplier inputs while the
// broadcast rows and columns move on. Stage 1 multiplies and starts the tree,
// stage 2 finishes it and stage 3 adds sum and carry into the group sum.
module tmx_lane (
    clk,
    a_load,
    b_load,
    mult_load,
    tree_load,
    sum_load,
    s_signed_a,
    s_signed_b,
    s_a,
    s_b,
    s_kill,
    m_gs
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;
  parameter integer MULTS = 32;

  `include "tmx_defs.vh"

  localparam integer PROD_W = 2 * (DEC_SLOT_W + 1);
  localparam integer MID_ROWS = (MULTS >= 8) ? MULTS / 4 : 2;

  input wire clk;
  input wire a_load;
  input wire b_load;
  input wire mult_load;
  input wire tree_load;
  input wire sum_load;
  input wire s_signed_a;
  input wire s_signed_b;
  input wire [MULTS*DEC_SLOT_W-1:0] s_a;
  input wire [MULTS*DEC_SLOT_W-1:0] s_b;
  input wire [MULTS-1:0] s_kill;
  output wire [GS_LANE_W-1:0] m_gs;

  reg [MULTS*DEC_SLOT_W-1:0] a_reg;
  reg [MULTS*DEC_SLOT_W-1:0] b_reg;
  reg [MULTS-1:0] kill_reg;
  reg signed_a_reg;
  reg signed_b_reg;
  reg [MID_ROWS*LANE_SUM_W-1:0] mid_reg;
  reg [2*LANE_SUM_W-1:0] tree_reg;
  reg [LANE_SUM_W-1:0] sum_reg;

  wire [MULTS*LANE_SUM_W-1:0] products;
  wire [MID_ROWS*LANE_SUM_W-1:0] mid_next;
  wire [2*LANE_SUM_W-1:0] tree_next;

  // Operands
  always @(posedge clk) begin
    if (a_load) begin
      a_reg <= s_a;
      signed_a_reg <= s_signed_a;
    end
  end

  always @(posedge clk) begin
    if (b_load) begin
      b_reg <= s_b;
      kill_reg <= s_kill;
      signed_b_reg <= s_signed_b;
    end
  end

  // Multipliers. Each is 9x9 signed, so one array serves signed INT8 and
  // unsigned significands. A killed term gives zero whatever it holds.
  genvar m;
  generate
    for (m = 0; m < MULTS; m = m + 1) begin : g_mult
      wire [DEC_SLOT_W-1:0] a = a_reg[DEC_SLOT_W*m+:DEC_SLOT_W];
      wire [DEC_SLOT_W-1:0] b = b_reg[DEC_SLOT_W*m+:DEC_SLOT_W];
      wire signed [DEC_SLOT_W:0] a_ext = $signed({signed_a_reg & a[DEC_SLOT_W-1], a});
      wire signed [DEC_SLOT_W:0] b_ext = $signed({signed_b_reg & b[DEC_SLOT_W-1], b});
      wire signed [PROD_W-1:0] product = a_ext * b_ext;
      wire [PROD_W-1:0] kept = kill_reg[m] ? {PROD_W{1'b0}} : $unsigned(product);

      assign products[LANE_SUM_W*m+:LANE_SUM_W] = {{(LANE_SUM_W - PROD_W) {kept[PROD_W-1]}}, kept};
    end
  endgenerate

  // Tree, first levels
  tmx_compress #(
      .ROWS_IN (MULTS),
      .ROWS_OUT(MID_ROWS),
      .WIDTH   (LANE_SUM_W)
  ) u_compress_mult (
      .s_rows(products),
      .m_rows(mid_next)
  );

  always @(posedge clk) begin
    if (mult_load) begin
      mid_reg <= mid_next;
    end
  end

  // Tree, remaining levels
  tmx_compress #(
      .ROWS_IN (MID_ROWS),
      .ROWS_OUT(2),
      .WIDTH   (LANE_SUM_W)
  ) u_compress_tree (
      .s_rows(mid_reg),
      .m_rows(tree_next)
  );

  always @(posedge clk) begin
    if (tree_load) begin
      tree_reg <= tree_next;
    end
  end

  // Carry-propagate add
  always @(posedge clk) begin
    if (sum_load) begin
      sum_reg <= tree_reg[0+:LANE_SUM_W] + tree_reg[LANE_SUM_W+:LANE_SUM_W];
    end
  end

  // Slot 0 carries the exact integer sum with exponent 0. Slot 1 belongs to FP4.
  assign m_gs[GS_MANT+:GS_MANT_W] = {{(GS_MANT_W - LANE_SUM_W) {sum_reg[LANE_SUM_W-1]}}, sum_reg};
  assign m_gs[GS_EXP+:GS_EXP_W] = {GS_EXP_W{1'b0}};
  assign m_gs[GS_SPC+:GS_SPC_W] = SPC_FINITE;
  assign m_gs[GS_W+:GS_W] = {GS_W{1'b0}};

endmodule
