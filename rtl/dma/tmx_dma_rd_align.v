// Read realigner for one stream. Beats of the stream arrive in address order
// and queue in a ring of three slots, and two byte shifters cut up to two
// 32-byte lines per cycle from the oldest two, in destination order (row r,
// slice l) and zero-filled past the end of each row. A command is read either
// as one span covering all of its rows or as one group of beats per row. A
// separate fill cursor walks the same groups, so the ring fills from the state
// at the start of the cycle, and the line decision only moves the ring head.
// Once the command's job is stopped, every beat is dropped unread.
module tmx_dma_rd_align #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128,
    parameter integer PAIRS  = 2
) (
    clk,
    rst_n,
    flush,
    stop_valid,
    stop_job,
    oldest_job,
    s_cmd_valid,
    s_cmd_ready,
    s_cmd_job,
    s_cmd_half,
    s_cmd_mode,
    s_cmd_nibble,
    s_cmd_row0,
    s_cmd_final,
    s_cmd_span,
    s_cmd_offset,
    s_cmd_rows_m1,
    s_cmd_lines_m1,
    s_cmd_tail,
    s_cmd_bytes,
    s_cmd_stride,
    s_cmd_beats,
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

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire stop_valid;
  input wire [JOB_W-1:0] stop_job;
  input wire [JOB_W-1:0] oldest_job;

  input wire s_cmd_valid;
  output wire s_cmd_ready;
  input wire [JOB_W-1:0] s_cmd_job;
  input wire s_cmd_half;
  input wire [2:0] s_cmd_mode;
  input wire s_cmd_nibble;
  input wire [7:0] s_cmd_row0;
  input wire s_cmd_final;
  input wire s_cmd_span;
  input wire [5:0] s_cmd_offset;
  input wire [7:0] s_cmd_rows_m1;
  input wire [6:0] s_cmd_lines_m1;
  input wire [5:0] s_cmd_tail;
  input wire [LBYTES_W-1:0] s_cmd_bytes;
  input wire [15:0] s_cmd_stride;
  input wire [15:0] s_cmd_beats;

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
  output wire [2:0] m_line_mode;
  output wire idle;

  localparam integer OFF_W = 16;
  localparam integer CNT_W = 16;
  localparam integer ROW_W = 8;
  localparam integer IDX_W = 7;
  localparam [OFF_W-1:0] LINE_STEP = 16'd32;
  localparam [OFF_W-1:0] BEAT_STEP = 16'd64;

  // Cursor steps
  localparam [2:0] START_HOLD = 3'd0;
  localparam [2:0] START_LINE = 3'd1;
  localparam [2:0] START_BEAT = 3'd2;
  localparam [2:0] START_NEXT1 = 3'd3;
  localparam [2:0] START_NEXT1_LINE = 3'd4;
  localparam [2:0] START_NEXT2 = 3'd5;
  localparam [1:0] NEXT_HOLD = 2'd0;
  localparam [1:0] NEXT_NEXT2 = 2'd1;
  localparam [1:0] NEXT_STRIDE = 2'd2;
  localparam [1:0] NEXT_STRIDE2 = 2'd3;

  reg started_reg;
  reg [AXI_DW-1:0] slot_reg[0:2];
  reg [2:0] slot_valid_reg;
  reg [2:0] slot_last_reg;  // last beat of its group
  reg [1:0] head_reg;
  reg [ROW_W-1:0] row_reg;
  reg [IDX_W-1:0] line_reg;
  reg [OFF_W-1:0] start_reg;
  reg [OFF_W-1:0] next1_reg;
  reg [OFF_W-1:0] next2_reg;
  reg fill_active_reg;
  reg [1:0] fill_sel_reg;  // queue entry the fill walks, 2 once both are walked
  reg [CNT_W-1:0] fill_left_reg;
  reg [ROW_W-1:0] fill_rows_reg;
  reg [5:0] fill_offset_reg;

  // Two started commands. The fill moves on to the second while lines of the
  // first are still being cut, and the cursor takes up the second in the
  // cycle the first ends, so a command boundary costs no read data cycle.
  localparam integer Q_BEATS = 0;
  localparam integer Q_STRIDE = Q_BEATS + 16;
  localparam integer Q_BYTES = Q_STRIDE + 16;
  localparam integer Q_TAIL = Q_BYTES + LBYTES_W;
  localparam integer Q_LINES = Q_TAIL + 6;
  localparam integer Q_ROWS = Q_LINES + 7;
  localparam integer Q_OFFSET = Q_ROWS + 8;
  localparam integer Q_SPAN = Q_OFFSET + 6;
  localparam integer Q_NIBBLE = Q_SPAN + 1;
  localparam integer Q_MODE = Q_NIBBLE + 1;
  localparam integer Q_ROW0 = Q_MODE + 3;
  localparam integer Q_ROWLAST = Q_ROW0 + 8;
  localparam integer Q_FINAL = Q_ROWLAST + 8;
  localparam integer Q_HALF = Q_FINAL + 1;
  localparam integer Q_JOB = Q_HALF + 1;
  localparam integer Q_W = Q_JOB + JOB_W;

  reg [Q_W-1:0] queue_reg[0:1];
  reg [1:0] queue_valid_reg;

  wire cmd_pop;
  wire [Q_W-1:0] entry0 = queue_reg[0];
  wire [Q_W-1:0] entry1 = queue_reg[1];
  wire cmd_valid = queue_valid_reg[0];
  wire [JOB_W-1:0] cmd_job = entry0[Q_JOB+:JOB_W];
  wire cmd_half = entry0[Q_HALF];
  wire [2:0] cmd_mode = entry0[Q_MODE+:3];
  wire cmd_nibble = entry0[Q_NIBBLE];
  wire [7:0] cmd_row0 = entry0[Q_ROW0+:8];
  wire [7:0] cmd_row_last = entry0[Q_ROWLAST+:8];
  wire cmd_final = entry0[Q_FINAL];
  wire cmd_span = entry0[Q_SPAN];
  wire [5:0] cmd_offset = entry0[Q_OFFSET+:6];
  wire [6:0] cmd_lines_m1 = entry0[Q_LINES+:7];
  wire [5:0] cmd_tail = entry0[Q_TAIL+:6];
  wire [15:0] cmd_stride = entry0[Q_STRIDE+:16];

  assign s_cmd_ready = !queue_valid_reg[1];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      queue_valid_reg <= 2'b00;
    end else begin
      queue_valid_reg <= {
        queue_valid_reg[1] && !cmd_pop, (queue_valid_reg[0] && !cmd_pop) || queue_valid_reg[1]
      };
      if (s_cmd_valid && s_cmd_ready) begin
        if (!queue_valid_reg[0] || (cmd_pop && !queue_valid_reg[1])) begin
          queue_valid_reg[0] <= 1'b1;
        end else begin
          queue_valid_reg[1] <= 1'b1;
        end
      end
    end
  end

  // Rows are numbered from the part's first row, and only the last part of
  // a load command marks its last line
  wire [7:0] push_row_last = s_cmd_row0 + s_cmd_rows_m1;
  wire [Q_W-1:0] push_entry = {
    s_cmd_job,
    s_cmd_half,
    s_cmd_final,
    push_row_last,
    s_cmd_row0,
    s_cmd_mode,
    s_cmd_nibble,
    s_cmd_span,
    s_cmd_offset,
    s_cmd_rows_m1,
    s_cmd_lines_m1,
    s_cmd_tail,
    s_cmd_bytes,
    s_cmd_stride,
    s_cmd_beats
  };

  // Queue payload needs no reset, the valid bits cover it
  always @(posedge clk) begin
    if (cmd_pop) begin
      queue_reg[0] <= entry1;
    end
    if (s_cmd_valid && s_cmd_ready) begin
      if (!queue_valid_reg[0] || (cmd_pop && !queue_valid_reg[1])) begin
        queue_reg[0] <= push_entry;
      end else begin
        queue_reg[1] <= push_entry;
      end
    end
  end

  // Stop check
  wire [JOB_W-1:0] cmd_age = cmd_job - oldest_job;
  wire [JOB_W-1:0] stop_age = stop_job - oldest_job;
  wire killed = cmd_valid && stop_valid && (cmd_age >= stop_age);
  wire run = started_reg && cmd_valid && !killed;
  wire begin_cmd = !started_reg && cmd_valid && !killed;

  wire [OFF_W-1:0] stride2 = {cmd_stride[OFF_W-2:0], 1'b0};

  // Ring slots seen as a two-beat window
  wire [1:0] head_plus1 = (head_reg == 2'd2) ? 2'd0 : head_reg + 2'd1;
  wire [1:0] head_plus2 = (head_reg == 2'd0) ? 2'd2 : head_reg - 2'd1;
  wire win0_valid = slot_valid_reg[head_reg];
  wire win1_valid = slot_valid_reg[head_plus1];
  wire [AXI_DW-1:0] win0 = slot_reg[head_reg];
  wire [AXI_DW-1:0] win1 = slot_reg[head_plus1];

  // Line A
  wire last_row = (row_reg == cmd_row_last);
  wire a_rowend = (line_reg == cmd_lines_m1);
  wire [5:0] a_bytes = a_rowend ? cmd_tail : 6'd32;
  wire [OFF_W-1:0] a_stop = start_reg + {10'd0, a_bytes};
  wire gap = (start_reg[OFF_W-1:6] != 10'd0);
  wire a_fit = win0_valid && !gap &&
      ((a_stop <= BEAT_STEP) || (win1_valid && (a_stop <= 2 * BEAT_STEP)));

  // Line B, the next slice of the row or the first slice of the next row
  wire b_inrow = !a_rowend;
  wire b_cross = cmd_span && a_rowend && !last_row;
  wire b_exists = b_inrow || b_cross;
  wire [IDX_W-1:0] line_plus1 = line_reg + 1'b1;
  wire [IDX_W-1:0] line_plus2 = line_reg + 7'd2;
  wire [ROW_W-1:0] row_plus1 = row_reg + 1'b1;
  wire [ROW_W-1:0] row_plus2 = row_reg + 8'd2;
  wire [OFF_W-1:0] b_start = b_inrow ? start_reg + LINE_STEP : next1_reg;
  wire b_rowend = b_inrow ? (line_plus1 == cmd_lines_m1) : (cmd_lines_m1 == 7'd0);
  wire [5:0] b_bytes = b_rowend ? cmd_tail : 6'd32;
  wire [OFF_W-1:0] b_stop = b_start + {10'd0, b_bytes};
  wire b_fit = (b_stop <= BEAT_STEP) || (win1_valid && (b_stop <= 2 * BEAT_STEP));

  wire emit_a = run && a_fit && out_room;
  wire emit_b = (PAIRS > 1) && emit_a && b_exists && b_fit;
  wire a_last = a_rowend && last_row;
  wire b_last = b_rowend && (b_inrow ? last_row : (row_plus1 == cmd_row_last));

  // Cursor after this cycle's lines
  reg [ROW_W-1:0] row_next;
  reg [IDX_W-1:0] line_next;
  reg [2:0] start_sel;
  reg [1:0] next1_sel;
  reg [1:0] next2_sel;
  reg new_row;
  reg cmd_done;

  always @* begin
    row_next  = row_reg;
    line_next = line_reg;
    start_sel = START_HOLD;
    next1_sel = NEXT_HOLD;
    next2_sel = NEXT_NEXT2;
    new_row   = 1'b0;
    cmd_done  = 1'b0;
    if (emit_a) begin
      if (emit_b && b_cross) begin
        if (cmd_lines_m1 != 7'd0) begin
          row_next  = row_plus1;
          line_next = 7'd1;
          start_sel = START_NEXT1_LINE;
          next1_sel = NEXT_NEXT2;
          next2_sel = NEXT_STRIDE;
        end else if (row_plus1 != cmd_row_last) begin
          row_next  = row_plus2;
          line_next = 7'd0;
          start_sel = START_NEXT2;
          next1_sel = NEXT_STRIDE;
          next2_sel = NEXT_STRIDE2;
        end else begin
          cmd_done = 1'b1;
        end
      end else if (emit_b ? !b_rowend : !a_rowend) begin
        line_next = emit_b ? line_plus2 : line_plus1;
        start_sel = emit_b ? START_BEAT : START_LINE;
      end else if (!last_row) begin
        row_next  = row_plus1;
        line_next = 7'd0;
        start_sel = START_NEXT1;
        next1_sel = NEXT_NEXT2;
        next2_sel = NEXT_STRIDE;
        new_row   = 1'b1;
      end else begin
        cmd_done = 1'b1;
      end
    end
  end

  // Cursor candidates and their values one beat on, computed in parallel so
  // that the line decision only drives multiplexers. The row starts share
  // one table, where next1 holds with code 0 and next2 with code 1.
  wire [OFF_W-1:0] start_cand[0:5];
  wire [OFF_W-1:0] next_cand[0:3];
  wire [OFF_W-1:0] start_shift[0:5];
  wire [OFF_W-1:0] next_shift[0:3];
  wire [5:0] start_far;

  assign start_cand[START_HOLD] = start_reg;
  assign start_cand[START_LINE] = start_reg + LINE_STEP;
  assign start_cand[START_BEAT] = start_reg + BEAT_STEP;
  assign start_cand[START_NEXT1] = cmd_span ? next1_reg : {10'd0, next1_reg[5:0]};
  assign start_cand[START_NEXT1_LINE] = next1_reg + LINE_STEP;
  assign start_cand[START_NEXT2] = next2_reg;
  assign next_cand[NEXT_HOLD] = next1_reg;
  assign next_cand[NEXT_NEXT2] = next2_reg;
  assign next_cand[NEXT_STRIDE] = next2_reg + cmd_stride;
  assign next_cand[NEXT_STRIDE2] = next2_reg + stride2;

  genvar c;
  generate
    for (c = 0; c < 6; c = c + 1) begin : g_start
      assign start_shift[c] = start_cand[c] - BEAT_STEP;
      assign start_far[c]   = (start_cand[c][OFF_W-1:6] != 10'd0);
    end
    for (c = 0; c < 4; c = c + 1) begin : g_next
      assign next_shift[c] = next_cand[c] - BEAT_STEP;
    end
  endgenerate

  // Ring bookkeeping. A new group starts at every row when rows are read
  // one by one, and at the command end otherwise. A finished row leaves with
  // all of its beats, up to the slot marked as its last.
  wire group_end = cmd_done || (new_row && !cmd_span);
  wire drop = !group_end && win0_valid && start_far[start_sel];
  wire shift_rows = drop && cmd_span;

  reg [2:0] group_slots;
  reg [1:0] group_head;
  always @* begin
    if (slot_last_reg[head_reg]) begin
      group_slots = 3'b001 << head_reg;
      group_head  = head_plus1;
    end else if (slot_last_reg[head_plus1]) begin
      group_slots = (3'b001 << head_reg) | (3'b001 << head_plus1);
      group_head  = head_plus2;
    end else begin
      group_slots = 3'b111;
      group_head  = head_reg;
    end
  end

  // Fill from the start-of-cycle ring, one beat at most
  wire [1:0] fill_count = {1'b0, slot_valid_reg[0]} + {1'b0, slot_valid_reg[1]} +
      {1'b0, slot_valid_reg[2]};
  wire [2:0] fill_sum = {1'b0, head_reg} + {1'b0, fill_count};
  wire [1:0] fill_slot = (fill_sum >= 3'd3) ? fill_sum[1:0] - 2'd3 : fill_sum[1:0];
  wire pull = !killed && fill_active_reg && s_beat_valid && (fill_count != 2'd3);
  wire fill_group_end = (fill_left_reg == {{(CNT_W - 1) {1'b0}}, 1'b1});

  // Command the fill walks, and the one after it
  wire [Q_W-1:0] fill_entry = fill_sel_reg[0] ? entry1 : entry0;
  wire fill_entry_valid = !fill_sel_reg[1] && queue_valid_reg[fill_sel_reg[0]];
  wire [5:0] fill_stride = fill_entry[Q_STRIDE+:6];
  wire [LBYTES_W-1:0] fill_bytes = fill_entry[Q_BYTES+:LBYTES_W];
  wire [5:0] fill_offset_next = fill_offset_reg + fill_stride;
  wire [12:0] fill_span = {7'd0, fill_offset_next} + {1'b0, fill_bytes};
  wire [6:0] fill_beats = fill_span[12:6] + {6'd0, fill_span[5:0] != 6'd0};
  wire fill_begin = !killed && !fill_active_reg && fill_entry_valid;
  wire fill_cmd_end = pull && fill_group_end && (fill_rows_reg == {ROW_W{1'b0}});
  wire fill_chain = fill_cmd_end && (fill_sel_reg == 2'd0) && queue_valid_reg[1];
  wire [Q_W-1:0] fill_load = fill_chain ? entry1 : fill_entry;

  assign s_beat_ready = killed ? s_beat_valid : pull;
  assign cmd_pop = run && cmd_done;

  // Beats of the first group of a command whose fill starts now
  wire [12:0] first_span = {7'd0, fill_load[Q_OFFSET+:6]} + {1'b0, fill_load[Q_BYTES+:LBYTES_W]};
  wire [6:0] first_beats = first_span[12:6] + {6'd0, first_span[5:0] != 6'd0};
  wire [CNT_W-1:0] load_left = fill_load[Q_SPAN] ? fill_load[Q_BEATS+:16] : {9'd0, first_beats};
  wire [ROW_W-1:0] load_rows = fill_load[Q_SPAN] ? {ROW_W{1'b0}} : fill_load[Q_ROWS+:8];

  // Cursor of the next command, taken up when the current one ends
  wire [5:0] chain_offset = entry1[Q_OFFSET+:6];
  wire [7:0] chain_row0 = entry1[Q_ROW0+:8];
  wire [OFF_W-1:0] chain_stride = entry1[Q_STRIDE+:16];
  wire [OFF_W-1:0] chain_stride2 = {chain_stride[OFF_W-2:0], 1'b0};

  // Ring after the lines of this cycle, before the fill
  reg [2:0] valid_next;
  reg [1:0] head_next;
  always @* begin
    valid_next = slot_valid_reg;
    head_next  = head_reg;
    if (run && group_end) begin
      valid_next = slot_valid_reg & ~group_slots;
      head_next  = group_head;
    end else if (run && drop) begin
      valid_next = slot_valid_reg & ~(3'b001 << head_reg);
      head_next  = head_plus1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      started_reg     <= 1'b0;
      slot_valid_reg  <= 3'b000;
      slot_last_reg   <= 3'b000;
      head_reg        <= 2'd0;
      row_reg         <= {ROW_W{1'b0}};
      line_reg        <= {IDX_W{1'b0}};
      start_reg       <= {OFF_W{1'b0}};
      next1_reg       <= {OFF_W{1'b0}};
      next2_reg       <= {OFF_W{1'b0}};
      fill_active_reg <= 1'b0;
      fill_sel_reg    <= 2'd0;
      fill_left_reg   <= {CNT_W{1'b0}};
      fill_rows_reg   <= {ROW_W{1'b0}};
      fill_offset_reg <= 6'd0;
    end else if (killed) begin
      slot_valid_reg  <= 3'b000;
      fill_active_reg <= 1'b0;
    end else begin
      // Line cursor
      if (begin_cmd) begin
        started_reg <= 1'b1;
        row_reg     <= cmd_row0;
        line_reg    <= {IDX_W{1'b0}};
        start_reg   <= {10'd0, cmd_offset};
        next1_reg   <= {10'd0, cmd_offset} + cmd_stride;
        next2_reg   <= {10'd0, cmd_offset} + stride2;
      end else if (run && cmd_done) begin
        started_reg <= queue_valid_reg[1];
        row_reg     <= chain_row0;
        line_reg    <= {IDX_W{1'b0}};
        start_reg   <= {10'd0, chain_offset};
        next1_reg   <= {10'd0, chain_offset} + chain_stride;
        next2_reg   <= {10'd0, chain_offset} + chain_stride2;
      end else if (run) begin
        row_reg   <= row_next;
        line_reg  <= line_next;
        start_reg <= drop ? start_shift[start_sel] : start_cand[start_sel];
        next1_reg <= shift_rows ? next_shift[next1_sel] : next_cand[next1_sel];
        next2_reg <= shift_rows ? next_shift[next2_sel] : next_cand[next2_sel];
      end

      // Ring
      slot_valid_reg <= valid_next | (pull ? (3'b001 << fill_slot) : 3'b000);
      head_reg       <= head_next;
      if (pull) begin
        slot_last_reg[fill_slot] <= fill_group_end;
      end

      // Fill cursor
      if (fill_begin || fill_chain) begin
        fill_active_reg <= 1'b1;
        fill_left_reg   <= load_left;
        fill_rows_reg   <= load_rows;
        fill_offset_reg <= fill_load[Q_OFFSET+:6];
      end else if (pull) begin
        if (!fill_group_end) begin
          fill_left_reg <= fill_left_reg - 1'b1;
        end else if (fill_rows_reg != {ROW_W{1'b0}}) begin
          fill_rows_reg   <= fill_rows_reg - 1'b1;
          fill_offset_reg <= fill_offset_next;
          fill_left_reg   <= {9'd0, fill_beats};
        end else begin
          fill_active_reg <= 1'b0;
        end
      end
      fill_sel_reg <= fill_sel_reg + {1'b0, fill_cmd_end} - {1'b0, cmd_pop};
    end
  end

  // Slot data needs no reset
  always @(posedge clk) begin
    if (pull) begin
      slot_reg[fill_slot] <= s_beat_data;
    end
  end

  // Line cutters
  tmx_dma_rd_shift #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_shift_a (
      .window({win1, win0}),
      .offset({1'b0, start_reg[5:0]}),
      .nbytes(a_bytes),
      .nibble(cmd_nibble && a_rowend),
      .line  (m_line_data[LINE_W-1:0])
  );

  generate
    if (PAIRS > 1) begin : g_pair
      tmx_dma_rd_shift #(
          .LANES (LANES),
          .SPM_KB(SPM_KB)
      ) u_shift_b (
          .window({win1, win0}),
          .offset(b_start[6:0]),
          .nbytes(b_bytes),
          .nibble(cmd_nibble && b_rowend),
          .line  (m_line_data[2*LINE_W-1:LINE_W])
      );
    end else begin : g_single
      assign m_line_data[2*LINE_W-1:LINE_W] = {LINE_W{1'b0}};
    end
  endgenerate

  assign m_line_valid  = {emit_b, emit_a};
  assign m_line_row    = {b_inrow ? row_reg : row_plus1, row_reg};
  assign m_line_slice  = {b_inrow ? line_plus1 : 7'd0, line_reg};
  assign m_line_bytes  = {b_bytes, a_bytes};
  assign m_line_rowend = {b_rowend, a_rowend};
  assign m_line_last   = {b_last, a_last} & {2{cmd_final}};
  assign m_line_job    = cmd_job;
  assign m_line_half   = cmd_half;
  assign m_line_mode   = cmd_mode;
  assign idle          = !queue_valid_reg[0];

endmodule
