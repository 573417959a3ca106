// One read stream: its command queue, burst generator, beat queue and
// realigner, and on the A and scale streams the im2col walker and packer.
// The im2col path takes over the burst generator and the beat queue only
// while the row walk is empty, so beats stay in command order.
module tmx_dma_rd_stream #(
    parameter integer LANES       = 8,
    parameter integer SPM_KB      = 128,
    parameter integer ENT_W       = 8,
    parameter integer BEAT_DEPTH  = 64,
    parameter integer MAX_BEATS   = 16,
    parameter integer CONV        = 0,
    parameter integer TAP_MAJOR   = 0,
    parameter integer PAIRS       = 2,
    parameter integer LINE_DEPTH  = 8,
    parameter integer LINE_PUSHES = 2,
    parameter integer LINE_POPS   = 2
) (
    clk,
    rst_n,
    flush,
    sleep,
    stop_valid,
    stop_job,
    oldest_job,
    s_cmd_valid,
    s_cmd_ready,
    s_cmd_job,
    s_cmd_half,
    s_cmd_addr,
    s_cmd_span,
    s_cmd_rows_m1,
    s_cmd_lines_m1,
    s_cmd_tail,
    s_cmd_bytes,
    s_cmd_stride,
    s_cmd_beats,
    s_cmd_mode,
    s_cmd_nibble,
    s_cmd_row0,
    s_cmd_final,
    s_conv_valid,
    s_conv_ready,
    s_conv_cmd,
    s_conv_mode,
    conv_mode,
    cmd_take,
    cmd_take_half,
    cmd_take_trans,
    credit,
    m_burst_valid,
    m_burst_ready,
    m_burst_addr,
    m_burst_len,
    m_info_room,
    m_info_count,
    m_info_valid,
    m_info_head,
    s_info_pop,
    s_beat_valid,
    s_beat_ready,
    s_beat_data,
    beat_pop,
    beat_count,
    m_line_valid,
    m_line_data,
    s_line_pop
);

  `include "tmx_defs.vh"

  localparam integer INFO_DEPTH = MAX_BEATS;
  localparam integer QUEUE_DEPTH = (BEAT_DEPTH < 16) ? 16 : BEAT_DEPTH;
  localparam integer INFO_W = JOB_W + AXI_AW;

  // Queued command fields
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

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire sleep;

  input wire stop_valid;
  input wire [JOB_W-1:0] stop_job;
  input wire [JOB_W-1:0] oldest_job;

  // Row-walk commands
  input wire s_cmd_valid;
  output wire s_cmd_ready;
  input wire [JOB_W-1:0] s_cmd_job;
  input wire s_cmd_half;
  input wire [AXI_AW-1:0] s_cmd_addr;
  input wire s_cmd_span;
  input wire [7:0] s_cmd_rows_m1;
  input wire [6:0] s_cmd_lines_m1;
  input wire [5:0] s_cmd_tail;
  input wire [LBYTES_W-1:0] s_cmd_bytes;
  input wire [31:0] s_cmd_stride;
  input wire [15:0] s_cmd_beats;
  input wire [2:0] s_cmd_mode;
  input wire s_cmd_nibble;
  input wire [7:0] s_cmd_row0;
  input wire s_cmd_final;

  // im2col commands
  input wire s_conv_valid;
  output wire s_conv_ready;
  input wire [LCMD_W-1:0] s_conv_cmd;
  input wire [1:0] s_conv_mode;
  output wire conv_mode;

  // Command taken by the burst generator or the im2col walker
  output wire cmd_take;
  output wire cmd_take_half;
  output wire cmd_take_trans;

  // Bursts
  input wire [4:0] credit;
  output wire m_burst_valid;
  input wire m_burst_ready;
  output wire [AXI_AW-1:0] m_burst_addr;
  output wire [3:0] m_burst_len;
  output wire m_info_room;
  output wire [4:0] m_info_count;
  output wire m_info_valid;
  output wire [INFO_W-1:0] m_info_head;
  input wire s_info_pop;

  // Read beats
  input wire s_beat_valid;
  output wire s_beat_ready;
  input wire [AXI_DW-1:0] s_beat_data;
  output wire beat_pop;
  output wire [$clog2(QUEUE_DEPTH):0] beat_count;

  // Lines
  output wire [1:0] m_line_valid;
  output wire [2*ENT_W-1:0] m_line_data;
  input wire [1:0] s_line_pop;

  wire cmd_valid;
  wire cmd_ready;
  wire [XCMD_W-1:0] cmd_data;
  wire start_valid;
  wire start_ready;
  wire beat_valid;
  wire [AXI_DW-1:0] beat_data;
  wire [1:0] cut_valid;
  wire [2*LINE_W-1:0] cut_data;
  wire [15:0] cut_row;
  wire [13:0] cut_slice;
  wire [11:0] cut_bytes;
  wire [1:0] cut_rowend;
  wire [1:0] cut_last;
  wire [JOB_W-1:0] cut_job;
  wire cut_half;
  wire [2:0] cut_mode;
  wire line_room;
  wire cmd_room;
  wire [JOB_W-1:0] burst_job;
  wire agen_valid;
  wire agen_ready;
  wire [JOB_W-1:0] agen_job;
  wire [AXI_AW-1:0] agen_addr;
  wire agen_span;
  wire [7:0] agen_rows_m1;
  wire [LBYTES_W-1:0] agen_bytes;
  wire [31:0] agen_stride;
  wire [15:0] agen_beats;
  wire agen_idle;
  wire align_idle;
  wire align_beat_ready;
  wire [1:0] align_valid;
  wire [2*LINE_W-1:0] align_data;
  wire [15:0] align_row;
  wire [13:0] align_slice;
  wire [11:0] align_bytes;
  wire [1:0] align_rowend;
  wire [1:0] align_last;
  wire [JOB_W-1:0] align_job;
  wire align_half;
  wire [2:0] align_mode;
  wire [1:0] cmd_count_unused;
  wire [$clog2(INFO_DEPTH):0] info_fill;

  wire [XCMD_W-1:0] cmd_in = {
    s_cmd_final,
    s_cmd_row0,
    s_cmd_nibble,
    s_cmd_mode,
    s_cmd_beats,
    s_cmd_stride,
    s_cmd_bytes,
    s_cmd_tail,
    s_cmd_lines_m1,
    s_cmd_rows_m1,
    s_cmd_span,
    s_cmd_addr,
    s_cmd_half,
    s_cmd_job
  };

  tmx_fifo #(
      .WIDTH(XCMD_W),
      .DEPTH(2)
  ) u_cmd_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(s_cmd_valid),
      .s_ready(cmd_room),
      .s_data (cmd_in),
      .m_valid(cmd_valid),
      .m_ready(cmd_ready),
      .m_data (cmd_data),
      .count  (cmd_count_unused)
  );

  assign m_info_count = {{(4 - $clog2(INFO_DEPTH)) {1'b0}}, info_fill};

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
      .m_start_ready(start_ready || conv_mode),
      .credit       (credit),
      .m_burst_valid(m_burst_valid),
      .m_burst_ready(m_burst_ready),
      .m_burst_addr (m_burst_addr),
      .m_burst_len  (m_burst_len),
      .m_burst_job  (burst_job),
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
      .s_valid(m_burst_ready),
      .s_ready(m_info_room),
      .s_data ({burst_job, m_burst_addr}),
      .m_valid(m_info_valid),
      .m_ready(s_info_pop),
      .m_data (m_info_head),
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
      .s_valid(s_beat_valid),
      .s_ready(s_beat_ready),
      .s_data (s_beat_data),
      .m_valid(beat_valid),
      .m_ready(beat_pop),
      .m_data (beat_data),
      .count  (beat_count)
  );

  // Parameter and scale lines leave one a cycle, so one cutter is enough
  tmx_dma_rd_align #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .PAIRS (PAIRS)
  ) u_align (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .stop_valid    (stop_valid),
      .stop_job      (stop_job),
      .oldest_job    (oldest_job),
      .s_cmd_valid   (start_valid && !conv_mode),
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
      .s_beat_valid  (beat_valid && !conv_mode),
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
  wire cv_take;
  wire cv_half;
  assign s_cmd_ready = cmd_room && !conv_mode;
  if (CONV != 0) begin : g_conv
    wire                cv_cmd_valid;
    wire                cv_cmd_ready;
    wire [  LCMD_W+1:0] cv_cmd_data;
    wire                piece_in_valid;
    wire                piece_in_ready;
    wire [ PIECE_W-1:0] piece_in_data;
    wire                piece_valid;
    wire                piece_ready;
    wire [ PIECE_W-1:0] piece_data;
    wire                run_in_valid;
    wire                run_in_ready;
    wire [   RUN_W-1:0] run_in_data;
    wire                run_valid;
    wire [   RUN_W-1:0] run_data;
    wire                walker_idle;
    wire                gather_idle;
    wire                gather_beat_ready;
    wire [         1:0] gather_valid;
    wire [2*LINE_W-1:0] gather_data;
    wire [        15:0] gather_row;
    wire [        13:0] gather_slice;
    wire [        11:0] gather_bytes;
    wire [         1:0] gather_rowend;
    wire [         1:0] gather_last;
    wire [   JOB_W-1:0] gather_job;
    wire                gather_half;
    wire [         1:0] gather_mode;
    wire [         1:0] cv_count_unused;
    // A tap-major piece is one pixel's tap, so the A piece queue holds
    // about as many pieces as the A beat queue holds 64-byte beats
    localparam integer PIECES = (TAP_MAJOR != 0) ? 64 : 16;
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
        .s_valid(s_conv_valid),
        .s_ready(cv_room),
        .s_data ({s_conv_mode, s_conv_cmd}),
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
        .TAP_MAJOR(TAP_MAJOR)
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
      end else if (s_conv_valid) begin
        mode_reg <= 1'b1;
      end else if (conv_idle) begin
        mode_reg <= 1'b0;
      end
    end

    wire [ 5:0] run_offset = run_data[RUN_ADDR+:6];
    wire [12:0] run_span = {7'd0, run_offset} + {1'b0, run_data[RUN_BYTES+:LBYTES_W]};

    assign cv_take = cv_cmd_valid && cv_cmd_ready;
    assign cv_half = cv_cmd_data[L_HALF];

    assign conv_mode = mode_reg;
    assign s_conv_ready = cv_room && (mode_reg || normal_idle);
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
    assign beat_pop = mode_reg ? gather_beat_ready : align_beat_ready;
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
    assign conv_mode = 1'b0;
    assign s_conv_ready = 1'b0;
    assign cv_take = 1'b0;
    assign cv_half = 1'b0;
    wire unused_plain = ^{normal_idle, s_conv_valid, s_conv_cmd, s_conv_mode};
    assign agen_valid   = cmd_valid;
    assign agen_job     = cmd_data[X_JOB+:JOB_W];
    assign agen_addr    = cmd_data[X_ADDR+:AXI_AW];
    assign agen_span    = cmd_data[X_SPAN];
    assign agen_rows_m1 = cmd_data[X_ROWS+:8];
    assign agen_bytes   = cmd_data[X_BYTES+:LBYTES_W];
    assign agen_stride  = cmd_data[X_STRIDE+:32];
    assign agen_beats   = cmd_data[X_BEATS+:16];
    assign cmd_ready    = agen_ready;
    assign beat_pop     = align_beat_ready;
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
      .DEPTH (LINE_DEPTH),
      .PUSHES(LINE_PUSHES),
      .POPS  (LINE_POPS)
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
      .m_valid(m_line_valid),
      .m_data(m_line_data),
      .m_pop(s_line_pop)
  );

  assign cmd_take = (cmd_valid && cmd_ready) || cv_take;
  assign cmd_take_half = cv_take ? cv_half : cmd_data[X_HALF];
  assign cmd_take_trans = cmd_data[X_MODE];

endmodule
