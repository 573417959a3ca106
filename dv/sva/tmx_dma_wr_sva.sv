// Checks on the DMA write path, bound into every test
module tmx_dma_wr_sva #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    flush,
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
    s_out_valid,
    s_out_ready,
    s_out_bytes,
    s_out_last,
    s_sout_valid,
    s_sout_ready,
    s_sout_count,
    m_st_done_valid,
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
    data_ends_reg,
    scale_ends_reg,
    aw_src_reg,
    aw_last_reg,
    quiet
);

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire m_axi_awvalid;
  input wire m_axi_awready;
  input wire [3:0] m_axi_awid;
  input wire [39:0] m_axi_awaddr;
  input wire [7:0] m_axi_awlen;
  input wire [2:0] m_axi_awsize;
  input wire [1:0] m_axi_awburst;
  input wire [3:0] m_axi_awcache;
  input wire [2:0] m_axi_awprot;
  input wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [511:0] m_axi_wdata;
  input wire [63:0] m_axi_wstrb;
  input wire m_axi_wlast;
  input wire m_axi_bvalid;
  input wire m_axi_bready;
  input wire [3:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire s_st_valid;
  input wire s_st_ready;
  input wire [SCMD_W-1:0] s_st_cmd;
  input wire s_out_valid;
  input wire s_out_ready;
  input wire [6:0] s_out_bytes;
  input wire s_out_last;
  input wire s_sout_valid;
  input wire s_sout_ready;
  input wire [SOUT_CNT_W-1:0] s_sout_count;
  input wire m_st_done_valid;
  input wire s_sem_valid;
  input wire s_sem_ready;
  input wire [JOB_W-1:0] s_sem_job;
  input wire [AXI_AW-1:0] s_sem_addr;
  input wire [31:0] s_sem_data;
  input wire m_sem_done_valid;
  input wire m_err_valid;
  input wire [ERR_W-1:0] m_err_code;
  input wire [JOB_W-1:0] m_err_job;
  input wire [AXI_AW-1:0] m_err_addr;
  input wire drain_active;
  input wire [JOB_W-1:0] drain_job;
  input wire [JOB_W-1:0] oldest_job;
  input wire [3:0] data_ends_reg;
  input wire [3:0] scale_ends_reg;
  input wire aw_src_reg;
  input wire aw_last_reg;
  input wire quiet;

  localparam integer MAX_WRITES = 4;

  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire w_take = m_axi_wvalid && m_axi_wready;
  wire b_store = m_axi_bvalid && m_axi_bready && (m_axi_bid == AXI_ID_STORE);
  wire b_sem = m_axi_bvalid && m_axi_bready && (m_axi_bid == AXI_ID_SEM);
  wire b_take = b_store || b_sem;
  wire sem_take = s_sem_valid && s_sem_ready;
  wire cmd_take = s_st_valid && s_st_ready;
  wire out_take = s_out_valid && s_out_ready;

  // Bursts between address and response, and the beats each one owes
  int unsigned aw_count;
  int unsigned b_count;
  int unsigned w_bursts;
  int unsigned w_beat;
  bit [7:0] len_fifo[0:15];
  bit sem_fifo[0:15];

  // Semaphore write as accepted, and its bursts between address and response
  bit [JOB_W-1:0] sem_job_q;
  bit [AXI_AW-1:0] sem_addr_q;
  bit [31:0] sem_data_q;
  int unsigned sem_out;

  // Store commands and the bytes of the row being received
  bit [LBYTES_W-1:0] cmd_bytes[$];
  bit [LROWS_W-1:0] cmd_rows[$];
  int unsigned row_bytes;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      aw_count <= 0;
      b_count <= 0;
      w_bursts <= 0;
      w_beat <= 0;
      row_bytes <= 0;
      sem_out <= 0;
      cmd_bytes.delete();
      cmd_rows.delete();
    end else begin
      if (aw_take) begin
        len_fifo[aw_count[3:0]] <= m_axi_awlen;
        sem_fifo[aw_count[3:0]] <= (m_axi_awid == AXI_ID_SEM);
        aw_count <= aw_count + 1;
      end
      if (sem_take) begin
        sem_job_q  <= s_sem_job;
        sem_addr_q <= s_sem_addr;
        sem_data_q <= s_sem_data;
      end
      sem_out <= sem_out + ((aw_take && m_axi_awid == AXI_ID_SEM) ? 1 : 0) - (b_sem ? 1 : 0);
      if (b_take) begin
        b_count <= b_count + 1;
      end
      if (w_take) begin
        if (m_axi_wlast) begin
          w_bursts <= w_bursts + 1;
          w_beat   <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      if (cmd_take) begin
        cmd_bytes.push_back(s_st_cmd[S_BYTES+:LBYTES_W]);
        cmd_rows.push_back(s_st_cmd[S_ROWS+:LROWS_W]);
      end
      if (out_take && cmd_bytes.size() != 0) begin
        if (s_out_last) begin
          row_bytes <= 0;
          if (cmd_rows[0] == 1) begin
            void'(cmd_bytes.pop_front());
            void'(cmd_rows.pop_front());
          end else begin
            cmd_rows[0] = cmd_rows[0] - 1'b1;
          end
        end else begin
          row_bytes <= row_bytes + s_out_bytes;
        end
      end
    end
  end

  // Block order of store bursts. Blocks are numbered as their commands are
  // taken. A data burst belongs to the block after the last one whose final
  // data burst has had its address, and a scale burst to the first block
  // with scales after the last one whose final scale burst has.
  localparam integer ORDER_SPAN = 64;
  bit block_marks[0:ORDER_SPAN-1];
  int unsigned blocks_in;
  int unsigned data_block;
  int unsigned scale_from;

  function automatic int unsigned first_scale_block(int unsigned from, int unsigned limit);
    for (int unsigned b = from; b < limit; b++) begin
      if (block_marks[b%ORDER_SPAN]) return b;
    end
    return limit;
  endfunction

  wire store_aw = aw_take && (m_axi_awid == AXI_ID_STORE);
  wire [31:0] scale_block = first_scale_block(scale_from, blocks_in);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      blocks_in  <= 0;
      data_block <= 0;
      scale_from <= 0;
    end else begin
      if (cmd_take) begin
        block_marks[blocks_in%ORDER_SPAN] <= s_st_cmd[S_SCALE];
        blocks_in <= blocks_in + 1;
      end
      if (store_aw && aw_last_reg && !aw_src_reg) data_block <= data_block + 1;
      if (store_aw && aw_last_reg && aw_src_reg) scale_from <= scale_block + 1;
    end
  end

  wire [7:0] w_len = len_fifo[w_bursts[3:0]];
  wire in_flight_ok = (aw_count - b_count) <= MAX_WRITES;

  // Address channel
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awaddr, m_axi_awlen, m_axi_awid, m_axi_awsize, m_axi_awburst,
               m_axi_awcache, m_axi_awprot}
  ));

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> (m_axi_awid == AXI_ID_STORE || m_axi_awid == AXI_ID_SEM) &&
      m_axi_awsize == 3'd6 &&
      m_axi_awburst == 2'b01 && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000 &&
      m_axi_awaddr[5:0] == 6'd0 && m_axi_awlen <= 8'd15);

  a_aw_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:6]} + {1'b0, m_axi_awlen[5:0]}) <= 7'd63);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || flush) in_flight_ok);

  // A burst goes out only once every burst of the blocks ahead of its own
  // has had its address
  a_block_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    store_aw |-> aw_src_reg ? (scale_block < blocks_in && data_block >= scale_block) :
      (data_block < blocks_in && scale_block >= data_block));

  // Write data channel
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    m_axi_wvalid |-> w_bursts < aw_count);

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    m_axi_wvalid |-> m_axi_wlast == (w_beat == w_len));

  // Responses come only for bursts whose data has been sent
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n || flush) b_take |-> b_count < w_bursts);

  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    quiet |-> !m_axi_awvalid && !m_axi_wvalid && aw_count == b_count && sem_out == 0);

  // Semaphore write: one single-beat burst at the beat of its word, one at a
  // time, with exactly the word's strobes or none in a drain
  wire [JOB_W-1:0] sem_age = sem_job_q - oldest_job;
  wire [JOB_W-1:0] drain_age = drain_job - oldest_job;
  wire sem_stopped = drain_active && (sem_age >= drain_age);
  wire w_sem = sem_fifo[w_bursts[3:0]];
  wire [63:0] sem_strb = 64'hf << {sem_addr_q[5:2], 2'b00};
  bit aw_held;
  always @(posedge clk) aw_held <= m_axi_awvalid && !m_axi_awready;
  wire new_aw = m_axi_awvalid && !aw_held;

  a_sem_aw :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    m_axi_awvalid && m_axi_awid == AXI_ID_SEM |->
      m_axi_awlen == 8'd0 && m_axi_awaddr == {sem_addr_q[AXI_AW-1:6], 6'd0});

  a_sem_one :
  assert property (@(posedge clk) disable iff (!rst_n || flush) sem_out <= 1);

  a_sem_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n || flush) sem_take |-> sem_out == 0);

  a_sem_beat :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    m_axi_wvalid && w_sem |-> m_axi_wlast && (m_axi_wstrb == 64'd0 ||
      (m_axi_wstrb == sem_strb && m_axi_wdata[{sem_addr_q[5:2], 5'd0}+:32] == sem_data_q)));

  a_sem_resp_expected :
  assert property (@(posedge clk) disable iff (!rst_n || flush) b_sem |-> sem_out != 0);

  // Done only on OKAY, and an error of a running write is reported with the
  // word address
  a_sem_done :
  assert property (@(posedge clk) disable iff (!rst_n || flush) $past(
      rst_n
  ) && m_sem_done_valid |-> $past(
      b_sem && !m_axi_bresp[1]
  ));

  a_sem_error :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    b_sem && m_axi_bresp[1] && !sem_stopped |=> m_err_valid &&
      m_err_code == ($past(
      m_axi_bresp
  ) == AXI_RESP_DECERR ? ERR_WR_DECERR : ERR_WR_SLVERR) && m_err_job == sem_job_q &&
      m_err_addr == {sem_addr_q[AXI_AW-1:2], 2'b00});

  // A stopped write gets no new address and no done
  a_sem_stopped_no_aw :
  assert property (@(posedge clk) disable iff (!rst_n || flush) $past(
      rst_n
  ) && new_aw && m_axi_awid == AXI_ID_SEM |-> !$past(
      sem_stopped
  ));

  a_sem_stopped_no_done :
  assert property (@(posedge clk) disable iff (!rst_n || flush) $past(
      rst_n
  ) && m_sem_done_valid |-> !$past(
      sem_stopped
  ));

  c_sem_between_stores :
  cover property (@(posedge clk) m_axi_wvalid && w_sem && aw_count > w_bursts + 1);

  // Ports closed in reset
  a_reset_closed :
  assert property (@(posedge clk)
    !rst_n |-> !s_st_ready && !s_out_ready && !s_sout_ready && !s_sem_ready);

  // Scale records as tmx_post promises them, and unmatched block ends that
  // never outnumber the blocks that can be queued
  a_sout_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n || flush) s_sout_valid |-> s_sout_count != 0);
  generate
    if ((1 << SOUT_CNT_W) - 1 > SOUT_BYTES) begin : g_sout_max
      a_sout_count :
      assert property (@(posedge clk) disable iff (!rst_n || flush)
        s_sout_valid |-> s_sout_count <= SOUT_BYTES);
    end
  endgenerate
  a_ends_bound :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    (data_ends_reg <= 4'd8) && (scale_ends_reg <= 4'd8));
  c_sout_refused :
  cover property (@(posedge clk) s_sout_valid && !s_sout_ready);

  // bready follows reset exactly
  a_bready :
  assert property (@(posedge clk) m_axi_bready == rst_n);

  // Valids low from the first cycle of reset and in the first cycle after it
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid);

  a_reset_exit :
  assert property (@(posedge clk) !rst_n |=> !m_axi_awvalid && !m_axi_wvalid);

  // Output rows as tmx_post promises them
  a_out_beat_bytes :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    s_out_valid |-> s_out_bytes != 0 && s_out_bytes <= 7'd64 && (s_out_last || s_out_bytes == 7'd64));

  a_out_row_length :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    out_take && s_out_last && cmd_bytes.size() != 0 |->
      row_bytes + s_out_bytes == cmd_bytes[0]);

endmodule

bind tmx_dma_wr tmx_dma_wr_sva #(
    .LANES (LANES),
    .SPM_KB(SPM_KB)
) u_sva (.*);

// Packer and burst queue invariants
module tmx_dma_wr_pack_sva #(
    parameter integer BEAT_AW = 34,
    parameter integer BURST_W = 43
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire emit,
    input wire beat_in_ready,
    input wire [63:0] emit_strb,
    input wire pend_valid_reg,
    input wire burst_in_ready,
    input wire [BURST_W-1:0] pend_reg,
    input wire burst_open_reg,
    input wire [BEAT_AW-1:0] burst_addr_reg,
    input wire [3:0] burst_len_reg,
    input wire [BEAT_AW-1:0] acc_addr_reg
);

  wire [5:0] burst_page_beat = pend_reg[5:0];
  wire [3:0] burst_len = pend_reg[BEAT_AW+:4];

  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) emit |-> beat_in_ready);

  // An all-zero beat would be sent outside a drain
  a_beat_strobed :
  assert property (@(posedge clk) disable iff (!rst_n || flush) emit |-> emit_strb != 0);

  a_beat_follows :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    emit && burst_open_reg |-> acc_addr_reg == burst_addr_reg + burst_len_reg + 1'b1);

  a_burst_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    pend_valid_reg && !burst_in_ready |=> pend_valid_reg && $stable(
      pend_reg
  ));

  a_burst_in_page :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    pend_valid_reg |-> {1'b0, burst_page_beat} + {3'b000, burst_len} <= 7'd63);

endmodule

// Address issue and data supply inside the write path
module tmx_dma_wr_flow_sva #(
    parameter integer SLOT_W = 2
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire [SLOT_W:0] committed,
    input wire data_owed,
    input wire beat_valid,
    input wire burst_valid,
    input wire sburst_valid,
    input wire order_data_reg,
    input wire order_scale_reg
);

  a_committed :
  assert property (@(posedge clk) disable iff (!rst_n || flush) committed <= 3'd4);

  // Every beat of a burst is buffered before its address goes out
  a_data_ready :
  assert property (@(posedge clk) disable iff (!rst_n || flush) data_owed |-> beat_valid);

  // Bursts held back for the other packer's bursts of the block ahead
  c_data_waits :
  cover property (@(posedge clk) burst_valid && !order_data_reg && order_scale_reg);
  c_scale_waits :
  cover property (@(posedge clk) sburst_valid && !order_scale_reg && order_data_reg);

endmodule

bind tmx_dma_wr_pack tmx_dma_wr_pack_sva #(
    .BEAT_AW(BEAT_AW),
    .BURST_W(BURST_W)
) u_pack_sva (.*);

bind tmx_dma_wr tmx_dma_wr_flow_sva #(
    .SLOT_W(SLOT_W)
) u_flow_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .committed      (committed),
    .data_owed      (data_owed),
    .beat_valid     (beat_valid_any),
    .burst_valid    (burst_valid),
    .sburst_valid   (sburst_valid),
    .order_data_reg (order_data_reg),
    .order_scale_reg(order_scale_reg)
);
