// Checks on the DMA read path, bound into every test
module tmx_dma_rd_sva #(
    parameter integer LANES = 8,
    parameter integer SPM_KB = 128,
    parameter integer BLK_W = 7,
    parameter integer SLICE_W = 3,
    parameter integer LCMD_W = 8,
    parameter integer PC_LINE_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [3:0] m_axi_arid,
    input wire [39:0] m_axi_araddr,
    input wire [7:0] m_axi_arlen,
    input wire [2:0] m_axi_arsize,
    input wire [1:0] m_axi_arburst,
    input wire m_axi_rvalid,
    input wire m_axi_rready,
    input wire [3:0] m_axi_rid,
    input wire [3:0] m_spw_valid,
    input wire [3:0] m_spw_ready,
    input wire [3:0] m_spw_half,
    input wire [4*BLK_W-1:0] m_spw_row,
    input wire [4*SLICE_W-1:0] m_spw_slice,
    input wire [1023:0] m_spw_data,
    input wire [4:0] outstanding,
    input wire r_done,
    input wire [7:0] p_reserved,
    input wire [4:0] p_grant_beats,
    input wire [5:0] s_reserved,
    input wire [4:0] s_grant_beats,
    input wire [3:0] burst_grant,
    input wire [3:0] info_room,
    input wire s_ld_valid,
    input wire s_ld_ready,
    input wire [LCMD_W-1:0] s_ld_cmd,
    input wire stop_valid,
    input wire [3:0] stop_job,
    input wire [3:0] oldest_job,
    input wire [3:0] burst_job_a,
    input wire [3:0] burst_job_b,
    input wire [3:0] burst_job_p,
    input wire [3:0] burst_job_s,
    input wire m_ssw_valid,
    input wire m_ssw_ready,
    input wire m_ssw_half,
    input wire m_ssw_op,
    input wire [3:0] m_ssw_grp,
    input wire [SLICE_W-1:0] m_ssw_slice,
    input wire [16*LANES-1:0] m_ssw_data,
    input wire m_ld_sdone_valid,
    input wire m_pc_valid,
    input wire m_pc_ready,
    input wire [BLK_W-1:0] m_pc_row,
    input wire [PC_LINE_W-1:0] m_pc_line,
    input wire m_pc_c16,
    input wire [255:0] m_pc_data,
    input wire m_ld_cdone_valid
);

  localparam integer S_BEATS = 32;
  localparam integer BLK = (SPM_KB < 32) ? 32 : SPM_KB;
  localparam integer C_ROW_BEATS = (LANES * BLK * 4) / 64;
  localparam integer P_BEATS = (2 * C_ROW_BEATS < 8) ? 8 : 2 * C_ROW_BEATS;
  localparam integer CHUNK_BYTES = (SPM_KB * 1024) / (4 * BLK);
  localparam integer SLICES = CHUNK_BYTES / 32;

  // Load command fields, as in the shared definitions
  localparam integer L_KIND = 4;
  localparam integer L_ROWS = L_KIND + 3 + 1 + 40;
  localparam integer L_BYTES = L_ROWS + 10;
  localparam integer L_STRIDE = L_BYTES + 12;
  localparam integer L_FLAGS = L_STRIDE + 32;
  wire [ 2:0] ld_kind = s_ld_cmd[L_KIND+:3];
  wire [ 3:0] ld_flags = s_ld_cmd[L_FLAGS+:4];
  wire [ 9:0] ld_rows = s_ld_cmd[L_ROWS+:10];
  wire [11:0] ld_bytes = s_ld_cmd[L_BYTES+:12];

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // Read address channel
  wire [6:0] page_end = {1'b0, m_axi_araddr[11:6]} + {3'b000, m_axi_arlen[3:0]};

  a_ar_page :
  assert property (m_axi_arvalid |-> page_end <= 7'd63)
  else $error("read burst crosses a 4 KB boundary");
  a_ar_len :
  assert property (m_axi_arvalid |-> m_axi_arlen <= 8'd15)
  else $error("read burst longer than 16 beats");
  a_ar_shape :
  assert property (m_axi_arvalid |-> (m_axi_arsize == 3'd6) && (m_axi_arburst == 2'b01) &&
                   (m_axi_araddr[5:0] == 6'd0))
  else $error("read burst not INCR of aligned 64-byte beats");
  a_ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("read address changed before it was accepted");
  a_outstanding :
  assert property (outstanding <= 5'd16)
  else $error("more than 16 read bursts outstanding");
  a_cmd_slot :
  assert property ((burst_grant != 4'b0000) |-> outstanding - {4'd0, r_done} < 5'd15)
  else $error("a stream took the slot kept for descriptors");

  // Destination room. Parameter beats are reserved at issue, every burst
  // has a slot for its job and address, and only A or B beats can wait.
  a_p_room :
  assert property ((burst_grant[2]) |-> ({1'b0, p_reserved} + {4'd0, p_grant_beats}) <= P_BEATS[8:0])
  else $error("parameter read issued without room for its beats");
  a_s_room :
  assert property ((burst_grant[3]) |-> ({1'b0, s_reserved} + {2'b00, s_grant_beats}) <= S_BEATS[6:0])
  else $error("scale read issued without room for its beats");
  a_info_room :
  assert property ((burst_grant & ~info_room) == 4'b0000)
  else $error("read issued without a burst record");
  a_rready :
  assert property (m_axi_rvalid && !m_axi_rready |-> (m_axi_rid == 4'd1) || (m_axi_rid == 4'd2))
  else $error("rready held low for a stream with reserved room");

  // A bank conflict costs read data at most one cycle. rready may stay low
  // for a second cycle only when the scratchpad refused lines in at least
  // two of the last 16 cycles, which compute does not do to one half.
  reg  [15:0] refused_reg;
  wire        refused_now = |(m_spw_valid & ~m_spw_ready);
  always @(posedge clk) begin
    if (!rst_n || flush) refused_reg <= 16'd0;
    else refused_reg <= {refused_reg[14:0], refused_now};
  end
  wire [4:0] refused_count = $countones(refused_reg);

  a_rready_hold :
  assert property (m_axi_rvalid && !m_axi_rready ##1 m_axi_rvalid && !m_axi_rready |->
                   refused_count >= 5'd2)
  else $error("rready held low for two cycles after at most one refused cycle");

  // Scratchpad writes: whole lines inside the tile, stable until taken
  genvar p;
  generate
    for (p = 0; p < 4; p = p + 1) begin : g_port
      a_spw_bounds :
      assert property (m_spw_valid[p] |-> m_spw_slice[SLICE_W*p+:SLICE_W] < SLICES)
      else $error("scratchpad write outside the tile");
      a_spw_known :
      assert property (m_spw_valid[p] |-> !$isunknown(m_spw_data[256*p+:256]))
      else $error("scratchpad write with unknown bytes");
      a_spw_stable :
      assert property (m_spw_valid[p] && !m_spw_ready[p] |=> m_spw_valid[p] && $stable(
          m_spw_data[256*p+:256]
      ) && $stable(
          m_spw_half[p]
      ) && $stable(
          m_spw_row[BLK_W*p+:BLK_W]
      ) && $stable(
          m_spw_slice[SLICE_W*p+:SLICE_W]
      ))
      else $error("scratchpad write changed before it was taken");
    end
  endgenerate

  // Tiles fit the scratchpad and parameters fit one block
  a_ld_tile :
  assert property (s_ld_valid && (ld_kind <= 3'd1) |->
                   (ld_rows >= 10'd1) && (ld_rows <= (ld_flags[3] ? 4 * CHUNK_BYTES / 2 : BLK)) &&
                   (ld_bytes >= 12'd1) && (ld_bytes <= CHUNK_BYTES))
  else $error("tile load larger than the scratchpad tile");
  a_ld_kind :
  assert property (s_ld_valid |-> ld_kind <= 3'd6)
  else $error("unknown load kind");
  a_ld_scale :
  assert property (s_ld_valid && ((ld_kind == 3'd4) || (ld_kind == 3'd5)) && !ld_flags[3] |->
                   (ld_rows >= 10'd1) && (ld_rows <= BLK) && (ld_bytes >= 12'd1) &&
                   (ld_bytes <= (ld_flags[1] ? 2 * SLICES : SLICES)))
  else $error("scale load larger than the scale store of one tile");
  a_ld_index :
  assert property (s_ld_valid && (ld_kind == 3'd6) |->
                   (ld_rows >= 10'd1) && (ld_rows <= BLK) && (ld_bytes >= 12'd1) &&
                   (ld_bytes <= CHUNK_BYTES / 8) && (ld_flags == 4'd0))
  else $error("index load larger than the index tile of a chunk, or with flags");
  a_ld_scale_trans :
  assert property (s_ld_valid && ((ld_kind == 3'd4) || (ld_kind == 3'd5)) && ld_flags[3] |->
                   (ld_kind == 3'd5) && (ld_rows >= 10'd1) &&
                   (ld_rows <= (ld_flags[1] ? 2 * SLICES : SLICES)) && (ld_bytes >= 12'd1) &&
                   (ld_bytes <= BLK))
  else $error("transposed scale load larger than the scale store of one tile");
  a_ld_prior :
  assert property (s_ld_valid && (ld_kind == 3'd3) |->
                   (ld_rows >= 10'd1) && (ld_rows <= BLK) && (ld_bytes >= 12'd1) &&
                   (ld_bytes <= 4 * BLK))
  else $error("prior C load larger than one block");

  // Scale store and prior C lines: inside the block, stable until taken
  a_ssw_bounds :
  assert property (m_ssw_valid |-> (m_ssw_slice < SLICES) && (m_ssw_grp < BLK / LANES))
  else $error("scale store write outside the tile");
  a_ssw_known :
  assert property (m_ssw_valid |-> !$isunknown(m_ssw_data))
  else $error("scale store write with unknown bytes");
  a_ssw_stable :
  assert property (m_ssw_valid && !m_ssw_ready |=> m_ssw_valid && $stable(
      m_ssw_data
  ) && $stable(
      m_ssw_half
  ) && $stable(
      m_ssw_op
  ) && $stable(
      m_ssw_grp
  ) && $stable(
      m_ssw_slice
  ))
  else $error("scale store write changed before it was taken");
  a_pc_bounds :
  assert property (m_pc_valid |-> m_pc_line < (4 * BLK) / 32)
  else $error("prior C line outside the block row");
  a_pc_known :
  assert property (m_pc_valid |-> !$isunknown(m_pc_data))
  else $error("prior C line with unknown bytes");
  a_pc_stable :
  assert property (m_pc_valid && !m_pc_ready |=> m_pc_valid && $stable(
      m_pc_data
  ) && $stable(
      m_pc_row
  ) && $stable(
      m_pc_line
  ) && $stable(
      m_pc_c16
  ))
  else $error("prior C line changed before it was taken");
  c_ssw_refused :
  cover property (m_ssw_valid && !m_ssw_ready);
  c_pc_refused :
  cover property (m_pc_valid && !m_pc_ready);
  a_ld_param :
  assert property (s_ld_valid && (ld_kind == 3'd2) |->
                   (ld_rows == 10'd1) && (ld_bytes >= 12'd1) && (ld_bytes <= 16 * BLK))
  else $error("parameter load larger than one block");

  // No new address for a stopped job
  wire [3:0] stop_age = stop_job - oldest_job;
  wire [3:0] age_a = burst_job_a - oldest_job;
  wire [3:0] age_b = burst_job_b - oldest_job;
  wire [3:0] age_p = burst_job_p - oldest_job;
  a_stopped_a :
  assert property (burst_grant[0] |-> !(stop_valid && (age_a >= stop_age)))
  else $error("A read issued for a stopped job");
  a_stopped_b :
  assert property (burst_grant[1] |-> !(stop_valid && (age_b >= stop_age)))
  else $error("B read issued for a stopped job");
  a_stopped_p :
  assert property (burst_grant[2] |-> !(stop_valid && (age_p >= stop_age)))
  else $error("parameter read issued for a stopped job");
  wire [3:0] age_s = burst_job_s - oldest_job;
  a_stopped_s :
  assert property (burst_grant[3] |-> !(stop_valid && (age_s >= stop_age)))
  else $error("scale read issued for a stopped job");

  // The default disable would switch these off for exactly the cycles
  // they check, so they clear it
  a_ld_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_ld_ready)
  else $error("load queue open during reset");
  a_axi_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !m_axi_arvalid && !m_axi_rready)
  else $error("read port valid or ready during reset");
  a_axi_reset_exit :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !m_axi_arvalid)
  else $error("read address valid in the first cycle after reset");

  c_spw_refused :
  cover property (m_spw_valid[0] && !m_spw_ready[0]);
  c_full :
  cover property (outstanding == 5'd16);

endmodule

// Realigner invariants
module tmx_dma_rd_align_sva (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire run,
    input wire emit_a,
    input wire emit_b,
    input wire [15:0] a_stop,
    input wire [15:0] b_stop,
    input wire win0_valid,
    input wire win1_valid,
    input wire group_end,
    input wire cmd_done,
    input wire [2:0] slot_valid_reg,
    input wire [2:0] slot_last_reg,
    input wire [1:0] fill_sel_reg,
    input wire pull,
    input wire s_cmd_valid,
    input wire s_beat_ready,
    input wire out_room
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  wire [15:0] window_end = win1_valid ? 16'd128 : 16'd64;

  // A line leaves only when every source byte of it is in the window
  a_line_whole :
  assert property (emit_a |-> win0_valid && (a_stop <= window_end))
  else $error("line A cut before all of its bytes arrived");
  a_line_b_whole :
  assert property (emit_b |-> a_stop <= b_stop && (b_stop <= window_end))
  else $error("line B cut before all of its bytes arrived");
  a_line_room :
  assert property ((emit_a || emit_b) |-> out_room)
  else $error("line emitted without room in the line queue");

  // A group ends with its last beat in the ring, and a command with all of
  // its beats taken, so the fill and line cursors agree
  a_group_beats :
  assert property (run && group_end |-> (slot_valid_reg & slot_last_reg) != 3'b000)
  else $error("group ended before its last beat arrived");
  a_cmd_beats :
  assert property (run && cmd_done |-> fill_sel_reg != 2'd0)
  else $error("command ended with beats still to come");
  a_ring_room :
  assert property (pull |-> slot_valid_reg != 3'b111)
  else $error("beat taken into a full ring");
  a_beat_owner :
  assert property (s_beat_ready |-> s_cmd_valid)
  else $error("beat taken with no command to own it");

endmodule

// Report queues on the scratchpad ports
module tmx_dma_rd_spw_sva (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire [2:0] owed0,
    input wire [2:0] owed1,
    input wire [2:0] owed2,
    input wire [2:0] owed3,
    input wire [1:0] defer,
    input wire [1:0] parked_valid_reg,
    input wire [3:0] port_flag
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush); a_owed_room :
  assert property ((owed0 < 3'd7) && (owed1 < 3'd7) && (owed2 < 3'd7) && (owed3 < 3'd7))
  else $error("report queue about to overflow");
  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_stream
      a_one_parked :
      assert property (defer[s] && port_flag[2*s+1] |-> !parked_valid_reg[s])
      else $error("second report parked before the first was released");
      c_parked :
      cover property (parked_valid_reg[s]);
    end
  endgenerate

endmodule

bind tmx_dma_rd_spw tmx_dma_rd_spw_sva u_tmx_dma_rd_spw_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .owed0           (owed_reg[0]),
    .owed1           (owed_reg[1]),
    .owed2           (owed_reg[2]),
    .owed3           (owed_reg[3]),
    .defer           (defer),
    .parked_valid_reg(parked_valid_reg),
    .port_flag       (port_flag_reg)
);

bind tmx_dma_rd tmx_dma_rd_sva #(
    .LANES(LANES),
    .SPM_KB(SPM_KB),
    .BLK_W(BLK_W),
    .SLICE_W(SLICE_W),
    .LCMD_W(LCMD_W),
    .PC_LINE_W(PC_LINE_W)
) u_tmx_dma_rd_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_arready   (m_axi_arready),
    .m_axi_arid      (m_axi_arid),
    .m_axi_araddr    (m_axi_araddr),
    .m_axi_arlen     (m_axi_arlen),
    .m_axi_arsize    (m_axi_arsize),
    .m_axi_arburst   (m_axi_arburst),
    .m_axi_rvalid    (m_axi_rvalid),
    .m_axi_rready    (m_axi_rready),
    .m_axi_rid       (m_axi_rid),
    .m_spw_valid     (m_spw_valid),
    .m_spw_ready     (m_spw_ready),
    .m_spw_half      (m_spw_half),
    .m_spw_row       (m_spw_row),
    .m_spw_slice     (m_spw_slice),
    .m_spw_data      (m_spw_data),
    .outstanding     (u_arb.outstanding_reg),
    .r_done          (r_done),
    .p_reserved      (p_reserved_reg),
    .p_grant_beats   (p_grant_beats),
    .burst_grant     (burst_grant),
    .info_room       (info_room),
    .s_ld_valid      (s_ld_valid),
    .s_ld_ready      (s_ld_ready),
    .s_ld_cmd        (s_ld_cmd),
    .stop_valid      (stop_valid),
    .stop_job        (stop_job),
    .oldest_job      (oldest_job),
    .burst_job_a     (g_stream[0].u_stream.burst_job),
    .burst_job_b     (g_stream[1].u_stream.burst_job),
    .burst_job_p     (g_stream[2].u_stream.burst_job),
    .burst_job_s     (g_stream[3].u_stream.burst_job),
    .s_reserved      (s_reserved_reg),
    .s_grant_beats   (s_grant_beats),
    .m_ssw_valid     (m_ssw_valid),
    .m_ssw_ready     (m_ssw_ready),
    .m_ssw_half      (m_ssw_half),
    .m_ssw_op        (m_ssw_op),
    .m_ssw_grp       (m_ssw_grp),
    .m_ssw_slice     (m_ssw_slice),
    .m_ssw_data      (m_ssw_data),
    .m_ld_sdone_valid(m_ld_sdone_valid),
    .m_pc_valid      (m_pc_valid),
    .m_pc_ready      (m_pc_ready),
    .m_pc_row        (m_pc_row),
    .m_pc_line       (m_pc_line),
    .m_pc_c16        (m_pc_c16),
    .m_pc_data       (m_pc_data),
    .m_ld_cdone_valid(m_ld_cdone_valid)
);

bind tmx_dma_rd_align tmx_dma_rd_align_sva u_tmx_dma_rd_align_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .run           (run),
    .emit_a        (emit_a),
    .emit_b        (emit_b),
    .a_stop        (a_stop),
    .b_stop        (b_stop),
    .win0_valid    (win0_valid),
    .win1_valid    (win1_valid),
    .group_end     (group_end),
    .cmd_done      (cmd_done),
    .slot_valid_reg(slot_valid_reg),
    .slot_last_reg (slot_last_reg),
    .fill_sel_reg  (fill_sel_reg),
    .pull          (pull),
    .s_cmd_valid   (cmd_valid),
    .s_beat_ready  (s_beat_ready),
    .out_room      (out_room)
);

// Scale and index writer: a buffer takes rows of one group and one kind,
// and the index port holds its line until it is taken
module tmx_dma_rd_scl_sva #(
    parameter integer SUB_W = 4,
    parameter integer SSLICE_W = 2,
    parameter integer IDX_LINE_W = 512
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire fill,
    input wire head_first,
    input wire started,
    input wire [SUB_W-1:0] fill_grp,
    input wire [SUB_W-1:0] head_grp,
    input wire fill_index,
    input wire head_index,
    input wire m_isw_valid,
    input wire m_isw_ready,
    input wire m_isw_half,
    input wire [SUB_W-1:0] m_isw_grp,
    input wire [SSLICE_W-1:0] m_isw_slice,
    input wire [IDX_LINE_W-1:0] m_isw_data,
    input wire m_ssw_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush); a_fill_group :
  assert property (fill && head_first && started |-> (fill_grp == head_grp) &&
                   (fill_index == head_index))
  else $error("row joins a buffer of another group or kind");
  a_isw_stable :
  assert property (m_isw_valid && !m_isw_ready |=> m_isw_valid && $stable(
      m_isw_data
  ) && $stable(
      m_isw_half
  ) && $stable(
      m_isw_grp
  ) && $stable(
      m_isw_slice
  ))
  else $error("index line changed before it was taken");
  a_isw_known :
  assert property (m_isw_valid |-> !$isunknown(m_isw_data))
  else $error("index line with unknown bits");
  a_isw_one_port :
  assert property (!(m_isw_valid && m_ssw_valid))
  else $error("scale and index lines offered together");
  c_isw_refused :
  cover property (m_isw_valid && !m_isw_ready);

endmodule

bind tmx_dma_rd_scl tmx_dma_rd_scl_sva #(
    .SUB_W(SUB_W),
    .SSLICE_W(SSLICE_W),
    .IDX_LINE_W(IDX_LINE_W)
) u_tmx_dma_rd_scl_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .fill       (fill),
    .head_first (head_first),
    .started    (loaded_reg[fill_sel_reg] != {LANES{1'b0}}),
    .fill_grp   (grp_reg[fill_sel_reg]),
    .head_grp   (head_grp),
    .fill_index (index_reg[fill_sel_reg]),
    .head_index (s_data[E_MODE+M_INDEX]),
    .m_isw_valid(m_isw_valid),
    .m_isw_ready(m_isw_ready),
    .m_isw_half (m_isw_half),
    .m_isw_grp  (m_isw_grp),
    .m_isw_slice(m_isw_slice),
    .m_isw_data (m_isw_data),
    .m_ssw_valid(m_ssw_valid)
);

// Line queue occupancy
module tmx_dma_rd_lbuf_sva #(
    parameter integer DEPTH = 8
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire [$clog2(DEPTH):0] count,
    input wire [1:0] s_push,
    input wire s_room,
    input wire [1:0] m_valid,
    input wire [1:0] m_pop
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush); a_lbuf_count :
  assert property (count <= DEPTH)
  else $error("line queue holds %0d of %0d entries", count, DEPTH);
  a_lbuf_push_room :
  assert property (s_push != 2'b00 |-> s_room)
  else $error("line pushed without room");
  a_lbuf_push_order :
  assert property (s_push[1] |-> s_push[0])
  else $error("second line pushed without the first");
  a_lbuf_pop :
  assert property ((m_pop & ~m_valid) == 2'b00 && (!m_pop[1] || m_pop[0]))
  else $error("line popped from an empty queue");

endmodule

bind tmx_dma_rd_lbuf tmx_dma_rd_lbuf_sva #(
    .DEPTH(DEPTH)
) u_tmx_dma_rd_lbuf_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .flush  (flush),
    .count  (count),
    .s_push (s_push),
    .s_room (s_room),
    .m_valid(m_valid),
    .m_pop  (m_pop)
);

// Tap-major im2col pieces and runs
module tmx_dma_rd_cv_sva (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire m_piece_valid,
    input wire m_piece_ready,
    input wire m_run_valid,
    input wire m_run_ready,
    input wire [11:0] m_run_bytes,
    input wire pend_tap,
    input wire pend_zero,
    input wire [11:0] pend_bytes,
    input wire keep,
    input wire run_out,
    input wire run_join,
    input wire [3:0] run_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush); a_tap_lines :
  assert property (m_piece_valid && pend_tap |-> (pend_bytes[4:0] == 5'd0) && (pend_bytes != 12'd0))
  else $error("tap-major piece is not whole lines");
  a_tap_run_len :
  assert property (m_run_valid && pend_tap |-> (m_run_bytes != 12'd0) && (m_run_bytes <= 12'd2048))
  else $error("tap-major run empty or longer than 2 KB");
  a_keep_inside :
  assert property (m_piece_valid && keep |-> !run_out && !pend_zero)
  else $error("the last piece of a run keeps its beat");
  a_run_pair :
  assert property (m_run_valid && m_run_ready |-> m_piece_valid && m_piece_ready)
  else $error("run sent without its last piece");

  c_keep :
  cover property (m_piece_valid && m_piece_ready && keep);
  c_join_next_beat :
  cover property (m_piece_valid && m_piece_ready && run_join && !keep);
  c_run_full :
  cover property (m_run_valid && m_run_ready && pend_tap && (run_count == 4'd15));

endmodule

bind tmx_dma_rd_cv_merge tmx_dma_rd_cv_sva u_tmx_dma_rd_cv_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .m_piece_valid(m_piece_valid),
    .m_piece_ready(m_piece_ready),
    .m_run_valid  (m_run_valid),
    .m_run_ready  (m_run_ready),
    .m_run_bytes  (m_run_bytes),
    .pend_tap     (pend_tap_reg),
    .pend_zero    (pend_zero_reg),
    .pend_bytes   (pend_bytes_reg),
    .keep         (keep),
    .run_out      (run_out),
    .run_join     (run_join),
    .run_count    (run_count_reg)
);
