// Scale and index store writer. Each realigned line of the scale stream holds
// the scale or index bytes of one row, and we gather LANES rows into one of
// two group buffers while the other goes out, one scale store line per K
// slice on the ssw port or one index line per sparse slice on the isw port.
// Rows of the group that the command does not reach and bytes past its row
// length are written as zeros. The last line of a command pulses sdone.
module tmx_dma_rd_scl #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128,
    parameter integer ENT_W  = 8
) (
    clk,
    rst_n,
    flush,
    stop_valid,
    stop_job,
    oldest_job,
    s_valid,
    s_data,
    s_pop,
    m_ssw_valid,
    m_ssw_ready,
    m_ssw_half,
    m_ssw_op,
    m_ssw_grp,
    m_ssw_slice,
    m_ssw_data,
    m_isw_valid,
    m_isw_ready,
    m_isw_half,
    m_isw_grp,
    m_isw_slice,
    m_isw_data,
    m_ld_sdone_valid,
    m_ld_sdone_half
);

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire stop_valid;
  input wire [JOB_W-1:0] stop_job;
  input wire [JOB_W-1:0] oldest_job;

  input wire s_valid;
  input wire [ENT_W-1:0] s_data;
  output wire s_pop;

  output wire m_ssw_valid;
  input wire m_ssw_ready;
  output wire m_ssw_half;
  output wire m_ssw_op;
  output wire [SUB_W-1:0] m_ssw_grp;
  output wire [SLICE_W-1:0] m_ssw_slice;
  output reg [SCL_LINE_W-1:0] m_ssw_data;
  output wire m_isw_valid;
  input wire m_isw_ready;
  output wire m_isw_half;
  output wire [SUB_W-1:0] m_isw_grp;
  output wire [SSLICE_W-1:0] m_isw_slice;
  output reg [IDX_LINE_W-1:0] m_isw_data;
  output reg m_ld_sdone_valid;
  output reg m_ld_sdone_half;

  // Line entry fields
  localparam integer E_DATA = 0;
  localparam integer E_ROW = E_DATA + LINE_W;
  localparam integer E_SLICE = E_ROW + 8;
  localparam integer E_BYTES = E_SLICE + 7;
  localparam integer E_ROWEND = E_BYTES + 6;
  localparam integer E_LAST = E_ROWEND + 1;
  localparam integer E_JOB = E_LAST + 1;
  localparam integer E_HALF = E_JOB + JOB_W;
  localparam integer E_MODE = E_HALF + 1;
  localparam integer M_PAIR = 0;
  localparam integer M_OPB = 1;
  localparam integer M_INDEX = 2;

  // A row holds at most two scale bytes per slice, or 8 index bytes per
  // sparse slice, which is twice as wide
  localparam integer ROW_W = 16 * SLICES;
  localparam integer IROW_W = SPIDX_W * SSLICES;
  localparam integer BUF_W = (IROW_W > ROW_W) ? IROW_W : ROW_W;
  localparam integer LAST_SLICE = SLICES - 1;
  localparam integer LAST_SSLICE = SSLICES - 1;

  reg [BUF_W*LANES-1:0] rows_reg[0:1];
  reg [LANES-1:0] loaded_reg[0:1];
  reg [1:0] full_reg;
  reg [1:0] half_reg;
  reg [1:0] op_reg;
  reg [1:0] pair_reg;
  reg [1:0] index_reg;
  reg [1:0] end_reg;
  reg [SUB_W-1:0] grp_reg[0:1];
  reg [JOB_W-1:0] job_reg[0:1];
  reg fill_sel_reg;
  reg emit_sel_reg;
  reg [SLICE_W-1:0] slice_reg;
  reg shown_reg;

  // Stop checks for the incoming line and the group going out
  wire [JOB_W-1:0] stop_age = stop_job - oldest_job;
  wire [JOB_W-1:0] head_age = s_data[E_JOB+:JOB_W] - oldest_job;
  wire [JOB_W-1:0] emit_age = job_reg[emit_sel_reg] - oldest_job;
  wire head_killed = stop_valid && (head_age >= stop_age);
  wire emit_killed = stop_valid && (emit_age >= stop_age);

  // Fill
  wire [7:0] head_row = s_data[E_ROW+:8];
  wire [LANE_W-1:0] head_lane = head_row[LANE_W-1:0];
  wire [SUB_W-1:0] head_grp = head_row[LANE_W+:SUB_W];
  wire unused_row = ^head_row;
  wire head_first = (s_data[E_SLICE+:7] == 7'd0);
  wire head_close = s_data[E_LAST] || (s_data[E_ROWEND] && (head_lane == LANES[LANE_W-1:0] - 1'b1));
  wire can_fill = !full_reg[fill_sel_reg];
  wire fill = s_valid && !head_killed && can_fill;
  assign s_pop = s_valid && (head_killed || can_fill);

  // Emit
  wire emit_full = full_reg[emit_sel_reg];
  wire emit_index = index_reg[emit_sel_reg];
  wire emit_drop = emit_full && emit_killed && !shown_reg;
  wire emit_valid = emit_full && !emit_drop;
  assign m_ssw_valid = emit_valid && !emit_index;
  assign m_isw_valid = emit_valid && emit_index;
  wire emit_take = (m_ssw_valid && m_ssw_ready) || (m_isw_valid && m_isw_ready);
  wire emit_end = emit_index ? (slice_reg == LAST_SSLICE[SLICE_W-1:0]) :
      (slice_reg == LAST_SLICE[SLICE_W-1:0]);
  wire emit_done = emit_take && emit_end;
  wire emit_free = emit_done || emit_drop;

  assign m_ssw_half  = half_reg[emit_sel_reg];
  assign m_ssw_op    = op_reg[emit_sel_reg];
  assign m_ssw_grp   = grp_reg[emit_sel_reg];
  assign m_ssw_slice = slice_reg;
  assign m_isw_half  = half_reg[emit_sel_reg];
  assign m_isw_grp   = grp_reg[emit_sel_reg];
  assign m_isw_slice = slice_reg[SSLICE_W-1:0];

  // Scale line of the current slice: the slice's first block in the low
  // byte of each row, its second block in the high byte for FP4 pairs
  reg [BUF_W-1:0] row_bytes;
  integer lane;
  integer slice;
  always @* begin
    m_ssw_data = {SCL_LINE_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      row_bytes = rows_reg[emit_sel_reg][BUF_W*lane+:BUF_W];
      for (slice = 0; slice < SLICES; slice = slice + 1) begin
        if (loaded_reg[emit_sel_reg][lane] && (slice_reg == slice[SLICE_W-1:0])) begin
          if (pair_reg[emit_sel_reg]) begin
            m_ssw_data[16*lane+:16] = row_bytes[16*slice+:16];
          end else begin
            m_ssw_data[16*lane+:8] = row_bytes[8*slice+:8];
          end
        end
      end
    end
  end

  // Index line of the current sparse slice, 8 bytes of each column
  reg [BUF_W-1:0] index_bytes;
  integer column;
  integer sslice;
  always @* begin
    m_isw_data = {IDX_LINE_W{1'b0}};
    for (column = 0; column < LANES; column = column + 1) begin
      index_bytes = rows_reg[emit_sel_reg][BUF_W*column+:BUF_W];
      for (sslice = 0; sslice < SSLICES; sslice = sslice + 1) begin
        if (loaded_reg[emit_sel_reg][column] && (slice_reg == sslice[SLICE_W-1:0])) begin
          m_isw_data[SPIDX_W*column+:SPIDX_W] = index_bytes[SPIDX_W*sslice+:SPIDX_W];
        end
      end
    end
  end

  // Group buffers and their order
  integer b;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      full_reg         <= 2'b00;
      half_reg         <= 2'b00;
      op_reg           <= 2'b00;
      pair_reg         <= 2'b00;
      index_reg        <= 2'b00;
      end_reg          <= 2'b00;
      fill_sel_reg     <= 1'b0;
      emit_sel_reg     <= 1'b0;
      slice_reg        <= {SLICE_W{1'b0}};
      shown_reg        <= 1'b0;
      m_ld_sdone_valid <= 1'b0;
      m_ld_sdone_half  <= 1'b0;
      for (b = 0; b < 2; b = b + 1) begin
        loaded_reg[b] <= {LANES{1'b0}};
        grp_reg[b]    <= {SUB_W{1'b0}};
        job_reg[b]    <= {JOB_W{1'b0}};
      end
    end else begin
      shown_reg <= emit_valid && !emit_take;
      m_ld_sdone_valid <= emit_done && end_reg[emit_sel_reg] && !emit_killed;
      m_ld_sdone_half <= half_reg[emit_sel_reg];

      if (emit_take) begin
        slice_reg <= slice_reg + 1'b1;
      end
      if (emit_free) begin
        full_reg[emit_sel_reg]   <= 1'b0;
        loaded_reg[emit_sel_reg] <= {LANES{1'b0}};
        emit_sel_reg             <= !emit_sel_reg;
        slice_reg                <= {SLICE_W{1'b0}};
      end

      if (fill && head_first) begin
        loaded_reg[fill_sel_reg][head_lane] <= 1'b1;
        half_reg[fill_sel_reg]  <= s_data[E_HALF];
        op_reg[fill_sel_reg]    <= s_data[E_MODE+M_OPB];
        pair_reg[fill_sel_reg]  <= s_data[E_MODE+M_PAIR];
        index_reg[fill_sel_reg] <= s_data[E_MODE+M_INDEX];
        grp_reg[fill_sel_reg]   <= head_grp;
        job_reg[fill_sel_reg]   <= s_data[E_JOB+:JOB_W];
      end
      if (fill && head_close) begin
        full_reg[fill_sel_reg] <= 1'b1;
        end_reg[fill_sel_reg]  <= s_data[E_LAST];
        fill_sel_reg           <= !fill_sel_reg;
      end
    end
  end

  // Row bytes need no reset, the loaded marks cover them. The realigner
  // zero-fills each line past its row, so the bytes past a short index row
  // arrive as zeros.
  integer row;
  always @(posedge clk) begin
    for (row = 0; row < LANES; row = row + 1) begin
      if (fill && head_first && (head_lane == row[LANE_W-1:0])) begin
        rows_reg[fill_sel_reg][BUF_W*row+:BUF_W] <= s_data[E_DATA+:BUF_W];
      end
    end
  end

endmodule
