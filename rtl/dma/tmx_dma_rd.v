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
  localparam integer MAX_OUTSTANDING = 16;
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
  localparam [4:0] B_FIRST = 5'd6;  // read slots B may take ahead of A
  localparam [4:0] B_FIRST_SAME = 5'd12;  // the same, while A loads the same half

  // Routed command fields
  localparam integer X_JOB = 0;
  localparam integer X_HALF = X_JOB + JOB_W;
  localparam integer X_ADDR = X_HALF + 1;
  localparam integer X_SPAN = X_ADDR + AXI_AW;
  localparam integer X_ROWS = X_SPAN + 1;  // rows - 1
  localparam integer X_LINES = X_ROWS + 8;  // lines per row - 1
  localparam integer X_TAIL = X_LINES + 7;  // bytes in the last line of a row
  localparam integer X_BYTES = X_TAIL + 6;
  localparam integer X_STRIDE = X_BYTES + LBYTES_W;
  localparam integer X_BEATS = X_STRIDE + 32;  // beats of a span
  localparam integer X_MODE = X_BEATS + 16;  // scale pair, operand and transpose, or prior C and c16
  localparam integer X_NIBBLE = X_MODE + 3;  // zero the high nibble of each row's last byte
  localparam integer X_ROW0 = X_NIBBLE + 1;  // number of the first row
  localparam integer X_FINAL = X_ROW0 + 8;  // last part of its load command
  localparam integer XCMD_W = X_FINAL + 1;

  // im2col pieces and runs
  localparam integer PIECE_W = LBYTES_W + 6 + 1 + 8 + 1 + 1 + 2 + 1 + JOB_W + 7 + 2;
  localparam integer RUN_BYTES = 0;
  localparam integer RUN_ADDR = RUN_BYTES + LBYTES_W;
  localparam integer RUN_JOB = RUN_ADDR + AXI_AW;
  localparam integer RUN_W = RUN_JOB + JOB_W;

  // Line entry of data, row, slice, bytes, row end, last, job, half and mode
  localparam integer ENT_W = LINE_W + 8 + 7 + 6 + 1 + 1 + JOB_W + 1 + 3;
  localparam integer INFO_W = JOB_W + AXI_AW;

  // Command intake
  reg ld_valid_reg;
  reg [LCMD_W-1:0] ld_cmd_reg;

  wire [JOB_W-1:0] ld_job = ld_cmd_reg[L_JOB+:JOB_W];
  wire [LK_W-1:0] ld_kind = ld_cmd_reg[L_KIND+:LK_W];
  wire [31:0] ld_stride = ld_cmd_reg[L_STRIDE+:32];
  wire [LFLAGS_W-1:0] ld_flags = ld_cmd_reg[L_FLAGS+:LFLAGS_W];
  wire ld_scale = (ld_kind == LD_SCALE_A) || (ld_kind == LD_SCALE_B);
  wire ld_prior = (ld_kind == LD_PRIOR);

  // A transposed B load reads whole row segments of the tile and goes out
  // as one command per half of K past 256 K rows. A transposed B-scale load
  // takes the same way as an 8-bit tile of K block rows, and its lines go on
  // to the scale writer.
  wire ld_trans = (ld_kind == LD_B) && ld_flags[LF_TRANS];
  wire ld_sc_trans = (ld_kind == LD_SCALE_B) && ld_flags[LF_TRANS];
  wire ld_xpose = ld_trans || ld_sc_trans;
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
  // Scale rows may be closer than a line, because the scale stream reserves
  // its beats at issue and can take them at any pace.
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
       ((ld_scale && !ld_sc_trans) || ({1'b0, ld_stride} >= row_lines)) && tr_span);
  wire [20:0] span_rows = {13'd0, rows_m1} * {8'd0, ld_stride[12:0]};
  wire [20:0] span_len = {15'd0, ld_addr[5:0]} + span_rows + {9'd0, ld_bytes};
  wire [15:0] span_beats = {1'b0, span_len[20:6]} + {15'd0, span_len[5:0] != 6'd0};

  wire [2:0] ld_mode = (ld_scale && !ld_sc_trans) ?
      {1'b0, ld_kind == LD_SCALE_B, ld_flags[LF_PAIR]} :
      {1'b0, ld_prior && ld_flags[LF_C16], ld_prior || ld_xpose};

  wire ld_nibble = ((ld_kind == LD_A) || (ld_kind == LD_B)) && ld_flags[LF_NIBBLE];
  wire ld_conv = ((ld_kind == LD_A) || (ld_kind == LD_SCALE_A)) && ld_flags[LF_CONV];

  wire [XCMD_W-1:0] ld_ext = {
    part_last,
    part_row_reg,
    ld_nibble,
    ld_mode,
    span_beats,
    ld_stride,
    ld_bytes,
    tail,
    lines_m1,
    rows_m1,
    span,
    ld_addr,
    ld_cmd_reg[L_HALF],
    ld_job
  };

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
  assign route_to[SS] = ld_scale && !ld_sc_trans;
  wire route_drop = ld_killed || ld_empty || (route_to == {STREAMS{1'b0}});
  wire tr_room;
  wire scale_tag_room;
  reg scale_tag_sent_reg;
  wire route_go = |(route_to & (ld_conv ? conv_room : route_room)) &&
      (!ld_xpose || (tr_room && !tr_shape_hold)) &&
      (!ld_scale || scale_tag_sent_reg || scale_tag_room);
  wire ld_take = ld_valid_reg && (route_drop || (route_go && (!ld_xpose || tr_last) && part_last));
  wire part_next = ld_valid_reg && !route_drop && route_go && !part_last;
  wire [STREAMS-1:0] route_push = (ld_valid_reg && !route_drop && !ld_conv && route_go) ?
      route_to : {STREAMS{1'b0}};
  wire tr_push = ld_valid_reg && !route_drop && ld_xpose && route_go;

  // The scale tag goes with a load's first part, because the scale writer
  // takes no line of the load before it
  wire scale_tag_push = ld_valid_reg && !route_drop && ld_scale && route_go && !scale_tag_sent_reg;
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
  wire [AXI_AW-1:0] burst_addr[0:STREAMS-1];
  wire [3:0] burst_len[0:STREAMS-1];
  wire [JOB_W-1:0] burst_job[0:STREAMS-1];
  wire [4:0] info_count[0:STREAMS-1];
  reg [8:0] inflight_reg[0:STREAMS-1];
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
  wire [3:0] stream_id[0:STREAMS-1];

  assign stream_id[SA] = AXI_ID_A;
  assign stream_id[SB] = AXI_ID_B;
  assign stream_id[SP] = AXI_ID_PARAM;
  assign stream_id[SS] = AXI_ID_SCALE;

  // Parameter and scale beats are reserved when their burst is issued
  // A beats are reserved too while the A stream runs an im2col walk,
  // because the packer may take them slower than they arrive
  wire [STREAMS-1:0] conv_mode;
  localparam integer A_RES_W = $clog2(A_BEATS) + 2;
  reg [A_RES_W-1:0] a_reserved_reg;
  reg [7:0] p_reserved_reg;
  reg [5:0] s_reserved_reg;
  wire [4:0] a_grant_beats = (burst_grant[SA] && conv_mode[SA]) ? {1'b0, burst_len[SA]} + 5'd1 :
      5'd0;
  wire [4:0] p_grant_beats = burst_grant[SP] ? {1'b0, burst_len[SP]} + 5'd1 : 5'd0;
  wire [4:0] s_grant_beats = burst_grant[SS] ? {1'b0, burst_len[SS]} + 5'd1 : 5'd0;
  wire [A_RES_W-1:0] a_room = A_BEATS[A_RES_W-1:0] - a_reserved_reg;
  assign credit[SA] = (!conv_mode[SA] || (a_room >= 16)) ? 5'd16 : a_room[4:0];
  // B beats are reserved while a transposed load is issued or the
  // transposer drains, because the transposer takes one line (half a beat)
  // a cycle and plain B lines wait behind it. The reservation counts every B beat in
  // flight or queued.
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
  wire [9:0] b_held = {1'b0, inflight_reg[SB]} + {{(10 - B_CNT_W) {1'b0}}, b_queued};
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
      localparam integer CONV = ((s == SA) || (s == SS)) ? 1 : 0;
      localparam integer INFO_DEPTH = (s == SP) ? P_BURST : 16;
      localparam integer MAX_BEATS = (s == SP) ? P_BURST : 16;
      localparam integer QUEUE_DEPTH = (BEAT_DEPTH < 16) ? 16 : BEAT_DEPTH;

      wire                        cmd_valid;
      wire                        cmd_ready;
      wire [          XCMD_W-1:0] cmd_data;
      wire                        start_valid;
      wire                        start_ready;
      wire                        beat_valid;
      wire [          AXI_DW-1:0] beat_data;
      wire [                 1:0] cut_valid;
      wire [        2*LINE_W-1:0] cut_data;
      wire [                15:0] cut_row;
      wire [                13:0] cut_slice;
      wire [                11:0] cut_bytes;
      wire [                 1:0] cut_rowend;
      wire [                 1:0] cut_last;
      wire [           JOB_W-1:0] cut_job;
      wire                        cut_half;
      wire [                 2:0] cut_mode;
      wire                        line_room;
      wire                        cmd_room;
      wire                        agen_valid;
      wire                        agen_ready;
      wire [           JOB_W-1:0] agen_job;
      wire [          AXI_AW-1:0] agen_addr;
      wire                        agen_span;
      wire [                 7:0] agen_rows_m1;
      wire [        LBYTES_W-1:0] agen_bytes;
      wire [                31:0] agen_stride;
      wire [                15:0] agen_beats;
      wire                        agen_idle;
      wire                        align_idle;
      wire                        align_beat_ready;
      wire [                 1:0] align_valid;
      wire [        2*LINE_W-1:0] align_data;
      wire [                15:0] align_row;
      wire [                13:0] align_slice;
      wire [                11:0] align_bytes;
      wire [                 1:0] align_rowend;
      wire [                 1:0] align_last;
      wire [           JOB_W-1:0] align_job;
      wire                        align_half;
      wire [                 2:0] align_mode;
      wire [                 1:0] cmd_count_unused;
      wire [$clog2(INFO_DEPTH):0] info_fill;
      wire [$clog2(QUEUE_DEPTH):0] beat_count;

      tmx_fifo #(
          .WIDTH(XCMD_W),
          .DEPTH(2)
      ) u_cmd_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .flush  (flush),
          .s_valid(route_push[s]),
          .s_ready(cmd_room),
          .s_data (ld_ext),
          .m_valid(cmd_valid),
          .m_ready(cmd_ready),
          .m_data (cmd_data),
          .count  (cmd_count_unused)
      );

      assign info_count[s] = {{(4 - $clog2(INFO_DEPTH)) {1'b0}}, info_fill};

      tmx_dma_rd_agen #(
          .LANES    (LANES),
          .SPM_KB   (SPM_KB),
          .MAX_BEATS(MAX_BEATS)
      ) u_agen (
          .clk          (clk),
          .rst_n        (rst_n),
          .flush        (flush),
          .stop_valid   (stop_valid),
          .stop_job     (stop_job),
          .oldest_job   (oldest_job),
          .s_cmd_valid  (agen_valid),
          .s_cmd_ready  (agen_ready),
          .s_cmd_job    (agen_job),
          .s_cmd_addr   (agen_addr),
          .s_cmd_span   (agen_span),
          .s_cmd_rows_m1(agen_rows_m1),
          .s_cmd_bytes  (agen_bytes),
          .s_cmd_stride (agen_stride),
          .s_cmd_beats  (agen_beats),
          .m_start_valid(start_valid),
          .m_start_ready(start_ready || conv_mode[s]),
          .credit       (credit[s]),
          .m_burst_valid(burst_valid[s]),
          .m_burst_ready(burst_grant[s]),
          .m_burst_addr (burst_addr[s]),
          .m_burst_len  (burst_len[s]),
          .m_burst_job  (burst_job[s]),
          .idle         (agen_idle)
      );

      // Job and address of every burst in flight, for error reports
      tmx_fifo #(
          .WIDTH(INFO_W),
          .DEPTH(INFO_DEPTH)
      ) u_info_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .flush  (flush),
          .s_valid(burst_grant[s]),
          .s_ready(info_room[s]),
          .s_data ({burst_job[s], burst_addr[s]}),
          .m_valid(info_valid[s]),
          .m_ready(info_pop[s]),
          .m_data (info_head[s]),
          .count  (info_fill)
      );

      // Every beat queue takes eight fakeregfile_64x64 macros. The parameter
      // queue is made 16 deep, more than its reservation, so that its 4,096
      // bits do not stay flops in the RAM wrapper.
      tmx_fifo_ram #(
          .WIDTH(AXI_DW),
          .DEPTH(QUEUE_DEPTH)
      ) u_beat_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .flush  (flush),
          .sleep  (sleep),
          .s_valid(beat_push[s]),
          .s_ready(beat_room[s]),
          .s_data (m_axi_rdata),
          .m_valid(beat_valid),
          .m_ready(beat_pop[s]),
          .m_data (beat_data),
          .count  (beat_count)
      );

      // Parameter and scale lines leave one a cycle, so one cutter is enough
      tmx_dma_rd_align #(
          .LANES (LANES),
          .SPM_KB(SPM_KB),
          .PAIRS (((s == SP) || (s == SS)) ? 1 : 2)
      ) u_align (
          .clk           (clk),
          .rst_n         (rst_n),
          .flush         (flush),
          .stop_valid    (stop_valid),
          .stop_job      (stop_job),
          .oldest_job    (oldest_job),
          .s_cmd_valid   (start_valid && !conv_mode[s]),
          .s_cmd_ready   (start_ready),
          .s_cmd_job     (cmd_data[X_JOB+:JOB_W]),
          .s_cmd_half    (cmd_data[X_HALF]),
          .s_cmd_mode    (cmd_data[X_MODE+:3]),
          .s_cmd_nibble  (cmd_data[X_NIBBLE]),
          .s_cmd_row0    (cmd_data[X_ROW0+:8]),
          .s_cmd_final   (cmd_data[X_FINAL]),
          .s_cmd_span    (cmd_data[X_SPAN]),
          .s_cmd_offset  (cmd_data[X_ADDR+:6]),
          .s_cmd_rows_m1 (cmd_data[X_ROWS+:8]),
          .s_cmd_lines_m1(cmd_data[X_LINES+:7]),
          .s_cmd_tail    (cmd_data[X_TAIL+:6]),
          .s_cmd_bytes   (cmd_data[X_BYTES+:LBYTES_W]),
          .s_cmd_stride  (cmd_data[X_STRIDE+:16]),
          .s_cmd_beats   (cmd_data[X_BEATS+:16]),
          .s_beat_valid  (beat_valid && !conv_mode[s]),
          .s_beat_ready  (align_beat_ready),
          .s_beat_data   (beat_data),
          .out_room      (line_room),
          .m_line_valid  (align_valid),
          .m_line_data   (align_data),
          .m_line_row    (align_row),
          .m_line_slice  (align_slice),
          .m_line_bytes  (align_bytes),
          .m_line_rowend (align_rowend),
          .m_line_last   (align_last),
          .m_line_job    (align_job),
          .m_line_half   (align_half),
          .m_line_mode   (align_mode),
          .idle          (align_idle)
      );

      // im2col path on the A and scale streams. It shares the burst
      // generator, beat queue and line queue, and takes over the stream only
      // while the row-walk path is empty, so both keep their beat order.
      wire normal_idle = !cmd_valid && agen_idle && align_idle;
      if (s == SB) begin : g_b_level
        assign b_queued    = beat_count;
        assign b_cmd_take  = cmd_valid && cmd_ready;
        assign b_cmd_trans = cmd_data[X_MODE];
        assign b_cmd_half  = cmd_data[X_HALF];
      end else begin : g_level
        wire unused_level = ^beat_count;
      end
      assign route_room[s] = cmd_room && !conv_mode[s];
      if (CONV != 0) begin : g_conv
        wire                    cv_cmd_valid;
        wire                    cv_cmd_ready;
        wire [      LCMD_W+1:0] cv_cmd_data;
        wire                    piece_in_valid;
        wire                    piece_in_ready;
        wire [     PIECE_W-1:0] piece_in_data;
        wire                    piece_valid;
        wire                    piece_ready;
        wire [     PIECE_W-1:0] piece_data;
        wire                    run_in_valid;
        wire                    run_in_ready;
        wire [       RUN_W-1:0] run_in_data;
        wire                    run_valid;
        wire [       RUN_W-1:0] run_data;
        wire                    walker_idle;
        wire                    gather_idle;
        wire                    gather_beat_ready;
        wire [             1:0] gather_valid;
        wire [    2*LINE_W-1:0] gather_data;
        wire [            15:0] gather_row;
        wire [            13:0] gather_slice;
        wire [            11:0] gather_bytes;
        wire [             1:0] gather_rowend;
        wire [             1:0] gather_last;
        wire [       JOB_W-1:0] gather_job;
        wire                    gather_half;
        wire [             1:0] gather_mode;
        wire [             1:0] cv_count_unused;
        // A tap-major piece is one pixel's tap, so the A piece queue holds
        // about as many pieces as the A beat queue holds 64-byte beats
        localparam integer PIECES = (s == SA) ? 64 : 16;
        wire [$clog2(PIECES):0] piece_count_unused;
        wire [             2:0] run_count_unused;
        reg                     mode_reg;
        wire                    cv_room;

        tmx_fifo #(
            .WIDTH(LCMD_W + 2),
            .DEPTH(2)
        ) u_cv_queue (
            .clk    (clk),
            .rst_n  (rst_n),
            .flush  (flush),
            .s_valid(conv_push[s]),
            .s_ready(cv_room),
            .s_data ({ld_mode[1:0], ld_cmd_reg}),
            .m_valid(cv_cmd_valid),
            .m_ready(cv_cmd_ready),
            .m_data (cv_cmd_data),
            .count  (cv_count_unused)
        );

        // Scale taps are never whole lines, and the scale writer takes its
        // rows in order, so only the A stream walks tap-major
        tmx_dma_rd_cv #(
            .LANES    (LANES),
            .SPM_KB   (SPM_KB),
            .TAP_MAJOR((s == SA) ? 1 : 0)
        ) u_cv (
            .clk          (clk),
            .rst_n        (rst_n),
            .flush        (flush),
            .stop_valid   (stop_valid),
            .stop_job     (stop_job),
            .oldest_job   (oldest_job),
            .s_cmd_valid  (cv_cmd_valid && normal_idle),
            .s_cmd_ready  (cv_cmd_ready),
            .s_cmd        (cv_cmd_data[LCMD_W-1:0]),
            .s_cmd_mode   (cv_cmd_data[LCMD_W+:2]),
            .m_piece_valid(piece_in_valid),
            .m_piece_ready(piece_in_ready),
            .m_piece_data (piece_in_data),
            .m_run_valid  (run_in_valid),
            .m_run_ready  (run_in_ready),
            .m_run_job    (run_in_data[RUN_JOB+:JOB_W]),
            .m_run_addr   (run_in_data[RUN_ADDR+:AXI_AW]),
            .m_run_bytes  (run_in_data[RUN_BYTES+:LBYTES_W]),
            .idle         (walker_idle)
        );

        tmx_fifo #(
            .WIDTH(PIECE_W),
            .DEPTH(PIECES)
        ) u_piece_queue (
            .clk    (clk),
            .rst_n  (rst_n),
            .flush  (flush),
            .s_valid(piece_in_valid),
            .s_ready(piece_in_ready),
            .s_data (piece_in_data),
            .m_valid(piece_valid),
            .m_ready(piece_ready),
            .m_data (piece_data),
            .count  (piece_count_unused)
        );

        tmx_fifo #(
            .WIDTH(RUN_W),
            .DEPTH(4)
        ) u_run_queue (
            .clk    (clk),
            .rst_n  (rst_n),
            .flush  (flush),
            .s_valid(run_in_valid),
            .s_ready(run_in_ready),
            .s_data (run_in_data),
            .m_valid(run_valid),
            .m_ready(agen_ready && mode_reg),
            .m_data (run_data),
            .count  (run_count_unused)
        );

        tmx_dma_rd_gather #(
            .LANES (LANES),
            .SPM_KB(SPM_KB)
        ) u_gather (
            .clk          (clk),
            .rst_n        (rst_n),
            .flush        (flush),
            .stop_valid   (stop_valid),
            .stop_job     (stop_job),
            .oldest_job   (oldest_job),
            .s_piece_valid(piece_valid),
            .s_piece_ready(piece_ready),
            .s_piece_data (piece_data),
            .s_beat_valid (beat_valid && mode_reg),
            .s_beat_ready (gather_beat_ready),
            .s_beat_data  (beat_data),
            .out_room     (line_room),
            .m_line_valid (gather_valid),
            .m_line_data  (gather_data),
            .m_line_row   (gather_row),
            .m_line_slice (gather_slice),
            .m_line_bytes (gather_bytes),
            .m_line_rowend(gather_rowend),
            .m_line_last  (gather_last),
            .m_line_job   (gather_job),
            .m_line_half  (gather_half),
            .m_line_mode  (gather_mode),
            .idle         (gather_idle)
        );

        // The stream stays in im2col mode until every piece is packed
        wire conv_idle = !cv_cmd_valid && walker_idle && !piece_valid && !run_valid && agen_idle &&
            gather_idle;
        always @(posedge clk) begin
          if (!rst_n || flush) begin
            mode_reg <= 1'b0;
          end else if (conv_push[s]) begin
            mode_reg <= 1'b1;
          end else if (conv_idle) begin
            mode_reg <= 1'b0;
          end
        end

        wire [ 5:0] run_offset = run_data[RUN_ADDR+:6];
        wire [12:0] run_span = {7'd0, run_offset} + {1'b0, run_data[RUN_BYTES+:LBYTES_W]};

        if (s == SA) begin : g_a_half
          wire cv_take = cv_cmd_valid && cv_cmd_ready;
          assign a_cmd_take = (cmd_valid && cmd_ready) || cv_take;
          assign a_cmd_half = cv_take ? cv_cmd_data[L_HALF] : cmd_data[X_HALF];
        end

        assign conv_mode[s] = mode_reg;
        assign conv_room[s] = cv_room && (mode_reg || normal_idle);
        assign agen_valid = mode_reg ? run_valid : cmd_valid;
        assign agen_job = mode_reg ? run_data[RUN_JOB+:JOB_W] : cmd_data[X_JOB+:JOB_W];
        assign agen_addr = mode_reg ? run_data[RUN_ADDR+:AXI_AW] : cmd_data[X_ADDR+:AXI_AW];
        assign agen_span = mode_reg ? 1'b1 : cmd_data[X_SPAN];
        assign agen_rows_m1 = mode_reg ? 8'd0 : cmd_data[X_ROWS+:8];
        assign agen_bytes = mode_reg ? run_data[RUN_BYTES+:LBYTES_W] : cmd_data[X_BYTES+:LBYTES_W];
        assign agen_stride = mode_reg ? 32'd0 : cmd_data[X_STRIDE+:32];
        wire [15:0] run_beats = {9'd0, run_span[12:6]} + {15'd0, run_span[5:0] != 6'd0};
        assign agen_beats    = mode_reg ? run_beats : cmd_data[X_BEATS+:16];
        assign cmd_ready = !mode_reg && agen_ready;
        assign beat_pop[s] = mode_reg ? gather_beat_ready : align_beat_ready;
        assign cut_valid = mode_reg ? gather_valid : align_valid;
        assign cut_data = mode_reg ? gather_data : align_data;
        assign cut_row = mode_reg ? gather_row : align_row;
        assign cut_slice = mode_reg ? gather_slice : align_slice;
        assign cut_bytes = mode_reg ? gather_bytes : align_bytes;
        assign cut_rowend = mode_reg ? gather_rowend : align_rowend;
        assign cut_last = mode_reg ? gather_last : align_last;
        assign cut_job = mode_reg ? gather_job : align_job;
        assign cut_half = mode_reg ? gather_half : align_half;
        assign cut_mode = mode_reg ? {1'b0, gather_mode} : align_mode;
      end else begin : g_plain
        assign conv_mode[s] = 1'b0;
        assign conv_room[s] = 1'b0;
        wire unused_plain = ^{normal_idle, conv_push[s]};
        assign agen_valid   = cmd_valid;
        assign agen_job     = cmd_data[X_JOB+:JOB_W];
        assign agen_addr    = cmd_data[X_ADDR+:AXI_AW];
        assign agen_span    = cmd_data[X_SPAN];
        assign agen_rows_m1 = cmd_data[X_ROWS+:8];
        assign agen_bytes   = cmd_data[X_BYTES+:LBYTES_W];
        assign agen_stride  = cmd_data[X_STRIDE+:32];
        assign agen_beats   = cmd_data[X_BEATS+:16];
        assign cmd_ready    = agen_ready;
        assign beat_pop[s]  = align_beat_ready;
        assign cut_valid    = align_valid;
        assign cut_data     = align_data;
        assign cut_row      = align_row;
        assign cut_slice    = align_slice;
        assign cut_bytes    = align_bytes;
        assign cut_rowend   = align_rowend;
        assign cut_last     = align_last;
        assign cut_job      = align_job;
        assign cut_half     = align_half;
        assign cut_mode     = align_mode;
      end

      // The parameter and scale writers take one line a cycle. The parameter
      // stream also has one cutter, so two entries keep it fed, and the scale
      // queue keeps four because its im2col gather can push two lines.
      tmx_dma_rd_lbuf #(
          .LANES (LANES),
          .SPM_KB(SPM_KB),
          .WIDTH (ENT_W),
          .DEPTH ((s == SP) ? 2 : ((s == SS) ? 4 : LINE_DEPTH)),
          .PUSHES((s == SP) ? 1 : 2),
          .POPS  (((s == SP) || (s == SS)) ? 1 : 2)
      ) u_lines (
          .clk(clk),
          .rst_n(rst_n),
          .flush(flush),
          .s_push(cut_valid),
          .s_data({
            cut_mode,
            cut_half,
            cut_job,
            cut_last[1],
            cut_rowend[1],
            cut_bytes[11:6],
            cut_slice[13:7],
            cut_row[15:8],
            cut_data[2*LINE_W-1:LINE_W],
            cut_mode,
            cut_half,
            cut_job,
            cut_last[0],
            cut_rowend[0],
            cut_bytes[5:0],
            cut_slice[6:0],
            cut_row[7:0],
            cut_data[LINE_W-1:0]
          }),
          .s_room(line_room),
          .m_valid(line_valid[s]),
          .m_data(line_data[s]),
          .m_pop(line_pop[s])
      );
    end
  endgenerate

  // AR arbitration. Descriptors go first, then scales and parameters. Those
  // two streams have few bursts in flight and each burst waits behind every
  // beat already queued in memory, so they lose most at start-up if they
  // queue behind B as well. B comes next while it holds fewer than 12 read
  // slots and A fills the same scratchpad half, or fewer than 6 while A
  // still fills the other half. A chunk starts once its whole B tile and its
  // first A row group are in, so in a job's first chunk every further A row
  // read ahead of B delays the first step. Six slots are enough for the port
  // at 120 cycles, and the slots left keep the older half's A rows coming.
  // Otherwise the stream with the fewest beats in flight wins, so that short
  // A bursts and long B bursts share the read bandwidth evenly. Ties go to
  // the lower stream number.
  reg ar_valid_reg;
  reg [3:0] ar_id_reg;
  reg [AXI_AW-1:0] ar_addr_reg;
  reg [3:0] ar_len_reg;
  reg [4:0] outstanding_reg;

  wire ar_free = !ar_valid_reg || m_axi_arready;
  wire cmd_slot = (outstanding_reg < MAX_OUTSTANDING[4:0]);
  wire data_slot = (outstanding_reg < MAX_OUTSTANDING[4:0] - 5'd1);
  wire grant_cmd = rst_n && !flush && ar_free && s_dsc_valid && cmd_slot;
  wire data_open = rst_n && !flush && ar_free && !grant_cmd && data_slot;

  // Halves of the running A and B loads
  reg a_half_reg;
  reg b_half_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      a_half_reg <= 1'b0;
      b_half_reg <= 1'b0;
    end else begin
      if (a_cmd_take) begin
        a_half_reg <= a_cmd_half;
      end
      if (b_cmd_take) begin
        b_half_reg <= b_cmd_half;
      end
    end
  end

  wire [4:0] b_first_slots = (a_half_reg == b_half_reg) ? B_FIRST_SAME : B_FIRST;
  wire [STREAMS-1:0] ready_stream = burst_valid & info_room;
  wire b_first = ready_stream[SB] && (info_count[SB] < b_first_slots);

  reg [STREAMS-1:0] fewest;
  integer x;
  integer y;
  always @* begin
    for (x = 0; x < STREAMS; x = x + 1) begin
      fewest[x] = ready_stream[x];
      for (y = 0; y < STREAMS; y = y + 1) begin
        if ((y < x) && ready_stream[y] && (inflight_reg[y] <= inflight_reg[x])) begin
          fewest[x] = 1'b0;
        end
        if ((y > x) && ready_stream[y] && (inflight_reg[y] < inflight_reg[x])) begin
          fewest[x] = 1'b0;
        end
      end
    end
  end

  wire [STREAMS-1:0] serial_pick = ready_stream[SS] ? (4'b0001 << SS) : (4'b0001 << SP);
  wire serial_first = ready_stream[SS] || ready_stream[SP];
  wire [STREAMS-1:0] pick = serial_first ? serial_pick : (b_first ? (4'b0001 << SB) : fewest);

  assign burst_grant = data_open ? pick : {STREAMS{1'b0}};
  assign s_dsc_ready = grant_cmd;

  wire ar_load = grant_cmd || (|burst_grant);
  wire r_done = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ar_valid_reg    <= 1'b0;
      ar_id_reg       <= 4'd0;
      ar_addr_reg     <= {AXI_AW{1'b0}};
      ar_len_reg      <= 4'd0;
      outstanding_reg <= 5'd0;
    end else begin
      if (ar_load) begin
        ar_valid_reg <= 1'b1;
        if (grant_cmd) begin
          ar_id_reg   <= AXI_ID_CMD;
          ar_addr_reg <= s_dsc_addr;
          ar_len_reg  <= 4'd0;
        end else if (burst_grant[SA]) begin
          ar_id_reg   <= stream_id[SA];
          ar_addr_reg <= burst_addr[SA];
          ar_len_reg  <= burst_len[SA];
        end else if (burst_grant[SB]) begin
          ar_id_reg   <= stream_id[SB];
          ar_addr_reg <= burst_addr[SB];
          ar_len_reg  <= burst_len[SB];
        end else if (burst_grant[SP]) begin
          ar_id_reg   <= stream_id[SP];
          ar_addr_reg <= burst_addr[SP];
          ar_len_reg  <= burst_len[SP];
        end else begin
          ar_id_reg   <= stream_id[SS];
          ar_addr_reg <= burst_addr[SS];
          ar_len_reg  <= burst_len[SS];
        end
      end else if (m_axi_arready) begin
        ar_valid_reg <= 1'b0;
      end
      outstanding_reg <= outstanding_reg + {4'd0, ar_load} - {4'd0, r_done};
    end
  end

  // Beats in flight per stream
  integer i;
  always @(posedge clk) begin
    for (i = 0; i < STREAMS; i = i + 1) begin
      if (!rst_n || flush) begin
        inflight_reg[i] <= 9'd0;
      end else begin
        inflight_reg[i] <= inflight_reg[i] + (burst_grant[i] ? {5'd0, burst_len[i]} + 9'd1 : 9'd0) -
            {8'd0, beat_push[i]};
      end
    end
  end

  assign m_axi_arvalid = ar_valid_reg;
  assign m_axi_arid    = ar_id_reg;
  assign m_axi_araddr  = ar_addr_reg;
  assign m_axi_arlen   = {4'd0, ar_len_reg};
  assign m_axi_arsize  = 3'd6;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;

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

  // Transposed B lines. Lines of a transposed load carry mode 1 and go
  // through the transposer, and plain B lines wait until it is empty, so B
  // lines reach the scratchpad port in command order.
  localparam integer TR_W = 23;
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
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .s_valid(tr_push),
      .s_ready(tr_room),
      .s_data({
        ld_flags[LF_PAIR], ld_sc_trans, tr_last, tr_width, tr_khalf_reg, tr_rows[8:0], tr_columns
      }),
      .m_valid(tr_desc_valid),
      .m_ready(tr_desc_ready),
      .m_data(tr_desc_data),
      .count(tr_desc_count_unused)
  );

  wire b_head_trans = line_data[SB][ENT_W-3];
  wire b_next_trans = line_data[SB][2*ENT_W-3];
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
      .s_line_valid(line_valid[SB][0] && b_head_trans),
      .s_line_data (line_data[SB][ENT_W-1:0]),
      .s_line_pop  (tr_line_pop),
      .m_valid     (tr_valid),
      .m_data      (tr_data),
      .m_pop       (tr_scale ? {1'b0, tr_scale_pop} : (b_plain ? 2'b00 : spw_b_pop)),
      .m_scale     (tr_scale),
      .busy        (tr_busy)
  );

  assign spw_b_valid = b_plain ? {line_valid[SB][1] && !b_next_trans, line_valid[SB][0]} :
      (tr_scale ? 2'b00 : tr_valid);
  assign spw_b_data = b_plain ? line_data[SB] : tr_data;
  assign line_pop[SB] = b_plain ? spw_b_pop : {1'b0, tr_line_pop};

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
      .a_valid         (line_valid[SA]),
      .a_data          (line_data[SA]),
      .a_pop           (line_pop[SA]),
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
  wire p_prior = line_data[SP][ENT_W-3];
  assign line_pop[SP] = {1'b0, prm_pop || pc_pop};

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
      .s_valid         (line_valid[SP][0] && !p_prior),
      .s_data          (line_data[SP][ENT_W-1:0]),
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
      .s_valid         (line_valid[SP][0] && p_prior),
      .s_data          (line_data[SP][ENT_W-1:0]),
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
  wire scl_valid = scl_from_tr ? tr_scale_valid : (scale_tag_valid && line_valid[SS][0]);
  wire [ENT_W-1:0] scl_data = scl_from_tr ? tr_data[ENT_W-1:0] : line_data[SS][ENT_W-1:0];
  assign line_pop[SS] = {1'b0, scl_pop && !scl_from_tr};
  assign tr_scale_pop = (scl_pop && scl_from_tr) || tr_scale_drop;

  tmx_fifo #(
      .WIDTH(1),
      .DEPTH(8)
  ) u_scale_tags (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(scale_tag_push),
      .s_ready(scale_tag_room),
      .s_data (ld_sc_trans),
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
      .m_ld_sdone_valid(m_ld_sdone_valid),
      .m_ld_sdone_half (m_ld_sdone_half)
  );

  assign quiet = (outstanding_reg == 5'd0);

endmodule
