// Drain buffer of the accumulator. The final updates of a sub-tile row land
// in one of ROWS row slots, taken in turn, and a complete row is streamed to
// tmx_post as segments of 2*LANES values in output order. The slot is freed
// once its last segment has been read, and tmx_seq opens a new sub-tile row
// of finals only while it holds a free slot.
//
// We keep the slots in 2*LANES banks of 1R1W RAM, one per lane row and half
// sub-tile, addressed by {slot, tj}. Lane row i of sub-tile tj goes to bank
// row (i + tj) mod LANES (tj taken mod 2), so a final write puts one whole
// word into every bank, and a segment read of output row r takes sub-tile 2p
// from bank row r and sub-tile 2p+1 from bank row r+1. Writes and reads use
// separate ports, so the two never wait on each other. In the shipped build
// a bank is 64 x 128 bits (two fakeregfile_64x64 macros, 32 in all), and in
// the layout build 64 x 32 bits, which stays in flops.
module tmx_acc_drain (
    clk,
    rst_n,
    flush,
    sleep,
    wr_valid,
    wr_col,
    wr_lanes,
    wr_data,
    row_valid,
    row_rowm,
    row_colm,
    row_blkend,
    row_par,
    m_drain_free,
    m_drn_valid,
    m_drn_ready,
    m_drn_data,
    m_drn_col,
    m_drn_count,
    m_drn_rowend,
    m_drn_blkend,
    m_drn_par
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  localparam integer ROWS = 4;
  localparam integer SLOT_W = 2;
  localparam integer SEG = 2 * LANES;
  localparam integer SEG_SHIFT = $clog2(SEG);
  localparam integer SEGS = BLK / SEG;
  localparam integer SEG_IDX_W = (SEGS > 1) ? $clog2(SEGS) : 1;
  localparam integer COUNT_W = $clog2(SEG + 1);
  localparam integer HALF = LANES / 2;
  localparam integer WORD_W = (LANES > 1) ? 32 * HALF : 32;
  localparam integer DEPTH = ROWS * SUB;

  // Row descriptor fields
  localparam integer R_LAST_ROW = 0;
  localparam integer R_LAST_COL = R_LAST_ROW + LANE_W;
  localparam integer R_LAST_COLS = R_LAST_COL + SUB_W;
  localparam integer R_BLKEND = R_LAST_COLS + LANE_W + 1;
  localparam integer R_PAR = R_BLKEND + 1;
  localparam integer ROWD_W = R_PAR + 1;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire sleep;

  input wire wr_valid;
  input wire [SUB_W-1:0] wr_col;
  input wire [NLANE-1:0] wr_lanes;
  input wire [NLANE*32-1:0] wr_data;

  input wire row_valid;
  input wire [LANES-1:0] row_rowm;
  input wire [LANES-1:0] row_colm;
  input wire row_blkend;
  input wire row_par;

  output wire [ROWS-1:0] m_drain_free;
  output wire m_drn_valid;
  input wire m_drn_ready;
  output wire [SEG*32-1:0] m_drn_data;
  output wire [BLK_W-1:0] m_drn_col;
  output wire [COUNT_W-1:0] m_drn_count;
  output wire m_drn_rowend;
  output wire m_drn_blkend;
  output wire m_drn_par;

  function automatic [LANE_W:0] ones;
    input [LANES-1:0] mask;
    integer b;
    begin
      ones = {(LANE_W + 1) {1'b0}};
      for (b = 0; b < LANES; b = b + 1) begin
        ones = ones + {{LANE_W{1'b0}}, mask[b]};
      end
    end
  endfunction

  function automatic [LANE_W-1:0] top;
    input [LANES-1:0] mask;
    integer b;
    begin
      top = {LANE_W{1'b0}};
      for (b = 0; b < LANES; b = b + 1) begin
        if (mask[b]) begin
          top = b[LANE_W-1:0];
        end
      end
    end
  endfunction

  // Slot being filled
  reg [SLOT_W-1:0] write_slot_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_slot_reg <= {SLOT_W{1'b0}};
    end else if (row_valid) begin
      write_slot_reg <= write_slot_reg + 1'b1;
    end
  end

  // Complete rows, kept by slot
  wire [ROWD_W-1:0] row_in;
  assign row_in[R_LAST_ROW+:LANE_W] = top(row_rowm);
  assign row_in[R_LAST_COL+:SUB_W] = wr_col;
  assign row_in[R_LAST_COLS+:LANE_W+1] = ones(row_colm);
  assign row_in[R_BLKEND] = row_blkend;
  assign row_in[R_PAR] = row_par;

  reg [ROWS-1:0] complete_reg;
  reg [ROWD_W-1:0] rowd_reg[0:ROWS-1];
  reg [SLOT_W-1:0] read_slot_reg;
  wire head_pop;
  wire [ROWS-1:0] complete_set = row_valid ? ({{(ROWS - 1) {1'b0}}, 1'b1} << write_slot_reg) :
      {ROWS{1'b0}};
  wire [ROWS-1:0] complete_clear = head_pop ? ({{(ROWS - 1) {1'b0}}, 1'b1} << read_slot_reg) :
      {ROWS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      complete_reg  <= {ROWS{1'b0}};
      read_slot_reg <= {SLOT_W{1'b0}};
    end else begin
      complete_reg <= (complete_reg & ~complete_clear) | complete_set;
      if (head_pop) begin
        read_slot_reg <= read_slot_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (row_valid) begin
      rowd_reg[write_slot_reg] <= row_in;
    end
  end

  wire head_valid = complete_reg[read_slot_reg];
  wire [ROWD_W-1:0] head = rowd_reg[read_slot_reg];
  wire [LANE_W-1:0] last_row = head[R_LAST_ROW+:LANE_W];
  wire [SUB_W-1:0] last_col = head[R_LAST_COL+:SUB_W];
  wire [LANE_W:0] last_cols = head[R_LAST_COLS+:LANE_W+1];
  wire [SEG_IDX_W-1:0] last_seg = last_col[SUB_W-1:1];

  // Stream position
  reg [LANE_W-1:0] row_reg;
  reg [SEG_IDX_W-1:0] seg_reg;
  wire seg_last = (seg_reg == last_seg);
  wire row_last = (row_reg == last_row);

  // A segment is read when the output stage is empty or leaves this cycle.
  // The RAM word is valid for one cycle only, so a segment that tmx_post
  // does not take at once moves into the hold register.
  reg read_valid_reg;
  reg hold_valid_reg;
  wire out_valid = read_valid_reg || hold_valid_reg;
  wire take = head_valid && (!out_valid || m_drn_ready);
  assign head_pop = take && seg_last && row_last;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      row_reg <= {LANE_W{1'b0}};
      seg_reg <= {SEG_IDX_W{1'b0}};
    end else if (take) begin
      if (seg_last) begin
        seg_reg <= {SEG_IDX_W{1'b0}};
        row_reg <= row_last ? {LANE_W{1'b0}} : row_reg + 1'b1;
      end else begin
        seg_reg <= seg_reg + 1'b1;
      end
    end
  end

  // Banks. A single-lane build has no lane rows to rotate over and banks by
  // sub-tile parity instead (g_single), so the lane-row loops run empty there.
  localparam integer BANK_ROWS = (LANES > 1) ? LANES : 0;
  localparam integer READS = (LANES > 1) ? 2 : 0;

  wire [LANE_W-1:0] row_next = row_reg + 1'b1;
  wire odd_needed = !seg_last || last_col[0];
  wire [WORD_W-1:0] bank_rdata[0:2*LANES-1];
  wire [SEG*32-1:0] segment;
  wire [COUNT_W-1:0] count_last;
  reg [LANE_W-1:0] read_row_reg;

  genvar bank_row, part, odd;
  generate
    for (bank_row = 0; bank_row < BANK_ROWS; bank_row = bank_row + 1) begin : g_bank_row
      localparam integer ROW_EVEN = bank_row;
      localparam integer ROW_ODD = (bank_row + LANES - 1) % LANES;
      localparam [LANE_W-1:0] BANK_ROW = bank_row;
      wire read_even = take && row_reg == BANK_ROW;
      wire read_odd = take && odd_needed && row_next == BANK_ROW;
      for (part = 0; part < 2; part = part + 1) begin : g_part
        localparam integer LANE_EVEN = ROW_EVEN * LANES + part * HALF;
        localparam integer LANE_ODD = ROW_ODD * LANES + part * HALF;
        wire [HALF-1:0] used = wr_col[0] ? wr_lanes[LANE_ODD+:HALF] : wr_lanes[LANE_EVEN+:HALF];
        wire [WORD_W-1:0] word = wr_col[0] ? wr_data[LANE_ODD*32+:WORD_W] :
            wr_data[LANE_EVEN*32+:WORD_W];
        tmx_ram_1r1w #(
            .DEPTH(DEPTH),
            .WIDTH(WORD_W)
        ) u_bank (
            .clk  (clk),
            .sleep(sleep),
            .ren  (read_even || read_odd),
            .raddr({read_slot_reg, seg_reg, read_odd}),
            .rdata(bank_rdata[2*bank_row+part]),
            .wen  (wr_valid && (|used)),
            .waddr({write_slot_reg, wr_col}),
            .wdata(word)
        );
      end
    end

    // Segment from the words of the read
    for (odd = 0; odd < READS; odd = odd + 1) begin : g_odd
      localparam [LANE_W-1:0] ODD = odd;
      wire [LANE_W-1:0] source_row = read_row_reg + ODD;
      for (part = 0; part < 2; part = part + 1) begin : g_part
        localparam [0:0] PART = part;
        assign segment[(odd*LANES+part*HALF)*32+:WORD_W] = bank_rdata[{source_row, PART}];
      end
    end

    // The last segment of a row covers the even sub-tile of its pair in full
    // when the last sub-tile is odd, plus the valid columns of the last one.
    if (LANES > 1) begin : g_count
      assign count_last = {1'b0, last_col[0], {LANE_W{1'b0}}} + {1'b0, last_cols};
    end else begin : g_single
      for (odd = 0; odd < 2; odd = odd + 1) begin : g_parity
        tmx_ram_1r1w #(
            .DEPTH(DEPTH / 2),
            .WIDTH(32)
        ) u_bank (
            .clk  (clk),
            .sleep(sleep),
            .ren  (take && (odd == 0 || odd_needed)),
            .raddr({read_slot_reg, seg_reg}),
            .rdata(segment[odd*32+:32]),
            .wen  (wr_valid && wr_lanes[0] && wr_col[0] == odd),
            .waddr({write_slot_reg, wr_col[SUB_W-1:1]}),
            .wdata(wr_data)
        );
      end

      assign count_last = {1'b0, last_col[0]} + last_cols;
    end
  endgenerate

  wire [COUNT_W-1:0] count = seg_last ? count_last : SEG[COUNT_W-1:0];

  // Output stage
  reg [SEG*32-1:0] hold_reg;
  reg [BLK_W-1:0] col_reg;
  reg [COUNT_W-1:0] count_reg;
  reg rowend_reg;
  reg blkend_reg;
  reg par_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      read_valid_reg <= 1'b0;
      hold_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= take;
      hold_valid_reg <= out_valid && !m_drn_ready;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      read_row_reg <= row_reg;
      col_reg      <= {seg_reg, {SEG_SHIFT{1'b0}}};
      count_reg    <= count;
      rowend_reg   <= seg_last;
      blkend_reg   <= seg_last && row_last && head[R_BLKEND];
      par_reg      <= head[R_PAR];
    end
    if (read_valid_reg && !m_drn_ready) begin
      hold_reg <= segment;
    end
  end

  // Slot release after its last read
  reg  [ROWS-1:0] free_reg;
  wire [ROWS-1:0] free_next = complete_clear;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      free_reg <= {ROWS{1'b0}};
    end else begin
      free_reg <= free_next;
    end
  end

  assign m_drain_free = free_reg;
  assign m_drn_valid = out_valid;
  assign m_drn_data = hold_valid_reg ? hold_reg : segment;
  assign m_drn_col = col_reg;
  assign m_drn_count = count_reg;
  assign m_drn_rowend = rowend_reg;
  assign m_drn_blkend = blkend_reg;
  assign m_drn_par = par_reg;

endmodule
