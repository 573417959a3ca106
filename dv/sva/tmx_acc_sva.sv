// Accumulator checks: update spacing, init/final bracketing, drain slots,
// the prior C handshake and the drain stream handshake.
module tmx_acc_sva (
    clk,
    rst_n,
    flush,
    s_gs_valid,
    s_gs_tag,
    s_pc_valid,
    s_pc_ready,
    pc_busy,
    pc_wen,
    valid_reg,
    read_1,
    read_2,
    entry_1,
    entry_2,
    write_ram,
    write_entry,
    hit_1_next,
    hit_2_next,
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
  localparam integer COUNT_W = $clog2(SEG + 1);
  localparam integer MIN_DISTANCE = 8;
  localparam integer DRAIN_ROWS = 4;

  input logic clk;
  input logic rst_n;
  input logic flush;
  input logic s_gs_valid;
  input logic [TAG_W-1:0] s_gs_tag;
  input logic s_pc_valid;
  input logic s_pc_ready;
  input logic pc_busy;
  input logic [2*((NLANE > 1) ? NLANE / 2 : 1)-1:0] pc_wen;
  input logic [10:1] valid_reg;
  input logic read_1;
  input logic read_2;
  input logic [ENTRY_W-1:0] entry_1;
  input logic [ENTRY_W-1:0] entry_2;
  input logic write_ram;
  input logic [ENTRY_W-1:0] write_entry;
  input logic hit_1_next;
  input logic hit_2_next;
  input logic [SUB-1:0] m_drain_free;
  input logic m_drn_valid;
  input logic m_drn_ready;
  input logic [SEG*32-1:0] m_drn_data;
  input logic [BLK_W-1:0] m_drn_col;
  input logic [COUNT_W-1:0] m_drn_count;
  input logic m_drn_rowend;
  input logic m_drn_blkend;
  input logic m_drn_par;

  wire [ENTRY_W-1:0] entry = {s_gs_tag[T_TI+:SUB_W], s_gs_tag[T_TJ+:SUB_W]};
  wire [SUB_W-1:0] tj = s_gs_tag[T_TJ+:SUB_W];
  wire init = s_gs_tag[T_INIT];
  wire final_ = s_gs_tag[T_FINAL];
  wire [LANES-1:0] rowm = s_gs_tag[T_ROWM+:LANES];
  wire [LANES-1:0] colm = s_gs_tag[T_COLM+:LANES];

  // Edges since the last reset edge, saturating at MIN_DISTANCE. A
  // $past(x, d) sees values from before a reset until d edges have passed,
  // and a reset of one edge leaves no disabled cycle to cover them.
  int unsigned run_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 0;
    end else if (run_reg < MIN_DISTANCE) begin
      run_reg <= run_reg + 1;
    end
  end

  // Spacing in cycles between an update that writes the entry back and a
  // later one that reads it
  genvar d;
  generate
    for (d = 1; d < MIN_DISTANCE; d = d + 1) begin : g_distance
      a_distance :
      assert property (@(posedge clk) disable iff (!rst_n || flush)
          (s_gs_valid && !init && run_reg >= d) |->
          !($past(
          s_gs_valid && !final_, d
      ) && $past(
          entry, d
      ) == entry))
      else $error("tmx_acc: entry %0d updated %0d cycles after its last update", entry, d);
    end
  endgenerate

  // Every entry is opened by an init update and closed by a final one
  logic [SUB*SUB-1:0] open_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      open_reg <= '0;
    end else if (s_gs_valid) begin
      open_reg[entry] <= !final_;
    end
  end

  a_open :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (s_gs_valid && !init) |-> open_reg[entry])
  else $error("tmx_acc: update of entry %0d without an init", entry);

  a_reinit :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (s_gs_valid && init) |-> !open_reg[entry])
  else $error("tmx_acc: init of entry %0d that was never finalized", entry);

  // Drain row slots. The first final step of a sub-tile row takes the next
  // slot in turn, which must have been released.
  logic [DRAIN_ROWS-1:0] busy_reg;
  logic [1:0] slot_reg;
  wire row_open = s_gs_valid && final_ && tj == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      busy_reg <= '0;
      slot_reg <= '0;
    end else begin
      busy_reg <= (busy_reg & ~m_drain_free[DRAIN_ROWS-1:0]) | (row_open ? (DRAIN_ROWS'(1) << slot_reg) : '0);
      if (s_gs_valid && s_gs_tag[T_ROWEND]) slot_reg <= slot_reg + 1'b1;
    end
  end

  a_final_busy :
  assert property (@(posedge clk) disable iff (!rst_n || flush) row_open |-> !busy_reg[slot_reg])
  else $error("tmx_acc: sub-tile row of finals opened into busy drain slot %0d", slot_reg);

  a_free_idle :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (m_drain_free & ~SUB'(busy_reg)) == '0)
  else $error("tmx_acc: release of a drain slot that holds nothing");

  // A row of finals starts at tj 0 and runs without gaps in tj
  logic [SUB_W-1:0] next_tj_reg;
  logic row_filling_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      row_filling_reg <= 1'b0;
      next_tj_reg <= '0;
    end else if (s_gs_valid && final_) begin
      row_filling_reg <= !s_gs_tag[T_ROWEND];
      next_tj_reg <= tj + 1'b1;
    end
  end

  a_final_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (s_gs_valid && final_) |-> (row_filling_reg ? tj == next_tj_reg : tj == '0))
  else $error("tmx_acc: final step of column %0d out of order", tj);

  // Step tags. Two-group steps (FP4 and sparse FP8) never accumulate in
  // INT32, because tmx_cmd rejects those pairs, and the second adder has no
  // INT32 path.
  wire [FMT_W-1:0] fmt_a = s_gs_tag[T_FMT_A+:FMT_W];
  wire [FMT_W-1:0] fmt_b = s_gs_tag[T_FMT_B+:FMT_W];
  wire sparse = s_gs_tag[T_SPARSE];
  wire two = fmt_a inside {FMT_FP4, FMT_MXFP4} || (sparse && fmt_a inside {FMT_E4M3, FMT_E5M2});

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_gs_valid |-> s_gs_tag[T_ACC+:ACC_W] inside {ACC_INT32, ACC_FP32, ACC_FP16} &&
      !(two && s_gs_tag[T_ACC+:ACC_W] == ACC_INT32) &&
      (!init || s_gs_tag[T_INITSEL+:2] inside {INIT_ZERO, INIT_BIAS, INIT_PRIOR}) &&
      rowm != '0 && ((rowm & (rowm + 1'b1)) == '0) &&
      colm != '0 && ((colm & (colm + 1'b1)) == '0) &&
      (!s_gs_tag[T_ROWEND] || final_) && (!s_gs_tag[T_BLKEND] || s_gs_tag[T_ROWEND]))
  else $error("tmx_acc: unsupported or inconsistent step tag %h", s_gs_tag);

  // Sparse steps are INT8 with INT32 accumulation or an FP8 pair with FP32 or
  // FP16 accumulation
  a_sparse_tag :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_gs_valid && sparse |->
      (fmt_a == FMT_INT8 && fmt_b == FMT_INT8 && s_gs_tag[T_ACC+:ACC_W] == ACC_INT32) ||
      (fmt_a inside {FMT_E4M3, FMT_E5M2} && fmt_b inside {FMT_E4M3, FMT_E5M2} &&
       s_gs_tag[T_ACC+:ACC_W] inside {ACC_FP32, ACC_FP16}))
  else $error("tmx_acc: sparse step with formats %0d x %0d and accumulation %0d", fmt_a, fmt_b,
              s_gs_tag[T_ACC+:ACC_W]);

  a_sparse_zero_high :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      s_gs_valid && s_gs_tag[T_SPZHI] |-> sparse)
  else $error("tmx_acc: upper-line zero mark on a dense step");

  // Forwarding hits at stages 1 and 2. The lanes register the early
  // compare, which must equal the compare of the stages themselves.
  wire hit_1 = valid_reg[1] && read_1 && write_ram && write_entry == entry_1;
  wire hit_2 = valid_reg[2] && read_2 && write_ram && write_entry == entry_2;

  a_hit_early :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      $past(rst_n) |-> hit_1 == $past(hit_1_next) && hit_2 == $past(hit_2_next))
  else $error("tmx_acc: early forwarding hits %b, stage hits %b",
              {$past(hit_1_next), $past(hit_2_next)}, {hit_1, hit_2});

  a_prior_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (s_pc_valid && !s_pc_ready) |=> s_pc_valid)
  else $error("tmx_acc: prior C line withdrawn before it was taken");

  // Drain stream
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_drn_valid |-> m_drn_count != '0 && m_drn_count <= COUNT_W'(SEG) &&
      m_drn_col[$clog2(
      SEG
  )-1:0] == '0 && (!m_drn_blkend || m_drn_rowend))
  else $error("tmx_acc: drain segment count %0d at column %0d", m_drn_count, m_drn_col);

  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (m_drn_valid && !m_drn_ready) |=> m_drn_valid &&
      $stable(
      {m_drn_data, m_drn_col, m_drn_count, m_drn_rowend, m_drn_blkend, m_drn_par}
  ))
  else $error("tmx_acc: drain segment changed while stalled");

  a_known_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({m_drn_valid, m_drain_free}))
  else $error("tmx_acc: unknown drain valid or slot release");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_drn_valid |-> !$isunknown(
      {m_drn_data, m_drn_col, m_drn_count, m_drn_rowend, m_drn_blkend, m_drn_par}
  ))
  else $error("tmx_acc: unknown value on a valid drain output");

endmodule

// Drain buffer slots: a complete row is never written again before it has
// been read, each complete row is read once in slot order, and a flush or
// reset empties the buffer.
module tmx_acc_drain_sva (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic wr_valid,
    input logic row_valid,
    input logic take,
    input logic head_pop,
    input logic read_valid_reg,
    input logic hold_valid_reg,
    input logic [3:0] complete_reg,
    input logic [1:0] write_slot_reg,
    input logic [1:0] read_slot_reg,
    input logic [3:0] m_drain_free,
    input logic m_drn_valid
);

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      wr_valid |-> !complete_reg[write_slot_reg])
  else $error("tmx_acc: final written into drain slot %0d before it was read", write_slot_reg);

  a_row_write :
  assert property (@(posedge clk) disable iff (!rst_n || flush) row_valid |-> wr_valid)
  else $error("tmx_acc: sub-tile row completed without its final write");

  a_read_complete :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      take |-> complete_reg[read_slot_reg])
  else $error("tmx_acc: drain slot %0d read before its row was complete", read_slot_reg);

  // Rows complete in slot order, so the complete slots are a run that starts
  // at the read slot and ends just before the write slot
  logic [2:0] complete_count;
  logic [7:0] run;

  always_comb begin
    complete_count = '0;
    for (int s = 0; s < 4; s++) complete_count += 3'(complete_reg[s]);
    run = {4'd0, 4'((5'd1 << complete_count) - 5'd1)} << read_slot_reg;
  end

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      complete_reg == (run[3:0] | run[7:4]) && 2'(write_slot_reg - read_slot_reg) == 2'(complete_count))
  else $error("tmx_acc: drain slots %b complete between read %0d and write %0d", complete_reg,
              read_slot_reg, write_slot_reg);

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      head_pop |=> m_drain_free == (4'(1) << $past(read_slot_reg)))
  else $error("tmx_acc: drain slot released other than once after its last read");

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !(read_valid_reg && hold_valid_reg))
  else $error("tmx_acc: drain segment read while another is held");

  a_flush_empty :
  assert property (@(posedge clk) (!rst_n || flush) |=> complete_reg == '0 && !m_drn_valid &&
      m_drain_free == '0 && write_slot_reg == '0 && read_slot_reg == '0)
  else $error("tmx_acc: drain buffer not empty after a flush or reset");

endmodule

bind tmx_acc tmx_acc_sva #(
    .LANES (LANES),
    .SPM_KB(SPM_KB)
) u_acc_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .s_gs_valid  (s_gs_valid),
    .s_gs_tag    (s_gs_tag),
    .s_pc_valid  (s_pc_valid),
    .s_pc_ready  (s_pc_ready),
    .pc_busy     (pc_busy),
    .pc_wen      (pc_wen),
    .valid_reg   (valid_reg),
    .read_1      (ctl_reg[1][C_READ]),
    .read_2      (ctl_reg[2][C_READ]),
    .entry_1     (ctl_reg[1][C_ENTRY+:ENTRY_W]),
    .entry_2     (ctl_reg[2][C_ENTRY+:ENTRY_W]),
    .write_ram   (write_ram),
    .write_entry (write_entry),
    .hit_1_next  (hit_1_next),
    .hit_2_next  (hit_2_next),
    .m_drain_free(m_drain_free),
    .m_drn_valid (m_drn_valid),
    .m_drn_ready (m_drn_ready),
    .m_drn_data  (m_drn_data),
    .m_drn_col   (m_drn_col),
    .m_drn_count (m_drn_count),
    .m_drn_rowend(m_drn_rowend),
    .m_drn_blkend(m_drn_blkend),
    .m_drn_par   (m_drn_par)
);

bind tmx_acc_drain tmx_acc_drain_sva u_drain_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .wr_valid      (wr_valid),
    .row_valid     (row_valid),
    .take          (take),
    .head_pop      (head_pop),
    .read_valid_reg(read_valid_reg),
    .hold_valid_reg(hold_valid_reg),
    .complete_reg  (complete_reg),
    .write_slot_reg(write_slot_reg),
    .read_slot_reg (read_slot_reg),
    .m_drain_free  (m_drain_free),
    .m_drn_valid   (m_drn_valid)
);
