// Transposed B lines for LF_TRANS loads. The B stream reads one column group
// (32 bytes of every K row) at a time, and we feed those lines to the
// transposer in blocks of E rows, padding the last block of a group with
// zero lines. Each output line of a block is one column's K slice, which we
// hand to the scratchpad port as a line of Bt, dropping columns past the
// tile's width.
module tmx_dma_rd_tr #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128,
    parameter integer ENT_W  = 8
) (
    clk,
    rst_n,
    flush,
    s_desc_valid,
    s_desc_ready,
    s_desc_data,
    s_line_valid,
    s_line_data,
    s_line_pop,
    m_valid,
    m_data,
    m_pop,
    busy
);

  `include "tmx_defs.vh"

  // Group descriptor fields
  localparam integer D_COLS = 0;
  localparam integer D_ROWS = D_COLS + 8;
  localparam integer D_KHALF = D_ROWS + 9;
  localparam integer D_GROUP = D_KHALF + 1;
  localparam integer D_WIDTH = D_GROUP + 3;
  localparam integer D_LAST = D_WIDTH + 2;
  localparam integer GROUP_W = D_LAST + 1;

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire s_desc_valid;
  output wire s_desc_ready;
  input wire [GROUP_W-1:0] s_desc_data;

  input wire s_line_valid;
  input wire [ENT_W-1:0] s_line_data;
  output wire s_line_pop;

  output wire m_valid;
  output wire [ENT_W-1:0] m_data;
  input wire m_pop;

  output wire busy;

  // Line entry fields
  localparam integer E_DATA = 0;
  localparam integer E_ROW = E_DATA + LINE_W;
  localparam integer E_SLICE = E_ROW + 8;
  localparam integer E_BYTES = E_SLICE + 7;
  localparam integer E_ROWEND = E_BYTES + 6;
  localparam integer E_LAST = E_ROWEND + 1;
  localparam integer E_JOB = E_LAST + 1;
  localparam integer E_HALF = E_JOB + JOB_W;

  // Block record, one per block in the transposer
  localparam integer B_COLS = 0;
  localparam integer B_SLICE = B_COLS + 8;
  localparam integer B_GROUP = B_SLICE + 7;
  localparam integer B_WIDTH = B_GROUP + 3;
  localparam integer B_LAST = B_WIDTH + 2;
  localparam integer B_JOB = B_LAST + 1;
  localparam integer B_HALF = B_JOB + JOB_W;
  localparam integer BLOCK_W = B_HALF + 1;

  // Feed side
  reg [6:0] fed_reg;  // lines of the current block given to the transposer
  reg [3:0] block_reg;  // block of the current group
  reg padding_reg;
  reg [JOB_W-1:0] job_reg;
  reg half_reg;

  wire [1:0] width = s_desc_data[D_WIDTH+:2];
  wire [6:0] lines_per_block = (width == 2'd0) ? 7'd64 : ((width == 2'd1) ? 7'd32 : 7'd16);
  wire block_end = (fed_reg + 1'b1 == lines_per_block);
  wire line_in = s_desc_valid && !padding_reg && s_line_valid;
  wire group_end_line = line_in && s_line_data[E_LAST];
  wire pad_in = s_desc_valid && padding_reg;

  wire record_ready;
  wire xp_s_valid = (line_in || pad_in) && (record_ready || !block_end);
  wire xp_s_ready;
  wire feed = xp_s_valid && xp_s_ready;
  wire feed_line = feed && !padding_reg;
  wire group_done = feed && block_end && (padding_reg || s_line_data[E_LAST]);

  wire record_push = feed && block_end;
  wire [6:0] block_slice = (s_desc_data[D_KHALF] ? 7'd4 : 7'd0) + {3'd0, block_reg};
  wire [BLOCK_W-1:0] record = {
    feed_line ? s_line_data[E_HALF] : half_reg,
    feed_line ? s_line_data[E_JOB+:JOB_W] : job_reg,
    s_desc_data[D_LAST] && group_done,
    width,
    s_desc_data[D_GROUP+:3],
    block_slice,
    s_desc_data[D_COLS+:8]
  };

  assign s_line_pop   = feed_line;
  assign s_desc_ready = group_done;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fed_reg     <= 7'd0;
      block_reg   <= 4'd0;
      padding_reg <= 1'b0;
      job_reg     <= {JOB_W{1'b0}};
      half_reg    <= 1'b0;
    end else if (feed) begin
      if (feed_line) begin
        job_reg  <= s_line_data[E_JOB+:JOB_W];
        half_reg <= s_line_data[E_HALF];
      end
      if (group_done) begin
        fed_reg     <= 7'd0;
        block_reg   <= 4'd0;
        padding_reg <= 1'b0;
      end else begin
        fed_reg <= block_end ? 7'd0 : fed_reg + 1'b1;
        if (block_end) begin
          block_reg <= block_reg + 1'b1;
        end
        if (group_end_line) begin
          padding_reg <= 1'b1;
        end
      end
    end
  end

  // Transposer
  wire xp_m_valid;
  wire xp_m_ready;
  wire [LINE_W-1:0] xp_m_data;
  wire [5:0] xp_m_index;

  tmx_dma_rd_xpose #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_xpose (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(xp_s_valid),
      .s_ready(xp_s_ready),
      .s_data (padding_reg ? {LINE_W{1'b0}} : s_line_data[E_DATA+:LINE_W]),
      .s_width(width),
      .m_valid(xp_m_valid),
      .m_ready(xp_m_ready),
      .m_data (xp_m_data),
      .m_index(xp_m_index)
  );

  // Block records in transposer order
  wire record_valid;
  wire [BLOCK_W-1:0] head;
  wire [2:0] record_count;
  wire [1:0] out_width = head[B_WIDTH+:2];
  wire [5:0] last_index = (out_width == 2'd0) ? 6'd63 : ((out_width == 2'd1) ? 6'd31 : 6'd15);

  tmx_fifo #(
      .WIDTH(BLOCK_W),
      .DEPTH(4)
  ) u_records (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(record_push),
      .s_ready(record_ready),
      .s_data (record),
      .m_valid(record_valid),
      .m_ready(xp_m_valid && xp_m_ready && (xp_m_index == last_index)),
      .m_data (head),
      .count  (record_count)
  );

  // Output lines: column group * E + index, dropped past the tile width
  wire [2:0] group = head[B_GROUP+:3];
  wire [8:0] column = (out_width == 2'd0) ? {group, xp_m_index} :
      ((out_width == 2'd1) ? {1'b0, group, xp_m_index[4:0]} : {2'd0, group, xp_m_index[3:0]});
  wire [8:0] columns = {1'b0, head[B_COLS+:8]};
  wire in_tile = (column < columns);
  wire last_line = head[B_LAST] && ((column + 1'b1 == columns) || (xp_m_index == last_index));

  assign m_valid = xp_m_valid && in_tile;
  assign xp_m_ready = !in_tile || m_pop;
  assign m_data = {
    3'b000,
    head[B_HALF],
    head[B_JOB+:JOB_W],
    last_line,
    1'b0,
    6'd32,
    head[B_SLICE+:7],
    column[7:0],
    xp_m_data
  };

  // Lines of a group are on their way through. A queued group whose lines
  // have not arrived does not count, because plain B lines ahead of them
  // must still pass.
  assign busy = record_valid || (fed_reg != 7'd0) || padding_reg;

  wire unused_tr = ^{record_count, s_line_data[ENT_W-1:E_HALF+1], s_line_data[E_ROWEND:E_ROW],
                     column[8], s_desc_data[D_ROWS+:9]};

endmodule
