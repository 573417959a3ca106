// Transposed B lines for LF_TRANS loads. Each K row of a part arrives as G
// lines, and we feed them to the transposer in sets of E rows, one line a
// cycle, and take up to two columns a cycle out. Every output line is one
// column's K slice for the B port, or, for a B-scale tile, one column's scale
// row for the scale writer.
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
    m_scale,
    busy
);

  `include "tmx_defs.vh"

  // Part descriptor fields
  localparam integer D_COLS = 0;
  localparam integer D_ROWS = D_COLS + 8;
  localparam integer D_KHALF = D_ROWS + 9;
  localparam integer D_WIDTH = D_KHALF + 1;
  localparam integer D_LAST = D_WIDTH + 2;
  localparam integer D_SCALE = D_LAST + 1;
  localparam integer D_PAIR = D_SCALE + 1;
  localparam integer PART_W = D_PAIR + 1;

  localparam integer SLOTS = (BLK < 64) ? 64 : BLK;
  localparam integer COL_W = $clog2(SLOTS);

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire s_desc_valid;
  output wire s_desc_ready;
  input wire [PART_W-1:0] s_desc_data;

  input wire s_line_valid;
  input wire [ENT_W-1:0] s_line_data;
  output wire s_line_pop;

  output wire [1:0] m_valid;
  output wire [2*ENT_W-1:0] m_data;
  input wire [1:0] m_pop;
  output wire m_scale;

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

  // Set record, one per set in the transposer
  localparam integer R_SLICE = 0;
  localparam integer R_LAST = R_SLICE + 7;
  localparam integer R_JOB = R_LAST + 1;
  localparam integer R_HALF = R_JOB + JOB_W;
  localparam integer R_SCALE = R_HALF + 1;
  localparam integer R_PAIR = R_SCALE + 1;
  localparam integer RECORD_W = R_PAIR + 1;

  // Part shape
  wire [1:0] width = s_desc_data[D_WIDTH+:2];
  wire [7:0] columns = s_desc_data[D_COLS+:8];
  wire [8:0] rows = s_desc_data[D_ROWS+:9];
  reg  [3:0] groups;
  reg  [6:0] set_rows_full;
  always @* begin
    case (width)
      2'd0: begin
        groups = {2'd0, columns[7:6]} + {3'd0, columns[5:0] != 6'd0};
        set_rows_full = 7'd64;
      end
      2'd1: begin
        groups = {1'b0, columns[7:5]} + {3'd0, columns[4:0] != 5'd0};
        set_rows_full = 7'd32;
      end
      default: begin
        groups = columns[7:4] + {3'd0, columns[3:0] != 4'd0};
        set_rows_full = 7'd16;
      end
    endcase
  end

  // Sets of the part
  reg [2:0] set_reg;
  reg [6:0] row_reg;  // rows of the current set already fed
  reg [2:0] group_reg;
  reg [8:0] set_start;
  always @* begin
    case (width)
      2'd0: set_start = {set_reg, 6'd0};
      2'd1: set_start = {1'b0, set_reg, 5'd0};
      default: set_start = {2'b00, set_reg, 4'd0};
    endcase
  end
  wire [8:0] rows_left = rows - set_start;
  wire last_set = (rows_left <= {2'b00, set_rows_full});
  wire [6:0] set_rows = last_set ? rows_left[6:0] : set_rows_full;
  wire [6:0] set_rows_m1 = set_rows - 7'd1;

  // Lines of the part
  wire record_ready;
  wire xp_s_ready;
  wire first_line = (row_reg == 7'd0) && (group_reg == 3'd0);
  wire open = s_desc_valid && (record_ready || !first_line);
  wire xp_s_valid = open && s_line_valid;
  wire taken = xp_s_ready && xp_s_valid;
  wire part_done = taken && s_line_data[E_LAST];
  wire row_end = ({1'b0, group_reg} + 4'd1 == groups);
  wire set_done = taken && row_end && (row_reg + 7'd1 == set_rows);

  assign s_line_pop   = taken;
  assign s_desc_ready = part_done;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      set_reg   <= 3'd0;
      row_reg   <= 7'd0;
      group_reg <= 3'd0;
    end else if (part_done) begin
      set_reg   <= 3'd0;
      row_reg   <= 7'd0;
      group_reg <= 3'd0;
    end else if (set_done) begin
      set_reg   <= set_reg + 3'd1;
      row_reg   <= 7'd0;
      group_reg <= 3'd0;
    end else if (taken) begin
      row_reg   <= row_end ? row_reg + 7'd1 : row_reg;
      group_reg <= row_end ? 3'd0 : group_reg + 3'd1;
    end
  end

  // Transposer
  wire xp_m_valid;
  wire xp_m_ready;
  wire [2*LINE_W-1:0] xp_m_data;
  wire [2*COL_W-1:0] xp_m_column;
  wire [1:0] xp_m_keep;
  wire xp_m_last;

  tmx_dma_rd_xpose #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_xpose (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .s_valid  (xp_s_valid),
      .s_ready  (xp_s_ready),
      .s_data   (s_line_data[E_DATA+:LINE_W]),
      .s_width  (width),
      .s_groups (groups),
      .s_rows_m1(set_rows_m1[5:0]),
      .s_columns(columns),
      .s_natural(s_desc_data[D_SCALE]),
      .m_valid  (xp_m_valid),
      .m_ready  (xp_m_ready),
      .m_data   (xp_m_data),
      .m_column (xp_m_column),
      .m_keep   (xp_m_keep),
      .m_last   (xp_m_last)
  );

  // Set records in transposer order
  wire record_valid;
  wire [RECORD_W-1:0] head;
  wire [2:0] record_count;
  wire [6:0] set_slice = (s_desc_data[D_KHALF] ? 7'd4 : 7'd0) + {4'd0, set_reg};
  wire [RECORD_W-1:0] record = {
    s_desc_data[D_PAIR],
    s_desc_data[D_SCALE],
    s_line_data[E_HALF],
    s_line_data[E_JOB+:JOB_W],
    s_desc_data[D_LAST] && last_set,
    set_slice
  };

  wire pair_done;

  tmx_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(4)
  ) u_records (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(taken && first_line),
      .s_ready(record_ready),
      .s_data (record),
      .m_valid(record_valid),
      .m_ready(pair_done && xp_m_last),
      .m_data (head),
      .count  (record_count)
  );

  // Output pairs. When the port takes only the first line of a pair, the
  // second moves to the front and goes out alone.
  reg second_reg;
  wire [1:0] keep = second_reg ? {1'b0, xp_m_keep[1]} : xp_m_keep;
  wire [LINE_W-1:0] line_0 = second_reg ? xp_m_data[LINE_W+:LINE_W] : xp_m_data[LINE_W-1:0];
  wire [COL_W-1:0] column_0 = second_reg ? xp_m_column[COL_W+:COL_W] : xp_m_column[COL_W-1:0];
  wire [COL_W-1:0] column_1 = xp_m_column[COL_W+:COL_W];
  wire last_0 = head[R_LAST] && xp_m_last && !keep[1];
  wire last_1 = head[R_LAST] && xp_m_last;

  assign pair_done  = xp_m_valid && m_pop[0] && (m_pop[1] || !keep[1]);
  assign xp_m_ready = pair_done;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      second_reg <= 1'b0;
    end else if (pair_done) begin
      second_reg <= 1'b0;
    end else if (xp_m_valid && m_pop[0]) begin
      second_reg <= 1'b1;
    end
  end

  function [ENT_W-1:0] spm_line;
    input [LINE_W-1:0] data;
    input [COL_W-1:0] column;
    input last;
    reg [7:0] row;
    begin
      row = {{(8 - COL_W) {1'b0}}, column};
      // Scale rows take the plain scale mode of B, one line a row
      if (head[R_SCALE]) begin
        spm_line = {
          1'b0,
          1'b1,
          head[R_PAIR],
          head[R_HALF],
          head[R_JOB+:JOB_W],
          last,
          1'b1,
          6'd32,
          7'd0,
          row,
          data
        };
      end else begin
        spm_line = {
          3'b000, head[R_HALF], head[R_JOB+:JOB_W], last, 1'b0, 6'd32, head[R_SLICE+:7], row, data
        };
      end
    end
  endfunction

  assign m_valid = xp_m_valid ? keep : 2'b00;
  assign m_scale = head[R_SCALE];
  assign m_data = {
    spm_line(xp_m_data[LINE_W+:LINE_W], column_1, last_1), spm_line(line_0, column_0, last_0)
  };

  // Lines of a part are on their way through. A queued part whose lines
  // have not arrived does not count, because plain B lines ahead of them
  // must still pass.
  assign busy = record_valid || !first_line;

  wire unused_tr = ^{set_rows_m1[6], record_count, s_line_data[E_ROWEND:E_ROW],
                     s_line_data[ENT_W-1:E_HALF+1]};

endmodule
