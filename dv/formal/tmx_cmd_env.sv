// Environment of the cmd proof, bound into tmx_cmd
module tmx_cmd_env #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    cfg_enable,
    cfg_ring_base,
    cfg_ring_size,
    cfg_tail,
    cfg_commit,
    head_wr_valid,
    head_wr_data,
    s_dsc_valid,
    rsp_pending,
    s_sem_done_valid,
    sig_out,
    m_job_valid,
    m_job_ready,
    m_job_data,
    s_done_valid,
    s_done_job,
    s_err_valid,
    s_err_job,
    m_sem_job,
    flush,
    ring_head,
    m_dsc_valid,
    m_dsc_ready,
    drain_start,
    launch,
    withdraw,
    ext_phase,
    ext_sent,
    ext_beat,
    sem_phase
);

  `include "tmx_defs.vh"

  // A small ring keeps the state space small and still wraps
  localparam integer MAX_RING = 4;

  input wire clk;
  input wire rst_n;
  input wire cfg_enable;
  input wire [AXI_AW-1:0] cfg_ring_base;
  input wire [RING_W-1:0] cfg_ring_size;
  input wire [RING_W-1:0] cfg_tail;
  input wire cfg_commit;
  input wire head_wr_valid;
  input wire [RING_W-1:0] head_wr_data;
  input wire s_dsc_valid;
  input wire [1:0] rsp_pending;
  input wire s_sem_done_valid;
  input wire sig_out;
  input wire m_job_valid;
  input wire m_job_ready;
  input wire [JOBD_W-1:0] m_job_data;
  input wire s_done_valid;
  input wire [JOB_W-1:0] s_done_job;
  input wire s_err_valid;
  input wire [JOB_W-1:0] s_err_job;
  input wire [JOB_W-1:0] m_sem_job;
  input wire flush;
  input wire [RING_W-1:0] ring_head;
  input wire m_dsc_valid;
  input wire m_dsc_ready;
  input wire drain_start;
  input wire launch;
  input wire withdraw;
  input wire ext_phase;
  input wire ext_sent;
  input wire ext_beat;
  input wire sem_phase;

  localparam integer JOBS = 1 << JOB_W;

  logic started = 1'b0;
  logic reset_q;
  logic commit_q;
  logic enable_q;
  logic [AXI_AW-1:0] base_q;
  logic [RING_W-1:0] size_q;
  logic [JOBS-1:0] handed;
  logic sem_answered;

  // Jobs that tmx_seq holds, so that only those report done or a load error
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      handed <= '0;
    end else begin
      if (m_job_valid && m_job_ready) handed[m_job_data[J_JOB+:JOB_W]] <= 1'b1;
      if (s_done_valid) handed[s_done_job] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !sig_out) sem_answered <= 1'b0;
    else if (s_sem_done_valid) sem_answered <= 1'b1;
  end

  always_ff @(posedge clk) begin
    started  <= 1'b1;
    reset_q  <= !rst_n;
    commit_q <= cfg_commit;
    enable_q <= cfg_enable;
    base_q   <= cfg_ring_base;
    size_q   <= cfg_ring_size;
  end

  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);

  // Ring settings change only where tmx_csr commits them, between jobs, or
  // at a reset edge, where tmx_csr reloads them
  m_settings_committed :
  assume property (@(posedge clk) !started || reset_q || commit_q ||
                   ((cfg_enable == enable_q) && (cfg_ring_base == base_q) && (cfg_ring_size == size_q)));

  // Software keeps the head and the tail inside the ring
  m_ring_size :
  assume property (@(posedge clk) (cfg_ring_size != '0) && (cfg_ring_size <= RING_W'(MAX_RING)) &&
                   (cfg_tail < cfg_ring_size) && (ring_head < cfg_ring_size) &&
                   (!head_wr_valid || (head_wr_data < cfg_ring_size)));

  // Responses answer requests
  m_response_expected :
  assume property (@(posedge clk) !s_dsc_valid || (rsp_pending != 2'd0));

  // One answer per semaphore write
  m_sem_done_expected :
  assume property (@(posedge clk) !s_sem_done_valid || (sig_out && !sem_answered));

  m_done_expected :
  assume property (@(posedge clk) !s_done_valid || handed[s_done_job]);

  m_error_expected :
  assume property (@(posedge clk) !s_err_valid || handed[s_err_job] ||
                   (sig_out && (s_err_job == m_sem_job)));

  // Withdrawn requests, for the cover task
  logic withdrawn;

  always_ff @(posedge clk) begin
    if (!rst_n) withdrawn <= 1'b0;
    else if (withdraw) withdrawn <= 1'b1;
  end

  c_second_withdrawn_first_due :
  cover property (@(posedge clk) rst_n && withdraw && ext_phase && ext_sent && !ext_beat &&
                  !s_dsc_valid);

  c_second_withdrawn_first_now :
  cover property (@(posedge clk) rst_n && withdraw && ext_phase && ext_sent && s_dsc_valid);

  c_second_withdrawn_first_in :
  cover property (@(posedge clk) rst_n && withdraw && ext_phase && ext_sent && ext_beat);

  c_first_withdrawn :
  cover property (@(posedge clk) rst_n && withdraw && ext_phase && !ext_sent);

  c_poll_withdrawn :
  cover property (@(posedge clk) rst_n && withdraw && sem_phase);

  c_granted_at_drain :
  cover property (@(posedge clk) rst_n && m_dsc_valid && m_dsc_ready && drain_start && ext_phase);

  c_fetch_after_withdrawal :
  cover property (@(posedge clk) rst_n && withdrawn && launch);

endmodule

bind tmx_cmd tmx_cmd_env #(
    .LANES (LANES),
    .SPM_KB(SPM_KB)
) u_cmd_env (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_enable      (cfg_enable),
    .cfg_ring_base   (cfg_ring_base),
    .cfg_ring_size   (cfg_ring_size),
    .cfg_tail        (cfg_tail),
    .cfg_commit      (cfg_commit),
    .head_wr_valid   (head_wr_valid),
    .head_wr_data    (head_wr_data),
    .s_dsc_valid     (s_dsc_valid),
    .rsp_pending     (u_fetch.rsp_pending_reg),
    .s_sem_done_valid(s_sem_done_valid),
    .sig_out         (u_sig.out_reg),
    .m_job_valid     (m_job_valid),
    .m_job_ready     (m_job_ready),
    .m_job_data      (m_job_data),
    .s_done_valid    (s_done_valid),
    .s_done_job      (s_done_job),
    .s_err_valid     (s_err_valid),
    .s_err_job       (s_err_job),
    .m_sem_job       (m_sem_job),
    .flush           (flush),
    .ring_head       (ring_head),
    .m_dsc_valid     (m_dsc_valid),
    .m_dsc_ready     (m_dsc_ready),
    .drain_start     (drain_start),
    .launch          (launch),
    .withdraw        (u_fetch.withdraw),
    .ext_phase       (ext_phase),
    .ext_sent        (u_fetch.ext_sent_reg),
    .ext_beat        (u_fetch.ext_beat_reg),
    .sem_phase       (u_fetch.sem_phase_reg)
);
