// Assertions bound to tmx_pmu
module tmx_pmu_sva (
    clk,
    rst_n,
    qreqn,
    qreqn_sync,
    qacceptn,
    qdeny,
    qactive,
    axil_request,
    cmd_idle,
    work_pending,
    seq_idle,
    dma_quiet,
    fetch_stop,
    port_closed,
    quiesced,
    sram_sleep,
    s_dec_valid,
    s_dec_tag,
    lane_en
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire qreqn;
  input wire qreqn_sync;
  input wire qacceptn;
  input wire qdeny;
  input wire qactive;
  input wire axil_request;
  input wire cmd_idle;
  input wire work_pending;
  input wire seq_idle;
  input wire dma_quiet;
  input wire fetch_stop;
  input wire port_closed;
  input wire quiesced;
  input wire sram_sleep;
  input wire s_dec_valid;
  input wire [TAG_W-1:0] s_dec_tag;
  input wire [NLANE-1:0] lane_en;

  // Reset leaves the run state on the pins
  assert property (@(posedge clk) !rst_n |-> qacceptn && !qdeny);

  // Q-channel device transitions. Each $past, $rose and $fell is held off in
  // the first cycle after a reset, where it still sees the value sampled
  // before the reset edge.
  assert property (@(posedge clk) disable iff (!rst_n) !(qdeny && !qacceptn));
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      qacceptn
  ) |-> $past(
      !qreqn_sync
  ) && cmd_idle && !work_pending && dma_quiet && seq_idle);
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      qacceptn
  ) |-> $past(
      qreqn_sync
  ));
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      qdeny
  ) |-> $past(
      !qreqn_sync
  ) && qacceptn);
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      qdeny
  ) |-> $past(
      qreqn_sync
  ));

  // Controller side, so a testbench fault shows here first
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      qreqn
  ) |-> !qacceptn || qdeny);
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      qreqn
  ) |-> qacceptn && !qdeny);

  // Quiesced means closed, stopped and asleep. The SRAMs wake one cycle
  // before qacceptn rises.
  assert property (@(posedge clk) disable iff (!rst_n) !qacceptn |-> port_closed && fetch_stop);
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      qacceptn
  ) |-> sram_sleep && quiesced);
  assert property (@(posedge clk) disable iff (!rst_n) quiesced |-> !qacceptn && sram_sleep);
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      qacceptn
  ) |-> !port_closed);

  // A register access while closed asks the controller to wake the block
  assert property (@(posedge clk) disable iff (!rst_n) axil_request |-> qactive);
  assert property (@(posedge clk) disable iff (!rst_n) (!cmd_idle || work_pending) |-> qactive);

  // The SRAMs are awake while a job is in flight or the ring can fetch, one
  // edge after that starts, and idle sleep needs an idle ring
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !cmd_idle && $past(
      !cmd_idle
  ) && qacceptn |-> !sram_sleep);
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && sram_sleep && qacceptn |-> $past(
      cmd_idle && dma_quiet && seq_idle
  ));

  // Every lane of a step at the array input is enabled
  wire [NLANE-1:0] step_lanes;
  genvar row;
  genvar col;
  generate
    for (row = 0; row < LANES; row = row + 1) begin : g_row
      for (col = 0; col < LANES; col = col + 1) begin : g_col
        assign step_lanes[row*LANES+col] = s_dec_tag[T_ROWM+row] && s_dec_tag[T_COLM+col];
      end
    end
  endgenerate

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_dec_valid |-> (step_lanes & ~lane_en) == {NLANE{1'b0}});

  // ARRAY_LAT cycles without a step leave every lane gated
  int unsigned quiet_cycles;
  always @(posedge clk) begin
    if (!rst_n || s_dec_valid) begin
      quiet_cycles <= 0;
    end else if (quiet_cycles < ARRAY_LAT) begin
      quiet_cycles <= quiet_cycles + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   quiet_cycles >= ARRAY_LAT - 1 && !s_dec_valid |-> lane_en == {NLANE{1'b0}});

endmodule

bind tmx_pmu tmx_pmu_sva #(
    .LANES (LANES),
    .SPM_KB(SPM_KB)
) u_pmu_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .qreqn       (qreqn),
    .qreqn_sync  (qreqn_sync),
    .qacceptn    (qacceptn),
    .qdeny       (qdeny),
    .qactive     (qactive),
    .axil_request(axil_request),
    .cmd_idle    (cmd_idle),
    .work_pending(work_pending),
    .seq_idle    (seq_idle),
    .dma_quiet   (dma_quiet),
    .fetch_stop  (fetch_stop),
    .port_closed (port_closed),
    .quiesced    (quiesced),
    .sram_sleep  (sram_sleep),
    .s_dec_valid (s_dec_valid),
    .s_dec_tag   (s_dec_tag),
    .lane_en     (lane_en)
);
