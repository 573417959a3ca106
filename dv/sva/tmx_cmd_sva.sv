// Assertions bound to tmx_cmd. The ring order section ahead of the FORMAL
// guard is written as single clocked expressions, which the cmd proof takes.
module tmx_cmd_sva (
    clk,
    rst_n,
    cfg_enable,
    fetch_stop,
    ring_head,
    cmd_halted,
    m_dsc_valid,
    m_dsc_ready,
    m_dsc_addr,
    s_dsc_valid,
    m_job_valid,
    m_job_ready,
    m_job_data,
    s_done_valid,
    s_done_job,
    drain_active,
    drain_job,
    oldest_job,
    dma_quiet,
    flush,
    ev_done,
    ev_error,
    ev_abort,
    count,
    retire,
    head_write,
    rsp_pending,
    job_fence,
    ext_phase,
    ext_two,
    ext_sent,
    sem_phase,
    sem_poll,
    calc_phase,
    m_sem_valid,
    m_sem_ready,
    m_sem_job,
    m_sem_addr,
    m_sem_data,
    s_sem_done_valid,
    s_err_valid,
    s_err_job,
    sig_valid,
    sig_out,
    early_job,
    ext_needed,
    job_twice,
    launch,
    fetch_job,
    drain_done,
    cfg_ring_base,
    cfg_ring_size
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_enable;
  input wire fetch_stop;
  input wire [RING_W-1:0] ring_head;
  input wire cmd_halted;
  input wire m_dsc_valid;
  input wire m_dsc_ready;
  input wire [AXI_AW-1:0] m_dsc_addr;
  input wire s_dsc_valid;
  input wire m_job_valid;
  input wire m_job_ready;
  input wire [JOBD_W-1:0] m_job_data;
  input wire s_done_valid;
  input wire [JOB_W-1:0] s_done_job;
  input wire drain_active;
  input wire [JOB_W-1:0] drain_job;
  input wire [JOB_W-1:0] oldest_job;
  input wire dma_quiet;
  input wire flush;
  input wire ev_done;
  input wire ev_error;
  input wire ev_abort;
  input wire [2:0] count;
  input wire retire;
  input wire head_write;
  input wire [1:0] rsp_pending;
  input wire job_fence;
  input wire ext_phase;
  input wire ext_two;
  input wire ext_sent;
  input wire sem_phase;
  input wire sem_poll;
  input wire calc_phase;
  input wire m_sem_valid;
  input wire m_sem_ready;
  input wire [JOB_W-1:0] m_sem_job;
  input wire [AXI_AW-1:0] m_sem_addr;
  input wire [31:0] m_sem_data;
  input wire s_sem_done_valid;
  input wire s_err_valid;
  input wire [JOB_W-1:0] s_err_job;
  input wire sig_valid;
  input wire sig_out;
  input wire early_job;
  input wire ext_needed;
  input wire job_twice;
  input wire launch;
  input wire [JOB_W-1:0] fetch_job;
  input wire drain_done;
  input wire [AXI_AW-1:0] cfg_ring_base;
  input wire [RING_W-1:0] cfg_ring_size;

  wire [JOB_W-1:0] count_job = {1'b0, count};
  wire [JOB_W-1:0] done_age = s_done_job - oldest_job;
  wire [JOB_W-1:0] drain_age = drain_job - oldest_job;

  // Job fields
  wire [FMT_W-1:0] job_fmt_a = m_job_data[J_FMT_A+:FMT_W];
  wire [FMT_W-1:0] job_fmt_b = m_job_data[J_FMT_B+:FMT_W];
  wire [FMT_W-1:0] job_fmt_d = m_job_data[J_FMT_D+:FMT_W];
  wire [ACC_W-1:0] job_acc = m_job_data[J_ACC+:ACC_W];
  wire [2:0] job_act = m_job_data[J_ACT+:3];
  wire job_int_pair = job_fmt_a == FMT_INT8 && job_fmt_b == FMT_INT8;
  wire job_fp8_pair = job_fmt_a inside {FMT_E4M3, FMT_E5M2} && job_fmt_b inside {FMT_E4M3, FMT_E5M2};
  wire job_mx8_pair = job_fmt_a inside {FMT_MXE4M3, FMT_MXE5M2} &&
      job_fmt_b inside {FMT_MXE4M3, FMT_MXE5M2};
  wire job_same_pair = job_fmt_a == job_fmt_b &&
      job_fmt_a inside {FMT_FP4, FMT_MXFP4, FMT_FP16, FMT_BF16};
  wire job_int_out = job_fmt_d inside {OUT_INT32, OUT_INT8};
  wire [3:0] job_opcode = m_job_data[J_OPCODE+:4];
  wire job_gemm = job_opcode == OP_GEMM;
  wire job_sparse = m_job_data[J_SPARSE];

  // Jobs offered before their extension record is in, by the rule that
  // tmx_seq applies to tell them apart
  wire job_early = job_opcode != OP_CONV &&
      (job_fmt_a inside {FMT_MXE4M3, FMT_MXE5M2, FMT_MXFP4} ||
       job_fmt_b inside {FMT_MXE4M3, FMT_MXE5M2, FMT_MXFP4} || !job_int_out || job_act == ACT_LEAKY ||
       job_sparse);

  // Ring order. The shadow counts the jobs in flight from launches,
  // retirements and drains and keeps the ring index that each job's
  // descriptor was read from, taken from the request address. A launch must
  // read the slot just past the jobs in flight, so after a drain the ring
  // starts again at its head, and no descriptor is skipped or read twice.
  // Jobs retire in ring order, and a drain halts the ring at its failing job.
  localparam integer JOBS = 1 << JOB_W;

  logic [2:0] count_sh;
  logic launch_sh;
  logic [RING_W-1:0] expected_sh;
  logic [JOB_W-1:0] launch_job_sh;
  logic [JOBS-1:0][RING_W-1:0] index_sh;

  wire [AXI_AW-1:0] dsc_offset = m_dsc_addr - cfg_ring_base;
  wire [RING_W-1:0] dsc_index = dsc_offset[RING_W+5:6];
  wire [RING_W+1:0] window_end = {2'b00, ring_head} + {{(RING_W - 1) {1'b0}}, count_sh};
  wire [RING_W+1:0] ring_size_ext = {2'b00, cfg_ring_size};
  wire [RING_W-1:0] expected_index = (window_end >= ring_size_ext) ?
      RING_W'(window_end - ring_size_ext) : window_end[RING_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_sh  <= 3'd0;
      launch_sh <= 1'b0;
    end else begin
      launch_sh <= launch;
      if (drain_done) count_sh <= 3'd0;
      else count_sh <= count_sh + 3'(launch) - 3'(retire);
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      expected_sh   <= expected_index;
      launch_job_sh <= oldest_job + JOB_W'(count_sh);
    end
    if (launch_sh) index_sh[launch_job_sh] <= dsc_index;
  end

  a_launch_in_order :
  assert property (@(posedge clk) !rst_n || !launch_sh ||
                   (m_dsc_valid && (dsc_index == expected_sh) && (dsc_offset[5:0] == 6'd0) &&
                    (fetch_job == launch_job_sh)));

  a_count_matches :
  assert property (@(posedge clk) !rst_n || (count == count_sh));

  a_retire_in_order :
  assert property (@(posedge clk) !rst_n || !retire || (index_sh[oldest_job] == ring_head));

  a_head_is_oldest :
  assert property (@(posedge clk) !rst_n || (count_sh == 3'd0) ||
                   (launch_sh && (launch_job_sh == oldest_job)) || (index_sh[oldest_job] == ring_head));

  // The ring halts at the slot of the failing job, kept from the cycle the
  // drain names it, or at the head if no job was in flight
  logic drain_sh;
  logic [JOB_W-1:0] drain_job_sh;
  logic [RING_W-1:0] halt_sh;

  wire [JOB_W-1:0] drain_offset = drain_job - oldest_job;
  wire drain_named = drain_active && (!drain_sh || (drain_job != drain_job_sh));
  wire [RING_W-1:0] halt_named = (drain_offset < JOB_W'(count_sh)) ? index_sh[drain_job] : ring_head;
  wire [RING_W-1:0] halt_index = drain_named ? halt_named : halt_sh;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_sh <= 1'b0;
    end else begin
      drain_sh <= drain_active;
    end
    drain_job_sh <= drain_job;
    if (drain_named) halt_sh <= halt_named;
  end

  a_no_retire_failing :
  assert property (@(posedge clk) !rst_n || !retire || !(drain_active && (drain_job == oldest_job)));

  a_halt_at_failure :
  assert property (@(posedge clk) !rst_n || !drain_done || (ring_head == halt_index));

  // A sparse job reaches tmx_seq only as a GEMM with B stored N x K or as a
  // convolution, with an INT8 or FP8 pair, and always with its record
  a_sparse_accepted :
  assert property (@(posedge clk) !rst_n || !m_job_valid || !job_sparse ||
                   (((job_gemm && !m_job_data[J_BKN]) || (job_opcode == OP_CONV)) &&
                    (job_int_pair || job_fp8_pair) && ext_needed));

  // Descriptor stream. A request keeps its address until it is granted, and
  // only a drain that stops the fetched job may withdraw it. No request is up
  // while a drain runs, so the stopped jobs issue no descriptor, record or
  // poll read.
  logic dsc_wait_sh;
  logic [AXI_AW-1:0] dsc_addr_sh;

  wire [JOB_W-1:0] fetch_age = fetch_job - oldest_job;
  wire fetch_stopped = drain_active && (fetch_age >= drain_age);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dsc_wait_sh <= 1'b0;
    end else begin
      dsc_wait_sh <= m_dsc_valid && !m_dsc_ready;
    end
    dsc_addr_sh <= m_dsc_addr;
  end

  a_dsc_held :
  assert property (@(posedge clk) !rst_n || !dsc_wait_sh ||
                   (m_dsc_valid && (m_dsc_addr == dsc_addr_sh)) || (!m_dsc_valid && fetch_stopped));

  a_dsc_none_draining :
  assert property (@(posedge clk) !rst_n || !drain_active || !m_dsc_valid);

`ifndef FORMAL
  // Jobs in flight
  assert property (@(posedge clk) disable iff (!rst_n) count <= 3'd4);
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   s_done_valid |-> done_age < count_job);
  assert property (@(posedge clk) disable iff (!rst_n)
                   drain_active && count != 3'd0 |-> drain_age < count_job);

  // In-order retire, one job and one ring slot at a time
  assert property (@(posedge clk) disable iff (!rst_n) retire |=> oldest_job == $past(
      oldest_job
  ) + 1'b1);
  assert property (@(posedge clk) disable iff (!rst_n) !retire |=> oldest_job == $past(oldest_job));
  assert property (@(posedge clk) disable iff (!rst_n) ring_head != $past(
      ring_head
  ) && $past(
      rst_n
  ) |-> $past(
      retire || head_write
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire |-> !(drain_active && oldest_job == drain_job));

  // Descriptor requests, one outstanding except the second beat of a record
  wire rsp_wait = rsp_pending != 2'd0;

  assert property (@(posedge clk) disable iff (!rst_n) rsp_pending <= 2'd2);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_dsc_valid && rsp_wait |-> ext_phase && ext_two && ext_sent && rsp_pending == 2'd1);
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_pending == 2'd2 |-> ext_phase && ext_two && ext_sent);
  assert property (@(posedge clk) disable iff (!rst_n) s_dsc_valid |-> rsp_wait);

  // The second beat of a record follows its first at the next 64-byte line
  assert property (@(posedge clk) disable iff (!rst_n) m_dsc_valid && !$past(
      ext_sent
  ) && ext_sent && ext_phase && $past(
      rst_n
  ) |-> m_dsc_addr == $past(
      m_dsc_addr
  ) + AXI_AW'(64) && $past(
      m_dsc_valid && m_dsc_ready
  ));
  assert property (@(posedge clk) disable iff (!rst_n) m_dsc_valid && !$past(
      m_dsc_valid
  ) && !ext_phase && !sem_phase && $past(
      rst_n
  ) |-> $past(
      cfg_enable && !cmd_halted && !fetch_stop && !drain_active
  ));

  // Semaphore polls go out only from the wait state, never during a drain
  assert property (@(posedge clk) disable iff (!rst_n) m_dsc_valid && !$past(
      m_dsc_valid
  ) && sem_phase && $past(
      rst_n
  ) |-> $past(
      sem_poll && !drain_active
  ));
  assert property (@(posedge clk) disable iff (!rst_n) sem_phase |-> !m_job_valid && !ext_phase);
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !sem_phase);

  // An extension record read follows its own descriptor and ends before the job is offered
  assert property (@(posedge clk) disable iff (!rst_n) m_dsc_valid && !$past(
      m_dsc_valid
  ) && ext_phase && $past(
      rst_n
  ) |-> $past(
      (s_dsc_valid || calc_phase) && !drain_active
  ));
  assert property (@(posedge clk) disable iff (!rst_n) ext_phase && m_job_valid |-> job_early);
  assert property (@(posedge clk) disable iff (!rst_n) early_job |=> job_early && job_twice);
  assert property (@(posedge clk) disable iff (!rst_n) m_job_valid && job_twice |-> job_early);
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !ext_phase);

  // Job handoff. An early job's record fields change once, when the record
  // arrives, and tmx_seq reads them only from the second offer.
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_job_valid && !m_job_ready |=>
                   (m_job_valid && ($stable(
      m_job_data
  ) || ($past(
      ext_phase
  ) && job_early && $stable(
      m_job_data[J_SA_ADDR-1:0]
  )))) || flush);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_job_valid && job_fence |-> m_job_data[J_JOB+:JOB_W] == oldest_job);

  // Convolution products run between the descriptor and the job handoff
  assert property (@(posedge clk) disable iff (!rst_n)
                   calc_phase |-> !m_job_valid && !ext_phase && !sem_phase && !m_dsc_valid);
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !calc_phase);

  // Semaphore signal: the oldest job, aligned, held until taken unless a drain
  // stops it, one at a time, answered once
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_sem_valid |-> m_sem_job == oldest_job && m_sem_addr[1:0] == 2'b00 &&
                   count != 3'd0 && !(drain_active && drain_job == oldest_job) && !sig_out);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_sem_valid && !m_sem_ready |=>
                   (m_sem_valid && $stable(
      m_sem_job
  ) && $stable(
      m_sem_addr
  ) && $stable(
      m_sem_data
  )) || drain_active);
  assert property (@(posedge clk) disable iff (!rst_n) s_sem_done_valid |-> sig_out);
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_sem_done_valid |-> !(s_err_valid && s_err_job == m_sem_job));
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !sig_valid && !sig_out);

  // Only accepted combinations reach tmx_seq
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_job_valid |->
                   job_opcode inside {OP_GEMM, OP_CONV, OP_ATTN_QK, OP_ATTN_PV} &&
                   ((job_int_pair && job_acc == ACC_INT32 && job_fmt_d <= OUT_MXFP4) ||
                    ((job_fp8_pair || job_mx8_pair || job_same_pair) &&
                     job_acc inside {ACC_FP32, ACC_FP16} && !job_int_out &&
                     job_fmt_d <= OUT_MXFP4)) &&
                   (m_job_data[J_INIT+:2] <= INIT_BIAS ||
                    (m_job_data[J_INIT+:2] == INIT_PRIOR && job_gemm)) &&
                   (job_act <= ACT_CLAMP || (job_act == ACT_LEAKY && !job_int_out)) &&
                   (!m_job_data[J_BKN] || job_gemm) &&
                   m_job_data[J_M+:MDIM_W] != 0 &&
                   m_job_data[J_N+:DIM_W] != 0 &&
                   m_job_data[J_K+:KDIM_W] != 0 &&
                   m_job_data[J_BATCH+:BATCH_W] != 0);

  // A convolution hands over its row count and K as the products give them
  wire [47:0] job_pixels = 48'(m_job_data[J_CV_OH+:DIM_W]) * 48'(m_job_data[J_CV_OW+:DIM_W]) *
      48'(m_job_data[J_BATCH+:BATCH_W]);
  wire [47:0] job_cp = 48'((32'(m_job_data[J_CV_CIN+:DIM_W]) + 32'd31) / 32 * 32);
  wire [47:0] job_depth = job_cp * 48'(m_job_data[J_CV_R+:GEO_W]) * 48'(m_job_data[J_CV_S+:GEO_W]);

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_job_valid && job_opcode == OP_CONV |->
                   48'(m_job_data[J_M+:MDIM_W]) == job_pixels &&
                   48'(m_job_data[J_K+:KDIM_W]) == job_depth &&
                   m_job_data[J_CV_IMG+:AXI_AW] ==
                   AXI_AW'(48'(m_job_data[J_CV_IH+:DIM_W]) * 48'(m_job_data[J_A_STRIDE+:32])));

  // Flush and halt
  assert property (@(posedge clk) disable iff (!rst_n) flush && $past(rst_n) |-> $past(dma_quiet));
  assert property (@(posedge clk) disable iff (!rst_n) flush && $past(
      rst_n
  ) |-> $past(
      drain_active
  ));
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !flush);
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> cmd_halted);
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> count == 3'd0);
  assert property (@(posedge clk) disable iff (!rst_n) (ev_error || ev_abort) |-> flush);
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> ev_error != ev_abort);
  assert property (@(posedge clk) disable iff (!rst_n) ev_done && $past(rst_n) |-> $past(retire));
`endif

endmodule

bind tmx_cmd tmx_cmd_sva #(
    .LANES (LANES),
    .SPM_KB(SPM_KB)
) u_cmd_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_enable      (cfg_enable),
    .fetch_stop      (fetch_stop),
    .ring_head       (ring_head),
    .cmd_halted      (cmd_halted),
    .m_dsc_valid     (m_dsc_valid),
    .m_dsc_ready     (m_dsc_ready),
    .m_dsc_addr      (m_dsc_addr),
    .s_dsc_valid     (s_dsc_valid),
    .m_job_valid     (m_job_valid),
    .m_job_ready     (m_job_ready),
    .m_job_data      (m_job_data),
    .s_done_valid    (s_done_valid),
    .s_done_job      (s_done_job),
    .drain_active    (drain_active),
    .drain_job       (drain_job),
    .oldest_job      (oldest_job),
    .dma_quiet       (dma_quiet),
    .flush           (flush),
    .ev_done         (ev_done),
    .ev_error        (ev_error),
    .ev_abort        (ev_abort),
    .count           (count_reg),
    .retire          (retire),
    .head_write      (head_write),
    .rsp_pending     (u_fetch.rsp_pending_reg),
    .job_fence       (job_fence_reg),
    .ext_phase       (ext_phase),
    .ext_two         (u_fetch.ext_two_reg),
    .ext_sent        (u_fetch.ext_sent_reg),
    .sem_phase       (u_fetch.sem_phase_reg),
    .sem_poll        (u_fetch.poll),
    .calc_phase      (calc_phase),
    .m_sem_valid     (m_sem_valid),
    .m_sem_ready     (m_sem_ready),
    .m_sem_job       (m_sem_job),
    .m_sem_addr      (m_sem_addr),
    .m_sem_data      (m_sem_data),
    .s_sem_done_valid(s_sem_done_valid),
    .s_err_valid     (s_err_valid),
    .s_err_job       (s_err_job),
    .sig_valid       (u_sig.queued),
    .sig_out         (u_sig.out_reg),
    .early_job       (early_job),
    .ext_needed      (ext_needed_reg),
    .job_twice       (job_twice_reg),
    .launch          (launch),
    .fetch_job       (fetch_job_reg),
    .drain_done      (drain_done),
    .cfg_ring_base   (cfg_ring_base),
    .cfg_ring_size   (cfg_ring_size)
);
