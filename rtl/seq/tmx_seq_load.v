// Load walker of the sequencer. It takes one GEMM job at a time and walks its
// blocks in (block row, block column) order with the K chunks innermost. Per
// block it claims the parameter parity, announces the block to tmx_post and
// queues the store command, and per chunk it claims the next scratchpad half
// and sends the A and B tile loads. It runs ahead of compute by at most one
// chunk, because a half is claimed only after compute has released it.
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
    prm_busy,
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
    chunk_ti_last,
    chunk_tj_last,
    chunk_k_last,
    chunk_row_mask,
    chunk_col_mask,
    chunk_first,
    chunk_last,
    load_idle
);

  `include "tmx_defs.vh"

  localparam integer CHUNK_SH = $clog2(CHUNK_BYTES);
  localparam integer LINE_SH = $clog2(LINE_BYTES);
  localparam integer BI_W = DIM_W - BLK_W;
  localparam integer CHUNK_W = KDIM_W - CHUNK_SH;
  localparam integer STORE_DEPTH = 4;

  localparam [2:0] LS_IDLE = 3'd0;
  localparam [2:0] LS_BLOCK = 3'd1;
  localparam [2:0] LS_PARAM = 3'd2;
  localparam [2:0] LS_CHUNK = 3'd3;
  localparam [2:0] LS_LOAD_B = 3'd4;

  localparam integer BLK_LAST = BLK - 1;
  localparam integer CHUNK_LAST = CHUNK_BYTES - 1;
  localparam integer PARAM_BYTES = 16 * BLK;

  localparam [AXI_AW-1:0] CHUNK_STEP = {{(AXI_AW - 32) {1'b0}}, CHUNK_BYTES[31:0]};
  localparam [AXI_AW-1:0] PARAM_STEP = {{(AXI_AW - 32) {1'b0}}, PARAM_BYTES[31:0]};
  localparam [AXI_AW-1:0] BLK_STEP = {{(AXI_AW - 32) {1'b0}}, BLK[31:0]};
  localparam [BLK_W-1:0] BLK_M1 = BLK_LAST[BLK_W-1:0];
  localparam [CHUNK_SH-1:0] CHUNK_M1 = CHUNK_LAST[CHUNK_SH-1:0];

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
  input wire [1:0] prm_busy;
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
  output wire [SUB_W-1:0] chunk_ti_last;
  output wire [SUB_W-1:0] chunk_tj_last;
  output wire [SLICE_W-1:0] chunk_k_last;
  output wire [LANES-1:0] chunk_row_mask;
  output wire [LANES-1:0] chunk_col_mask;
  output wire chunk_first;
  output wire chunk_last;

  output wire load_idle;

  // Job fields
  wire [JOB_W-1:0] in_job = s_job_data[J_JOB+:JOB_W];
  wire [FMT_W-1:0] in_fmt_d = s_job_data[J_FMT_D+:FMT_W];
  wire [1:0] in_init = s_job_data[J_INIT+:2];
  wire [DIM_W-1:0] in_m1 = s_job_data[J_M+:DIM_W] - 1'b1;
  wire [DIM_W-1:0] in_n1 = s_job_data[J_N+:DIM_W] - 1'b1;
  wire [KDIM_W-1:0] in_k1 = s_job_data[J_K+:KDIM_W] - 1'b1;
  wire unused_job = ^{s_job_data[J_OPCODE+:4], s_job_data[J_BKN]};

  reg [2:0] state_reg;
  reg [JOB_W-1:0] job_reg;
  reg [FMT_W-1:0] fmt_a_reg;
  reg [FMT_W-1:0] fmt_b_reg;
  reg [FMT_W-1:0] fmt_d_reg;
  reg [ACC_W-1:0] acc_reg;
  reg [1:0] init_reg;
  reg [2:0] act_reg;
  reg [7:0] clamp_lo_reg;
  reg [7:0] clamp_hi_reg;
  reg need_prm_reg;
  reg [1:0] esize_sh_reg;
  reg [31:0] a_stride_reg;
  reg [31:0] b_stride_reg;
  reg [31:0] d_stride_reg;
  reg [31:0] b_blk_stride_reg;
  reg [31:0] b_chunk_stride_reg;
  reg [AXI_AW-1:0] b_base_reg;
  reg [AXI_AW-1:0] p_base_reg;

  reg [BI_W-1:0] bi_last_reg;
  reg [BI_W-1:0] bj_last_reg;
  reg [CHUNK_W-1:0] c_last_reg;
  reg [BLK_W-1:0] rows_tail_reg;
  reg [BLK_W-1:0] cols_tail_reg;
  reg [CHUNK_SH-1:0] bytes_tail_reg;

  reg [BI_W-1:0] bi_reg;
  reg [BI_W-1:0] bj_reg;
  reg [CHUNK_W-1:0] c_reg;
  reg half_reg;
  reg par_reg;

  reg [AXI_AW-1:0] a_row_reg;
  reg [AXI_AW-1:0] a_addr_reg;
  reg [AXI_AW-1:0] b_blk_reg;
  reg [AXI_AW-1:0] b_addr_reg;
  reg [AXI_AW-1:0] d_row_reg;
  reg [AXI_AW-1:0] d_addr_reg;
  reg [AXI_AW-1:0] p_addr_reg;

  reg ld_valid_reg;
  reg [LCMD_W-1:0] ld_cmd_reg;
  reg blk_valid_reg;
  reg blk_par_reg;
  reg [PJOB_W-1:0] blk_info_reg;

  // Block and chunk shape
  wire bi_is_last = bi_reg == bi_last_reg;
  wire bj_is_last = bj_reg == bj_last_reg;
  wire c_is_last = c_reg == c_last_reg;

  wire [BLK_W-1:0] rows_m1 = bi_is_last ? rows_tail_reg : BLK_M1;
  wire [BLK_W-1:0] cols_m1 = bj_is_last ? cols_tail_reg : BLK_M1;
  wire [CHUNK_SH-1:0] bytes_m1 = c_is_last ? bytes_tail_reg : CHUNK_M1;
  wire [ROWS_W-1:0] rows = {1'b0, rows_m1} + 1'b1;
  wire [ROWS_W-1:0] cols = {1'b0, cols_m1} + 1'b1;
  wire [CHUNK_SH:0] bytes = {1'b0, bytes_m1} + 1'b1;

  // Handshakes
  wire job_take = s_job_valid && s_job_ready;
  wire ld_free = !ld_valid_reg || m_ld_ready;
  wire store_ready;
  wire block_go = (state_reg == LS_BLOCK) && !prm_busy[par_reg] && store_ready;
  wire param_go = (state_reg == LS_PARAM) && ld_free;
  wire chunk_go = (state_reg == LS_CHUNK) && ld_free && half_free[half_reg];
  wire load_b_go = (state_reg == LS_LOAD_B) && ld_free;

  assign s_job_ready = rst_n && !flush && (state_reg == LS_IDLE) && job_slot_open;

  // Address steps
  wire [AXI_AW-1:0] a_block_step = {{(AXI_AW - 32) {1'b0}}, a_stride_reg} << BLK_W;
  wire [AXI_AW-1:0] d_block_step = {{(AXI_AW - 32) {1'b0}}, d_stride_reg} << BLK_W;
  wire [AXI_AW-1:0] a_row_next = a_row_reg + a_block_step;
  wire [AXI_AW-1:0] d_row_next = d_row_reg + d_block_step;
  wire [AXI_AW-1:0] b_blk_next = b_blk_reg + {{(AXI_AW - 32) {1'b0}}, b_blk_stride_reg};
  wire [AXI_AW-1:0] d_col_step = BLK_STEP << esize_sh_reg;

  // Walker
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg <= LS_IDLE;
      half_reg  <= 1'b0;
      par_reg   <= 1'b0;
    end else begin
      case (state_reg)
        LS_IDLE: begin
          if (job_take) begin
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
          if (load_b_go) begin
            half_reg <= !half_reg;
            if (!c_is_last) begin
              state_reg <= LS_CHUNK;
            end else begin
              par_reg   <= !par_reg;
              state_reg <= (bi_is_last && bj_is_last) ? LS_IDLE : LS_BLOCK;
            end
          end
        end
        default: state_reg <= LS_IDLE;
      endcase
    end
  end

  // Job registers and loop counters
  always @(posedge clk) begin
    if (job_take) begin
      job_reg <= in_job;
      fmt_a_reg <= s_job_data[J_FMT_A+:FMT_W];
      fmt_b_reg <= s_job_data[J_FMT_B+:FMT_W];
      fmt_d_reg <= in_fmt_d;
      acc_reg <= s_job_data[J_ACC+:ACC_W];
      init_reg <= in_init;
      act_reg <= s_job_data[J_ACT+:3];
      clamp_lo_reg <= s_job_data[J_CLAMP_LO+:8];
      clamp_hi_reg <= s_job_data[J_CLAMP_HI+:8];
      need_prm_reg <= (in_init == INIT_BIAS) || (in_fmt_d != OUT_INT32);
      case (in_fmt_d)
        OUT_INT32, OUT_FP32: esize_sh_reg <= 2'd2;
        OUT_FP16, OUT_BF16: esize_sh_reg <= 2'd1;
        default: esize_sh_reg <= 2'd0;
      endcase
      a_stride_reg <= s_job_data[J_A_STRIDE+:32];
      b_stride_reg <= s_job_data[J_B_STRIDE+:32];
      d_stride_reg <= s_job_data[J_D_STRIDE+:32];
      b_blk_stride_reg <= s_job_data[J_B_BLKSTR+:32];
      b_chunk_stride_reg <= s_job_data[J_B_CHKSTR+:32];
      b_base_reg <= s_job_data[J_B_ADDR+:AXI_AW];
      p_base_reg <= s_job_data[J_P_ADDR+:AXI_AW];

      bi_last_reg <= in_m1[DIM_W-1:BLK_W];
      bj_last_reg <= in_n1[DIM_W-1:BLK_W];
      c_last_reg <= in_k1[KDIM_W-1:CHUNK_SH];
      rows_tail_reg <= in_m1[BLK_W-1:0];
      cols_tail_reg <= in_n1[BLK_W-1:0];
      bytes_tail_reg <= in_k1[CHUNK_SH-1:0];

      bi_reg <= {BI_W{1'b0}};
      bj_reg <= {BI_W{1'b0}};
      c_reg <= {CHUNK_W{1'b0}};
      a_row_reg <= s_job_data[J_A_ADDR+:AXI_AW];
      a_addr_reg <= s_job_data[J_A_ADDR+:AXI_AW];
      b_blk_reg <= s_job_data[J_B_ADDR+:AXI_AW];
      b_addr_reg <= s_job_data[J_B_ADDR+:AXI_AW];
      d_row_reg <= s_job_data[J_D_ADDR+:AXI_AW];
      d_addr_reg <= s_job_data[J_D_ADDR+:AXI_AW];
      p_addr_reg <= s_job_data[J_P_ADDR+:AXI_AW];
    end else if (load_b_go) begin
      if (!c_is_last) begin
        c_reg <= c_reg + 1'b1;
        a_addr_reg <= a_addr_reg + CHUNK_STEP;
        b_addr_reg <= b_addr_reg + {{(AXI_AW - 32) {1'b0}}, b_chunk_stride_reg};
      end else if (!bj_is_last) begin
        c_reg <= {CHUNK_W{1'b0}};
        bj_reg <= bj_reg + 1'b1;
        a_addr_reg <= a_row_reg;
        b_blk_reg <= b_blk_next;
        b_addr_reg <= b_blk_next;
        d_addr_reg <= d_addr_reg + d_col_step;
        p_addr_reg <= p_addr_reg + PARAM_STEP;
      end else begin
        c_reg <= {CHUNK_W{1'b0}};
        bj_reg <= {BI_W{1'b0}};
        bi_reg <= bi_reg + 1'b1;
        a_row_reg <= a_row_next;
        a_addr_reg <= a_row_next;
        b_blk_reg <= b_base_reg;
        b_addr_reg <= b_base_reg;
        d_row_reg <= d_row_next;
        d_addr_reg <= d_row_next;
        p_addr_reg <= p_base_reg;
      end
    end
  end

  // Load commands
  reg  [  LCMD_W-1:0] ld_cmd_next;
  wire [LBYTES_W-1:0] param_bytes = {{(LBYTES_W - ROWS_W) {1'b0}}, cols} << 4;

  always @(*) begin
    ld_cmd_next = {LCMD_W{1'b0}};
    ld_cmd_next[L_JOB+:JOB_W] = job_reg;
    ld_cmd_next[L_BYTES+:LBYTES_W] = {{(LBYTES_W - CHUNK_SH - 1) {1'b0}}, bytes};
    case (state_reg)
      LS_PARAM: begin
        ld_cmd_next[L_KIND+:LK_W] = LD_PARAM;
        ld_cmd_next[L_HALF] = par_reg;
        ld_cmd_next[L_ADDR+:AXI_AW] = p_addr_reg;
        ld_cmd_next[L_ROWS+:LROWS_W] = {{(LROWS_W - 1) {1'b0}}, 1'b1};
        ld_cmd_next[L_BYTES+:LBYTES_W] = param_bytes;
      end
      LS_CHUNK: begin
        ld_cmd_next[L_KIND+:LK_W] = LD_A;
        ld_cmd_next[L_HALF] = half_reg;
        ld_cmd_next[L_ADDR+:AXI_AW] = a_addr_reg;
        ld_cmd_next[L_ROWS+:LROWS_W] = {{(LROWS_W - ROWS_W) {1'b0}}, rows};
        ld_cmd_next[L_STRIDE+:32] = a_stride_reg;
      end
      default: begin
        ld_cmd_next[L_KIND+:LK_W] = LD_B;
        ld_cmd_next[L_HALF] = half_reg;
        ld_cmd_next[L_ADDR+:AXI_AW] = b_addr_reg;
        ld_cmd_next[L_ROWS+:LROWS_W] = {{(LROWS_W - ROWS_W) {1'b0}}, cols};
        ld_cmd_next[L_STRIDE+:32] = b_stride_reg;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ld_valid_reg <= 1'b0;
    end else if (param_go || chunk_go || load_b_go) begin
      ld_valid_reg <= 1'b1;
    end else if (m_ld_ready) begin
      ld_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (param_go || chunk_go || load_b_go) begin
      ld_cmd_reg <= ld_cmd_next;
    end
  end

  assign m_ld_valid = ld_valid_reg;
  assign m_ld_cmd   = ld_cmd_reg;

  // Store commands, queued apart from the loads
  wire [SCMD_W-1:0] store_cmd;
  wire [ROWS_W+1:0] store_bytes = {2'b00, cols} << esize_sh_reg;
  wire [$clog2(STORE_DEPTH):0] store_count;

  assign store_cmd[S_JOB+:JOB_W] = job_reg;
  assign store_cmd[S_ADDR+:AXI_AW] = d_addr_reg;
  assign store_cmd[S_ROWS+:LROWS_W] = {{(LROWS_W - ROWS_W) {1'b0}}, rows};
  assign store_cmd[S_BYTES+:LBYTES_W] = {{(LBYTES_W - ROWS_W - 2) {1'b0}}, store_bytes};
  assign store_cmd[S_STRIDE+:32] = d_stride_reg;
  assign store_cmd[SCMD_W-1:S_SCALE] = {(SCMD_W - S_SCALE) {1'b0}};

  tmx_fifo #(
      .WIDTH(SCMD_W),
      .DEPTH(STORE_DEPTH)
  ) u_store_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(block_go),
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
      blk_valid_reg <= block_go;
    end
  end

  always @(posedge clk) begin
    if (block_go) begin
      blk_par_reg <= par_reg;
      blk_info_reg[PJ_FMT_D+:FMT_W] <= fmt_d_reg;
      blk_info_reg[PJ_ACC+:ACC_W] <= acc_reg;
      blk_info_reg[PJ_ACT+:3] <= act_reg;
      blk_info_reg[PJ_CLAMP_LO+:8] <= clamp_lo_reg;
      blk_info_reg[PJ_CLAMP_HI+:8] <= clamp_hi_reg;
      blk_info_reg[PJ_COLS+:ROWS_W] <= cols;
      blk_info_reg[PJ_ROWS+:ROWS_W] <= rows;
      blk_info_reg[PJ_JOB+:JOB_W] <= job_reg;
      blk_info_reg[PJOB_W-1:PJ_CLAMP_LO_F] <= {(PJOB_W - PJ_CLAMP_LO_F) {1'b0}};
    end
  end

  assign m_blk_valid = blk_valid_reg;
  assign m_blk_par = blk_par_reg;
  assign m_blk_info = blk_info_reg;

  // Claims
  assign half_acquire = chunk_go;
  assign prm_acquire = block_go;
  assign block_issue = block_go;
  assign block_issue_last = bi_is_last && bj_is_last;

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
  assign chunk_ti_last = rows_m1[BLK_W-1:LANE_W];
  assign chunk_tj_last = cols_m1[BLK_W-1:LANE_W];
  assign chunk_k_last = bytes_m1[CHUNK_SH-1:LINE_SH];
  assign chunk_first = c_reg == {CHUNK_W{1'b0}};
  assign chunk_last = c_is_last;

  assign load_idle = (state_reg == LS_IDLE) && (store_count == 0);

endmodule
