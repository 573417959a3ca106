// Queue of SEM_SIGNAL jobs, oldest at the head. The head's write goes out on
// m_sem_* once every earlier job has retired and retires the job when tmx_dma
// answers it. The queue is as deep as the number of jobs in flight, so it
// never refuses a job, and a drain empties it.
module tmx_cmd_sig #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    push,
    push_job,
    push_addr,
    push_value,
    full,
    oldest_job,
    oldest_blocked,
    drain_done,
    done,
    m_sem_valid,
    m_sem_ready,
    m_sem_job,
    m_sem_addr,
    m_sem_data,
    s_sem_done_valid
);

  `include "tmx_defs.vh"

  localparam integer DEPTH = 4;
  localparam integer PTR_W = 2;

  input wire clk;
  input wire rst_n;

  input wire push;
  input wire [JOB_W-1:0] push_job;
  input wire [AXI_AW-1:0] push_addr;
  input wire [31:0] push_value;
  output wire full;

  input wire [JOB_W-1:0] oldest_job;
  input wire oldest_blocked;
  input wire drain_done;
  output wire done;

  output wire m_sem_valid;
  input wire m_sem_ready;
  output wire [JOB_W-1:0] m_sem_job;
  output wire [AXI_AW-1:0] m_sem_addr;
  output wire [31:0] m_sem_data;
  input wire s_sem_done_valid;

  reg [PTR_W:0] count_reg;
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg out_reg;
  reg done_reg;
  reg [JOB_W-1:0] job_reg[0:DEPTH-1];
  reg [AXI_AW-1:0] addr_reg[0:DEPTH-1];
  reg [31:0] value_reg[0:DEPTH-1];

  wire [JOB_W-1:0] head_job = job_reg[head_reg];
  wire queued = count_reg != {(PTR_W + 1) {1'b0}};

  // The write at the head waits for every earlier job to retire, and a drain
  // that stops the job withdraws the request
  wire turn = queued && !out_reg && (head_job == oldest_job) && !oldest_blocked;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {(PTR_W + 1) {1'b0}};
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      out_reg   <= 1'b0;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= s_sem_done_valid && out_reg && !drain_done;
      if (drain_done) begin
        count_reg <= {(PTR_W + 1) {1'b0}};
        head_reg  <= {PTR_W{1'b0}};
        tail_reg  <= {PTR_W{1'b0}};
        out_reg   <= 1'b0;
      end else begin
        count_reg <= count_reg + {{PTR_W{1'b0}}, push} - {{PTR_W{1'b0}}, done_reg};
        if (push) begin
          tail_reg <= tail_reg + 1'b1;
        end
        if (done_reg) begin
          head_reg <= head_reg + 1'b1;
          out_reg  <= 1'b0;
        end else if (turn && m_sem_ready) begin
          out_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      job_reg[tail_reg]   <= push_job;
      addr_reg[tail_reg]  <= push_addr;
      value_reg[tail_reg] <= push_value;
    end
  end

  assign full        = count_reg == DEPTH[PTR_W:0];
  assign done        = done_reg;

  assign m_sem_valid = turn;
  assign m_sem_job   = head_job;
  assign m_sem_addr  = addr_reg[head_reg];
  assign m_sem_data  = value_reg[head_reg];

endmodule
