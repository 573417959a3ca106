// Scratchpad write ports for the A and B streams. Each port holds its line
// until tmx_spm takes it, and the two streams share the ports by turns. A
// stream never has more than its two oldest lines on the ports, so a group or
// tile report waits at most for the one older line on the other port.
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
    m_spw_opb,
    m_spw_row,
    m_spw_slice,
    m_spw_data,
    m_ld_agrp_valid,
    m_ld_agrp_half,
    m_ld_bdone_valid,
    m_ld_bdone_half
);

  `include "tmx_defs.vh"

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

  output wire [1:0] m_spw_valid;
  input wire [1:0] m_spw_ready;
  output wire [1:0] m_spw_half;
  output wire [1:0] m_spw_opb;
  output wire [2*BLK_W-1:0] m_spw_row;
  output wire [2*SLICE_W-1:0] m_spw_slice;
  output wire [2*LINE_W-1:0] m_spw_data;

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

  reg  [        1:0] port_valid_reg;
  reg  [        1:0] port_opb_reg;
  reg  [        1:0] port_half_reg;
  reg  [        1:0] port_flag_reg;
  reg                parked_valid_reg;
  reg                parked_opb_reg;
  reg                parked_half_reg;
  reg  [  JOB_W-1:0] parked_job_reg;
  reg                port1_paired_reg;
  reg  [  JOB_W-1:0] port_job_reg                     [0:1];
  reg  [  BLK_W-1:0] port_row_reg                     [0:1];
  reg  [SLICE_W-1:0] port_slice_reg                   [0:1];
  reg  [ LINE_W-1:0] port_data_reg                    [0:1];
  reg                prio_reg;

  wire [  JOB_W-1:0] stop_age = stop_job - oldest_job;

  // Stream heads, index 0 for A and 1 for B
  wire [  ENT_W-1:0] head                             [0:1] [0:1];
  wire [        1:0] head_valid                       [0:1];
  wire [        1:0] head_killed;
  wire [        1:0] head_flag                        [0:1];
  wire [        1:0] head_clash;

  assign head[0][0] = a_data[ENT_W-1:0];
  assign head[0][1] = a_data[2*ENT_W-1:ENT_W];
  assign head[1][0] = b_data[ENT_W-1:0];
  assign head[1][1] = b_data[2*ENT_W-1:ENT_W];
  assign head_valid[0] = a_valid;
  assign head_valid[1] = b_valid;

  genvar s, h;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_stream
      wire [JOB_W-1:0] age = head[s][0][E_JOB+:JOB_W] - oldest_job;
      assign head_killed[s] = head_valid[s][0] && stop_valid && (age >= stop_age);
      for (h = 0; h < 2; h = h + 1) begin : g_head
        // A reports each group of LANES rows, B reports the tile
        wire [7:0] row = head[s][h][E_ROW+:8];
        wire group_end = head[s][h][E_ROWEND] &&
            (((row & LANE_MASK) == LANE_MASK) || head[s][h][E_LAST]);
        assign head_flag[s][h] = (s == 0) ? group_end : head[s][h][E_LAST];
      end

      // The last line of a row and the first of the next can share a bank,
      // and tmx_spm would then refuse port 1, so such a pair goes out alone.
      wire [LANE_W-1:0] bank0 = head[s][0][E_ROW+:LANE_W] + head[s][0][E_SLICE+:LANE_W];
      wire [LANE_W-1:0] bank1 = head[s][1][E_ROW+:LANE_W] + head[s][1][E_SLICE+:LANE_W];
      assign head_clash[s] = (bank0 == bank1);
    end
  endgenerate

  // Port handshakes
  wire [1:0] accepted = port_valid_reg & m_spw_ready;
  wire [1:0] port_free = ~port_valid_reg | accepted;
  wire [1:0] held;  // stream still has a line waiting on a port
  assign held[0] = |(port_valid_reg & ~accepted & ~port_opb_reg);
  assign held[1] = |(port_valid_reg & ~accepted & port_opb_reg);

  // Lines each stream can offer, oldest first
  wire first = prio_reg;
  wire second = !prio_reg;
  wire [1:0] offer_first = (held[first] || head_killed[first]) ? 2'b00 :
      (head_valid[first] & {~head_clash[first], 1'b1});
  wire [1:0] offer_second = (held[second] || head_killed[second]) ? 2'b00 :
      (head_valid[second] & {~head_clash[second], 1'b1});

  // The first stream fills the ports from port 0 up, the second takes what is left
  reg [1:0] load;
  reg [1:0] load_src;
  reg [1:0] load_head;
  reg [1:0] take_first;
  reg [1:0] take_second;

  always @* begin
    load = 2'b00;
    load_src = 2'b00;
    load_head = 2'b00;
    take_first = 2'b00;
    take_second = 2'b00;
    if (port_free == 2'b11) begin
      if (offer_first[0]) begin
        load[0] = 1'b1;
        load_src[0] = first;
        take_first[0] = 1'b1;
        load[1] = 1'b1;
        if (offer_first[1]) begin
          load_src[1]   = first;
          load_head[1]  = 1'b1;
          take_first[1] = 1'b1;
        end else if (offer_second[0]) begin
          load_src[1] = second;
          take_second[0] = 1'b1;
        end else begin
          load[1] = 1'b0;
        end
      end else if (offer_second[0]) begin
        load[0] = 1'b1;
        load_src[0] = second;
        take_second[0] = 1'b1;
        if (offer_second[1]) begin
          load[1] = 1'b1;
          load_src[1] = second;
          load_head[1] = 1'b1;
          take_second[1] = 1'b1;
        end
      end
    end else if (port_free != 2'b00) begin
      if (offer_first[0]) begin
        load = port_free;
        load_src = {2{first}};
        take_first[0] = 1'b1;
      end else if (offer_second[0]) begin
        load = port_free;
        load_src = {2{second}};
        take_second[0] = 1'b1;
      end
    end
  end

  wire paired = (load == 2'b11) && (load_src[0] == load_src[1]);

  // Stopped lines leave the queues without a write
  wire [1:0] pop_a = head_killed[0] ? head_valid[0] : (first ? take_second : take_first);
  wire [1:0] pop_b = head_killed[1] ? head_valid[1] : (first ? take_first : take_second);
  assign a_pop = pop_a;
  assign b_pop = pop_b;

  // Reports. A newer line taken before its older partner parks its report
  // until the partner is taken.
  wire defer = accepted[1] && port1_paired_reg && port_valid_reg[0] && !accepted[0];
  wire [1:0] report = accepted & port_flag_reg & {~defer, 1'b1};
  wire [JOB_W-1:0] parked_age = parked_job_reg - oldest_job;
  wire parked_live = !(stop_valid && (parked_age >= stop_age));
  wire unpark = parked_valid_reg && accepted[0];
  wire [JOB_W-1:0] age0 = port_job_reg[0] - oldest_job;
  wire [JOB_W-1:0] age1 = port_job_reg[1] - oldest_job;
  wire [1:0] port_live = {!(stop_valid && (age1 >= stop_age)), !(stop_valid && (age0 >= stop_age))};
  wire [1:0] report_live = report & port_live;

  // Two lines taken together can end two groups, for example the last row
  // of a tile right after a full group, so reports queue up per half.
  reg [OWED_W-1:0] owed_reg[0:3];
  reg [OWED_W-1:0] owed_add[0:3];
  integer k;
  always @* begin
    for (k = 0; k < 4; k = k + 1) begin
      owed_add[k] = {OWED_W{1'b0}};
    end
    for (k = 0; k < 2; k = k + 1) begin
      if (report_live[k]) begin
        owed_add[{
          port_opb_reg[k], port_half_reg[k]
        }] = owed_add[{port_opb_reg[k], port_half_reg[k]}] + 1'b1;
      end
    end
    if (unpark && parked_live) begin
      owed_add[{
        parked_opb_reg, parked_half_reg
      }] = owed_add[{parked_opb_reg, parked_half_reg}] + 1'b1;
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
      port_valid_reg   <= 2'b00;
      port_opb_reg     <= 2'b00;
      port_half_reg    <= 2'b00;
      port_flag_reg    <= 2'b00;
      port1_paired_reg <= 1'b0;
      parked_valid_reg <= 1'b0;
      parked_opb_reg   <= 1'b0;
      parked_half_reg  <= 1'b0;
      parked_job_reg   <= {JOB_W{1'b0}};
      prio_reg         <= 1'b0;
      m_ld_agrp_valid  <= 1'b0;
      m_ld_agrp_half   <= 1'b0;
      m_ld_bdone_valid <= 1'b0;
      m_ld_bdone_half  <= 1'b0;
      for (p = 0; p < 2; p = p + 1) begin
        port_job_reg[p] <= {JOB_W{1'b0}};
      end
      for (p = 0; p < 4; p = p + 1) begin
        owed_reg[p]     <= {OWED_W{1'b0}};
        owed_job_reg[p] <= {JOB_W{1'b0}};
      end
    end else begin
      for (p = 0; p < 2; p = p + 1) begin
        if (load[p]) begin
          port_valid_reg[p] <= 1'b1;
          port_opb_reg[p]   <= load_src[p];
          port_half_reg[p]  <= head[load_src[p]][load_head[p]][E_HALF];
          port_flag_reg[p]  <= head_flag[load_src[p]][load_head[p]];
          port_job_reg[p]   <= head[load_src[p]][load_head[p]][E_JOB+:JOB_W];
        end else if (accepted[p]) begin
          port_valid_reg[p] <= 1'b0;
        end
      end
      if (defer && port_flag_reg[1]) begin
        parked_valid_reg <= 1'b1;
        parked_opb_reg   <= port_opb_reg[1];
        parked_half_reg  <= port_half_reg[1];
        parked_job_reg   <= port_job_reg[1];
      end else if (unpark) begin
        parked_valid_reg <= 1'b0;
      end
      if (load[1]) begin
        port1_paired_reg <= paired;
      end else if (accepted[0]) begin
        port1_paired_reg <= 1'b0;
      end

      // Turns alternate whenever both streams have lines
      if ((|head_valid[0]) && (|head_valid[1])) begin
        prio_reg <= !prio_reg;
      end

      // Reports owed per operand and half, one sent per cycle each
      owed_reg[0] <= owed_reg[0] + owed_add[0] - {{(OWED_W - 1) {1'b0}}, take_a & ~send_a_half};
      owed_reg[1] <= owed_reg[1] + owed_add[1] - {{(OWED_W - 1) {1'b0}}, take_a & send_a_half};
      owed_reg[2] <= owed_reg[2] + owed_add[2] - {{(OWED_W - 1) {1'b0}}, take_b & ~send_b_half};
      owed_reg[3] <= owed_reg[3] + owed_add[3] - {{(OWED_W - 1) {1'b0}}, take_b & send_b_half};
      for (p = 0; p < 2; p = p + 1) begin
        if (report_live[p]) begin
          owed_job_reg[{port_opb_reg[p], port_half_reg[p]}] <= port_job_reg[p];
        end
      end
      if (unpark && parked_live) begin
        owed_job_reg[{parked_opb_reg, parked_half_reg}] <= parked_job_reg;
      end
      m_ld_agrp_valid  <= send_a;
      m_ld_agrp_half   <= send_a_half;
      m_ld_bdone_valid <= send_b;
      m_ld_bdone_half  <= send_b_half;
    end
  end

  // Line payload needs no reset
  always @(posedge clk) begin
    for (p = 0; p < 2; p = p + 1) begin
      if (load[p]) begin
        port_row_reg[p]   <= head[load_src[p]][load_head[p]][E_ROW+:BLK_W];
        port_slice_reg[p] <= head[load_src[p]][load_head[p]][E_SLICE+:SLICE_W];
        port_data_reg[p]  <= head[load_src[p]][load_head[p]][E_DATA+:LINE_W];
      end
    end
  end

  assign m_spw_valid = port_valid_reg;
  assign m_spw_half  = port_half_reg;
  assign m_spw_opb   = port_opb_reg;
  assign m_spw_row   = {port_row_reg[1], port_row_reg[0]};
  assign m_spw_slice = {port_slice_reg[1], port_slice_reg[0]};
  assign m_spw_data  = {port_data_reg[1], port_data_reg[0]};

endmodule
