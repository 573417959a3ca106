// Packer for im2col pieces. Each piece is a run of bytes from the stream's
// beats or a run of zeros, in destination order, and we pack them into a
// 64-byte staging register that goes out as two lines once full and as one
// or two zero-padded lines at the end of each row. A tap-major piece is whole
// lines of one row from its own first slice on, and it goes out by itself.
// A two-beat window lets a long run move one beat a cycle at any byte offset.
// Once the job is stopped, pieces and beats are dropped unread.
module tmx_dma_rd_gather #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    flush,
    stop_valid,
    stop_job,
    oldest_job,
    s_piece_valid,
    s_piece_ready,
    s_piece_data,
    s_beat_valid,
    s_beat_ready,
    s_beat_data,
    out_room,
    m_line_valid,
    m_line_data,
    m_line_row,
    m_line_slice,
    m_line_bytes,
    m_line_rowend,
    m_line_last,
    m_line_job,
    m_line_half,
    m_line_mode,
    idle
);

  `include "tmx_defs.vh"

  localparam integer P_BYTES = 0;
  localparam integer P_OFFSET = P_BYTES + LBYTES_W;
  localparam integer P_ZERO = P_OFFSET + 6;
  localparam integer P_ROW = P_ZERO + 1;
  localparam integer P_ROWEND = P_ROW + 8;
  localparam integer P_LAST = P_ROWEND + 1;
  localparam integer P_MODE = P_LAST + 1;
  localparam integer P_HALF = P_MODE + 2;
  localparam integer P_JOB = P_HALF + 1;
  localparam integer P_SLICE = P_JOB + JOB_W;
  localparam integer P_TAP = P_SLICE + 7;
  localparam integer P_KEEP = P_TAP + 1;
  localparam integer PIECE_W = P_KEEP + 1;

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire stop_valid;
  input wire [JOB_W-1:0] stop_job;
  input wire [JOB_W-1:0] oldest_job;

  input wire s_piece_valid;
  output wire s_piece_ready;
  input wire [PIECE_W-1:0] s_piece_data;

  input wire s_beat_valid;
  output wire s_beat_ready;
  input wire [AXI_DW-1:0] s_beat_data;

  input wire out_room;
  output wire [1:0] m_line_valid;
  output wire [2*LINE_W-1:0] m_line_data;
  output wire [15:0] m_line_row;
  output wire [13:0] m_line_slice;
  output wire [11:0] m_line_bytes;
  output wire [1:0] m_line_rowend;
  output wire [1:0] m_line_last;
  output wire [JOB_W-1:0] m_line_job;
  output wire m_line_half;
  output wire [1:0] m_line_mode;

  output wire idle;

  localparam integer STAGE_BYTES = 64;

  reg [AXI_DW-1:0] win_reg[0:1];
  reg [1:0] win_valid_reg;
  reg [AXI_DW-1:0] stage_reg;
  reg [6:0] fill_reg;
  reg [6:0] slice_reg;
  reg started_reg;
  reg [LBYTES_W-1:0] left_reg;
  reg [5:0] offset_reg;

  wire [JOB_W-1:0] piece_job = s_piece_data[P_JOB+:JOB_W];
  wire piece_zero = s_piece_data[P_ZERO];
  wire piece_rowend = s_piece_data[P_ROWEND];
  wire piece_last = s_piece_data[P_LAST];
  wire [7:0] piece_row = s_piece_data[P_ROW+:8];
  wire piece_tap = s_piece_data[P_TAP];
  wire piece_keep = s_piece_data[P_KEEP];

  // Stop check
  wire [JOB_W-1:0] stop_age = stop_job - oldest_job;
  wire [JOB_W-1:0] piece_age = piece_job - oldest_job;
  wire killed = s_piece_valid && stop_valid && (piece_age >= stop_age);

  // Bytes this cycle: the rest of the piece, the room in the staging
  // register and, for a read, the bytes in the window
  wire [LBYTES_W-1:0] left = started_reg ? left_reg : s_piece_data[P_BYTES+:LBYTES_W];
  wire [5:0] offset = started_reg ? offset_reg : s_piece_data[P_OFFSET+:6];
  wire [6:0] room = 7'd64 - fill_reg;
  wire [6:0] slice = (piece_tap && !started_reg) ? s_piece_data[P_SLICE+:7] : slice_reg;
  wire [7:0] window = win_valid_reg[0] ? (win_valid_reg[1] ? 8'd128 : 8'd64) - {2'd0, offset} :
      8'd0;
  wire [7:0] limit_a = ({1'b0, room} < window || piece_zero) ? {1'b0, room} : window;
  wire [LBYTES_W-1:0] limit = {{(LBYTES_W - 8) {1'b0}}, limit_a};
  wire [LBYTES_W-1:0] take = (left < limit) ? left : limit;
  wire [6:0] take7 = take[6:0];
  wire piece_end = (take == left);

  // Lines go out when the staging register is full or the row ends
  wire [7:0] fill_sum = {1'b0, fill_reg} + {1'b0, take7};
  wire row_done = piece_end && piece_rowend;
  wire flush_lines = (fill_sum == 8'd64) || row_done || (piece_tap && piece_end);
  wire go = s_piece_valid && !killed && (take != {LBYTES_W{1'b0}}) && (!flush_lines || out_room);

  // Beats used up: every beat the cursor passes, and at the end of a read
  // piece the beat that holds its last byte unless the next piece starts in it
  wire [6:0] offset_sum = {1'b0, offset} + take7;
  wire [1:0] pops = (!go || piece_zero) ? 2'd0 :
      ({1'b0, offset_sum >= 7'd64} + {1'b0, piece_end && (offset_sum != 7'd64) && !piece_keep});

  assign s_piece_ready = killed || (go && piece_end);

  // Window refill from the beat queue, one beat a cycle
  wire [1:0] count_after = {1'b0, win_valid_reg[0]} + {1'b0, win_valid_reg[1]} - pops;
  wire pull = !killed && s_beat_valid && (count_after != 2'd2);
  assign s_beat_ready = pull || (killed && s_beat_valid);

  // Place the window bytes from the read offset at the fill position. Byte
  // i of the result is window byte (i + rotate) mod 128, and only the first
  // stage wraps, so the later stages narrow towards the 64 bytes kept.
  wire [2*AXI_DW-1:0] both = {win_reg[1], win_reg[0]};
  wire [6:0] rotate = {1'b0, offset} - {1'b0, fill_reg[5:0]};
  wire [127*8-1:0] turn6 = rotate[6] ? {both[63*8-1:0], both[128*8-1:64*8]} : both[127*8-1:0];
  wire [95*8-1:0] turn5 = rotate[5] ? turn6[127*8-1:32*8] : turn6[95*8-1:0];
  wire [79*8-1:0] turn4 = rotate[4] ? turn5[95*8-1:16*8] : turn5[79*8-1:0];
  wire [71*8-1:0] turn3 = rotate[3] ? turn4[79*8-1:8*8] : turn4[71*8-1:0];
  wire [67*8-1:0] turn2 = rotate[2] ? turn3[71*8-1:4*8] : turn3[67*8-1:0];
  wire [65*8-1:0] turn1 = rotate[1] ? turn2[67*8-1:2*8] : turn2[65*8-1:0];
  wire [AXI_DW-1:0] rotated = rotate[0] ? turn1[65*8-1:1*8] : turn1[64*8-1:0];
  reg [AXI_DW-1:0] keep;
  reg [AXI_DW-1:0] held;
  integer b;
  always @* begin
    for (b = 0; b < STAGE_BYTES; b = b + 1) begin
      keep[8*b+:8] = ((b[7:0] >= {1'b0, fill_reg}) && (b[7:0] < fill_sum)) ? 8'hff : 8'h00;
      held[8*b+:8] = (b[7:0] < {1'b0, fill_reg}) ? 8'hff : 8'h00;
    end
  end

  // Bytes past the fill count are never kept, so the staging register
  // needs no clearing and a row end leaves zeros behind its last byte
  wire [AXI_DW-1:0] placed = piece_zero ? {AXI_DW{1'b0}} : (rotated & keep);
  wire [AXI_DW-1:0] stage_next = (stage_reg & held) | placed;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      win_valid_reg <= 2'b00;
      fill_reg      <= 7'd0;
      slice_reg     <= 7'd0;
      started_reg   <= 1'b0;
      left_reg      <= {LBYTES_W{1'b0}};
      offset_reg    <= 6'd0;
    end else if (killed) begin
      win_valid_reg <= 2'b00;
      fill_reg      <= 7'd0;
      slice_reg     <= 7'd0;
      started_reg   <= 1'b0;
    end else begin
      // Window slots after the pops, then the refill
      case (pops)
        2'd0:
        win_valid_reg <= win_valid_reg | {pull && win_valid_reg[0], pull && !win_valid_reg[0]};
        2'd1: win_valid_reg <= {pull && win_valid_reg[1], win_valid_reg[1] || pull};
        default: win_valid_reg <= {1'b0, pull};
      endcase

      if (go) begin
        started_reg <= !piece_end;
        left_reg    <= left - take;
        offset_reg  <= offset_sum[5:0];
        if (row_done || (piece_tap && piece_end)) begin
          fill_reg  <= 7'd0;
          slice_reg <= 7'd0;
        end else if (flush_lines) begin
          fill_reg  <= 7'd0;
          slice_reg <= slice + 7'd2;
        end else begin
          fill_reg  <= fill_sum[6:0];
          slice_reg <= slice;
        end
      end
    end
  end

  // Window and staging data need no reset, the valid bits and the fill
  // count cover them
  always @(posedge clk) begin
    case (pops)
      2'd0: begin
        if (pull) win_reg[win_valid_reg[0]] <= s_beat_data;
      end
      2'd1: begin
        win_reg[0] <= win_valid_reg[1] ? win_reg[1] : s_beat_data;
        if (pull && win_valid_reg[1]) win_reg[1] <= s_beat_data;
      end
      default: begin
        if (pull) win_reg[0] <= s_beat_data;
      end
    endcase
    if (go) begin
      stage_reg <= stage_next;
    end
  end

  // Lines of this cycle
  wire second = (fill_sum > 8'd32);
  wire [5:0] first_bytes = (fill_sum >= 8'd32) ? 6'd32 : fill_sum[5:0];
  wire [5:0] second_bytes = (fill_sum >= 8'd64) ? 6'd32 : fill_sum[5:0] - 6'd32;
  wire emit = go && flush_lines;

  assign m_line_valid  = {emit && second, emit};
  assign m_line_data   = stage_next;
  assign m_line_row    = {piece_row, piece_row};
  assign m_line_slice  = {slice + 7'd1, slice};
  assign m_line_bytes  = {second_bytes, first_bytes};
  assign m_line_rowend = {row_done, row_done && !second};
  assign m_line_last   = {row_done && piece_last, row_done && piece_last && !second};
  assign m_line_job    = piece_job;
  assign m_line_half   = s_piece_data[P_HALF];
  assign m_line_mode   = s_piece_data[P_MODE+:2];

  assign idle = !started_reg && (fill_reg == 7'd0) && (win_valid_reg == 2'b00);

endmodule
