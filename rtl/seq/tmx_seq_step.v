// Compute walker of the sequencer. It walks each loaded chunk in ti, k, tj
// order, with the slice half between k and tj for 16-bit formats, and issues
// one step per cycle when the half's semaphores, the block's parameters and a
// drain row slot allow it. In a prior C block the first update of an entry
// also waits until the accumulator reports that entry's C written. A sweep
// over tj that is shorter than the accumulator read-to-write distance is
// padded with idle cycles, so two updates of one entry are never closer than
// MIN_GAP cycles. A 2:4 sparse sweep reads two A lines per row, and we send
// the lower one as a pre-read in the cycle before its first step, when no
// other step reads the A banks.
module tmx_seq_step #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    flush,
    chunk_valid,
    chunk_half,
    chunk_job,
    chunk_fmt_a,
    chunk_fmt_b,
    chunk_acc,
    chunk_init,
    chunk_par,
    chunk_need_prm,
    chunk_wide,
    chunk_sparse,
    chunk_need_prior,
    chunk_ti_last,
    chunk_tj_last,
    chunk_k_last,
    chunk_k_short,
    chunk_spzhi,
    chunk_row_mask,
    chunk_col_mask,
    chunk_first,
    chunk_last,
    b_done,
    a_groups,
    prm_done,
    prior_done,
    s_pc_done,
    s_pc_entry,
    load_busy,
    record_hold,
    record_wait,
    s_drain_free,
    m_step_valid,
    m_step_half,
    m_step_aload,
    m_step_k,
    m_step_tag,
    m_pre_valid,
    m_pre_half,
    m_pre_ti,
    m_pre_line,
    release_valid,
    release_half,
    stall_load,
    stall_drain,
    chunk_held,
    drain_busy
);

  `include "tmx_defs.vh"

  localparam integer MIN_GAP = 8;
  localparam integer GAP_W = $clog2(MIN_GAP);
  localparam integer GROUP_W = SUB_W + 1;
  localparam integer GAP_LAST = MIN_GAP - 1;
  localparam [SUB_W-1:0] GAP_LIMIT = GAP_LAST[SUB_W-1:0];
  localparam integer DRAIN_ROWS = 4;
  localparam integer DRAIN_W = 2;
  localparam integer ENTRIES = SUB * SUB;

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire chunk_valid;
  input wire chunk_half;
  input wire [JOB_W-1:0] chunk_job;
  input wire [FMT_W-1:0] chunk_fmt_a;
  input wire [FMT_W-1:0] chunk_fmt_b;
  input wire [ACC_W-1:0] chunk_acc;
  input wire [1:0] chunk_init;
  input wire chunk_par;
  input wire chunk_need_prm;
  input wire chunk_wide;
  input wire chunk_sparse;
  input wire chunk_need_prior;
  input wire [SUB_W-1:0] chunk_ti_last;
  input wire [SUB_W-1:0] chunk_tj_last;
  input wire [SLICE_W-1:0] chunk_k_last;
  input wire chunk_k_short;
  input wire chunk_spzhi;
  input wire [LANES-1:0] chunk_row_mask;
  input wire [LANES-1:0] chunk_col_mask;
  input wire chunk_first;
  input wire chunk_last;

  input wire [1:0] b_done;
  input wire [2*GROUP_W-1:0] a_groups;
  input wire [1:0] prm_done;
  input wire [1:0] prior_done;
  input wire s_pc_done;
  input wire [ENTRY_W-1:0] s_pc_entry;
  input wire load_busy;
  input wire [1:0] record_hold;
  input wire record_wait;
  input wire [SUB-1:0] s_drain_free;

  output wire m_step_valid;
  output wire m_step_half;
  output wire m_step_aload;
  output wire [SLICE_W-1:0] m_step_k;
  output wire [TAG_W-1:0] m_step_tag;

  output wire m_pre_valid;
  output wire m_pre_half;
  output wire [SUB_W-1:0] m_pre_ti;
  output wire [SLICE_W-1:0] m_pre_line;

  output wire release_valid;
  output wire release_half;
  output wire stall_load;
  output wire stall_drain;
  output wire [1:0] chunk_held;
  output wire drain_busy;

  // Chunk descriptions, one per half
  reg [1:0] held_reg;
  reg [JOB_W-1:0] job_reg[0:1];
  reg [FMT_W-1:0] fmt_a_reg[0:1];
  reg [FMT_W-1:0] fmt_b_reg[0:1];
  reg [ACC_W-1:0] acc_reg[0:1];
  reg [1:0] init_reg[0:1];
  reg par_reg[0:1];
  reg need_prm_reg[0:1];
  reg wide_reg[0:1];
  reg sparse_reg[0:1];
  reg spzhi_reg[0:1];
  reg need_prior_reg[0:1];
  reg [SUB_W-1:0] ti_last_reg[0:1];
  reg [SUB_W-1:0] tj_last_reg[0:1];
  reg [SLICE_W-1:0] k_last_reg[0:1];
  reg k_short_reg[0:1];
  reg [LANES-1:0] row_mask_reg[0:1];
  reg [LANES-1:0] col_mask_reg[0:1];
  reg first_reg[0:1];
  reg last_reg[0:1];

  always @(posedge clk) begin
    if (chunk_valid) begin
      job_reg[chunk_half] <= chunk_job;
      fmt_a_reg[chunk_half] <= chunk_fmt_a;
      fmt_b_reg[chunk_half] <= chunk_fmt_b;
      acc_reg[chunk_half] <= chunk_acc;
      init_reg[chunk_half] <= chunk_init;
      par_reg[chunk_half] <= chunk_par;
      need_prm_reg[chunk_half] <= chunk_need_prm;
      wide_reg[chunk_half] <= chunk_wide;
      sparse_reg[chunk_half] <= chunk_sparse;
      spzhi_reg[chunk_half] <= chunk_spzhi;
      need_prior_reg[chunk_half] <= chunk_need_prior;
      ti_last_reg[chunk_half] <= chunk_ti_last;
      tj_last_reg[chunk_half] <= chunk_tj_last;
      k_last_reg[chunk_half] <= chunk_k_last;
      k_short_reg[chunk_half] <= chunk_k_short;
      row_mask_reg[chunk_half] <= chunk_row_mask;
      col_mask_reg[chunk_half] <= chunk_col_mask;
      first_reg[chunk_half] <= chunk_first;
      last_reg[chunk_half] <= chunk_last;
    end
  end

  // Walker position
  reg half_reg;
  reg [SUB_W-1:0] ti_reg;
  reg [SLICE_W-1:0] k_reg;
  reg khalf_reg;
  reg [SUB_W-1:0] tj_reg;
  reg [GAP_W-1:0] gap_reg;
  reg [DRAIN_ROWS-1:0] busy_reg;
  reg [DRAIN_W-1:0] drain_slot_reg;

  wire [SUB_W-1:0] cur_ti_last = ti_last_reg[half_reg];
  wire [SUB_W-1:0] cur_tj_last = tj_last_reg[half_reg];
  wire cur_par = par_reg[half_reg];

  wire active = held_reg[half_reg];
  wire ti_end = ti_reg == cur_ti_last;
  wire k_end = k_reg == k_last_reg[half_reg];
  wire tj_end = tj_reg == cur_tj_last;
  // A 16-bit chunk whose last slice holds 8 elements or fewer skips the
  // empty second half of that slice
  wire khalf_end = khalf_reg || !wide_reg[half_reg] || (k_end && k_short_reg[half_reg]);
  wire slice_end = k_end && khalf_end;
  wire chunk_end = ti_end && slice_end && tj_end;
  wire first_update = first_reg[half_reg] && (k_reg == {SLICE_W{1'b0}}) && !khalf_reg;
  wire last_update = last_reg[half_reg] && slice_end;

  // C written flags, one per entry. We clear them once the block's last line
  // of C is in. By then every report of the block has arrived, and no line
  // of the next block's C has, because its load waits for this cdone. First
  // updates that come later pass on prior_done.
  reg [ENTRIES-1:0] written_reg;
  reg [1:0] prior_seen_reg;

  wire prior_complete = (prior_done & ~prior_seen_reg) != 2'b00;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      written_reg <= {ENTRIES{1'b0}};
      prior_seen_reg <= 2'b00;
    end else begin
      prior_seen_reg <= prior_done;
      if (prior_complete) begin
        written_reg <= {ENTRIES{1'b0}};
      end else if (s_pc_done) begin
        written_reg[s_pc_entry] <= 1'b1;
      end
    end
  end

  // A first update waits for its own entry's C. The chunk's last step waits
  // for all of the block's C, so that a late cdone never marks the half done
  // for the chunk that takes it next.
  wire [ENTRY_W-1:0] cur_entry = {ti_reg, tj_reg};
  wire cur_prior_done = prior_done[half_reg];
  wire prior_first_ok = !first_update || written_reg[cur_entry] || cur_prior_done;
  wire prior_end_ok = !chunk_end || cur_prior_done;

  // Issue conditions
  wire [GROUP_W-1:0] groups = half_reg ? a_groups[GROUP_W+:GROUP_W] : a_groups[0+:GROUP_W];
  wire load_ok = b_done[half_reg] && (groups > {1'b0, ti_reg});
  wire prm_ok = !need_prm_reg[half_reg] || prm_done[cur_par];
  wire prior_ok = !need_prior_reg[half_reg] || (prior_first_ok && prior_end_ok);
  wire gap_ok = (tj_reg != {SUB_W{1'b0}}) || (gap_reg == {GAP_W{1'b0}});
  wire row_open = last_update && (tj_reg == {SUB_W{1'b0}});
  wire drain_ok = !row_open || !busy_reg[drain_slot_reg];
  wire inputs_ok = load_ok && prm_ok && prior_ok;
  wire pre_ok;
  wire issue = active && inputs_ok && pre_ok && gap_ok && drain_ok && !record_hold[half_reg];

  // A sweep of fewer than MIN_GAP steps is followed by MIN_GAP - steps idle cycles
  wire short_sweep = cur_tj_last < GAP_LIMIT;
  wire [GAP_W-1:0] gap_fill = short_sweep ? GAP_LIMIT[GAP_W-1:0] - cur_tj_last[GAP_W-1:0] :
      {GAP_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      held_reg <= 2'b00;
      half_reg <= 1'b0;
      ti_reg <= {SUB_W{1'b0}};
      k_reg <= {SLICE_W{1'b0}};
      khalf_reg <= 1'b0;
      tj_reg <= {SUB_W{1'b0}};
      gap_reg <= {GAP_W{1'b0}};
    end else begin
      if (chunk_valid) begin
        held_reg[chunk_half] <= 1'b1;
      end

      if (issue && tj_end) begin
        gap_reg <= gap_fill;
      end else if (gap_reg != {GAP_W{1'b0}}) begin
        gap_reg <= gap_reg - 1'b1;
      end

      if (issue) begin
        if (!tj_end) begin
          tj_reg <= tj_reg + 1'b1;
        end else begin
          tj_reg <= {SUB_W{1'b0}};
          khalf_reg <= !khalf_end;
          if (khalf_end) begin
            if (!k_end) begin
              k_reg <= k_reg + 1'b1;
            end else begin
              k_reg <= {SLICE_W{1'b0}};
              if (!ti_end) begin
                ti_reg <= ti_reg + 1'b1;
              end else begin
                ti_reg <= {SUB_W{1'b0}};
                held_reg[half_reg] <= 1'b0;
                half_reg <= !half_reg;
              end
            end
          end
        end
      end
    end
  end

  // Sparse pre-read. It goes out exactly one cycle ahead of the first step
  // of a sparse sweep, so it is sent only once that step is certain to issue
  // in the next cycle. Every issue condition, once met, stays met until the
  // step issues. Inside a chunk of wide sweeps the pre-read goes with the
  // last step of the sweep before and costs nothing. Elsewhere (the first
  // sweep of a chunk, after a wait) the walker sends it when the first step
  // could issue, which adds one idle cycle, and after a narrow sweep it sends
  // it in the last gap cycle.
  wire aload_here = tj_reg == {SUB_W{1'b0}};
  wire cur_sparse = sparse_reg[half_reg];
  wire [SUB_W-1:0] next_ti = k_end ? ti_reg + 1'b1 : ti_reg;
  wire [SSLICE_W-1:0] next_k = k_end ? {SSLICE_W{1'b0}} : k_reg[SSLICE_W-1:0] + 1'b1;
  wire [SLICE_W-1:0] next_k_full = {{(SLICE_W - SSLICE_W) {1'b0}}, next_k};
  wire next_first = first_reg[half_reg] && k_end;
  wire next_last = last_reg[half_reg] && (next_k_full == k_last_reg[half_reg]);
  wire [DRAIN_W-1:0] next_slot = drain_slot_reg + {{(DRAIN_W - 1) {1'b0}}, last_update};
  wire next_prior_ok = !need_prior_reg[half_reg] || !next_first || cur_prior_done;
  wire next_drain_ok = !next_last || !busy_reg[next_slot];
  wire next_ok = !(ti_end && k_end) && !short_sweep && (groups > {1'b0, next_ti}) && next_prior_ok &&
      next_drain_ok;
  wire gap_due = gap_reg <= {{(GAP_W - 1) {1'b0}}, 1'b1};

  // The C written flags are cleared when any prior C load completes, and the
  // proof cannot show that a flag survives until its first update issues.
  // A sparse first update of a prior C block therefore sends its pre-read
  // only once all of the block's C is in, which no later event takes back.
  wire pre_prior_ok = !need_prior_reg[half_reg] || !first_update || cur_prior_done;

  reg pre_valid_reg;
  reg [SUB_W-1:0] pre_ti_reg;
  reg [SSLICE_W-1:0] pre_k_reg;
  reg pre_half_reg;

  wire pre_ahead = issue && tj_end && !aload_here && cur_sparse && next_ok;
  wire pre_here = active && aload_here && cur_sparse && !pre_valid_reg && inputs_ok && gap_due &&
      drain_ok && !record_hold[half_reg] && pre_prior_ok;
  wire pre_issue = pre_ahead || pre_here;

  assign pre_ok = !(aload_here && cur_sparse) || pre_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pre_valid_reg <= 1'b0;
    end else begin
      pre_valid_reg <= pre_issue;
    end
  end

  always @(posedge clk) begin
    if (pre_issue) begin
      pre_half_reg <= half_reg;
      pre_ti_reg <= pre_ahead ? next_ti : ti_reg;
      pre_k_reg <= pre_ahead ? next_k : k_reg[SSLICE_W-1:0];
    end
  end

  assign m_pre_valid = pre_valid_reg;
  assign m_pre_half = pre_half_reg;
  assign m_pre_ti = pre_ti_reg;
  assign m_pre_line = {pre_k_reg, 1'b0};

  // Drain row slots, taken by the first final step of a sub-tile row
  wire [DRAIN_ROWS-1:0] busy_set = (issue && row_open) ?
      ({{(DRAIN_ROWS - 1) {1'b0}}, 1'b1} << drain_slot_reg) : {DRAIN_ROWS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      busy_reg <= {DRAIN_ROWS{1'b0}};
      drain_slot_reg <= {DRAIN_W{1'b0}};
    end else begin
      busy_reg <= (busy_reg & ~s_drain_free[DRAIN_ROWS-1:0]) | busy_set;
      if (issue && last_update && tj_end) begin
        drain_slot_reg <= drain_slot_reg + 1'b1;
      end
    end
  end

  wire unused_free = ^s_drain_free[SUB-1:DRAIN_ROWS];

  // Step tag
  reg [TAG_W-1:0] tag;

  always @(*) begin
    tag = {TAG_W{1'b0}};
    tag[T_ROWM+:LANES] = ti_end ? row_mask_reg[half_reg] : {LANES{1'b1}};
    tag[T_COLM+:LANES] = tj_end ? col_mask_reg[half_reg] : {LANES{1'b1}};
    tag[T_FMT_A+:FMT_W] = fmt_a_reg[half_reg];
    tag[T_FMT_B+:FMT_W] = fmt_b_reg[half_reg];
    tag[T_ACC+:ACC_W] = acc_reg[half_reg];
    tag[T_TJ+:SUB_W] = tj_reg;
    tag[T_TI+:SUB_W] = ti_reg;
    tag[T_INIT] = first_update;
    tag[T_INITSEL+:2] = init_reg[half_reg];
    tag[T_FINAL] = last_update;
    tag[T_ROWEND] = last_update && tj_end;
    tag[T_BLKEND] = last_update && tj_end && ti_end;
    tag[T_PAR] = cur_par;
    tag[T_KHALF] = khalf_reg;
    tag[T_SPARSE] = cur_sparse;
    tag[T_SPZHI] = cur_sparse && k_end && spzhi_reg[half_reg];
    tag[T_JOB+:JOB_W] = job_reg[half_reg];
  end

  // Step outputs
  reg step_valid_reg;
  reg step_half_reg;
  reg step_aload_reg;
  reg [SLICE_W-1:0] step_k_reg;
  reg [TAG_W-1:0] step_tag_reg;
  reg release_valid_reg;
  reg release_half_reg;
  reg stall_load_reg;
  reg stall_drain_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      step_valid_reg <= 1'b0;
      release_valid_reg <= 1'b0;
      release_half_reg <= 1'b0;
      stall_load_reg <= 1'b0;
      stall_drain_reg <= 1'b0;
    end else begin
      step_valid_reg <= issue;
      release_valid_reg <= issue && chunk_end;
      release_half_reg <= half_reg;
      // A load stall runs from the cycle after a step leaves, spacing gaps
      // included, to the cycle of the last report the next step waits for.
      // Waiting for a job's extension record is not a load stall, because
      // the job counts as reaching the sequencer when its record is taken.
      stall_load_reg <= !step_valid_reg &&
          (active ? (!inputs_ok && !(record_hold[half_reg] && record_wait)) :
           (load_busy && !record_wait));
      stall_drain_reg <= active && gap_ok && inputs_ok && !drain_ok;
    end
  end

  // Operands hold their last values between steps to save toggles
  always @(posedge clk) begin
    if (issue) begin
      step_half_reg <= half_reg;
      step_aload_reg <= aload_here;
      step_k_reg <= k_reg;
      step_tag_reg <= tag;
    end
  end

  assign m_step_valid = step_valid_reg;
  assign m_step_half = step_half_reg;
  assign m_step_aload = step_aload_reg;
  assign m_step_k = step_k_reg;
  assign m_step_tag = step_tag_reg;
  assign release_valid = release_valid_reg;
  assign release_half = release_half_reg;
  assign stall_load = stall_load_reg;
  assign stall_drain = stall_drain_reg;
  assign chunk_held = held_reg;
  assign drain_busy = busy_reg != {DRAIN_ROWS{1'b0}};

endmodule
