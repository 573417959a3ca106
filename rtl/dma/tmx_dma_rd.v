// DMA read path. Load commands arrive in order on one queue and are routed to
// the A, B, parameter and scale streams, each with its own AXI ID, burst generator,
// beat queue and realigner, so one stream never waits behind another. Bursts
// from the streams and descriptor reads share one AR register, with one of
// the 16 outstanding reads always left for descriptors. Realigned A and B
// lines go to the scratchpad write ports, scale lines to the scale store, and
// parameter lines become column records or prior C lines for tmx_acc.
module tmx_dma_rd #(
    parameter integer LANES      = 8,
    parameter integer SPM_KB     = 128,
    parameter integer LINE_DEPTH = 8
) (
    clk,
    rst_n,
    flush,
    sleep,
    stop_valid,
    stop_job,
    oldest_job,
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
    m_err_valid,
    m_err_code,
    m_err_job,
    m_err_addr,
    quiet
);

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire sleep;

  input wire stop_valid;
  input wire [JOB_W-1:0] stop_job;
  input wire [JOB_W-1:0] oldest_job;

  // AXI read channels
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
  output reg m_dsc_valid;
  output reg [DESC_W-1:0] m_dsc_data;
  output reg [1:0] m_dsc_resp;

  // Load commands and reports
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

  // Read errors
  output reg m_err_valid;
  output reg [ERR_W-1:0] m_err_code;
  output reg [JOB_W-1:0] m_err_job;
  output reg [AXI_AW-1:0] m_err_addr;

  output wire quiet;

  localparam integer STREAMS = 4;
  localparam integer SA = 0;
  localparam integer SB = 1;
  localparam integer SP = 2;
  localparam integer SS = 3;
  // Parameter beat queue, reserved at issue. Prior C runs through it too, so
  // it holds two sub-tile rows of 32-bit C, enough for about 100 beats in
  // flight at the read latency.
  localparam integer C_ROW_BEATS = (LANES * BLK * 4) / AXI_SW;
  localparam integer P_BEATS = (2 * C_ROW_BEATS < 8) ? 8 : 2 * C_ROW_BEATS;
  localparam integer P_BURST = (P_BEATS < 16) ? P_BEATS : 16;
  localparam integer S_BEATS = 32;  // scale beat queue, reserved at issue
  // A and B beat queues. A fakeregfile_64x64 holds 64 words, so 64 beats
  // take no more macros than 16 and cover 64-byte beats at 32 bytes a cycle
  // over a 125-cycle round trip.
  localparam integer A_BEATS = 64;  // reserved at issue during im2col
  localparam integer B_BEATS = 64;  // reserved at issue for transposed loads and behind them

  // Line entry of data, row, slice, bytes, row end, last, job, half and mode
  localparam integer ENT_W = LINE_W + 8 + 7 + 6 + 1 + 1 + JOB_W + 1 + 3;
  localparam integer INFO_W = JOB_W + AXI_AW;
  localparam integer TR_W = 23;

  // Command intake
  reg ld_valid_reg;
  reg [LCMD_W-1:0] ld_cmd_reg;

  wire [JOB_W-1:0] ld_job = ld_cmd_reg[L_JOB+:JOB_W];
  wire [LK_W-1:0] ld_kind = ld_cmd_reg[L_KIND+:LK_W];
  wire [31:0] ld_stride = ld_cmd_reg[L_STRIDE+:32];
  wire [LFLAGS_W-1:0] ld_flags = ld_cmd_reg[L_FLAGS+:LFLAGS_W];
  wire ld_scale = (ld_kind == LD_SCALE_A) || (ld_kind == LD_SCALE_B);
  wire ld_index = (ld_kind == LD_INDEX);
  wire ld_prior = (ld_kind == LD_PRIOR);

  // A transposed B load reads whole row segments of the tile and goes out
  // as one command per half of K past 256 K rows. A transposed B-scale load
  // takes the same way as an 8-bit tile of K block rows, and its lines go on
  // to the scale writer.
  wire ld_trans = (ld_kind == LD_B) && ld_flags[LF_TRANS];
  wire ld_sc_trans = (ld_kind == LD_SCALE_B) && ld_flags[LF_TRANS];
  wire ld_xpose = ld_trans || ld_sc_trans;

  // Index tiles of sparse B take the scale stream and its writer like a
  // plain scale load, with their own mode bit
  wire ld_sstream = (ld_scale && !ld_sc_trans) || ld_index;
  wire ld_tag = ld_scale || ld_index;

  reg tr_khalf_reg;
  wire tr_two_halves = (ld_cmd_reg[L_ROWS+:LROWS_W] > 10'd256);
  wire tr_last = tr_khalf_reg || !tr_two_halves;
  wire [LROWS_W-1:0] tr_rows = tr_khalf_reg ? ld_cmd_reg[L_ROWS+:LROWS_W] - 10'd256 :
      (tr_two_halves ? 10'd256 : ld_cmd_reg[L_ROWS+:LROWS_W]);
  wire [AXI_AW-1:0] tr_addr = ld_cmd_reg[L_ADDR+:AXI_AW] +
      (tr_khalf_reg ? {ld_cmd_reg[L_STRIDE+:32], 8'd0} : {AXI_AW{1'b0}});

  // A plain load with planes goes out as one part per plane
  reg [AXI_AW-1:0] part_addr_reg;
  reg [7:0] part_row_reg;
  reg [LROWS_W-1:0] part_rows_reg;  // rows left, this part included

  wire [LROWS_W-1:0] pl_rows = ld_cmd_reg[L_PL_ROWS+:LROWS_W];
  wire ld_plane = !ld_flags[LF_CONV] && !ld_flags[LF_TRANS] && (pl_rows != {LROWS_W{1'b0}});
  wire plane_last = (part_rows_reg <= pl_rows);
  wire part_last = !ld_plane || plane_last;
  wire [LROWS_W-1:0] part_rows = (ld_plane && !plane_last) ? pl_rows : part_rows_reg;

  wire [AXI_AW-1:0] ld_addr = ld_trans ? tr_addr : part_addr_reg;
  wire [LROWS_W-1:0] ld_rows = ld_trans ? tr_rows : part_rows;
  wire [LBYTES_W-1:0] ld_bytes = ld_cmd_reg[L_BYTES+:LBYTES_W];

  wire [JOB_W-1:0] stop_age = stop_job - oldest_job;
  wire [JOB_W-1:0] ld_age = ld_job - oldest_job;
  wire ld_killed = stop_valid && (ld_age >= stop_age);

  // Read mode. Rows at most 64 bytes apart are read as one span when the
  // span yields at most two lines per beat. Otherwise each row is read alone.
  // Scale and index rows may be closer than a line, because the scale
  // stream reserves its beats at issue and can take them at any pace.
  wire ld_empty = (ld_rows == {LROWS_W{1'b0}}) || (ld_bytes == {LBYTES_W{1'b0}});
  wire [7:0] rows_m1 = ld_rows[7:0] - 8'd1;
  wire [6:0] lines_m1 = ld_bytes[LBYTES_W-1:5] - {6'd0, ld_bytes[4:0] == 5'd0};
  wire [5:0] tail = (ld_bytes[4:0] == 5'd0) ? 6'd32 : {1'b0, ld_bytes[4:0]};
  wire [32:0] gap_limit = {21'd0, ld_bytes} + 33'd64;
  wire [32:0] row_lines = {21'd0, lines_m1 + 1'b1, 5'd0};
  // Transposed rows of several lines are spanned only across gaps that the
  // first 32 bytes of a row would also span, as the load model allows
  wire tr_span = !ld_trans || (lines_m1 == 7'd0) || (ld_stride == {20'd0, ld_bytes}) ||
      (ld_stride <= 32'd96);
  wire span = (rows_m1 == 8'd0) ||
      ((ld_stride >= {20'd0, ld_bytes}) && ({1'b0, ld_stride} <= gap_limit) &&
       (ld_sstream || ({1'b0, ld_stride} >= row_lines)) && tr_span);
  wire [20:0] span_rows = {13'd0, rows_m1} * {8'd0, ld_stride[12:0]};
  wire [20:0] span_len = {15'd0, ld_addr[5:0]} + span_rows + {9'd0, ld_bytes};
  wire [15:0] span_beats = {1'b0, span_len[20:6]} + {15'd0, span_len[5:0] != 6'd0};

  wire [2:0] ld_mode = ld_index ? 3'b110 : (ld_scale && !ld_sc_trans) ?
      {1'b0, ld_kind == LD_SCALE_B, ld_flags[LF_PAIR]} :
      {1'b0, ld_prior && ld_flags[LF_C16], ld_prior || ld_xpose};

  wire ld_nibble = ((ld_kind == LD_A) || (ld_kind == LD_B)) && ld_flags[LF_NIBBLE];
  wire ld_conv = ((ld_kind == LD_A) || (ld_kind == LD_SCALE_A)) && ld_flags[LF_CONV];

  // A transposed load of another element width or column count waits for
  // the transposer to empty, because the transposer would hold its lines,
  // and the read data channel with them, until then. So does every B-scale
  // tile, whose lines leave at the scale writer's pace.
  wire tr_busy;
  wire tr_desc_valid;
  reg [10:0] tr_shape_reg;
  wire [1:0] tr_width = ld_sc_trans ? 2'd1 : ld_cmd_reg[L_CV_PIX+:2];
  wire [7:0] tr_columns = ld_sc_trans ? ld_cmd_reg[L_BYTES+:8] : ld_cmd_reg[L_CV_CBYTES+:8];
  wire [10:0] tr_shape = {ld_sc_trans, tr_width, tr_columns};
  wire tr_shape_hold = ((tr_shape != tr_shape_reg) || ld_sc_trans) && (tr_busy || tr_desc_valid);

  // Routing by kind. Unknown kinds and empty commands are dropped.
  wire [STREAMS-1:0] route_room;
  wire [STREAMS-1:0] conv_room;
  wire [STREAMS-1:0] route_to;
  assign route_to[SA] = (ld_kind == LD_A);
  assign route_to[SB] = (ld_kind == LD_B) || ld_sc_trans;
  assign route_to[SP] = (ld_kind == LD_PARAM) || ld_prior;
  assign route_to[SS] = ld_sstream;
  wire route_drop = ld_killed || ld_empty || (route_to == {STREAMS{1'b0}});
  wire tr_room;
  wire scale_tag_room;
  reg scale_tag_sent_reg;
  wire route_go = |(route_to & (ld_conv ? conv_room : route_room)) &&
      (!ld_xpose || (tr_room && !tr_shape_hold)) &&
      (!ld_tag || scale_tag_sent_reg || scale_tag_room);
  wire ld_take = ld_valid_reg && (route_drop || (route_go && (!ld_xpose || tr_last) && part_last));
  wire part_next = ld_valid_reg && !route_drop && route_go && !part_last;
  wire [STREAMS-1:0] route_push = (ld_valid_reg && !route_drop && !ld_conv && route_go) ?
      route_to : {STREAMS{1'b0}};
  wire tr_push = ld_valid_reg && !route_drop && ld_xpose && route_go;

  // The scale tag goes with a load's first part, because the scale writer
  // takes no line of the load before it
  wire scale_tag_push = ld_valid_reg && !route_drop && ld_tag && route_go && !scale_tag_sent_reg;
  always @(posedge clk) begin
    if (!rst_n || flush || ld_take) begin
      scale_tag_sent_reg <= 1'b0;
    end else if (scale_tag_push) begin
      scale_tag_sent_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || ld_take) begin
      tr_khalf_reg <= 1'b0;
    end else if (tr_push) begin
      tr_khalf_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      tr_shape_reg <= 11'd0;
    end else if (tr_push) begin
      tr_shape_reg <= tr_shape;
    end
  end

  wire [STREAMS-1:0] conv_push = (ld_valid_reg && !route_drop && ld_conv && route_go) ? route_to :
      {STREAMS{1'b0}};

  assign s_ld_ready = rst_n && !flush && (!ld_valid_reg || ld_take);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ld_valid_reg <= 1'b0;
    end else if (s_ld_ready) begin
      ld_valid_reg <= s_ld_valid;
    end
  end

  always @(posedge clk) begin
    if (s_ld_ready && s_ld_valid) begin
      ld_cmd_reg <= s_ld_cmd;
    end
  end

  // Part walk, loaded with each command
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      part_addr_reg <= {AXI_AW{1'b0}};
      part_row_reg  <= 8'd0;
      part_rows_reg <= {LROWS_W{1'b0}};
    end else if (s_ld_ready && s_ld_valid) begin
      part_addr_reg <= s_ld_cmd[L_ADDR+:AXI_AW];
      part_row_reg  <= 8'd0;
      part_rows_reg <= s_ld_cmd[L_ROWS+:LROWS_W];
    end else if (part_next) begin
      part_addr_reg <= part_addr_reg + ld_cmd_reg[L_PL_STRIDE+:AXI_AW];
      part_row_reg  <= part_row_reg + pl_rows[7:0];
      part_rows_reg <= part_rows_reg - pl_rows;
    end
  end

  // Stream wiring
  wire [STREAMS-1:0] burst_valid;
  wire [STREAMS-1:0] burst_grant;
  wire [STREAMS*AXI_AW-1:0] burst_addr;
  wire [STREAMS*4-1:0] burst_len;
  wire [STREAMS*5-1:0] info_count;
  wire [STREAMS*9-1:0] inflight;
  wire [4:0] credit[0:STREAMS-1];
  wire [STREAMS-1:0] beat_push;
  wire [STREAMS-1:0] beat_room;
  wire [STREAMS-1:0] beat_pop;
  wire [STREAMS-1:0] info_pop;
  wire [STREAMS-1:0] info_room;
  wire [STREAMS-1:0] info_valid;
  wire [INFO_W-1:0] info_head[0:STREAMS-1];
  wire [1:0] line_valid[0:STREAMS-1];
  wire [2*ENT_W-1:0] line_data[0:STREAMS-1];
  wire [1:0] line_pop[0:STREAMS-1];

  // Parameter and scale beats are reserved when their burst is issued
  // A beats are reserved too while the A stream runs an im2col walk,
  // because the packer may take them slower than they arrive
  wire [STREAMS-1:0] conv_mode;
  localparam integer A_RES_W = $clog2(A_BEATS) + 2;
  reg [A_RES_W-1:0] a_reserved_reg;
  reg [7:0] p_reserved_reg;
  reg [5:0] s_reserved_reg;
  wire [4:0] a_grant_beats = (burst_grant[SA] && conv_mode[SA]) ? {1'b0, burst_len[SA*4+:4]} + 5'd1 :
      5'd0;
  wire [4:0] p_grant_beats = burst_grant[SP] ? {1'b0, burst_len[SP*4+:4]} + 5'd1 : 5'd0;
  wire [4:0] s_grant_beats = burst_grant[SS] ? {1'b0, burst_len[SS*4+:4]} + 5'd1 : 5'd0;
  wire [A_RES_W-1:0] a_room = A_BEATS[A_RES_W-1:0] - a_reserved_reg;
  assign credit[SA] = (!conv_mode[SA] || (a_room >= 16)) ? 5'd16 : a_room[4:0];
  // B beats are reserved while a transposed load is issued or the
  // transposer drains, because the transposer takes one line (half a beat)
  // a cycle and plain B lines wait behind it. The reservation counts every
  // B beat in flight or queued.
  reg b_trans_reg;
  localparam integer B_CNT_W = $clog2(B_BEATS) + 1;
  wire [B_CNT_W-1:0] b_queued;
  wire b_cmd_take;
  wire b_cmd_trans;
  wire b_cmd_half;
  wire a_cmd_take;
  wire a_cmd_half;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      b_trans_reg <= 1'b0;
    end else if (b_cmd_take) begin
      b_trans_reg <= b_cmd_trans;
    end
  end
  wire unused_inflight = ^{inflight[SS*9+:9], inflight[SP*9+:9], inflight[SA*9+:9]};
  wire [9:0] b_held = {1'b0, inflight[SB*9+:9]} + {{(10 - B_CNT_W) {1'b0}}, b_queued};
  wire [9:0] b_room = (b_held >= B_BEATS[9:0]) ? 10'd0 : B_BEATS[9:0] - b_held;
  assign credit[SB] = ((!b_trans_reg && !(tr_busy || tr_desc_valid)) || (b_room >= 10'd16)) ?
      5'd16 : b_room[4:0];
  wire [7:0] p_room = P_BEATS[7:0] - p_reserved_reg;
  assign credit[SP] = (p_room > 8'd16) ? 5'd16 : p_room[4:0];
  wire [5:0] s_room = S_BEATS[5:0] - s_reserved_reg;
  assign credit[SS] = s_room[5] ? 5'd16 : s_room[4:0];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      a_reserved_reg <= {A_RES_W{1'b0}};
      p_reserved_reg <= 8'd0;
      s_reserved_reg <= 6'd0;
    end else begin
      a_reserved_reg <= a_reserved_reg + {{(A_RES_W - 5) {1'b0}}, a_grant_beats} -
          {{(A_RES_W - 1) {1'b0}}, beat_pop[SA] && conv_mode[SA]};
      p_reserved_reg <= p_reserved_reg + {3'd0, p_grant_beats} - {7'd0, beat_pop[SP]};
      s_reserved_reg <= s_reserved_reg + {1'b0, s_grant_beats} - {5'd0, beat_pop[SS]};
    end
  end

  genvar s;
  generate
    for (s = 0; s < STREAMS; s = s + 1) begin : g_stream
      localparam integer BEAT_DEPTH = (s == SP) ? P_BEATS : ((s == SS) ? S_BEATS :
          ((s == SA) ? A_BEATS : B_BEATS));
      localparam integer QUEUE_DEPTH = (BEAT_DEPTH < 16) ? 16 : BEAT_DEPTH;

      wire [$clog2(QUEUE_DEPTH):0] beat_count;
      wire cmd_take;
      wire cmd_take_half;
      wire cmd_take_trans;

      // Parameter and scale lines leave one a cycle, so one cutter is
      // enough. The parameter stream also takes two line entries, and the
      // scale stream four because its im2col gather can push two lines.
      // Scale taps are never whole lines, and the scale writer takes its
      // rows in order, so only the A stream walks tap-major.
      tmx_dma_rd_stream #(
          .LANES      (LANES),
          .SPM_KB     (SPM_KB),
          .ENT_W      (ENT_W),
          .BEAT_DEPTH (BEAT_DEPTH),
          .MAX_BEATS  ((s == SP) ? P_BURST : 16),
          .CONV       (((s == SA) || (s == SS)) ? 1 : 0),
          .TAP_MAJOR  ((s == SA) ? 1 : 0),
          .PAIRS      (((s == SP) || (s == SS)) ? 1 : 2),
          .LINE_DEPTH ((s == SP) ? 2 : ((s == SS) ? 4 : LINE_DEPTH)),
          .LINE_PUSHES((s == SP) ? 1 : 2),
          .LINE_POPS  (((s == SP) || (s == SS)) ? 1 : 2)
      ) u_stream (
          .clk           (clk),
          .rst_n         (rst_n),
          .flush         (flush),
          .sleep         (sleep),
          .stop_valid    (stop_valid),
          .stop_job      (stop_job),
          .oldest_job    (oldest_job),
          .s_cmd_valid   (route_push[s]),
          .s_cmd_ready   (route_room[s]),
          .s_cmd_job     (ld_job),
          .s_cmd_half    (ld_cmd_reg[L_HALF]),
          .s_cmd_addr    (ld_addr),
          .s_cmd_span    (span),
          .s_cmd_rows_m1 (rows_m1),
          .s_cmd_lines_m1(lines_m1),
          .s_cmd_tail    (tail),
          .s_cmd_bytes   (ld_bytes),
          .s_cmd_stride  (ld_stride),
          .s_cmd_beats   (span_beats),
          .s_cmd_mode    (ld_mode),
          .s_cmd_nibble  (ld_nibble),
          .s_cmd_row0    (part_row_reg),
          .s_cmd_final   (part_last),
          .s_conv_valid  (conv_push[s]),
          .s_conv_ready  (conv_room[s]),
          .s_conv_cmd    (ld_cmd_reg),
          .s_conv_mode   (ld_mode[1:0]),
          .conv_mode     (conv_mode[s]),
          .cmd_take      (cmd_take),
          .cmd_take_half (cmd_take_half),
          .cmd_take_trans(cmd_take_trans),
          .credit        (credit[s]),
          .m_burst_valid (burst_valid[s]),
          .m_burst_ready (burst_grant[s]),
          .m_burst_addr  (burst_addr[s*AXI_AW+:AXI_AW]),
          .m_burst_len   (burst_len[s*4+:4]),
          .m_info_room   (info_room[s]),
          .m_info_count  (info_count[s*5+:5]),
          .m_info_valid  (info_valid[s]),
          .m_info_head   (info_head[s]),
          .s_info_pop    (info_pop[s]),
          .s_beat_valid  (beat_push[s]),
          .s_beat_ready  (beat_room[s]),
          .s_beat_data   (m_axi_rdata),
          .beat_pop      (beat_pop[s]),
          .beat_count    (beat_count),
          .m_line_valid  (line_valid[s]),
          .m_line_data   (line_data[s]),
          .s_line_pop    (line_pop[s])
      );

      if (s == SA) begin : g_a_take
        assign a_cmd_take = cmd_take;
        assign a_cmd_half = cmd_take_half;
        wire unused_take = ^{beat_count, cmd_take_trans};
      end else if (s == SB) begin : g_b_take
        assign b_queued    = beat_count;
        assign b_cmd_take  = cmd_take;
        assign b_cmd_trans = cmd_take_trans;
        assign b_cmd_half  = cmd_take_half;
      end else begin : g_no_take
        wire unused_take = ^{beat_count, cmd_take, cmd_take_half, cmd_take_trans};
      end
    end
  endgenerate

  wire r_done = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  tmx_dma_rd_arb #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .s_dsc_valid  (s_dsc_valid),
      .s_dsc_ready  (s_dsc_ready),
      .s_dsc_addr   (s_dsc_addr),
      .s_burst_valid(burst_valid),
      .s_burst_ready(burst_grant),
      .s_burst_addr (burst_addr),
      .s_burst_len  (burst_len),
      .info_room    (info_room),
      .info_count   (info_count),
      .a_cmd_take   (a_cmd_take),
      .a_cmd_half   (a_cmd_half),
      .b_cmd_take   (b_cmd_take),
      .b_cmd_half   (b_cmd_half),
      .beat_push    (beat_push),
      .inflight     (inflight),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .r_done       (r_done),
      .quiet        (quiet)
  );

  // Read data. Only a full A or B queue, after refused scratchpad ports,
  // holds a beat back. Parameter and scale beats have room reserved.
  wire [STREAMS-1:0] r_stream;
  assign r_stream[SA] = (m_axi_rid == AXI_ID_A);
  assign r_stream[SB] = (m_axi_rid == AXI_ID_B);
  assign r_stream[SP] = (m_axi_rid == AXI_ID_PARAM);
  assign r_stream[SS] = (m_axi_rid == AXI_ID_SCALE);
  wire r_cmd = (m_axi_rid == AXI_ID_CMD);

  assign m_axi_rready = rst_n && !(|(r_stream & ~beat_room));
  assign beat_push = (m_axi_rvalid && m_axi_rready) ? r_stream : {STREAMS{1'b0}};
  assign info_pop = r_done ? r_stream : {STREAMS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      m_dsc_valid <= 1'b0;
      m_dsc_resp  <= 2'b00;
    end else begin
      m_dsc_valid <= m_axi_rvalid && m_axi_rready && r_cmd;
      m_dsc_resp  <= m_axi_rresp;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid && r_cmd) begin
      m_dsc_data <= m_axi_rdata;
    end
  end

  // Error responses on the streams, with the job and address of the burst
  reg [INFO_W-1:0] err_info;
  always @* begin
    if (r_stream[SA]) err_info = info_head[SA];
    else if (r_stream[SB]) err_info = info_head[SB];
    else if (r_stream[SP]) err_info = info_head[SP];
    else err_info = info_head[SS];
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      m_err_valid <= 1'b0;
      m_err_code  <= ERR_NONE;
      m_err_job   <= {JOB_W{1'b0}};
      m_err_addr  <= {AXI_AW{1'b0}};
    end else begin
      m_err_valid <= m_axi_rvalid && m_axi_rready && (|(r_stream & info_valid)) && m_axi_rresp[1];
      m_err_code  <= m_axi_rresp[0] ? ERR_RD_DECERR : ERR_RD_SLVERR;
      m_err_job   <= err_info[AXI_AW+:JOB_W];
      m_err_addr  <= err_info[AXI_AW-1:0];
    end
  end

  // Transposed loads, then every line consumer
  wire [TR_W-1:0] tr_desc = {
    ld_flags[LF_PAIR], ld_sc_trans, tr_last, tr_width, tr_khalf_reg, tr_rows[8:0], tr_columns
  };

  tmx_dma_rd_out #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .ENT_W (ENT_W),
      .TR_W  (TR_W)
  ) u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .stop_valid      (stop_valid),
      .stop_job        (stop_job),
      .oldest_job      (oldest_job),
      .s_tr_valid      (tr_push),
      .s_tr_ready      (tr_room),
      .s_tr_desc       (tr_desc),
      .tr_desc_valid   (tr_desc_valid),
      .tr_busy         (tr_busy),
      .s_tag_valid     (scale_tag_push),
      .s_tag_ready     (scale_tag_room),
      .s_tag_trans     (ld_sc_trans),
      .a_line_valid    (line_valid[SA]),
      .a_line_data     (line_data[SA]),
      .a_line_pop      (line_pop[SA]),
      .b_line_valid    (line_valid[SB]),
      .b_line_data     (line_data[SB]),
      .b_line_pop      (line_pop[SB]),
      .p_line_valid    (line_valid[SP]),
      .p_line_data     (line_data[SP]),
      .p_line_pop      (line_pop[SP]),
      .sc_line_valid   (line_valid[SS]),
      .sc_line_data    (line_data[SS]),
      .sc_line_pop     (line_pop[SS]),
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
      .m_prm_data      (m_prm_data)
  );

endmodule
