// Accumulator and post-processor unit testbench
// Testbench arithmetic mixes int with bus widths on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_acc;

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  import tb_acc_pkg::*;
  import tmx_model_pkg::tmx_gs_t;

  localparam integer SEG = 2 * LANES;
  localparam integer COUNT_W = $clog2(SEG + 1);
  localparam integer MIN_DISTANCE = 8;
  localparam integer IDLE_LIMIT = 4000;  // cycles without any bench progress
  localparam integer ERROR_LIMIT = 20;
  localparam integer ACC_STAGES = 10;  // read to write, in cycles
  localparam integer CDONE_DELAY = 6;  // last prior C line to the first step
  localparam integer DRAIN_ROWS = 4;  // row slots of the drain buffer

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  logic flush;

  always #1 clk = ~clk;

  // Step and parameter inputs
  logic gs_valid;
  logic [TAG_W-1:0] gs_tag;
  logic [NLANE*GS_SLOTS*GS_W-1:0] gs_data;
  logic prm_valid;
  logic prm_par;
  logic [BLK_W-1:0] prm_col;
  logic [PARAM_W-1:0] prm_data;
  logic blk_valid;
  logic blk_par;
  logic [PJOB_W-1:0] blk_info;
  logic out_ready;
  logic pc_valid;
  logic [BLK_W-1:0] pc_row;
  logic [PC_LINE_W-1:0] pc_line;
  logic pc_c16;
  logic [LINE_W-1:0] pc_data;

  // Outputs
  wire [SUB-1:0] drain_free;
  wire drn_valid;
  wire drn_ready;
  wire post_drn_ready;
  logic drn_gate;
  wire [SEG*32-1:0] drn_data;
  wire [BLK_W-1:0] drn_col;
  wire [COUNT_W-1:0] drn_count;
  wire drn_rowend;
  wire drn_blkend;
  wire drn_par;
  wire out_valid;
  wire [AXI_DW-1:0] out_data;
  wire [6:0] out_bytes;
  wire out_last;
  wire prm_free_valid;
  wire prm_free_par;
  wire stall_store;
  wire pc_ready;
  wire pc_done;
  wire [ENTRY_W-1:0] pc_entry;
  wire sout_valid;
  wire [SOUT_W-1:0] sout_data;
  wire [SOUT_CNT_W-1:0] sout_count;

  tmx_acc #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_acc (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .sleep       (1'b0),
      .s_gs_valid  (gs_valid),
      .s_gs_tag    (gs_tag),
      .s_gs_data   (gs_data),
      .s_prm_valid (prm_valid),
      .s_prm_par   (prm_par),
      .s_prm_col   (prm_col),
      .s_prm_data  (prm_data),
      .s_pc_valid  (pc_valid),
      .s_pc_ready  (pc_ready),
      .s_pc_row    (pc_row),
      .s_pc_line   (pc_line),
      .s_pc_c16    (pc_c16),
      .s_pc_data   (pc_data),
      .m_pc_done   (pc_done),
      .m_pc_entry  (pc_entry),
      .m_drain_free(drain_free),
      .m_drn_valid (drn_valid),
      .m_drn_ready (drn_ready),
      .m_drn_data  (drn_data),
      .m_drn_col   (drn_col),
      .m_drn_count (drn_count),
      .m_drn_rowend(drn_rowend),
      .m_drn_blkend(drn_blkend),
      .m_drn_par   (drn_par)
  );

  tmx_post #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_post (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .sleep           (1'b0),
      .s_blk_valid     (blk_valid),
      .s_blk_par       (blk_par),
      .s_blk_info      (blk_info),
      .s_prm_valid     (prm_valid),
      .s_prm_par       (prm_par),
      .s_prm_col       (prm_col),
      .s_prm_data      (prm_data),
      .s_drn_valid     (drn_valid && drn_gate),
      .s_drn_ready     (post_drn_ready),
      .s_drn_data      (drn_data),
      .s_drn_col       (drn_col),
      .s_drn_count     (drn_count),
      .s_drn_rowend    (drn_rowend),
      .s_drn_blkend    (drn_blkend),
      .s_drn_par       (drn_par),
      .m_out_valid     (out_valid),
      .m_out_ready     (out_ready),
      .m_out_data      (out_data),
      .m_out_bytes     (out_bytes),
      .m_out_last      (out_last),
      .m_prm_free_valid(prm_free_valid),
      .m_prm_free_par  (prm_free_par),
      .m_sout_valid    (sout_valid),
      .m_sout_ready    (1'b1),
      .m_sout_data     (sout_data),
      .m_sout_count    (sout_count),
      .stall_store     (stall_store)
  );

  // Test state
  string test_name;
  int n_blocks;
  int ready_pct;
  longint cycle;
  longint max_cycles;
  longint last_progress;
  int errors;
  int seg_checks;
  int beat_checks;
  int free_checks;
  int bypass_cases;
  int bypass_hits;
  int queue_meets;
  int stall_cycles;
  bit float_test;
  int gen_count[GEN_KINDS];
  int mode_steps[3];
  int two_steps[3];
  int kind_steps[3][STEP_KINDS];
  int kind_changes[STEP_KINDS][STEP_KINDS];
  int last_kind[SUB*SUB];
  int hold_checks;
  logic [NLANE-1:0] two_hist[16];
  int init_count[3][3];
  int hit_count[3][3];
  int prior_lines[3];
  int toggle_checks;
  int seen[SEEN_KINDS];
  longint last_rowend_cycle;
  int last_rowend_block;
  int queue_waits;
  int flush_on_release;
  int reset_on_release;
  bit interrupting;
  bit steps_done;
  int block_started;
  longint last_step_cycle;
  bit pc_taken;
  bit pc_written[SUB*SUB];
  bit prior_loaded;
  int overlap_blocks;
  int early_inits;
  logic [NLANE-1:0] active_hist[16];
  int mode_hist[16];
  bit abort_traffic;
  bit verbose;
  bit resume_pending;
  int resumes;
  longint resume_cycle;

  block_t blocks[$];
  bit params_ready[];
  bit parity_free[2];
  bit [DRAIN_ROWS-1:0] slot_busy;
  int drain_slot;
  int full_waits;
  longint last_issue[SUB*SUB];
  bit last_was_final[SUB*SUB];
  int unsigned model[];

  seg_item exp_seg[$];
  beat_item exp_beat[$];
  bit exp_free[$];

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // Block shapes for each test
  function automatic block_t make_block(int index);
    block_t b = new(index, BLK);
    b.chunk_slices = SLICES;
    b.rows = $urandom_range(1, BLK);
    b.cols = $urandom_range(1, BLK);
    b.slices = $urandom_range(1, 3 * SLICES);
    b.init = ($urandom_range(0, 1) != 0) ? INIT_BIAS : INIT_ZERO;
    b.acc = ACC_MODE_INT32;
    if (float_test) begin
      b.acc  = $urandom_range(0, 2);
      b.init = $urandom_range(0, 2);
    end
    b.fmt_d = ($urandom_range(0, 1) != 0) ? OUT_INT8 : OUT_INT32;
    b.act = $urandom_range(0, 2);
    b.two = ($urandom_range(0, 4) == 0);
    b.clamp_lo = byte'($urandom_range(0, 255));
    b.clamp_hi = byte'($urandom_range(0, 255));
    if ($urandom_range(0, 3) != 0 && b.clamp_lo > b.clamp_hi) begin
      byte t = b.clamp_lo;
      b.clamp_lo = b.clamp_hi;
      b.clamp_hi = t;
    end
    b.bubble_pct = $urandom_range(0, 3) * 5;
    b.in_range   = ($urandom_range(0, 3) == 0);
    case (test_name)
      "full": begin
        b.rows = BLK;
        b.cols = BLK;
        b.slices = 2 * SLICES;
        b.init = (index >= 2) ? INIT_BIAS : INIT_ZERO;
        b.fmt_d = (index >= 3) ? OUT_INT8 : OUT_INT32;
        b.two = 1'b0;
        b.bubble_pct = 0;
      end
      "reset", "mixed_reset": begin
        // Blocks before the reset and the flush end with a one-row sub-tile
        // row one segment wide, so that its only segment releases a row slot
        // from an idle drain
        if (index < 2 * (n_blocks / 3)) begin
          b.rows = LANES * $urandom_range(0, SUB - 1) + 1;
          b.cols = $urandom_range(1, SEG);
        end
        // Blocks that need no parameters put a step in the first cycle after
        // each reset or flush
        if (index == n_blocks / 3 || index == 2 * (n_blocks / 3)) begin
          b.init = INIT_ZERO;
          b.fmt_d = OUT_INT32;
          b.bubble_pct = 0;
        end
      end
      "queue": begin
        // Wide and narrow single-pass blocks in turn, so that rows complete
        // while the previous row is still being drained
        b.slices = $urandom_range(1, 2);
        b.cols = index[0] ? $urandom_range(1, 2 * LANES) : $urandom_range(BLK - 2 * LANES, BLK);
        b.rows = $urandom_range(1, LANES);
        // Idle steps in the narrow blocks move their row completion across
        // the drain of the wide row in front
        b.bubble_pct = index[0] ? $urandom_range(0, 8) * 5 : 0;
        if (!index[0]) b.fmt_d = OUT_INT32;
      end
      "narrow": begin
        b.cols = $urandom_range(1, 8 * LANES);
        b.slices = $urandom_range(2, 2 * SLICES);
        b.bubble_pct = 0;
      end
      "mixed_narrow": begin
        // Updates of an entry 8 to 10 cycles apart reach every forwarding
        // point, in every accumulation mode
        b.cols = $urandom_range(1, 8 * LANES);
        b.slices = $urandom_range(2, 6);
        b.acc = index % 3;
        b.two = (b.acc != ACC_MODE_INT32) && index[2];
        b.bubble_pct = 20;
      end
      "edges": begin
        // One update per entry, from a prior C aimed at the edge cases
        b.rows = BLK;
        b.cols = BLK;
        b.slices = 1;
        b.init = INIT_PRIOR;
        b.acc = (index % 4 < 2) ? ACC_MODE_FP32 : ACC_MODE_FP16;
        b.two = index[0];
        b.bubble_pct = 0;
      end
      "modes": begin
        // Short blocks back to back, each in another mode and start value
        b.slices = $urandom_range(1, 3);
        b.acc = index % 3;
        b.init = (index / 3) % 3;
        b.two = (b.acc != ACC_MODE_INT32) && $urandom_range(0, 1);
        b.bubble_pct = 0;
      end
      "sparse": begin
        // Dense, FP4 and sparse steps picked anew for every update
        b.mix = 1'b1;
        b.slices = $urandom_range(1, 2 * SLICES);
      end
      "sparse_narrow": begin
        // As mixed_narrow, with the step kind picked anew for every update
        b.mix = 1'b1;
        b.cols = $urandom_range(1, 8 * LANES);
        b.slices = $urandom_range(2, 6);
        b.acc = index % 3;
        b.init = (index / 3) % 3;
        b.bubble_pct = 20;
      end
      default: begin
      end
    endcase
    if (b.acc != ACC_MODE_INT32) b.fmt_d = OUT_INT32;
    // Jobs never accumulate FP4 in INT32, and the second adder has no INT32 path
    if (b.acc == ACC_MODE_INT32) b.two = 1'b0;
    b.fill_params();
    foreach (b.prior[n]) b.prior[n] = random_prior(b.acc);
    return b;
  endfunction

  function automatic bit needs_params(block_t b);
    return b.init == INIT_BIAS || b.fmt_d != OUT_INT32;
  endfunction

  // Floating-point group sums: every kind in turn, with ties and
  // cancellation more often than the rest
  function automatic tmx_gs_t next_gs(block_t b, int unsigned value);
    int kind;
    case ($urandom_range(
        0, 19
    ))
      0: kind = GEN_ZERO;
      1: kind = GEN_SPECIAL;
      2, 3, 4, 5: kind = GEN_TIE;
      6, 7, 8: kind = GEN_CANCEL;
      9: kind = GEN_OVERFLOW;
      10, 11: kind = GEN_SUBNORMAL;
      12: kind = GEN_EXTREME;
      13: kind = GEN_WIDE;
      default: kind = GEN_RANDOM;
    endcase
    // Specials stay rare so that most accumulators stay finite
    if (kind == GEN_SPECIAL && $urandom_range(0, 3) != 0) kind = GEN_RANDOM;
    gen_count[kind]++;
    return make_gs(b.acc, value, kind);
  endfunction

  function automatic tmx_gs_t int_gs(block_t b);
    tmx_gs_t g;
    int unsigned v = random_sum(b.in_range);
    g.spc  = GS_FINITE;
    g.mant = longint'(int'(v));
    g.exp  = 0;
    return g;
  endfunction

  // Expected stream of one finished sub-tile row
  function automatic void expect_row(block_t b, int ti);
    int rows_here = (b.rows - ti * LANES < LANES) ? b.rows - ti * LANES : LANES;
    int segs = (b.cols + SEG - 1) / SEG;
    for (int i = 0; i < rows_here; i++) begin
      int r = ti * LANES + i;
      byte unsigned row_bytes[$];
      for (int s = 0; s < segs; s++) begin
        seg_item item = new();
        item.col = s * SEG;
        item.count = (b.cols - s * SEG < SEG) ? b.cols - s * SEG : SEG;
        item.rowend = (s == segs - 1);
        item.blkend = item.rowend && (i == rows_here - 1) && (ti == b.sub_rows(LANES) - 1);
        item.par = b.par;
        for (int e = 0; e < item.count; e++) begin
          item.data.push_back(model[r*BLK+item.col+e]);
        end
        exp_seg.push_back(item);
      end
      for (int c = 0; c < b.cols; c++) begin
        int unsigned v = model[r*BLK+c];
        if (b.fmt_d == OUT_INT8) begin
          row_bytes.push_back(
              byte'(requant(int'(v), int'(b.mult[c]), b.shift[c], b.act, b.clamp_lo, b.clamp_hi)));
        end else begin
          for (int n = 0; n < 4; n++) row_bytes.push_back(v[8*n+:8]);
        end
      end
      while (row_bytes.size() > 0) begin
        beat_item beat = new();
        while (row_bytes.size() > 0 && beat.data.size() < 64)
        beat.data.push_back(row_bytes.pop_front());
        beat.bytes = beat.data.size();
        beat.last  = (row_bytes.size() == 0);
        exp_beat.push_back(beat);
      end
    end
    if (ti == b.sub_rows(LANES) - 1) exp_free.push_back(b.par);
  endfunction

  function automatic int next_kind(block_t b);
    if (b.acc == ACC_MODE_INT32) return $urandom_range(0, 1) ? STEP_SPARSE : STEP_DENSE;
    return $urandom_range(0, STEP_KINDS - 1);
  endfunction

  function automatic logic [FMT_W-1:0] random_fp8();
    return $urandom_range(0, 1) ? FMT_E5M2 : FMT_E4M3;
  endfunction

  // Formats of a mixed block's step. A sparse step may also carry the mark
  // of an upper A line past K, which the accumulator ignores.
  function automatic void set_formats(ref logic [TAG_W-1:0] tag, input block_t b, input int kind);
    bit int_mode = (b.acc == ACC_MODE_INT32);
    case (kind)
      STEP_FP4: begin
        tag[T_FMT_A+:FMT_W] = $urandom_range(0, 1) ? FMT_MXFP4 : FMT_FP4;
        tag[T_FMT_B+:FMT_W] = tag[T_FMT_A+:FMT_W];
      end
      default: begin
        tag[T_FMT_A+:FMT_W] = int_mode ? FMT_INT8 : random_fp8();
        tag[T_FMT_B+:FMT_W] = int_mode ? FMT_INT8 : random_fp8();
      end
    endcase
    tag[T_SPARSE] = (kind == STEP_SPARSE);
    tag[T_SPZHI]  = (kind == STEP_SPARSE) && ($urandom_range(0, 3) == 0);
  endfunction

  // Drivers run on the falling edge
  task automatic idle_cycle();
    gs_valid = 1'b0;
    @(negedge clk);
  endtask

  task automatic issue_step(block_t b, int ti, int tj, bit init, bit final_);
    logic [TAG_W-1:0] tag;
    logic [NLANE*GS_SLOTS*GS_W-1:0] data;
    int rows_here = (b.rows - ti * LANES < LANES) ? b.rows - ti * LANES : LANES;
    int cols_here = (b.cols - tj * LANES < LANES) ? b.cols - tj * LANES : LANES;
    int entry = ti * SUB + tj;
    int kind = b.two ? STEP_FP4 : STEP_DENSE;
    bit two;

    if (b.mix) kind = next_kind(b);
    two = (kind == STEP_FP4) || (kind == STEP_SPARSE && b.acc != ACC_MODE_INT32);

    tag = '0;
    for (int i = 0; i < LANES; i++) tag[T_ROWM+i] = (i < rows_here);
    for (int j = 0; j < LANES; j++) tag[T_COLM+j] = (j < cols_here);
    tag[T_FMT_A+:FMT_W] = b.two ? FMT_FP4 : FMT_INT8;
    tag[T_FMT_B+:FMT_W] = b.two ? FMT_FP4 : FMT_INT8;
    if (b.mix) set_formats(tag, b, kind);
    tag[T_ACC+:ACC_W] = b.acc[ACC_W-1:0];
    tag[T_TJ+:SUB_W] = tj[SUB_W-1:0];
    tag[T_TI+:SUB_W] = ti[SUB_W-1:0];
    tag[T_INIT] = init;
    tag[T_INITSEL+:2] = b.init[1:0];
    tag[T_FINAL] = final_;
    tag[T_ROWEND] = final_ && (tj == b.sub_cols(LANES) - 1);
    tag[T_BLKEND] = tag[T_ROWEND] && (ti == b.sub_rows(LANES) - 1);
    tag[T_PAR] = b.par;
    tag[T_JOB+:JOB_W] = b.index[JOB_W-1:0];

    // Lanes outside the masks and unused slots carry noise
    for (int n = 0; n < $bits(data); n += 32) begin
      int unsigned noise = $urandom();
      for (int m = 0; m < 32 && n + m < $bits(data); m++) data[n+m] = noise[m];
    end
    for (int i = 0; i < rows_here; i++) begin
      for (int j = 0; j < cols_here; j++) begin
        int l = i * LANES + j;
        int idx = (ti * LANES + i) * BLK + tj * LANES + j;
        tmx_gs_t g;
        if (init) begin
          int unsigned source = (b.init == INIT_BIAS) ? b.bias[tj*LANES+j] : b.prior[idx];
          model[idx] = tmx_model_pkg::tmx_acc_start(b.acc, b.init, source);
          init_count[b.acc][b.init]++;
        end
        g = (b.acc == ACC_MODE_INT32) ? int_gs(b) : next_gs(b, model[idx]);
        data[(l*GS_SLOTS)*GS_W+:GS_W] = tmx_model_pkg::tmx_gs_pack(g);
        model[idx] = add_and_note(b.acc, model[idx], g);
        if (two) begin
          g = (b.acc == ACC_MODE_INT32) ? int_gs(b) : next_gs(b, model[idx]);
          data[(l*GS_SLOTS+1)*GS_W+:GS_W] = tmx_model_pkg::tmx_gs_pack(g);
          model[idx] = add_and_note(b.acc, model[idx], g);
        end
      end
    end

    if (!init && last_issue[entry] == cycle - MIN_DISTANCE && !last_was_final[entry])
      bypass_cases++;
    last_issue[entry] = cycle;
    last_step_cycle   = cycle;
    mode_steps[b.acc]++;
    if (two) two_steps[b.acc]++;
    kind_steps[b.acc][kind]++;
    if (!init && last_kind[entry] != kind) kind_changes[last_kind[entry]][kind]++;
    last_kind[entry] = kind;
    last_was_final[entry] = final_;
    if (tag[T_ROWEND]) begin
      last_rowend_cycle = cycle;
      last_rowend_block = b.index;
    end
    if (final_ && tj == 0) slot_busy[drain_slot] = 1'b1;
    if (tag[T_ROWEND]) drain_slot = (drain_slot + 1) % DRAIN_ROWS;
    if (resume_pending) begin
      resume_pending = 1'b0;
      resumes++;
      if (cycle != resume_cycle) fail("first step did not follow the reset at once");
    end

    if (verbose)
      $display(
          "cycle %0d: block %0d step ti %0d tj %0d init %0d final %0d",
          cycle,
          b.index,
          ti,
          tj,
          init,
          final_
      );
    gs_valid = 1'b1;
    gs_tag   = tag;
    gs_data  = data;
    @(negedge clk);
    gs_valid = 1'b0;
    if (tag[T_ROWEND] && !abort_traffic) expect_row(b, ti);
  endtask

  // Prior C of a block, sent after the earlier blocks' steps, one line of
  // eight 32-bit or sixteen FP16 values at a time. It may run beside the
  // block's own steps, so it waits on the clock and leaves gs_valid alone.
  task automatic load_prior(block_t b);
    int per_line = (b.acc == ACC_MODE_FP16) ? 16 : 8;
    int lines = (b.cols + per_line - 1) / per_line;
    int gap = $urandom_range(0, PRIOR_GAP);
    while (cycle - last_step_cycle < gap && !abort_traffic) @(negedge clk);
    for (int r = 0; r < b.rows && !abort_traffic; r++) begin
      for (int l = 0; l < lines && !abort_traffic; l++) begin
        logic [LINE_W-1:0] line;
        for (int v = 0; v < per_line; v++) begin
          int c = l * per_line + v;
          int unsigned value = (c < b.cols) ? b.prior[r*BLK+c] : $urandom();
          if (per_line == 16) line[16*v+:16] = value[15:0];
          else line[32*v+:32] = value;
        end
        pc_valid = 1'b1;
        pc_row   = r[BLK_W-1:0];
        pc_line  = l[PC_LINE_W-1:0];
        pc_c16   = (per_line == 16);
        pc_data  = line;
        pc_taken = 1'b0;
        @(negedge clk);
        while (!pc_taken && !abort_traffic) @(negedge clk);
        // On an interruption the line stays offered until the reset or flush
        if (abort_traffic) begin
          prior_loaded = 1'b1;
          return;
        end
        pc_valid = 1'b0;
        prior_lines[b.acc]++;
        while ($urandom_range(0, 3) == 0 && !abort_traffic) @(negedge clk);
      end
    end
    repeat (CDONE_DELAY) if (!abort_traffic) @(negedge clk);
    prior_loaded = 1'b1;
  endtask

  // Expected value of one update, with a note of the situation it covers
  function automatic int unsigned add_and_note(int acc, int unsigned value, tmx_gs_t g);
    int unsigned result = tmx_model_pkg::tmx_acc_add(acc, value, g);
    bit sign_in;
    bit sign_out;
    int class_in;
    int class_out;
    bit zero_sum = (g.spc == GS_FINITE) && (g.mant == 0);
    if (acc == ACC_MODE_INT32) return result;
    class_in  = fp_class(acc, value, sign_in);
    class_out = fp_class(acc, result, sign_out);
    if (zero_sum && class_in == 0 && sign_in) seen[SEEN_ZERO_ON_NEG_ZERO]++;
    if (zero_sum && class_in == 4) seen[SEEN_ZERO_ON_NAN]++;
    if (zero_sum && class_in == 3) seen[SEEN_ZERO_ON_INF]++;
    if (g.spc == GS_FINITE && class_in <= 2 && class_out == 3) seen[SEEN_OVERFLOW]++;
    if (!zero_sum && class_out == 1) seen[SEEN_SUBNORMAL]++;
    if (!zero_sum && class_out == 0 && sign_out) seen[SEEN_SIGNED_ZERO]++;
    if (!zero_sum && class_in == 2 && class_out == 0 && !sign_out) seen[SEEN_CANCEL]++;
    if (class_in == 3 && g.spc != GS_FINITE && class_out == 4) seen[SEEN_NAN_FROM_INF]++;
    if (!zero_sum && class_in == 1 && class_out == 2) seen[SEEN_UNDERFLOW_LIFT]++;
    return result;
  endfunction

  // Walk of one block: chunks, sub-tile rows, slices, sub-tile columns
  task automatic run_block(block_t b);
    int chunks = b.chunks();
    int index = b.index;
    bit overlap;
    block_started = index;
    wait (params_ready[index] || abort_traffic);
    // Half of the prior C blocks start while their C is still arriving, as
    // the sequencer does, with each first update waiting for its entry
    overlap = (b.init == INIT_PRIOR) && ($urandom_range(0, 1) != 0);
    if (b.init == INIT_PRIOR && !abort_traffic) begin
      prior_loaded = 1'b0;
      foreach (pc_written[e]) pc_written[e] = 1'b0;
      if (overlap) begin
        overlap_blocks++;
        fork
          load_prior(b);
        join_none
      end else begin
        load_prior(b);
      end
    end
    for (int c = 0; c < chunks; c++) begin
      int chunk_len = (c == chunks - 1) ? b.slices - c * b.chunk_slices : b.chunk_slices;
      for (int ti = 0; ti < b.sub_rows(LANES); ti++) begin
        for (int k = 0; k < chunk_len; k++) begin
          for (int tj = 0; tj < b.sub_cols(LANES); tj++) begin
            bit init = (c == 0 && k == 0);
            bit final_ = (c == chunks - 1 && k == chunk_len - 1);
            int entry = ti * SUB + tj;
            if (abort_traffic) return;
            if (init && overlap) begin
              while (!pc_written[entry] && !prior_loaded && !abort_traffic) idle_cycle();
              if (!prior_loaded) early_inits++;
            end
            while (!init && cycle - last_issue[entry] < MIN_DISTANCE && !abort_traffic)
            idle_cycle();
            // The first final step of a sub-tile row waits for a free row slot
            if (final_ && tj == 0 && slot_busy[drain_slot] && !abort_traffic) begin
              full_waits++;
              while (slot_busy[drain_slot] && !abort_traffic) idle_cycle();
            end
            while ($urandom_range(0, 99) < b.bubble_pct && !abort_traffic) idle_cycle();
            if (abort_traffic) return;
            issue_step(b, ti, tj, init, final_);
          end
        end
      end
    end
    while (overlap && !prior_loaded && !abort_traffic) idle_cycle();
  endtask

  task automatic drive_steps(int first, int last);
    steps_done = 1'b0;
    for (int n = first; n <= last && !abort_traffic; n++) run_block(blocks[n]);
    steps_done = 1'b1;
    if (verbose) $display("cycle %0d: steps of blocks %0d to %0d done", cycle, first, last);
  endtask

  // Parameters and block information, one parity ahead at most
  task automatic load_params(int first, int last);
    for (int n = first; n <= last && !abort_traffic; n++) begin
      block_t b = blocks[n];
      while (!parity_free[b.par] && !abort_traffic) @(negedge clk);
      if (abort_traffic) return;
      parity_free[b.par] = 1'b0;
      if (needs_params(b)) begin
        for (int c = 0; c < b.cols && !abort_traffic; c++) begin
          logic [PARAM_W-1:0] record = '0;
          record[P_BIAS+:32] = b.bias[c];
          record[P_SCALE+:32] = $urandom();
          record[P_MULT+:32] = b.mult[c];
          record[P_SHIFT+:6] = b.shift[c][5:0];
          prm_valid = 1'b1;
          prm_par = b.par;
          prm_col = c[BLK_W-1:0];
          prm_data = record;
          @(negedge clk);
          prm_valid = 1'b0;
          while ($urandom_range(0, 3) == 0 && !abort_traffic) @(negedge clk);
        end
      end
      blk_valid = 1'b1;
      blk_par = b.par;
      blk_info = '0;
      blk_info[PJ_FMT_D+:FMT_W] = b.fmt_d[FMT_W-1:0];
      blk_info[PJ_ACC+:ACC_W] = ACC_INT32;
      blk_info[PJ_ACT+:3] = b.act[2:0];
      blk_info[PJ_CLAMP_LO+:8] = b.clamp_lo;
      blk_info[PJ_CLAMP_HI+:8] = b.clamp_hi;
      blk_info[PJ_COLS+:ROWS_W] = b.cols[ROWS_W-1:0];
      blk_info[PJ_ROWS+:ROWS_W] = b.rows[ROWS_W-1:0];
      blk_info[PJ_JOB+:JOB_W] = b.index[JOB_W-1:0];
      params_ready[b.index] = 1'b1;
      @(negedge clk);
      blk_valid = 1'b0;
    end
  endtask

  task automatic run_phase(int first, int last);
    fork
      drive_steps(first, last);
      load_params(first, last);
    join
  endtask

  // Clear everything in flight, as a reset or flush does
  task automatic forget_traffic();
    exp_seg.delete();
    exp_beat.delete();
    exp_free.delete();
    slot_busy = '0;
    drain_slot = 0;
    parity_free[0] = 1'b1;
    parity_free[1] = 1'b1;
    foreach (last_issue[e]) last_issue[e] = -1000;
  endtask

  // Stops traffic at a random cycle of the phase, then resets or flushes
  task automatic interrupt(longint at, int last_block, bit use_flush);
    int length = 1;
    // Short phases are interrupted in their last block at the latest
    while (cycle < at && block_started != last_block) @(negedge clk);
    // Aim at a cycle in which the drain releases a slot, because that release
    // must be dropped. tmx_post lowers its ready during a reset or flush, so
    // only a release taken with the drain output register empty is still
    // computed then. Steps stop in the same cycle, and a step offered in it
    // is ignored by the reset or flush.
    while (!release_unstalled() && !(steps_done && exp_seg.size() == 0)) @(negedge clk);
    abort_traffic = 1'b1;
    interrupting = 1'b1;
    gs_valid = 1'b0;
    prm_valid = 1'b0;
    blk_valid = 1'b0;
    pc_valid = 1'b0;
    if (use_flush) begin
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
    end else begin
      // A release computed in the first reset cycle could only leave a
      // one-cycle reset, so half of the resets are that short
      if ($urandom_range(0, 1) != 0) length = $urandom_range(2, 4);
      rst_n = 1'b0;
      repeat (length) @(negedge clk);
      rst_n = 1'b1;
    end
    interrupting = 1'b0;
    forget_traffic();
    resume_pending = 1'b1;
    resume_cycle   = cycle;
    $display("cycle %0d: %s of %0d cycles in mid-traffic", cycle, use_flush ? "flush" : "reset",
             length);
  endtask

  // Forwarding at stage 1 or 2: the step there reads the RAM and the write
  // stage holds a RAM write of the same entry
  function automatic bit stage_hit(int stage);
    return u_acc.valid_reg[stage] && u_acc.ctl_reg[stage][u_acc.C_READ] && u_acc.write_ram &&
        u_acc.write_entry == u_acc.ctl_reg[stage][u_acc.C_ENTRY+:ENTRY_W];
  endfunction

  function automatic bit release_unstalled();
    return u_acc.u_drain.free_next != '0 && !u_acc.u_drain.out_valid;
  endfunction

  // Monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles || cycle - last_progress > IDLE_LIMIT) begin
      fail($sformatf("cycle watchdog expired, last progress in cycle %0d", last_progress));
      finish_test();
    end
    if (errors >= ERROR_LIMIT) begin
      $display("ERROR: stopped after %0d errors", errors);
      finish_test();
    end
    // Releases that the reset or flush must drop
    if (interrupting && u_acc.u_drain.free_next != '0) begin
      if (flush) flush_on_release++;
      if (!rst_n) reset_on_release++;
    end
    if (rst_n) begin
      // Every release frees a slot that holds a final sub-tile row
      if ((drain_free & ~slot_busy) != '0)
        fail($sformatf("drain slots %b released, holding %b", drain_free, slot_busy));
      slot_busy = slot_busy & ~drain_free;
      if (u_acc.hit_in) bypass_hits++;
      if (pc_valid && pc_ready) begin
        pc_taken = 1'b1;
        last_progress = cycle;
      end
      if (pc_done && !flush) pc_written[pc_entry] = 1'b1;
      if (gs_valid || prm_valid) last_progress = cycle;
      active_hist[cycle%16] = '0;
      two_hist[cycle%16] = '0;
      if (gs_valid) begin
        for (int i = 0; i < LANES; i++)
        for (int j = 0; j < LANES; j++)
        active_hist[cycle%16][i*LANES+j] = gs_tag[T_ROWM+i] && gs_tag[T_COLM+j];
        mode_hist[cycle%16] = gs_tag[T_ACC+:ACC_W];
        if (tag_two(gs_tag)) two_hist[cycle%16] = active_hist[cycle%16];
      end
      if (u_acc.hit_in) hit_count[gs_tag[T_ACC+:ACC_W]][0]++;
      if (stage_hit(1)) hit_count[mode_hist[(cycle-1)%16]][1]++;
      if (stage_hit(2)) hit_count[mode_hist[(cycle-2)%16]][2]++;
      check_toggles();
      check_second_hold();
      if (u_acc.u_drain.row_valid && u_acc.u_drain.head_pop) queue_meets++;
      if (u_acc.u_drain.row_valid && u_acc.u_drain.complete_reg != '0 && !u_acc.u_drain.head_pop)
        queue_waits++;
      if (verbose && u_acc.u_drain.row_valid) $display("cycle %0d: sub-tile row complete", cycle);
      if (verbose && u_acc.u_drain.head_pop) $display("cycle %0d: drain row done", cycle);
      if (verbose && drain_free != '0) $display("cycle %0d: slots %b released", cycle, drain_free);
      if (out_valid && !out_ready) stall_cycles++;
      if (drn_valid && drn_ready) check_segment();
      if (out_valid && out_ready) check_beat();
      if (prm_free_valid) begin
        last_progress = cycle;
        if (exp_free.size() == 0) fail("unexpected parameter release");
        else begin
          automatic bit par = exp_free.pop_front();
          if (prm_free_par != par)
            fail($sformatf("released parity %0d, expected %0d", prm_free_par, par));
          free_checks++;
        end
        parity_free[prm_free_par] = 1'b1;
      end
    end
  end

  // A lane whose last step with it active left the pipeline must hold
  // every register still, even while steps with it masked pass through
  logic [63:0] digest_prev[NLANE];
  wire [63:0] digest[NLANE];

  genvar gi, gj;
  generate
    for (gi = 0; gi < LANES; gi++) begin : g_dig_row
      for (gj = 0; gj < LANES; gj++) begin : g_dig_col
        assign digest[gi*LANES+gj] = fold(
            {
              u_acc.g_row[gi].g_col[gj].u_lane.bypass_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.start_2_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.u_add1.value_1_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.u_add1.value_3_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.group1_reg[3],
              u_acc.g_row[gi].g_col[gj].u_lane.group1_reg[6],
              u_acc.g_row[gi].g_col[gj].u_lane.u_norm0.mag_1_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.u_norm0.mant_2_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.u_norm0.exp_2_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.u_norm1.mag_1_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.u_norm1.mant_2_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.u_add0.big_1_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.u_add0.minor_1_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.u_add0.value_1_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.u_add0.mag_2_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.u_add0.norm_3_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.u_add0.sum_4_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.u_add1.big_1_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.u_add1.mag_2_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.u_add1.sum_4_reg
            }
        );
      end
    end
  endgenerate

  // The second group's registers load only for two-group steps, so a lane
  // whose last such step has passed them must hold them through every
  // single-group step, whatever its slot 1 carries
  wire [63:0] second_digest[NLANE];
  logic [63:0] second_prev[NLANE];

  generate
    for (gi = 0; gi < LANES; gi++) begin : g_second_row
      for (gj = 0; gj < LANES; gj++) begin : g_second_col
        assign second_digest[gi*LANES+gj] = fold(
            {
              u_acc.g_row[gi].g_col[gj].u_lane.u_norm1.mag_1_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.u_norm1.mant_2_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.u_norm1.exp_2_reg,
              u_acc.g_row[gi].g_col[gj].u_lane.group1_reg[3],
              u_acc.g_row[gi].g_col[gj].u_lane.group1_reg[4],
              u_acc.g_row[gi].g_col[gj].u_lane.group1_reg[5],
              u_acc.g_row[gi].g_col[gj].u_lane.group1_reg[6]
            }
        );
      end
    end
  endgenerate

  function automatic bit tag_two(logic [TAG_W-1:0] tag);
    logic [FMT_W-1:0] fmt = tag[T_FMT_A+:FMT_W];
    return fmt inside {FMT_FP4, FMT_MXFP4} || (tag[T_SPARSE] && fmt inside {FMT_E4M3, FMT_E5M2});
  endfunction

  task automatic check_second_hold();
    for (int l = 0; l < NLANE; l++) begin
      bit quiet = 1'b1;
      for (int d = 1; d <= 8; d++) if (two_hist[(cycle-d)%16][l]) quiet = 1'b0;
      if (quiet && cycle > 32) begin
        hold_checks++;
        if (second_digest[l] !== second_prev[l])
          fail($sformatf("lane %0d loaded its second group with no two-group step", l));
      end
      second_prev[l] = second_digest[l];
    end
  endtask

  function automatic logic [63:0] fold(logic [1023:0] bits);
    logic [63:0] f = '0;
    for (int n = 0; n < 1024; n += 64) f = {f[62:0], f[63]} ^ bits[n+:64];
    return f;
  endfunction

  task automatic check_toggles();
    for (int l = 0; l < NLANE; l++) begin
      bit quiet = 1'b1;
      for (int d = 1; d <= ACC_STAGES + 3; d++) if (active_hist[(cycle-d)%16][l]) quiet = 1'b0;
      if (quiet && cycle > 32) begin
        toggle_checks++;
        if (digest[l] !== digest_prev[l])
          fail($sformatf("lane %0d loaded a pipeline register with no active step", l));
      end
      digest_prev[l] = digest[l];
    end
  endtask

  task automatic check_segment();
    seg_item item;
    last_progress = cycle;
    if (exp_seg.size() == 0) begin
      fail("unexpected drain segment");
      return;
    end
    item = exp_seg.pop_front();
    seg_checks++;
    if (drn_col != item.col || drn_count != item.count || drn_rowend != item.rowend ||
        drn_blkend != item.blkend || drn_par != item.par) begin
      fail($sformatf(
           "segment col %0d count %0d rowend %0d blkend %0d par %0d, expected %0d %0d %0d %0d %0d",
           drn_col,
           drn_count,
           drn_rowend,
           drn_blkend,
           drn_par,
           item.col,
           item.count,
           item.rowend,
           item.blkend,
           item.par
           ));
    end
    for (int e = 0; e < item.count; e++) begin
      if (drn_data[e*32+:32] !== item.data[e]) begin
        fail($sformatf(
             "segment col %0d element %0d: %h, expected %h",
             item.col,
             e,
             drn_data[e*32+:32],
             item.data[e]
             ));
      end
    end
  endtask

  task automatic check_beat();
    beat_item beat;
    last_progress = cycle;
    if (exp_beat.size() == 0) begin
      fail("unexpected output beat");
      return;
    end
    beat = exp_beat.pop_front();
    beat_checks++;
    if (out_bytes != beat.bytes || out_last != beat.last) begin
      fail(
          $sformatf(
          "beat of %0d bytes last %0d, expected %0d %0d", out_bytes, out_last, beat.bytes, beat.last
          ));
    end
    for (int n = 0; n < beat.bytes; n++) begin
      if (out_data[n*8+:8] !== beat.data[n]) begin
        fail($sformatf("beat byte %0d: %h, expected %h", n, out_data[n*8+:8], beat.data[n]));
      end
    end
  endtask

  // Drain handshake throttle. The queue test holds the last segment of the
  // head row while the next row's last final step is in the pipeline. Every
  // other time it lets the segment go in the cycle that row completes, so the
  // pop and the push meet, and otherwise two cycles later, so the row waits
  // behind the head. The gate only closes after an accepted or empty cycle,
  // so tmx_post never sees a segment withdrawn.
  bit drn_offered;
  assign drn_ready = post_drn_ready && drn_gate;

  always @(posedge clk) drn_offered <= drn_valid && drn_gate && !post_drn_ready;

  always @(negedge clk) begin
    automatic
    bit
    pop_waits = u_acc.u_drain.head_valid && u_acc.u_drain.out_valid &&
        u_acc.u_drain.row_last && u_acc.u_drain.seg_last;
    automatic
    bit
    row_coming = last_rowend_block[1] ? cycle - last_rowend_cycle <= ACC_STAGES + 1 :
        cycle - last_rowend_cycle <= ACC_STAGES && !u_acc.u_drain.row_valid;
    if (test_name == "queue" && pop_waits && row_coming && (!drn_gate || !drn_offered))
      drn_gate = 1'b0;
    else drn_gate = 1'b1;
  end

  // Output backpressure, at a new rate every 64 cycles in the queue test
  int ready_now = 100;

  always @(negedge clk) begin
    if (cycle % 64 == 0) begin
      ready_now = ready_pct;
      if (test_name == "queue") ready_now = $urandom_range(5, ready_pct);
    end
    out_ready = ($urandom_range(0, 99) < ready_now);
  end

  task automatic finish_test();
    bit pass = (errors == 0) && (seg_checks > 0) && (beat_checks > 0) && (free_checks > 0);
    if (toggle_checks == 0) begin
      $display("ERROR: no masked-lane toggle check ran");
      pass = 0;
    end
    if (float_test) begin
      for (int k = 0; k < GEN_KINDS; k++) begin
        if (gen_count[k] == 0) begin
          $display("ERROR: no group sum of kind %0d", k);
          pass = 0;
        end
      end
    end
    if (test_name == "edges" || test_name == "mixed") begin
      for (int k = 0; k < SEEN_KINDS; k++) begin
        if (seen[k] == 0) begin
          $display("ERROR: accumulator situation %0d never reached", k);
          pass = 0;
        end
      end
    end
    if (hold_checks == 0) begin
      $display("ERROR: no second-group hold check ran");
      pass = 0;
    end
    if (test_name inside {"sparse", "sparse_narrow"}) begin
      if (kind_steps[ACC_MODE_INT32][STEP_SPARSE] == 0) begin
        $display("ERROR: no sparse INT8 step");
        pass = 0;
      end
      for (int m = ACC_MODE_FP32; m <= ACC_MODE_FP16; m++) begin
        for (int k = 0; k < STEP_KINDS; k++) begin
          if (kind_steps[m][k] == 0) begin
            $display("ERROR: no step of kind %0d in mode %0d", k, m);
            pass = 0;
          end
        end
      end
      for (int k = 0; k < STEP_KINDS; k++) begin
        if (k == STEP_SPARSE) continue;
        if (kind_changes[k][STEP_SPARSE] == 0 || kind_changes[STEP_SPARSE][k] == 0) begin
          $display("ERROR: no update of one entry between kinds %0d and %0d", k, STEP_SPARSE);
          pass = 0;
        end
      end
    end
    if (test_name inside {"mixed_narrow", "sparse_narrow"}) begin
      for (int m = 0; m < 3; m++) begin
        for (int d = 0; d < 3; d++) begin
          if (hit_count[m][d] == 0) begin
            $display("ERROR: no forwarding at stage %0d in mode %0d", d, m);
            pass = 0;
          end
        end
      end
    end
    if (test_name == "modes") begin
      for (int m = 0; m < 3; m++) begin
        for (int n = 0; n < 3; n++) begin
          if (init_count[m][n] == 0) begin
            $display("ERROR: no start value %0d in mode %0d", n, m);
            pass = 0;
          end
        end
      end
    end
    if ((test_name == "reset" || test_name == "mixed_reset") &&
        (flush_on_release == 0 || reset_on_release == 0)) begin
      $display("ERROR: the reset or the flush met no drain slot release");
      pass = 0;
    end
    if ((test_name == "reset" || test_name == "mixed_reset") && resumes != 2) begin
      $display("ERROR: %0d of 2 restarts checked", resumes);
      pass = 0;
    end
    if (test_name == "queue" && queue_meets == 0) begin
      $display("ERROR: no row completed in the cycle the previous row left the queue");
      pass = 0;
    end
    if (test_name == "queue" && queue_waits == 0) begin
      $display("ERROR: no row completed behind a row still being drained");
      pass = 0;
    end
    if (test_name == "random" && full_waits == 0) begin
      $display("ERROR: no sub-tile row waited for a full drain buffer");
      pass = 0;
    end
    if (overlap_blocks > 0 && early_inits == 0) begin
      $display("ERROR: no first update issued before the last line of its block's C");
      pass = 0;
    end
    if (test_name == "narrow" && bypass_cases == 0) begin
      $display("ERROR: no update met a write of the same entry");
      pass = 0;
    end
    $display("%s: %0d segments, %0d beats, %0d releases checked, %0d errors", test_name,
             seg_checks, beat_checks, free_checks, errors);
    $display(
        "%s: %0d bypass cases (%0d hits), %0d queue meets, %0d queue waits, %0d full waits, %0d stall cycles",
        test_name, bypass_cases, bypass_hits, queue_meets, queue_waits, full_waits, stall_cycles);
    $display("%s: steps by mode %0d %0d %0d, two-group %0d %0d %0d, prior lines %0d %0d %0d",
             test_name, mode_steps[0], mode_steps[1], mode_steps[2], two_steps[0], two_steps[1],
             two_steps[2], prior_lines[0], prior_lines[1], prior_lines[2]);
    $display("%s: steps by mode and kind %p, kind changes on an entry %p, %0d hold checks",
             test_name, kind_steps, kind_changes, hold_checks);
    $display("%s: %0d prior C blocks beside their steps, %0d first updates ahead of the last line",
             test_name, overlap_blocks, early_inits);
    $display("%s: forwarding by mode and stage %p, group sums by kind %p, %0d toggle checks",
             test_name, hit_count, gen_count, toggle_checks);
    $display("%s: accumulator situations %p", test_name, seen);
    $display("%s: %0d cycles, releases met by a flush %0d and by a reset %0d", test_name, cycle,
             flush_on_release, reset_on_release);
    if (errors > 0)
      $display(
          "%s: %0d segments, %0d beats and %0d releases still expected",
          test_name,
          exp_seg.size(),
          exp_beat.size(),
          exp_free.size()
      );
    $display("TEST %s %s", test_name, pass ? "PASS" : "FAIL");
    $finish;
  endtask

  initial begin
    int reset_at;
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("blocks=%d", n_blocks)) n_blocks = 6;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    float_test = test_name inside {"mixed", "mixed_narrow", "edges", "modes", "mixed_reset", "sparse",
                                   "sparse_narrow"};

    model = new[BLK * BLK];
    params_ready = new[n_blocks];
    for (int n = 0; n < n_blocks; n++) blocks.push_back(make_block(n));
    forget_traffic();
    cycle = 0;
    last_progress = 0;
    abort_traffic = 1'b0;

    gs_valid = 1'b0;
    gs_tag = '0;
    gs_data = '0;
    prm_valid = 1'b0;
    prm_par = 1'b0;
    prm_col = '0;
    prm_data = '0;
    blk_valid = 1'b0;
    blk_par = 1'b0;
    blk_info = '0;
    pc_valid = 1'b0;
    pc_row = '0;
    pc_line = '0;
    pc_c16 = 1'b0;
    pc_data = '0;
    last_step_cycle = 0;
    last_rowend_cycle = -1000;
    drn_gate = 1'b1;
    flush = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Traffic starts in the first cycle after reset
    if (test_name == "reset" || test_name == "mixed_reset") begin
      automatic int third = n_blocks / 3;
      fork
        run_phase(0, third - 1);
        interrupt(cycle + $urandom_range(200, 3000), third - 1, 1'b0);
      join
      abort_traffic = 1'b0;
      fork
        run_phase(third, 2 * third - 1);
        interrupt(cycle + $urandom_range(200, 3000), 2 * third - 1, 1'b1);
      join
      abort_traffic = 1'b0;
      run_phase(2 * third, n_blocks - 1);
    end else begin
      run_phase(0, n_blocks - 1);
    end

    // Drain what is still in flight
    while (exp_seg.size() > 0 || exp_beat.size() > 0 || exp_free.size() > 0) @(negedge clk);
    repeat (100) @(negedge clk);
    finish_test();
  end

endmodule
