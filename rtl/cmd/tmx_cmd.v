// Descriptor ring controller. We fetch one 64-byte descriptor at a time from
// the ring, decode it into a job for tmx_seq and keep it there until tmx_seq
// takes it, so the next job is ready while the current one runs. Jobs are
// numbered modulo 16, at most four are in flight and they retire in order. An
// error, a rejected descriptor or an abort drains the later jobs, lets the
// earlier ones retire, flushes the engine and halts the ring at the failed job.
// A job with the fence bit is held here until every earlier job has retired.
// Floating-point and MX jobs also read their 64-byte extension record below the
// parameter records on the descriptor stream. A GEMM or attention job is handed
// over while the record is read and again once it is in, and a convolution
// first works out its pixel count, K and image strides with a small sequential
// multiplier and is handed over after its record. FENCE and the semaphore jobs
// never reach tmx_seq: a fence retires here once it is the oldest job, a
// semaphore wait polls its word on the descriptor stream, and a semaphore
// signal hands its write to tmx_dma once it is the oldest job.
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
  reg [ RING_W-1:0] head_reg;
  reg [ RING_W-1:0] fetch_ptr_reg;

  // Jobs in flight, oldest first
  reg [  JOB_W-1:0] oldest_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [   JOBS-1:0] done_reg;
  reg [   JOBS-1:0] irq_flag_reg;

  // Descriptor fetch
  reg               req_valid_reg;
  reg [        1:0] rsp_pending_reg;
  reg [ AXI_AW-1:0] dsc_addr_reg;
  reg [  JOB_W-1:0] fetch_job_reg;

  // Extension record fetch, one or two beats
  reg               ext_phase_reg;
  reg               ext_beat_reg;
  reg               ext_two_reg;
  reg               ext_sent_reg;
  reg [        5:0] ext_shift_reg;
  reg [ DESC_W-1:0] ext_low_reg;

  // Semaphore wait
  reg               sem_phase_reg;
  reg               sem_waiting_reg;
  reg               sem_fence_reg;
  reg [        6:0] sem_gap_reg;
  reg [ AXI_AW-1:0] sem_addr_reg;
  reg [        3:0] sem_word_reg;
  reg [       31:0] sem_value_reg;
  reg [       31:0] sem_mask_reg;

  // Decoded job waiting for tmx_seq
  reg               job_valid_reg;
  reg               job_fence_reg;
  reg               job_self_reg;
  reg               job_sig_reg;
  reg               job_twice_reg;
  reg [ JOBD_W-1:0] job_data_reg;
  reg [ AXI_AW-1:0] job_sem_addr_reg;
  reg [       31:0] job_sem_value_reg;

  // Convolution arithmetic
  reg               calc_phase_reg;
  reg [        2:0] calc_step_reg;
  reg               conv_reg;
  reg               ext_needed_reg;

  // Semaphore signals waiting for their turn, oldest at the head
  localparam integer SIG_DEPTH = 4;
  localparam integer SIG_PTR_W = 2;
  reg  [  SIG_PTR_W:0] sig_count_reg;
  reg  [SIG_PTR_W-1:0] sig_head_reg;
  reg  [SIG_PTR_W-1:0] sig_tail_reg;
  reg                  sig_out_reg;
  reg                  sig_done_reg;
  reg  [    JOB_W-1:0] sig_job_reg        [0:SIG_DEPTH-1];
  reg  [   AXI_AW-1:0] sig_addr_reg       [0:SIG_DEPTH-1];
  reg  [         31:0] sig_value_reg      [0:SIG_DEPTH-1];

  // Drain and halt
  reg                  halted_reg;
  reg                  draining_reg;
  reg                  drain_abort_reg;
  reg  [    JOB_W-1:0] drain_job_reg;
  reg  [    ERR_W-1:0] drain_code_reg;
  reg  [   AXI_AW-1:0] drain_addr_reg;

  // Events and syndrome
  reg                  flush_reg;
  reg                  ev_done_reg;
  reg                  ev_error_reg;
  reg                  ev_abort_reg;
  reg  [    ERR_W-1:0] err_code_reg;
  reg  [   RING_W-1:0] err_index_reg;
  reg  [   AXI_AW-1:0] err_addr_reg;

  // Decode
  wire [   JOBD_W-1:0] decoded_job;
  wire [    ERR_W-1:0] reject_code;
  wire                 decoded_ext;
  wire                 decoded_fence_job;
  wire                 decoded_sem_wait;
  wire                 decoded_sem_signal;
  wire                 decoded_conv;
  wire                 decoded_irq;
  wire                 decoded_fence;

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

  // Retire
  wire done_in_window = s_done_valid && (done_age < count_job);
  wire fence_retire;
  wire sem_match;
  wire [JOB_W-1:0] sig_job_head = sig_job_reg[sig_head_reg];
  reg sem_done_reg;
  wire [JOBS-1:0] done_own = (fence_retire ? (1 << job_data_reg[J_JOB+:JOB_W]) : {JOBS{1'b0}}) |
      (sem_done_reg ? (1 << fetch_job_reg) : {JOBS{1'b0}}) |
      (sig_done_reg ? (1 << sig_job_head) : {JOBS{1'b0}});
  wire [JOBS-1:0] done_now = done_reg | done_own |
      (done_in_window ? (1 << s_done_job) : {JOBS{1'b0}});
  wire oldest_blocked = draining_reg && (drain_age == {JOB_W{1'b0}});
  wire retire = (count_reg != {COUNT_W{1'b0}}) && done_now[oldest_reg] && !oldest_blocked;
  wire [JOB_W-1:0] oldest_after = retire ? oldest_reg + 1'b1 : oldest_reg;

  // Drain completion
  wire rsp_wait = rsp_pending_reg != 2'd0;
  wire fetch_busy = req_valid_reg || rsp_wait || ext_phase_reg || sem_phase_reg || calc_phase_reg;
  wire older_retired = (count_reg == {COUNT_W{1'b0}}) || oldest_blocked;
  wire drain_done = draining_reg && older_retired && !fetch_busy && dma_quiet;

  // Error intake, oldest failure wins and an abort drains everything
  wire err_in_window = s_err_valid && (err_age < count_job) && !(retire && err_age == 0);
  wire err_older = !draining_reg || (err_age < drain_age);
  wire abort_draining = draining_reg && drain_abort_reg;
  wire take_dma_err = err_in_window && err_older && !abort_draining && !ctl_abort && !drain_done;

  wire rsp_take = s_dsc_valid && rsp_wait;
  wire rsp_error = s_dsc_resp[1];
  wire [ERR_W-1:0] rsp_code =
      rsp_error ? ((s_dsc_resp == AXI_RESP_DECERR) ? ERR_RD_DECERR : ERR_RD_SLVERR) : reject_code;
  wire drain_start = ctl_abort || take_dma_err;
  wire rsp_keep = rsp_take && !draining_reg && !drain_start;
  wire dsc_phase = !ext_phase_reg && !sem_phase_reg;
  wire rsp_fail = rsp_keep && (rsp_error || (dsc_phase && (reject_code != ERR_NONE)));
  wire dsc_ok = rsp_keep && dsc_phase && !rsp_fail;
  wire sem_start = dsc_ok && decoded_sem_wait;
  wire ext_ok = rsp_keep && ext_phase_reg && !rsp_error;

  // The record sits at P - 64 with no alignment, so it may span two beats. We
  // request the second beat as soon as the first is accepted, which keeps the
  // fetch time independent of where the record lies. No second request goes
  // out once a drain has begun, so then the first response ends the phase.
  // A convolution reads its record after its products, from the P it keeps.
  wire ext_req_more = req_valid_reg && m_dsc_ready && ext_phase_reg && ext_two_reg &&
      !ext_sent_reg && !draining_reg && !drain_start;
  wire ext_last = rsp_take && ext_phase_reg && (ext_beat_reg || !ext_two_reg || !ext_sent_reg);
  wire ext_low = ext_ok && !ext_last;
  wire ext_end = ext_ok && ext_last;

  // A failing first beat of two answers after the second request has moved
  // the address on
  wire rsp_early = ext_phase_reg && ext_sent_reg && !ext_beat_reg;
  wire [AXI_AW-1:0] rsp_addr = rsp_early ?
      dsc_addr_reg - {{(AXI_AW - 7) {1'b0}}, 7'd64} : dsc_addr_reg;

  wire [AXI_AW-1:0] p_addr = calc_phase_reg ? job_data_reg[J_P_ADDR+:AXI_AW] :
      {s_dsc_data[D_P_HI+:8], s_dsc_data[D_P_LO+:32]};
  wire [AXI_AW-1:0] ext_addr = p_addr - {{(AXI_AW - 7) {1'b0}}, 7'd64};
  wire [AXI_AW-1:0] ext_first = {ext_addr[AXI_AW-1:6], 6'b000000};
  wire [AXI_AW-1:0] ext_second = dsc_addr_reg + {{(AXI_AW - 7) {1'b0}}, 7'd64};
  wire [2*DESC_W-1:0] ext_pair = ext_two_reg ? {s_dsc_data, ext_low_reg} :
      {{DESC_W{1'b0}}, s_dsc_data};
  wire [2*DESC_W-1:0] ext_shifted = ext_pair >> {ext_shift_reg, 3'b000};
  wire [DESC_W-1:0] ext_record = ext_shifted[DESC_W-1:0];

  // Convolution products, one after the other on one multiplier: OW*OH, then
  // times batch (the GEMM M), Cp*R, then times S (K), IH*a_row_stride, and
  // after the extension record IH*sa_stride. A pixel count past MDIM_W bits
  // rejects the descriptor before its record is read.
  localparam [2:0] CS_PIX = 3'd0;
  localparam [2:0] CS_M = 3'd1;
  localparam [2:0] CS_KR = 3'd2;
  localparam [2:0] CS_K = 3'd3;
  localparam [2:0] CS_IMG = 3'd4;
  localparam [2:0] CS_SIMG = 3'd5;
  localparam [2:0] CS_LOAD = 3'd7;  // the descriptor fields reach job_data_reg
  localparam integer PROD_W = 48;

  wire mul_busy;
  wire [PROD_W-1:0] mul_product;
  wire calc_live = calc_phase_reg && !draining_reg && !drain_start;
  wire calc_step_done = calc_live && !mul_busy;
  wire calc_overflow = mul_product[PROD_W-1:MDIM_W] != {(PROD_W - MDIM_W) {1'b0}};
  wire calc_fail = calc_step_done && (calc_step_reg == CS_M) && calc_overflow;
  wire calc_img_done = calc_step_done && (calc_step_reg == CS_IMG);
  wire calc_simg_done = calc_step_done && (calc_step_reg == CS_SIMG);
  wire calc_ext = calc_img_done && ext_needed_reg;
  wire calc_begin = dsc_ok && decoded_conv;
  wire calc_start = (ext_end && conv_reg) ||
      (calc_step_done && !calc_fail && (calc_step_reg != CS_IMG) && (calc_step_reg != CS_SIMG));
  wire [2:0] calc_step_next = (ext_end && conv_reg) ? CS_SIMG : calc_step_reg + 1'b1;

  // Cp = 32 * ceil(C_in / 32), up to 2^16
  wire [DIM_W:0] cin_sum = {1'b0, job_data_reg[J_CV_CIN+:DIM_W]} + {{(DIM_W - 4) {1'b0}}, 5'd31};
  wire [DIM_W:0] cp_elems = {cin_sum[DIM_W:5], 5'b00000};
  wire [AXI_AW-1:0] sa_stride_in = {{(AXI_AW - 32) {1'b0}}, ext_record[X_SA_STRIDE+:32]};
  reg [AXI_AW-1:0] mul_a;
  reg [DIM_W-1:0] mul_b;

  always @(*) begin
    case (calc_step_next)
      CS_PIX: begin
        mul_a = {{(AXI_AW - DIM_W) {1'b0}}, job_data_reg[J_CV_OW+:DIM_W]};
        mul_b = job_data_reg[J_CV_OH+:DIM_W];
      end
      CS_M: begin
        mul_a = mul_product[AXI_AW-1:0];
        mul_b = {{(DIM_W - BATCH_W) {1'b0}}, job_data_reg[J_BATCH+:BATCH_W]};
      end
      CS_KR: begin
        mul_a = {{(AXI_AW - DIM_W - 1) {1'b0}}, cp_elems};
        mul_b = {{(DIM_W - GEO_W) {1'b0}}, job_data_reg[J_CV_R+:GEO_W]};
      end
      CS_K: begin
        mul_a = mul_product[AXI_AW-1:0];
        mul_b = {{(DIM_W - GEO_W) {1'b0}}, job_data_reg[J_CV_S+:GEO_W]};
      end
      CS_IMG: begin
        mul_a = {{(AXI_AW - 32) {1'b0}}, job_data_reg[J_A_STRIDE+:32]};
        mul_b = job_data_reg[J_CV_IH+:DIM_W];
      end
      default: begin
        mul_a = sa_stride_in;
        mul_b = job_data_reg[J_CV_IH+:DIM_W];
      end
    endcase
  end

  tmx_cmd_mul #(
      .A_W(AXI_AW),
      .B_W(DIM_W),
      .P_W(PROD_W)
  ) u_mul (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (calc_start),
      .multiplicand(mul_a),
      .multiplier  (mul_b),
      .busy        (mul_busy),
      .product     (mul_product)
  );

  // A job whose record only adds scale, clamp and store-scale fields is offered
  // to tmx_seq as soon as its descriptor is in, so its A and B loads overlap
  // the record read. tmx_seq takes such a job twice: first to start the walk,
  // then after the record has arrived, for the record fields. A convolution
  // needs the record for its image strides and is offered once, as before.
  wire early_job = dsc_ok && decoded_ext && !decoded_conv;
  wire ext_start = early_job || calc_ext;
  wire rsp_job = (dsc_ok && !decoded_sem_wait && !decoded_conv) || (ext_end && !conv_reg) ||
      (calc_img_done && !ext_needed_reg) || calc_simg_done;

  // Semaphore polls, at least 64 cycles from one response to the next
  // request. A match marks the job done one cycle later, which keeps the
  // response path out of the retire and error logic.
  wire sem_ok = rsp_keep && sem_phase_reg && !rsp_error;
  wire [31:0] sem_word = s_dsc_data[{sem_word_reg, 5'b00000}+:32];
  assign sem_match = sem_ok && (((sem_word ^ sem_value_reg) & sem_mask_reg) == 32'd0);
  wire sem_retry = sem_ok && !sem_match;
  wire sem_turn = !sem_fence_reg || (fetch_job_reg == oldest_reg);
  wire sem_poll = sem_waiting_reg && (sem_gap_reg == 7'd0) && sem_turn && !draining_reg &&
      !drain_start;
  wire [AXI_AW-1:0] sem_first = {s_dsc_data[D_A_HI+:8], s_dsc_data[D_A_LO+6+:26], 6'b000000};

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

  // Descriptor and extension record fetch
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      rsp_pending_reg <= 2'd0;
      ext_phase_reg <= 1'b0;
      sem_phase_reg <= 1'b0;
      sem_waiting_reg <= 1'b0;
      sem_gap_reg <= 7'd0;
      sem_done_reg <= 1'b0;
      calc_phase_reg <= 1'b0;
      calc_step_reg <= CS_PIX;
    end else begin
      sem_done_reg <= sem_match;
      if (calc_begin) begin
        calc_phase_reg <= 1'b1;
        calc_step_reg  <= CS_LOAD;
      end else if (calc_start) begin
        calc_phase_reg <= 1'b1;
        calc_step_reg  <= calc_step_next;
      end else if (calc_fail || calc_img_done || calc_simg_done || draining_reg) begin
        calc_phase_reg <= 1'b0;
      end
      if (launch || ext_start || ext_req_more || sem_poll) begin
        req_valid_reg <= 1'b1;
      end else if (m_dsc_ready) begin
        req_valid_reg <= 1'b0;
      end
      rsp_pending_reg <= rsp_pending_reg + {1'b0, req_valid_reg && m_dsc_ready} -
          {1'b0, s_dsc_valid && rsp_wait};
      if (ext_start) begin
        ext_phase_reg <= 1'b1;
      end else if (ext_last) begin
        ext_phase_reg <= 1'b0;
      end
      if (sem_start) begin
        sem_phase_reg <= 1'b1;
      end else if ((rsp_take && sem_phase_reg && !sem_retry) ||
                   (sem_waiting_reg && draining_reg)) begin
        sem_phase_reg <= 1'b0;
      end
      if (sem_start || sem_retry) begin
        sem_waiting_reg <= 1'b1;
      end else if (sem_poll || draining_reg) begin
        sem_waiting_reg <= 1'b0;
      end
      if (sem_retry) begin
        sem_gap_reg <= 7'd63;
      end else if (sem_start) begin
        sem_gap_reg <= 7'd0;
      end else if (sem_gap_reg != 7'd0) begin
        sem_gap_reg <= sem_gap_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sem_start) begin
      sem_addr_reg  <= sem_first;
      sem_word_reg  <= s_dsc_data[D_A_LO+2+:4];
      sem_value_reg <= s_dsc_data[D_SEM_VALUE+:32];
      sem_mask_reg  <= s_dsc_data[D_SEM_MASK+:32];
      sem_fence_reg <= decoded_fence;
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      dsc_addr_reg  <= launch_addr;
      fetch_job_reg <= oldest_reg + count_job;
    end else if (ext_start) begin
      dsc_addr_reg <= ext_first;
    end else if (ext_req_more) begin
      dsc_addr_reg <= ext_second;
    end else if (sem_poll) begin
      dsc_addr_reg <= sem_addr_reg;
    end
    if (ext_start) begin
      ext_shift_reg <= ext_addr[5:0];
    end
    if (ext_low) begin
      ext_low_reg <= s_dsc_data;
    end
    if (dsc_ok) begin
      irq_flag_reg[fetch_job_reg] <= decoded_irq;
    end
  end

  // Extension record beats
  always @(posedge clk) begin
    if (!rst_n) begin
      ext_two_reg  <= 1'b0;
      ext_sent_reg <= 1'b0;
      ext_beat_reg <= 1'b0;
    end else if (ext_start) begin
      ext_two_reg  <= ext_addr[5:0] != 6'd0;
      ext_sent_reg <= 1'b0;
      ext_beat_reg <= 1'b0;
    end else begin
      if (ext_req_more) begin
        ext_sent_reg <= 1'b1;
      end
      if (rsp_take && ext_phase_reg) begin
        ext_beat_reg <= 1'b1;
      end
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
  // be fetched while it waits for the earlier ones to retire. The queue holds
  // as many entries as jobs may be in flight, so it never refuses one.
  wire sig_valid = sig_count_reg != {(SIG_PTR_W + 1) {1'b0}};
  wire sig_full = sig_count_reg == SIG_DEPTH[SIG_PTR_W:0];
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
        job_valid_reg <= job_take && job_twice_reg && !ext_phase_reg;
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
      case (calc_step_reg)
        CS_M: job_data_reg[J_M+:MDIM_W] <= mul_product[MDIM_W-1:0];
        CS_K: job_data_reg[J_K+:KDIM_W] <= mul_product[KDIM_W-1:0];
        CS_IMG: job_data_reg[J_CV_IMG+:AXI_AW] <= mul_product[AXI_AW-1:0];
        CS_SIMG: job_data_reg[J_CV_SIMG+:AXI_AW] <= mul_product[AXI_AW-1:0];
        default: ;
      endcase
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

  wire unused_ext = ^{ext_record[DESC_W-1:X_SD_BSTR+32], ext_record[X_SD_HI+8+:8],
      ext_shifted[2*DESC_W-1:DESC_W], mul_product[PROD_W-1:AXI_AW], cin_sum[4:0]};

  // Semaphore signal. The write at the head goes out once every earlier job
  // has retired, and a drain that stops the job withdraws the request.
  wire sig_turn = sig_valid && !sig_out_reg && (sig_job_head == oldest_reg) && !oldest_blocked;

  always @(posedge clk) begin
    if (!rst_n) begin
      sig_count_reg <= {(SIG_PTR_W + 1) {1'b0}};
      sig_head_reg  <= {SIG_PTR_W{1'b0}};
      sig_tail_reg  <= {SIG_PTR_W{1'b0}};
      sig_out_reg   <= 1'b0;
      sig_done_reg  <= 1'b0;
    end else begin
      sig_done_reg <= s_sem_done_valid && sig_out_reg && !drain_done;
      if (drain_done) begin
        sig_count_reg <= {(SIG_PTR_W + 1) {1'b0}};
        sig_head_reg  <= {SIG_PTR_W{1'b0}};
        sig_tail_reg  <= {SIG_PTR_W{1'b0}};
        sig_out_reg   <= 1'b0;
      end else begin
        sig_count_reg <= sig_count_reg + {{SIG_PTR_W{1'b0}}, sig_move} -
            {{SIG_PTR_W{1'b0}}, sig_done_reg};
        if (sig_move) begin
          sig_tail_reg <= sig_tail_reg + 1'b1;
        end
        if (sig_done_reg) begin
          sig_head_reg <= sig_head_reg + 1'b1;
          sig_out_reg  <= 1'b0;
        end else if (sig_turn && m_sem_ready) begin
          sig_out_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (sig_move) begin
      sig_job_reg[sig_tail_reg]   <= job_data_reg[J_JOB+:JOB_W];
      sig_addr_reg[sig_tail_reg]  <= job_sem_addr_reg;
      sig_value_reg[sig_tail_reg] <= job_sem_value_reg;
    end
  end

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

  assign m_dsc_valid  = req_valid_reg;
  assign m_dsc_addr   = dsc_addr_reg;
  assign m_job_valid  = job_offered;
  assign m_job_data   = job_data_reg;

  assign drain_active = draining_reg;
  assign drain_job    = drain_job_reg;
  assign oldest_job   = oldest_reg;
  assign flush        = flush_reg;

  assign m_sem_valid  = sig_turn;
  assign m_sem_job    = sig_job_head;
  assign m_sem_addr   = sig_addr_reg[sig_head_reg];
  assign m_sem_data   = sig_value_reg[sig_head_reg];

endmodule
