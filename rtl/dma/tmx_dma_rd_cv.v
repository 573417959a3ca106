// im2col walker for LF_CONV loads. We walk the tile's output pixels in row
// order and, within each row, the taps from the chunk's first byte on. Each
// step yields one piece of the row: bytes read from the input pixel, or zeros
// for a padded pixel or a channel tail. Pieces that continue each other in
// memory or are both zero are merged, read pieces go out as runs for the
// burst generator, and every piece goes to the packer in destination order.
// When every tap of the chunk is a whole number of lines, we walk tap-major
// instead: for each run of output pixels along an output row, each tap
// segment of the chunk goes over all pixels of the run, one piece per pixel,
// and pieces less than 64 bytes apart share one run. The start address and the
// step sizes come from a shift-add setup, so no signal is multiplied in a
// single cycle. The setup of the next command runs while the current one
// walks and is handed over in one cycle.
module tmx_dma_rd_cv #(
    parameter integer LANES     = 8,
    parameter integer SPM_KB    = 128,
    parameter integer TAP_MAJOR = 1
) (
    clk,
    rst_n,
    flush,
    stop_valid,
    stop_job,
    oldest_job,
    s_cmd_valid,
    s_cmd_ready,
    s_cmd,
    s_cmd_mode,
    m_piece_valid,
    m_piece_ready,
    m_piece_data,
    m_run_valid,
    m_run_ready,
    m_run_job,
    m_run_addr,
    m_run_bytes,
    idle
);

  `include "tmx_defs.vh"

  // Piece fields
  localparam integer P_BYTES = 0;
  localparam integer P_OFFSET = P_BYTES + LBYTES_W;
  localparam integer P_ZERO = P_OFFSET + 6;
  localparam integer P_ROW = P_ZERO + 1;
  localparam integer P_ROWEND = P_ROW + 8;
  localparam integer P_LAST = P_ROWEND + 1;
  localparam integer P_MODE = P_LAST + 1;
  localparam integer P_HALF = P_MODE + 2;
  localparam integer P_JOB = P_HALF + 1;
  localparam integer P_SLICE = P_JOB + JOB_W;
  localparam integer P_TAP = P_SLICE + 7;
  localparam integer P_KEEP = P_TAP + 1;
  localparam integer PIECE_W = P_KEEP + 1;

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire stop_valid;
  input wire [JOB_W-1:0] stop_job;
  input wire [JOB_W-1:0] oldest_job;

  input wire s_cmd_valid;
  output wire s_cmd_ready;
  input wire [LCMD_W-1:0] s_cmd;
  input wire [1:0] s_cmd_mode;

  output wire m_piece_valid;
  input wire m_piece_ready;
  output wire [PIECE_W-1:0] m_piece_data;

  output wire m_run_valid;
  input wire m_run_ready;
  output wire [JOB_W-1:0] m_run_job;
  output wire [AXI_AW-1:0] m_run_addr;
  output wire [LBYTES_W-1:0] m_run_bytes;

  output wire idle;

  localparam integer POS_W = 22;  // signed input coordinates
  localparam integer MUL_W = 16;

  localparam [1:0] SET_IDLE = 2'd0;
  localparam [1:0] SET_RUN = 2'd1;
  localparam [1:0] SET_READY = 2'd2;

  // Setup steps, each one product added to a start value
  localparam [3:0] OP_SXPIX = 4'd0;
  localparam [3:0] OP_DXPIX = 4'd1;
  localparam [3:0] OP_SYSTR = 4'd2;
  localparam [3:0] OP_DYSTR = 4'd3;
  localparam [3:0] OP_SOFF = 4'd4;
  localparam [3:0] OP_ROFF = 4'd5;
  localparam [3:0] OP_SDX = 4'd6;
  localparam [3:0] OP_RDY = 4'd7;
  localparam [3:0] OP_IY = 4'd8;
  localparam [3:0] OP_IX = 4'd9;
  localparam [3:0] OP_IMG = 4'd10;
  localparam [3:0] OP_PT = 4'd11;
  localparam [3:0] OP_PL = 4'd12;
  localparam [3:0] OP_OROW = 4'd13;
  localparam [3:0] OP_PIX = 4'd14;
  localparam [3:0] OP_LAST = OP_PIX;

  reg [1:0] set_state_reg;
  reg walk_reg;
  reg [3:0] op_reg;
  reg op_busy_reg;
  reg [AXI_AW-1:0] acc_reg;
  reg [AXI_AW-1:0] mcand_reg;
  reg [MUL_W-1:0] mplier_reg;

  // Command being walked
  reg [JOB_W-1:0] job_reg;
  reg half_reg;
  reg [1:0] mode_reg;
  reg [LROWS_W-1:0] rows_left_reg;
  reg [LBYTES_W-1:0] bytes_reg;
  reg [DIM_W-1:0] oy_reg;
  reg [DIM_W-1:0] ox_reg;
  reg [GEO_W-1:0] s0_reg;
  reg [CVB_W-1:0] c0_reg;
  reg [DIM_W-1:0] oh_reg;
  reg [DIM_W-1:0] ow_reg;
  reg [DIM_W-1:0] ih_reg;
  reg [DIM_W-1:0] iw_reg;
  reg [GEO_W-1:0] ks_reg;
  reg [GEO_W-1:0] sy_reg;
  reg [GEO_W-1:0] sx_reg;
  reg [GEO_W-1:0] dy_reg;
  reg [GEO_W-1:0] dx_reg;
  reg [GEO_W-1:0] pt_reg;
  reg [GEO_W-1:0] pl_reg;
  reg [CVB_W-1:0] cbytes_reg;
  reg [CVB_W-1:0] tbytes_reg;
  reg [AXI_AW-1:0] img_step_reg;

  // Next command, held by the setup until the walk takes it
  reg [JOB_W-1:0] next_job_reg;
  reg next_half_reg;
  reg [1:0] next_mode_reg;
  reg [LROWS_W-1:0] next_rows_reg;
  reg [LBYTES_W-1:0] next_bytes_reg;
  reg [AXI_AW-1:0] next_base_reg;
  reg [31:0] next_stride_reg;
  reg [BATCH_W-1:0] next_b0_reg;
  reg [DIM_W-1:0] next_oy_reg;
  reg [DIM_W-1:0] next_ox_reg;
  reg [GEO_W-1:0] next_r0_reg;
  reg [GEO_W-1:0] next_s0_reg;
  reg [CVB_W-1:0] next_c0_reg;
  reg [DIM_W-1:0] next_oh_reg;
  reg [DIM_W-1:0] next_ow_reg;
  reg [DIM_W-1:0] next_ih_reg;
  reg [DIM_W-1:0] next_iw_reg;
  reg [GEO_W-1:0] next_ks_reg;
  reg [GEO_W-1:0] next_sy_reg;
  reg [GEO_W-1:0] next_sx_reg;
  reg [GEO_W-1:0] next_dy_reg;
  reg [GEO_W-1:0] next_dx_reg;
  reg [GEO_W-1:0] next_pt_reg;
  reg [GEO_W-1:0] next_pl_reg;
  reg [CVB_W-1:0] next_pix_reg;
  reg [CVB_W-1:0] next_cbytes_reg;
  reg [CVB_W-1:0] next_tbytes_reg;
  reg [AXI_AW-1:0] next_img_step_reg;

  // Setup results of the next command
  reg [AXI_AW-1:0] next_sxpix_reg;
  reg [AXI_AW-1:0] next_dxpix_reg;
  reg [AXI_AW-1:0] next_systr_reg;
  reg [AXI_AW-1:0] next_dystr_reg;
  reg [AXI_AW-1:0] next_soff0_reg;
  reg [AXI_AW-1:0] next_roff0_reg;
  reg [POS_W-1:0] next_sdx0_reg;
  reg [POS_W-1:0] next_rdy0_reg;
  reg [POS_W-1:0] next_iy0_reg;
  reg [POS_W-1:0] next_ix0_reg;
  reg [AXI_AW-1:0] next_img_reg;
  reg [AXI_AW-1:0] next_orow_reg;
  reg [AXI_AW-1:0] next_pixel_reg;

  // Step sizes and start values from the setup
  reg [AXI_AW-1:0] sxpix_reg;
  reg [AXI_AW-1:0] dxpix_reg;
  reg [AXI_AW-1:0] systr_reg;
  reg [AXI_AW-1:0] dystr_reg;
  reg [AXI_AW-1:0] soff0_reg;
  reg [AXI_AW-1:0] roff0_reg;
  reg [POS_W-1:0] sdx0_reg;
  reg [POS_W-1:0] rdy0_reg;

  // Walk position
  reg [POS_W-1:0] iy0_reg;
  reg [POS_W-1:0] ix0_reg;
  reg [AXI_AW-1:0] img_reg;
  reg [AXI_AW-1:0] orow_reg;
  reg [AXI_AW-1:0] pixel_reg;
  reg [7:0] row_reg;
  reg [GEO_W-1:0] s_reg;
  reg [POS_W-1:0] rdy_reg;
  reg [POS_W-1:0] sdx_reg;
  reg [AXI_AW-1:0] roff_reg;
  reg [AXI_AW-1:0] toff_reg;
  reg [CVB_W-1:0] c_reg;
  reg [LBYTES_W-1:0] left_reg;

  // Tap-major walk: the run of pixels, the pixel in it and its cursors
  reg tap_reg;
  reg run_setup_reg;
  reg [7:0] run_n_reg;
  reg [7:0] pix_reg;
  reg [POS_W-1:0] ix_cur_reg;
  reg [AXI_AW-1:0] pix_cur_reg;

  // Stop checks of the setup, the walk and the two piece stages
  wire [JOB_W-1:0] stop_age = stop_job - oldest_job;
  wire [JOB_W-1:0] next_age = next_job_reg - oldest_job;
  wire [JOB_W-1:0] walk_age = job_reg - oldest_job;
  wire setup_killed = stop_valid && (next_age >= stop_age);
  wire walk_killed = stop_valid && (walk_age >= stop_age);

  // Shift-add product of the current setup step
  wire op_done = op_busy_reg && (mplier_reg == {MUL_W{1'b0}});

  reg [AXI_AW-1:0] op_start;
  reg [AXI_AW-1:0] op_mcand;
  reg [MUL_W-1:0] op_mplier;
  always @* begin
    op_start  = {AXI_AW{1'b0}};
    op_mcand  = {AXI_AW{1'b0}};
    op_mplier = {MUL_W{1'b0}};
    case (op_reg)
      OP_SXPIX: begin
        op_mcand  = {{(AXI_AW - CVB_W) {1'b0}}, next_pix_reg};
        op_mplier = {{(MUL_W - GEO_W) {1'b0}}, next_sx_reg};
      end
      OP_DXPIX: begin
        op_mcand  = {{(AXI_AW - CVB_W) {1'b0}}, next_pix_reg};
        op_mplier = {{(MUL_W - GEO_W) {1'b0}}, next_dx_reg};
      end
      OP_SYSTR: begin
        op_mcand  = {8'd0, next_stride_reg};
        op_mplier = {{(MUL_W - GEO_W) {1'b0}}, next_sy_reg};
      end
      OP_DYSTR: begin
        op_mcand  = {8'd0, next_stride_reg};
        op_mplier = {{(MUL_W - GEO_W) {1'b0}}, next_dy_reg};
      end
      OP_SOFF: begin
        op_mcand  = next_dxpix_reg;
        op_mplier = {{(MUL_W - GEO_W) {1'b0}}, next_s0_reg};
      end
      OP_ROFF: begin
        op_mcand  = next_dystr_reg;
        op_mplier = {{(MUL_W - GEO_W) {1'b0}}, next_r0_reg};
      end
      OP_SDX: begin
        op_mcand  = {{(AXI_AW - GEO_W) {1'b0}}, next_dx_reg};
        op_mplier = {{(MUL_W - GEO_W) {1'b0}}, next_s0_reg};
      end
      OP_RDY: begin
        op_mcand  = {{(AXI_AW - GEO_W) {1'b0}}, next_dy_reg};
        op_mplier = {{(MUL_W - GEO_W) {1'b0}}, next_r0_reg};
      end
      OP_IY: begin
        op_start  = -{{(AXI_AW - GEO_W) {1'b0}}, next_pt_reg};
        op_mcand  = {{(AXI_AW - DIM_W) {1'b0}}, next_oy_reg};
        op_mplier = {{(MUL_W - GEO_W) {1'b0}}, next_sy_reg};
      end
      OP_IX: begin
        op_start  = -{{(AXI_AW - GEO_W) {1'b0}}, next_pl_reg};
        op_mcand  = {{(AXI_AW - DIM_W) {1'b0}}, next_ox_reg};
        op_mplier = {{(MUL_W - GEO_W) {1'b0}}, next_sx_reg};
      end
      OP_IMG: begin
        op_start  = next_base_reg;
        op_mcand  = next_img_step_reg;
        op_mplier = {{(MUL_W - BATCH_W) {1'b0}}, next_b0_reg};
      end
      OP_PT: begin
        op_start  = next_img_reg;
        op_mcand  = -{8'd0, next_stride_reg};
        op_mplier = {{(MUL_W - GEO_W) {1'b0}}, next_pt_reg};
      end
      OP_PL: begin
        op_start  = next_img_reg;
        op_mcand  = -{{(AXI_AW - CVB_W) {1'b0}}, next_pix_reg};
        op_mplier = {{(MUL_W - GEO_W) {1'b0}}, next_pl_reg};
      end
      OP_OROW: begin
        op_start  = next_img_reg;
        op_mcand  = next_systr_reg;
        op_mplier = next_oy_reg;
      end
      default: begin
        op_start  = next_orow_reg;
        op_mcand  = next_sxpix_reg;
        op_mplier = next_ox_reg;
      end
    endcase
  end

  // A chunk is walked tap-major when each of its pieces is whole lines and
  // the taps of neighbouring pixels lie less than 64 bytes apart. Otherwise
  // the row walk reads longer runs, because the taps of one pixel along the
  // kernel row follow each other in memory.
  wire next_tap = (TAP_MAJOR != 0) && (next_cbytes_reg == next_tbytes_reg) &&
      (next_tbytes_reg[4:0] == 5'd0) && (next_c0_reg[4:0] == 5'd0) &&
      (next_bytes_reg[4:0] == 5'd0) &&
      (next_sxpix_reg < {{(AXI_AW - CVB_W) {1'b0}}, next_tbytes_reg} + 40'd64);

  // Piece of the current step
  wire [POS_W-1:0] iy = iy0_reg + rdy_reg;
  wire [POS_W-1:0] ix = (tap_reg ? ix_cur_reg : ix0_reg) + sdx_reg;
  wire in_image = !iy[POS_W-1] && !ix[POS_W-1] && (iy < {{(POS_W - DIM_W) {1'b0}}, ih_reg}) &&
      (ix < {{(POS_W - DIM_W) {1'b0}}, iw_reg});
  wire read_piece = in_image && (c_reg < cbytes_reg);
  wire [CVB_W-1:0] piece_full = read_piece ? cbytes_reg - c_reg : tbytes_reg - c_reg;
  wire short = (piece_full < {{(CVB_W - LBYTES_W) {1'b0}}, left_reg});
  wire [LBYTES_W-1:0] piece_bytes = short ? piece_full[LBYTES_W-1:0] : left_reg;
  wire row_end = !short;
  wire cmd_end = row_end && (rows_left_reg == {{(LROWS_W - 1) {1'b0}}, 1'b1});
  wire tail_next = read_piece && (cbytes_reg != tbytes_reg);
  wire s_wrap = (s_reg + 1'b1 == ks_reg);

  // Tap-major run, pass and command ends. A run reaches the end of the
  // output row or of the tile, and its length is set in a bubble cycle.
  wire [DIM_W-1:0] row_rest = ow_reg - ox_reg;
  wire [7:0] run_rows = ({{(DIM_W - LROWS_W) {1'b0}}, rows_left_reg} < row_rest) ?
      rows_left_reg[7:0] : row_rest[7:0];
  wire pass_end = (pix_reg + 1'b1 == run_n_reg);
  wire run_end = pass_end && !short;
  wire tap_cmd_end = run_end && (rows_left_reg == {{(LROWS_W - 8) {1'b0}}, run_n_reg});
  wire [7:0] tap_row = row_reg + pix_reg;
  wire [6:0] kslice = bytes_reg[LBYTES_W-1:5] - left_reg[LBYTES_W-1:5];
  wire ox_wrap = (ox_reg + 1'b1 == ow_reg);
  wire oy_wrap = (oy_reg + 1'b1 == oh_reg);

  wire accept = (set_state_reg == SET_IDLE) && s_cmd_valid;
  assign s_cmd_ready = accept;

  wire stage_ready;
  wire merge_idle;

  wire walk_go = walk_reg && !walk_killed && stage_ready;
  wire walk_step = walk_go && !(tap_reg && run_setup_reg);
  wire run_setup = walk_reg && !walk_killed && tap_reg && run_setup_reg;

  // The walk takes the next command once the current one has ended
  wire launch = (set_state_reg == SET_READY) && !setup_killed && !walk_reg;

  // Piece merge
  wire [AXI_AW-1:0] piece_addr = (tap_reg ? pix_cur_reg : pixel_reg) + toff_reg +
      {{(AXI_AW - CVB_W) {1'b0}}, c_reg};

  tmx_dma_rd_cv_merge #(
      .LANES  (LANES),
      .SPM_KB (SPM_KB),
      .PIECE_W(PIECE_W)
  ) u_merge (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .stop_valid   (stop_valid),
      .stop_job     (stop_job),
      .oldest_job   (oldest_job),
      .s_valid      (walk_step),
      .s_ready      (stage_ready),
      .s_job        (job_reg),
      .s_addr       (piece_addr),
      .s_bytes      (piece_bytes),
      .s_zero       (!read_piece),
      .s_row        (tap_reg ? tap_row : row_reg),
      .s_rowend     (row_end),
      .s_last       (tap_reg ? tap_cmd_end : cmd_end),
      .s_half       (half_reg),
      .s_mode       (mode_reg),
      .s_tap        (tap_reg),
      .s_slice      (kslice),
      .m_piece_valid(m_piece_valid),
      .m_piece_ready(m_piece_ready),
      .m_piece_data (m_piece_data),
      .m_run_valid  (m_run_valid),
      .m_run_ready  (m_run_ready),
      .m_run_job    (m_run_job),
      .m_run_addr   (m_run_addr),
      .m_run_bytes  (m_run_bytes),
      .idle         (merge_idle)
  );

  assign idle = (set_state_reg == SET_IDLE) && !walk_reg && merge_idle;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      set_state_reg <= SET_IDLE;
      walk_reg      <= 1'b0;
      op_reg        <= OP_SXPIX;
      op_busy_reg   <= 1'b0;
      next_job_reg  <= {JOB_W{1'b0}};
      job_reg       <= {JOB_W{1'b0}};
      rows_left_reg <= {LROWS_W{1'b0}};
      tap_reg       <= 1'b0;
      run_setup_reg <= 1'b0;
    end else begin
      // Setup of the next command
      if (set_state_reg != SET_IDLE && setup_killed) begin
        set_state_reg <= SET_IDLE;
        op_busy_reg   <= 1'b0;
      end else begin
        case (set_state_reg)
          SET_IDLE: begin
            if (accept) begin
              set_state_reg <= SET_RUN;
              op_reg        <= OP_SXPIX;
              op_busy_reg   <= 1'b0;
              next_job_reg  <= s_cmd[L_JOB+:JOB_W];
            end
          end
          SET_RUN: begin
            if (!op_busy_reg) begin
              op_busy_reg <= 1'b1;
            end else if (op_done) begin
              op_busy_reg <= 1'b0;
              if (op_reg == OP_LAST) begin
                set_state_reg <= SET_READY;
              end else begin
                op_reg <= op_reg + 1'b1;
              end
            end
          end
          default: begin
            if (launch) begin
              set_state_reg <= SET_IDLE;
            end
          end
        endcase
      end

      // Walk
      if (launch) begin
        walk_reg      <= 1'b1;
        job_reg       <= next_job_reg;
        rows_left_reg <= next_rows_reg;
        tap_reg       <= next_tap;
        run_setup_reg <= 1'b1;
      end else if (walk_reg && walk_killed) begin
        walk_reg <= 1'b0;
      end else if (run_setup) begin
        run_setup_reg <= 1'b0;
      end else if (walk_step && tap_reg) begin
        if (tap_cmd_end) begin
          walk_reg <= 1'b0;
        end
        if (run_end) begin
          rows_left_reg <= rows_left_reg - {{(LROWS_W - 8) {1'b0}}, run_n_reg};
          run_setup_reg <= 1'b1;
        end
      end else if (walk_step) begin
        if (cmd_end) begin
          walk_reg <= 1'b0;
        end
        if (row_end) begin
          rows_left_reg <= rows_left_reg - 1'b1;
        end
      end

    end
  end

  // Next command fields
  always @(posedge clk) begin
    if (accept) begin
      next_half_reg     <= s_cmd[L_HALF];
      next_mode_reg     <= s_cmd_mode;
      next_rows_reg     <= s_cmd[L_ROWS+:LROWS_W];
      next_bytes_reg    <= s_cmd[L_BYTES+:LBYTES_W];
      next_base_reg     <= s_cmd[L_ADDR+:AXI_AW];
      next_stride_reg   <= s_cmd[L_STRIDE+:32];
      next_b0_reg       <= s_cmd[L_CV_B+:BATCH_W];
      next_oy_reg       <= s_cmd[L_CV_OY+:DIM_W];
      next_ox_reg       <= s_cmd[L_CV_OX+:DIM_W];
      next_r0_reg       <= s_cmd[L_CV_R+:GEO_W];
      next_s0_reg       <= s_cmd[L_CV_S+:GEO_W];
      next_c0_reg       <= s_cmd[L_CV_C0+:CVB_W];
      next_oh_reg       <= s_cmd[L_CV_OH+:DIM_W];
      next_ow_reg       <= s_cmd[L_CV_OW+:DIM_W];
      next_ih_reg       <= s_cmd[L_CV_IH+:DIM_W];
      next_iw_reg       <= s_cmd[L_CV_IW+:DIM_W];
      next_ks_reg       <= s_cmd[L_CV_KS+:GEO_W];
      next_sy_reg       <= s_cmd[L_CV_SY+:GEO_W];
      next_sx_reg       <= s_cmd[L_CV_SX+:GEO_W];
      next_dy_reg       <= s_cmd[L_CV_DY+:GEO_W];
      next_dx_reg       <= s_cmd[L_CV_DX+:GEO_W];
      next_pt_reg       <= s_cmd[L_CV_PT+:GEO_W];
      next_pl_reg       <= s_cmd[L_CV_PL+:GEO_W];
      next_pix_reg      <= s_cmd[L_CV_PIX+:CVB_W];
      next_cbytes_reg   <= s_cmd[L_CV_CBYTES+:CVB_W];
      next_tbytes_reg   <= s_cmd[L_CV_TBYTES+:CVB_W];
      next_img_step_reg <= s_cmd[L_CV_IMG+:AXI_AW];
    end
  end

  // Setup products. The start pixel's origin is the address of its
  // (iy, ix) = (oy*SY - PT, ox*SX - PL), which may lie outside the input, so
  // the origins wrap modulo 2^40 like the address.
  wire [AXI_AW-1:0] result = acc_reg;
  always @(posedge clk) begin
    if (set_state_reg == SET_RUN) begin
      if (!op_busy_reg) begin
        acc_reg    <= op_start;
        mcand_reg  <= op_mcand;
        mplier_reg <= op_mplier;
      end else if (!op_done) begin
        if (mplier_reg[0]) begin
          acc_reg <= acc_reg + mcand_reg;
        end
        mcand_reg  <= {mcand_reg[AXI_AW-2:0], 1'b0};
        mplier_reg <= {1'b0, mplier_reg[MUL_W-1:1]};
      end else begin
        case (op_reg)
          OP_SXPIX: next_sxpix_reg <= result;
          OP_DXPIX: next_dxpix_reg <= result;
          OP_SYSTR: next_systr_reg <= result;
          OP_DYSTR: next_dystr_reg <= result;
          OP_SOFF:  next_soff0_reg <= result;
          OP_ROFF:  next_roff0_reg <= result;
          OP_SDX:   next_sdx0_reg <= result[POS_W-1:0];
          OP_RDY:   next_rdy0_reg <= result[POS_W-1:0];
          OP_IY:    next_iy0_reg <= result[POS_W-1:0];
          OP_IX:    next_ix0_reg <= result[POS_W-1:0];
          OP_IMG:   next_img_reg <= result;
          OP_PT:    next_img_reg <= result;
          OP_PL:    next_img_reg <= result;
          OP_OROW:  next_orow_reg <= result;
          default:  next_pixel_reg <= result;
        endcase
      end
    end
  end

  // Walk: the launch copies the next command and its setup, then each step
  // moves to the next piece
  always @(posedge clk) begin
    if (launch) begin
      half_reg     <= next_half_reg;
      mode_reg     <= next_mode_reg;
      bytes_reg    <= next_bytes_reg;
      s0_reg       <= next_s0_reg;
      c0_reg       <= next_c0_reg;
      oh_reg       <= next_oh_reg;
      ow_reg       <= next_ow_reg;
      ih_reg       <= next_ih_reg;
      iw_reg       <= next_iw_reg;
      ks_reg       <= next_ks_reg;
      sy_reg       <= next_sy_reg;
      sx_reg       <= next_sx_reg;
      dy_reg       <= next_dy_reg;
      dx_reg       <= next_dx_reg;
      pt_reg       <= next_pt_reg;
      pl_reg       <= next_pl_reg;
      cbytes_reg   <= next_cbytes_reg;
      tbytes_reg   <= next_tbytes_reg;
      img_step_reg <= next_img_step_reg;
      sxpix_reg    <= next_sxpix_reg;
      dxpix_reg    <= next_dxpix_reg;
      systr_reg    <= next_systr_reg;
      dystr_reg    <= next_dystr_reg;
      soff0_reg    <= next_soff0_reg;
      roff0_reg    <= next_roff0_reg;
      sdx0_reg     <= next_sdx0_reg;
      rdy0_reg     <= next_rdy0_reg;
      iy0_reg      <= next_iy0_reg;
      ix0_reg      <= next_ix0_reg;
      img_reg      <= next_img_reg;
      orow_reg     <= next_orow_reg;
      pixel_reg    <= next_pixel_reg;
      oy_reg       <= next_oy_reg;
      ox_reg       <= next_ox_reg;
      row_reg      <= 8'd0;
      s_reg        <= next_s0_reg;
      rdy_reg      <= next_rdy0_reg;
      sdx_reg      <= next_sdx0_reg;
      roff_reg     <= next_roff0_reg;
      toff_reg     <= next_roff0_reg + next_soff0_reg;
      c_reg        <= next_c0_reg;
      left_reg     <= next_bytes_reg;
    end else if (run_setup) begin
      run_n_reg   <= run_rows;
      pix_reg     <= 8'd0;
      ix_cur_reg  <= ix0_reg;
      pix_cur_reg <= pixel_reg;
    end else if (walk_step) begin
      if (tap_reg && !pass_end) begin
        // Next pixel of the run
        pix_reg     <= pix_reg + 1'b1;
        ix_cur_reg  <= ix_cur_reg + {{(POS_W - GEO_W) {1'b0}}, sx_reg};
        pix_cur_reg <= pix_cur_reg + sxpix_reg;
      end else if (row_end) begin
        // Next output pixel or, tap-major, the next run, ox wrapping into oy
        // and oy into the image
        row_reg  <= row_reg + (tap_reg ? run_n_reg : 8'd1);
        s_reg    <= s0_reg;
        rdy_reg  <= rdy0_reg;
        sdx_reg  <= sdx0_reg;
        roff_reg <= roff0_reg;
        toff_reg <= roff0_reg + soff0_reg;
        c_reg    <= c0_reg;
        left_reg <= bytes_reg;
        if (!ox_wrap && !tap_reg) begin
          ox_reg    <= ox_reg + 1'b1;
          ix0_reg   <= ix0_reg + {{(POS_W - GEO_W) {1'b0}}, sx_reg};
          pixel_reg <= pixel_reg + sxpix_reg;
        end else begin
          ox_reg  <= {DIM_W{1'b0}};
          ix0_reg <= -{{(POS_W - GEO_W) {1'b0}}, pl_reg};
          if (!oy_wrap) begin
            oy_reg    <= oy_reg + 1'b1;
            iy0_reg   <= iy0_reg + {{(POS_W - GEO_W) {1'b0}}, sy_reg};
            orow_reg  <= orow_reg + systr_reg;
            pixel_reg <= orow_reg + systr_reg;
          end else begin
            oy_reg    <= {DIM_W{1'b0}};
            iy0_reg   <= -{{(POS_W - GEO_W) {1'b0}}, pt_reg};
            img_reg   <= img_reg + img_step_reg;
            orow_reg  <= img_reg + img_step_reg;
            pixel_reg <= img_reg + img_step_reg;
          end
        end
      end else begin
        pix_reg     <= 8'd0;
        ix_cur_reg  <= ix0_reg;
        pix_cur_reg <= pixel_reg;
        left_reg    <= left_reg - piece_bytes;
        if (tail_next) begin
          c_reg <= cbytes_reg;
        end else begin
          // Next tap, s wrapping into r
          c_reg <= {CVB_W{1'b0}};
          if (!s_wrap) begin
            s_reg    <= s_reg + 1'b1;
            sdx_reg  <= sdx_reg + {{(POS_W - GEO_W) {1'b0}}, dx_reg};
            toff_reg <= toff_reg + dxpix_reg;
          end else begin
            s_reg    <= {GEO_W{1'b0}};
            sdx_reg  <= {POS_W{1'b0}};
            rdy_reg  <= rdy_reg + {{(POS_W - GEO_W) {1'b0}}, dy_reg};
            roff_reg <= roff_reg + dystr_reg;
            toff_reg <= roff_reg + dystr_reg;
          end
        end
      end
    end
  end


endmodule
