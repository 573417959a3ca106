// Scratchpad write ports for the A and B streams. Ports 0 and 1 carry A lines
// and ports 2 and 3 carry B lines, so the two streams never wait on each
// other. A stream loads its next one or two lines only once every line it has
// on its ports is taken, so a group or tile report waits at most for the
// older line of its own pair.
module tmx_dma_rd_spw #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128,
    parameter integer ENT_W  = 8
) (
    clk,
    rst_n,
    flush,
    stop_valid,
    stop_job,
    oldest_job,
    a_valid,
    a_data,
    a_pop,
    b_valid,
    b_data,
    b_pop,
    m_spw_valid,
    m_spw_ready,
    m_spw_half,
    m_spw_row,
    m_spw_slice,
    m_spw_data,
    m_ld_agrp_valid,
    m_ld_agrp_half,
    m_ld_bdone_valid,
    m_ld_bdone_half
);

  `include "tmx_defs.vh"

  localparam integer PORTS = 4;

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire stop_valid;
  input wire [JOB_W-1:0] stop_job;
  input wire [JOB_W-1:0] oldest_job;

  input wire [1:0] a_valid;
  input wire [2*ENT_W-1:0] a_data;
  output wire [1:0] a_pop;
  input wire [1:0] b_valid;
  input wire [2*ENT_W-1:0] b_data;
  output wire [1:0] b_pop;

  output wire [PORTS-1:0] m_spw_valid;
  input wire [PORTS-1:0] m_spw_ready;
  output wire [PORTS-1:0] m_spw_half;
  output wire [PORTS*BLK_W-1:0] m_spw_row;
  output wire [PORTS*SLICE_W-1:0] m_spw_slice;
  output wire [PORTS*LINE_W-1:0] m_spw_data;

  output reg m_ld_agrp_valid;
  output reg m_ld_agrp_half;
  output reg m_ld_bdone_valid;
  output reg m_ld_bdone_half;

  // Line entry fields
  localparam integer E_DATA = 0;
  localparam integer E_ROW = E_DATA + LINE_W;
  localparam integer E_SLICE = E_ROW + 8;
  localparam integer E_BYTES = E_SLICE + 7;
  localparam integer E_ROWEND = E_BYTES + 6;
  localparam integer E_LAST = E_ROWEND + 1;
  localparam integer E_JOB = E_LAST + 1;
  localparam integer E_HALF = E_JOB + JOB_W;

  localparam [7:0] LANE_MASK = LANES[7:0] - 8'd1;
  localparam integer OWED_W = 3;

  reg  [  PORTS-1:0] port_valid_reg;
  reg  [  PORTS-1:0] port_half_reg;
  reg  [  PORTS-1:0] port_flag_reg;
  reg  [  JOB_W-1:0] port_job_reg                     [0:PORTS-1];
  reg  [  BLK_W-1:0] port_row_reg                     [0:PORTS-1];
  reg  [SLICE_W-1:0] port_slice_reg                   [0:PORTS-1];
  reg  [ LINE_W-1:0] port_data_reg                    [0:PORTS-1];
  reg  [        1:0] parked_valid_reg;
  reg  [        1:0] parked_half_reg;
  reg  [  JOB_W-1:0] parked_job_reg                   [      0:1];

  wire [  JOB_W-1:0] stop_age = stop_job - oldest_job;

  // Stream heads, index 0 for A and 1 for B
  wire [  ENT_W-1:0] head                             [      0:1] [0:1];
  wire [        1:0] head_valid                       [      0:1];
  wire [        1:0] head_flag                        [      0:1];
  wire [        1:0] pop                              [      0:1];

  assign head[0][0] = a_data[ENT_W-1:0];
  assign head[0][1] = a_data[2*ENT_W-1:ENT_W];
  assign head[1][0] = b_data[ENT_W-1:0];
  assign head[1][1] = b_data[2*ENT_W-1:ENT_W];
  assign head_valid[0] = a_valid;
  assign head_valid[1] = b_valid;
  assign a_pop = pop[0];
  assign b_pop = pop[1];

  wire [PORTS-1:0] accepted = port_valid_reg & m_spw_ready;
  wire [PORTS-1:0] load;
  wire [PORTS-1:0] report_live;
  wire [      1:0] defer;
  wire [      1:0] unpark;
  wire [      1:0] parked_live;

  genvar s, h;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_stream
      wire [JOB_W-1:0] age = head[s][0][E_JOB+:JOB_W] - oldest_job;
      wire killed = head_valid[s][0] && stop_valid && (age >= stop_age);

      for (h = 0; h < 2; h = h + 1) begin : g_head
        // A reports each group of LANES rows, B reports the tile
        wire [7:0] row = head[s][h][E_ROW+:8];
        wire group_end = head[s][h][E_ROWEND] &&
            (((row & LANE_MASK) == LANE_MASK) || head[s][h][E_LAST]);
        assign head_flag[s][h] = (s == 0) ? group_end : head[s][h][E_LAST];

        wire [JOB_W-1:0] port_age = port_job_reg[2*s+h] - oldest_job;
        wire port_live = !(stop_valid && (port_age >= stop_age));
        wire report = accepted[2*s+h] && port_flag_reg[2*s+h] && !((h == 1) && defer[s]);
        assign report_live[2*s+h] = report && port_live;
      end

      // The last line of a row and the first of the next can share a bank,
      // and tmx_spm would then hold the second port a cycle, so such a pair
      // goes out as two single lines instead.
      wire [LANE_W-1:0] bank0 = head[s][0][E_ROW+:LANE_W] + head[s][0][E_SLICE+:LANE_W];
      wire [LANE_W-1:0] bank1 = head[s][1][E_ROW+:LANE_W] + head[s][1][E_SLICE+:LANE_W];
      wire clash = (bank0 == bank1);

      wire [1:0] valid = port_valid_reg[2*s+:2];
      wire [1:0] taken = accepted[2*s+:2];
      wire held = |(valid & ~taken);
      wire [1:0] offer = (held || killed) ? 2'b00 : (head_valid[s] & {~clash, 1'b1});

      // Stopped lines leave the queue without a write
      assign load[2*s+:2] = offer;
      assign pop[s] = killed ? head_valid[s] : offer;

      // A single line always goes on the first port of the pair, so a line on
      // the second port is the newer half of a pair. When it is taken before
      // its partner, its report parks until the partner is taken.
      assign defer[s] = taken[1] && valid[0] && !taken[0];
      assign unpark[s] = parked_valid_reg[s] && taken[0];

      wire [JOB_W-1:0] parked_age = parked_job_reg[s] - oldest_job;
      assign parked_live[s] = !(stop_valid && (parked_age >= stop_age));
    end
  endgenerate

  // Two lines taken together can end two groups, for example the last row
  // of a tile right after a full group, so reports queue up per half.
  reg [OWED_W-1:0] owed_reg[0:3];
  reg [OWED_W-1:0] owed_add[0:3];
  integer k;
  always @* begin
    for (k = 0; k < 4; k = k + 1) begin
      owed_add[k] = {OWED_W{1'b0}};
    end
    for (k = 0; k < PORTS; k = k + 1) begin
      if (report_live[k]) begin
        owed_add[{k>=2, port_half_reg[k]}] = owed_add[{k>=2, port_half_reg[k]}] + 1'b1;
      end
    end
    for (k = 0; k < 2; k = k + 1) begin
      if (unpark[k] && parked_live[k]) begin
        owed_add[{k==1, parked_half_reg[k]}] = owed_add[{k==1, parked_half_reg[k]}] + 1'b1;
      end
    end
  end

  // A report whose job has stopped since its lines went in is dropped
  reg [JOB_W-1:0] owed_job_reg[0:3];
  wire [3:0] owed_live;
  genvar q;
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_owed
      wire [JOB_W-1:0] age = owed_job_reg[q] - oldest_job;
      assign owed_live[q] = !(stop_valid && (age >= stop_age));
    end
  endgenerate

  wire take_a = (owed_reg[0] != {OWED_W{1'b0}}) || (owed_reg[1] != {OWED_W{1'b0}});
  wire send_a_half = (owed_reg[0] == {OWED_W{1'b0}});
  wire send_a = take_a && owed_live[{1'b0, send_a_half}];
  wire take_b = (owed_reg[2] != {OWED_W{1'b0}}) || (owed_reg[3] != {OWED_W{1'b0}});
  wire send_b_half = (owed_reg[2] == {OWED_W{1'b0}});
  wire send_b = take_b && owed_live[{1'b1, send_b_half}];

  integer p;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      port_valid_reg   <= {PORTS{1'b0}};
      port_half_reg    <= {PORTS{1'b0}};
      port_flag_reg    <= {PORTS{1'b0}};
      parked_valid_reg <= 2'b00;
      parked_half_reg  <= 2'b00;
      m_ld_agrp_valid  <= 1'b0;
      m_ld_agrp_half   <= 1'b0;
      m_ld_bdone_valid <= 1'b0;
      m_ld_bdone_half  <= 1'b0;
      for (p = 0; p < PORTS; p = p + 1) begin
        port_job_reg[p] <= {JOB_W{1'b0}};
      end
      for (p = 0; p < 2; p = p + 1) begin
        parked_job_reg[p] <= {JOB_W{1'b0}};
      end
      for (p = 0; p < 4; p = p + 1) begin
        owed_reg[p]     <= {OWED_W{1'b0}};
        owed_job_reg[p] <= {JOB_W{1'b0}};
      end
    end else begin
      for (p = 0; p < PORTS; p = p + 1) begin
        if (load[p]) begin
          port_valid_reg[p] <= 1'b1;
          port_half_reg[p]  <= head[p/2][p%2][E_HALF];
          port_flag_reg[p]  <= head_flag[p/2][p%2];
          port_job_reg[p]   <= head[p/2][p%2][E_JOB+:JOB_W];
        end else if (accepted[p]) begin
          port_valid_reg[p] <= 1'b0;
        end
      end
      for (p = 0; p < 2; p = p + 1) begin
        if (defer[p] && port_flag_reg[2*p+1]) begin
          parked_valid_reg[p] <= 1'b1;
          parked_half_reg[p]  <= port_half_reg[2*p+1];
          parked_job_reg[p]   <= port_job_reg[2*p+1];
        end else if (unpark[p]) begin
          parked_valid_reg[p] <= 1'b0;
        end
      end

      // Reports owed per operand and half, one sent per cycle each
      owed_reg[0] <= owed_reg[0] + owed_add[0] - {{(OWED_W - 1) {1'b0}}, take_a & ~send_a_half};
      owed_reg[1] <= owed_reg[1] + owed_add[1] - {{(OWED_W - 1) {1'b0}}, take_a & send_a_half};
      owed_reg[2] <= owed_reg[2] + owed_add[2] - {{(OWED_W - 1) {1'b0}}, take_b & ~send_b_half};
      owed_reg[3] <= owed_reg[3] + owed_add[3] - {{(OWED_W - 1) {1'b0}}, take_b & send_b_half};
      for (p = 0; p < PORTS; p = p + 1) begin
        if (report_live[p]) begin
          owed_job_reg[{p>=2, port_half_reg[p]}] <= port_job_reg[p];
        end
      end
      for (p = 0; p < 2; p = p + 1) begin
        if (unpark[p] && parked_live[p]) begin
          owed_job_reg[{p==1, parked_half_reg[p]}] <= parked_job_reg[p];
        end
      end
      m_ld_agrp_valid  <= send_a;
      m_ld_agrp_half   <= send_a_half;
      m_ld_bdone_valid <= send_b;
      m_ld_bdone_half  <= send_b_half;
    end
  end

  // Line payload needs no reset
  always @(posedge clk) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      if (load[p]) begin
        port_row_reg[p]   <= head[p/2][p%2][E_ROW+:BLK_W];
        port_slice_reg[p] <= head[p/2][p%2][E_SLICE+:SLICE_W];
        port_data_reg[p]  <= head[p/2][p%2][E_DATA+:LINE_W];
      end
    end
  end

  genvar o;
  generate
    for (o = 0; o < PORTS; o = o + 1) begin : g_out
      assign m_spw_row[o*BLK_W+:BLK_W] = port_row_reg[o];
      assign m_spw_slice[o*SLICE_W+:SLICE_W] = port_slice_reg[o];
      assign m_spw_data[o*LINE_W+:LINE_W] = port_data_reg[o];
    end
  endgenerate

  assign m_spw_valid = port_valid_reg;
  assign m_spw_half  = port_half_reg;

endmodule
