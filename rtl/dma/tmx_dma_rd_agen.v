// Read burst generator for one stream. A command is walked as one span of
// beats or as one group of beats per row, and each group is cut into INCR
// bursts of at most MAX_BEATS beats that never cross a 4 KB boundary. The row
// address advances by the stride in one place, so other row walks can replace
// that step later. A stopped job issues nothing more.
module tmx_dma_rd_agen #(
    parameter integer LANES     = 8,
    parameter integer SPM_KB    = 128,
    parameter integer MAX_BEATS = 16
) (
    clk,
    rst_n,
    flush,
    stop_valid,
    stop_job,
    oldest_job,
    s_cmd_valid,
    s_cmd_ready,
    s_cmd_job,
    s_cmd_addr,
    s_cmd_span,
    s_cmd_rows_m1,
    s_cmd_bytes,
    s_cmd_stride,
    s_cmd_beats,
    m_start_valid,
    m_start_ready,
    credit,
    m_burst_valid,
    m_burst_ready,
    m_burst_addr,
    m_burst_len,
    m_burst_job,
    idle
);

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire stop_valid;
  input wire [JOB_W-1:0] stop_job;
  input wire [JOB_W-1:0] oldest_job;

  input wire s_cmd_valid;
  output wire s_cmd_ready;
  input wire [JOB_W-1:0] s_cmd_job;
  input wire [AXI_AW-1:0] s_cmd_addr;
  input wire s_cmd_span;
  input wire [7:0] s_cmd_rows_m1;
  input wire [LBYTES_W-1:0] s_cmd_bytes;
  input wire [31:0] s_cmd_stride;
  input wire [15:0] s_cmd_beats;

  output wire m_start_valid;
  input wire m_start_ready;

  input wire [4:0] credit;

  output wire m_burst_valid;
  input wire m_burst_ready;
  output wire [AXI_AW-1:0] m_burst_addr;
  output wire [3:0] m_burst_len;
  output wire [JOB_W-1:0] m_burst_job;
  output wire idle;

  localparam integer BEAT_AW = AXI_AW - 6;
  localparam [4:0] MAX_B = MAX_BEATS[4:0];

  reg                 busy_reg;
  reg                 setup_reg;
  reg  [   JOB_W-1:0] job_reg;
  reg                 span_reg;
  reg  [         7:0] rows_left_reg;
  reg  [LBYTES_W-1:0] bytes_reg;
  reg  [        31:0] stride_reg;
  reg  [        15:0] beats_reg;
  reg  [  AXI_AW-1:0] row_addr_reg;
  reg  [ BEAT_AW-1:0] cur_reg;
  reg  [        15:0] left_reg;

  // Stop checks for the queued and the running command
  wire [   JOB_W-1:0] stop_age = stop_job - oldest_job;
  wire [   JOB_W-1:0] head_age = s_cmd_job - oldest_job;
  wire [   JOB_W-1:0] run_age = job_reg - oldest_job;
  wire                head_killed = stop_valid && (head_age >= stop_age);
  wire                run_killed = stop_valid && (run_age >= stop_age);

  wire                start = !busy_reg && s_cmd_valid && !head_killed && m_start_ready;
  assign s_cmd_ready   = !busy_reg && s_cmd_valid && (head_killed || m_start_ready);
  assign m_start_valid = !busy_reg && s_cmd_valid && !head_killed;

  // Burst length from the group rest, the burst limit and the 4 KB page
  // rest. A burst waits until the credit covers all of it, because partial
  // bursts of a stream with reserved beats would take many read slots.
  wire [6:0] page_left = 7'd64 - {1'b0, cur_reg[5:0]};
  wire [4:0] cap_a = (left_reg < {11'd0, MAX_B}) ? left_reg[4:0] : MAX_B;
  wire [4:0] cap_b = ({2'd0, cap_a} < page_left) ? cap_a : page_left[4:0];
  wire [4:0] beats = (cap_b <= credit) ? cap_b : 5'd0;

  wire issue_ok = busy_reg && !setup_reg && !run_killed && (beats != 5'd0);
  wire issue = issue_ok && m_burst_ready;
  wire group_done = ({11'd0, beats} == left_reg);

  // Row geometry, set up one cycle before the row's first burst
  wire [12:0] row_span = {7'd0, row_addr_reg[5:0]} + {1'b0, bytes_reg};
  wire [6:0] row_beats = row_span[12:6] + {6'd0, row_span[5:0] != 6'd0};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      busy_reg      <= 1'b0;
      setup_reg     <= 1'b0;
      job_reg       <= {JOB_W{1'b0}};
      span_reg      <= 1'b0;
      rows_left_reg <= 8'd0;
      bytes_reg     <= {LBYTES_W{1'b0}};
      stride_reg    <= 32'd0;
      beats_reg     <= 16'd0;
      row_addr_reg  <= {AXI_AW{1'b0}};
      cur_reg       <= {BEAT_AW{1'b0}};
      left_reg      <= 16'd0;
    end else if (start) begin
      busy_reg      <= 1'b1;
      setup_reg     <= 1'b1;
      job_reg       <= s_cmd_job;
      span_reg      <= s_cmd_span;
      rows_left_reg <= s_cmd_rows_m1;
      bytes_reg     <= s_cmd_bytes;
      stride_reg    <= s_cmd_stride;
      beats_reg     <= s_cmd_beats;
      row_addr_reg  <= s_cmd_addr;
    end else if (busy_reg && run_killed) begin
      busy_reg <= 1'b0;
    end else if (setup_reg) begin
      setup_reg <= 1'b0;
      cur_reg   <= row_addr_reg[AXI_AW-1:6];
      left_reg  <= span_reg ? beats_reg : {9'd0, row_beats};
    end else if (issue) begin
      cur_reg  <= cur_reg + {{(BEAT_AW - 5) {1'b0}}, beats};
      left_reg <= left_reg - {11'd0, beats};
      if (group_done) begin
        if (span_reg || (rows_left_reg == 8'd0)) begin
          busy_reg <= 1'b0;
        end else begin
          rows_left_reg <= rows_left_reg - 1'b1;
          row_addr_reg  <= row_addr_reg + {8'd0, stride_reg};
          setup_reg     <= 1'b1;
        end
      end
    end
  end

  assign m_burst_valid = issue_ok;
  assign m_burst_addr  = {cur_reg, 6'd0};
  assign m_burst_len   = beats[3:0] - 1'b1;
  assign m_burst_job   = job_reg;
  assign idle          = !busy_reg;

endmodule
