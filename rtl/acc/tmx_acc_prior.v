// Prior C lines into the accumulator banks. A line is cut into beats of at
// most two sub-tiles, one bank write per pair of lanes and entry half, so a
// beat never needs two writes of one bank. The shipped build writes every
// line in one beat and the layout build in two (FP32, INT32) or four (FP16).
module tmx_acc_prior (
    clk,
    rst_n,
    flush,
    hold,
    s_pc_valid,
    s_pc_ready,
    s_pc_row,
    s_pc_line,
    s_pc_c16,
    s_pc_data,
    m_busy,
    m_wen,
    m_waddr,
    m_wdata
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  localparam integer PAIRS = NLANE / 2;
  localparam integer BANKS = 2 * PAIRS;
  localparam integer BANK_AW = ENTRY_W - 1;
  localparam integer PER_BEAT16 = 2 * LANES;
  localparam integer PER_BEAT32 = (2 * LANES < 8) ? 2 * LANES : 8;
  localparam integer BEATS16 = 16 / PER_BEAT16;
  localparam integer BEATS32 = 8 / PER_BEAT32;
  localparam integer BEAT_W = (BEATS16 > 1) ? $clog2(BEATS16) : 1;
  // Bits consumed per beat, no shift when a line is a single beat
  localparam integer STEP16 = (BEATS16 > 1) ? 16 * PER_BEAT16 : 0;
  localparam integer STEP32 = (BEATS32 > 1) ? 32 * PER_BEAT32 : 0;
  localparam integer PAIR_W = SUB_W - 1;
  // Both entry halves are written when a beat spans two sub-tiles
  localparam integer SPAN32 = (PER_BEAT32 == 2 * LANES) ? 1 : 0;
  localparam integer LAST16_I = BEATS16 - 1;
  localparam [BEAT_W-1:0] LAST16 = LAST16_I[BEAT_W-1:0];
  localparam integer LAST32_I = BEATS32 - 1;
  localparam [BEAT_W-1:0] LAST32 = LAST32_I[BEAT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire hold;

  input wire s_pc_valid;
  output wire s_pc_ready;
  input wire [BLK_W-1:0] s_pc_row;
  input wire [PC_LINE_W-1:0] s_pc_line;
  input wire s_pc_c16;
  input wire [LINE_W-1:0] s_pc_data;

  output wire m_busy;
  output wire [BANKS-1:0] m_wen;
  output wire [BANK_AW-1:0] m_waddr;
  output wire [BANKS*64-1:0] m_wdata;

  // Line being written
  reg busy_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg [LINE_W-1:0] data_reg;
  reg [BLK_W-1:0] row_reg;
  reg [PC_LINE_W-1:0] line_reg;
  reg c16_reg;

  wire go = busy_reg && !hold;
  wire last = (beat_reg == (c16_reg ? LAST16 : LAST32));
  wire accept = s_pc_valid && s_pc_ready;

  assign s_pc_ready = rst_n && !flush && (!busy_reg || (go && last));

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      busy_reg <= 1'b0;
      beat_reg <= {BEAT_W{1'b0}};
    end else if (accept) begin
      busy_reg <= 1'b1;
      beat_reg <= {BEAT_W{1'b0}};
    end else if (go) begin
      busy_reg <= !last;
      beat_reg <= beat_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      data_reg <= s_pc_data;
      row_reg  <= s_pc_row;
      line_reg <= s_pc_line;
      c16_reg  <= s_pc_c16;
    end else if (go) begin
      data_reg <= c16_reg ? data_reg >> STEP16 : data_reg >> STEP32;
    end
  end

  // Entry pair of the beat
  localparam integer INDEX_W = PC_LINE_W + BEAT_W;
  localparam integer SHIFT16 = $clog2(BEATS16);
  localparam integer SHIFT32 = $clog2(BEATS32);
  wire [INDEX_W-1:0] line_wide = {{BEAT_W{1'b0}}, line_reg};
  wire [INDEX_W-1:0] beat_wide = {{PC_LINE_W{1'b0}}, beat_reg};
  wire [INDEX_W-1:0] index16 = (line_wide << SHIFT16) + beat_wide;
  wire [INDEX_W-1:0] index32 = (line_wide << SHIFT32) + beat_wide;
  wire span = c16_reg || (SPAN32 == 1);
  wire [INDEX_W-1:0] pair_wide = c16_reg ? index16 : (SPAN32 == 1) ? index32 : line_wide >> 1;
  wire [PAIR_W-1:0] pair = pair_wide[PAIR_W-1:0];
  wire unused_pair = ^pair_wide;
  wire [1:0] halves = span ? 2'b11 : (line_reg[0] ? 2'b10 : 2'b01);
  wire [LANE_W-1:0] lane_row = row_reg[LANE_W-1:0];

  assign m_busy  = busy_reg;
  assign m_waddr = {row_reg[BLK_W-1:LANE_W], pair};

  genvar p, h;
  generate
    for (p = 0; p < PAIRS; p = p + 1) begin : g_pair
      localparam integer ROW = (2 * p) / LANES;
      localparam integer COL = (2 * p) % LANES;
      localparam [LANE_W-1:0] ROW_SEL = ROW[LANE_W-1:0];
      for (h = 0; h < 2; h = h + 1) begin : g_half
        localparam integer BANK = 2 * p + h;
        localparam integer AT = COL + h * LANES;
        wire [15:0] low16 = data_reg[16*AT+:16];
        wire [15:0] high16 = data_reg[16*(AT+1)+:16];
        wire [31:0] low32 = data_reg[32*(SPAN32*AT+(1-SPAN32)*COL)+:32];
        wire [31:0] high32 = data_reg[32*(SPAN32*AT+(1-SPAN32)*COL+1)+:32];
        assign m_wen[BANK] = go && lane_row == ROW_SEL && halves[h];
        assign m_wdata[BANK*64+:64] = c16_reg ? {16'd0, high16, 16'd0, low16} : {high32, low32};
      end
    end
  endgenerate

endmodule
