// Reads of the descriptor stream (AXI ID 0): descriptors, extension records
// and semaphore polls, one phase at a time. We sort each response into a
// checked descriptor, a record beat or a poll result, and name the failing
// address when a response errors or the descriptor is rejected. A drain
// withdraws a request that has not been granted, drops the responses still
// due and ends the phase in progress.
module tmx_cmd_fetch #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    launch,
    launch_addr,
    record_start,
    params_addr,
    reject_code,
    sem_wait_job,
    fence_flag,
    fetch_job,
    oldest_job,
    draining,
    drain_start,
    m_dsc_valid,
    m_dsc_ready,
    m_dsc_addr,
    s_dsc_valid,
    s_dsc_data,
    s_dsc_resp,
    busy,
    dsc_ok,
    rsp_fail,
    rsp_code,
    rsp_addr,
    record_phase,
    record_end,
    record,
    sem_done
);

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire launch;
  input wire [AXI_AW-1:0] launch_addr;
  input wire record_start;
  input wire [AXI_AW-1:0] params_addr;
  input wire [ERR_W-1:0] reject_code;
  input wire sem_wait_job;
  input wire fence_flag;
  input wire [JOB_W-1:0] fetch_job;
  input wire [JOB_W-1:0] oldest_job;
  input wire draining;
  input wire drain_start;

  output wire m_dsc_valid;
  input wire m_dsc_ready;
  output wire [AXI_AW-1:0] m_dsc_addr;
  input wire s_dsc_valid;
  input wire [DESC_W-1:0] s_dsc_data;
  input wire [1:0] s_dsc_resp;

  output wire busy;
  output wire dsc_ok;
  output wire rsp_fail;
  output wire [ERR_W-1:0] rsp_code;
  output wire [AXI_AW-1:0] rsp_addr;
  output wire record_phase;
  output wire record_end;
  output wire [DESC_W-1:0] record;
  output wire sem_done;

  // Request and responses due
  reg req_valid_reg;
  reg [1:0] rsp_pending_reg;
  reg [AXI_AW-1:0] dsc_addr_reg;

  // Extension record, one or two beats
  reg ext_phase_reg;
  reg ext_beat_reg;
  reg ext_two_reg;
  reg ext_sent_reg;
  reg [5:0] ext_shift_reg;
  reg [DESC_W-1:0] ext_low_reg;

  // Semaphore wait
  reg sem_phase_reg;
  reg sem_waiting_reg;
  reg sem_fence_reg;
  reg sem_done_reg;
  reg [6:0] sem_gap_reg;
  reg [AXI_AW-1:0] sem_addr_reg;
  reg [3:0] sem_word_reg;
  reg [31:0] sem_value_reg;
  reg [31:0] sem_mask_reg;

  // Response sorting
  wire rsp_wait = rsp_pending_reg != 2'd0;
  wire rsp_take = s_dsc_valid && rsp_wait;
  wire rsp_error = s_dsc_resp[1];
  wire rsp_keep = rsp_take && !draining && !drain_start;
  wire dsc_phase = !ext_phase_reg && !sem_phase_reg;
  wire fail = rsp_keep && (rsp_error || (dsc_phase && (reject_code != ERR_NONE)));
  wire dsc_good = rsp_keep && dsc_phase && !fail;
  wire sem_start = dsc_good && sem_wait_job;
  wire ext_ok = rsp_keep && ext_phase_reg && !rsp_error;

  // Every drain stops the job fetched here, because that job is the newest in
  // flight. The arbiter takes the address only in the cycle of its grant, so
  // we withdraw a request still waiting for it at the edge where the drain
  // starts, from an abort, a DMA error or a read error on this stream. A
  // request granted in that cycle goes out and its response is dropped. A
  // rejected descriptor leaves no request to withdraw, which keeps the
  // decode out of this path.
  wire stop = drain_start || (rsp_keep && rsp_error);
  wire withdraw = req_valid_reg && !m_dsc_ready && stop;
  wire rsp_clear = !rsp_wait || (rsp_take && (rsp_pending_reg == 2'd1));
  wire phase_drop = withdraw && rsp_clear;

  // The record sits at P - 64 with no alignment, so it may span two beats. We
  // request the second beat as soon as the first is accepted, which keeps the
  // fetch time independent of where the record lies. A withdrawn second
  // request counts as never sent, so the first response ends the phase, or
  // the withdrawal does if that response is already in.
  wire ext_req_more = req_valid_reg && m_dsc_ready && ext_phase_reg && ext_two_reg &&
      !ext_sent_reg && !draining && !drain_start;
  wire ext_last = rsp_take && ext_phase_reg && (ext_beat_reg || !ext_two_reg || !ext_sent_reg);
  wire ext_low = ext_ok && !ext_last;
  wire ext_end = ext_ok && ext_last;

  // A failing first beat of two answers after the second request has moved
  // the address on
  wire rsp_early = ext_phase_reg && ext_sent_reg && !ext_beat_reg;

  wire [AXI_AW-1:0] ext_addr = params_addr - {{(AXI_AW - 7) {1'b0}}, 7'd64};
  wire [AXI_AW-1:0] ext_first = {ext_addr[AXI_AW-1:6], 6'b000000};
  wire [AXI_AW-1:0] ext_second = dsc_addr_reg + {{(AXI_AW - 7) {1'b0}}, 7'd64};
  wire [2*DESC_W-1:0] ext_pair = ext_two_reg ? {s_dsc_data, ext_low_reg} :
      {{DESC_W{1'b0}}, s_dsc_data};
  wire [2*DESC_W-1:0] ext_shifted = ext_pair >> {ext_shift_reg, 3'b000};

  // Semaphore polls, at least 64 cycles from one response to the next
  // request. A match marks the job done one cycle later, which keeps the
  // response path out of the retire and error logic.
  wire sem_ok = rsp_keep && sem_phase_reg && !rsp_error;
  wire [31:0] sem_word = s_dsc_data[{sem_word_reg, 5'b00000}+:32];
  wire sem_match = sem_ok && (((sem_word ^ sem_value_reg) & sem_mask_reg) == 32'd0);
  wire sem_retry = sem_ok && !sem_match;
  wire sem_turn = !sem_fence_reg || (fetch_job == oldest_job);
  wire poll = sem_waiting_reg && (sem_gap_reg == 7'd0) && sem_turn && !draining && !drain_start;
  wire [AXI_AW-1:0] sem_first = {s_dsc_data[D_A_HI+:8], s_dsc_data[D_A_LO+6+:26], 6'b000000};

  // Phases
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      rsp_pending_reg <= 2'd0;
      ext_phase_reg <= 1'b0;
      sem_phase_reg <= 1'b0;
      sem_waiting_reg <= 1'b0;
      sem_gap_reg <= 7'd0;
      sem_done_reg <= 1'b0;
    end else begin
      sem_done_reg <= sem_match;
      if (stop) begin
        req_valid_reg <= 1'b0;
      end else if (launch || record_start || ext_req_more || poll) begin
        req_valid_reg <= 1'b1;
      end else if (m_dsc_ready) begin
        req_valid_reg <= 1'b0;
      end
      rsp_pending_reg <= rsp_pending_reg + {1'b0, req_valid_reg && m_dsc_ready} -
          {1'b0, s_dsc_valid && rsp_wait};
      if (record_start) begin
        ext_phase_reg <= 1'b1;
      end else if (ext_last || phase_drop) begin
        ext_phase_reg <= 1'b0;
      end
      if (sem_start) begin
        sem_phase_reg <= 1'b1;
      end else if ((rsp_take && sem_phase_reg && !sem_retry) || (sem_waiting_reg && draining) ||
                   phase_drop) begin
        sem_phase_reg <= 1'b0;
      end
      if (sem_start || sem_retry) begin
        sem_waiting_reg <= 1'b1;
      end else if (poll || draining) begin
        sem_waiting_reg <= 1'b0;
      end
      if (sem_retry) begin
        sem_gap_reg <= 7'd63;
      end else if (sem_start) begin
        sem_gap_reg <= 7'd0;
      end else if (sem_gap_reg != 7'd0) begin
        sem_gap_reg <= sem_gap_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sem_start) begin
      sem_addr_reg  <= sem_first;
      sem_word_reg  <= s_dsc_data[D_A_LO+2+:4];
      sem_value_reg <= s_dsc_data[D_SEM_VALUE+:32];
      sem_mask_reg  <= s_dsc_data[D_SEM_MASK+:32];
      sem_fence_reg <= fence_flag;
    end
  end

  // Request address
  always @(posedge clk) begin
    if (launch) begin
      dsc_addr_reg <= launch_addr;
    end else if (record_start) begin
      dsc_addr_reg <= ext_first;
    end else if (ext_req_more) begin
      dsc_addr_reg <= ext_second;
    end else if (poll) begin
      dsc_addr_reg <= sem_addr_reg;
    end
    if (record_start) begin
      ext_shift_reg <= ext_addr[5:0];
    end
    if (ext_low) begin
      ext_low_reg <= s_dsc_data;
    end
  end

  // Extension record beats
  always @(posedge clk) begin
    if (!rst_n) begin
      ext_two_reg  <= 1'b0;
      ext_sent_reg <= 1'b0;
      ext_beat_reg <= 1'b0;
    end else if (record_start) begin
      ext_two_reg  <= ext_addr[5:0] != 6'd0;
      ext_sent_reg <= 1'b0;
      ext_beat_reg <= 1'b0;
    end else begin
      if (ext_req_more) begin
        ext_sent_reg <= 1'b1;
      end else if (withdraw) begin
        ext_sent_reg <= 1'b0;
      end
      if (rsp_take && ext_phase_reg) begin
        ext_beat_reg <= 1'b1;
      end
    end
  end

  wire unused_shifted = ^ext_shifted[2*DESC_W-1:DESC_W];

  assign m_dsc_valid = req_valid_reg;
  assign m_dsc_addr = dsc_addr_reg;

  assign busy = req_valid_reg || rsp_wait || ext_phase_reg || sem_phase_reg;
  assign dsc_ok = dsc_good;
  assign rsp_fail = fail;
  assign rsp_code = rsp_error ? ((s_dsc_resp == AXI_RESP_DECERR) ? ERR_RD_DECERR : ERR_RD_SLVERR) :
      reject_code;
  assign rsp_addr = rsp_early ? dsc_addr_reg - {{(AXI_AW - 7) {1'b0}}, 7'd64} : dsc_addr_reg;
  assign record_phase = ext_phase_reg;
  assign record_end = ext_end;
  assign record = ext_shifted[DESC_W-1:0];
  assign sem_done = sem_done_reg;

endmodule
