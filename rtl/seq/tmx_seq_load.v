// Load walker of the sequencer. It takes one GEMM, convolution or attention
// job at a time and walks its blocks in (batch, block row, block column) order
// with the K chunks innermost. Per block it claims the parameter parity,
// announces the block to tmx_post and queues the store command, and per chunk
// it claims the next scratchpad half and sends the A and B tile loads, then
// the two scale loads of MX jobs or the index tile of a 2:4 sparse B. A prior
// C job sends the block's LD_PRIOR after the loads of its first chunk, once
// compute has left the first chunk of every earlier block (prior_ok), so the
// lines overlap the previous block's last chunk. The walker runs ahead of
// compute by at most one chunk, because a half is claimed only after compute
// has released it. A convolution is a GEMM over batch*OH*OW output pixels
// whose A loads carry the im2col position kept by tmx_seq_conv, and B stored
// K x N (b_kn and ATTN_PV) is loaded with transposing commands. A job taken
// before its extension record is in sends its first chunk's A and B loads and
// waits for its second take before anything that reads a record field.
module tmx_seq_load #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    flush,
    s_job_valid,
    s_job_ready,
    s_job_data,
    job_slot_open,
    m_ld_valid,
    m_ld_ready,
    m_ld_cmd,
    m_st_valid,
    m_st_ready,
    m_st_cmd,
    m_blk_valid,
    m_blk_par,
    m_blk_info,
    half_free,
    half_loaded,
    prm_busy,
    prior_ok,
    half_acquire,
    prm_acquire,
    block_issue,
    block_issue_last,
    chunk_half,
    chunk_job,
    chunk_fmt_a,
    chunk_fmt_b,
    chunk_acc,
    chunk_init,
    chunk_par,
    chunk_need_prm,
    chunk_wide,
    chunk_mx,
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
    load_busy,
    load_idle,
    job_update,
    ext_wait,
    record_wait
);

  `include "tmx_defs.vh"

  localparam integer CHUNK_SH = $clog2(CHUNK_BYTES);
  localparam integer LINE_SH = $clog2(LINE_BYTES);
  localparam integer BI_W = MDIM_W - BLK_W;
  localparam integer BJ_W = DIM_W - BLK_W;
  localparam integer CV_W = LCMD_W - L_CV_B;
  localparam integer KB_W = KDIM_W + 1;  // K bytes of a row, 16-bit formats included
  localparam integer CHUNK_W = KB_W - CHUNK_SH;
  localparam integer STORE_DEPTH = 4;
  localparam integer MX_SH = 5;  // 32 elements per MX block
  localparam integer SCL_W = CHUNK_SH + 1 - MX_SH;  // scale bytes of a row and chunk, less one

  localparam integer LS_W = 4;
  localparam [LS_W-1:0] LS_IDLE = 4'd0;
  localparam [LS_W-1:0] LS_BLOCK = 4'd1;
  localparam [LS_W-1:0] LS_PARAM = 4'd2;
  localparam [LS_W-1:0] LS_CHUNK = 4'd3;
  localparam [LS_W-1:0] LS_LOAD_B = 4'd4;
  localparam [LS_W-1:0] LS_SCALE_A = 4'd5;
  localparam [LS_W-1:0] LS_SCALE_B = 4'd6;
  localparam [LS_W-1:0] LS_PRIOR = 4'd7;
  localparam [LS_W-1:0] LS_RECORD = 4'd8;
  localparam [LS_W-1:0] LS_INDEX = 4'd9;

  localparam integer BLK_LAST = BLK - 1;
  localparam integer CHUNK_LAST = CHUNK_BYTES - 1;

  localparam integer SCL_CHUNK = CHUNK_BYTES / 32;
  localparam [SCL_W-1:0] SCL_FULL8 = SCL_CHUNK[SCL_W-1:0] - 1'b1;
  localparam [SCL_W-1:0] SCL_FULL4 = 2 * SCL_CHUNK[SCL_W-1:0] - 1'b1;
  localparam [BLK_W-1:0] BLK_M1 = BLK_LAST[BLK_W-1:0];
  localparam [CHUNK_SH-1:0] CHUNK_M1 = CHUNK_LAST[CHUNK_SH-1:0];
  localparam integer KROWS_W = CHUNK_SH + 1;  // K elements of a chunk less one, FP4 included

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire s_job_valid;
  output wire s_job_ready;
  input wire [JOBD_W-1:0] s_job_data;
  input wire job_slot_open;

  output wire m_ld_valid;
  input wire m_ld_ready;
  output wire [LCMD_W-1:0] m_ld_cmd;

  output wire m_st_valid;
  input wire m_st_ready;
  output wire [SCMD_W-1:0] m_st_cmd;

  output wire m_blk_valid;
  output wire m_blk_par;
  output wire [PJOB_W-1:0] m_blk_info;

  input wire [1:0] half_free;
  input wire [1:0] half_loaded;
  input wire [1:0] prm_busy;
  input wire prior_ok;
  output wire half_acquire;
  output wire prm_acquire;
  output wire block_issue;
  output wire block_issue_last;

  output wire chunk_half;
  output wire [JOB_W-1:0] chunk_job;
  output wire [FMT_W-1:0] chunk_fmt_a;
  output wire [FMT_W-1:0] chunk_fmt_b;
  output wire [ACC_W-1:0] chunk_acc;
  output wire [1:0] chunk_init;
  output wire chunk_par;
  output wire chunk_need_prm;
  output wire chunk_wide;
  output wire chunk_mx;
  output wire chunk_sparse;
  output wire chunk_need_prior;
  output wire [SUB_W-1:0] chunk_ti_last;
  output wire [SUB_W-1:0] chunk_tj_last;
  output wire [SLICE_W-1:0] chunk_k_last;
  output wire chunk_k_short;
  output wire chunk_spzhi;
  output wire [LANES-1:0] chunk_row_mask;
  output wire [LANES-1:0] chunk_col_mask;
  output wire chunk_first;
  output wire chunk_last;

  output wire load_busy;
  output wire load_idle;
  output wire job_update;
  output wire ext_wait;
  output wire record_wait;

  // Job fields
  wire [JOB_W-1:0] in_job = s_job_data[J_JOB+:JOB_W];
  wire [FMT_W-1:0] in_fmt_a = s_job_data[J_FMT_A+:FMT_W];
  wire [FMT_W-1:0] in_fmt_d = s_job_data[J_FMT_D+:FMT_W];
  wire [1:0] in_init = s_job_data[J_INIT+:2];
  wire [MDIM_W-1:0] in_m1 = s_job_data[J_M+:MDIM_W] - 1'b1;
  wire [DIM_W-1:0] in_n1 = s_job_data[J_N+:DIM_W] - 1'b1;
  wire [KDIM_W-1:0] in_k1 = s_job_data[J_K+:KDIM_W] - 1'b1;
  wire [3:0] in_opcode = s_job_data[J_OPCODE+:4];
  wire in_conv = in_opcode == OP_CONV;
  wire in_attn = (in_opcode == OP_ATTN_QK) || (in_opcode == OP_ATTN_PV);
  wire in_plain_b = in_opcode == OP_ATTN_QK;
  wire in_trans = (in_opcode == OP_ATTN_PV) || s_job_data[J_BKN];
  wire in_sparse = s_job_data[J_SPARSE];

  // Both operands have the same element size, so fmt_a decides the chunking
  wire in_fp4 = (in_fmt_a == FMT_FP4) || (in_fmt_a == FMT_MXFP4);
  wire in_wide = (in_fmt_a == FMT_FP16) || (in_fmt_a == FMT_BF16);
  wire in_mx = (in_fmt_a == FMT_MXE4M3) || (in_fmt_a == FMT_MXE5M2) || (in_fmt_a == FMT_MXFP4);
  wire in_mx_out = (in_fmt_d == OUT_MXE4M3) || (in_fmt_d == OUT_MXE5M2) || (in_fmt_d == OUT_MXFP4);

  // Jobs that tmx_cmd offers before their extension record is in, the same
  // rule as its decode (an MX operand, a sparse B, float output or leaky
  // ReLU) without convolutions
  wire [FMT_W-1:0] in_fmt_b = s_job_data[J_FMT_B+:FMT_W];
  wire in_mx_b = (in_fmt_b == FMT_MXE4M3) || (in_fmt_b == FMT_MXE5M2) || (in_fmt_b == FMT_MXFP4);
  wire in_int_out = (in_fmt_d == OUT_INT32) || (in_fmt_d == OUT_INT8);
  wire in_early = !in_conv &&
      (in_mx || in_mx_b || in_sparse || !in_int_out || (s_job_data[J_ACT+:3] == ACT_LEAKY));

  // K bytes of a row less one
  reg [KB_W-1:0] in_kb1;

  always @(*) begin
    if (in_fp4) begin
      in_kb1 = {2'b00, in_k1[KDIM_W-1:1]};
    end else if (in_wide) begin
      in_kb1 = {in_k1, 1'b1};
    end else begin
      in_kb1 = {1'b0, in_k1};
    end
  end

  // Scale bytes of a row in the last chunk less one
  wire [SCL_W-1:0] in_scl_tail = in_fp4 ? in_k1[CHUNK_SH:MX_SH] : {1'b0, in_k1[CHUNK_SH-1:MX_SH]};

  // K elements of the last chunk less one, the source rows of a transposed B
  wire [KROWS_W-1:0] in_krows_tail = in_fp4 ? in_k1[CHUNK_SH:0] :
      in_wide ? {2'b00, in_k1[CHUNK_SH-2:0]} : {1'b0, in_k1[CHUNK_SH-1:0]};

  reg [LS_W-1:0] state_reg;
  reg ext_wait_reg;
  reg announce_due_reg;
  reg [JOB_W-1:0] job_reg;
  reg [FMT_W-1:0] fmt_a_reg;
  reg [FMT_W-1:0] fmt_b_reg;
  reg [FMT_W-1:0] fmt_d_reg;
  reg [ACC_W-1:0] acc_reg;
  reg [1:0] init_reg;
  reg [2:0] act_reg;
  reg [7:0] clamp_lo_reg;
  reg [7:0] clamp_hi_reg;
  reg [31:0] clamp_lo_f_reg;
  reg [31:0] clamp_hi_f_reg;
  reg [31:0] leaky_reg;
  reg need_prm_reg;
  reg prior_reg;
  reg fp4_reg;
  reg wide_reg;
  reg mx_reg;
  reg sparse_reg;
  reg mx_out_reg;
  reg nibble_reg;
  reg conv_reg;
  reg trans_reg;
  reg [1:0] esize_sh_reg;

  reg [BATCH_W-1:0] batch_last_reg;
  reg [BI_W-1:0] bi_last_reg;
  reg [BJ_W-1:0] bj_last_reg;
  reg [CHUNK_W-1:0] c_last_reg;
  reg [BLK_W-1:0] rows_tail_reg;
  reg [BLK_W-1:0] cols_tail_reg;
  reg [CHUNK_SH-1:0] bytes_tail_reg;
  reg [SCL_W-1:0] scl_tail_reg;
  reg [KROWS_W-1:0] krows_tail_reg;

  reg [BATCH_W-1:0] batch_reg;
  reg [BI_W-1:0] bi_reg;
  reg [BJ_W-1:0] bj_reg;
  reg [CHUNK_W-1:0] c_reg;
  reg half_reg;
  reg par_reg;


  reg ld_valid_reg;
  reg [LCMD_W-1:0] ld_cmd_reg;
  reg blk_valid_reg;
  reg blk_par_reg;
  reg [PJOB_W-1:0] blk_info_reg;

  // Block and chunk shape
  wire bi_is_last = bi_reg == bi_last_reg;
  wire bj_is_last = bj_reg == bj_last_reg;
  wire c_is_last = c_reg == c_last_reg;
  wire c_is_first = c_reg == {CHUNK_W{1'b0}};
  wire batch_is_last = batch_reg == batch_last_reg;

  wire [BLK_W-1:0] rows_m1 = bi_is_last ? rows_tail_reg : BLK_M1;
  wire [BLK_W-1:0] cols_m1 = bj_is_last ? cols_tail_reg : BLK_M1;
  wire [CHUNK_SH-1:0] bytes_m1 = c_is_last ? bytes_tail_reg : CHUNK_M1;
  wire [SCL_W-1:0] scl_full = fp4_reg ? SCL_FULL4 : SCL_FULL8;
  wire [SCL_W-1:0] scl_m1 = c_is_last ? scl_tail_reg : scl_full;
  wire [ROWS_W-1:0] rows = {1'b0, rows_m1} + 1'b1;
  wire [ROWS_W-1:0] cols = {1'b0, cols_m1} + 1'b1;
  wire [CHUNK_SH:0] bytes = {1'b0, bytes_m1} + 1'b1;
  wire [SCL_W:0] scl_bytes = {1'b0, scl_m1} + 1'b1;
  wire [KROWS_W-1:0] krows_full = fp4_reg ? {1'b1, CHUNK_M1} : wide_reg ? {2'b00, CHUNK_M1[CHUNK_SH-1:1]} :
      {1'b0, CHUNK_M1};
  wire [KROWS_W-1:0] krows_m1 = c_is_last ? krows_tail_reg : krows_full;

  // Handshakes
  wire job_take = s_job_valid && s_job_ready;
  wire record_in = !ext_wait_reg && !announce_due_reg;
  wire job_start = job_take && !ext_wait_reg;
  wire record_take = job_take && ext_wait_reg;
  wire ld_free = !ld_valid_reg || m_ld_ready;
  wire store_ready;
  wire block_go = (state_reg == LS_BLOCK) && !prm_busy[par_reg] && store_ready && !announce_due_reg;
  wire param_go = (state_reg == LS_PARAM) && ld_free;
  wire conv_ready;
  // The next chunk waits for the other half to be far enough along, which
  // tmx_seq judges (half_loaded). A free half needs nothing.
  wire other_ready = half_free[!half_reg] || half_loaded[!half_reg];
  wire chunk_go = (state_reg == LS_CHUNK) && ld_free && half_free[half_reg] && other_ready &&
      conv_ready;
  wire load_b_go = (state_reg == LS_LOAD_B) && ld_free;
  wire scale_a_go = (state_reg == LS_SCALE_A) && ld_free && record_in;
  wire scale_b_go = (state_reg == LS_SCALE_B) && ld_free;
  wire index_go = (state_reg == LS_INDEX) && ld_free && record_in;
  wire prior_go = (state_reg == LS_PRIOR) && ld_free && prior_ok;
  wire record_go = (state_reg == LS_RECORD) && record_in;
  wire ld_go = param_go || chunk_go || load_b_go || scale_a_go || scale_b_go || index_go || prior_go;

  // The chunk ends with its last command (B, the B scales, the indices or the
  // prior C). A job still waiting for its record ends its first chunk only
  // once the record is in, because the block's store command and announcement
  // carry record fields and the record registers would otherwise step past
  // garbage.
  wire prior_here = prior_reg && c_is_first;
  wire chunk_done = (load_b_go && !mx_reg && !sparse_reg && !prior_here && record_in) ||
      (scale_b_go && !prior_here) || (index_go && !prior_here) || (record_go && !prior_here) ||
      prior_go;
  wire [LS_W-1:0] after_b = mx_reg ? LS_SCALE_A : sparse_reg ? LS_INDEX :
      !record_in ? LS_RECORD : LS_PRIOR;

  assign s_job_ready = rst_n && !flush && (((state_reg == LS_IDLE) && job_slot_open) || ext_wait_reg);

  // Address steps
  wire job_end = bi_is_last && bj_is_last && batch_is_last;
  // Walker
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg <= LS_IDLE;
      half_reg  <= 1'b0;
      par_reg   <= 1'b0;
    end else begin
      case (state_reg)
        LS_IDLE: begin
          if (job_start) begin
            state_reg <= LS_BLOCK;
          end
        end
        LS_BLOCK: begin
          if (block_go) begin
            state_reg <= need_prm_reg ? LS_PARAM : LS_CHUNK;
          end
        end
        LS_PARAM: begin
          if (param_go) begin
            state_reg <= LS_CHUNK;
          end
        end
        LS_CHUNK: begin
          if (chunk_go) begin
            state_reg <= LS_LOAD_B;
          end
        end
        LS_LOAD_B: begin
          if (load_b_go && !chunk_done) begin
            state_reg <= after_b;
          end
        end
        LS_SCALE_A: begin
          if (scale_a_go) begin
            state_reg <= LS_SCALE_B;
          end
        end
        LS_SCALE_B: begin
          if (scale_b_go && !chunk_done) begin
            state_reg <= LS_PRIOR;
          end
        end
        LS_RECORD: begin
          if (record_go && !chunk_done) begin
            state_reg <= LS_PRIOR;
          end
        end
        LS_INDEX: begin
          if (index_go && !chunk_done) begin
            state_reg <= LS_PRIOR;
          end
        end
        default: ;
      endcase

      if (chunk_done) begin
        half_reg <= !half_reg;
        if (!c_is_last) begin
          state_reg <= LS_CHUNK;
        end else begin
          par_reg   <= !par_reg;
          state_reg <= job_end ? LS_IDLE : LS_BLOCK;
        end
      end
    end
  end

  // Record wait. The block announcement of the first block is held until the
  // record fields are in.
  wire announce_go = announce_due_reg && !ext_wait_reg;
  wire announce = (block_go && !ext_wait_reg) || announce_go;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ext_wait_reg <= 1'b0;
      announce_due_reg <= 1'b0;
    end else begin
      if (job_start) begin
        ext_wait_reg <= in_early;
      end else if (record_take) begin
        ext_wait_reg <= 1'b0;
      end
      if (block_go && ext_wait_reg) begin
        announce_due_reg <= 1'b1;
      end else if (announce_go) begin
        announce_due_reg <= 1'b0;
      end
    end
  end

  // Job registers and loop counters. The record fields load at every job
  // start and again when an early job is taken the second time.
  always @(posedge clk) begin
    if (job_start || record_take) begin
      clamp_lo_f_reg <= s_job_data[J_CLAMP_LO_F+:32];
      clamp_hi_f_reg <= s_job_data[J_CLAMP_HI_F+:32];
      leaky_reg <= s_job_data[J_LEAKY+:32];

      if (job_start) begin
        job_reg <= in_job;
        fmt_a_reg <= in_fmt_a;
        fmt_b_reg <= s_job_data[J_FMT_B+:FMT_W];
        fmt_d_reg <= in_fmt_d;
        acc_reg <= s_job_data[J_ACC+:ACC_W];
        init_reg <= in_init;
        act_reg <= s_job_data[J_ACT+:3];
        clamp_lo_reg <= s_job_data[J_CLAMP_LO+:8];
        clamp_hi_reg <= s_job_data[J_CLAMP_HI+:8];
        need_prm_reg <= (in_init == INIT_BIAS) || (in_fmt_d != OUT_INT32);
        prior_reg <= in_init == INIT_PRIOR;
        fp4_reg <= in_fp4;
        wide_reg <= in_wide;
        mx_reg <= in_mx;
        sparse_reg <= in_sparse;
        mx_out_reg <= in_mx_out;
        nibble_reg <= in_fp4 && !in_k1[0];
        conv_reg <= in_conv;
        trans_reg <= in_trans;
        case (in_fmt_d)
          OUT_INT32, OUT_FP32: esize_sh_reg <= 2'd2;
          OUT_FP16, OUT_BF16: esize_sh_reg <= 2'd1;
          default: esize_sh_reg <= 2'd0;
        endcase

        batch_last_reg <= in_attn ? s_job_data[J_BATCH+:BATCH_W] - 1'b1 : {BATCH_W{1'b0}};
        bi_last_reg <= in_m1[MDIM_W-1:BLK_W];
        bj_last_reg <= in_n1[DIM_W-1:BLK_W];
        c_last_reg <= in_kb1[KB_W-1:CHUNK_SH];
        rows_tail_reg <= in_m1[BLK_W-1:0];
        cols_tail_reg <= in_n1[BLK_W-1:0];
        bytes_tail_reg <= in_kb1[CHUNK_SH-1:0];
        scl_tail_reg <= in_scl_tail;
        krows_tail_reg <= in_krows_tail;

        batch_reg <= {BATCH_W{1'b0}};
        bi_reg <= {BI_W{1'b0}};
        bj_reg <= {BJ_W{1'b0}};
        c_reg <= {CHUNK_W{1'b0}};
      end
    end else if (chunk_done) begin
      if (!c_is_last) begin
        c_reg <= c_reg + 1'b1;
      end else if (!bj_is_last) begin
        c_reg  <= {CHUNK_W{1'b0}};
        bj_reg <= bj_reg + 1'b1;
      end else if (!bi_is_last) begin
        c_reg  <= {CHUNK_W{1'b0}};
        bj_reg <= {BJ_W{1'b0}};
        bi_reg <= bi_reg + 1'b1;
      end else if (!batch_is_last) begin
        c_reg <= {CHUNK_W{1'b0}};
        bj_reg <= {BJ_W{1'b0}};
        bi_reg <= {BI_W{1'b0}};
        batch_reg <= batch_reg + 1'b1;
      end
    end
  end

  // Addresses
  wire [AXI_AW-1:0] a_addr;
  wire [AXI_AW-1:0] a_base;
  wire [31:0] a_stride;
  wire [AXI_AW-1:0] b_addr;
  wire [31:0] b_stride;
  wire [AXI_AW-1:0] c_addr;
  wire [31:0] c_stride;
  wire [AXI_AW-1:0] d_addr;
  wire [31:0] d_stride;
  wire [AXI_AW-1:0] p_addr;
  wire [AXI_AW-1:0] sa_addr;
  wire [AXI_AW-1:0] sa_base;
  wire [31:0] sa_stride;
  wire [AXI_AW-1:0] sb_addr;
  wire [31:0] sb_stride;
  wire [AXI_AW-1:0] sd_addr;
  wire [31:0] sd_stride;

  tmx_seq_addr #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_addr (
      .clk          (clk),
      .job_start    (job_start),
      .record_take  (record_take),
      .s_job_data   (s_job_data),
      .in_fp4       (in_fp4),
      .in_wide      (in_wide),
      .in_trans     (in_trans),
      .in_plain_b   (in_plain_b),
      .fp4          (fp4_reg),
      .esize_sh     (esize_sh_reg),
      .out_mxfp4    (fmt_d_reg == OUT_MXFP4),
      .c16          (acc_reg == ACC_FP16),
      .chunk_done   (chunk_done),
      .c_is_last    (c_is_last),
      .bj_is_last   (bj_is_last),
      .bi_is_last   (bi_is_last),
      .batch_is_last(batch_is_last),
      .a_addr       (a_addr),
      .a_base       (a_base),
      .a_stride     (a_stride),
      .b_addr       (b_addr),
      .b_stride     (b_stride),
      .c_addr       (c_addr),
      .c_stride     (c_stride),
      .d_addr       (d_addr),
      .d_stride     (d_stride),
      .p_addr       (p_addr),
      .sa_addr      (sa_addr),
      .sa_base      (sa_base),
      .sa_stride    (sa_stride),
      .sb_addr      (sb_addr),
      .sb_stride    (sb_stride),
      .sd_addr      (sd_addr),
      .sd_stride    (sd_stride)
  );

  // Convolution position
  wire [CV_W-1:0] cv_data;
  wire [CV_W-1:0] cv_scale;

  tmx_seq_conv #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_conv (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .job_start    (job_start && in_conv),
      .s_job_data   (s_job_data),
      .row_next     (conv_reg && chunk_done && c_is_last && bj_is_last && !bi_is_last),
      .chunk_next   (conv_reg && chunk_done && !c_is_last),
      .chunk_restart(conv_reg && chunk_done && c_is_last),
      .ready        (conv_ready),
      .cv_data      (cv_data),
      .cv_scale     (cv_scale)
  );

  // Load commands
  reg [LCMD_W-1:0] ld_cmd_next;
  wire [LBYTES_W-1:0] param_bytes = {{(LBYTES_W - ROWS_W) {1'b0}}, cols} << 4;
  wire [LBYTES_W-1:0] prior_bytes = {{(LBYTES_W - ROWS_W) {1'b0}}, cols} <<
      ((acc_reg == ACC_FP16) ? 1 : 2);
  wire [LROWS_W-1:0] rows_field = {{(LROWS_W - ROWS_W) {1'b0}}, rows};
  wire [LROWS_W-1:0] cols_field = {{(LROWS_W - ROWS_W) {1'b0}}, cols};
  wire [LBYTES_W-1:0] scl_field = {{(LBYTES_W - SCL_W - 1) {1'b0}}, scl_bytes};
  wire [LROWS_W-1:0] krows_field = {{(LROWS_W - KROWS_W) {1'b0}}, krows_m1} + 1'b1;
  wire [LROWS_W-1:0] scl_rows_field = {{(LROWS_W - SCL_W - 1) {1'b0}}, scl_bytes};
  wire [LBYTES_W-1:0] cols_bytes_field = {{(LBYTES_W - ROWS_W) {1'b0}}, cols};
  wire [ROWS_W+1:0] b_col_bytes = fp4_reg ? {3'b000, cols[ROWS_W-1:1]} + {{(ROWS_W + 1) {1'b0}}, cols[0]} :
      wide_reg ? {1'b0, cols, 1'b0} : {2'b00, cols};
  wire [LBYTES_W-1:0] b_col_field = {{(LBYTES_W - ROWS_W - 2) {1'b0}}, b_col_bytes};

  // A sparse chunk of Kc dense positions keeps two values of every group of
  // four, the partial last group included, and one index byte per eight
  wire [CHUNK_SH-2:0] value_pairs = {1'b0, bytes_m1[CHUNK_SH-1:2]} + 1'b1;
  wire [CHUNK_SH-3:0] index_bytes = {1'b0, bytes_m1[CHUNK_SH-1:3]} + 1'b1;
  wire [LBYTES_W-1:0] value_field = {{(LBYTES_W - CHUNK_SH) {1'b0}}, value_pairs, 1'b0};
  wire [LBYTES_W-1:0] index_field = {{(LBYTES_W - CHUNK_SH + 2) {1'b0}}, index_bytes};

  // A transposed load also names the element width (0 FP4, 1 8-bit, 2 16-bit)
  // and the column count of the tile, which the transposer needs
  wire [1:0] trans_width = fp4_reg ? 2'd0 : wide_reg ? 2'd2 : 2'd1;
  wire [CVB_W-1:0] cols_cv_field = {{(CVB_W - ROWS_W) {1'b0}}, cols};

  always @(*) begin
    ld_cmd_next = {LCMD_W{1'b0}};
    ld_cmd_next[L_JOB+:JOB_W] = job_reg;
    ld_cmd_next[L_HALF] = half_reg;
    ld_cmd_next[L_BYTES+:LBYTES_W] = {{(LBYTES_W - CHUNK_SH - 1) {1'b0}}, bytes};
    case (state_reg)
      LS_PARAM: begin
        ld_cmd_next[L_KIND+:LK_W] = LD_PARAM;
        ld_cmd_next[L_HALF] = par_reg;
        ld_cmd_next[L_ADDR+:AXI_AW] = p_addr;
        ld_cmd_next[L_ROWS+:LROWS_W] = {{(LROWS_W - 1) {1'b0}}, 1'b1};
        ld_cmd_next[L_BYTES+:LBYTES_W] = param_bytes;
      end
      LS_CHUNK: begin
        ld_cmd_next[L_KIND+:LK_W] = LD_A;
        ld_cmd_next[L_ADDR+:AXI_AW] = conv_reg ? a_base : a_addr;
        ld_cmd_next[L_ROWS+:LROWS_W] = rows_field;
        ld_cmd_next[L_STRIDE+:32] = a_stride;
        ld_cmd_next[L_FLAGS+LF_NIBBLE] = nibble_reg && c_is_last;
        ld_cmd_next[L_FLAGS+LF_CONV] = conv_reg;
        ld_cmd_next[LCMD_W-1:L_CV_B] = conv_reg ? cv_data : {CV_W{1'b0}};
      end
      LS_LOAD_B: begin
        ld_cmd_next[L_KIND+:LK_W] = LD_B;
        ld_cmd_next[L_ADDR+:AXI_AW] = b_addr;
        ld_cmd_next[L_ROWS+:LROWS_W] = trans_reg ? krows_field : cols_field;
        ld_cmd_next[L_STRIDE+:32] = b_stride;
        ld_cmd_next[L_FLAGS+LF_NIBBLE] = nibble_reg && c_is_last && !trans_reg;
        ld_cmd_next[L_FLAGS+LF_TRANS] = trans_reg;
        if (trans_reg) begin
          ld_cmd_next[L_BYTES+:LBYTES_W] = b_col_field;
          ld_cmd_next[L_CV_PIX+:2] = trans_width;
          ld_cmd_next[L_CV_CBYTES+:CVB_W] = cols_cv_field;
        end else if (sparse_reg) begin
          ld_cmd_next[L_BYTES+:LBYTES_W] = value_field;
        end
      end
      LS_SCALE_A: begin
        ld_cmd_next[L_KIND+:LK_W] = LD_SCALE_A;
        ld_cmd_next[L_ADDR+:AXI_AW] = conv_reg ? sa_base : sa_addr;
        ld_cmd_next[L_ROWS+:LROWS_W] = rows_field;
        ld_cmd_next[L_BYTES+:LBYTES_W] = scl_field;
        ld_cmd_next[L_STRIDE+:32] = sa_stride;
        ld_cmd_next[L_FLAGS+LF_PAIR] = fp4_reg;
        ld_cmd_next[L_FLAGS+LF_CONV] = conv_reg;
        ld_cmd_next[LCMD_W-1:L_CV_B] = conv_reg ? cv_scale : {CV_W{1'b0}};
      end
      LS_SCALE_B: begin
        ld_cmd_next[L_KIND+:LK_W] = LD_SCALE_B;
        ld_cmd_next[L_ADDR+:AXI_AW] = sb_addr;
        ld_cmd_next[L_ROWS+:LROWS_W] = trans_reg ? scl_rows_field : cols_field;
        ld_cmd_next[L_BYTES+:LBYTES_W] = trans_reg ? cols_bytes_field : scl_field;
        ld_cmd_next[L_STRIDE+:32] = sb_stride;
        ld_cmd_next[L_FLAGS+LF_PAIR] = fp4_reg;
        ld_cmd_next[L_FLAGS+LF_TRANS] = trans_reg;
        if (trans_reg) begin
          ld_cmd_next[L_CV_PIX+:2] = trans_width;
          ld_cmd_next[L_CV_CBYTES+:CVB_W] = cols_cv_field;
        end
      end
      LS_INDEX: begin
        ld_cmd_next[L_KIND+:LK_W] = LD_INDEX;
        ld_cmd_next[L_ADDR+:AXI_AW] = sb_addr;
        ld_cmd_next[L_ROWS+:LROWS_W] = cols_field;
        ld_cmd_next[L_BYTES+:LBYTES_W] = index_field;
        ld_cmd_next[L_STRIDE+:32] = sb_stride;
      end
      default: begin
        ld_cmd_next[L_KIND+:LK_W] = LD_PRIOR;
        ld_cmd_next[L_ADDR+:AXI_AW] = c_addr;
        ld_cmd_next[L_ROWS+:LROWS_W] = rows_field;
        ld_cmd_next[L_BYTES+:LBYTES_W] = prior_bytes;
        ld_cmd_next[L_STRIDE+:32] = c_stride;
        ld_cmd_next[L_FLAGS+LF_C16] = acc_reg == ACC_FP16;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ld_valid_reg <= 1'b0;
    end else if (ld_go) begin
      ld_valid_reg <= 1'b1;
    end else if (m_ld_ready) begin
      ld_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ld_go) begin
      ld_cmd_reg <= ld_cmd_next;
    end
  end

  assign m_ld_valid = ld_valid_reg;
  assign m_ld_cmd   = ld_cmd_reg;

  // Store commands, queued apart from the loads
  wire [SCMD_W-1:0] store_cmd;
  wire [ROWS_W+1:0] store_bytes = (fmt_d_reg == OUT_MXFP4) ?
      {3'b000, cols[ROWS_W-1:1]} + {{(ROWS_W + 1) {1'b0}}, cols[0]} : {2'b00, cols} << esize_sh_reg;
  wire [$clog2(STORE_DEPTH):0] store_count;

  assign store_cmd[S_JOB+:JOB_W] = job_reg;
  assign store_cmd[S_ADDR+:AXI_AW] = d_addr;
  assign store_cmd[S_ROWS+:LROWS_W] = rows_field;
  assign store_cmd[S_BYTES+:LBYTES_W] = {{(LBYTES_W - ROWS_W - 2) {1'b0}}, store_bytes};
  assign store_cmd[S_STRIDE+:32] = d_stride;
  assign store_cmd[S_SCALE] = mx_out_reg;
  assign store_cmd[S_SADDR+:AXI_AW] = sd_addr;
  assign store_cmd[S_SSTRIDE+:32] = sd_stride;

  tmx_fifo #(
      .WIDTH(SCMD_W),
      .DEPTH(STORE_DEPTH)
  ) u_store_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(announce),
      .s_ready(store_ready),
      .s_data (store_cmd),
      .m_valid(m_st_valid),
      .m_ready(m_st_ready),
      .m_data (m_st_cmd),
      .count  (store_count)
  );

  // Block announcement for tmx_post
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      blk_valid_reg <= 1'b0;
    end else begin
      blk_valid_reg <= announce;
    end
  end

  always @(posedge clk) begin
    if (announce) begin
      blk_par_reg <= par_reg;
      blk_info_reg[PJ_FMT_D+:FMT_W] <= fmt_d_reg;
      blk_info_reg[PJ_ACC+:ACC_W] <= acc_reg;
      blk_info_reg[PJ_ACT+:3] <= act_reg;
      blk_info_reg[PJ_CLAMP_LO+:8] <= clamp_lo_reg;
      blk_info_reg[PJ_CLAMP_HI+:8] <= clamp_hi_reg;
      blk_info_reg[PJ_COLS+:ROWS_W] <= cols;
      blk_info_reg[PJ_ROWS+:ROWS_W] <= rows;
      blk_info_reg[PJ_JOB+:JOB_W] <= job_reg;
      blk_info_reg[PJ_CLAMP_LO_F+:32] <= clamp_lo_f_reg;
      blk_info_reg[PJ_CLAMP_HI_F+:32] <= clamp_hi_f_reg;
      blk_info_reg[PJ_LEAKY+:32] <= leaky_reg;
    end
  end

  assign m_blk_valid = blk_valid_reg;
  assign m_blk_par = blk_par_reg;
  assign m_blk_info = blk_info_reg;

  // Claims
  assign half_acquire = chunk_go;
  assign prm_acquire = block_go;
  assign block_issue = block_go;
  assign block_issue_last = job_end;

  // Chunk description for the compute walker
  genvar i;
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_mask
      localparam [LANE_W-1:0] LANE = i;
      if (i == 0) begin : g_first
        assign chunk_row_mask[i] = 1'b1;
        assign chunk_col_mask[i] = 1'b1;
      end else begin : g_rest
        assign chunk_row_mask[i] = rows_m1[LANE_W-1:0] >= LANE;
        assign chunk_col_mask[i] = cols_m1[LANE_W-1:0] >= LANE;
      end
    end
  endgenerate

  assign chunk_half = half_reg;
  assign chunk_job = job_reg;
  assign chunk_fmt_a = fmt_a_reg;
  assign chunk_fmt_b = fmt_b_reg;
  assign chunk_acc = acc_reg;
  assign chunk_init = init_reg;
  assign chunk_par = par_reg;
  assign chunk_need_prm = need_prm_reg;
  assign chunk_wide = wide_reg;
  assign chunk_mx = mx_reg;
  assign chunk_sparse = sparse_reg;
  assign chunk_need_prior = prior_here;
  assign chunk_ti_last = rows_m1[BLK_W-1:LANE_W];
  assign chunk_tj_last = cols_m1[BLK_W-1:LANE_W];
  assign chunk_k_short = wide_reg && !bytes_m1[LINE_SH-1];

  // A sparse slice spans two dense slices, so the last one is half the dense
  // last slice, and its upper A line lies past K when the dense one is even
  wire [SLICE_W-1:0] dense_k_last = bytes_m1[CHUNK_SH-1:LINE_SH];

  assign chunk_k_last = sparse_reg ? (dense_k_last >> 1) : dense_k_last;
  assign chunk_spzhi = sparse_reg && !dense_k_last[0];
  assign chunk_first = c_is_first;
  assign chunk_last = c_is_last;

  assign load_busy = state_reg != LS_IDLE;
  assign job_update = record_take;
  assign ext_wait = ext_wait_reg || announce_due_reg;
  assign record_wait = ext_wait_reg;
  assign load_idle = (state_reg == LS_IDLE) && (store_count == 0);

endmodule
