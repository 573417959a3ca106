// Prior C lines from the parameter stream to tmx_acc, one register stage that
// holds each line until m_pc_ready. The last line of a command pulses cdone.
module tmx_dma_rd_pc #(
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
    s_valid,
    s_data,
    s_pop,
    m_pc_valid,
    m_pc_ready,
    m_pc_row,
    m_pc_line,
    m_pc_c16,
    m_pc_data,
    m_ld_cdone_valid
);

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire stop_valid;
  input wire [JOB_W-1:0] stop_job;
  input wire [JOB_W-1:0] oldest_job;

  input wire s_valid;
  input wire [ENT_W-1:0] s_data;
  output wire s_pop;

  output reg m_pc_valid;
  input wire m_pc_ready;
  output reg [BLK_W-1:0] m_pc_row;
  output reg [PC_LINE_W-1:0] m_pc_line;
  output reg m_pc_c16;
  output reg [LINE_W-1:0] m_pc_data;
  output reg m_ld_cdone_valid;

  // Line entry fields
  localparam integer E_DATA = 0;
  localparam integer E_ROW = E_DATA + LINE_W;
  localparam integer E_SLICE = E_ROW + 8;
  localparam integer E_BYTES = E_SLICE + 7;
  localparam integer E_ROWEND = E_BYTES + 6;
  localparam integer E_LAST = E_ROWEND + 1;
  localparam integer E_JOB = E_LAST + 1;
  localparam integer E_HALF = E_JOB + JOB_W;
  localparam integer E_MODE = E_HALF + 1;
  localparam integer M_C16 = 1;

  reg last_reg;
  reg [JOB_W-1:0] job_reg;

  wire [JOB_W-1:0] stop_age = stop_job - oldest_job;
  wire [JOB_W-1:0] head_age = s_data[E_JOB+:JOB_W] - oldest_job;
  wire [JOB_W-1:0] out_age = job_reg - oldest_job;
  wire head_killed = stop_valid && (head_age >= stop_age);
  wire out_killed = stop_valid && (out_age >= stop_age);

  wire out_take = m_pc_valid && m_pc_ready;
  wire load = s_valid && !head_killed && (!m_pc_valid || m_pc_ready);
  assign s_pop = s_valid && (head_killed || !m_pc_valid || m_pc_ready);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      m_pc_valid       <= 1'b0;
      m_ld_cdone_valid <= 1'b0;
      last_reg         <= 1'b0;
      job_reg          <= {JOB_W{1'b0}};
    end else begin
      m_ld_cdone_valid <= out_take && last_reg && !out_killed;
      if (load) begin
        m_pc_valid <= 1'b1;
        last_reg   <= s_data[E_LAST];
        job_reg    <= s_data[E_JOB+:JOB_W];
      end else if (out_take) begin
        m_pc_valid <= 1'b0;
      end
    end
  end

  // Line payload needs no reset
  always @(posedge clk) begin
    if (load) begin
      m_pc_row  <= s_data[E_ROW+:BLK_W];
      m_pc_line <= s_data[E_SLICE+:PC_LINE_W];
      m_pc_c16  <= s_data[E_MODE+M_C16];
      m_pc_data <= s_data[E_DATA+:LINE_W];
    end
  end

  wire unused_fields = ^{s_data[E_HALF], s_data[E_ROWEND],
                         s_data[E_BYTES+:6], s_data[E_SLICE+PC_LINE_W+:7-PC_LINE_W],
                         s_data[E_ROW+BLK_W+:8-BLK_W], s_data[E_MODE]};

endmodule
