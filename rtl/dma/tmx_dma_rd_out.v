// Line consumers of the read path. A and B lines go to the scratchpad write
// ports, transposed B lines through the transposer first, parameter lines to
// the column records or prior C, and scale lines to the scale store.
module tmx_dma_rd_out #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128,
    parameter integer ENT_W  = 8,
    parameter integer TR_W   = 23
) (
    clk,
    rst_n,
    flush,
    stop_valid,
    stop_job,
    oldest_job,
    s_tr_valid,
    s_tr_ready,
    s_tr_desc,
    tr_desc_valid,
    tr_busy,
    s_tag_valid,
    s_tag_ready,
    s_tag_trans,
    a_line_valid,
    a_line_data,
    a_line_pop,
    b_line_valid,
    b_line_data,
    b_line_pop,
    p_line_valid,
    p_line_data,
    p_line_pop,
    sc_line_valid,
    sc_line_data,
    sc_line_pop,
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
    m_prm_data
);

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire stop_valid;
  input wire [JOB_W-1:0] stop_job;
  input wire [JOB_W-1:0] oldest_job;

  // Transposed load descriptors
  input wire s_tr_valid;
  output wire s_tr_ready;
  input wire [TR_W-1:0] s_tr_desc;
  output wire tr_desc_valid;
  output wire tr_busy;

  // Scale load tags, set for a transposed B-scale load
  input wire s_tag_valid;
  output wire s_tag_ready;
  input wire s_tag_trans;

  // Stream lines
  input wire [1:0] a_line_valid;
  input wire [2*ENT_W-1:0] a_line_data;
  output wire [1:0] a_line_pop;
  input wire [1:0] b_line_valid;
  input wire [2*ENT_W-1:0] b_line_data;
  output wire [1:0] b_line_pop;
  input wire [1:0] p_line_valid;
  input wire [2*ENT_W-1:0] p_line_data;
  output wire [1:0] p_line_pop;
  input wire [1:0] sc_line_valid;
  input wire [2*ENT_W-1:0] sc_line_data;
  output wire [1:0] sc_line_pop;

  // Load reports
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

  // Scale store writes
  output wire m_ssw_valid;
  input wire m_ssw_ready;
  output wire m_ssw_half;
  output wire m_ssw_op;
  output wire [SUB_W-1:0] m_ssw_grp;
  output wire [SLICE_W-1:0] m_ssw_slice;
  output wire [SCL_LINE_W-1:0] m_ssw_data;

  // Index store writes
  output wire m_isw_valid;
  input wire m_isw_ready;
  output wire m_isw_half;
  output wire [SUB_W-1:0] m_isw_grp;
  output wire [SSLICE_W-1:0] m_isw_slice;
  output wire [IDX_LINE_W-1:0] m_isw_data;

  // Prior C lines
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

  wire [JOB_W-1:0] stop_age = stop_job - oldest_job;

  // Parameter and scale lines leave one a cycle
  wire unused_second = ^{p_line_valid[1], p_line_data[2*ENT_W-1:ENT_W], sc_line_valid[1],
      sc_line_data[2*ENT_W-1:ENT_W]};

  // Transposed B lines. Lines of a transposed load carry mode 1 and go
  // through the transposer, and plain B lines wait until it is empty, so B
  // lines reach the scratchpad port in command order.
  wire tr_desc_ready;
  wire [TR_W-1:0] tr_desc_data;
  wire [1:0] tr_desc_count_unused;
  wire tr_line_pop;
  wire [1:0] tr_valid;
  wire [2*ENT_W-1:0] tr_data;
  wire [1:0] spw_b_valid;
  wire [2*ENT_W-1:0] spw_b_data;
  wire [1:0] spw_b_pop;

  tmx_fifo #(
      .WIDTH(TR_W),
      .DEPTH(2)
  ) u_tr_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(s_tr_valid),
      .s_ready(s_tr_ready),
      .s_data (s_tr_desc),
      .m_valid(tr_desc_valid),
      .m_ready(tr_desc_ready),
      .m_data (tr_desc_data),
      .count  (tr_desc_count_unused)
  );

  wire b_head_trans = b_line_data[ENT_W-3];
  wire b_next_trans = b_line_data[2*ENT_W-3];
  wire b_plain = !tr_busy && !b_head_trans;
  wire tr_scale;
  wire tr_scale_pop;

  tmx_dma_rd_tr #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .ENT_W (ENT_W)
  ) u_tr (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .s_desc_valid(tr_desc_valid),
      .s_desc_ready(tr_desc_ready),
      .s_desc_data (tr_desc_data),
      .s_line_valid(b_line_valid[0] && b_head_trans),
      .s_line_data (b_line_data[ENT_W-1:0]),
      .s_line_pop  (tr_line_pop),
      .m_valid     (tr_valid),
      .m_data      (tr_data),
      .m_pop       (tr_scale ? {1'b0, tr_scale_pop} : (b_plain ? 2'b00 : spw_b_pop)),
      .m_scale     (tr_scale),
      .busy        (tr_busy)
  );

  assign spw_b_valid = b_plain ? {b_line_valid[1] && !b_next_trans, b_line_valid[0]} :
      (tr_scale ? 2'b00 : tr_valid);
  assign spw_b_data = b_plain ? b_line_data : tr_data;
  assign b_line_pop = b_plain ? spw_b_pop : {1'b0, tr_line_pop};

  // Scratchpad ports for A and B
  tmx_dma_rd_spw #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .ENT_W (ENT_W)
  ) u_spw (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .stop_valid      (stop_valid),
      .stop_job        (stop_job),
      .oldest_job      (oldest_job),
      .a_valid         (a_line_valid),
      .a_data          (a_line_data),
      .a_pop           (a_line_pop),
      .b_valid         (spw_b_valid),
      .b_data          (spw_b_data),
      .b_pop           (spw_b_pop),
      .m_spw_valid     (m_spw_valid),
      .m_spw_ready     (m_spw_ready),
      .m_spw_half      (m_spw_half),
      .m_spw_row       (m_spw_row),
      .m_spw_slice     (m_spw_slice),
      .m_spw_data      (m_spw_data),
      .m_ld_agrp_valid (m_ld_agrp_valid),
      .m_ld_agrp_half  (m_ld_agrp_half),
      .m_ld_bdone_valid(m_ld_bdone_valid),
      .m_ld_bdone_half (m_ld_bdone_half)
  );

  // Parameter records and prior C lines share the parameter stream, so the
  // mode of its head line picks the consumer
  wire prm_pop;
  wire pc_pop;
  wire p_prior = p_line_data[ENT_W-3];
  assign p_line_pop = {1'b0, prm_pop || pc_pop};

  tmx_dma_rd_prm #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .ENT_W (ENT_W)
  ) u_prm (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .stop_valid      (stop_valid),
      .stop_job        (stop_job),
      .oldest_job      (oldest_job),
      .s_valid         (p_line_valid[0] && !p_prior),
      .s_data          (p_line_data[ENT_W-1:0]),
      .s_pop           (prm_pop),
      .m_prm_valid     (m_prm_valid),
      .m_prm_par       (m_prm_par),
      .m_prm_col       (m_prm_col),
      .m_prm_data      (m_prm_data),
      .m_ld_pdone_valid(m_ld_pdone_valid),
      .m_ld_pdone_par  (m_ld_pdone_par)
  );

  tmx_dma_rd_pc #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .ENT_W (ENT_W)
  ) u_pc (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .stop_valid      (stop_valid),
      .stop_job        (stop_job),
      .oldest_job      (oldest_job),
      .s_valid         (p_line_valid[0] && p_prior),
      .s_data          (p_line_data[ENT_W-1:0]),
      .s_pop           (pc_pop),
      .m_pc_valid      (m_pc_valid),
      .m_pc_ready      (m_pc_ready),
      .m_pc_row        (m_pc_row),
      .m_pc_line       (m_pc_line),
      .m_pc_c16        (m_pc_c16),
      .m_pc_data       (m_pc_data),
      .m_ld_cdone_valid(m_ld_cdone_valid)
  );

  // Scale store lines, one row per line. They come from the scale stream
  // or, for a transposed B-scale load, from the transposer. A tag per scale
  // load, taken in command order, names the source, and it changes only
  // after a load's last line, so a group buffer never holds rows of two
  // loads. Lines of a stopped job leave the transposer even while the tag
  // names the scale stream, because the B beats behind them must drain.
  localparam integer ENT_LAST = LINE_W + 22;
  localparam integer ENT_JOB = ENT_LAST + 1;
  wire scl_pop;
  wire scale_tag_valid;
  wire scale_tag_tr;
  wire [3:0] scale_tag_count_unused;
  wire scl_from_tr = scale_tag_valid && scale_tag_tr;
  wire tr_scale_valid = tr_valid[0] && tr_scale;
  wire [JOB_W-1:0] tr_scale_age = tr_data[ENT_JOB+:JOB_W] - oldest_job;
  wire tr_scale_drop = tr_scale_valid && !scl_from_tr && stop_valid && (tr_scale_age >= stop_age);
  wire scl_valid = scl_from_tr ? tr_scale_valid : (scale_tag_valid && sc_line_valid[0]);
  wire [ENT_W-1:0] scl_data = scl_from_tr ? tr_data[ENT_W-1:0] : sc_line_data[ENT_W-1:0];
  assign sc_line_pop  = {1'b0, scl_pop && !scl_from_tr};
  assign tr_scale_pop = (scl_pop && scl_from_tr) || tr_scale_drop;

  tmx_fifo #(
      .WIDTH(1),
      .DEPTH(8)
  ) u_scale_tags (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(s_tag_valid),
      .s_ready(s_tag_ready),
      .s_data (s_tag_trans),
      .m_valid(scale_tag_valid),
      .m_ready(scl_pop && scl_data[ENT_LAST]),
      .m_data (scale_tag_tr),
      .count  (scale_tag_count_unused)
  );

  tmx_dma_rd_scl #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .ENT_W (ENT_W)
  ) u_scl (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .stop_valid      (stop_valid),
      .stop_job        (stop_job),
      .oldest_job      (oldest_job),
      .s_valid         (scl_valid),
      .s_data          (scl_data),
      .s_pop           (scl_pop),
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
      .m_ld_sdone_valid(m_ld_sdone_valid),
      .m_ld_sdone_half (m_ld_sdone_half)
  );

endmodule
