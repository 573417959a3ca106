// Piece merge of the im2col walker. Each walked piece waits one cycle in a
// stage register and then joins the pending piece when it continues it in
// memory or both are zero. Tap-major pieces instead join an open run of reads,
// and the pending piece goes out with its run once the next one cannot join.
module tmx_dma_rd_cv_merge #(
    parameter integer LANES   = 8,
    parameter integer SPM_KB  = 128,
    parameter integer PIECE_W = 8
) (
    clk,
    rst_n,
    flush,
    stop_valid,
    stop_job,
    oldest_job,
    s_valid,
    s_ready,
    s_job,
    s_addr,
    s_bytes,
    s_zero,
    s_row,
    s_rowend,
    s_last,
    s_half,
    s_mode,
    s_tap,
    s_slice,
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

  localparam integer RUN_PIECES = 15;  // 64-byte pieces at any offset fit one burst
  localparam [AXI_AW-1:0] RUN_START_MAX = 40'd1792;

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire stop_valid;
  input wire [JOB_W-1:0] stop_job;
  input wire [JOB_W-1:0] oldest_job;

  // Walked pieces
  input wire s_valid;
  output wire s_ready;
  input wire [JOB_W-1:0] s_job;
  input wire [AXI_AW-1:0] s_addr;
  input wire [LBYTES_W-1:0] s_bytes;
  input wire s_zero;
  input wire [7:0] s_row;
  input wire s_rowend;
  input wire s_last;
  input wire s_half;
  input wire [1:0] s_mode;
  input wire s_tap;
  input wire [6:0] s_slice;

  output wire m_piece_valid;
  input wire m_piece_ready;
  output wire [PIECE_W-1:0] m_piece_data;

  output wire m_run_valid;
  input wire m_run_ready;
  output wire [JOB_W-1:0] m_run_job;
  output wire [AXI_AW-1:0] m_run_addr;
  output wire [LBYTES_W-1:0] m_run_bytes;

  output wire idle;

  wire [JOB_W-1:0] stop_age = stop_job - oldest_job;

  // Stage between the walk and the merge
  reg stage_valid_reg;
  reg [AXI_AW-1:0] stage_addr_reg;
  reg [LBYTES_W-1:0] stage_bytes_reg;
  reg stage_zero_reg;
  reg [7:0] stage_row_reg;
  reg stage_rowend_reg;
  reg stage_last_reg;
  reg [JOB_W-1:0] stage_job_reg;
  reg stage_half_reg;
  reg [1:0] stage_mode_reg;
  reg stage_tap_reg;
  reg [6:0] stage_slice_reg;

  // Merged piece waiting to go out
  reg pend_valid_reg;
  reg [AXI_AW-1:0] pend_addr_reg;
  reg [AXI_AW-1:0] pend_end_reg;
  reg [AXI_AW-1:0] pend_reach_reg;
  reg [LBYTES_W-1:0] pend_bytes_reg;
  reg pend_zero_reg;
  reg [7:0] pend_row_reg;
  reg pend_rowend_reg;
  reg pend_last_reg;
  reg [JOB_W-1:0] pend_job_reg;
  reg pend_half_reg;
  reg [1:0] pend_mode_reg;
  reg pend_tap_reg;
  reg [6:0] pend_slice_reg;

  // Open run of a tap-major walk, ending with the pending piece
  reg [AXI_AW-1:0] run_addr_reg;
  reg [AXI_AW-1:0] run_limit_reg;
  reg [3:0] run_count_reg;

  // Pieces carry their own job, half and mode, so the next command can
  // start walking while the last pieces of the previous one wait
  wire [JOB_W-1:0] stage_age = stage_job_reg - oldest_job;
  wire [JOB_W-1:0] pend_age = pend_job_reg - oldest_job;
  wire stage_live = stage_valid_reg && !(stop_valid && (stage_age >= stop_age));
  wire pend_live = pend_valid_reg && !(stop_valid && (pend_age >= stop_age));

  wire [AXI_AW-1:0] stage_addr = stage_addr_reg;
  wire [AXI_AW-1:0] stage_end = stage_addr_reg + {{(AXI_AW - LBYTES_W) {1'b0}}, stage_bytes_reg};
  wire merge = pend_live && !pend_tap_reg && !pend_rowend_reg &&
      (pend_zero_reg == stage_zero_reg) && (stage_zero_reg || (stage_addr == pend_end_reg));

  // A tap-major piece joins the open run when it starts less than 64 bytes
  // after the run's end, so that every beat of the run holds a byte of the
  // load. It then starts in the beat where the pending piece ends (keep) or
  // in the next one. The limits are registered to keep the adders off the
  // handshake path. A piece is at most one 256-byte chunk, so a run stays
  // within 2 KB.
  wire run_near = (stage_addr >= pend_end_reg) && (stage_addr < pend_reach_reg);
  wire [1:0] last_beat = pend_end_reg[7:6] - {1'b0, pend_end_reg[5:0] == 6'd0};
  wire [1:0] beat_step = stage_addr[7:6] - last_beat;
  wire run_join = pend_live && pend_tap_reg && !pend_zero_reg && !pend_last_reg && stage_live &&
      stage_tap_reg && !stage_zero_reg && run_near && (stage_addr < run_limit_reg) &&
      (run_count_reg != RUN_PIECES[3:0]);
  wire keep = run_join && (beat_step == 2'd0);
  wire run_close = pend_tap_reg && !pend_zero_reg && !run_join;
  wire run_out = pend_tap_reg ? run_close : !pend_zero_reg;

  wire out_room = m_piece_ready && (!run_out || m_run_ready);
  wire pend_out = pend_live && (pend_tap_reg ? (pend_last_reg || stage_live) :
      (pend_rowend_reg || (stage_live && !merge)));
  wire pend_block = pend_out && !out_room;
  wire stage_take = stage_live && !pend_block;
  assign s_ready = !stage_live || stage_take;

  assign m_piece_valid = pend_out && (!run_out || m_run_ready);
  assign m_run_valid = pend_out && run_out && m_piece_ready;
  assign m_piece_data = {
    keep,
    pend_tap_reg,
    pend_slice_reg,
    pend_job_reg,
    pend_half_reg,
    pend_mode_reg,
    pend_last_reg,
    pend_rowend_reg,
    pend_row_reg,
    pend_zero_reg,
    pend_addr_reg[5:0],
    pend_bytes_reg
  };
  wire [LBYTES_W-1:0] run_bytes = pend_end_reg[LBYTES_W-1:0] - run_addr_reg[LBYTES_W-1:0];
  assign m_run_job = pend_job_reg;
  assign m_run_addr = pend_tap_reg ? run_addr_reg : pend_addr_reg;
  assign m_run_bytes = pend_tap_reg ? run_bytes : pend_bytes_reg;


  assign idle = !stage_valid_reg && !pend_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_valid_reg <= 1'b0;
      stage_job_reg   <= {JOB_W{1'b0}};
      pend_valid_reg  <= 1'b0;
      pend_job_reg    <= {JOB_W{1'b0}};
      pend_rowend_reg <= 1'b0;
      pend_zero_reg   <= 1'b0;
      pend_tap_reg    <= 1'b0;
      pend_last_reg   <= 1'b0;
    end else begin
      if (s_valid) begin
        stage_valid_reg <= 1'b1;
        stage_job_reg   <= s_job;
      end else if (stage_take || !stage_live) begin
        stage_valid_reg <= 1'b0;
      end
      if (stage_take) begin
        pend_valid_reg  <= 1'b1;
        pend_job_reg    <= stage_job_reg;
        pend_zero_reg   <= stage_zero_reg;
        pend_rowend_reg <= stage_rowend_reg;
        pend_tap_reg    <= stage_tap_reg;
        pend_last_reg   <= stage_last_reg;
      end else if ((pend_out && out_room) || !pend_live) begin
        pend_valid_reg <= 1'b0;
      end
    end
  end

  // Stage and merge payload needs no reset, the valid bits cover it
  always @(posedge clk) begin
    if (s_valid) begin
      stage_addr_reg   <= s_addr;
      stage_bytes_reg  <= s_bytes;
      stage_zero_reg   <= s_zero;
      stage_row_reg    <= s_row;
      stage_rowend_reg <= s_rowend;
      stage_last_reg   <= s_last;
      stage_half_reg   <= s_half;
      stage_mode_reg   <= s_mode;
      stage_tap_reg    <= s_tap;
      stage_slice_reg  <= s_slice;
    end
    if (stage_take) begin
      pend_end_reg   <= stage_end;
      pend_reach_reg <= stage_end + 40'd64;
      pend_row_reg   <= stage_row_reg;
      pend_half_reg  <= stage_half_reg;
      pend_mode_reg  <= stage_mode_reg;
      pend_slice_reg <= stage_slice_reg;
      if (run_join) begin
        run_count_reg <= run_count_reg + 1'b1;
      end else begin
        run_addr_reg  <= stage_addr;
        run_limit_reg <= stage_addr + RUN_START_MAX;
        run_count_reg <= 4'd1;
      end
      if (merge) begin
        pend_bytes_reg <= pend_bytes_reg + stage_bytes_reg;
      end else begin
        pend_addr_reg  <= stage_addr;
        pend_bytes_reg <= stage_bytes_reg;
      end
    end
  end


endmodule
