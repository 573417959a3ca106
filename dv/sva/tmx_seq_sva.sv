// Sequencer checks, bound into every tmx_seq instance. Everything ahead of the
// FORMAL section is a single clocked expression over the shadow state below
// and the walkers' registers, so SymbiYosys can prove it by induction as is.
module tmx_seq_sva #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    flush,
    s_job_valid,
    s_job_ready,
    s_job_data,
    m_done_valid,
    m_done_job,
    m_ld_valid,
    m_ld_ready,
    m_ld_cmd,
    s_ld_bdone_valid,
    s_ld_bdone_half,
    s_ld_agrp_valid,
    s_ld_agrp_half,
    s_ld_pdone_valid,
    s_ld_pdone_par,
    s_ld_sdone_valid,
    s_ld_sdone_half,
    s_ld_cdone_valid,
    s_pc_done,
    s_pc_entry,
    m_st_valid,
    m_st_ready,
    m_st_cmd,
    s_st_done_valid,
    s_st_done_job,
    m_step_valid,
    m_step_half,
    m_step_aload,
    m_step_k,
    m_step_tag,
    m_pre_valid,
    m_pre_half,
    m_pre_ti,
    m_pre_line,
    m_blk_valid,
    m_blk_par,
    m_blk_info,
    s_drain_free,
    s_prm_free_valid,
    s_prm_free_par,
    stall_load,
    stall_drain,
    seq_idle,
    release_valid,
    release_half,
    half_free_reg,
    b_done_reg,
    a_groups,
    prm_busy_reg,
    prm_done_reg,
    chunk_held,
    mx_half_reg,
    sparse_half_reg,
    s_count,
    prior_half_reg,
    prior_done_reg,
    prior_wait_reg,
    prm_acquire,
    chunk_par,
    record_half_reg,
    job_update,
    ti_last
);

  `include "tmx_defs.vh"

  localparam integer MIN_GAP = 8;
  localparam integer GROUP_W = SUB_W + 1;
  localparam integer ORDER_DEPTH = 8;

  input logic clk;
  input logic rst_n;
  input logic flush;
  input logic s_job_valid;
  input logic s_job_ready;
  input logic [JOBD_W-1:0] s_job_data;
  input logic m_done_valid;
  input logic [JOB_W-1:0] m_done_job;
  input logic m_ld_valid;
  input logic m_ld_ready;
  input logic [LCMD_W-1:0] m_ld_cmd;
  input logic s_ld_bdone_valid;
  input logic s_ld_bdone_half;
  input logic s_ld_agrp_valid;
  input logic s_ld_agrp_half;
  input logic s_ld_pdone_valid;
  input logic s_ld_pdone_par;
  input logic s_ld_sdone_valid;
  input logic s_ld_sdone_half;
  input logic s_ld_cdone_valid;
  input logic s_pc_done;
  input logic [ENTRY_W-1:0] s_pc_entry;
  input logic m_st_valid;
  input logic m_st_ready;
  input logic [SCMD_W-1:0] m_st_cmd;
  input logic s_st_done_valid;
  input logic [JOB_W-1:0] s_st_done_job;
  input logic m_step_valid;
  input logic m_step_half;
  input logic m_step_aload;
  input logic [SLICE_W-1:0] m_step_k;
  input logic [TAG_W-1:0] m_step_tag;
  input logic m_pre_valid;
  input logic m_pre_half;
  input logic [SUB_W-1:0] m_pre_ti;
  input logic [SLICE_W-1:0] m_pre_line;
  input logic m_blk_valid;
  input logic m_blk_par;
  input logic [PJOB_W-1:0] m_blk_info;
  input logic [SUB-1:0] s_drain_free;
  input logic s_prm_free_valid;
  input logic s_prm_free_par;
  input logic stall_load;
  input logic stall_drain;
  input logic seq_idle;
  input logic release_valid;
  input logic release_half;
  input logic [1:0] half_free_reg;
  input logic [1:0] b_done_reg;
  input logic [2*GROUP_W-1:0] a_groups;
  input logic [1:0] prm_busy_reg;
  input logic [1:0] prm_done_reg;
  input logic [1:0] chunk_held;
  input logic [1:0] mx_half_reg;
  input logic [1:0] sparse_half_reg;
  input logic [3:0] s_count;
  input logic prior_half_reg;
  input logic [1:0] prior_done_reg;
  input logic prior_wait_reg;
  input logic prm_acquire;
  input logic chunk_par;
  input logic [1:0] record_half_reg;
  input logic job_update;
  input logic [2*SUB_W-1:0] ti_last;

  wire live = rst_n && !flush;

  wire [LK_W-1:0] ld_kind = m_ld_cmd[L_KIND+:LK_W];
  wire ld_half = m_ld_cmd[L_HALF];
  wire ld_take = m_ld_valid && m_ld_ready;
  wire ld_tile_a = m_ld_valid && (ld_kind == LD_A);
  wire ld_tile_b = m_ld_valid && (ld_kind == LD_B);
  wire ld_param = m_ld_valid && (ld_kind == LD_PARAM);
  wire ld_scale_a = m_ld_valid && (ld_kind == LD_SCALE_A);
  wire ld_scale_b = m_ld_valid && (ld_kind == LD_SCALE_B);
  wire ld_prior = m_ld_valid && (ld_kind == LD_PRIOR);
  wire ld_index = m_ld_valid && (ld_kind == LD_INDEX);

  wire [SUB_W-1:0] step_ti = m_step_tag[T_TI+:SUB_W];
  wire [SUB_W-1:0] step_tj = m_step_tag[T_TJ+:SUB_W];
  wire step_par = m_step_tag[T_PAR];
  wire step_final = m_step_tag[T_FINAL];
  wire [FMT_W-1:0] step_fmt_a = m_step_tag[T_FMT_A+:FMT_W];
  wire step_sparse = m_step_tag[T_SPARSE];

  function automatic logic fmt_is_mx(logic [FMT_W-1:0] fmt);
    return (fmt == FMT_MXE4M3) || (fmt == FMT_MXE5M2) || (fmt == FMT_MXFP4);
  endfunction

  function automatic logic fmt_is_wide(logic [FMT_W-1:0] fmt);
    return (fmt == FMT_FP16) || (fmt == FMT_BF16);
  endfunction

  // Shadow state, built from the port events only
  logic [1:0] a_sent_sh;
  logic [1:0] b_sent_sh;
  logic [1:0] b_done_sh;
  logic [1:0][GROUP_W-1:0] a_groups_sh;
  logic [1:0] prm_busy_sh;
  logic [1:0] prm_done_sh;
  logic [1:0] prm_needed_sh;
  logic [1:0] prm_sent_sh;
  logic [1:0] blk_end_sh;
  logic [3:0] drain_busy_sh;
  logic [1:0] drain_slot_sh;
  wire [3:0] final_slot = (m_step_valid && step_final && step_tj == '0) ? (4'(1) << drain_slot_sh) : '0;
  logic [1:0] announced_sh;
  logic late_sh;
  logic [1:0] sa_sent_sh;
  logic [1:0] sb_sent_sh;
  logic [1:0] idx_sent_sh;
  logic [1:0][1:0] s_count_sh;

  always_ff @(posedge clk) begin
    if (!live) begin
      a_sent_sh <= '0;
      b_sent_sh <= '0;
      b_done_sh <= '0;
      a_groups_sh[0] <= '0;
      a_groups_sh[1] <= '0;
      prm_busy_sh <= '0;
      prm_done_sh <= '0;
      prm_needed_sh <= '0;
      prm_sent_sh <= '0;
      blk_end_sh <= '0;
      announced_sh <= '0;
      late_sh <= 1'b0;
      drain_busy_sh <= '0;
      drain_slot_sh <= '0;
      sa_sent_sh <= '0;
      sb_sent_sh <= '0;
      idx_sent_sh <= '0;
      s_count_sh[0] <= '0;
      s_count_sh[1] <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (release_valid && release_half == h[0]) begin
          a_sent_sh[h]   <= 1'b0;
          b_sent_sh[h]   <= 1'b0;
          b_done_sh[h]   <= 1'b0;
          a_groups_sh[h] <= '0;
          sa_sent_sh[h]  <= 1'b0;
          sb_sent_sh[h]  <= 1'b0;
          idx_sent_sh[h] <= 1'b0;
          s_count_sh[h]  <= '0;
        end else begin
          if (ld_take && ld_scale_a && ld_half == h[0]) sa_sent_sh[h] <= 1'b1;
          if (ld_take && ld_scale_b && ld_half == h[0]) sb_sent_sh[h] <= 1'b1;
          if (ld_take && ld_index && ld_half == h[0]) idx_sent_sh[h] <= 1'b1;
          if (s_ld_sdone_valid && s_ld_sdone_half == h[0]) s_count_sh[h] <= s_count_sh[h] + 1'b1;
          if (ld_take && ld_tile_a && ld_half == h[0]) a_sent_sh[h] <= 1'b1;
          if (ld_take && ld_tile_b && ld_half == h[0]) b_sent_sh[h] <= 1'b1;
          if (s_ld_bdone_valid && s_ld_bdone_half == h[0]) b_done_sh[h] <= 1'b1;
          if (s_ld_agrp_valid && s_ld_agrp_half == h[0]) a_groups_sh[h] <= a_groups_sh[h] + 1'b1;
        end

        // A parity is claimed when the loader takes it for a block. The
        // announcement to tmx_post follows at once, or once the job's
        // extension record is in.
        if (prm_acquire && chunk_par == h[0]) begin
          prm_busy_sh[h] <= 1'b1;
          prm_done_sh[h] <= 1'b0;
          prm_needed_sh[h] <= u_load.fmt_d_reg != OUT_INT32;
          prm_sent_sh[h] <= 1'b0;
          blk_end_sh[h] <= 1'b0;
          announced_sh[h] <= 1'b0;
        end else begin
          if (m_blk_valid && m_blk_par == h[0]) announced_sh[h] <= 1'b1;
          if (s_prm_free_valid && s_prm_free_par == h[0]) prm_busy_sh[h] <= 1'b0;
          if (s_ld_pdone_valid && s_ld_pdone_par == h[0]) prm_done_sh[h] <= 1'b1;
          if (ld_take && ld_param && ld_half == h[0]) prm_sent_sh[h] <= 1'b1;
          if (m_step_valid && m_step_tag[T_ROWEND] && m_step_tag[T_BLKEND] && step_par == h[0])
            blk_end_sh[h] <= 1'b1;
        end
      end
      late_sh <= u_load.announce_go;
      drain_busy_sh <= (drain_busy_sh & ~s_drain_free[3:0]) | final_slot;
      if (m_step_valid && m_step_tag[T_ROWEND]) drain_slot_sh <= drain_slot_sh + 1'b1;
    end
  end

  wire [GROUP_W-1:0] groups_in = m_step_half ? a_groups_sh[1] : a_groups_sh[0];
  wire step_needs_prm = (m_step_tag[T_INITSEL+:2] == INIT_BIAS) || prm_needed_sh[step_par];

  // Compute reads a half only after its semaphores allow the sub-tile row
  a_step_semaphore :
  assert property (@(posedge clk) !live || !m_step_valid ||
                   (b_done_sh[m_step_half] && (groups_in > {1'b0, step_ti})));

  // An MX step also needs both scale loads of its half
  a_step_scales :
  assert property (@(posedge clk) !live || !m_step_valid || !fmt_is_mx(step_fmt_a) ||
                   (s_count_sh[m_step_half] == 2'd2));

  // Scale loads go to an owned half after its B tile, A scales first
  a_scale_a_order :
  assert property (@(posedge clk) !live || !ld_scale_a ||
                   (!half_free_reg[ld_half] && b_sent_sh[ld_half] && !sa_sent_sh[ld_half]));

  a_scale_b_order :
  assert property (@(posedge clk) !live || !ld_scale_b ||
                   (!half_free_reg[ld_half] && sa_sent_sh[ld_half] && !sb_sent_sh[ld_half]));

  // A sparse half's index tile reports on the scale-done event too
  wire [1:0] scales_sent_0 = 2'(sa_sent_sh[0]) + 2'(sb_sent_sh[0]) + 2'(idx_sent_sh[0]);
  wire [1:0] scales_sent_1 = 2'(sa_sent_sh[1]) + 2'(sb_sent_sh[1]) + 2'(idx_sent_sh[1]);

  a_scale_count_bound :
  assert property (@(posedge clk) !live || ((s_count_sh[0] <= scales_sent_0) && (s_count_sh[1] <= scales_sent_1)));

  a_scale_count_matches :
  assert property (@(posedge clk) !live ||
                   (s_count == {s_count_sh[1], s_count_sh[0]}));

  a_scale_free_clear :
  assert property (@(posedge clk) !live || ((half_free_reg & (sa_sent_sh | sb_sent_sh | idx_sent_sh)) == 2'b00));

  a_scale_after_b :
  assert property (@(posedge clk) !live ||
                   (((sa_sent_sh & ~b_sent_sh) | (sb_sent_sh & ~sa_sent_sh) | (idx_sent_sh & ~b_sent_sh)) == 2'b00));

  // 2:4 sparse B. The index tile goes to an owned sparse half after its B
  // tile, once per chunk, and a sparse step finds it reported complete.
  a_index_order :
  assert property (@(posedge clk) !live || !ld_index ||
                   (!half_free_reg[ld_half] && sparse_half_reg[ld_half] && b_sent_sh[ld_half] &&
                    !idx_sent_sh[ld_half]));

  a_index_sparse_only :
  assert property (@(posedge clk) !live || (((sa_sent_sh | sb_sent_sh) & ~mx_half_reg) == 2'b00) &&
                   ((idx_sent_sh & ~sparse_half_reg) == 2'b00));

  a_mx_sparse_apart :
  assert property (@(posedge clk) !live || ((mx_half_reg & sparse_half_reg) == 2'b00));

  a_step_index :
  assert property (@(posedge clk) !live || !m_step_valid || !step_sparse ||
                   (idx_sent_sh[m_step_half] && (s_count_sh[m_step_half] == 2'd1) &&
                    b_done_sh[m_step_half]));

  a_step_sparse_half :
  assert property (@(posedge clk) !live || !m_step_valid || (step_sparse == sparse_half_reg[m_step_half]));

  wire [1:0] held_sparse = {u_step.sparse_reg[1], u_step.sparse_reg[0]};

  a_sparse_held :
  assert property (@(posedge clk) !live || (((held_sparse ^ sparse_half_reg) & chunk_held) == 2'b00));

  // A sparse job is GEMM with Bt weights or CONV, INT8 x INT8 or FP8 x FP8
  wire [FMT_W-1:0] in_fmt_a = s_job_data[J_FMT_A+:FMT_W];
  wire [FMT_W-1:0] in_fmt_b = s_job_data[J_FMT_B+:FMT_W];
  wire [3:0] in_opcode = s_job_data[J_OPCODE+:4];
  wire in_fp8_a = (in_fmt_a == FMT_E4M3) || (in_fmt_a == FMT_E5M2);
  wire in_fp8_b = (in_fmt_b == FMT_E4M3) || (in_fmt_b == FMT_E5M2);
  wire sparse_job_ok = ((in_opcode == OP_GEMM) || (in_opcode == OP_CONV)) && !s_job_data[J_BKN] &&
      (((in_fmt_a == FMT_INT8) && (in_fmt_b == FMT_INT8)) || (in_fp8_a && in_fp8_b));

  // Sparse A pre-read. The lower A line of a sparse sweep is read in the
  // cycle before the sweep's first step, which then reads the upper line,
  // after A row group ti of the half is in. No A-load step shares that cycle.
  logic pre_last_sh;
  logic pre_half_sh;
  logic [SUB_W-1:0] pre_ti_sh;
  logic [SLICE_W-1:0] pre_line_sh;
  wire step_aload_valid = m_step_valid && m_step_aload;
  wire [GROUP_W-1:0] pre_groups = m_pre_half ? a_groups_sh[1] : a_groups_sh[0];

  always_ff @(posedge clk) begin
    if (!live) begin
      pre_last_sh <= 1'b0;
    end else begin
      pre_last_sh <= m_pre_valid;
      pre_half_sh <= m_pre_half;
      pre_ti_sh <= m_pre_ti;
      pre_line_sh <= m_pre_line;
    end
  end

  a_pre_alone :
  assert property (@(posedge clk) !live || !m_pre_valid || !step_aload_valid);

  a_pre_semaphore :
  assert property (@(posedge clk) !live || !m_pre_valid ||
                   (chunk_held[m_pre_half] && sparse_half_reg[m_pre_half] && a_sent_sh[m_pre_half] &&
                    (pre_groups > {1'b0, m_pre_ti}) && !m_pre_line[0] &&
                    (int'(m_pre_line) < SLICES)));

  a_pre_step :
  assert property (@(posedge clk) !live || ((pre_last_sh == (step_aload_valid && step_sparse)) &&
                   (!pre_last_sh || ((pre_half_sh == m_step_half) && (pre_ti_sh == step_ti) &&
                    (pre_line_sh == {m_step_k[SLICE_W-2:0], 1'b0})))));

  // A pre-read goes out with its step certain to issue: the walker stands at
  // the sweep's first step and issues it in the same cycle

  a_pre_walker :
  assert property (@(posedge clk) !live || !m_pre_valid ||
                   (u_step.issue && (u_step.tj_reg == '0) && !u_step.khalf_reg &&
                    held_sparse[u_step.half_reg] && (m_pre_half == u_step.half_reg) &&
                    (m_pre_ti == u_step.ti_reg) && (m_pre_line == {u_step.k_reg[SLICE_W-2:0], 1'b0}) &&
                    (int'(u_step.k_reg) < SSLICES)));

  wire [SLICE_W-1:0] held_k_last_0 = u_step.k_last_reg[0];
  wire [SLICE_W-1:0] held_k_last_1 = u_step.k_last_reg[1];
  wire [1:0] held_wide = {u_step.wide_reg[1], u_step.wide_reg[0]};

  a_sparse_k_last :
  assert property (@(posedge clk) !live ||
                   ((!chunk_held[0] || !held_sparse[0] || ((int'(held_k_last_0) < SSLICES) && !held_wide[0])) &&
                    (!chunk_held[1] || !held_sparse[1] || ((int'(held_k_last_1) < SSLICES) && !held_wide[1]))));

  a_khalf_wide :
  assert property (@(posedge clk) !live || !u_step.khalf_reg ||
                   (u_step.active && held_wide[u_step.half_reg]));

  a_walk_idle_origin :
  assert property (@(posedge clk) !live || u_step.active ||
                   ((u_step.k_reg == '0) && (u_step.ti_reg == '0) && (u_step.tj_reg == '0) && !u_step.khalf_reg));

  a_walk_k_bound :
  assert property (@(posedge clk) !live || !u_step.active ||
                   (u_step.k_reg <= (u_step.half_reg ? held_k_last_1 : held_k_last_0)));

  a_step_mx_half :
  assert property (@(posedge clk) !live || !m_step_valid ||
                   (fmt_is_mx(step_fmt_a) == mx_half_reg[m_step_half]));

  wire [1:0] held_mx = {fmt_is_mx(u_step.fmt_a_reg[1]), fmt_is_mx(u_step.fmt_a_reg[0])};

  a_mx_held :
  assert property (@(posedge clk) !live || (((held_mx ^ mx_half_reg) & chunk_held) == 2'b00));

  // Ping-pong: A goes only to a released half, B only after its own A
  a_load_a_released :
  assert property (@(posedge clk) !live || !ld_tile_a || !a_sent_sh[ld_half]);

  a_load_b_after_a :
  assert property (@(posedge clk) !live || !ld_tile_b || (a_sent_sh[ld_half] && !b_sent_sh[ld_half]));

  a_step_on_loaded_half :
  assert property (@(posedge clk) !live || !m_step_valid ||
                   (a_sent_sh[m_step_half] && b_sent_sh[m_step_half]));

  a_release_with_step :
  assert property (@(posedge clk) !live || !release_valid ||
                   (m_step_valid && (m_step_half == release_half) && b_sent_sh[release_half]));

  // The semaphore and ownership registers agree with the port events. These
  // also serve as the strengthening invariants of an induction proof.
  a_b_done_matches :
  assert property (@(posedge clk) !live || (b_done_reg == b_done_sh));

  a_groups_match :
  assert property (@(posedge clk) !live || (a_groups == {a_groups_sh[1], a_groups_sh[0]}));

  a_sent_half_owned :
  assert property (@(posedge clk) !live || ((a_sent_sh & half_free_reg) == 2'b00));

  a_load_half_owned :
  assert property (@(posedge clk) !live || !(ld_tile_a || ld_tile_b) || !half_free_reg[ld_half]);

  a_held_half_owned :
  assert property (@(posedge clk) !live || ((chunk_held & half_free_reg) == 2'b00));

  a_free_half_clear :
  assert property (@(posedge clk) !live || ((half_free_reg & (b_done_reg | b_sent_sh | a_sent_sh)) == 2'b00));

  a_release_after_last :
  assert property (@(posedge clk) !live || !release_valid ||
                   (!chunk_held[release_half] && !half_free_reg[release_half]));

  a_step_from_held :
  assert property (@(posedge clk) !live || !m_step_valid || chunk_held[m_step_half] ||
                   (release_valid && (release_half == m_step_half)));

  a_sent_order :
  assert property (@(posedge clk) !live || (((b_done_sh & ~b_sent_sh) | (b_sent_sh & ~a_sent_sh)) == 2'b00));

  a_groups_after_a :
  assert property (@(posedge clk) !live || (a_sent_sh[0] || (a_groups_sh[0] == '0)) &&
                   (a_sent_sh[1] || (a_groups_sh[1] == '0)));

  // A new chunk's A load waits until the other half is free, or holds its B
  // side and at least half of its A row groups
  wire other_half = !ld_half;
  wire [SUB_W-1:0] other_ti_last = other_half ? u_step.ti_last_reg[1] : u_step.ti_last_reg[0];
  wire other_b_side = b_done_sh[other_half] &&
      (s_count_sh[other_half] == {mx_half_reg[other_half], sparse_half_reg[other_half]});

  a_load_a_after_other :
  assert property (@(posedge clk) !live || !ld_tile_a || half_free_reg[other_half] ||
                   (other_b_side &&
                    (a_groups_sh[other_half] > {2'b00, other_ti_last[SUB_W-1:1]})));

  wire [SUB_W-1:0] step_ti_last_0 = u_step.ti_last_reg[0];
  wire [SUB_W-1:0] step_ti_last_1 = u_step.ti_last_reg[1];

  a_ti_last_matches :
  assert property (@(posedge clk) !live ||
                   ((half_free_reg[0] || (ti_last[SUB_W-1:0] == step_ti_last_0)) &&
                    (half_free_reg[1] || (ti_last[2*SUB_W-1:SUB_W] == step_ti_last_1))));

  // While the load walker waits to send B, its A is sent or on the bus
  wire load_b_next = u_load.state_reg == u_load.LS_LOAD_B;
  wire scale_a_next = u_load.state_reg == u_load.LS_SCALE_A;
  wire scale_b_next = u_load.state_reg == u_load.LS_SCALE_B;
  wire prior_next = u_load.state_reg == u_load.LS_PRIOR;
  wire record_next = u_load.state_reg == u_load.LS_RECORD;
  wire index_next = u_load.state_reg == u_load.LS_INDEX;
  wire chunk_open = load_b_next || scale_a_next || scale_b_next || prior_next || record_next || index_next;
  wire load_half = u_load.half_reg;

  a_load_b_state :
  assert property (@(posedge clk) !live || !load_b_next ||
                   (!half_free_reg[load_half] && !b_sent_sh[load_half] &&
                    !(ld_tile_b && (ld_half == load_half)) &&
                    (a_sent_sh[load_half] || (ld_tile_a && (ld_half == load_half)))));

  // The scale and prior C states follow the B tile of the same half
  a_scale_a_state :
  assert property (@(posedge clk) !live || !scale_a_next ||
                   (u_load.mx_reg && mx_half_reg[load_half] && !half_free_reg[load_half] &&
                    !sa_sent_sh[load_half] && !(ld_scale_a && (ld_half == load_half)) &&
                    (b_sent_sh[load_half] || (ld_tile_b && (ld_half == load_half)))));

  a_scale_b_state :
  assert property (@(posedge clk) !live || !scale_b_next ||
                   (u_load.mx_reg && mx_half_reg[load_half] && !half_free_reg[load_half] &&
                    !sb_sent_sh[load_half] && !(ld_scale_b && (ld_half == load_half)) &&
                    (sa_sent_sh[load_half] || (ld_scale_a && (ld_half == load_half)))));

  a_index_state :
  assert property (@(posedge clk) !live || !index_next ||
                   (u_load.sparse_reg && sparse_half_reg[load_half] && !half_free_reg[load_half] &&
                    !idx_sent_sh[load_half] && !(ld_index && (ld_half == load_half)) &&
                    (b_sent_sh[load_half] || (ld_tile_b && (ld_half == load_half)))));

  a_prior_state :
  assert property (@(posedge clk) !live || !prior_next ||
                   (!half_free_reg[load_half] && (u_load.mx_reg ? (sb_sent_sh[load_half] ||
                    (ld_scale_b && (ld_half == load_half))) : u_load.sparse_reg ? (idx_sent_sh[load_half] ||
                    (ld_index && (ld_half == load_half))) : (b_sent_sh[load_half] ||
                    (ld_tile_b && (ld_half == load_half))))));

  // A job waiting for its extension record stays in its first chunk, and
  // once its block is claimed the announcement is held for the record
  wire first_walk = (u_load.c_reg == '0) && (u_load.bi_reg == '0) && (u_load.bj_reg == '0) &&
      (u_load.batch_reg == '0);
  wire first_chunk_state = (u_load.state_reg == u_load.LS_PARAM) || (u_load.state_reg == u_load.LS_CHUNK) ||
      (u_load.state_reg == u_load.LS_LOAD_B) || (u_load.state_reg == u_load.LS_SCALE_A) ||
      (u_load.state_reg == u_load.LS_RECORD) || (u_load.state_reg == u_load.LS_INDEX);

  a_load_state_range :
  assert property (@(posedge clk) !live || (u_load.state_reg <= u_load.LS_INDEX));

  a_record_wait_walk :
  assert property (@(posedge clk) !live || !u_load.ext_wait_reg ||
                   (first_walk && ((u_load.state_reg == u_load.LS_BLOCK) ? !u_load.announce_due_reg :
                                   (first_chunk_state && u_load.announce_due_reg))));

  a_announce_due_walk :
  assert property (@(posedge clk) !live || !u_load.announce_due_reg ||
                   (first_walk && first_chunk_state && !m_blk_valid && prm_busy_reg[u_load.par_reg] &&
                    prm_busy_sh[u_load.par_reg] && !announced_sh[u_load.par_reg] &&
                    !blk_end_sh[u_load.par_reg]));

  // The half of a job waiting for its record is held back from compute
  wire record_wait = u_load.ext_wait_reg || u_load.announce_due_reg;

  a_record_half_held :
  assert property (@(posedge clk) !live || !record_wait ||
                   (record_half_reg == (chunk_open ? (2'b01 << load_half) : 2'b00)));

  a_record_state :
  assert property (@(posedge clk) !live || !record_next ||
                   (!u_load.mx_reg && !mx_half_reg[load_half] && !u_load.sparse_reg && !half_free_reg[load_half] &&
                    (b_sent_sh[load_half] || (ld_tile_b && (ld_half == load_half)))));

  a_load_mx_half :
  assert property (@(posedge clk) !live || !chunk_open || (mx_half_reg[load_half] == u_load.mx_reg));

  a_load_sparse_half :
  assert property (@(posedge clk) !live || !chunk_open || (sparse_half_reg[load_half] == u_load.sparse_reg));

  a_no_scale_plain :
  assert property (@(posedge clk) !live || !(ld_scale_a || ld_scale_b) || mx_half_reg[ld_half]);

  // Nothing lost. A half that the loader has left holds every load of its
  // chunk, taken by the DMA or still on the bus, and the order checks above
  // let each of them go out only once per chunk.
  for (genvar h = 0; h < 2; h++) begin : g_loaded
    wire left = !half_free_reg[h] && !(chunk_open && (load_half == h[0]));
    wire b_in = b_sent_sh[h] || (ld_tile_b && (ld_half == h[0]));
    wire sb_in = sb_sent_sh[h] || (ld_scale_b && (ld_half == h[0]));
    wire idx_in = idx_sent_sh[h] || (ld_index && (ld_half == h[0]));

    a_chunk_loads_sent :
    assert property (@(posedge clk) !live || !left ||
                     (a_sent_sh[h] && b_in && (!mx_half_reg[h] || (sa_sent_sh[h] && sb_in)) &&
                      (!sparse_half_reg[h] || idx_in)));
  end

  // An MX step finds both scale loads of its half taken
  a_step_scale_loads :
  assert property (@(posedge clk) !live || !m_step_valid || !fmt_is_mx(step_fmt_a) ||
                   (sa_sent_sh[m_step_half] && sb_sent_sh[m_step_half]));

  // Drain row slots, four, taken in turn by the first final step of each
  // sub-tile row. The walker's busy bits and slot run one step ahead of the
  // shadow.
  a_drain_busy_matches :
  assert property (@(posedge clk) !live || (u_step.busy_reg == (drain_busy_sh | final_slot)));

  a_drain_slot_matches :
  assert property (@(posedge clk) !live ||
                   (u_step.drain_slot_reg == drain_slot_sh + 2'(m_step_valid && m_step_tag[T_ROWEND])));

  a_final_slot_free :
  assert property (@(posedge clk) !live || (final_slot & drain_busy_sh) == '0);

  // Invariants on the walkers' own registers, read by hierarchical name
  wire [1:0] held_par = {u_step.par_reg[1], u_step.par_reg[0]};
  wire [1:0] held_need = {u_step.need_prm_reg[1], u_step.need_prm_reg[0]};
  wire [3:0] held_init = {u_step.init_reg[1], u_step.init_reg[0]};

  for (genvar h = 0; h < 2; h++) begin : g_held
    a_held_parity :
    assert property (@(posedge clk) !live || !chunk_held[h] ||
                     (prm_busy_sh[held_par[h]] && prm_busy_reg[held_par[h]] && !blk_end_sh[held_par[h]] &&
                      (held_need[h] == ((held_init[2*h+:2] == INIT_BIAS) || prm_needed_sh[held_par[h]]))));
  end

  wire [1:0] held_last = {u_step.last_reg[1], u_step.last_reg[0]};
  wire walk_half = u_step.half_reg;
  wire step_blkend = m_step_valid && m_step_tag[T_ROWEND] && m_step_tag[T_BLKEND];

  wire both_held = chunk_held == 2'b11;
  wire only_walk_held = chunk_held[walk_half] && !chunk_held[!walk_half];

  a_loader_walker_half :
  assert property (@(posedge clk) !live ||
                   (load_half == (chunk_open ? (walk_half ^ both_held) : (walk_half ^ only_walk_held))));

  a_walk_order :
  assert property (@(posedge clk) !live || !chunk_held[!walk_half] || chunk_held[walk_half]);

  a_one_block_end :
  assert property (@(posedge clk) !live || (chunk_held != 2'b11) || (held_par[0] != held_par[1]) ||
                   !held_last[walk_half]);

  a_block_end_released :
  assert property (@(posedge clk) !live || !step_blkend ||
                   ((!chunk_held[0] || (held_par[0] != step_par)) &&
                    (!chunk_held[1] || (held_par[1] != step_par))));

  wire prm_state = u_load.state_reg == u_load.LS_PARAM;
  wire block_state = u_load.state_reg == u_load.LS_BLOCK;
  wire load_par = u_load.par_reg;

  a_param_state :
  assert property (@(posedge clk) !live || !prm_state ||
                   (prm_busy_reg[load_par] && !prm_done_reg[load_par] &&
                    !(ld_param && (ld_half == load_par)) &&
                    ((prm_busy_sh[load_par] && !prm_sent_sh[load_par]) ||
                     (m_blk_valid && (m_blk_par == load_par)))));

  wire load_active = u_load.state_reg != u_load.LS_IDLE;
  wire load_needs_out = u_load.fmt_d_reg != OUT_INT32;
  wire chunk_state = (u_load.state_reg == u_load.LS_CHUNK) || chunk_open;

  a_load_need :
  assert property (@(posedge clk) !live || !load_active ||
                   (u_load.need_prm_reg == ((u_load.init_reg == INIT_BIAS) || load_needs_out)));

  a_blk_info_job :
  assert property (@(posedge clk) !live || !m_blk_valid ||
                   (load_active && !block_state && (m_blk_par == load_par) &&
                    (m_blk_info[PJ_FMT_D+:FMT_W] == u_load.fmt_d_reg)));

  a_chunk_parity :
  assert property (@(posedge clk) !live || !(chunk_state || prm_state) ||
                   (prm_busy_reg[load_par] &&
                    ((prm_busy_sh[load_par] && !blk_end_sh[load_par] &&
                      (prm_needed_sh[load_par] == load_needs_out)) ||
                     (m_blk_valid && (m_blk_par == load_par)))));

  for (genvar h = 0; h < 2; h++) begin : g_ahead
    a_loader_ahead :
    assert property (@(posedge clk) !live || !(chunk_state || prm_state) || !chunk_held[h] ||
                     (held_par[h] != load_par) || !held_last[h] ||
                     (chunk_open && (load_half == h[0])));
  end

  a_loader_ahead_step :
  assert property (@(posedge clk) !live || !(chunk_state || prm_state) || !step_blkend ||
                   (step_par != load_par));

  a_load_b_chunk :
  assert property (@(posedge clk) !live || !chunk_open ||
                   (chunk_held[load_half] && (held_par[load_half] == load_par) &&
                    (held_last[load_half] == (u_load.c_reg == u_load.c_last_reg))));

  a_loop_bounds :
  assert property (@(posedge clk) !live || !load_active ||
                   ((u_load.c_reg <= u_load.c_last_reg) && (u_load.bi_reg <= u_load.bi_last_reg) &&
                    (u_load.bj_reg <= u_load.bj_last_reg) &&
                    (u_load.batch_reg <= u_load.batch_last_reg)));

  // The convolution position walker stays in its states
  a_conv_state :
  assert property (@(posedge clk) !live || (u_load.u_conv.state_reg <= u_load.u_conv.CV_TAP));

  a_param_pending :
  assert property (@(posedge clk) !live || !ld_param ||
                   ((u_load.state_reg == u_load.LS_CHUNK) && (ld_half == load_par) && (!m_blk_valid || late_sh)));

  a_blk_pending :
  assert property (@(posedge clk) !live || !m_blk_valid ||
                   (prm_busy_reg[m_blk_par] && (!prm_done_reg[m_blk_par] || late_sh) &&
                    (m_blk_par != load_par || !block_state)));

  // Parameters
  a_prm_busy_matches :
  assert property (@(posedge clk) !live || ((prm_busy_sh & ~prm_busy_reg) == 2'b00));

  a_prm_done_matches :
  assert property (@(posedge clk) !live || ((prm_done_reg & ~prm_done_sh) == 2'b00));

  a_step_parameters :
  assert property (@(posedge clk) !live || !m_step_valid ||
                   (prm_busy_sh[step_par] && (!step_needs_prm || prm_done_sh[step_par])));

  a_block_parity_free :
  assert property (@(posedge clk) !live || !m_blk_valid ||
                   (prm_busy_sh[m_blk_par] && !announced_sh[m_blk_par] && (m_blk_par == load_par)));

  a_param_load_owned :
  assert property (@(posedge clk) !live || !ld_param ||
                   (prm_busy_sh[ld_half] && !prm_sent_sh[ld_half]));


  // Accumulator spacing
  logic [MIN_GAP-1:1] hist_valid;
  logic [MIN_GAP-1:1][2*SUB_W-1:0] hist_entry;

  always_ff @(posedge clk) begin
    if (!live) begin
      hist_valid <= '0;
    end else begin
      hist_valid[1] <= m_step_valid;
      hist_entry[1] <= {step_ti, step_tj};
      for (int d = 2; d < MIN_GAP; d++) begin
        hist_valid[d] <= hist_valid[d-1];
        hist_entry[d] <= hist_entry[d-1];
      end
    end
  end

  for (genvar d = 1; d < MIN_GAP; d++) begin : g_spacing
    a_entry_spacing :
    assert property (@(posedge clk) !live || !m_step_valid || !hist_valid[d] ||
                     (hist_entry[d] != {step_ti, step_tj}));
  end


  // Prior C shadow state
  localparam integer SINCE_W = $clog2(PRIOR_GAP + 1);
  logic prior_pend_sh;
  logic prior_half_sh;
  logic [1:0] prior_done_sh;
  logic [SINCE_W-1:0] since_init_sh;
  logic ld_wait_sh;

  // A command first offered in this cycle
  wire ld_prior_new = ld_prior && !ld_wait_sh;

  always_ff @(posedge clk) begin
    if (!live) begin
      ld_wait_sh <= 1'b0;
      prior_pend_sh <= 1'b0;
      prior_half_sh <= 1'b0;
      prior_done_sh <= '0;
      since_init_sh <= SINCE_W'(PRIOR_GAP);
    end else begin
      ld_wait_sh <= m_ld_valid && !m_ld_ready;
      if (ld_take && ld_prior) begin
        prior_pend_sh <= 1'b1;
        prior_half_sh <= ld_half;
      end else if (s_ld_cdone_valid) begin
        prior_pend_sh <= 1'b0;
      end
      for (int h = 0; h < 2; h++) begin
        if (release_valid && release_half == h[0]) prior_done_sh[h] <= 1'b0;
        else if (s_ld_cdone_valid && prior_half_sh == h[0]) prior_done_sh[h] <= 1'b1;
      end
      if (m_step_valid && m_step_tag[T_INIT]) since_init_sh <= SINCE_W'(1);
      else if (int'(since_init_sh) < PRIOR_GAP) since_init_sh <= since_init_sh + 1'b1;
    end
  end

  a_prior_done_matches :
  assert property (@(posedge clk) !live || (prior_done_reg == prior_done_sh));

  a_prior_one_pending :
  assert property (@(posedge clk) !live || !ld_prior || !prior_pend_sh);

  a_prior_half_matches :
  assert property (@(posedge clk) !live || !prior_pend_sh || (prior_half_reg == prior_half_sh));

  a_prior_free_clear :
  assert property (@(posedge clk) !live || ((half_free_reg & prior_done_reg) == 2'b00));

  // An LD_PRIOR on the bus names the waiting first chunk, and the loader is between chunks
  wire [1:0] held_need_prior = {u_step.need_prior_reg[1], u_step.need_prior_reg[0]};

  a_prior_on_bus :
  assert property (@(posedge clk) !live || !ld_prior ||
                   (chunk_held[ld_half] && held_need_prior[ld_half] && !prior_done_reg[ld_half] &&
                    !chunk_open && !prior_pend_sh));

  a_prior_state_chunk :
  assert property (@(posedge clk) !live || !(chunk_open && u_load.prior_here) ||
                   (held_need_prior[load_half] && !prior_done_reg[load_half] &&
                    !(prior_pend_sh && (prior_half_sh == load_half))));

  a_prior_state_here :
  assert property (@(posedge clk) !live || !prior_next || u_load.prior_here);

  a_prior_pend_held :
  assert property (@(posedge clk) !live || !prior_pend_sh ||
                   (chunk_held[prior_half_sh] && held_need_prior[prior_half_sh] &&
                    !prior_done_reg[prior_half_sh] && prior_wait_reg));

  a_prior_wait_matches :
  assert property (@(posedge clk) !live || (prior_wait_reg == prior_pend_sh));

  // C written flags. A flag is set only while its load is out, and all are
  // clear by the time the next load is out, so no flag outlives its block.
  wire step_need_prior = u_step.need_prior_reg[u_step.half_reg];

  a_written_clear :
  assert property (@(posedge clk) !live || prior_pend_sh || (u_step.written_reg == '0) ||
                   u_step.prior_complete);

  // A first update of a prior C block issues only with its entry's flag or
  // all of the block's C, and no other step ever waits on a flag
  a_written_first :
  assert property (@(posedge clk) !live || !u_step.issue || !step_need_prior || !u_step.first_update ||
                   u_step.written_reg[u_step.cur_entry] || prior_done_reg[u_step.half_reg]);

  a_written_final_free :
  assert property (@(posedge clk) !live || !u_step.active || !u_step.last_update || u_step.first_update ||
                   u_step.prior_first_ok);

  a_load_mx_fmt :
  assert property (@(posedge clk) !live || !load_active ||
                   (u_load.mx_reg == fmt_is_mx(u_load.fmt_a_reg)));

  a_load_sparse_fmt :
  assert property (@(posedge clk) !live || !load_active || !u_load.sparse_reg ||
                   (!u_load.mx_reg && !u_load.wide_reg && !u_load.fp4_reg && !u_load.trans_reg));

  // Step and block shape, stall causes and the command handshakes, written
  // as single expressions so that the proof takes them too
  a_block_shape :
  assert property (@(posedge clk) !live || !m_blk_valid ||
                   ((m_blk_info[PJ_ROWS+:ROWS_W] != '0) && (int'(m_blk_info[PJ_ROWS+:ROWS_W]) <= BLK) &&
                    (m_blk_info[PJ_COLS+:ROWS_W] != '0) && (int'(m_blk_info[PJ_COLS+:ROWS_W]) <= BLK)));

  a_one_stall_cause :
  assert property (@(posedge clk) !live || !(stall_load && stall_drain));

  logic ld_held_reg;
  logic st_held_reg;
  logic [LCMD_W-1:0] ld_cmd_last_reg;
  logic [SCMD_W-1:0] st_cmd_last_reg;

  always_ff @(posedge clk) begin
    ld_held_reg <= live && m_ld_valid && !m_ld_ready;
    st_held_reg <= live && m_st_valid && !m_st_ready;
    ld_cmd_last_reg <= m_ld_cmd;
    st_cmd_last_reg <= m_st_cmd;
  end

  a_ld_stable :
  assert property (@(posedge clk) !live || !ld_held_reg || (m_ld_valid && (m_ld_cmd == ld_cmd_last_reg)));

  // The step tag, the store queue, the idle flag and the convolution walker
  // need invariants that the proof does not have, so these run in simulation
  // only
`ifndef FORMAL
  a_idle_quiet :
  assert property (@(posedge clk) !live || !seq_idle || (!m_step_valid && !m_ld_valid && !m_st_valid));

  // Other jobs never wait for the convolution walker
  a_conv_idle :
  assert property (@(posedge clk) !live || (u_load.state_reg == u_load.LS_IDLE) || u_load.conv_reg ||
                   u_load.conv_ready);

  a_step_shape :
  assert property (@(posedge clk) !live || !m_step_valid ||
                   ((m_step_aload == (step_tj == '0)) &&
                    (!m_step_tag[T_KHALF] || fmt_is_wide(step_fmt_a)) &&
                    (m_step_tag[T_ROWM+:LANES] != '0) && (m_step_tag[T_COLM+:LANES] != '0) &&
                    (!m_step_tag[T_ROWEND] || step_final) &&
                    (!m_step_tag[T_BLKEND] || m_step_tag[T_ROWEND]) &&
                    (!m_step_tag[T_SPZHI] || step_sparse) &&
                    (!step_sparse || ((int'(m_step_k) < SSLICES) && !m_step_tag[T_KHALF]))));

  a_st_stable :
  assert property (@(posedge clk) !live || !st_held_reg || (m_st_valid && (m_st_cmd == st_cmd_last_reg)));

  // A job taken before its extension record is in sends no scale load, ends
  // no chunk and announces no block until the record has been taken, and the
  // store queue kept room for the held announcement
  a_record_wait :
  assert property (@(posedge clk) !live || !u_load.ext_wait_reg ||
                   (!u_load.scale_a_go && !u_load.scale_b_go && !u_load.chunk_done &&
                    !u_load.announce));

  a_record_half :
  assert property (@(posedge clk) !live || !u_step.issue || !record_wait || !record_half_reg[u_step.half_reg]);

  // Every block is announced no later than its first step
  a_announced_first :
  assert property (@(posedge clk) !live || !m_step_valid || announced_sh[step_par] ||
                   (m_blk_valid && (m_blk_par == step_par)));

  a_announce_room :
  assert property (@(posedge clk) !live || !u_load.announce || u_load.store_ready);

  // A 16-bit last slice of 8 elements or fewer issues no step for its second half
  a_short_slice :
  assert property (@(posedge clk) !live || !u_step.issue || !u_step.khalf_reg || !u_step.k_end ||
                   !u_step.k_short_reg[u_step.half_reg]);
`endif

  a_job_reset_closed :
  assert property (@(posedge clk) rst_n || !s_job_ready);

  // What the neighbours must respect, assumed in a formal run
`ifdef FORMAL
  logic formal_started = 1'b0;
  always_ff @(posedge clk) formal_started <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk) formal_started || !rst_n);

  c_final_step :
  cover property (@(posedge clk) live && m_step_valid && step_final);

  c_both_halves_released :
  cover property (@(posedge clk) live && release_valid && release_half && !a_sent_sh[0]);

  c_sparse_aload :
  cover property (@(posedge clk) live && step_aload_valid && step_sparse && pre_last_sh);

  c_sparse_after_dense :
  cover property (@(posedge clk) live && m_step_valid && step_sparse && sparse_half_reg[m_step_half] &&
                  !sparse_half_reg[!m_step_half] && chunk_held[!m_step_half]);

  c_load_while_computing :
  cover property (@(posedge clk) live && ld_take && ld_tile_a && m_step_valid &&
                  (ld_half != m_step_half));

  m_bdone_expected :
  assume property (@(posedge clk) !live || !s_ld_bdone_valid ||
                   (b_sent_sh[s_ld_bdone_half] && !b_done_sh[s_ld_bdone_half]));

  m_agrp_expected :
  assume property (@(posedge clk) !live || !s_ld_agrp_valid ||
                   (a_sent_sh[s_ld_agrp_half] && (int'(a_groups_sh[s_ld_agrp_half]) < SUB)));

  m_pdone_expected :
  assume property (@(posedge clk) !live || !s_ld_pdone_valid ||
                   (prm_busy_sh[s_ld_pdone_par] && prm_sent_sh[s_ld_pdone_par] && !prm_done_sh[s_ld_pdone_par]));

  m_prm_free_expected :
  assume property (@(posedge clk) !live || !s_prm_free_valid || (prm_busy_sh[s_prm_free_par] && blk_end_sh[s_prm_free_par]));

  m_drain_free_expected :
  assume property (@(posedge clk) !live || ((s_drain_free & ~SUB'(drain_busy_sh)) == '0));

  m_cdone_expected :
  assume property (@(posedge clk) !live || !s_ld_cdone_valid || prior_pend_sh);

  m_pc_done_expected :
  assume property (@(posedge clk) !live || !s_pc_done || prior_pend_sh);

  m_sparse_job :
  assume property (@(posedge clk) !live || !s_job_valid || !s_job_data[J_SPARSE] || sparse_job_ok);

  m_sdone_expected :
  assume property (@(posedge clk) !live || !s_ld_sdone_valid ||
                   (s_ld_sdone_half ? (s_count_sh[1] < scales_sent_1) : (s_count_sh[0] < scales_sent_0)));
`else
  a_bdone_expected :
  assert property (@(posedge clk) !live || !s_ld_bdone_valid ||
                   (b_sent_sh[s_ld_bdone_half] && !b_done_sh[s_ld_bdone_half]));

  a_agrp_expected :
  assert property (@(posedge clk) !live || !s_ld_agrp_valid ||
                   (a_sent_sh[s_ld_agrp_half] && (int'(a_groups_sh[s_ld_agrp_half]) < SUB)));

  a_pdone_expected :
  assert property (@(posedge clk) !live || !s_ld_pdone_valid ||
                   (prm_busy_sh[s_ld_pdone_par] && prm_sent_sh[s_ld_pdone_par] && !prm_done_sh[s_ld_pdone_par]));

  a_prm_free_expected :
  assert property (@(posedge clk) !live || !s_prm_free_valid || (prm_busy_sh[s_prm_free_par] && blk_end_sh[s_prm_free_par]));

  a_drain_free_expected :
  assert property (@(posedge clk) !live || ((s_drain_free & ~SUB'(drain_busy_sh)) == '0));

  a_cdone_expected :
  assert property (@(posedge clk) !live || !s_ld_cdone_valid || prior_pend_sh);

  // The entry reports of a load reach the walker no later than its cdone
  a_pc_done_expected :
  assert property (@(posedge clk) !live || !s_pc_done || prior_pend_sh);

  a_sparse_job :
  assert property (@(posedge clk) !live || !s_job_valid || !s_job_data[J_SPARSE] || sparse_job_ok);

  a_sdone_expected :
  assert property (@(posedge clk) !live || !s_ld_sdone_valid ||
                   (s_ld_sdone_half ? (s_count_sh[1] < scales_sent_1) : (s_count_sh[0] < scales_sent_0)));
`endif

  // The remaining checks use sequence operators that the formal front end does not take
`ifndef FORMAL
  // Prior C, checked in simulation only: the LD_PRIOR of a block waits until
  // the other half holds no first chunk and PRIOR_GAP cycles have passed
  // since the last first update. A first update from prior C follows the
  // report of its entry or the cdone, and the half of a block whose C is
  // still out is not released.
  logic [SUB*SUB-1:0] reported_sh;

  always_ff @(posedge clk) begin
    if (!live || (ld_take && ld_prior)) reported_sh <= '0;
    else if (s_pc_done) reported_sh[s_pc_entry] <= 1'b1;
  end

  a_prior_hold :
  assert property (@(posedge clk) !live || !release_valid || !prior_pend_sh ||
                   (release_half != prior_half_sh));

  a_prior_init_reported :
  assert property (@(posedge clk) !live || !m_step_valid || !m_step_tag[T_INIT] ||
                   (m_step_tag[T_INITSEL+:2] != INIT_PRIOR) || prior_done_sh[m_step_half] ||
                   reported_sh[{step_ti, step_tj}]);

  c_prior_init_early :
  cover property (@(posedge clk) live && m_step_valid && m_step_tag[T_INIT] &&
                  (m_step_tag[T_INITSEL+:2] == INIT_PRIOR) && !prior_done_sh[m_step_half]);

  a_prior_first_left :
  assert property (@(posedge clk) !live || !ld_prior_new ||
                   !(chunk_held[!ld_half] && u_step.first_reg[!ld_half]));

  a_prior_gap :
  assert property (@(posedge clk) !live || !ld_prior_new || (int'(since_init_sh) >= PRIOR_GAP));

  // A lines are read on the first step of a sweep and reused by the rest of it
  logic [SLICE_W-1:0] sweep_k;
  logic sweep_half;

  always_ff @(posedge clk) begin
    if (m_step_valid && m_step_aload) begin
      sweep_k <= m_step_k;
      sweep_half <= m_step_half;
    end
  end

  a_sweep_slice :
  assert property (@(posedge clk) disable iff (!live)
      m_step_valid && !m_step_aload |-> (m_step_k == sweep_k) && (m_step_half == sweep_half));

  // Jobs are reported done in the order they were taken
  logic [JOB_W-1:0] order_job[ORDER_DEPTH];
  logic [$clog2(ORDER_DEPTH):0] order_wr;
  logic [$clog2(ORDER_DEPTH):0] order_rd;

  always_ff @(posedge clk) begin
    if (!live) begin
      order_wr <= '0;
      order_rd <= '0;
    end else begin
      if (s_job_valid && s_job_ready && !job_update) begin
        order_job[order_wr[$clog2(ORDER_DEPTH)-1:0]] <= s_job_data[J_JOB+:JOB_W];
        order_wr <= order_wr + 1'b1;
      end
      if (m_done_valid) order_rd <= order_rd + 1'b1;
    end
  end

  logic store_job_known;
  logic [$clog2(ORDER_DEPTH):0] order_used;
  logic [$clog2(ORDER_DEPTH)-1:0] order_slot;

  always_comb begin
    store_job_known = 1'b0;
    order_used = order_wr - order_rd;
    for (int i = 0; i < ORDER_DEPTH; i++) begin
      order_slot = order_rd[$clog2(ORDER_DEPTH)-1:0] + i[$clog2(ORDER_DEPTH)-1:0];
      if (i < int'(order_used) && order_job[order_slot] == s_st_done_job) store_job_known = 1'b1;
    end
  end

  a_store_done_known :
  assert property (@(posedge clk) disable iff (!live) s_st_done_valid |-> store_job_known);

  a_done_in_order :
  assert property (@(posedge clk) disable iff (!live)
      m_done_valid |-> (order_wr != order_rd) &&
      (m_done_job == order_job[order_rd[$clog2(
      ORDER_DEPTH
  )-1:0]]));

  // Addresses and positions of every load and store, recomputed from the job
  // as taken, the walker's loop indices and closed formulas
  typedef logic [63:0] u64_t;
  u64_t job_a;
  u64_t job_b;
  u64_t job_d;
  u64_t job_sa;
  u64_t job_sb;
  u64_t job_sd;
  u64_t job_a_stride;
  u64_t job_b_stride;
  u64_t job_d_stride;
  u64_t job_sa_stride;
  u64_t job_sb_stride;
  u64_t job_sd_stride;
  u64_t job_b_blk;
  u64_t job_b_chunk;
  u64_t job_sb_blk;
  u64_t job_sb_chunk;
  u64_t job_bstr[6];
  u64_t job_k;
  int job_opcode;
  int job_fmt;
  int job_fmt_d;
  bit job_bkn;
  bit job_sparse;
  bit [JOB_W-1:0] job_id;

  always_ff @(posedge clk) begin
    if (s_job_valid && s_job_ready) begin
      job_id <= s_job_data[J_JOB+:JOB_W];
      job_a <= u64_t'(s_job_data[J_A_ADDR+:AXI_AW]);
      job_b <= u64_t'(s_job_data[J_B_ADDR+:AXI_AW]);
      job_d <= u64_t'(s_job_data[J_D_ADDR+:AXI_AW]);
      job_sa <= u64_t'(s_job_data[J_SA_ADDR+:AXI_AW]);
      job_sb <= u64_t'(s_job_data[J_SB_ADDR+:AXI_AW]);
      job_sd <= u64_t'(s_job_data[J_SD_ADDR+:AXI_AW]);
      job_a_stride <= u64_t'(s_job_data[J_A_STRIDE+:32]);
      job_b_stride <= u64_t'(s_job_data[J_B_STRIDE+:32]);
      job_d_stride <= u64_t'(s_job_data[J_D_STRIDE+:32]);
      job_sa_stride <= u64_t'(s_job_data[J_SA_STRIDE+:32]);
      job_sb_stride <= u64_t'(s_job_data[J_SB_STRIDE+:32]);
      job_sd_stride <= u64_t'(s_job_data[J_SD_STRIDE+:32]);
      job_b_blk <= u64_t'(s_job_data[J_B_BLKSTR+:32]);
      job_b_chunk <= u64_t'(s_job_data[J_B_CHKSTR+:32]);
      job_sb_blk <= u64_t'(s_job_data[J_SB_BLKSTR+:32]);
      job_sb_chunk <= u64_t'(s_job_data[J_SB_CHKSTR+:32]);
      job_bstr[0] <= u64_t'(s_job_data[J_A_BSTR+:32]);
      job_bstr[1] <= u64_t'(s_job_data[J_B_BSTR+:32]);
      job_bstr[2] <= u64_t'(s_job_data[J_D_BSTR+:32]);
      job_bstr[3] <= u64_t'(s_job_data[J_SA_BSTR+:32]);
      job_bstr[4] <= u64_t'(s_job_data[J_SB_BSTR+:32]);
      job_bstr[5] <= u64_t'(s_job_data[J_SD_BSTR+:32]);
      job_k <= u64_t'(s_job_data[J_K+:KDIM_W]);
      job_opcode <= int'(s_job_data[J_OPCODE+:4]);
      job_fmt <= int'(s_job_data[J_FMT_A+:FMT_W]);
      job_fmt_d <= int'(s_job_data[J_FMT_D+:FMT_W]);
      job_bkn <= s_job_data[J_BKN];
      job_sparse <= s_job_data[J_SPARSE];
    end
  end

  wire job_attn = (job_opcode == OP_ATTN_QK) || (job_opcode == OP_ATTN_PV);
  wire job_conv = job_opcode == OP_CONV;
  wire job_trans = (job_opcode == OP_ATTN_PV) || job_bkn;
  wire job_fp4 = (job_fmt == FMT_FP4) || (job_fmt == FMT_MXFP4);
  wire job_wide = fmt_is_wide(FMT_W'(job_fmt));
  wire u64_t chunk_elems = job_fp4 ? u64_t'(2 * CHUNK_BYTES) : job_wide ? u64_t'(CHUNK_BYTES / 2) :
      u64_t'(CHUNK_BYTES);
  // The walker may move on in the cycle it issues the last command of a
  // chunk, so loads are checked against its position at issue
  u64_t issue_batch;
  u64_t issue_bi;
  u64_t issue_bj;
  u64_t issue_c;
  u64_t issue_cols;

  always_ff @(posedge clk) begin
    if (u_load.ld_go) begin
      issue_batch <= u64_t'(u_load.batch_reg);
      issue_bi <= u64_t'(u_load.bi_reg);
      issue_bj <= u64_t'(u_load.bj_reg);
      issue_c <= u64_t'(u_load.c_reg);
      issue_cols <= u64_t'(u_load.cols);
    end
  end

  wire u64_t walk_batch = m_ld_valid ? issue_batch : u64_t'(u_load.batch_reg);
  wire u64_t walk_bi = m_ld_valid ? issue_bi : u64_t'(u_load.bi_reg);
  wire u64_t walk_bj = m_ld_valid ? issue_bj : u64_t'(u_load.bj_reg);
  wire u64_t walk_c = m_ld_valid ? issue_c : u64_t'(u_load.c_reg);
  wire u64_t walk_cols = m_ld_valid ? issue_cols : u64_t'(u_load.cols);
  wire u64_t k0 = walk_c * chunk_elems;
  wire u64_t n0 = walk_bj * u64_t'(BLK);
  wire u64_t m0 = walk_bi * u64_t'(BLK);
  wire u64_t addr_mask = (u64_t'(1) << AXI_AW) - 1;

  // The last command of a job can still wait for the DMA after the walker
  // has taken the next job, so the job fields below apply to its own loads only
  wire ld_this_job = m_ld_cmd[L_JOB+:JOB_W] == job_id;

  function automatic u64_t col_bytes(u64_t cols, int fmt);
    if ((fmt == FMT_FP4) || (fmt == FMT_MXFP4)) return (cols + 1) / 2;
    if (fmt_is_wide(FMT_W'(fmt))) return 2 * cols;
    return cols;
  endfunction

  function automatic u64_t out_bytes(u64_t cols, int fmt_d);
    case (fmt_d)
      OUT_INT32, OUT_FP32: return 4 * cols;
      OUT_FP16, OUT_BF16: return 2 * cols;
      OUT_MXFP4: return (cols + 1) / 2;
      default: return cols;
    endcase
  endfunction

  wire u64_t ld_addr = u64_t'(m_ld_cmd[L_ADDR+:AXI_AW]);
  wire ld_conv = m_ld_cmd[L_FLAGS+LF_CONV];
  wire ld_trans = m_ld_cmd[L_FLAGS+LF_TRANS];
  wire u64_t a_expect = (job_a + walk_batch * job_bstr[0] + m0 * job_a_stride + walk_c * CHUNK_BYTES) & addr_mask;
  wire u64_t sa_expect = (job_sa + walk_batch * job_bstr[3] + m0 * job_sa_stride +
      walk_c * (chunk_elems / 32)) & addr_mask;
  wire u64_t b_batch = job_b + walk_batch * job_bstr[1];
  wire u64_t sb_batch = job_sb + walk_batch * job_bstr[4];
  wire u64_t b_expect = (job_trans ? b_batch + k0 * job_b_stride + col_bytes(n0, job_fmt) :
      (job_opcode == OP_ATTN_QK) ? b_batch + n0 * job_b_stride + walk_c * CHUNK_BYTES :
      b_batch + walk_bj * job_b_blk + walk_c * job_b_chunk) & addr_mask;
  wire u64_t sb_expect = (job_trans ? sb_batch + (k0 / 32) * job_sb_stride + n0 :
      sb_batch + walk_bj * job_sb_blk + walk_c * job_sb_chunk) & addr_mask;

  a_load_a_address :
  assert property (@(posedge clk) disable iff (!live)
      (ld_tile_a && ld_this_job) |-> (ld_conv == job_conv) && !ld_trans &&
      (ld_addr == (job_conv ? job_a : a_expect)));

  a_load_b_address :
  assert property (@(posedge clk) disable iff (!live)
      (ld_tile_b && ld_this_job) |-> (ld_trans == job_trans) && !ld_conv && (ld_addr == b_expect) &&
      (!ld_trans || !m_ld_cmd[L_FLAGS+LF_NIBBLE]));

  a_load_scale_a_address :
  assert property (@(posedge clk) disable iff (!live)
      (ld_scale_a && ld_this_job) |-> !ld_trans && (ld_conv == job_conv) &&
      (ld_addr == (job_conv ? job_sa : sa_expect)));

  a_load_scale_b_address :
  assert property (@(posedge clk) disable iff (!live)
      (ld_scale_b && ld_this_job) |-> !ld_conv && (ld_trans == job_trans) && (ld_addr == sb_expect));

  // A transposed B tile has the chunk's K rows and the block's column bytes
  wire u64_t k_left = job_k - k0;
  wire u64_t k_rows = (k_left < chunk_elems) ? k_left : chunk_elems;

  a_load_trans_shape :
  assert property (@(posedge clk) disable iff (!live)
      (ld_tile_b && ld_trans && ld_this_job) |->
      (u64_t'(m_ld_cmd[L_ROWS+:LROWS_W]) == k_rows) &&
      (u64_t'(m_ld_cmd[L_BYTES+:LBYTES_W]) == col_bytes(walk_cols, job_fmt)) &&
      (u64_t'(m_ld_cmd[L_STRIDE+:32]) == job_b_stride));

  // Sparse B: the value tile keeps two bytes of every group of four K
  // positions of the chunk and the index tile one byte per eight, both in
  // the Bt address form of weights with the job's own strides
  wire u64_t sb_weights = (sb_batch + walk_bj * job_sb_blk + walk_c * job_sb_chunk) & addr_mask;

  a_load_sparse_b_shape :
  assert property (@(posedge clk) disable iff (!live)
      (ld_tile_b && job_sparse && ld_this_job) |->
      (u64_t'(m_ld_cmd[L_ROWS+:LROWS_W]) == walk_cols) &&
      (u64_t'(m_ld_cmd[L_BYTES+:LBYTES_W]) == 2 * ((k_rows + 3) / 4)) &&
      (u64_t'(m_ld_cmd[L_STRIDE+:32]) == job_b_stride) && !m_ld_cmd[L_FLAGS+LF_NIBBLE]);

  a_load_index :
  assert property (@(posedge clk) disable iff (!live)
      (ld_index && ld_this_job) |-> job_sparse && (ld_addr == sb_weights) &&
      (u64_t'(m_ld_cmd[L_ROWS+:LROWS_W]) == walk_cols) &&
      (u64_t'(m_ld_cmd[L_BYTES+:LBYTES_W]) == (k_rows + 7) / 8) &&
      (u64_t'(m_ld_cmd[L_STRIDE+:32]) == job_sb_stride) && (m_ld_cmd[L_FLAGS+:LFLAGS_W] == '0) &&
      (m_ld_cmd[LCMD_W-1:L_CV_B] == '0));

  a_load_trans_scale_shape :
  assert property (@(posedge clk) disable iff (!live)
      (ld_scale_b && ld_trans && ld_this_job) |->
      (u64_t'(m_ld_cmd[L_ROWS+:LROWS_W]) == (k_rows + 31) / 32) &&
      (u64_t'(m_ld_cmd[L_BYTES+:LBYTES_W]) == walk_cols));

  // Convolution: the pixel of the block row's first row and the tap and
  // offset of the chunk's first K byte
  wire u64_t cv_b = u64_t'(m_ld_cmd[L_CV_B+:BATCH_W]);
  wire u64_t cv_oy = u64_t'(m_ld_cmd[L_CV_OY+:DIM_W]);
  wire u64_t cv_ox = u64_t'(m_ld_cmd[L_CV_OX+:DIM_W]);
  wire u64_t cv_oh = u64_t'(m_ld_cmd[L_CV_OH+:DIM_W]);
  wire u64_t cv_ow = u64_t'(m_ld_cmd[L_CV_OW+:DIM_W]);
  wire u64_t cv_tap = u64_t'(m_ld_cmd[L_CV_R+:GEO_W]) * u64_t'(m_ld_cmd[L_CV_KS+:GEO_W]) +
      u64_t'(m_ld_cmd[L_CV_S+:GEO_W]);
  wire u64_t cv_c0 = u64_t'(m_ld_cmd[L_CV_C0+:CVB_W]);
  wire u64_t cv_tbytes = u64_t'(m_ld_cmd[L_CV_TBYTES+:CVB_W]);
  wire u64_t cv_cbytes = u64_t'(m_ld_cmd[L_CV_CBYTES+:CVB_W]);
  wire u64_t cv_start = (ld_kind == LD_A) ? k0 * u64_t'(CHUNK_BYTES) / chunk_elems : k0 / 32;

  a_conv_position :
  assert property (@(posedge clk) disable iff (!live)
      ((ld_tile_a || ld_scale_a) && ld_conv && ld_this_job) |->
      (cv_ox < cv_ow) && (cv_oy < cv_oh) && (((cv_b * cv_oh + cv_oy) * cv_ow + cv_ox) == m0) &&
      (u64_t'(m_ld_cmd[L_CV_S+:GEO_W]) < u64_t'(m_ld_cmd[L_CV_KS+:GEO_W])) &&
      (cv_c0 < cv_tbytes) && (cv_cbytes <= cv_tbytes) && (cv_tap * cv_tbytes + cv_c0 == cv_start));

  a_conv_fields_clear :
  assert property (@(posedge clk) disable iff (!live)
      (m_ld_valid && !ld_conv && !ld_trans) |-> (m_ld_cmd[LCMD_W-1:L_CV_B] == '0));

  a_trans_fields :
  assert property (@(posedge clk) disable iff (!live)
      (m_ld_valid && ld_trans && ld_this_job) |->
      (u64_t'(m_ld_cmd[L_CV_PIX+:CVB_W]) == (job_fp4 ? 0 : job_wide ? 2 : 1)) &&
      (u64_t'(m_ld_cmd[L_CV_CBYTES+:CVB_W]) == walk_cols));

  // Stores go to the block's first row and column of its batch entry
  wire [SCMD_W-1:0] store_in = u_load.store_cmd;
  wire u64_t blk_batch = u64_t'(u_load.batch_reg);
  wire u64_t blk_m0 = u64_t'(u_load.bi_reg) * u64_t'(BLK);
  wire u64_t blk_n0 = u64_t'(u_load.bj_reg) * u64_t'(BLK);
  wire u64_t d_expect = (job_d + blk_batch * job_bstr[2] + blk_m0 * job_d_stride +
      out_bytes(blk_n0, job_fmt_d)) & addr_mask;
  wire u64_t sd_expect = (job_sd + blk_batch * job_bstr[5] + blk_m0 * job_sd_stride + blk_n0 / 32) &
      addr_mask;

  a_store_address :
  assert property (@(posedge clk) disable iff (!live)
      u_load.block_go |-> (u64_t'(store_in[S_ADDR+:AXI_AW]) == d_expect) &&
      (!store_in[S_SCALE] || (u64_t'(store_in[S_SADDR+:AXI_AW]) == sd_expect)) &&
      (u64_t'(store_in[S_BYTES+:LBYTES_W]) == out_bytes(u64_t'(u_load.cols), job_fmt_d)));

  a_batch_bounds :
  assert property (@(posedge clk) disable iff (!live)
      (u_load.state_reg != u_load.LS_IDLE) |-> (u_load.batch_reg <= u_load.batch_last_reg) &&
      (job_attn || (u_load.batch_last_reg == '0)));

`endif

endmodule

bind tmx_seq tmx_seq_sva #(
    .LANES (LANES),
    .SPM_KB(SPM_KB)
) u_seq_sva (
    .*
);
