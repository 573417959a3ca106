// Loop-nest sequencer. The load walker cuts each GEMM job into blocks and K
// chunks and sends their tile loads, and the compute walker issues the steps
// of every loaded chunk. The two meet in the per-half semaphores kept here
// (B side complete, with both scale loads for MX jobs or the index tile of a
// sparse B, and A row groups), in the parameter parities shared with
// tmx_post, in the prior C handshake and in the job tracker that reports jobs
// done in order.
module tmx_seq #(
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
    seq_idle
);

  `include "tmx_defs.vh"

  localparam integer SLOTS = 4;
  localparam integer SLOT_W = 2;
  localparam integer PENDING_W = 8;
  localparam integer GROUP_W = SUB_W + 1;
  localparam integer PGAP_W = $clog2(PRIOR_GAP);
  localparam integer PGAP_START = PRIOR_GAP - 2;  // ld_valid follows the go by one cycle
  localparam [PGAP_W-1:0] PGAP_LOAD = PGAP_START[PGAP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire s_job_valid;
  output wire s_job_ready;
  input wire [JOBD_W-1:0] s_job_data;
  output wire m_done_valid;
  output wire [JOB_W-1:0] m_done_job;

  output wire m_ld_valid;
  input wire m_ld_ready;
  output wire [LCMD_W-1:0] m_ld_cmd;
  input wire s_ld_bdone_valid;
  input wire s_ld_bdone_half;
  input wire s_ld_agrp_valid;
  input wire s_ld_agrp_half;
  input wire s_ld_pdone_valid;
  input wire s_ld_pdone_par;

  input wire s_ld_sdone_valid;
  input wire s_ld_sdone_half;
  input wire s_ld_cdone_valid;
  input wire s_pc_done;
  input wire [ENTRY_W-1:0] s_pc_entry;

  output wire m_st_valid;
  input wire m_st_ready;
  output wire [SCMD_W-1:0] m_st_cmd;
  input wire s_st_done_valid;
  input wire [JOB_W-1:0] s_st_done_job;

  output wire m_step_valid;
  output wire m_step_half;
  output wire m_step_aload;
  output wire [SLICE_W-1:0] m_step_k;
  output wire [TAG_W-1:0] m_step_tag;
  output wire m_pre_valid;
  output wire m_pre_half;
  output wire [SUB_W-1:0] m_pre_ti;
  output wire [SLICE_W-1:0] m_pre_line;

  output wire m_blk_valid;
  output wire m_blk_par;
  output wire [PJOB_W-1:0] m_blk_info;
  input wire [SUB-1:0] s_drain_free;
  input wire s_prm_free_valid;
  input wire s_prm_free_par;

  output wire stall_load;
  output wire stall_drain;
  output wire seq_idle;

  wire job_slot_open;
  wire half_acquire;
  wire prm_acquire;
  wire block_issue;
  wire block_issue_last;
  wire release_valid;
  wire release_half;
  wire load_idle;
  wire [1:0] chunk_held;
  wire drain_busy;
  wire load_busy;
  wire prior_ok;
  wire job_update;
  wire ext_wait;
  wire record_wait;

  wire chunk_half;
  wire [JOB_W-1:0] chunk_job;
  wire [FMT_W-1:0] chunk_fmt_a;
  wire [FMT_W-1:0] chunk_fmt_b;
  wire [ACC_W-1:0] chunk_acc;
  wire [1:0] chunk_init;
  wire chunk_par;
  wire chunk_need_prm;
  wire chunk_wide;
  wire chunk_mx;
  wire chunk_sparse;
  wire chunk_spzhi;
  wire chunk_need_prior;
  wire [SUB_W-1:0] chunk_ti_last;
  wire [SUB_W-1:0] chunk_tj_last;
  wire [SLICE_W-1:0] chunk_k_last;
  wire chunk_k_short;
  wire [LANES-1:0] chunk_row_mask;
  wire [LANES-1:0] chunk_col_mask;
  wire chunk_first;
  wire chunk_last;

  // Half ownership and load semaphores
  reg [1:0] half_free_reg;
  reg [1:0] b_done_reg;
  reg [1:0] mx_half_reg;
  reg [1:0] sparse_half_reg;
  reg [1:0] s_count_reg[0:1];
  reg [GROUP_W-1:0] a_groups_reg[0:1];
  wire [2*GROUP_W-1:0] a_groups = {a_groups_reg[1], a_groups_reg[0]};
  wire [3:0] s_count = {s_count_reg[1], s_count_reg[0]};

  // The B side of a half is complete with its B tile and every load of the
  // scale stream: both scale tiles of an MX job, the index tile of a sparse
  // B, none otherwise. Scale and index tiles report on the same scale-done
  // event, so the count needed is 2, 1 or 0, written {mx, sparse}.
  wire [1:0] b_side;
  reg [1:0] record_half_reg;
  wire [1:0] record_hold = record_half_reg & {2{ext_wait}};
  wire [3:0] s_need = {mx_half_reg[1], sparse_half_reg[1], mx_half_reg[0], sparse_half_reg[0]};

  assign b_side[0] = b_done_reg[0] && (s_count[1:0] == s_need[1:0]);
  assign b_side[1] = b_done_reg[1] && (s_count[3:2] == s_need[3:2]);

  // The load walker sends the next chunk once the other half has its B side
  // and at least half of its A row groups. At a job start that keeps the next
  // chunk's loads, whose scale reads win the port, from overtaking the B tile
  // and from starving the A rows that compute still needs.
  reg [SUB_W-1:0] ti_last_reg[0:1];
  wire [2*SUB_W-1:0] ti_last = {ti_last_reg[1], ti_last_reg[0]};
  wire [1:0] half_loaded;

  assign half_loaded[0] = b_side[0] && (a_groups_reg[0] > ({1'b0, ti_last[SUB_W-1:0]} >> 1));
  assign half_loaded[1] = b_side[1] && (a_groups_reg[1] > ({1'b0, ti_last[2*SUB_W-1:SUB_W]} >> 1));

  // A half claimed while its job waits for the extension record is not
  // computed until the load walker has left the chunk, which it does only
  // once the record is in and the block is announced. That keeps the walker
  // ahead of compute and no final step ahead of its announcement.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      record_half_reg <= 2'b00;
    end else if (!ext_wait) begin
      record_half_reg <= 2'b00;
    end else if (half_acquire) begin
      record_half_reg[chunk_half] <= 1'b1;
    end
  end

  integer h;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      half_free_reg <= 2'b11;
      b_done_reg <= 2'b00;
      mx_half_reg <= 2'b00;
      sparse_half_reg <= 2'b00;
      for (h = 0; h < 2; h = h + 1) begin
        s_count_reg[h]  <= 2'd0;
        a_groups_reg[h] <= {GROUP_W{1'b0}};
        ti_last_reg[h]  <= {SUB_W{1'b0}};
      end
    end else begin
      for (h = 0; h < 2; h = h + 1) begin
        if (release_valid && (release_half == h[0])) begin
          half_free_reg[h] <= 1'b1;
          b_done_reg[h] <= 1'b0;
          s_count_reg[h] <= 2'd0;
          a_groups_reg[h] <= {GROUP_W{1'b0}};
        end else begin
          if (half_acquire && (chunk_half == h[0])) begin
            half_free_reg[h] <= 1'b0;
            mx_half_reg[h] <= chunk_mx;
            sparse_half_reg[h] <= chunk_sparse;
            ti_last_reg[h] <= chunk_ti_last;
          end
          if (s_ld_bdone_valid && (s_ld_bdone_half == h[0])) begin
            b_done_reg[h] <= 1'b1;
          end
          if (s_ld_sdone_valid && (s_ld_sdone_half == h[0])) begin
            s_count_reg[h] <= s_count_reg[h] + 1'b1;
          end
          if (s_ld_agrp_valid && (s_ld_agrp_half == h[0])) begin
            a_groups_reg[h] <= a_groups_reg[h] + 1'b1;
          end
        end
      end
    end
  end

  // Prior C. An LD_PRIOR goes out once the other half holds no first chunk
  // and PRIOR_GAP cycles have passed since the last first update, so every
  // earlier block has marked its entries in the accumulator before the lines
  // arrive. The lines then wait only for the entries they land in. L_HALF
  // names the half of the block's first chunk, which waits for cdone, and
  // only one prior C load is outstanding.
  reg [1:0] first_held_reg;
  reg [PGAP_W-1:0] prior_gap_reg;
  reg prior_half_reg;
  reg prior_wait_reg;
  reg [1:0] prior_done_reg;

  wire step_init = m_step_valid && m_step_tag[T_INIT];
  wire prior_offered = m_ld_valid && (m_ld_cmd[L_KIND+:LK_W] == LD_PRIOR);
  wire prior_take = prior_offered && m_ld_ready;

  assign prior_ok = !first_held_reg[!chunk_half] && (prior_gap_reg == {PGAP_W{1'b0}}) &&
      !step_init && !prior_wait_reg && !prior_offered;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      first_held_reg <= 2'b00;
      prior_gap_reg  <= {PGAP_W{1'b0}};
      prior_half_reg <= 1'b0;
      prior_wait_reg <= 1'b0;
      prior_done_reg <= 2'b00;
    end else begin
      if (step_init) begin
        prior_gap_reg <= PGAP_LOAD;
      end else if (prior_gap_reg != {PGAP_W{1'b0}}) begin
        prior_gap_reg <= prior_gap_reg - 1'b1;
      end
      if (prior_take) begin
        prior_half_reg <= m_ld_cmd[L_HALF];
        prior_wait_reg <= 1'b1;
      end else if (s_ld_cdone_valid) begin
        prior_wait_reg <= 1'b0;
      end
      for (h = 0; h < 2; h = h + 1) begin
        if (release_valid && (release_half == h[0])) begin
          first_held_reg[h] <= 1'b0;
          prior_done_reg[h] <= 1'b0;
        end else begin
          if (half_acquire && (chunk_half == h[0])) begin
            first_held_reg[h] <= chunk_first;
          end
          if (s_ld_cdone_valid && (prior_half_reg == h[0])) begin
            prior_done_reg[h] <= 1'b1;
          end
        end
      end
    end
  end

  // Parameter parities
  reg [1:0] prm_busy_reg;
  reg [1:0] prm_done_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      prm_busy_reg <= 2'b00;
      prm_done_reg <= 2'b00;
    end else begin
      for (h = 0; h < 2; h = h + 1) begin
        if (prm_acquire && (chunk_par == h[0])) begin
          prm_busy_reg[h] <= 1'b1;
          prm_done_reg[h] <= 1'b0;
        end else begin
          if (s_prm_free_valid && (s_prm_free_par == h[0])) begin
            prm_busy_reg[h] <= 1'b0;
          end
          if (s_ld_pdone_valid && (s_ld_pdone_par == h[0])) begin
            prm_done_reg[h] <= 1'b1;
          end
        end
      end
    end
  end

  // Job tracker, one slot per job in flight
  reg [SLOTS-1:0] slot_valid_reg;
  reg [SLOTS-1:0] slot_issued_reg;
  reg [JOB_W-1:0] slot_job_reg[0:SLOTS-1];
  reg [PENDING_W-1:0] slot_pending_reg[0:SLOTS-1];
  reg [SLOT_W-1:0] head_reg;
  reg [SLOT_W-1:0] tail_reg;
  reg done_valid_reg;
  reg [JOB_W-1:0] done_job_reg;

  wire job_take = s_job_valid && s_job_ready && !job_update;
  wire [SLOT_W-1:0] load_slot = tail_reg - 1'b1;
  wire head_done = slot_valid_reg[head_reg] && slot_issued_reg[head_reg] &&
      (slot_pending_reg[head_reg] == {PENDING_W{1'b0}});

  assign job_slot_open = !slot_valid_reg[tail_reg];

  integer s;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      slot_valid_reg  <= {SLOTS{1'b0}};
      slot_issued_reg <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_job_reg[s] <= {JOB_W{1'b0}};
        slot_pending_reg[s] <= {PENDING_W{1'b0}};
      end
      head_reg <= {SLOT_W{1'b0}};
      tail_reg <= {SLOT_W{1'b0}};
      done_valid_reg <= 1'b0;
      done_job_reg <= {JOB_W{1'b0}};
    end else begin
      if (job_take) begin
        slot_valid_reg[tail_reg] <= 1'b1;
        slot_issued_reg[tail_reg] <= 1'b0;
        slot_job_reg[tail_reg] <= s_job_data[J_JOB+:JOB_W];
        tail_reg <= tail_reg + 1'b1;
      end

      for (s = 0; s < SLOTS; s = s + 1) begin
        if (block_issue && (load_slot == s[SLOT_W-1:0])) begin
          if (block_issue_last) begin
            slot_issued_reg[s] <= 1'b1;
          end
          if (!(s_st_done_valid && slot_valid_reg[s] && (slot_job_reg[s] == s_st_done_job))) begin
            slot_pending_reg[s] <= slot_pending_reg[s] + 1'b1;
          end
        end else if (s_st_done_valid && slot_valid_reg[s] && (slot_job_reg[s] == s_st_done_job)) begin
          slot_pending_reg[s] <= slot_pending_reg[s] - 1'b1;
        end
      end

      done_valid_reg <= head_done;
      if (head_done) begin
        slot_valid_reg[head_reg] <= 1'b0;
        done_job_reg <= slot_job_reg[head_reg];
        head_reg <= head_reg + 1'b1;
      end
    end
  end

  assign m_done_valid = done_valid_reg;
  assign m_done_job   = done_job_reg;

  // Walkers
  tmx_seq_load #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_load (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .s_job_valid     (s_job_valid),
      .s_job_ready     (s_job_ready),
      .s_job_data      (s_job_data),
      .job_slot_open   (job_slot_open),
      .m_ld_valid      (m_ld_valid),
      .m_ld_ready      (m_ld_ready),
      .m_ld_cmd        (m_ld_cmd),
      .m_st_valid      (m_st_valid),
      .m_st_ready      (m_st_ready),
      .m_st_cmd        (m_st_cmd),
      .m_blk_valid     (m_blk_valid),
      .m_blk_par       (m_blk_par),
      .m_blk_info      (m_blk_info),
      .half_free       (half_free_reg),
      .half_loaded     (half_loaded),
      .prm_busy        (prm_busy_reg),
      .prior_ok        (prior_ok),
      .half_acquire    (half_acquire),
      .prm_acquire     (prm_acquire),
      .block_issue     (block_issue),
      .block_issue_last(block_issue_last),
      .chunk_half      (chunk_half),
      .chunk_job       (chunk_job),
      .chunk_fmt_a     (chunk_fmt_a),
      .chunk_fmt_b     (chunk_fmt_b),
      .chunk_acc       (chunk_acc),
      .chunk_init      (chunk_init),
      .chunk_par       (chunk_par),
      .chunk_need_prm  (chunk_need_prm),
      .chunk_wide      (chunk_wide),
      .chunk_mx        (chunk_mx),
      .chunk_sparse    (chunk_sparse),
      .chunk_need_prior(chunk_need_prior),
      .chunk_ti_last   (chunk_ti_last),
      .chunk_tj_last   (chunk_tj_last),
      .chunk_k_last    (chunk_k_last),
      .chunk_k_short   (chunk_k_short),
      .chunk_spzhi     (chunk_spzhi),
      .chunk_row_mask  (chunk_row_mask),
      .chunk_col_mask  (chunk_col_mask),
      .chunk_first     (chunk_first),
      .chunk_last      (chunk_last),
      .load_busy       (load_busy),
      .load_idle       (load_idle),
      .job_update      (job_update),
      .ext_wait        (ext_wait),
      .record_wait     (record_wait)
  );

  tmx_seq_step #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_step (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .chunk_valid     (half_acquire),
      .chunk_half      (chunk_half),
      .chunk_job       (chunk_job),
      .chunk_fmt_a     (chunk_fmt_a),
      .chunk_fmt_b     (chunk_fmt_b),
      .chunk_acc       (chunk_acc),
      .chunk_init      (chunk_init),
      .chunk_par       (chunk_par),
      .chunk_need_prm  (chunk_need_prm),
      .chunk_wide      (chunk_wide),
      .chunk_sparse    (chunk_sparse),
      .chunk_need_prior(chunk_need_prior),
      .chunk_ti_last   (chunk_ti_last),
      .chunk_tj_last   (chunk_tj_last),
      .chunk_k_last    (chunk_k_last),
      .chunk_k_short   (chunk_k_short),
      .chunk_spzhi     (chunk_spzhi),
      .chunk_row_mask  (chunk_row_mask),
      .chunk_col_mask  (chunk_col_mask),
      .chunk_first     (chunk_first),
      .chunk_last      (chunk_last),
      .b_done          (b_side),
      .a_groups        (a_groups),
      .prm_done        (prm_done_reg),
      .prior_done      (prior_done_reg),
      .s_pc_done       (s_pc_done),
      .s_pc_entry      (s_pc_entry),
      .load_busy       (load_busy),
      .record_hold     (record_hold),
      .record_wait     (record_wait),
      .s_drain_free    (s_drain_free),
      .m_step_valid    (m_step_valid),
      .m_step_half     (m_step_half),
      .m_step_aload    (m_step_aload),
      .m_step_k        (m_step_k),
      .m_step_tag      (m_step_tag),
      .m_pre_valid     (m_pre_valid),
      .m_pre_half      (m_pre_half),
      .m_pre_ti        (m_pre_ti),
      .m_pre_line      (m_pre_line),
      .release_valid   (release_valid),
      .release_half    (release_half),
      .stall_load      (stall_load),
      .stall_drain     (stall_drain),
      .chunk_held      (chunk_held),
      .drain_busy      (drain_busy)
  );

  assign seq_idle = load_idle && (chunk_held == 2'b00) && !m_step_valid && !drain_busy && (slot_valid_reg == {SLOTS{1'b0}}) &&
      (half_free_reg == 2'b11) && (prm_busy_reg == 2'b00) && !done_valid_reg;

endmodule
