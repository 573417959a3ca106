// DMA write path. Store commands queue on their own FIFO, one packer turns
// output rows into aligned beats and burst descriptors, and a second packer does
// the same for the MX scale records of blocks that have them. The two packers'
// bursts get their addresses in block order, and a burst's address is issued
// only once all of its beats sit in its beat buffer, so W never waits on
// tmx_post. At most four bursts are in flight and their write responses come
// back in order on the store ID. A block is done when the responses to its last
// data burst and its last scale burst are both back. A SEM_SIGNAL word goes out
// as a single-beat burst on its own ID, slotted into the address order, and its
// beat is sent when the data channel reaches it.
module tmx_dma_wr #(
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
    s_st_valid,
    s_st_ready,
    s_st_cmd,
    m_st_done_valid,
    m_st_done_job,
    s_out_valid,
    s_out_ready,
    s_out_data,
    s_out_bytes,
    s_out_last,
    s_sout_valid,
    s_sout_ready,
    s_sout_data,
    s_sout_count,
    s_sem_valid,
    s_sem_ready,
    s_sem_job,
    s_sem_addr,
    s_sem_data,
    m_sem_done_valid,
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

  localparam integer BEAT_AW = AXI_AW - 6;
  localparam integer B_ADDR = 0;
  localparam integer B_LEN = B_ADDR + BEAT_AW;
  localparam integer B_JOB = B_LEN + 4;
  localparam integer B_LAST = B_JOB + JOB_W;
  localparam integer BURST_W = B_LAST + 1;

  localparam integer CMD_DEPTH = 4;
  localparam integer SCMD_DEPTH = 4;
  localparam integer BLOCK_DEPTH = 8;
  localparam integer MAX_WRITES = 4;
  localparam integer SLOT_W = 2;

  // The scale packer's burst queue is twice as deep as the data packer's to
  // avoid a deadlock. A later block's scale bursts wait for the block ahead,
  // whose last row can still be inside tmx_post while up to 32 / (2 * LANES)
  // + 4 later scale records come out. The scale packer takes 16 of them
  // before it refuses one and tmx_post holds two more, enough for LANES >= 2.
  localparam integer SCALE_BURSTS = 16;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire sleep;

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

  input wire s_st_valid;
  output wire s_st_ready;
  input wire [SCMD_W-1:0] s_st_cmd;
  output wire m_st_done_valid;
  output wire [JOB_W-1:0] m_st_done_job;

  input wire s_out_valid;
  output wire s_out_ready;
  input wire [511:0] s_out_data;
  input wire [6:0] s_out_bytes;
  input wire s_out_last;

  input wire s_sout_valid;
  output wire s_sout_ready;
  input wire [SOUT_W-1:0] s_sout_data;
  input wire [SOUT_CNT_W-1:0] s_sout_count;

  input wire s_sem_valid;
  output wire s_sem_ready;
  input wire [JOB_W-1:0] s_sem_job;
  input wire [AXI_AW-1:0] s_sem_addr;
  input wire [31:0] s_sem_data;
  output wire m_sem_done_valid;

  output wire m_err_valid;
  output wire [ERR_W-1:0] m_err_code;
  output wire [JOB_W-1:0] m_err_job;
  output wire [39:0] m_err_addr;

  input wire drain_active;
  input wire [JOB_W-1:0] drain_job;
  input wire [JOB_W-1:0] oldest_job;
  output wire quiet;

  // Jobs from the drained one on, ordered from the oldest job in flight
  function automatic is_dropped;
    input active;
    input [JOB_W-1:0] job;
    input [JOB_W-1:0] first;
    input [JOB_W-1:0] oldest;
    reg [JOB_W-1:0] job_age;
    reg [JOB_W-1:0] first_age;
    begin
      job_age = job - oldest;
      first_age = first - oldest;
      is_dropped = active && (job_age >= first_age);
    end
  endfunction

  // Jobs stop at their own write error, ahead of the drain that tmx_cmd
  // starts in answer, so a later job's block cannot report done in between.
  // The first stopped job is the older of the local stop and the drain.
  reg stop_valid_reg;
  reg [JOB_W-1:0] stop_job_reg;

  wire [JOB_W-1:0] stop_age = stop_job_reg - oldest_job;
  wire [JOB_W-1:0] drain_age = drain_job - oldest_job;
  wire stop_any = drain_active || stop_valid_reg;
  wire [JOB_W-1:0] first_job = (drain_active && (!stop_valid_reg || (drain_age <= stop_age))) ?
      drain_job : stop_job_reg;

  // The packers see the stop one cycle late, which keeps the job comparison
  // off their ready outputs. A row they take in that cycle only adds beats
  // and bursts of a stopped job to the queues, and address issue, strobes
  // and done use the stop above without delay.
  reg pack_stop_reg;
  reg [JOB_W-1:0] pack_first_reg;
  reg [JOB_W-1:0] pack_oldest_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pack_stop_reg   <= 1'b0;
      pack_first_reg  <= {JOB_W{1'b0}};
      pack_oldest_reg <= {JOB_W{1'b0}};
    end else begin
      pack_stop_reg   <= stop_any;
      pack_first_reg  <= first_job;
      pack_oldest_reg <= oldest_job;
    end
  end

  // Store command queue
  wire cmd_in_ready;
  wire cmd_valid;
  wire cmd_ready;
  wire [SCMD_W-1:0] cmd_data;
  wire [$clog2(CMD_DEPTH):0] unused_cmd_count;

  // A command enters the data queue, the scale queue (when the block has MX
  // scales) and the block queue in the same cycle, so the two packers run
  // on their own from then on
  wire st_scale = s_st_cmd[S_SCALE];
  wire scmd_room;
  wire block_room;
  wire order_room;
  wire side_room = block_room && order_room && (scmd_room || !st_scale);
  wire st_take = s_st_valid && s_st_ready;

  assign s_st_ready = rst_n && cmd_in_ready && side_room && !flush;

  tmx_fifo #(
      .WIDTH(SCMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(s_st_valid && side_room),
      .s_ready(cmd_in_ready),
      .s_data (s_st_cmd),
      .m_valid(cmd_valid),
      .m_ready(cmd_ready),
      .m_data (cmd_data),
      .count  (unused_cmd_count)
  );

  // Scale rows: one record per output row at the scale address and stride
  reg [SCMD_W-1:0] scale_cmd;
  always @* begin
    scale_cmd = s_st_cmd;
    scale_cmd[S_ADDR+:AXI_AW] = s_st_cmd[S_SADDR+:AXI_AW];
    scale_cmd[S_STRIDE+:32] = s_st_cmd[S_SSTRIDE+:32];
  end

  wire scmd_valid;
  wire scmd_ready;
  wire [SCMD_W-1:0] scmd_data;
  wire [$clog2(SCMD_DEPTH):0] unused_scmd_count;

  tmx_fifo #(
      .WIDTH(SCMD_W),
      .DEPTH(SCMD_DEPTH)
  ) u_scmd_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(st_take && st_scale),
      .s_ready(scmd_room),
      .s_data (scale_cmd),
      .m_valid(scmd_valid),
      .m_ready(scmd_ready),
      .m_data (scmd_data),
      .count  (unused_scmd_count)
  );

  // Blocks in store order, with their scale mark
  wire block_valid;
  wire block_pop;
  wire [JOB_W:0] block_head;
  wire [$clog2(BLOCK_DEPTH):0] unused_block_count;

  tmx_fifo #(
      .WIDTH(JOB_W + 1),
      .DEPTH(BLOCK_DEPTH)
  ) u_block_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(st_take),
      .s_ready(block_room),
      .s_data ({st_scale, s_st_cmd[S_JOB+:JOB_W]}),
      .m_valid(block_valid),
      .m_ready(block_pop),
      .m_data (block_head),
      .count  (unused_block_count)
  );

  // Blocks whose bursts have not all had their address, with their scale mark
  wire order_valid;
  wire order_pop;
  wire order_scale;
  wire [$clog2(BLOCK_DEPTH):0] unused_order_count;

  tmx_fifo #(
      .WIDTH(1),
      .DEPTH(BLOCK_DEPTH)
  ) u_order_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(st_take),
      .s_ready(order_room),
      .s_data (st_scale),
      .m_valid(order_valid),
      .m_ready(order_pop),
      .m_data (order_scale),
      .count  (unused_order_count)
  );

  // Data and scale packers with their beat and burst queues
  wire               out_ready;
  wire               beat_valid;
  wire               beat_pop;
  wire [ AXI_DW-1:0] beat_data;
  wire [ AXI_SW-1:0] beat_strb;
  wire               burst_valid;
  wire               burst_pop;
  wire [BURST_W-1:0] burst_head;

  assign s_out_ready = rst_n && out_ready;

  tmx_dma_wr_pack #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .sleep        (sleep),
      .s_cmd_valid  (cmd_valid),
      .s_cmd_ready  (cmd_ready),
      .s_cmd        (cmd_data),
      .s_out_valid  (s_out_valid),
      .s_out_ready  (out_ready),
      .s_out_data   (s_out_data),
      .s_out_bytes  (s_out_bytes),
      .s_out_last   (s_out_last),
      .m_beat_valid (beat_valid),
      .m_beat_ready (beat_pop),
      .m_beat_data  (beat_data),
      .m_beat_strb  (beat_strb),
      .m_burst_valid(burst_valid),
      .m_burst_ready(burst_pop),
      .m_burst      (burst_head),
      .drain_active (pack_stop_reg),
      .drain_job    (pack_first_reg),
      .oldest_job   (pack_oldest_reg)
  );

  wire               sout_ready;
  wire               sbeat_valid;
  wire               sbeat_pop;
  wire [ AXI_DW-1:0] sbeat_data;
  wire [ AXI_SW-1:0] sbeat_strb;
  wire               sburst_valid;
  wire               sburst_pop;
  wire [BURST_W-1:0] sburst_head;

  assign s_sout_ready = rst_n && sout_ready;

  tmx_dma_wr_pack #(
      .LANES      (LANES),
      .SPM_KB     (SPM_KB),
      .IN_W       (SOUT_W),
      .BURST_DEPTH(SCALE_BURSTS)
  ) u_scale_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .sleep        (sleep),
      .s_cmd_valid  (scmd_valid),
      .s_cmd_ready  (scmd_ready),
      .s_cmd        (scmd_data),
      .s_out_valid  (s_sout_valid),
      .s_out_ready  (sout_ready),
      .s_out_data   (s_sout_data),
      .s_out_bytes  ({{(7 - SOUT_CNT_W) {1'b0}}, s_sout_count}),
      .s_out_last   (1'b1),
      .m_beat_valid (sbeat_valid),
      .m_beat_ready (sbeat_pop),
      .m_beat_data  (sbeat_data),
      .m_beat_strb  (sbeat_strb),
      .m_burst_valid(sburst_valid),
      .m_burst_ready(sburst_pop),
      .m_burst      (sburst_head),
      .drain_active (pack_stop_reg),
      .drain_job    (pack_first_reg),
      .oldest_job   (pack_oldest_reg)
  );

  // Semaphore write: queued until its address goes out, then out until
  // its response. A queued write of a stopped job is dropped unsent.
  reg sem_queued_reg;
  reg sem_out_reg;
  reg sem_beat_reg;
  reg [SLOT_W:0] sem_place_reg;
  reg [JOB_W-1:0] sem_job_reg;
  reg [AXI_AW-1:2] sem_addr_reg;
  reg [31:0] sem_data_reg;
  reg sem_done_reg;

  wire sem_drop = is_dropped(stop_any, sem_job_reg, first_job, oldest_job);
  wire sem_ok = sem_queued_reg && !sem_drop;

  assign s_sem_ready = rst_n && !flush && !sem_queued_reg && !sem_out_reg;
  wire sem_take = s_sem_valid && s_sem_ready;
  wire unused_sem_align = ^s_sem_addr[1:0];

  // Issue order. The head block's data bursts may go while order_data_reg
  // is set and its scale bursts while order_scale_reg is set. Each flag
  // clears as the block's last burst from that packer is loaded, and the
  // next block moves up in the same cycle.
  reg order_data_reg;
  reg order_scale_reg;

  // Address source. The semaphore write goes first, data and scale bursts of
  // the head block take turns when both are ready, and a stopped job's burst
  // is never picked.
  wire data_drop = is_dropped(stop_any, burst_head[B_JOB+:JOB_W], first_job, oldest_job);
  wire scale_drop = is_dropped(stop_any, sburst_head[B_JOB+:JOB_W], first_job, oldest_job);
  wire data_ok = burst_valid && order_data_reg && !data_drop;
  wire scale_ok = sburst_valid && order_scale_reg && !scale_drop;
  reg last_scale_reg;
  wire pick_sem = sem_ok;
  wire pick_scale = !pick_sem && scale_ok && (!data_ok || !last_scale_reg);
  wire [BURST_W-1:0] pick_burst = pick_scale ? sburst_head : burst_head;

  // Bursts in flight, from address issue to write response
  reg [BEAT_AW-1:0] slot_addr_reg[0:MAX_WRITES-1];
  reg [3:0] slot_len_reg[0:MAX_WRITES-1];
  reg [JOB_W-1:0] slot_job_reg[0:MAX_WRITES-1];
  reg [MAX_WRITES-1:0] slot_last_reg;
  reg [MAX_WRITES-1:0] slot_src_reg;
  reg [SLOT_W:0] issue_ptr_reg;
  reg [SLOT_W:0] data_ptr_reg;
  reg [SLOT_W:0] resp_ptr_reg;

  wire [SLOT_W:0] in_flight = issue_ptr_reg - resp_ptr_reg;
  wire data_owed = (data_ptr_reg != issue_ptr_reg);

  // Address channel
  reg aw_valid_reg;
  reg aw_sem_reg;
  reg [BEAT_AW-1:0] aw_addr_reg;
  reg [3:0] aw_len_reg;
  reg [JOB_W-1:0] aw_job_reg;
  reg aw_last_reg;
  reg aw_src_reg;

  wire aw_take = aw_valid_reg && m_axi_awready;
  wire aw_store_take = aw_take && !aw_sem_reg;
  // A store response frees its slot for an address in the same cycle. At a
  // 48-cycle response four bursts of one output row each bound the store
  // rate, so every cycle of the round trip counts.
  wire b_take = m_axi_bvalid && m_axi_bready && (m_axi_bid == AXI_ID_STORE) && (in_flight != 0);
  wire [SLOT_W:0] committed = in_flight + {{SLOT_W{1'b0}}, aw_valid_reg} +
      {{SLOT_W{1'b0}}, sem_out_reg} - {{SLOT_W{1'b0}}, b_take};
  wire aw_room = (committed < MAX_WRITES[SLOT_W:0]);
  wire aw_load = (sem_ok || data_ok || scale_ok) && (!aw_valid_reg || m_axi_awready) && aw_room;

  // A burst of a stopped job that never got its address is not sent. It and
  // its beats wait for the flush, and every burst behind it is stopped too.
  assign burst_pop  = aw_load && !pick_sem && !pick_scale;
  assign sburst_pop = aw_load && pick_scale;

  wire data_open = order_data_reg && !(burst_pop && burst_head[B_LAST]);
  wire scale_open = order_scale_reg && !(sburst_pop && sburst_head[B_LAST]);
  assign order_pop = order_valid && !data_open && !scale_open;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      order_data_reg  <= 1'b0;
      order_scale_reg <= 1'b0;
    end else if (order_pop) begin
      order_data_reg  <= 1'b1;
      order_scale_reg <= order_scale;
    end else begin
      order_data_reg  <= data_open;
      order_scale_reg <= scale_open;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      aw_valid_reg   <= 1'b0;
      aw_sem_reg     <= 1'b0;
      aw_addr_reg    <= {BEAT_AW{1'b0}};
      aw_len_reg     <= 4'd0;
      aw_job_reg     <= {JOB_W{1'b0}};
      aw_last_reg    <= 1'b0;
      aw_src_reg     <= 1'b0;
      last_scale_reg <= 1'b0;
    end else begin
      if (aw_load && pick_sem) begin
        aw_valid_reg <= 1'b1;
        aw_sem_reg   <= 1'b1;
        aw_addr_reg  <= sem_addr_reg[AXI_AW-1:6];
        aw_len_reg   <= 4'd0;
        aw_job_reg   <= sem_job_reg;
        aw_last_reg  <= 1'b0;
        aw_src_reg   <= 1'b0;
      end else if (aw_load) begin
        aw_valid_reg   <= 1'b1;
        aw_sem_reg     <= 1'b0;
        aw_addr_reg    <= pick_burst[B_ADDR+:BEAT_AW];
        aw_len_reg     <= pick_burst[B_LEN+:4];
        aw_job_reg     <= pick_burst[B_JOB+:JOB_W];
        aw_last_reg    <= pick_burst[B_LAST];
        aw_src_reg     <= pick_scale;
        last_scale_reg <= pick_scale;
      end else if (aw_take) begin
        aw_valid_reg <= 1'b0;
      end
    end
  end

  // The valids are gated with rst_n because the flops clear only at the
  // first edge of reset
  assign m_axi_awvalid = aw_valid_reg && rst_n;
  assign m_axi_awid    = aw_sem_reg ? AXI_ID_SEM : AXI_ID_STORE;
  assign m_axi_awaddr  = {aw_addr_reg, 6'd0};
  assign m_axi_awlen   = {4'd0, aw_len_reg};
  assign m_axi_awsize  = 3'd6;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;

  // Write data channel. The semaphore beat goes out once every store burst
  // issued ahead of it has sent its beats, which keeps W in address order.
  wire [SLOT_W-1:0] data_slot = data_ptr_reg[SLOT_W-1:0];
  wire slot_drop = is_dropped(stop_any, slot_job_reg[data_slot], first_job, oldest_job);
  wire slot_scale = slot_src_reg[data_slot];
  wire beat_valid_any = slot_scale ? sbeat_valid : beat_valid;
  wire [AXI_DW-1:0] beat_pick_data = slot_scale ? sbeat_data : beat_data;
  wire [AXI_SW-1:0] beat_pick_strb = slot_scale ? sbeat_strb : beat_strb;
  wire sem_turn = sem_beat_reg && (data_ptr_reg == sem_place_reg);

  reg w_valid_reg;
  reg [AXI_DW-1:0] w_data_reg;
  reg [AXI_SW-1:0] w_strb_reg;
  reg w_last_reg;
  reg [3:0] w_beat_reg;

  wire w_free = !w_valid_reg || m_axi_wready;
  wire w_load_sem = sem_turn && w_free;
  wire w_load = !sem_turn && data_owed && beat_valid_any && w_free;
  wire w_load_last = (w_beat_reg == slot_len_reg[data_slot]);

  assign beat_pop  = w_load && !slot_scale;
  assign sbeat_pop = w_load && slot_scale;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      w_valid_reg  <= 1'b0;
      w_last_reg   <= 1'b0;
      w_beat_reg   <= 4'd0;
      data_ptr_reg <= {(SLOT_W + 1) {1'b0}};
    end else begin
      if (w_load_sem) begin
        w_valid_reg <= 1'b1;
        w_last_reg  <= 1'b1;
      end else if (w_load) begin
        w_valid_reg <= 1'b1;
        w_last_reg  <= w_load_last;
        if (w_load_last) begin
          w_beat_reg   <= 4'd0;
          data_ptr_reg <= data_ptr_reg + 1'b1;
        end else begin
          w_beat_reg <= w_beat_reg + 4'd1;
        end
      end else if (m_axi_wready) begin
        w_valid_reg <= 1'b0;
      end
    end
  end

  // Strobes of a dropped job's beats are cleared as each beat is loaded, so
  // the payload stays stable while the beat waits for wready. The semaphore
  // value is repeated in every word and strobed in its own.
  wire [AXI_SW-1:0] sem_strb = {{(AXI_SW - 4) {1'b0}}, 4'hf} << {sem_addr_reg[5:2], 2'b00};

  always @(posedge clk) begin
    if (w_load_sem) begin
      w_data_reg <= {(AXI_DW / 32) {sem_data_reg}};
      w_strb_reg <= sem_drop ? {AXI_SW{1'b0}} : sem_strb;
    end else if (w_load) begin
      w_data_reg <= beat_pick_data;
      w_strb_reg <= slot_drop ? {AXI_SW{1'b0}} : beat_pick_strb;
    end
  end

  assign m_axi_wvalid = w_valid_reg && rst_n;
  assign m_axi_wdata  = w_data_reg;
  assign m_axi_wstrb  = w_strb_reg;
  assign m_axi_wlast  = w_last_reg;

  // Slot table
  wire [SLOT_W-1:0] issue_slot = issue_ptr_reg[SLOT_W-1:0];
  wire [SLOT_W-1:0] resp_slot = resp_ptr_reg[SLOT_W-1:0];

  always @(posedge clk) begin
    if (aw_store_take) begin
      slot_addr_reg[issue_slot] <= aw_addr_reg;
      slot_len_reg[issue_slot]  <= aw_len_reg;
      slot_job_reg[issue_slot]  <= aw_job_reg;
    end
  end

  // Write responses. Store bursts answer in order on their ID, and the
  // semaphore write on its own.
  wire sem_resp = m_axi_bvalid && m_axi_bready && (m_axi_bid == AXI_ID_SEM) && sem_out_reg &&
      !sem_beat_reg;
  wire [JOB_W-1:0] resp_job = slot_job_reg[resp_slot];
  wire resp_drop = is_dropped(stop_any, resp_job, first_job, oldest_job);
  wire resp_error = m_axi_bresp[1];
  wire store_fail = b_take && resp_error && !resp_drop;
  wire sem_fail = sem_resp && resp_error && !sem_drop;

  wire local_stop = store_fail || sem_fail;
  wire [JOB_W-1:0] local_job = sem_resp ? sem_job_reg : resp_job;

  // Semaphore state
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sem_queued_reg <= 1'b0;
      sem_out_reg    <= 1'b0;
      sem_beat_reg   <= 1'b0;
      sem_place_reg  <= {(SLOT_W + 1) {1'b0}};
      sem_job_reg    <= {JOB_W{1'b0}};
      sem_addr_reg   <= {(AXI_AW - 2) {1'b0}};
      sem_data_reg   <= 32'd0;
    end else begin
      if (sem_take) begin
        sem_queued_reg <= 1'b1;
        sem_job_reg    <= s_sem_job;
        sem_addr_reg   <= s_sem_addr[AXI_AW-1:2];
        sem_data_reg   <= s_sem_data;
      end else if ((aw_load && pick_sem) || (sem_queued_reg && sem_drop)) begin
        sem_queued_reg <= 1'b0;
      end
      if (aw_take && aw_sem_reg) begin
        sem_out_reg   <= 1'b1;
        sem_beat_reg  <= 1'b1;
        sem_place_reg <= issue_ptr_reg;
      end else begin
        if (w_load_sem) begin
          sem_beat_reg <= 1'b0;
        end
        if (sem_resp) begin
          sem_out_reg <= 1'b0;
        end
      end
    end
  end

  reg err_valid_reg;
  reg [ERR_W-1:0] err_code_reg;
  reg [JOB_W-1:0] err_job_reg;
  reg [AXI_AW-1:0] err_addr_reg;
  reg done_valid_reg;
  reg [JOB_W-1:0] done_job_reg;

  // Last-burst responses not yet matched to a block, per source. Each source
  // finishes its blocks in order, so the head block is done once its data
  // and, if it has scales, its scale count are both above zero.
  reg [3:0] data_ends_reg;
  reg [3:0] scale_ends_reg;
  wire resp_end = b_take && !resp_error && slot_last_reg[resp_slot] && !resp_drop;
  wire data_end = resp_end && !slot_src_reg[resp_slot];
  wire scale_end = resp_end && slot_src_reg[resp_slot];
  wire block_scale = block_head[JOB_W];
  wire [JOB_W-1:0] block_job = block_head[JOB_W-1:0];
  wire block_drop = is_dropped(stop_any, block_job, first_job, oldest_job);
  assign block_pop = block_valid && !block_drop && (data_ends_reg != 4'd0) &&
      (!block_scale || (scale_ends_reg != 4'd0));

  // Held high outside reset. A response on another ID, or with nothing in
  // flight, is not ours and is ignored.
  assign m_axi_bready = rst_n;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      issue_ptr_reg  <= {(SLOT_W + 1) {1'b0}};
      resp_ptr_reg   <= {(SLOT_W + 1) {1'b0}};
      slot_last_reg  <= {MAX_WRITES{1'b0}};
      stop_valid_reg <= 1'b0;
      stop_job_reg   <= {JOB_W{1'b0}};
      err_valid_reg  <= 1'b0;
      err_code_reg   <= ERR_NONE;
      err_job_reg    <= {JOB_W{1'b0}};
      err_addr_reg   <= {AXI_AW{1'b0}};
      done_valid_reg <= 1'b0;
      done_job_reg   <= {JOB_W{1'b0}};
      sem_done_reg   <= 1'b0;
      slot_src_reg   <= {MAX_WRITES{1'b0}};
      data_ends_reg  <= 4'd0;
      scale_ends_reg <= 4'd0;
    end else begin
      err_valid_reg  <= 1'b0;
      done_valid_reg <= block_pop;
      done_job_reg   <= block_job;
      sem_done_reg   <= sem_resp && !resp_error && !sem_drop;
      data_ends_reg  <= data_ends_reg + {3'd0, data_end} - {3'd0, block_pop};
      scale_ends_reg <= scale_ends_reg + {3'd0, scale_end} - {3'd0, block_pop && block_scale};
      if (aw_store_take) begin
        issue_ptr_reg <= issue_ptr_reg + 1'b1;
        slot_last_reg[issue_slot] <= aw_last_reg;
        slot_src_reg[issue_slot] <= aw_src_reg;
      end
      if (b_take) begin
        resp_ptr_reg <= resp_ptr_reg + 1'b1;
      end

      // Only the first error of a job still running is reported
      if (local_stop) begin
        stop_valid_reg <= 1'b1;
        stop_job_reg <= local_job;
        err_valid_reg <= 1'b1;
        err_code_reg <= (m_axi_bresp == AXI_RESP_DECERR) ? ERR_WR_DECERR : ERR_WR_SLVERR;
        err_job_reg <= local_job;
        err_addr_reg <= sem_resp ? {sem_addr_reg, 2'b00} : {slot_addr_reg[resp_slot], 6'd0};
      end
    end
  end

  assign m_err_valid = err_valid_reg;
  assign m_err_code = err_code_reg;
  assign m_err_job = err_job_reg;
  assign m_err_addr = err_addr_reg;
  assign m_st_done_valid = done_valid_reg;
  assign m_st_done_job = done_job_reg;
  assign m_sem_done_valid = sem_done_reg;

  // A semaphore write counts until its done pulse has gone out
  assign quiet = !aw_valid_reg && !w_valid_reg && (in_flight == 0) && !sem_queued_reg &&
      !sem_out_reg && !sem_done_reg;

endmodule
