// Line transposer for loads whose contiguous dimension is not K. A block is
// E lines of E elements (E = 64, 32 or 16 for 4-, 8- and 16-bit elements), and
// output line j holds element j of every input line. We keep one 64 x 256-bit
// buffer and alternate its write direction: a block written by rows is read by
// columns, and the next one is written into the columns as they empty, so it
// is read back by rows. Each block waits until its predecessor is read out
// before it is read, and a new block starts only when at most one is stored.
module tmx_dma_rd_xpose #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    flush,
    s_valid,
    s_ready,
    s_data,
    s_width,
    m_valid,
    m_ready,
    m_data,
    m_index
);

  `include "tmx_defs.vh"

  // Buffer rows and nibble columns
  localparam integer CELLS = LINE_W / 4;
  localparam integer IDX_W = 6;
  localparam integer FILL_W = IDX_W + 3;
  localparam integer OUT_W = LINE_W + IDX_W;

  // Element width codes are log2 of the nibbles per element, and every code
  // above WIDTH_8 is taken as 16-bit
  localparam [1:0] WIDTH_4 = 2'd0;
  localparam [1:0] WIDTH_8 = 2'd1;

  // Write direction of a block
  localparam DIR_ROWS = 1'b0;
  localparam DIR_COLS = 1'b1;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire s_valid;
  output wire s_ready;
  input wire [LINE_W-1:0] s_data;
  input wire [1:0] s_width;
  output wire m_valid;
  input wire m_ready;
  output wire [LINE_W-1:0] m_data;
  output wire [IDX_W-1:0] m_index;

  wire [LINE_W-1:0] buf_row[0:CELLS-1];

  // Block being written
  reg [IDX_W-1:0] wr_line_reg;
  reg [1:0] wr_width_reg;
  reg wr_dir_reg;
  reg wr_full_reg;

  // Block being read
  reg rd_busy_reg;
  reg [IDX_W-1:0] rd_line_reg;
  reg [1:0] rd_width_reg;
  reg rd_dir_reg;

  wire out_room;
  wire read_fire = rd_busy_reg && out_room;
  wire [IDX_W-1:0] rd_last_line = {IDX_W{1'b1}} >> rd_width_reg;
  wire rd_done = read_fire && (rd_line_reg == rd_last_line);

  // Width of the line on the input, taken from s_width on a block's first line
  wire wr_first = (wr_line_reg == {IDX_W{1'b0}});
  wire [1:0] first_width = {s_width[1], s_width[0] && !s_width[1]};
  wire [1:0] wr_width = wr_first ? first_width : wr_width_reg;
  wire [IDX_W-1:0] wr_last_line = {IDX_W{1'b1}} >> wr_width;

  // Room for the next input line. The block being read has given back its
  // lines up to and including the one read this cycle, since a nibble written
  // and read in one cycle hands its old value to the output queue.
  wire [IDX_W:0] rd_freed = {1'b0, rd_line_reg} + {{IDX_W{1'b0}}, read_fire};
  wire [FILL_W:0] freed_nibbles = {{(FILL_W - IDX_W) {1'b0}}, rd_freed} << rd_width_reg;
  wire [IDX_W:0] wr_need = {1'b0, wr_line_reg} + 1'b1;
  wire [IDX_W-1:0] rd_rows = {IDX_W{1'b1}} >> rd_width_reg;

  // Columns of a row-major block free up from element 0, rows of a
  // column-major block from row 0, and rows beyond a smaller block are free
  reg room_cols;
  wire room_rows = (wr_line_reg > rd_rows) || ({1'b0, wr_line_reg} < rd_freed);
  always @* begin
    case (wr_width)
      WIDTH_4: room_cols = ({{(FILL_W - IDX_W) {1'b0}}, wr_need} <= freed_nibbles);
      WIDTH_8: room_cols = ({{(FILL_W - IDX_W - 1) {1'b0}}, wr_need, 1'b0} <= freed_nibbles);
      default: room_cols = ({{(FILL_W - IDX_W - 2) {1'b0}}, wr_need, 2'b00} <= freed_nibbles);
    endcase
  end
  wire room = !rd_busy_reg || ((rd_dir_reg == DIR_ROWS) ? room_cols : room_rows);

  assign s_ready = rst_n && !flush && !wr_full_reg && room;
  wire write_fire = s_valid && s_ready;
  wire wr_done = write_fire && (wr_line_reg == wr_last_line);

  // A finished block moves to the read side once the previous one is out
  wire move = (wr_full_reg || wr_done) && (!rd_busy_reg || rd_done);

  // Control state
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_line_reg  <= {IDX_W{1'b0}};
      wr_width_reg <= WIDTH_4;
      wr_dir_reg   <= DIR_ROWS;
      wr_full_reg  <= 1'b0;
      rd_busy_reg  <= 1'b0;
      rd_line_reg  <= {IDX_W{1'b0}};
      rd_width_reg <= WIDTH_4;
      rd_dir_reg   <= DIR_ROWS;
    end else begin
      if (write_fire) begin
        wr_line_reg <= wr_done ? {IDX_W{1'b0}} : wr_line_reg + 1'b1;
        if (wr_first) begin
          wr_width_reg <= first_width;
        end
      end
      if (move) begin
        wr_full_reg <= 1'b0;
        wr_dir_reg  <= ~wr_dir_reg;
      end else if (wr_done) begin
        wr_full_reg <= 1'b1;
      end

      if (read_fire) begin
        rd_line_reg <= rd_done ? {IDX_W{1'b0}} : rd_line_reg + 1'b1;
      end
      if (move) begin
        rd_busy_reg  <= 1'b1;
        rd_width_reg <= wr_width_reg;
        rd_dir_reg   <= wr_dir_reg;
      end else if (rd_done) begin
        rd_busy_reg <= 1'b0;
      end
    end
  end

  // Buffer writes. By rows, line i fills row i. By columns, element j of
  // line i goes to row j at element position i, so a row takes one element
  // of the input, repeated along the row, and only the bit mask depends on i.
  reg [LINE_W-1:0] col_mask;
  integer nibble;
  always @* begin
    for (nibble = 0; nibble < CELLS; nibble = nibble + 1) begin
      case (wr_width)
        WIDTH_4: col_mask[4*nibble+:4] = {4{nibble[IDX_W-1:0] == wr_line_reg}};
        WIDTH_8: col_mask[4*nibble+:4] = {4{{1'b0, nibble[IDX_W-1:1]} == wr_line_reg}};
        default: col_mask[4*nibble+:4] = {4{{2'b00, nibble[IDX_W-1:2]} == wr_line_reg}};
      endcase
    end
  end

  genvar row;
  generate
    for (row = 0; row < CELLS; row = row + 1) begin : g_row
      localparam integer SRC_8 = (row < CELLS / 2) ? 8 * row : 0;
      localparam integer SRC_16 = (row < CELLS / 4) ? 16 * row : 0;

      reg [LINE_W-1:0] row_reg;
      reg [LINE_W-1:0] row_mask;
      reg [LINE_W-1:0] row_data;

      always @* begin
        row_mask = {LINE_W{1'b0}};
        row_data = s_data;
        if (wr_dir_reg == DIR_ROWS) begin
          row_mask = {LINE_W{wr_line_reg == row}};
        end else begin
          case (wr_width)
            WIDTH_4: begin
              row_mask = col_mask;
              row_data = {(LINE_W / 4) {s_data[4*row+:4]}};
            end
            WIDTH_8: begin
              if (row < CELLS / 2) begin
                row_mask = col_mask;
                row_data = {(LINE_W / 8) {s_data[SRC_8+:8]}};
              end
            end
            default: begin
              if (row < CELLS / 4) begin
                row_mask = col_mask;
                row_data = {(LINE_W / 16) {s_data[SRC_16+:16]}};
              end
            end
          endcase
        end
      end

      always @(posedge clk) begin
        if (write_fire) begin
          row_reg <= (row_reg & ~row_mask) | (row_data & row_mask);
        end
      end

      assign buf_row[row] = row_reg;
    end
  endgenerate

  // Buffer reads. A row-major block gives element j of each of its rows, a
  // column-major block gives row j whole.
  reg     [LINE_W-1:0] column_4;
  reg     [LINE_W-1:0] column_8;
  reg     [LINE_W-1:0] column_16;
  integer              line;
  always @* begin
    for (line = 0; line < CELLS; line = line + 1) begin
      column_4[4*line+:4] = buf_row[line][{rd_line_reg, 2'b00}+:4];
    end
    for (line = 0; line < CELLS / 2; line = line + 1) begin
      column_8[8*line+:8] = buf_row[line][{rd_line_reg[IDX_W-2:0], 3'b000}+:8];
    end
    for (line = 0; line < CELLS / 4; line = line + 1) begin
      column_16[16*line+:16] = buf_row[line][{rd_line_reg[IDX_W-3:0], 4'b0000}+:16];
    end
  end

  reg [LINE_W-1:0] read_data;
  always @* begin
    if (rd_dir_reg == DIR_COLS) begin
      read_data = buf_row[rd_line_reg];
    end else begin
      case (rd_width_reg)
        WIDTH_4: read_data = column_4;
        WIDTH_8: read_data = column_8;
        default: read_data = column_16;
      endcase
    end
  end

  // Output queue. Two entries let the read side judge its room from
  // registers alone, so m_ready never reaches s_ready.
  wire             out_valid;
  wire [OUT_W-1:0] out_head;
  wire [      1:0] unused_out_count;

  tmx_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(2)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(read_fire),
      .s_ready(out_room),
      .s_data ({rd_line_reg, read_data}),
      .m_valid(out_valid),
      .m_ready(m_ready && !flush),
      .m_data (out_head),
      .count  (unused_out_count)
  );

  assign m_valid = rst_n && out_valid && !flush;
  assign m_data  = out_head[LINE_W-1:0];
  assign m_index = out_head[LINE_W+:IDX_W];

endmodule
