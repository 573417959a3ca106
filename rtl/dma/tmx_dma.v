// The DMA unit joins the read path (descriptors, load streams, realigners)
// and the write path (output rows to strobed bursts) on the AXI4 master. Read and
// write error responses are merged here into one report for the oldest
// failing job, and that job stops reads at once, ahead of the drain that
// tmx_cmd starts in answer.
module tmx_dma #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    flush,
    sleep,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    s_dsc_valid,
    s_dsc_ready,
    s_dsc_addr,
    m_dsc_valid,
    m_dsc_data,
    m_dsc_resp,
    s_ld_valid,
    s_ld_ready,
    s_ld_cmd,
    m_ld_bdone_valid,
    m_ld_bdone_half,
    m_ld_agrp_valid,
    m_ld_agrp_half,
    m_ld_pdone_valid,
    m_ld_pdone_par,
    m_ld_sdone_valid,
    m_ld_sdone_half,
    m_ld_cdone_valid,
    m_spw_valid,
    m_spw_ready,
    m_spw_half,
    m_spw_row,
    m_spw_slice,
    m_spw_data,
    m_ssw_valid,
    m_ssw_ready,
    m_ssw_half,
    m_ssw_op,
    m_ssw_grp,
    m_ssw_slice,
    m_ssw_data,
    m_isw_valid,
    m_isw_ready,
    m_isw_half,
    m_isw_grp,
    m_isw_slice,
    m_isw_data,
    m_pc_valid,
    m_pc_ready,
    m_pc_row,
    m_pc_line,
    m_pc_c16,
    m_pc_data,
    m_prm_valid,
    m_prm_par,
    m_prm_col,
    m_prm_data,
    s_st_valid,
    s_st_ready,
    s_st_cmd,
    m_st_done_valid,
    m_st_done_job,
    s_sem_valid,
    s_sem_ready,
    s_sem_job,
    s_sem_addr,
    s_sem_data,
    m_sem_done_valid,
    s_out_valid,
    s_out_ready,
    s_out_data,
    s_out_bytes,
    s_out_last,
    s_sout_valid,
    s_sout_ready,
    s_sout_data,
    s_sout_count,
    m_err_valid,
    m_err_code,
    m_err_job,
    m_err_addr,
    drain_active,
    drain_job,
    oldest_job,
    quiet
);

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire sleep;

  // AXI4 master
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [3:0] m_axi_awid;
  output wire [39:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [511:0] m_axi_wdata;
  output wire [63:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [3:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [3:0] m_axi_arid;
  output wire [39:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [3:0] m_axi_rid;
  input wire [511:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;

  // Descriptor reads
  input wire s_dsc_valid;
  output wire s_dsc_ready;
  input wire [AXI_AW-1:0] s_dsc_addr;
  output wire m_dsc_valid;
  output wire [DESC_W-1:0] m_dsc_data;
  output wire [1:0] m_dsc_resp;

  // SEM_SIGNAL writes
  input wire s_sem_valid;
  output wire s_sem_ready;
  input wire [JOB_W-1:0] s_sem_job;
  input wire [AXI_AW-1:0] s_sem_addr;
  input wire [31:0] s_sem_data;
  output wire m_sem_done_valid;

  // Loads
  input wire s_ld_valid;
  output wire s_ld_ready;
  input wire [LCMD_W-1:0] s_ld_cmd;
  output wire m_ld_bdone_valid;
  output wire m_ld_bdone_half;
  output wire m_ld_agrp_valid;
  output wire m_ld_agrp_half;
  output wire m_ld_pdone_valid;
  output wire m_ld_pdone_par;

  output wire m_ld_sdone_valid;
  output wire m_ld_sdone_half;
  output wire m_ld_cdone_valid;

  // Scratchpad writes
  output wire [3:0] m_spw_valid;
  input wire [3:0] m_spw_ready;
  output wire [3:0] m_spw_half;
  output wire [4*BLK_W-1:0] m_spw_row;
  output wire [4*SLICE_W-1:0] m_spw_slice;
  output wire [4*LINE_W-1:0] m_spw_data;
  output wire m_ssw_valid;
  input wire m_ssw_ready;
  output wire m_ssw_half;
  output wire m_ssw_op;
  output wire [SUB_W-1:0] m_ssw_grp;
  output wire [SLICE_W-1:0] m_ssw_slice;
  output wire [SCL_LINE_W-1:0] m_ssw_data;
  output wire m_isw_valid;
  input wire m_isw_ready;
  output wire m_isw_half;
  output wire [SUB_W-1:0] m_isw_grp;
  output wire [SSLICE_W-1:0] m_isw_slice;
  output wire [IDX_LINE_W-1:0] m_isw_data;
  output wire m_pc_valid;
  input wire m_pc_ready;
  output wire [BLK_W-1:0] m_pc_row;
  output wire [PC_LINE_W-1:0] m_pc_line;
  output wire m_pc_c16;
  output wire [LINE_W-1:0] m_pc_data;

  // Parameter records
  output wire m_prm_valid;
  output wire m_prm_par;
  output wire [BLK_W-1:0] m_prm_col;
  output wire [PARAM_W-1:0] m_prm_data;

  // Stores
  input wire s_st_valid;
  output wire s_st_ready;
  input wire [SCMD_W-1:0] s_st_cmd;
  output wire m_st_done_valid;
  output wire [JOB_W-1:0] m_st_done_job;
  input wire s_out_valid;
  output wire s_out_ready;
  input wire [AXI_DW-1:0] s_out_data;
  input wire [6:0] s_out_bytes;
  input wire s_out_last;
  input wire s_sout_valid;
  output wire s_sout_ready;
  input wire [SOUT_W-1:0] s_sout_data;
  input wire [SOUT_CNT_W-1:0] s_sout_count;

  // Errors and drain
  output reg m_err_valid;
  output reg [ERR_W-1:0] m_err_code;
  output reg [JOB_W-1:0] m_err_job;
  output reg [AXI_AW-1:0] m_err_addr;
  input wire drain_active;
  input wire [JOB_W-1:0] drain_job;
  input wire [JOB_W-1:0] oldest_job;
  output wire quiet;

  // A and B line queues. The layout build's array needs a quarter of the
  // shipped build's operand bytes a cycle, so four entries cover its port
  // waits.
  localparam integer LINE_DEPTH = (LANES < 8) ? 4 : 8;

  wire rd_err_valid;
  wire [ERR_W-1:0] rd_err_code;
  wire [JOB_W-1:0] rd_err_job;
  wire [AXI_AW-1:0] rd_err_addr;
  wire wr_err_valid;
  wire [ERR_W-1:0] wr_err_code;
  wire [JOB_W-1:0] wr_err_job;
  wire [AXI_AW-1:0] wr_err_addr;
  wire rd_quiet;
  wire wr_quiet;

  reg failed_reg;
  reg [JOB_W-1:0] failed_job_reg;

  // Jobs stop from the drained job or the oldest reported failure on,
  // whichever is older
  // The read path sees the drain and the job order one cycle late. That
  // keeps the job comparisons off the input ports, and a read issued in
  // that cycle is harmless because its data is dropped like any other.
  reg drain_active_reg;
  reg [JOB_W-1:0] drain_job_reg;
  reg [JOB_W-1:0] oldest_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      drain_active_reg <= 1'b0;
      drain_job_reg    <= {JOB_W{1'b0}};
      oldest_reg       <= {JOB_W{1'b0}};
    end else begin
      drain_active_reg <= drain_active;
      drain_job_reg    <= drain_job;
      oldest_reg       <= oldest_job;
    end
  end

  wire [JOB_W-1:0] drain_age = drain_job_reg - oldest_reg;
  wire [JOB_W-1:0] failed_age = failed_job_reg - oldest_reg;
  wire stop_valid = drain_active_reg || failed_reg;
  wire [JOB_W-1:0] stop_job = (drain_active_reg && (!failed_reg || (drain_age < failed_age))) ?
      drain_job_reg : failed_job_reg;
  wire [JOB_W-1:0] stop_age = stop_job - oldest_reg;

  // Oldest of this cycle's read and write errors
  wire [JOB_W-1:0] rd_age = rd_err_job - oldest_reg;
  wire [JOB_W-1:0] wr_age = wr_err_job - oldest_reg;
  wire pick_wr = wr_err_valid && (!rd_err_valid || (wr_age < rd_age));
  wire new_valid = rd_err_valid || wr_err_valid;
  wire [JOB_W-1:0] new_job = pick_wr ? wr_err_job : rd_err_job;
  wire [JOB_W-1:0] new_age = pick_wr ? wr_age : rd_age;
  wire new_report = new_valid && !(stop_valid && (new_age >= stop_age));

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      failed_reg     <= 1'b0;
      failed_job_reg <= {JOB_W{1'b0}};
      m_err_valid    <= 1'b0;
      m_err_code     <= ERR_NONE;
      m_err_job      <= {JOB_W{1'b0}};
      m_err_addr     <= {AXI_AW{1'b0}};
    end else begin
      m_err_valid <= new_report;
      if (new_report) begin
        failed_reg     <= 1'b1;
        failed_job_reg <= new_job;
        m_err_code     <= pick_wr ? wr_err_code : rd_err_code;
        m_err_job      <= new_job;
        m_err_addr     <= pick_wr ? wr_err_addr : rd_err_addr;
      end
    end
  end

  tmx_dma_rd #(
      .LANES     (LANES),
      .SPM_KB    (SPM_KB),
      .LINE_DEPTH(LINE_DEPTH)
  ) u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .sleep           (sleep),
      .stop_valid      (stop_valid),
      .stop_job        (stop_job),
      .oldest_job      (oldest_reg),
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
      .s_dsc_valid     (s_dsc_valid),
      .s_dsc_ready     (s_dsc_ready),
      .s_dsc_addr      (s_dsc_addr),
      .m_dsc_valid     (m_dsc_valid),
      .m_dsc_data      (m_dsc_data),
      .m_dsc_resp      (m_dsc_resp),
      .s_ld_valid      (s_ld_valid),
      .s_ld_ready      (s_ld_ready),
      .s_ld_cmd        (s_ld_cmd),
      .m_ld_bdone_valid(m_ld_bdone_valid),
      .m_ld_bdone_half (m_ld_bdone_half),
      .m_ld_agrp_valid (m_ld_agrp_valid),
      .m_ld_agrp_half  (m_ld_agrp_half),
      .m_ld_pdone_valid(m_ld_pdone_valid),
      .m_ld_pdone_par  (m_ld_pdone_par),
      .m_ld_sdone_valid(m_ld_sdone_valid),
      .m_ld_sdone_half (m_ld_sdone_half),
      .m_ld_cdone_valid(m_ld_cdone_valid),
      .m_spw_valid     (m_spw_valid),
      .m_spw_ready     (m_spw_ready),
      .m_spw_half      (m_spw_half),
      .m_spw_row       (m_spw_row),
      .m_spw_slice     (m_spw_slice),
      .m_spw_data      (m_spw_data),
      .m_ssw_valid     (m_ssw_valid),
      .m_ssw_ready     (m_ssw_ready),
      .m_ssw_half      (m_ssw_half),
      .m_ssw_op        (m_ssw_op),
      .m_ssw_grp       (m_ssw_grp),
      .m_ssw_slice     (m_ssw_slice),
      .m_ssw_data      (m_ssw_data),
      .m_isw_valid     (m_isw_valid),
      .m_isw_ready     (m_isw_ready),
      .m_isw_half      (m_isw_half),
      .m_isw_grp       (m_isw_grp),
      .m_isw_slice     (m_isw_slice),
      .m_isw_data      (m_isw_data),
      .m_pc_valid      (m_pc_valid),
      .m_pc_ready      (m_pc_ready),
      .m_pc_row        (m_pc_row),
      .m_pc_line       (m_pc_line),
      .m_pc_c16        (m_pc_c16),
      .m_pc_data       (m_pc_data),
      .m_prm_valid     (m_prm_valid),
      .m_prm_par       (m_prm_par),
      .m_prm_col       (m_prm_col),
      .m_prm_data      (m_prm_data),
      .m_err_valid     (rd_err_valid),
      .m_err_code      (rd_err_code),
      .m_err_job       (rd_err_job),
      .m_err_addr      (rd_err_addr),
      .quiet           (rd_quiet)
  );

  tmx_dma_wr #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_wr (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .sleep           (sleep),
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
      .s_st_valid      (s_st_valid),
      .s_st_ready      (s_st_ready),
      .s_st_cmd        (s_st_cmd),
      .m_st_done_valid (m_st_done_valid),
      .m_st_done_job   (m_st_done_job),
      .s_out_valid     (s_out_valid),
      .s_out_ready     (s_out_ready),
      .s_out_data      (s_out_data),
      .s_out_bytes     (s_out_bytes),
      .s_out_last      (s_out_last),
      .s_sout_valid    (s_sout_valid),
      .s_sout_ready    (s_sout_ready),
      .s_sout_data     (s_sout_data),
      .s_sout_count    (s_sout_count),
      .s_sem_valid     (s_sem_valid),
      .s_sem_ready     (s_sem_ready),
      .s_sem_job       (s_sem_job),
      .s_sem_addr      (s_sem_addr),
      .s_sem_data      (s_sem_data),
      .m_sem_done_valid(m_sem_done_valid),
      .m_err_valid     (wr_err_valid),
      .m_err_code      (wr_err_code),
      .m_err_job       (wr_err_job),
      .m_err_addr      (wr_err_addr),
      .drain_active    (drain_active),
      .drain_job       (drain_job),
      .oldest_job      (oldest_job),
      .quiet           (wr_quiet)
  );

  // The read path acts on the drain one cycle late, so quiet waits until it
  // has seen it. Otherwise a drain could end, and its flush forget a read
  // issued in that cycle on the old view.
  wire drain_seen = (drain_active_reg == drain_active) &&
      (!drain_active || (drain_job_reg == drain_job));

  assign quiet = rd_quiet && wr_quiet && drain_seen;

endmodule
