// Tuloma-MXU matrix engine. Software places descriptors on a ring, tmx_cmd
// fetches and decodes them, tmx_seq cuts each job into blocks, chunks and steps,
// and the step pipeline (tmx_spm, tmx_unpack, tmx_array, tmx_acc, tmx_post)
// turns scratchpad lines into output rows that tmx_dma writes back.
module tmx_top #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // AXI4 master
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [  3:0] m_axi_awid,
    output wire [ 39:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    output wire [511:0] m_axi_wdata,
    output wire [ 63:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    output wire [  3:0] m_axi_arid,
    output wire [ 39:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    input  wire [  3:0] m_axi_rid,
    input  wire [511:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,

    output wire irq,

    // Q-channel
    input  wire qreqn,
    output wire qacceptn,
    output wire qdeny,
    output wire qactive,

    input wire test_en
);

  `include "tmx_defs.vh"

  // Configuration and status
  wire                  cfg_enable;
  wire [    AXI_AW-1:0] cfg_ring_base;
  wire [    RING_W-1:0] cfg_ring_size;
  wire [    RING_W-1:0] cfg_tail;
  wire [          15:0] cfg_idle_delay;
  wire                  ctl_abort;
  wire                  ctl_restart;
  wire                  head_wr_valid;
  wire [    RING_W-1:0] head_wr_data;
  wire                  cfg_commit;
  wire [    RING_W-1:0] ring_head;
  wire                  cmd_busy;
  wire                  cmd_halted;
  wire                  ev_done;
  wire                  ev_error;
  wire                  ev_abort;
  wire [     ERR_W-1:0] err_code;
  wire [    RING_W-1:0] err_index;
  wire [    AXI_AW-1:0] err_addr;

  // Descriptor reads
  wire                  dsc_req_valid;
  wire                  dsc_req_ready;
  wire [    AXI_AW-1:0] dsc_req_addr;
  wire                  dsc_rsp_valid;
  wire [    DESC_W-1:0] dsc_rsp_data;
  wire [           1:0] dsc_rsp_resp;

  // Jobs
  wire                  job_valid;
  wire                  job_ready;
  wire [    JOBD_W-1:0] job_data;
  wire                  job_done_valid;
  wire [     JOB_W-1:0] job_done_job;

  // Error drain
  wire                  dma_err_valid;
  wire [     ERR_W-1:0] dma_err_code;
  wire [     JOB_W-1:0] dma_err_job;
  wire [    AXI_AW-1:0] dma_err_addr;
  wire                  drain_active;
  wire [     JOB_W-1:0] drain_job;
  wire [     JOB_W-1:0] oldest_job;
  wire                  dma_quiet;
  wire                  flush;

  // Loads
  wire                  ld_valid;
  wire                  ld_ready;
  wire [    LCMD_W-1:0] ld_cmd;
  wire                  ld_bdone_valid;
  wire                  ld_bdone_half;
  wire                  ld_agrp_valid;
  wire                  ld_agrp_half;
  wire                  ld_pdone_valid;
  wire                  ld_pdone_par;
  wire                  ld_sdone_valid;
  wire                  ld_sdone_half;
  wire                  ld_cdone_valid;

  // Stores
  wire                  sem_valid;
  wire                  sem_ready;
  wire [     JOB_W-1:0] sem_job;
  wire [    AXI_AW-1:0] sem_addr;
  wire [          31:0] sem_data;
  wire                  sem_done_valid;
  wire                  st_valid;
  wire                  st_ready;
  wire [    SCMD_W-1:0] st_cmd;
  wire                  st_done_valid;
  wire [     JOB_W-1:0] st_done_job;

  // Scratchpad writes
  wire [           3:0] spw_valid;
  wire [           3:0] spw_ready;
  wire [           3:0] spw_half;
  wire [   4*BLK_W-1:0] spw_row;
  wire [ 4*SLICE_W-1:0] spw_slice;
  wire [  4*LINE_W-1:0] spw_data;

  // Scale store writes and scales of a step
  wire                  ssw_valid;
  wire                  ssw_ready;
  wire                  ssw_half;
  wire                  ssw_op;
  wire [     SUB_W-1:0] ssw_grp;
  wire [   SLICE_W-1:0] ssw_slice;
  wire [SCL_LINE_W-1:0] ssw_data;
  wire [SCL_LINE_W-1:0] scale_a;
  wire [SCL_LINE_W-1:0] scale_b;

  // Prior C lines
  wire                  pc_valid;
  wire                  pc_ready;
  wire [     BLK_W-1:0] pc_row;
  wire [ PC_LINE_W-1:0] pc_line;
  wire                  pc_c16;
  wire [    LINE_W-1:0] pc_data;

  // Per-column parameters
  wire                  prm_valid;
  wire                  prm_par;
  wire [     BLK_W-1:0] prm_col;
  wire [   PARAM_W-1:0] prm_data;
  wire                  prm_free_valid;
  wire                  prm_free_par;

  // Block info for post
  wire                  blk_valid;
  wire                  blk_par;
  wire [    PJOB_W-1:0] blk_info;

  // Step issue
  wire                  step_valid;
  wire                  step_half;
  wire                  step_aload;
  wire [   SLICE_W-1:0] step_k;
  wire [     TAG_W-1:0] step_tag;
  wire                  pre_valid;
  wire                  pre_half;
  wire [     SUB_W-1:0] pre_ti;
  wire [   SLICE_W-1:0] pre_line;

  // Index lines, DMA to scratchpad
  wire                  isw_valid;
  wire                  isw_ready;
  wire                  isw_half;
  wire [     SUB_W-1:0] isw_grp;
  wire [  SSLICE_W-1:0] isw_slice;
  wire [IDX_LINE_W-1:0] isw_data;

  // Scratchpad lines
  wire                           line_valid;
  wire                           line_aload;
  wire [       LANES*LINE_W-1:0] line_a;
  wire [       LANES*LINE_W-1:0] line_b;
  wire [              TAG_W-1:0] line_tag;
  wire [       LANES*LINE_W-1:0] line_a2;
  wire [         IDX_LINE_W-1:0] line_idx;

  // Decoded operands
  wire                           dec_valid;
  wire                           dec_aload;
  wire [       LANES*DROW_W-1:0] dec_rows;
  wire [       LANES*DROW_W-1:0] dec_cols;
  wire [              TAG_W-1:0] dec_tag;

  // Group sums
  wire                           gs_valid;
  wire [              TAG_W-1:0] gs_tag;
  wire [NLANE*GS_SLOTS*GS_W-1:0] gs_data;
  wire                           skip_valid;
  wire [                    7:0] skip_count;

  // Drain
  wire [                SUB-1:0] drain_free;
  wire                           pc_done;
  wire [            ENTRY_W-1:0] pc_entry;
  wire                           drn_valid;
  wire                           drn_ready;
  wire [         2*LANES*32-1:0] drn_data;
  wire [              BLK_W-1:0] drn_col;
  wire [  $clog2(2*LANES+1)-1:0] drn_count;
  wire                           drn_rowend;
  wire                           drn_blkend;
  wire                           drn_par;

  // Output rows
  wire                           out_valid;
  wire                           out_ready;
  wire [             AXI_DW-1:0] out_data;
  wire [                    6:0] out_bytes;
  wire                           out_last;
  wire                           sout_valid;
  wire                           sout_ready;
  wire [             SOUT_W-1:0] sout_data;
  wire [         SOUT_CNT_W-1:0] sout_count;

  // Power management
  wire [              NLANE-1:0] lane_en;
  wire                           sram_sleep;
  wire                           fetch_stop;
  wire                           port_closed;
  wire                           axil_busy;
  wire                           quiesced;
  wire                           cmd_idle;
  wire                           work_pending;
  wire                           seq_idle;

  // Counters
  wire [       STALL_CAUSES-1:0] stall;

  tmx_csr #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .port_closed   (port_closed),
      .axil_busy     (axil_busy),
      .drain_active  (drain_active),
      .cfg_enable    (cfg_enable),
      .cfg_ring_base (cfg_ring_base),
      .cfg_ring_size (cfg_ring_size),
      .cfg_tail      (cfg_tail),
      .cfg_idle_delay(cfg_idle_delay),
      .ctl_abort     (ctl_abort),
      .ctl_restart   (ctl_restart),
      .head_wr_valid (head_wr_valid),
      .head_wr_data  (head_wr_data),
      .cfg_commit    (cfg_commit),
      .ring_head     (ring_head),
      .cmd_busy      (cmd_busy),
      .cmd_halted    (cmd_halted),
      .quiesced      (quiesced),
      .ev_done       (ev_done),
      .ev_error      (ev_error),
      .ev_abort      (ev_abort),
      .err_code      (err_code),
      .err_index     (err_index),
      .err_addr      (err_addr),
      .stall         (stall),
      .skip_valid    (skip_valid),
      .skip_count    (skip_count),
      .irq           (irq)
  );

  tmx_cmd #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_cmd (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_enable      (cfg_enable),
      .cfg_ring_base   (cfg_ring_base),
      .cfg_ring_size   (cfg_ring_size),
      .cfg_tail        (cfg_tail),
      .ctl_abort       (ctl_abort),
      .ctl_restart     (ctl_restart),
      .head_wr_valid   (head_wr_valid),
      .head_wr_data    (head_wr_data),
      .cfg_commit      (cfg_commit),
      .ring_head       (ring_head),
      .cmd_busy        (cmd_busy),
      .cmd_halted      (cmd_halted),
      .ev_done         (ev_done),
      .ev_error        (ev_error),
      .ev_abort        (ev_abort),
      .err_code        (err_code),
      .err_index       (err_index),
      .err_addr        (err_addr),
      .m_dsc_valid     (dsc_req_valid),
      .m_dsc_ready     (dsc_req_ready),
      .m_dsc_addr      (dsc_req_addr),
      .s_dsc_valid     (dsc_rsp_valid),
      .s_dsc_data      (dsc_rsp_data),
      .s_dsc_resp      (dsc_rsp_resp),
      .m_sem_valid     (sem_valid),
      .m_sem_ready     (sem_ready),
      .m_sem_job       (sem_job),
      .m_sem_addr      (sem_addr),
      .m_sem_data      (sem_data),
      .s_sem_done_valid(sem_done_valid),
      .m_job_valid     (job_valid),
      .m_job_ready     (job_ready),
      .m_job_data      (job_data),
      .s_done_valid    (job_done_valid),
      .s_done_job      (job_done_job),
      .s_err_valid     (dma_err_valid),
      .s_err_code      (dma_err_code),
      .s_err_job       (dma_err_job),
      .s_err_addr      (dma_err_addr),
      .drain_active    (drain_active),
      .drain_job       (drain_job),
      .oldest_job      (oldest_job),
      .dma_quiet       (dma_quiet),
      .flush           (flush),
      .fetch_stop      (fetch_stop),
      .cmd_idle        (cmd_idle),
      .work_pending    (work_pending)
  );

  tmx_seq #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .s_job_valid     (job_valid),
      .s_job_ready     (job_ready),
      .s_job_data      (job_data),
      .m_done_valid    (job_done_valid),
      .m_done_job      (job_done_job),
      .m_ld_valid      (ld_valid),
      .m_ld_ready      (ld_ready),
      .m_ld_cmd        (ld_cmd),
      .s_ld_bdone_valid(ld_bdone_valid),
      .s_ld_bdone_half (ld_bdone_half),
      .s_ld_agrp_valid (ld_agrp_valid),
      .s_ld_agrp_half  (ld_agrp_half),
      .s_ld_pdone_valid(ld_pdone_valid),
      .s_ld_pdone_par  (ld_pdone_par),
      .s_ld_sdone_valid(ld_sdone_valid),
      .s_ld_sdone_half (ld_sdone_half),
      .s_ld_cdone_valid(ld_cdone_valid),
      .s_pc_done       (pc_done),
      .s_pc_entry      (pc_entry),
      .m_st_valid      (st_valid),
      .m_st_ready      (st_ready),
      .m_st_cmd        (st_cmd),
      .s_st_done_valid (st_done_valid),
      .s_st_done_job   (st_done_job),
      .m_step_valid    (step_valid),
      .m_step_half     (step_half),
      .m_step_aload    (step_aload),
      .m_step_k        (step_k),
      .m_step_tag      (step_tag),
      .m_pre_valid     (pre_valid),
      .m_pre_half      (pre_half),
      .m_pre_ti        (pre_ti),
      .m_pre_line      (pre_line),
      .m_blk_valid     (blk_valid),
      .m_blk_par       (blk_par),
      .m_blk_info      (blk_info),
      .s_drain_free    (drain_free),
      .s_prm_free_valid(prm_free_valid),
      .s_prm_free_par  (prm_free_par),
      .stall_load      (stall[STALL_LOAD]),
      .stall_drain     (stall[STALL_DRAIN]),
      .seq_idle        (seq_idle)
  );

  tmx_dma #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_dma (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .sleep           (sram_sleep),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .s_dsc_valid     (dsc_req_valid),
      .s_dsc_ready     (dsc_req_ready),
      .s_dsc_addr      (dsc_req_addr),
      .m_dsc_valid     (dsc_rsp_valid),
      .m_dsc_data      (dsc_rsp_data),
      .m_dsc_resp      (dsc_rsp_resp),
      .s_ld_valid      (ld_valid),
      .s_ld_ready      (ld_ready),
      .s_ld_cmd        (ld_cmd),
      .m_ld_bdone_valid(ld_bdone_valid),
      .m_ld_bdone_half (ld_bdone_half),
      .m_ld_agrp_valid (ld_agrp_valid),
      .m_ld_agrp_half  (ld_agrp_half),
      .m_ld_pdone_valid(ld_pdone_valid),
      .m_ld_pdone_par  (ld_pdone_par),
      .m_ld_sdone_valid(ld_sdone_valid),
      .m_ld_sdone_half (ld_sdone_half),
      .m_ld_cdone_valid(ld_cdone_valid),
      .m_spw_valid     (spw_valid),
      .m_spw_ready     (spw_ready),
      .m_spw_half      (spw_half),
      .m_spw_row       (spw_row),
      .m_spw_slice     (spw_slice),
      .m_spw_data      (spw_data),
      .m_ssw_valid     (ssw_valid),
      .m_ssw_ready     (ssw_ready),
      .m_ssw_half      (ssw_half),
      .m_ssw_op        (ssw_op),
      .m_ssw_grp       (ssw_grp),
      .m_ssw_slice     (ssw_slice),
      .m_ssw_data      (ssw_data),
      .m_isw_valid     (isw_valid),
      .m_isw_ready     (isw_ready),
      .m_isw_half      (isw_half),
      .m_isw_grp       (isw_grp),
      .m_isw_slice     (isw_slice),
      .m_isw_data      (isw_data),
      .m_pc_valid      (pc_valid),
      .m_pc_ready      (pc_ready),
      .m_pc_row        (pc_row),
      .m_pc_line       (pc_line),
      .m_pc_c16        (pc_c16),
      .m_pc_data       (pc_data),
      .m_prm_valid     (prm_valid),
      .m_prm_par       (prm_par),
      .m_prm_col       (prm_col),
      .m_prm_data      (prm_data),
      .s_st_valid      (st_valid),
      .s_st_ready      (st_ready),
      .s_st_cmd        (st_cmd),
      .m_st_done_valid (st_done_valid),
      .m_st_done_job   (st_done_job),
      .s_sem_valid     (sem_valid),
      .s_sem_ready     (sem_ready),
      .s_sem_job       (sem_job),
      .s_sem_addr      (sem_addr),
      .s_sem_data      (sem_data),
      .m_sem_done_valid(sem_done_valid),
      .s_out_valid     (out_valid),
      .s_out_ready     (out_ready),
      .s_out_data      (out_data),
      .s_out_bytes     (out_bytes),
      .s_out_last      (out_last),
      .s_sout_valid    (sout_valid),
      .s_sout_ready    (sout_ready),
      .s_sout_data     (sout_data),
      .s_sout_count    (sout_count),
      .m_err_valid     (dma_err_valid),
      .m_err_code      (dma_err_code),
      .m_err_job       (dma_err_job),
      .m_err_addr      (dma_err_addr),
      .drain_active    (drain_active),
      .drain_job       (drain_job),
      .oldest_job      (oldest_job),
      .quiet           (dma_quiet)
  );

  tmx_spm #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_spm (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .sleep       (sram_sleep),
      .s_step_valid(step_valid),
      .s_step_half (step_half),
      .s_step_aload(step_aload),
      .s_step_k    (step_k),
      .s_step_tag  (step_tag),
      .m_line_valid(line_valid),
      .m_line_aload(line_aload),
      .m_line_a    (line_a),
      .m_line_b    (line_b),
      .m_line_tag  (line_tag),
      .s_spw_valid (spw_valid),
      .s_spw_ready (spw_ready),
      .s_spw_half  (spw_half),
      .s_spw_row   (spw_row),
      .s_spw_slice (spw_slice),
      .s_spw_data  (spw_data),
      .s_ssw_valid (ssw_valid),
      .s_ssw_ready (ssw_ready),
      .s_ssw_half  (ssw_half),
      .s_ssw_op    (ssw_op),
      .s_ssw_grp   (ssw_grp),
      .s_ssw_slice (ssw_slice),
      .s_ssw_data  (ssw_data),
      .m_scale_a   (scale_a),
      .m_scale_b   (scale_b),
      .s_pre_valid (pre_valid),
      .s_pre_half  (pre_half),
      .s_pre_ti    (pre_ti),
      .s_pre_line  (pre_line),
      .m_line_a2   (line_a2),
      .s_isw_valid (isw_valid),
      .s_isw_ready (isw_ready),
      .s_isw_half  (isw_half),
      .s_isw_grp   (isw_grp),
      .s_isw_slice (isw_slice),
      .s_isw_data  (isw_data),
      .m_idx       (line_idx),
      .stall_bank  (stall[STALL_BANK])
  );

  tmx_unpack #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_unpack (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .s_line_valid(line_valid),
      .s_line_aload(line_aload),
      .s_line_a    (line_a),
      .s_line_b    (line_b),
      .s_line_tag  (line_tag),
      .s_line_a2   (line_a2),
      .s_idx       (line_idx),
      .s_scale_a   (scale_a),
      .s_scale_b   (scale_b),
      .m_dec_valid (dec_valid),
      .m_dec_aload (dec_aload),
      .m_dec_rows  (dec_rows),
      .m_dec_cols  (dec_cols),
      .m_dec_tag   (dec_tag)
  );

  tmx_array #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_array (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .test_en    (test_en),
      .lane_en    (lane_en),
      .s_dec_valid(dec_valid),
      .s_dec_aload(dec_aload),
      .s_dec_rows (dec_rows),
      .s_dec_cols (dec_cols),
      .s_dec_tag  (dec_tag),
      .m_gs_valid (gs_valid),
      .m_gs_tag   (gs_tag),
      .m_gs_data  (gs_data),
      .skip_valid (skip_valid),
      .skip_count (skip_count)
  );

  tmx_acc #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_acc (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .sleep       (sram_sleep),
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
      .sleep           (sram_sleep),
      .s_blk_valid     (blk_valid),
      .s_blk_par       (blk_par),
      .s_blk_info      (blk_info),
      .s_prm_valid     (prm_valid),
      .s_prm_par       (prm_par),
      .s_prm_col       (prm_col),
      .s_prm_data      (prm_data),
      .s_drn_valid     (drn_valid),
      .s_drn_ready     (drn_ready),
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
      .m_sout_valid    (sout_valid),
      .m_sout_ready    (sout_ready),
      .m_sout_data     (sout_data),
      .m_sout_count    (sout_count),
      .m_prm_free_valid(prm_free_valid),
      .m_prm_free_par  (prm_free_par),
      .stall_store     (stall[STALL_STORE])
  );

  tmx_pmu #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_pmu (
      .clk           (clk),
      .rst_n         (rst_n),
      .qreqn         (qreqn),
      .qacceptn      (qacceptn),
      .qdeny         (qdeny),
      .qactive       (qactive),
      .axil_request  (s_axil_awvalid | s_axil_wvalid | s_axil_arvalid),
      .axil_busy     (axil_busy),
      .cmd_idle      (cmd_idle),
      .work_pending  (work_pending),
      .seq_idle      (seq_idle),
      .dma_quiet     (dma_quiet),
      .cfg_idle_delay(cfg_idle_delay),
      .fetch_stop    (fetch_stop),
      .port_closed   (port_closed),
      .quiesced      (quiesced),
      .sram_sleep    (sram_sleep),
      .s_dec_valid   (dec_valid),
      .s_dec_tag     (dec_tag),
      .lane_en       (lane_en)
  );

endmodule
