// Power control. The Q-channel side denies a quiesce request while there is
// work or a register access, and otherwise stops fetching, closes the register
// port, waits for the DMA and the sequencer to go quiet and sleeps the SRAMs
// before it accepts. The SRAMs also sleep after the configured idle delay, and
// each lane gets a clock enable while a step that uses it is in the array.
module tmx_pmu #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    qreqn,
    qacceptn,
    qdeny,
    qactive,
    axil_request,
    axil_busy,
    cmd_idle,
    work_pending,
    seq_idle,
    dma_quiet,
    cfg_idle_delay,
    fetch_stop,
    port_closed,
    quiesced,
    sram_sleep,
    s_dec_valid,
    s_dec_tag,
    lane_en
);

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire qreqn;
  output wire qacceptn;
  output wire qdeny;
  output wire qactive;

  input wire axil_request;
  input wire axil_busy;
  input wire cmd_idle;
  input wire work_pending;
  input wire seq_idle;
  input wire dma_quiet;
  input wire [15:0] cfg_idle_delay;

  output wire fetch_stop;
  output wire port_closed;
  output wire quiesced;
  output wire sram_sleep;

  input wire s_dec_valid;
  input wire [TAG_W-1:0] s_dec_tag;
  output wire [NLANE-1:0] lane_en;

  // Q-channel states
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] Q_RUN = 3'd0;
  localparam [STATE_W-1:0] Q_REQUEST = 3'd1;
  localparam [STATE_W-1:0] Q_STOPPED = 3'd2;
  localparam [STATE_W-1:0] Q_DENIED = 3'd3;
  localparam [STATE_W-1:0] Q_EXIT = 3'd4;

  localparam integer IDLE_W = 16;
  localparam integer STAGES = ARRAY_LAT - 1;  // pipeline cycles after the array input

  wire qreqn_sync;

  tmx_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_qreqn_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (qreqn),
      .q    (qreqn_sync)
  );

  reg  [STATE_W-1:0] state_reg;
  reg  [STATE_W-1:0] state_next;
  reg                qacceptn_reg;
  reg                qacceptn_next;
  reg                qdeny_reg;
  reg                qdeny_next;
  reg                closed_reg;
  reg                closed_next;
  reg                quiesce_sleep_reg;
  reg                quiesce_sleep_next;

  wire               idle = cmd_idle && dma_quiet && seq_idle;
  wire               busy = !cmd_idle || work_pending;
  wire               drained = idle && !axil_busy;

  // Q-channel
  always @(*) begin
    state_next         = state_reg;
    qacceptn_next      = qacceptn_reg;
    qdeny_next         = qdeny_reg;
    closed_next        = closed_reg;
    quiesce_sleep_next = quiesce_sleep_reg;
    case (state_reg)
      Q_RUN: begin
        if (!qreqn_sync) begin
          if (busy || axil_request) begin
            state_next = Q_DENIED;
            qdeny_next = 1'b1;
          end else begin
            // No valid is high, so tmx_csr has no address or data phase
            // open. A response still waiting for its ready holds the
            // accept back through axil_busy.
            state_next  = Q_REQUEST;
            closed_next = 1'b1;
          end
        end
      end
      Q_REQUEST: begin
        if (quiesce_sleep_reg) begin
          state_next    = Q_STOPPED;
          qacceptn_next = 1'b0;
        end else if (drained) begin
          quiesce_sleep_next = 1'b1;
        end
      end
      Q_STOPPED: begin
        if (qreqn_sync) begin
          state_next         = Q_EXIT;
          quiesce_sleep_next = 1'b0;
        end
      end
      Q_EXIT: begin
        state_next    = Q_RUN;
        qacceptn_next = 1'b1;
        closed_next   = 1'b0;
      end
      Q_DENIED: begin
        if (qreqn_sync) begin
          state_next = Q_RUN;
          qdeny_next = 1'b0;
        end
      end
      default: begin
        state_next = Q_RUN;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= Q_RUN;
      qacceptn_reg      <= 1'b1;
      qdeny_reg         <= 1'b0;
      closed_reg        <= 1'b0;
      quiesce_sleep_reg <= 1'b0;
    end else begin
      state_reg         <= state_next;
      qacceptn_reg      <= qacceptn_next;
      qdeny_reg         <= qdeny_next;
      closed_reg        <= closed_next;
      quiesce_sleep_reg <= quiesce_sleep_next;
    end
  end

  // Reset forces the run-state outputs before the first edge clears the flops
  assign qacceptn    = qacceptn_reg || !rst_n;
  assign qdeny       = qdeny_reg && rst_n;
  assign qactive     = busy || axil_request;
  assign fetch_stop  = closed_reg;
  assign port_closed = closed_reg;
  assign quiesced    = (state_reg == Q_STOPPED);

  // Idle sleep, woken by the next edge after a job can start. cmd_idle counts
  // a halted or disabled ring as idle, so descriptors left on it do not keep
  // the SRAMs awake, while they still deny a quiesce request through busy.
  // Register accesses touch no RAM, so a polling driver leaves them asleep.
  reg  [IDLE_W-1:0] idle_count_reg;
  reg               idle_sleep_reg;

  wire              idle_reached = (idle_count_reg >= cfg_idle_delay);

  always @(posedge clk) begin
    if (!rst_n || !idle || state_reg == Q_EXIT) begin
      idle_count_reg <= {IDLE_W{1'b0}};
      idle_sleep_reg <= 1'b0;
    end else begin
      if (!idle_reached) begin
        idle_count_reg <= idle_count_reg + 1'b1;
      end
      idle_sleep_reg <= idle_reached;
    end
  end

  assign sram_sleep = idle_sleep_reg || quiesce_sleep_reg;

  // Lane enables over the array input and its pipeline
  reg [STAGES-1:0] stage_valid_reg;
  reg [LANES-1:0] stage_rows_reg[0:STAGES-1];
  reg [LANES-1:0] stage_cols_reg[0:STAGES-1];

  wire [LANES-1:0] input_rows = s_dec_tag[T_ROWM+:LANES];
  wire [LANES-1:0] input_cols = s_dec_tag[T_COLM+:LANES];

  integer s;
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {STAGES{1'b0}};
    end else begin
      stage_valid_reg[0] <= s_dec_valid;
      for (s = 1; s < STAGES; s = s + 1) begin
        stage_valid_reg[s] <= stage_valid_reg[s-1];
      end
    end
  end

  always @(posedge clk) begin
    stage_rows_reg[0] <= input_rows;
    stage_cols_reg[0] <= input_cols;
    for (s = 1; s < STAGES; s = s + 1) begin
      stage_rows_reg[s] <= stage_rows_reg[s-1];
      stage_cols_reg[s] <= stage_cols_reg[s-1];
    end
  end

  genvar row;
  genvar col;
  generate
    for (row = 0; row < LANES; row = row + 1) begin : g_row
      for (col = 0; col < LANES; col = col + 1) begin : g_col
        reg in_use;
        integer t;
        always @(*) begin
          in_use = s_dec_valid && input_rows[row] && input_cols[col];
          for (t = 0; t < STAGES; t = t + 1) begin
            in_use = in_use || (stage_valid_reg[t] && stage_rows_reg[t][row] &&
                                stage_cols_reg[t][col]);
          end
        end
        assign lane_en[row*LANES+col] = in_use;
      end
    end
  endgenerate

  wire unused_tag = ^{s_dec_tag[TAG_W-1:T_COLM+LANES]};

endmodule
