// Store packer of the DMA write path. It takes one store command at a time,
// rotates each output row onto the 64-byte address grid of its row address and
// emits whole beats with strobes, together with a descriptor for every write
// burst. Rows whose beats touch or follow each other stay in one burst, and a
// burst closes at 16 beats, at a 4 KB boundary, at a gap and at the block end.
// Beats and closed bursts wait in the packer's own queues for the address and
// data channels.
module tmx_dma_wr_pack #(
    parameter integer LANES = 8,
    parameter integer SPM_KB = 128,
    parameter integer IN_W = 512,
    parameter integer BURST_DEPTH = 8
) (
    clk,
    rst_n,
    flush,
    sleep,
    s_cmd_valid,
    s_cmd_ready,
    s_cmd,
    s_out_valid,
    s_out_ready,
    s_out_data,
    s_out_bytes,
    s_out_last,
    m_beat_valid,
    m_beat_ready,
    m_beat_data,
    m_beat_strb,
    m_burst_valid,
    m_burst_ready,
    m_burst,
    drain_active,
    drain_job,
    oldest_job
);

  `include "tmx_defs.vh"

  // Burst descriptor: beat address, length, job, last burst of its block
  localparam integer BEAT_AW = AXI_AW - 6;
  localparam integer B_ADDR = 0;
  localparam integer B_LEN = B_ADDR + BEAT_AW;
  localparam integer B_JOB = B_LEN + 4;
  localparam integer B_LAST = B_JOB + JOB_W;
  localparam integer BURST_W = B_LAST + 1;

  localparam integer BEAT_DEPTH = 16;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire sleep;

  input wire s_cmd_valid;
  output wire s_cmd_ready;
  input wire [SCMD_W-1:0] s_cmd;

  input wire s_out_valid;
  output wire s_out_ready;
  input wire [IN_W-1:0] s_out_data;
  input wire [6:0] s_out_bytes;
  input wire s_out_last;

  output wire m_beat_valid;
  input wire m_beat_ready;
  output wire [AXI_DW-1:0] m_beat_data;
  output wire [AXI_SW-1:0] m_beat_strb;

  output wire m_burst_valid;
  input wire m_burst_ready;
  output wire [BURST_W-1:0] m_burst;

  input wire drain_active;
  input wire [JOB_W-1:0] drain_job;
  input wire [JOB_W-1:0] oldest_job;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ROW = 3'd1;
  localparam [2:0] ST_ROWEND = 3'd2;
  localparam [2:0] ST_DROP = 3'd3;

  reg  [        2:0] state_reg;
  reg  [  JOB_W-1:0] job_reg;
  reg  [       31:0] stride_reg;
  reg  [ AXI_AW-1:0] next_row_reg;
  reg  [LROWS_W-1:0] rows_left_reg;

  reg  [      511:0] acc_data_reg;
  reg  [       63:0] acc_strb_reg;
  reg  [BEAT_AW-1:0] acc_addr_reg;
  reg  [        5:0] pos_reg;

  reg                burst_open_reg;
  reg  [BEAT_AW-1:0] burst_addr_reg;
  reg  [        3:0] burst_len_reg;

  reg                pend_valid_reg;
  reg  [BURST_W-1:0] pend_reg;

  // Jobs from the drained one on, ordered from the oldest job in flight
  wire [  JOB_W-1:0] job_age = job_reg - oldest_job;
  wire [  JOB_W-1:0] drain_age = drain_job - oldest_job;
  wire               drop = drain_active && (job_age >= drain_age);

  // A new close can only be taken when the pending one leaves this cycle
  wire               beat_in_ready;
  wire               burst_in_ready;
  wire               pend_free = !pend_valid_reg || burst_in_ready;
  wire               can_act = pend_free && beat_in_ready;

  // Rows end with s_out_last, so the byte count is only checked by SVA
  wire               unused_bytes = ^{s_cmd[S_BYTES+:LBYTES_W], s_cmd[SCMD_W-1:S_SCALE]};

  assign s_cmd_ready = (state_reg == ST_IDLE) && !flush;
  wire cmd_take = s_cmd_valid && s_cmd_ready;

  assign s_out_ready = !flush && (((state_reg == ST_ROW) && !drop && can_act) ||
                                  ((state_reg == ST_DROP) && (rows_left_reg != 0)));
  wire beat_take = s_out_valid && s_out_ready && (state_reg == ST_ROW);
  wire drop_take = s_out_valid && s_out_ready && (state_reg == ST_DROP);

  // Byte rotation onto the grid. A narrow row (the scale packer's) is padded
  // here rather than by the caller, so that synthesis drops the zero bytes
  // from the first stages.
  wire [511:0] rotate_stage[0:6];
  genvar stage;
  generate
    if (IN_W < AXI_DW) begin : g_pad
      assign rotate_stage[0] = {{(AXI_DW - IN_W) {1'b0}}, s_out_data};
    end else begin : g_full
      assign rotate_stage[0] = s_out_data;
    end
    for (stage = 0; stage < 6; stage = stage + 1) begin : g_rotate
      localparam integer SHIFT = 8 << stage;
      assign rotate_stage[stage+1] = pos_reg[stage] ?
          {rotate_stage[stage][511-SHIFT:0], rotate_stage[stage][511:512-SHIFT]} :
          rotate_stage[stage];
    end
  endgenerate
  wire    [511:0] rotated = rotate_stage[6];
  wire    [  6:0] fill_end = {1'b0, pos_reg} + s_out_bytes;
  wire            spill = fill_end[6];

  reg     [ 63:0] low_mask;
  reg     [ 63:0] high_mask;
  reg     [511:0] merged_data;
  integer         lane;
  always @(*) begin
    for (lane = 0; lane < 64; lane = lane + 1) begin
      low_mask[lane] = ({1'b0, lane[5:0]} >= {1'b0, pos_reg}) && ({1'b0, lane[5:0]} < fill_end);
      high_mask[lane] = spill && (lane[5:0] < fill_end[5:0]);
      merged_data[8*lane+:8] = (lane[5:0] >= pos_reg) ? rotated[8*lane+:8] : acc_data_reg[8*lane+:8];
    end
  end
  wire [       63:0] merged_strb = acc_strb_reg | low_mask;

  // Row end decision
  wire               acc_open = |acc_strb_reg;
  wire [BEAT_AW-1:0] next_beat = next_row_reg[AXI_AW-1:6];
  wire [        5:0] next_pos = next_row_reg[5:0];
  wire [BEAT_AW-1:0] acc_addr_inc = acc_addr_reg + 1'b1;
  wire               last_row = (rows_left_reg == 0);
  wire               same_beat = acc_open && (next_beat == acc_addr_reg) && (next_pos >= pos_reg);
  wire               follows = acc_open ? (next_beat == acc_addr_inc) : (next_beat == acc_addr_reg);
  wire               rowend_act = (state_reg == ST_ROWEND) && !drop && can_act;

  // Beat emission and burst closing
  reg                emit;
  reg  [      511:0] emit_data;
  reg  [       63:0] emit_strb;
  reg                close_req;
  reg                block_last;
  always @(*) begin
    emit = 1'b0;
    emit_data = merged_data;
    emit_strb = merged_strb;
    close_req = 1'b0;
    block_last = 1'b0;
    if (beat_take) begin
      emit = spill;
      block_last = s_out_last && (rows_left_reg == 1) && (fill_end == 7'd64);
    end else if (rowend_act) begin
      emit_data = acc_data_reg;
      emit_strb = acc_strb_reg;
      if (last_row) begin
        emit = acc_open;
        close_req = 1'b1;
        block_last = 1'b1;
      end else if (!same_beat) begin
        emit = acc_open;
        close_req = !follows;
      end
    end
  end

  wire [        3:0] len_after = burst_open_reg ? burst_len_reg + 4'd1 : 4'd0;
  wire [BEAT_AW-1:0] start_addr = burst_open_reg ? burst_addr_reg : acc_addr_reg;
  wire               page_end = (acc_addr_reg[5:0] == 6'd63);
  wire               close_full = emit && ((len_after == 4'd15) || page_end);
  wire               close_now = close_full || (close_req && (emit || burst_open_reg));
  wire [        3:0] close_len = emit ? len_after : burst_len_reg;


  // Control state
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg      <= ST_IDLE;
      job_reg        <= {JOB_W{1'b0}};
      stride_reg     <= 32'd0;
      next_row_reg   <= {AXI_AW{1'b0}};
      rows_left_reg  <= {LROWS_W{1'b0}};
      acc_strb_reg   <= 64'd0;
      acc_addr_reg   <= {BEAT_AW{1'b0}};
      pos_reg        <= 6'd0;
      burst_open_reg <= 1'b0;
      burst_addr_reg <= {BEAT_AW{1'b0}};
      burst_len_reg  <= 4'd0;
      pend_valid_reg <= 1'b0;
      pend_reg       <= {BURST_W{1'b0}};
    end else begin
      // Command load
      if (cmd_take) begin
        job_reg <= s_cmd[S_JOB+:JOB_W];
        stride_reg <= s_cmd[S_STRIDE+:32];
        next_row_reg <= s_cmd[S_ADDR+:AXI_AW] + {{(AXI_AW - 32) {1'b0}}, s_cmd[S_STRIDE+:32]};
        rows_left_reg <= s_cmd[S_ROWS+:LROWS_W];
        acc_strb_reg <= 64'd0;
        acc_addr_reg <= s_cmd[S_ADDR+6+:BEAT_AW];
        pos_reg <= s_cmd[S_ADDR+:6];
        state_reg <= ST_ROW;
      end

      // Row beats
      if (beat_take) begin
        pos_reg <= fill_end[5:0];
        if (spill) begin
          acc_strb_reg <= high_mask;
          acc_addr_reg <= acc_addr_inc;
        end else begin
          acc_strb_reg <= merged_strb;
        end
        if (s_out_last) begin
          rows_left_reg <= rows_left_reg - 1'b1;
          state_reg <= ST_ROWEND;
        end
      end

      // Row end: merge into the open beat, follow on, or start afresh
      if (rowend_act) begin
        if (last_row) begin
          acc_strb_reg <= 64'd0;
          state_reg <= ST_IDLE;
        end else begin
          pos_reg <= next_pos;
          next_row_reg <= next_row_reg + {{(AXI_AW - 32) {1'b0}}, stride_reg};
          if (!same_beat) begin
            acc_strb_reg <= 64'd0;
            acc_addr_reg <= next_beat;
          end
          state_reg <= ST_ROW;
        end
      end

      // Stopped job: leave the open burst unsent and eat the remaining rows.
      // Its beats stay in the buffer until the flush, behind nothing that
      // still has to go out.
      if (((state_reg == ST_ROW) || (state_reg == ST_ROWEND)) && drop) begin
        acc_strb_reg <= 64'd0;
        burst_open_reg <= 1'b0;
        state_reg <= ST_DROP;
      end
      if (state_reg == ST_DROP) begin
        if (rows_left_reg == 0) begin
          state_reg <= ST_IDLE;
        end else if (drop_take && s_out_last) begin
          rows_left_reg <= rows_left_reg - 1'b1;
        end
      end

      // Burst tracking
      if (close_now) begin
        burst_open_reg <= 1'b0;
      end else if (emit) begin
        burst_open_reg <= 1'b1;
      end
      if (emit) begin
        burst_len_reg <= len_after;
        if (!burst_open_reg) begin
          burst_addr_reg <= acc_addr_reg;
        end
      end

      // Pending descriptor
      if (close_now) begin
        pend_valid_reg <= 1'b1;
        pend_reg[B_ADDR+:BEAT_AW] <= start_addr;
        pend_reg[B_LEN+:4] <= close_len;
        pend_reg[B_JOB+:JOB_W] <= job_reg;
        pend_reg[B_LAST] <= block_last;
      end else if (burst_in_ready) begin
        pend_valid_reg <= 1'b0;
      end
    end
  end

  // Open beat data
  always @(posedge clk) begin
    if (beat_take) begin
      acc_data_reg <= spill ? rotated : merged_data;
    end
  end

  // Beat buffer, nine fakeregfile_64x64 macros for data and strobes
  wire [$clog2(BEAT_DEPTH):0] unused_beat_count;

  tmx_fifo_ram #(
      .WIDTH(AXI_DW + AXI_SW),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .sleep  (sleep),
      .s_valid(emit),
      .s_ready(beat_in_ready),
      .s_data ({emit_strb, emit_data}),
      .m_valid(m_beat_valid),
      .m_ready(m_beat_ready),
      .m_data ({m_beat_strb, m_beat_data}),
      .count  (unused_beat_count)
  );

  // Closed bursts waiting for an address slot
  wire [$clog2(BURST_DEPTH):0] unused_burst_count;

  tmx_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(pend_valid_reg),
      .s_ready(burst_in_ready),
      .s_data (pend_reg),
      .m_valid(m_burst_valid),
      .m_ready(m_burst_ready),
      .m_data (m_burst),
      .count  (unused_burst_count)
  );

endmodule
