// Parameter records, two 16-byte column records from each 32-byte line.
module tmx_dma_rd_prm #(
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
    m_prm_valid,
    m_prm_par,
    m_prm_col,
    m_prm_data,
    m_ld_pdone_valid,
    m_ld_pdone_par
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

  output reg m_prm_valid;
  output reg m_prm_par;
  output reg [BLK_W-1:0] m_prm_col;
  output reg [PARAM_W-1:0] m_prm_data;
  output reg m_ld_pdone_valid;
  output reg m_ld_pdone_par;

  // Line entry fields
  localparam integer E_DATA = 0;
  localparam integer E_ROW = E_DATA + LINE_W;
  localparam integer E_SLICE = E_ROW + 8;
  localparam integer E_BYTES = E_SLICE + 7;
  localparam integer E_ROWEND = E_BYTES + 6;
  localparam integer E_LAST = E_ROWEND + 1;
  localparam integer E_JOB = E_LAST + 1;
  localparam integer E_HALF = E_JOB + JOB_W;

  reg second_reg;
  reg done_reg;
  reg done_par_reg;
  reg [JOB_W-1:0] done_job_reg;

  wire [JOB_W-1:0] age = s_data[E_JOB+:JOB_W] - oldest_job;
  wire [JOB_W-1:0] stop_age = stop_job - oldest_job;
  wire killed = stop_valid && (age >= stop_age);
  wire [JOB_W-1:0] done_age = done_job_reg - oldest_job;
  wire done_killed = stop_valid && (done_age >= stop_age);
  wire [5:0] nbytes = s_data[E_BYTES+:6];
  wire has_second = (nbytes > 6'd16);
  wire [6:0] slice = s_data[E_SLICE+:7];
  wire [7:0] column = {slice, second_reg};

  // The line leaves after its last record
  wire emit = s_valid && !killed && (column < BLK[7:0]);
  wire line_done = second_reg || !has_second;
  assign s_pop = s_valid && (killed || line_done);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      second_reg       <= 1'b0;
      m_prm_valid      <= 1'b0;
      m_prm_par        <= 1'b0;
      m_ld_pdone_valid <= 1'b0;
      m_ld_pdone_par   <= 1'b0;
      done_reg         <= 1'b0;
      done_par_reg     <= 1'b0;
      done_job_reg     <= {JOB_W{1'b0}};
    end else begin
      m_prm_valid <= emit;
      if (emit) begin
        m_prm_par  <= s_data[E_HALF];
        second_reg <= !line_done;
      end else if (killed) begin
        second_reg <= 1'b0;
      end
      done_reg         <= emit && line_done && s_data[E_LAST];
      done_par_reg     <= s_data[E_HALF];
      done_job_reg     <= s_data[E_JOB+:JOB_W];
      m_ld_pdone_valid <= done_reg && !done_killed;
      m_ld_pdone_par   <= done_par_reg;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      m_prm_col  <= column[BLK_W-1:0];
      m_prm_data <= second_reg ? s_data[E_DATA+PARAM_W+:PARAM_W] : s_data[E_DATA+:PARAM_W];
    end
  end

endmodule
