// Prior C lines into the accumulator banks. A beat carries one lane row of
// one sub-tile and writes that entry half in the lane pairs of the row, on any
// cycle in which no step writes the half and no block holds the entry. A block
// holds an entry from its first update until its final reaches the write
// stage. C arrives in row order, so the beat of the last lane row completes
// the entry, and we report it to the sequencer, which holds the entry's first
// update until then. The line is taken with its last beat, so cdone means all
// C is in.
module tmx_acc_prior (
    clk,
    rst_n,
    flush,
    open_valid,
    open_entry,
    close_valid,
    close_entry,
    step_write,
    step_half,
    s_pc_valid,
    s_pc_ready,
    s_pc_row,
    s_pc_line,
    s_pc_c16,
    s_pc_data,
    m_busy,
    m_pc_done,
    m_pc_entry,
    m_wen,
    m_waddr,
    m_wdata
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  localparam integer BANK_LANES = (NLANE > 1) ? 2 : 1;
  localparam integer PAIRS = NLANE / BANK_LANES;
  localparam integer BANKS = 2 * PAIRS;
  localparam integer BANK_W = 32 * BANK_LANES;
  localparam integer BANK_AW = ENTRY_W - 1;
  localparam integer ENTRIES = SUB * SUB;
  localparam integer BEATS32 = 8 / LANES;
  localparam integer BEATS16 = 16 / LANES;
  localparam integer BEAT_W = (BEATS16 > 1) ? $clog2(BEATS16) : 1;
  localparam integer SHIFT32 = $clog2(BEATS32);
  localparam integer SHIFT16 = $clog2(BEATS16);
  localparam integer STEP32_SH = $clog2(32 * LANES);
  localparam integer STEP16_SH = $clog2(16 * LANES);
  localparam integer LAST32_I = BEATS32 - 1;
  localparam integer LAST16_I = BEATS16 - 1;
  localparam [BEAT_W-1:0] LAST32 = LAST32_I[BEAT_W-1:0];
  localparam [BEAT_W-1:0] LAST16 = LAST16_I[BEAT_W-1:0];
  // The first update is marked held three cycles late. A final of the same
  // entry from the block before may reach the write stage up to two cycles
  // after the next block's first update arrives, and its release must not
  // undo the new hold.
  localparam integer OPEN_DELAY = 3;

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire open_valid;
  input wire [ENTRY_W-1:0] open_entry;
  input wire close_valid;
  input wire [ENTRY_W-1:0] close_entry;
  input wire step_write;
  input wire step_half;

  input wire s_pc_valid;
  output wire s_pc_ready;
  input wire [BLK_W-1:0] s_pc_row;
  input wire [PC_LINE_W-1:0] s_pc_line;
  input wire s_pc_c16;
  input wire [LINE_W-1:0] s_pc_data;

  output wire m_busy;
  output wire m_pc_done;
  output wire [ENTRY_W-1:0] m_pc_entry;
  output wire [BANKS-1:0] m_wen;
  output wire [BANK_AW-1:0] m_waddr;
  output wire [BANKS*BANK_W-1:0] m_wdata;

  // Entries held by a block
  reg [ENTRIES-1:0] held_reg;
  reg [OPEN_DELAY-1:0] open_valid_reg;
  reg [ENTRY_W-1:0] open_entry_reg[0:OPEN_DELAY-1];
  integer d;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      held_reg <= {ENTRIES{1'b0}};
      open_valid_reg <= {OPEN_DELAY{1'b0}};
    end else begin
      open_valid_reg <= {open_valid_reg[OPEN_DELAY-2:0], open_valid};
      if (close_valid) begin
        held_reg[close_entry] <= 1'b0;
      end
      if (open_valid_reg[OPEN_DELAY-1]) begin
        held_reg[open_entry_reg[OPEN_DELAY-1]] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    open_entry_reg[0] <= open_entry;
    for (d = 1; d < OPEN_DELAY; d = d + 1) begin
      open_entry_reg[d] <= open_entry_reg[d-1];
    end
  end

  // Beat position
  reg [BEAT_W-1:0] beat_reg;

  wire [SUB_W-1:0] line_wide = {{(SUB_W - PC_LINE_W) {1'b0}}, s_pc_line};
  wire [SUB_W-1:0] beat_wide = {{(SUB_W - BEAT_W) {1'b0}}, beat_reg};
  wire [SUB_W-1:0] tj = s_pc_c16 ? (line_wide << SHIFT16) + beat_wide :
      (line_wide << SHIFT32) + beat_wide;
  wire [SUB_W-1:0] ti;
  wire [ENTRY_W-1:0] entry = {ti, tj};
  wire half = tj[0];
  wire [LANE_W-1:0] lane_row;

  generate
    if (LANES > 1) begin : g_lane_rows
      assign ti = s_pc_row[BLK_W-1:LANE_W];
      assign lane_row = s_pc_row[LANE_W-1:0];
    end else begin : g_one_row
      assign ti = s_pc_row;
      assign lane_row = {LANE_W{1'b0}};
    end
  endgenerate

  // Entry and write slot checks
  reg opening;
  always @(*) begin
    opening = open_valid && (open_entry == entry);
    for (d = 0; d < OPEN_DELAY; d = d + 1) begin
      opening = opening || (open_valid_reg[d] && (open_entry_reg[d] == entry));
    end
  end

  wire entry_free = !held_reg[entry] && !opening;
  wire slot_free = !(step_write && (step_half == half));
  wire go = s_pc_valid && rst_n && !flush && entry_free && slot_free;
  wire last = beat_reg == (s_pc_c16 ? LAST16 : LAST32);

  assign s_pc_ready = go && last;
  assign m_busy = beat_reg != {BEAT_W{1'b0}};

  // Entry complete
  localparam integer LAST_ROW_I = LANES - 1;
  localparam [LANE_W-1:0] LAST_ROW = LAST_ROW_I[LANE_W-1:0];
  reg done_reg;
  reg [ENTRY_W-1:0] done_entry_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= go && (lane_row == LAST_ROW);
    end
  end

  always @(posedge clk) begin
    if (go) begin
      done_entry_reg <= entry;
    end
  end

  assign m_pc_done  = done_reg;
  assign m_pc_entry = done_entry_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_reg <= {BEAT_W{1'b0}};
    end else if (go) begin
      beat_reg <= last ? {BEAT_W{1'b0}} : beat_reg + 1'b1;
    end
  end

  // Values of the beat
  localparam integer BASE_W = $clog2(LINE_W);
  wire [BASE_W-1:0] base16 = {{(BASE_W - BEAT_W) {1'b0}}, beat_reg & LAST16} << STEP16_SH;
  wire [BASE_W-1:0] base32;

  generate
    if (STEP32_SH < BASE_W) begin : g_base32
      assign base32 = {{(BASE_W - BEAT_W) {1'b0}}, beat_reg & LAST32} << STEP32_SH;
    end else begin : g_base32_line
      // Eight FP32 or INT32 values fill the line, so every beat starts at 0
      assign base32 = {BASE_W{1'b0}};
    end
  endgenerate
  wire [16*LANES-1:0] values16 = s_pc_data[base16+:16*LANES];
  wire [32*LANES-1:0] values32 = s_pc_data[base32+:32*LANES];

  assign m_waddr = {ti, tj[SUB_W-1:1]};

  genvar p, h;
  generate
    for (p = 0; p < PAIRS; p = p + 1) begin : g_pair
      localparam integer ROW = (2 * p) / LANES;
      localparam integer COL = (2 * p) % LANES;
      localparam [LANE_W-1:0] ROW_SEL = ROW[LANE_W-1:0];
      wire [15:0] low16 = values16[16*COL+:16];
      wire [31:0] low32 = values32[32*COL+:32];
      wire [BANK_W-1:0] word;

      if (BANK_LANES > 1) begin : g_two
        wire [15:0] high16 = values16[16*(COL+1)+:16];
        wire [31:0] high32 = values32[32*(COL+1)+:32];
        assign word = s_pc_c16 ? {16'd0, high16, 16'd0, low16} : {high32, low32};
      end else begin : g_one
        assign word = s_pc_c16 ? {16'd0, low16} : low32;
      end

      for (h = 0; h < 2; h = h + 1) begin : g_half
        assign m_wen[2*p+h] = go && (lane_row == ROW_SEL) && (half == h);
        assign m_wdata[(2*p+h)*BANK_W+:BANK_W] = word;
      end
    end
  endgenerate

endmodule
