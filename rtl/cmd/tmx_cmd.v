// Descriptor ring controller. We fetch one 64-byte descriptor at a time from
// the ring, decode it into a job for tmx_seq and keep it in a slot until
// tmx_seq takes it, so the next job is ready while the current one runs. Jobs
// are numbered modulo 16, at most four are in flight and they retire in order.
// An error, a rejected descriptor or an abort drains the later jobs, lets the
// earlier ones retire, flushes the engine and halts the ring at the failed job.
// A job with the fence bit is held here until every earlier job has retired.
// FENCE and the semaphore jobs never reach tmx_seq: a fence retires here once
// it is the oldest job, a semaphore wait polls its word on the descriptor
// stream, and a semaphore signal queues its write for tmx_dma.
module tmx_cmd #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    cfg_enable,
    cfg_ring_base,
    cfg_ring_size,
    cfg_tail,
    ctl_abort,
    ctl_restart,
    head_wr_valid,
    head_wr_data,
    cfg_commit,
    ring_head,
    cmd_busy,
    cmd_halted,
    ev_done,
    ev_error,
    ev_abort,
    err_code,
    err_index,
    err_addr,
    m_dsc_valid,
    m_dsc_ready,
    m_dsc_addr,
    s_dsc_valid,
    s_dsc_data,
    s_dsc_resp,
    m_job_valid,
    m_job_ready,
    m_job_data,
    m_sem_valid,
    m_sem_ready,
    m_sem_job,
    m_sem_addr,
    m_sem_data,
    s_sem_done_valid,
    s_done_valid,
    s_done_job,
    s_err_valid,
    s_err_code,
    s_err_job,
    s_err_addr,
    drain_active,
    drain_job,
    oldest_job,
    dma_quiet,
    flush,
    fetch_stop,
    cmd_idle,
    work_pending
);

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire cfg_enable;
  input wire [AXI_AW-1:0] cfg_ring_base;
  input wire [RING_W-1:0] cfg_ring_size;
  input wire [RING_W-1:0] cfg_tail;
  input wire ctl_abort;
  input wire ctl_restart;
  input wire head_wr_valid;
  input wire [RING_W-1:0] head_wr_data;
  output wire cfg_commit;

  output wire [RING_W-1:0] ring_head;
  output wire cmd_busy;
  output wire cmd_halted;
  output wire ev_done;
  output wire ev_error;
  output wire ev_abort;
  output wire [ERR_W-1:0] err_code;
  output wire [RING_W-1:0] err_index;
  output wire [AXI_AW-1:0] err_addr;

  output wire m_dsc_valid;
  input wire m_dsc_ready;
  output wire [AXI_AW-1:0] m_dsc_addr;
  input wire s_dsc_valid;
  input wire [DESC_W-1:0] s_dsc_data;
  input wire [1:0] s_dsc_resp;

  output wire m_job_valid;
  input wire m_job_ready;
  output wire [JOBD_W-1:0] m_job_data;

  output wire m_sem_valid;
  input wire m_sem_ready;
  output wire [JOB_W-1:0] m_sem_job;
  output wire [AXI_AW-1:0] m_sem_addr;
  output wire [31:0] m_sem_data;
  input wire s_sem_done_valid;
  input wire s_done_valid;
  input wire [JOB_W-1:0] s_done_job;

  input wire s_err_valid;
  input wire [ERR_W-1:0] s_err_code;
  input wire [JOB_W-1:0] s_err_job;
  input wire [AXI_AW-1:0] s_err_addr;
  output wire drain_active;
  output wire [JOB_W-1:0] drain_job;
  output wire [JOB_W-1:0] oldest_job;
  input wire dma_quiet;
  output wire flush;

  input wire fetch_stop;
  output wire cmd_idle;
  output wire work_pending;

  localparam integer JOBS = 1 << JOB_W;
  localparam integer COUNT_W = 3;
  localparam [COUNT_W-1:0] MAX_IN_FLIGHT = 3'd4;
  localparam integer DSC_SHIFT = 6;  // 64-byte descriptors


  // Ring pointers
  reg  [ RING_W-1:0] head_reg;
  reg  [ RING_W-1:0] fetch_ptr_reg;

  // Jobs in flight, oldest first
  reg  [  JOB_W-1:0] oldest_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg  [   JOBS-1:0] done_reg;
  reg  [   JOBS-1:0] irq_flag_reg;
  reg  [  JOB_W-1:0] fetch_job_reg;

  // Decoded job waiting for tmx_seq
  reg                job_valid_reg;
  reg                job_fence_reg;
  reg                job_self_reg;
  reg                job_sig_reg;
  reg                job_twice_reg;
  reg  [ JOBD_W-1:0] job_data_reg;
  reg  [ AXI_AW-1:0] job_sem_addr_reg;
  reg  [       31:0] job_sem_value_reg;
  reg                conv_reg;
  reg                ext_needed_reg;

  // Drain and halt
  reg                halted_reg;
  reg                draining_reg;
  reg                drain_abort_reg;
  reg  [  JOB_W-1:0] drain_job_reg;
  reg  [  ERR_W-1:0] drain_code_reg;
  reg  [ AXI_AW-1:0] drain_addr_reg;

  // Events and syndrome
  reg                flush_reg;
  reg                ev_done_reg;
  reg                ev_error_reg;
  reg                ev_abort_reg;
  reg  [  ERR_W-1:0] err_code_reg;
  reg  [ RING_W-1:0] err_index_reg;
  reg  [ AXI_AW-1:0] err_addr_reg;

  // Decode
  wire [ JOBD_W-1:0] decoded_job;
  wire [  ERR_W-1:0] reject_code;
  wire               decoded_ext;
  wire               decoded_fence_job;
  wire               decoded_sem_wait;
  wire               decoded_sem_signal;
  wire               decoded_conv;
  wire               decoded_irq;
  wire               decoded_fence;

  tmx_cmd_decode #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_decode (
      .desc          (s_dsc_data),
      .job           (fetch_job_reg),
      .job_data      (decoded_job),
      .reject_code   (reject_code),
      .ext_needed    (decoded_ext),
      .fence_job     (decoded_fence_job),
      .sem_wait_job  (decoded_sem_wait),
      .sem_signal_job(decoded_sem_signal),
      .conv_job      (decoded_conv),
      .irq_flag      (decoded_irq),
      .fence_flag    (decoded_fence)
  );

  // Ring index steps
  wire [RING_W:0] head_plus = {1'b0, head_reg} + 1'b1;
  wire [RING_W:0] fetch_plus = {1'b0, fetch_ptr_reg} + 1'b1;
  wire [RING_W-1:0] head_step =
      (head_plus >= {1'b0, cfg_ring_size}) ? {RING_W{1'b0}} : head_plus[RING_W-1:0];
  wire [RING_W-1:0] fetch_step =
      (fetch_plus >= {1'b0, cfg_ring_size}) ? {RING_W{1'b0}} : fetch_plus[RING_W-1:0];

  // Ages count from the oldest job, so they order job numbers across the wrap
  wire [JOB_W-1:0] done_age = s_done_job - oldest_reg;
  wire [JOB_W-1:0] err_age = s_err_job - oldest_reg;
  wire [JOB_W-1:0] drain_age = drain_job_reg - oldest_reg;
  wire [JOB_W-1:0] count_job = {{(JOB_W - COUNT_W) {1'b0}}, count_reg};

  // Descriptor stream and convolution arithmetic, connected below
  wire fetch_active;
  wire dsc_ok;
  wire rsp_fail;
  wire [ERR_W-1:0] rsp_code;
  wire [AXI_AW-1:0] rsp_addr;
  wire ext_phase;
  wire ext_end;
  wire [DESC_W-1:0] ext_record;
  wire sem_done;
  wire calc_phase;
  wire calc_step_done;
  wire calc_set_m;
  wire calc_set_k;
  wire [AXI_AW-1:0] calc_product;
  wire calc_fail;
  wire calc_img_done;
  wire calc_simg_done;
  wire calc_ext;

  // Semaphore signal queue, connected below
  wire sig_full;
  wire sig_done;

  // Retire
  wire done_in_window = s_done_valid && (done_age < count_job);
  wire fence_retire;
  wire [JOBS-1:0] done_own = (fence_retire ? (1 << job_data_reg[J_JOB+:JOB_W]) : {JOBS{1'b0}}) |
      (sem_done ? (1 << fetch_job_reg) : {JOBS{1'b0}}) |
      (sig_done ? (1 << m_sem_job) : {JOBS{1'b0}});
  wire [JOBS-1:0] done_now = done_reg | done_own |
      (done_in_window ? (1 << s_done_job) : {JOBS{1'b0}});
  wire oldest_blocked = draining_reg && (drain_age == {JOB_W{1'b0}});
  wire retire = (count_reg != {COUNT_W{1'b0}}) && done_now[oldest_reg] && !oldest_blocked;
  wire [JOB_W-1:0] oldest_after = retire ? oldest_reg + 1'b1 : oldest_reg;

  // Drain completion
  wire fetch_busy = fetch_active || calc_phase;
  wire older_retired = (count_reg == {COUNT_W{1'b0}}) || oldest_blocked;
  wire drain_done = draining_reg && older_retired && !fetch_busy && dma_quiet;

  // Error intake, oldest failure wins and an abort drains everything
  wire err_in_window = s_err_valid && (err_age < count_job) && !(retire && err_age == 0);
  wire err_older = !draining_reg || (err_age < drain_age);
  wire abort_draining = draining_reg && drain_abort_reg;
  wire take_dma_err = err_in_window && err_older && !abort_draining && !ctl_abort && !drain_done;
  wire drain_start = ctl_abort || take_dma_err;

  // A job whose record only adds scale, index, clamp and store-scale fields is
  // offered to tmx_seq as soon as its descriptor is in, so its A and B loads
  // overlap the record read. tmx_seq takes such a job twice: first to start
  // the walk, then after the record has arrived, for the record fields. A
  // convolution needs the record for its image strides and is offered once,
  // after it.
  wire early_job = dsc_ok && decoded_ext && !decoded_conv;
  wire ext_start = early_job || calc_ext;
  wire rsp_job = (dsc_ok && !decoded_sem_wait && !decoded_conv) || (ext_end && !conv_reg) ||
      (calc_img_done && !ext_needed_reg) || calc_simg_done;

  // Fetch launch
  wire fetch_open = cfg_enable && !halted_reg && !draining_reg && !fetch_stop &&
      (cfg_ring_size != {RING_W{1'b0}}) && (fetch_ptr_reg != cfg_tail);
  wire launch = fetch_open && (count_reg < MAX_IN_FLIGHT) && !fetch_busy && !job_valid_reg &&
      !drain_start;
  wire [AXI_AW-1:0] launch_addr =
      cfg_ring_base + {{(AXI_AW - RING_W - DSC_SHIFT) {1'b0}}, fetch_ptr_reg, {DSC_SHIFT{1'b0}}};

  wire head_write = head_wr_valid && (count_reg == {COUNT_W{1'b0}}) && !draining_reg &&
      (halted_reg || !cfg_enable);
  wire restart = ctl_restart && !ctl_abort && !draining_reg;

  // An abort reports the descriptor address of the oldest job
  wire [AXI_AW-1:0] head_addr =
      cfg_ring_base + {{(AXI_AW - RING_W - DSC_SHIFT) {1'b0}}, head_reg, {DSC_SHIFT{1'b0}}};

  // A convolution reads its record after its products, from the P it keeps
  wire [AXI_AW-1:0] params_addr = calc_phase ? job_data_reg[J_P_ADDR+:AXI_AW] :
      {s_dsc_data[D_P_HI+:8], s_dsc_data[D_P_LO+:32]};

  tmx_cmd_fetch #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .launch      (launch),
      .launch_addr (launch_addr),
      .record_start(ext_start),
      .params_addr (params_addr),
      .reject_code (reject_code),
      .sem_wait_job(decoded_sem_wait),
      .fence_flag  (decoded_fence),
      .fetch_job   (fetch_job_reg),
      .oldest_job  (oldest_reg),
      .draining    (draining_reg),
      .drain_start (drain_start),
      .m_dsc_valid (m_dsc_valid),
      .m_dsc_ready (m_dsc_ready),
      .m_dsc_addr  (m_dsc_addr),
      .s_dsc_valid (s_dsc_valid),
      .s_dsc_data  (s_dsc_data),
      .s_dsc_resp  (s_dsc_resp),
      .busy        (fetch_active),
      .dsc_ok      (dsc_ok),
      .rsp_fail    (rsp_fail),
      .rsp_code    (rsp_code),
      .rsp_addr    (rsp_addr),
      .record_phase(ext_phase),
      .record_end  (ext_end),
      .record      (ext_record),
      .sem_done    (sem_done)
  );

  tmx_cmd_conv #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_conv (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (dsc_ok && decoded_conv),
      .record_done     (ext_end && conv_reg),
      .record_needed   (ext_needed_reg),
      .draining        (draining_reg),
      .drain_start     (drain_start),
      .out_width       (job_data_reg[J_CV_OW+:DIM_W]),
      .out_height      (job_data_reg[J_CV_OH+:DIM_W]),
      .batch           (job_data_reg[J_BATCH+:BATCH_W]),
      .channels        (job_data_reg[J_CV_CIN+:DIM_W]),
      .kernel_rows     (job_data_reg[J_CV_R+:GEO_W]),
      .kernel_cols     (job_data_reg[J_CV_S+:GEO_W]),
      .in_height       (job_data_reg[J_CV_IH+:DIM_W]),
      .a_stride        (job_data_reg[J_A_STRIDE+:32]),
      .sa_stride       (ext_record[X_SA_STRIDE+:32]),
      .busy            (calc_phase),
      .step_done       (calc_step_done),
      .set_rows        (calc_set_m),
      .set_depth       (calc_set_k),
      .product         (calc_product),
      .overflow        (calc_fail),
      .image_done      (calc_img_done),
      .scale_image_done(calc_simg_done),
      .record_start    (calc_ext)
  );

  // Ring and job window
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg      <= {RING_W{1'b0}};
      fetch_ptr_reg <= {RING_W{1'b0}};
      oldest_reg    <= {JOB_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
      done_reg      <= {JOBS{1'b0}};
      halted_reg    <= 1'b0;
    end else begin
      oldest_reg <= oldest_after;
      if (drain_done) begin
        count_reg     <= {COUNT_W{1'b0}};
        done_reg      <= {JOBS{1'b0}};
        fetch_ptr_reg <= head_reg;
        halted_reg    <= 1'b1;
      end else begin
        count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, launch} -
            {{(COUNT_W - 1) {1'b0}}, retire};
        done_reg <= done_now & ~(retire ? (1 << oldest_reg) : {JOBS{1'b0}});
        if (launch) begin
          fetch_ptr_reg <= fetch_step;
        end else if (head_write) begin
          fetch_ptr_reg <= head_wr_data;
        end
        if (restart) begin
          halted_reg <= 1'b0;
        end
      end
      if (retire) begin
        head_reg <= head_step;
      end else if (head_write) begin
        head_reg <= head_wr_data;
      end
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      fetch_job_reg <= oldest_reg + count_job;
    end
    if (dsc_ok) begin
      irq_flag_reg[fetch_job_reg] <= decoded_irq;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      conv_reg <= 1'b0;
      ext_needed_reg <= 1'b0;
    end else if (dsc_ok) begin
      conv_reg <= decoded_conv;
      ext_needed_reg <= decoded_ext;
    end
  end

  // Decoded job, held back while it carries a fence and an older job is in
  // flight. Once it is the oldest it stays so until tmx_seq has taken it.
  wire job_is_oldest = (job_data_reg[J_JOB+:JOB_W] == oldest_reg);
  wire job_offered = job_valid_reg && !job_self_reg && (!job_fence_reg || job_is_oldest);
  assign fence_retire = job_valid_reg && job_self_reg && !job_sig_reg && job_is_oldest &&
      !oldest_blocked && !draining_reg;

  // A semaphore signal leaves the slot for its own queue, so later jobs can
  // be fetched while it waits for the earlier ones to retire
  wire sig_move = job_valid_reg && job_sig_reg && !sig_full && !draining_reg;

  // The second offer of an early job follows its first take once the record
  // is in, at once if it came before
  wire job_take = job_offered && m_job_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid_reg <= 1'b0;
      job_twice_reg <= 1'b0;
    end else if (drain_done) begin
      job_valid_reg <= 1'b0;
      job_twice_reg <= 1'b0;
    end else begin
      if (rsp_job) begin
        job_valid_reg <= 1'b1;
      end else if (job_take || fence_retire || sig_move) begin
        job_valid_reg <= job_take && job_twice_reg && !ext_phase;
      end
      if (early_job) begin
        job_twice_reg <= 1'b1;
      end else if (job_take) begin
        job_twice_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (dsc_ok) begin
      job_data_reg      <= decoded_job;
      job_fence_reg     <= decoded_fence || decoded_fence_job;
      job_self_reg      <= decoded_fence_job || decoded_sem_signal;
      job_sig_reg       <= decoded_sem_signal;
      job_sem_addr_reg  <= {s_dsc_data[D_A_HI+:8], s_dsc_data[D_A_LO+:32]};
      job_sem_value_reg <= s_dsc_data[D_SEM_VALUE+:32];
    end else if (calc_step_done) begin
      if (calc_set_m) begin
        job_data_reg[J_M+:MDIM_W] <= calc_product[MDIM_W-1:0];
      end
      if (calc_set_k) begin
        job_data_reg[J_K+:KDIM_W] <= calc_product[KDIM_W-1:0];
      end
      if (calc_img_done) begin
        job_data_reg[J_CV_IMG+:AXI_AW] <= calc_product;
      end
      if (calc_simg_done) begin
        job_data_reg[J_CV_SIMG+:AXI_AW] <= calc_product;
      end
    end else if (ext_end) begin
      job_data_reg[J_SA_ADDR+:AXI_AW] <= {ext_record[X_SA_HI+:8], ext_record[X_SA_LO+:32]};
      job_data_reg[J_SB_ADDR+:AXI_AW] <= {ext_record[X_SB_HI+:8], ext_record[X_SB_LO+:32]};
      job_data_reg[J_SD_ADDR+:AXI_AW] <= {ext_record[X_SD_HI+:8], ext_record[X_SD_LO+:32]};
      job_data_reg[J_SA_STRIDE+:32] <= ext_record[X_SA_STRIDE+:32];
      job_data_reg[J_SB_STRIDE+:32] <= ext_record[X_SB_STRIDE+:32];
      job_data_reg[J_SB_BLKSTR+:32] <= ext_record[X_SB_BLKSTR+:32];
      job_data_reg[J_SB_CHKSTR+:32] <= ext_record[X_SB_CHKSTR+:32];
      job_data_reg[J_SD_STRIDE+:32] <= ext_record[X_SD_STRIDE+:32];
      job_data_reg[J_CLAMP_LO_F+:32] <= ext_record[X_CLAMP_LO_F+:32];
      job_data_reg[J_CLAMP_HI_F+:32] <= ext_record[X_CLAMP_HI_F+:32];
      job_data_reg[J_LEAKY+:32] <= ext_record[X_LEAKY+:32];
      job_data_reg[J_SA_BSTR+:32] <= ext_record[X_SA_BSTR+:32];
      job_data_reg[J_SB_BSTR+:32] <= ext_record[X_SB_BSTR+:32];
      job_data_reg[J_SD_BSTR+:32] <= ext_record[X_SD_BSTR+:32];
    end
  end

  wire unused_ext = ^{ext_record[DESC_W-1:X_SD_BSTR+32], ext_record[X_SD_HI+8+:8]};

  tmx_cmd_sig #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_sig (
      .clk             (clk),
      .rst_n           (rst_n),
      .push            (sig_move),
      .push_job        (job_data_reg[J_JOB+:JOB_W]),
      .push_addr       (job_sem_addr_reg),
      .push_value      (job_sem_value_reg),
      .full            (sig_full),
      .oldest_job      (oldest_reg),
      .oldest_blocked  (oldest_blocked),
      .drain_done      (drain_done),
      .done            (sig_done),
      .m_sem_valid     (m_sem_valid),
      .m_sem_ready     (m_sem_ready),
      .m_sem_job       (m_sem_job),
      .m_sem_addr      (m_sem_addr),
      .m_sem_data      (m_sem_data),
      .s_sem_done_valid(s_sem_done_valid)
  );

  // Drain
  always @(posedge clk) begin
    if (!rst_n) begin
      draining_reg    <= 1'b0;
      drain_abort_reg <= 1'b0;
      drain_job_reg   <= {JOB_W{1'b0}};
      drain_code_reg  <= ERR_NONE;
      drain_addr_reg  <= {AXI_AW{1'b0}};
    end else begin
      if (drain_done) begin
        draining_reg <= 1'b0;
      end
      if (ctl_abort) begin
        draining_reg    <= 1'b1;
        drain_abort_reg <= 1'b1;
        drain_job_reg   <= drain_done ? oldest_reg : oldest_after;
        drain_code_reg  <= ERR_ABORT;
      end else if (take_dma_err) begin
        draining_reg    <= 1'b1;
        drain_abort_reg <= 1'b0;
        drain_job_reg   <= s_err_job;
        drain_code_reg  <= s_err_code;
        drain_addr_reg  <= s_err_addr;
      end else if (rsp_fail || calc_fail) begin
        draining_reg    <= 1'b1;
        drain_abort_reg <= 1'b0;
        drain_job_reg   <= fetch_job_reg;
        drain_code_reg  <= calc_fail ? ERR_SHAPE : rsp_code;
        drain_addr_reg  <= rsp_addr;
      end
    end
  end

  // Events and syndrome
  always @(posedge clk) begin
    if (!rst_n) begin
      flush_reg     <= 1'b0;
      ev_done_reg   <= 1'b0;
      ev_error_reg  <= 1'b0;
      ev_abort_reg  <= 1'b0;
      err_code_reg  <= ERR_NONE;
      err_index_reg <= {RING_W{1'b0}};
      err_addr_reg  <= {AXI_AW{1'b0}};
    end else begin
      flush_reg    <= drain_done;
      ev_done_reg  <= retire && irq_flag_reg[oldest_reg];
      ev_error_reg <= drain_done && !drain_abort_reg;
      ev_abort_reg <= drain_done && drain_abort_reg;
      if (drain_done) begin
        err_code_reg  <= drain_code_reg;
        err_index_reg <= head_reg;
        err_addr_reg  <= drain_abort_reg ? head_addr : drain_addr_reg;
      end
    end
  end

  assign ring_head    = head_reg;
  assign cmd_busy     = (count_reg != {COUNT_W{1'b0}}) || draining_reg;
  assign cmd_halted   = halted_reg;
  // Idle for the power controller means no job in flight and none that could
  // be fetched now, so a halted or disabled ring with descriptors left in it
  // is idle while it still counts as pending work for the Q-channel
  assign cmd_idle     = !cmd_busy && !fetch_open;
  assign work_pending = (count_reg != {COUNT_W{1'b0}}) || (head_reg != cfg_tail);
  assign cfg_commit   = !cmd_busy && !launch;

  assign ev_done      = ev_done_reg;
  assign ev_error     = ev_error_reg;
  assign ev_abort     = ev_abort_reg;
  assign err_code     = err_code_reg;
  assign err_index    = err_index_reg;
  assign err_addr     = err_addr_reg;

  assign m_job_valid  = job_offered;
  assign m_job_data   = job_data_reg;

  assign drain_active = draining_reg;
  assign drain_job    = drain_job_reg;
  assign oldest_job   = oldest_reg;
  assign flush        = flush_reg;

endmodule
