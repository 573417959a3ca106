// The read realigner against a copy whose line_reg resets to all ones (mutant
// m34, a deliberate test fault). Both copies power up in the same state and
// see the same inputs. Their handshakes and line valids must match in every
// cycle, and the fields of a valid line must match too.
module tmx_dma_rd_align_equiv #(
    parameter integer PAIRS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic stop_valid,
    input logic [3:0] stop_job,
    input logic [3:0] oldest_job,
    input logic s_cmd_valid,
    input logic [3:0] s_cmd_job,
    input logic s_cmd_half,
    input logic [2:0] s_cmd_mode,
    input logic s_cmd_nibble,
    input logic [7:0] s_cmd_row0,
    input logic s_cmd_final,
    input logic s_cmd_span,
    input logic [5:0] s_cmd_offset,
    input logic [7:0] s_cmd_rows_m1,
    input logic [6:0] s_cmd_lines_m1,
    input logic [5:0] s_cmd_tail,
    input logic [11:0] s_cmd_bytes,
    input logic [15:0] s_cmd_stride,
    input logic [15:0] s_cmd_beats,
    input logic s_beat_valid,
    input logic [511:0] s_beat_data,
    input logic out_room
);

  logic cmd_ready[2];
  logic beat_ready[2];
  logic [1:0] valid[2];
  logic [511:0] data[2];
  logic [15:0] row[2];
  logic [13:0] slice[2];
  logic [11:0] bytes[2];
  logic [1:0] rowend[2];
  logic [1:0] last[2];
  logic [3:0] job[2];
  logic half[2];
  logic [2:0] mode[2];
  logic idle[2];

  // Original and mutant
  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    if (copy == 0) begin : g_original
      tmx_dma_rd_align #(
          .PAIRS(PAIRS)
      ) u_align (
          .clk           (clk),
          .rst_n         (rst_n),
          .flush         (flush),
          .stop_valid    (stop_valid),
          .stop_job      (stop_job),
          .oldest_job    (oldest_job),
          .s_cmd_valid   (s_cmd_valid),
          .s_cmd_ready   (cmd_ready[copy]),
          .s_cmd_job     (s_cmd_job),
          .s_cmd_half    (s_cmd_half),
          .s_cmd_mode    (s_cmd_mode),
          .s_cmd_nibble  (s_cmd_nibble),
          .s_cmd_row0    (s_cmd_row0),
          .s_cmd_final   (s_cmd_final),
          .s_cmd_span    (s_cmd_span),
          .s_cmd_offset  (s_cmd_offset),
          .s_cmd_rows_m1 (s_cmd_rows_m1),
          .s_cmd_lines_m1(s_cmd_lines_m1),
          .s_cmd_tail    (s_cmd_tail),
          .s_cmd_bytes   (s_cmd_bytes),
          .s_cmd_stride  (s_cmd_stride),
          .s_cmd_beats   (s_cmd_beats),
          .s_beat_valid  (s_beat_valid),
          .s_beat_ready  (beat_ready[copy]),
          .s_beat_data   (s_beat_data),
          .out_room      (out_room),
          .m_line_valid  (valid[copy]),
          .m_line_data   (data[copy]),
          .m_line_row    (row[copy]),
          .m_line_slice  (slice[copy]),
          .m_line_bytes  (bytes[copy]),
          .m_line_rowend (rowend[copy]),
          .m_line_last   (last[copy]),
          .m_line_job    (job[copy]),
          .m_line_half   (half[copy]),
          .m_line_mode   (mode[copy]),
          .idle          (idle[copy])
      );
    end else begin : g_mutant
      tmx_dma_rd_align_mutant #(
          .PAIRS(PAIRS)
      ) u_align (
          .clk           (clk),
          .rst_n         (rst_n),
          .flush         (flush),
          .stop_valid    (stop_valid),
          .stop_job      (stop_job),
          .oldest_job    (oldest_job),
          .s_cmd_valid   (s_cmd_valid),
          .s_cmd_ready   (cmd_ready[copy]),
          .s_cmd_job     (s_cmd_job),
          .s_cmd_half    (s_cmd_half),
          .s_cmd_mode    (s_cmd_mode),
          .s_cmd_nibble  (s_cmd_nibble),
          .s_cmd_row0    (s_cmd_row0),
          .s_cmd_final   (s_cmd_final),
          .s_cmd_span    (s_cmd_span),
          .s_cmd_offset  (s_cmd_offset),
          .s_cmd_rows_m1 (s_cmd_rows_m1),
          .s_cmd_lines_m1(s_cmd_lines_m1),
          .s_cmd_tail    (s_cmd_tail),
          .s_cmd_bytes   (s_cmd_bytes),
          .s_cmd_stride  (s_cmd_stride),
          .s_cmd_beats   (s_cmd_beats),
          .s_beat_valid  (s_beat_valid),
          .s_beat_ready  (beat_ready[copy]),
          .s_beat_data   (s_beat_data),
          .out_room      (out_room),
          .m_line_valid  (valid[copy]),
          .m_line_data   (data[copy]),
          .m_line_row    (row[copy]),
          .m_line_slice  (slice[copy]),
          .m_line_bytes  (bytes[copy]),
          .m_line_rowend (rowend[copy]),
          .m_line_last   (last[copy]),
          .m_line_job    (job[copy]),
          .m_line_half   (half[copy]),
          .m_line_mode   (mode[copy]),
          .idle          (idle[copy])
      );
    end
  end

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);

  // Outputs
  wire a_same = !valid[0][0] || ((data[0][255:0] == data[1][255:0]) && (row[0][7:0] == row[1][7:0]) &&
      (slice[0][6:0] == slice[1][6:0]) && (bytes[0][5:0] == bytes[1][5:0]) &&
      (rowend[0][0] == rowend[1][0]) && (last[0][0] == last[1][0]));
  wire b_same = !valid[0][1] || ((data[0][511:256] == data[1][511:256]) && (row[0][15:8] == row[1][15:8]) &&
      (slice[0][13:7] == slice[1][13:7]) && (bytes[0][11:6] == bytes[1][11:6]) &&
      (rowend[0][1] == rowend[1][1]) && (last[0][1] == last[1][1]));
  wire tags_same = (valid[0] == 2'b00) || ((job[0] == job[1]) && (half[0] == half[1]) && (mode[0] == mode[1]));

  a_handshakes :
  assert property (@(posedge clk) !started || !rst_n ||
                   ((cmd_ready[0] == cmd_ready[1]) && (beat_ready[0] == beat_ready[1]) &&
                    (valid[0] == valid[1]) && (idle[0] == idle[1])));

  a_lines :
  assert property (@(posedge clk) !started || !rst_n || (a_same && b_same && tags_same));

  // Same power-up state, then the same reset
`define ORIGINAL g_copy[0].g_original.u_align
`define MUTANT g_copy[1].g_mutant.u_align
  wire same_store = (`ORIGINAL.slot_reg[0] == `MUTANT.slot_reg[0]) &&
      (`ORIGINAL.slot_reg[1] == `MUTANT.slot_reg[1]) && (`ORIGINAL.slot_reg[2] == `MUTANT.slot_reg[2]) &&
      (`ORIGINAL.queue_reg[0] == `MUTANT.queue_reg[0]) && (`ORIGINAL.queue_reg[1] == `MUTANT.queue_reg[1]);
  wire same_regs = (`ORIGINAL.started_reg == `MUTANT.started_reg) &&
      (`ORIGINAL.slot_valid_reg == `MUTANT.slot_valid_reg) &&
      (`ORIGINAL.slot_last_reg == `MUTANT.slot_last_reg) && (`ORIGINAL.head_reg == `MUTANT.head_reg) &&
      (`ORIGINAL.row_reg == `MUTANT.row_reg) && (`ORIGINAL.start_reg == `MUTANT.start_reg) &&
      (`ORIGINAL.next1_reg == `MUTANT.next1_reg) && (`ORIGINAL.next2_reg == `MUTANT.next2_reg) &&
      (`ORIGINAL.fill_active_reg == `MUTANT.fill_active_reg) &&
      (`ORIGINAL.fill_sel_reg == `MUTANT.fill_sel_reg) && (`ORIGINAL.fill_left_reg == `MUTANT.fill_left_reg) &&
      (`ORIGINAL.fill_rows_reg == `MUTANT.fill_rows_reg) &&
      (`ORIGINAL.fill_offset_reg == `MUTANT.fill_offset_reg) &&
      (`ORIGINAL.queue_valid_reg == `MUTANT.queue_valid_reg);
  wire same_line = `ORIGINAL.line_reg == `MUTANT.line_reg;

  // A ring head of 3 reads past the three slots, which the solver leaves
  // free in each copy, so the power-up state excludes it as reset would.
  m_same_power_up :
  assume property (@(posedge clk) started ||
                   (same_store && same_regs && same_line && (`ORIGINAL.head_reg != 2'd3)));

  // Strengthening: every register but line_reg matches, and line_reg as well
  // once a command has started
  a_head_range :
  assert property (@(posedge clk) !started || (`ORIGINAL.head_reg != 2'd3));

  a_same_store :
  assert property (@(posedge clk) !started || same_store);

  a_same_regs :
  assert property (@(posedge clk) !started || same_regs);

  a_same_line :
  assert property (@(posedge clk) !started || !`ORIGINAL.started_reg || same_line);
`undef ORIGINAL
`undef MUTANT

endmodule
