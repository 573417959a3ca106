// Line transposer for loads whose contiguous dimension is not K. A set is up
// to E rows of G line groups (E = 64, 32 or 16 for 4-, 8- and 16-bit
// elements), and we take one line and give two columns a cycle. Consecutive
// sets alternate between storing a block by rows and by columns, so the next
// set fills the entries that the current one has just read. A set read in
// column order, as the scale writer needs, overlaps no other set.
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
    s_groups,
    s_rows_m1,
    s_columns,
    s_natural,
    m_valid,
    m_ready,
    m_data,
    m_column,
    m_keep,
    m_last
);

  `include "tmx_defs.vh"

  // A 4-bit block is 64 rows deep, so the layout build keeps 64 entries
  localparam integer SLOTS = (BLK < 64) ? 64 : BLK;
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer NIBBLES = LINE_W / 4;
  localparam integer COL_W = SLOT_W;
  localparam integer HALF_SLOTS = SLOTS / 2;
  localparam integer OUT_W = 2 * LINE_W + 2 * COL_W + 3;

  // Element width codes are log2 of the nibbles per element, and every code
  // above WIDTH_8 is taken as 16-bit
  localparam [1:0] WIDTH_4 = 2'd0;
  localparam [1:0] WIDTH_8 = 2'd1;
  localparam [1:0] WIDTH_16 = 2'd2;

  // Storage direction of a set
  localparam DIR_ROWS = 1'b0;
  localparam DIR_COLS = 1'b1;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire s_valid;
  output wire s_ready;
  input wire [LINE_W-1:0] s_data;
  input wire [1:0] s_width;
  input wire [3:0] s_groups;
  input wire [5:0] s_rows_m1;
  input wire [7:0] s_columns;
  input wire s_natural;
  output wire m_valid;
  input wire m_ready;
  output wire [2*LINE_W-1:0] m_data;
  output wire [2*COL_W-1:0] m_column;
  output wire [1:0] m_keep;
  output wire m_last;

  // Set being written
  reg [5:0] wr_row_reg;
  reg [2:0] wr_group_reg;
  reg [1:0] wr_width_reg;
  reg [3:0] wr_groups_reg;
  reg [5:0] wr_last_reg;
  reg [7:0] wr_columns_reg;
  reg wr_natural_reg;
  reg wr_dir_reg;
  reg wr_full_reg;

  // Set being read, two columns of one group a cycle
  reg rd_busy_reg;
  reg [4:0] rd_pair_reg;
  reg [2:0] rd_group_reg;
  reg [1:0] rd_width_reg;
  reg [3:0] rd_groups_reg;
  reg [5:0] rd_last_reg;
  reg [7:0] rd_columns_reg;
  reg rd_natural_reg;
  reg rd_dir_reg;

  function [1:0] width_code;
    input [1:0] code;
    width_code = code[1] ? WIDTH_16 : code;
  endfunction

  // Read side
  wire out_room;
  wire read_fire = rd_busy_reg && out_room;
  wire [4:0] rd_last_pair = 5'd31 >> rd_width_reg;
  wire rd_group_end = ({1'b0, rd_group_reg} + 4'd1 == rd_groups_reg);
  wire rd_pair_end = (rd_pair_reg == rd_last_pair);
  wire rd_done = read_fire && rd_group_end && rd_pair_end;

  // Write side, shape taken with a set's first line
  wire wr_first = (wr_row_reg == 6'd0) && (wr_group_reg == 3'd0) && !wr_full_reg;
  wire [1:0] wr_width = wr_first ? width_code(s_width) : wr_width_reg;
  wire [3:0] wr_groups = wr_first ? s_groups : wr_groups_reg;
  wire [5:0] wr_last_row = wr_first ? s_rows_m1 : wr_last_reg;
  wire [7:0] wr_columns = wr_first ? s_columns : wr_columns_reg;
  wire wr_natural = wr_first ? s_natural : wr_natural_reg;
  wire wr_row_end = ({1'b0, wr_group_reg} + 4'd1 == wr_groups);

  // A line of row r in group g reuses the entries that column r of group g
  // of the set being read gives back, so it waits for the pair holding that
  // column. A set of another shape waits until the read side is empty.
  wire same_shape = (rd_width_reg == wr_width) && (rd_groups_reg == wr_groups) &&
      !rd_natural_reg && !wr_natural;
  wire [4:0] wr_pair = wr_row_reg[5:1];
  wire column_read = (rd_pair_reg > wr_pair) || ((rd_pair_reg == wr_pair) &&
      ((rd_group_reg > wr_group_reg) || ((rd_group_reg == wr_group_reg) && read_fire)));
  wire room = !rd_busy_reg || (same_shape && column_read);

  wire take = rst_n && !flush && !wr_full_reg && s_valid && room;
  wire wr_done = take && wr_row_end && (wr_row_reg == wr_last_row);
  assign s_ready = take;

  // A written set moves to the read side once the previous one is out. A
  // one-line set can move in the cycle of its line, so the read side takes
  // the shape from the write side's inputs rather than its registers.
  wire move = (wr_full_reg || wr_done) && (!rd_busy_reg || rd_done);

  // Control state
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_row_reg     <= 6'd0;
      wr_group_reg   <= 3'd0;
      wr_width_reg   <= WIDTH_4;
      wr_groups_reg  <= 4'd1;
      wr_last_reg    <= 6'd0;
      wr_columns_reg <= 8'd0;
      wr_natural_reg <= 1'b0;
      wr_dir_reg     <= DIR_ROWS;
      wr_full_reg    <= 1'b0;
      rd_busy_reg    <= 1'b0;
      rd_pair_reg    <= 5'd0;
      rd_group_reg   <= 3'd0;
      rd_natural_reg <= 1'b0;
      rd_width_reg   <= WIDTH_4;
      rd_groups_reg  <= 4'd1;
      rd_last_reg    <= 6'd0;
      rd_columns_reg <= 8'd0;
      rd_dir_reg     <= DIR_ROWS;
    end else begin
      if (take) begin
        wr_row_reg   <= wr_done ? 6'd0 : (wr_row_end ? wr_row_reg + 6'd1 : wr_row_reg);
        wr_group_reg <= wr_row_end ? 3'd0 : wr_group_reg + 3'd1;
        if (wr_first) begin
          wr_width_reg   <= wr_width;
          wr_groups_reg  <= wr_groups;
          wr_last_reg    <= wr_last_row;
          wr_columns_reg <= wr_columns;
          wr_natural_reg <= wr_natural;
        end
      end
      if (move) begin
        wr_full_reg <= 1'b0;
        wr_dir_reg  <= ~wr_dir_reg;
      end else if (wr_done) begin
        wr_full_reg <= 1'b1;
      end

      if (read_fire) begin
        if (rd_natural_reg) begin
          rd_pair_reg <= rd_pair_end ? 5'd0 : rd_pair_reg + 5'd1;
          if (rd_pair_end) begin
            rd_group_reg <= rd_group_end ? 3'd0 : rd_group_reg + 3'd1;
          end
        end else begin
          rd_group_reg <= rd_group_end ? 3'd0 : rd_group_reg + 3'd1;
          if (rd_group_end) begin
            rd_pair_reg <= rd_pair_end ? 5'd0 : rd_pair_reg + 5'd1;
          end
        end
      end
      if (move) begin
        rd_busy_reg    <= 1'b1;
        rd_width_reg   <= wr_width;
        rd_groups_reg  <= wr_groups;
        rd_last_reg    <= wr_last_row;
        rd_columns_reg <= wr_columns;
        rd_natural_reg <= wr_natural;
        rd_dir_reg     <= wr_dir_reg;
      end else if (rd_done) begin
        rd_busy_reg <= 1'b0;
      end
    end
  end

  // Element (r, c) of group g sits at element position (r + c) mod E. By
  // rows it is at entry g*E + r, by columns at entry g*E + c. Then a row
  // write and a column read each touch one element of every position, the
  // line is only rotated by r on the way in and by c on the way out, and
  // every bank needs a single address per access.
  function [LINE_W-1:0] rotate_up;
    input [LINE_W-1:0] line;
    input [5:0] amount;  // elements
    input [1:0] width;
    reg [8:0] bits;
    begin
      bits = {1'b0, amount << width, 2'b00};
      rotate_up = (line << bits) | (line >> (9'd256 - bits));
    end
  endfunction

  function [LINE_W-1:0] rotate_down;
    input [LINE_W-1:0] line;
    input [5:0] amount;
    input [1:0] width;
    reg [8:0] bits;
    begin
      bits = {1'b0, amount << width, 2'b00};
      rotate_down = (line >> bits) | (line << (9'd256 - bits));
    end
  endfunction

  // Entry of an element at a position: g*E + index. The top bits of the sum
  // are zero for every shape that fits the tile.
  /* verilator lint_off UNUSEDSIGNAL */
  function [SLOT_W-1:0] entry;
    input [2:0] group;
    input [5:0] index;
    input [1:0] width;
    reg [8:0] full;
    begin
      case (width)
        WIDTH_4: full = {group, index};
        WIDTH_8: full = {1'b0, group, index[4:0]};
        default: full = {2'b00, group, index[3:0]};
      endcase
      entry = full[SLOT_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [LINE_W-1:0] in_line = rotate_up(s_data, wr_row_reg, wr_width);
  wire [5:0] rd_column_0 = {rd_pair_reg, 1'b0};
  wire [5:0] rd_column_1 = {rd_pair_reg, 1'b1};
  wire [5:0] element_mask = 6'd63 >> wr_width;
  wire [5:0] rd_element_mask = 6'd63 >> rd_width_reg;

  // Element banks, one per nibble position, SLOTS entries deep. These stay
  // flops (512 bits a bank in the shipped build) because every output line
  // takes one element of every stored row, so each bank is read at its own
  // address in the same cycle, which one SRAM macro cannot do.
  //
  // The two columns of a pair always sit at one even and one odd entry of a
  // bank, so each bank is split by entry parity and read once from each
  // half. Two half-depth multiplexers cost about as much as one full one.
  wire [LINE_W-1:0] out_raw_0;
  wire [LINE_W-1:0] out_raw_1;

  genvar bank;
  generate
    for (bank = 0; bank < NIBBLES; bank = bank + 1) begin : g_bank
      reg [3:0] even_reg[0:HALF_SLOTS-1];
      reg [3:0] odd_reg [0:HALF_SLOTS-1];

      // Element position of this bank in each width
      localparam [5:0] POSITION_4 = bank;
      localparam [5:0] POSITION_8 = bank / 2;
      localparam [5:0] POSITION_16 = bank / 4;
      wire [5:0] position = (wr_width == WIDTH_4) ? POSITION_4 :
          ((wr_width == WIDTH_8) ? POSITION_8 : POSITION_16);
      wire [5:0] rd_position = (rd_width_reg == WIDTH_4) ? POSITION_4 :
          ((rd_width_reg == WIDTH_8) ? POSITION_8 : POSITION_16);

      wire [SLOT_W-1:0] wr_entry = (wr_dir_reg == DIR_ROWS) ? entry(
          wr_group_reg, wr_row_reg, wr_width
      ) : entry(
          wr_group_reg, (position - wr_row_reg) & element_mask, wr_width
      );

      // Read entries of the two columns. Stored by rows, the even column
      // of a pair sits at an odd entry in banks of odd position.
      wire [SLOT_W-1:0] rd_entry_0 = (rd_dir_reg == DIR_COLS) ? entry(
          rd_group_reg, rd_column_0, rd_width_reg
      ) : entry(
          rd_group_reg, (rd_position - rd_column_0) & rd_element_mask, rd_width_reg
      );
      wire [SLOT_W-1:0] rd_entry_1 = (rd_dir_reg == DIR_COLS) ? entry(
          rd_group_reg, rd_column_1, rd_width_reg
      ) : entry(
          rd_group_reg, (rd_position - rd_column_1) & rd_element_mask, rd_width_reg
      );
      wire swap = (rd_dir_reg == DIR_ROWS) && rd_position[0];
      wire [SLOT_W-1:0] rd_even = swap ? rd_entry_1 : rd_entry_0;
      wire [SLOT_W-1:0] rd_odd = swap ? rd_entry_0 : rd_entry_1;

      always @(posedge clk) begin
        if (take && !wr_entry[0]) begin
          even_reg[wr_entry[SLOT_W-1:1]] <= in_line[4*bank+:4];
        end
        if (take && wr_entry[0]) begin
          odd_reg[wr_entry[SLOT_W-1:1]] <= in_line[4*bank+:4];
        end
      end

      wire [3:0] even_cell = even_reg[rd_even[SLOT_W-1:1]];
      wire [3:0] odd_cell = odd_reg[rd_odd[SLOT_W-1:1]];
      assign out_raw_0[4*bank+:4] = swap ? odd_cell : even_cell;
      assign out_raw_1[4*bank+:4] = swap ? even_cell : odd_cell;

      wire unused_entry = rd_even[0] ^ rd_odd[0];
    end
  endgenerate

  // Rows past the set's last are stale
  reg [LINE_W-1:0] row_mask;
  integer nibble;
  always @* begin
    for (nibble = 0; nibble < NIBBLES; nibble = nibble + 1) begin
      row_mask[4*nibble+:4] = {4{(nibble[5:0] >> rd_width_reg) <= rd_last_reg}};
    end
  end

  wire [LINE_W-1:0] out_line_0 = rotate_down(out_raw_0, rd_column_0, rd_width_reg) & row_mask;
  wire [LINE_W-1:0] out_line_1 = rotate_down(out_raw_1, rd_column_1, rd_width_reg) & row_mask;

  // Output columns within the tile. Only pairs that hold a column of the
  // tile go out, and the last of them in read order carries m_last. Groups
  // below the last one are always full.
  wire [COL_W-1:0] out_column_0 = entry(rd_group_reg, rd_column_0, rd_width_reg);
  wire [COL_W-1:0] out_column_1 = entry(rd_group_reg, rd_column_1, rd_width_reg);
  wire [COL_W-1:0] last_group_column = entry(rd_groups_reg[2:0] - 3'd1, rd_column_0, rd_width_reg);
  wire [8:0] tile_columns = {1'b0, rd_columns_reg};
  wire keep_0 = ({{(9 - COL_W) {1'b0}}, out_column_0} < tile_columns);
  wire keep_1 = ({{(9 - COL_W) {1'b0}}, out_column_1} < tile_columns);
  wire later_group = ({1'b0, rd_group_reg} + 4'd2 < rd_groups_reg) ||
      (({1'b0, rd_group_reg} + 4'd2 == rd_groups_reg) &&
       ({{(9 - COL_W) {1'b0}}, last_group_column} < tile_columns));
  wire later_pair = (rd_pair_reg != rd_last_pair) &&
      ((rd_groups_reg != 4'd1) || ({2'b00, rd_column_0} + 8'd2 < rd_columns_reg));
  wire later_natural = ({{(9 - COL_W) {1'b0}}, out_column_0} + 9'd2 < tile_columns);
  wire out_last = keep_0 && (rd_natural_reg ? !later_natural : (!later_group && !later_pair));

  // Output queue. Two entries let the read side judge its room from
  // registers alone, so m_ready never reaches s_ready.
  wire out_valid;
  wire [OUT_W-1:0] out_head;
  wire [1:0] unused_out_count;

  tmx_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(2)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(read_fire && keep_0),
      .s_ready(out_room),
      .s_data ({out_last, keep_1, keep_0, out_column_1, out_column_0, out_line_1, out_line_0}),
      .m_valid(out_valid),
      .m_ready(m_ready && !flush),
      .m_data (out_head),
      .count  (unused_out_count)
  );

  assign m_valid  = rst_n && out_valid && !flush;
  assign m_data   = out_head[2*LINE_W-1:0];
  assign m_column = out_head[2*LINE_W+:2*COL_W];
  assign m_keep   = out_head[2*LINE_W+2*COL_W+:2];
  assign m_last   = out_head[OUT_W-1];

endmodule
