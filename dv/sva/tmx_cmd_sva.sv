// Assertions bound to tmx_cmd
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
    rsp_wait,
    job_fence,
    ext_phase,
    sem_phase,
    sem_poll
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
  input wire rsp_wait;
  input wire job_fence;
  input wire ext_phase;
  input wire sem_phase;
  input wire sem_poll;

  wire [JOB_W-1:0] count_job = {1'b0, count};
  wire [JOB_W-1:0] done_age = s_done_job - oldest_job;
  wire [JOB_W-1:0] drain_age = drain_job - oldest_job;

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
  ) |-> $past(
      retire || head_write
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire |-> !(drain_active && oldest_job == drain_job));

  // Descriptor requests, one outstanding
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_dsc_valid && !m_dsc_ready |=> m_dsc_valid && $stable(
      m_dsc_addr
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !(m_dsc_valid && rsp_wait));
  assert property (@(posedge clk) disable iff (!rst_n) s_dsc_valid |-> rsp_wait);
  assert property (@(posedge clk) disable iff (!rst_n) m_dsc_valid && !$past(
      m_dsc_valid
  ) && !ext_phase && !sem_phase |-> $past(
      cfg_enable && !cmd_halted && !fetch_stop && !drain_active
  ));

  // Semaphore polls go out only from the wait state, never during a drain
  assert property (@(posedge clk) disable iff (!rst_n) m_dsc_valid && !$past(
      m_dsc_valid
  ) && sem_phase |-> $past(
      sem_poll && !drain_active
  ));
  assert property (@(posedge clk) disable iff (!rst_n) sem_phase |-> !m_job_valid && !ext_phase);
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !sem_phase);

  // An extension record read follows its own descriptor and ends before the job is offered
  assert property (@(posedge clk) disable iff (!rst_n) m_dsc_valid && !$past(
      m_dsc_valid
  ) && ext_phase |-> $past(
      s_dsc_valid && !drain_active
  ));
  assert property (@(posedge clk) disable iff (!rst_n) ext_phase |-> !m_job_valid);
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !ext_phase);

  // Job handoff
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_job_valid && !m_job_ready |=>
                   (m_job_valid && $stable(
      m_job_data
  )) || flush);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_job_valid && job_fence |-> m_job_data[J_JOB+:JOB_W] == oldest_job);

  // Only accepted combinations reach tmx_seq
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

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_job_valid |->
                   m_job_data[J_OPCODE+:4] == OP_GEMM &&
                   ((job_int_pair && job_acc == ACC_INT32 && job_fmt_d <= OUT_MXFP4) ||
                    ((job_fp8_pair || job_mx8_pair || job_same_pair) &&
                     job_acc inside {ACC_FP32, ACC_FP16} && !job_int_out &&
                     job_fmt_d <= OUT_MXFP4)) &&
                   m_job_data[J_INIT+:2] <= INIT_PRIOR &&
                   (job_act <= ACT_CLAMP || (job_act == ACT_LEAKY && !job_int_out)) &&
                   !m_job_data[J_BKN] &&
                   m_job_data[J_M+:DIM_W] != 0 &&
                   m_job_data[J_N+:DIM_W] != 0 &&
                   m_job_data[J_K+:KDIM_W] != 0);

  // Flush and halt
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> $past(dma_quiet));
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> $past(drain_active));
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !flush);
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> cmd_halted);
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> count == 3'd0);
  assert property (@(posedge clk) disable iff (!rst_n) (ev_error || ev_abort) |-> flush);
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> ev_error != ev_abort);
  assert property (@(posedge clk) disable iff (!rst_n) ev_done |-> $past(retire));

endmodule

bind tmx_cmd tmx_cmd_sva #(
    .LANES (LANES),
    .SPM_KB(SPM_KB)
) u_cmd_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_enable  (cfg_enable),
    .fetch_stop  (fetch_stop),
    .ring_head   (ring_head),
    .cmd_halted  (cmd_halted),
    .m_dsc_valid (m_dsc_valid),
    .m_dsc_ready (m_dsc_ready),
    .m_dsc_addr  (m_dsc_addr),
    .s_dsc_valid (s_dsc_valid),
    .m_job_valid (m_job_valid),
    .m_job_ready (m_job_ready),
    .m_job_data  (m_job_data),
    .s_done_valid(s_done_valid),
    .s_done_job  (s_done_job),
    .drain_active(drain_active),
    .drain_job   (drain_job),
    .oldest_job  (oldest_job),
    .dma_quiet   (dma_quiet),
    .flush       (flush),
    .ev_done     (ev_done),
    .ev_error    (ev_error),
    .ev_abort    (ev_abort),
    .count       (count_reg),
    .retire      (retire),
    .head_write  (head_write),
    .rsp_wait    (rsp_wait_reg),
    .job_fence   (job_fence_reg),
    .ext_phase   (ext_phase_reg),
    .sem_phase   (sem_phase_reg),
    .sem_poll    (sem_poll)
);
