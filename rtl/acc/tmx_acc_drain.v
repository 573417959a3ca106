// Drain buffer of the accumulator. Final updates land in slot tj, one
// sub-tile per step, and once a sub-tile row is complete it is streamed to
// tmx_post as row segments of 2*LANES values in output order. A slot is
// released as soon as its last valid row has been read, so the next sub-tile
// row can refill the low slots while the high ones are still draining.
module tmx_acc_drain (
    clk,
    rst_n,
    flush,
    wr_valid,
    wr_slot,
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

  localparam integer SEG = 2 * LANES;
  localparam integer SEG_SHIFT = $clog2(SEG);
  localparam integer SEGS = BLK / SEG;
  localparam integer SEG_IDX_W = (SEGS > 1) ? $clog2(SEGS) : 1;
  localparam integer COUNT_W = $clog2(SEG + 1);
  localparam integer CELLS = SUB * NLANE;

  // Row descriptor fields
  localparam integer R_LAST_ROW = 0;
  localparam integer R_LAST_SLOT = R_LAST_ROW + LANE_W;
  localparam integer R_LAST_COLS = R_LAST_SLOT + SUB_W;
  localparam integer R_BLKEND = R_LAST_COLS + LANE_W + 1;
  localparam integer R_PAR = R_BLKEND + 1;
  localparam integer ROWD_W = R_PAR + 1;

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire wr_valid;
  input wire [SUB_W-1:0] wr_slot;
  input wire [NLANE-1:0] wr_lanes;
  input wire [NLANE*32-1:0] wr_data;

  input wire row_valid;
  input wire [LANES-1:0] row_rowm;
  input wire [LANES-1:0] row_colm;
  input wire row_blkend;
  input wire row_par;

  output wire [SUB-1:0] m_drain_free;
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

  // Buffer cells, one per slot and lane
  wire [CELLS*32-1:0] cells;

  genvar slot, lane;
  generate
    for (slot = 0; slot < SUB; slot = slot + 1) begin : g_slot
      for (lane = 0; lane < NLANE; lane = lane + 1) begin : g_lane
        reg [31:0] cell_reg;
        always @(posedge clk) begin
          if (wr_valid && wr_lanes[lane] && wr_slot == slot) begin
            cell_reg <= wr_data[lane*32+:32];
          end
        end
        assign cells[(slot*NLANE+lane)*32+:32] = cell_reg;
      end
    end
  endgenerate

  // Completed rows waiting for the stream
  wire [ROWD_W-1:0] row_in;
  assign row_in[R_LAST_ROW+:LANE_W] = top(row_rowm);
  assign row_in[R_LAST_SLOT+:SUB_W] = wr_slot;
  assign row_in[R_LAST_COLS+:LANE_W+1] = ones(row_colm);
  assign row_in[R_BLKEND] = row_blkend;
  assign row_in[R_PAR] = row_par;

  // Two-entry queue: the row being streamed and one that completed behind it
  reg head_valid_reg;
  reg next_valid_reg;
  reg [ROWD_W-1:0] head_reg;
  reg [ROWD_W-1:0] next_reg;
  wire head_pop;
  wire [ROWD_W-1:0] head = head_reg;
  wire head_valid = head_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      head_valid_reg <= 1'b0;
      next_valid_reg <= 1'b0;
    end else begin
      if (head_pop) begin
        head_valid_reg <= next_valid_reg || row_valid;
        next_valid_reg <= next_valid_reg && row_valid;
      end else if (row_valid) begin
        head_valid_reg <= 1'b1;
        next_valid_reg <= head_valid_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (row_valid && (!head_valid_reg || (head_pop && !next_valid_reg))) begin
      head_reg <= row_in;
    end else if (head_pop && next_valid_reg) begin
      head_reg <= next_reg;
    end
    if (row_valid && head_valid_reg && !(head_pop && !next_valid_reg)) begin
      next_reg <= row_in;
    end
  end

  wire [LANE_W-1:0] last_row = head[R_LAST_ROW+:LANE_W];
  wire [SUB_W-1:0] last_slot = head[R_LAST_SLOT+:SUB_W];
  wire [LANE_W:0] last_cols = head[R_LAST_COLS+:LANE_W+1];
  wire [SEG_IDX_W-1:0] last_seg = last_slot[SUB_W-1:1];

  // Stream position
  reg [LANE_W-1:0] row_reg;
  reg [SEG_IDX_W-1:0] seg_reg;
  wire seg_last = (seg_reg == last_seg);
  wire row_last = (row_reg == last_row);

  reg out_valid_reg;
  wire take = head_valid && (!out_valid_reg || m_drn_ready);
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

  // Segment read
  wire [SEG*32-1:0] segment;

  genvar e;
  generate
    for (e = 0; e < SEG; e = e + 1) begin : g_elem
      localparam integer HI = e / LANES;
      localparam integer LO = e % LANES;
      wire [SUB_W+2*LANE_W-1:0] index = {seg_reg, HI[0], row_reg, LO[LANE_W-1:0]};
      assign segment[e*32+:32] = cells[index*32+:32];
    end
  endgenerate

  // The last segment of a row covers the even slot of its pair in full
  // when the last slot is odd, plus the valid columns of the last slot.
  wire [COUNT_W-1:0] count_last = {1'b0, last_slot[0], {LANE_W{1'b0}}} + {1'b0, last_cols};
  wire [COUNT_W-1:0] count = seg_last ? count_last : SEG[COUNT_W-1:0];

  // Output register
  reg [SEG*32-1:0] data_reg;
  reg [BLK_W-1:0] col_reg;
  reg [COUNT_W-1:0] count_reg;
  reg rowend_reg;
  reg blkend_reg;
  reg par_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg <= 1'b0;
    end else if (take) begin
      out_valid_reg <= 1'b1;
    end else if (m_drn_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      data_reg   <= segment;
      col_reg    <= {seg_reg, {SEG_SHIFT{1'b0}}};
      count_reg  <= count;
      rowend_reg <= seg_last;
      blkend_reg <= seg_last && row_last && head[R_BLKEND];
      par_reg    <= head[R_PAR];
    end
  end

  // Slot release after the last row's read
  reg  [SUB-1:0] free_reg;
  wire [SUB-1:0] free_next;

  genvar t;
  generate
    for (t = 0; t < SUB; t = t + 1) begin : g_free
      localparam [SUB_W-1:0] SLOT = t;
      if (t % 2 == 0) begin : g_even
        assign free_next[t] = take && row_last && seg_reg == SLOT[SUB_W-1:1];
      end else begin : g_odd
        assign free_next[t] = take && row_last && seg_reg == SLOT[SUB_W-1:1] && (!seg_last || last_slot[0]);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      free_reg <= {SUB{1'b0}};
    end else begin
      free_reg <= free_next;
    end
  end

  assign m_drain_free = free_reg;
  assign m_drn_valid = out_valid_reg;
  assign m_drn_data = data_reg;
  assign m_drn_col = col_reg;
  assign m_drn_count = count_reg;
  assign m_drn_rowend = rowend_reg;
  assign m_drn_blkend = blkend_reg;
  assign m_drn_par = par_reg;

endmodule
