// AR arbitration for the read streams and descriptor reads. Descriptors go
// first and always find one of the 16 read slots, then the first A row group
// of each A command, then scales and parameters, then B while it holds few
// slots, and otherwise the stream with the fewest beats in flight. One AR
// register holds the granted burst until the port takes it.
module tmx_dma_rd_arb #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    flush,
    s_dsc_valid,
    s_dsc_ready,
    s_dsc_addr,
    s_burst_valid,
    s_burst_ready,
    s_burst_addr,
    s_burst_len,
    info_room,
    info_count,
    a_cmd_take,
    a_cmd_half,
    b_cmd_take,
    b_cmd_half,
    beat_push,
    inflight,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    r_done,
    quiet
);

  `include "tmx_defs.vh"

  localparam integer STREAMS = 4;
  localparam integer SA = 0;
  localparam integer SB = 1;
  localparam integer SP = 2;
  localparam integer SS = 3;
  localparam integer MAX_OUTSTANDING = 16;
  localparam integer INFLIGHT_W = 9;
  localparam [4:0] B_FIRST = 5'd2;  // read slots B may take ahead of A
  localparam [4:0] B_FIRST_SAME = 5'd12;  // the same, while A loads the same half
  localparam integer GROUP_BEATS = LANES * CHUNK_BYTES / 64;
  localparam integer GROUP_W = $clog2(GROUP_BEATS + 16) + 1;

  input wire clk;
  input wire rst_n;
  input wire flush;

  // Descriptor reads
  input wire s_dsc_valid;
  output wire s_dsc_ready;
  input wire [AXI_AW-1:0] s_dsc_addr;

  // Stream bursts
  input wire [STREAMS-1:0] s_burst_valid;
  output wire [STREAMS-1:0] s_burst_ready;
  input wire [STREAMS*AXI_AW-1:0] s_burst_addr;
  input wire [STREAMS*4-1:0] s_burst_len;
  input wire [STREAMS-1:0] info_room;
  input wire [STREAMS*5-1:0] info_count;

  // Halves of the A and B commands taken
  input wire a_cmd_take;
  input wire a_cmd_half;
  input wire b_cmd_take;
  input wire b_cmd_half;

  // Beats in flight per stream
  input wire [STREAMS-1:0] beat_push;
  output wire [STREAMS*INFLIGHT_W-1:0] inflight;

  // AXI read address
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [3:0] m_axi_arid;
  output wire [39:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;

  input wire r_done;
  output wire quiet;

  // Descriptors go first, then the open A row group (below), then scales and
  // parameters. Those two streams have few bursts in flight and each burst
  // waits behind every beat already queued in memory, so they lose most at
  // start-up if they queue behind B as well. B comes next while it holds
  // fewer than 12 read slots and A fills the same scratchpad half, or fewer
  // than 2 while A still fills the other half. A chunk starts once its whole
  // B tile and its first A row group are in, so in a job's first chunk every
  // further A row read ahead of B delays the first step. While A fills the
  // other half, B has a whole chunk of compute to arrive, and the few slots
  // spread its 16-beat bursts among the A rows. A run of B bursts would hold
  // the data port for about 21 cycles each while the A rows behind them wait
  // with their slots taken, which cost a 2:4 sparse chunk about 45 cycles
  // at six slots. Otherwise the stream with the fewest beats in flight wins,
  // so that short A bursts and long B bursts share the read bandwidth evenly.
  // Ties go to the lower stream number.
  reg ar_valid_reg;
  reg [3:0] ar_id_reg;
  reg [AXI_AW-1:0] ar_addr_reg;
  reg [3:0] ar_len_reg;
  reg [4:0] outstanding_reg;
  reg [INFLIGHT_W-1:0] inflight_reg[0:STREAMS-1];

  wire [AXI_AW-1:0] burst_addr[0:STREAMS-1];
  wire [3:0] burst_len[0:STREAMS-1];
  wire [4:0] stream_count[0:STREAMS-1];
  wire [3:0] stream_id[0:STREAMS-1];

  assign stream_id[SA] = AXI_ID_A;
  assign stream_id[SB] = AXI_ID_B;
  assign stream_id[SP] = AXI_ID_PARAM;
  assign stream_id[SS] = AXI_ID_SCALE;

  genvar g;
  generate
    for (g = 0; g < STREAMS; g = g + 1) begin : g_field
      assign burst_addr[g] = s_burst_addr[g*AXI_AW+:AXI_AW];
      assign burst_len[g] = s_burst_len[g*4+:4];
      assign stream_count[g] = info_count[g*5+:5];
      assign inflight[g*INFLIGHT_W+:INFLIGHT_W] = inflight_reg[g];
    end
  endgenerate

  wire ar_free = !ar_valid_reg || m_axi_arready;
  wire cmd_slot = (outstanding_reg < MAX_OUTSTANDING[4:0]);
  // A burst's last beat frees its slot for a grant in the same cycle, which
  // saves one cycle of every read's round trip while the slots are full
  wire data_slot = (outstanding_reg - {4'd0, r_done} < MAX_OUTSTANDING[4:0] - 5'd1);
  wire grant_cmd = rst_n && !flush && ar_free && s_dsc_valid && cmd_slot;
  wire data_open = rst_n && !flush && ar_free && !grant_cmd && data_slot;

  // Halves of the running A and B loads
  reg  a_half_reg;
  reg  b_half_reg;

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

  // First A row group. A chunk cannot start before its first LANES A rows
  // are in, and an A burst queued in memory behind a few 16-beat B bursts
  // arrives hundreds of cycles later, so the first GROUP_BEATS beats of every
  // A command (one row group of full chunk rows) win over the other data
  // streams. The A burst generator spends
  // one idle cycle on each new row and two on a new command, and the other
  // streams wait out those gaps too while the group is open. The group ends
  // after at most 47 beats, so B and the scales lose about ten bursts per
  // chunk at most, and the descriptor slot is never taken.
  reg [GROUP_W-1:0] group_beats_reg;
  reg [1:0] group_gap_reg;
  wire group_open = (group_beats_reg < GROUP_BEATS[GROUP_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      group_beats_reg <= GROUP_BEATS[GROUP_W-1:0];
      group_gap_reg   <= 2'd0;
    end else if (a_cmd_take) begin
      group_beats_reg <= {GROUP_W{1'b0}};
      group_gap_reg   <= 2'd2;
    end else if (s_burst_ready[SA]) begin
      if (group_open) begin
        group_beats_reg <= group_beats_reg + {{(GROUP_W - 4) {1'b0}}, burst_len[SA]} + 1'b1;
      end
      group_gap_reg <= 2'd1;
    end else if (group_gap_reg != 2'd0) begin
      group_gap_reg <= group_gap_reg - 2'd1;
    end
  end

  wire [4:0] b_first_slots = (a_half_reg == b_half_reg) ? B_FIRST_SAME : B_FIRST;
  wire [STREAMS-1:0] ready_stream = s_burst_valid & info_room;
  wire b_first = ready_stream[SB] && (stream_count[SB] < b_first_slots);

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
  wire a_group = group_open && (ready_stream[SA] || (group_gap_reg != 2'd0));
  wire [STREAMS-1:0] group_pick = ready_stream[SA] ? (4'b0001 << SA) : {STREAMS{1'b0}};

  assign s_burst_ready = !data_open ? {STREAMS{1'b0}} : (a_group ? group_pick : pick);
  assign s_dsc_ready   = grant_cmd;

  wire ar_load = grant_cmd || (|s_burst_ready);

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
        end else if (s_burst_ready[SA]) begin
          ar_id_reg   <= stream_id[SA];
          ar_addr_reg <= burst_addr[SA];
          ar_len_reg  <= burst_len[SA];
        end else if (s_burst_ready[SB]) begin
          ar_id_reg   <= stream_id[SB];
          ar_addr_reg <= burst_addr[SB];
          ar_len_reg  <= burst_len[SB];
        end else if (s_burst_ready[SP]) begin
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
        inflight_reg[i] <= inflight_reg[i] + (s_burst_ready[i] ? {5'd0, burst_len[i]} + 9'd1 : 9'd0) -
            {8'd0, beat_push[i]};
      end
    end
  end

  // Gated with rst_n, since the flop clears only at the first edge of reset
  assign m_axi_arvalid = ar_valid_reg && rst_n;
  assign m_axi_arid    = ar_id_reg;
  assign m_axi_araddr  = ar_addr_reg;
  assign m_axi_arlen   = {4'd0, ar_len_reg};
  assign m_axi_arsize  = 3'd6;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;

  assign quiet = (outstanding_reg == 5'd0);

endmodule
