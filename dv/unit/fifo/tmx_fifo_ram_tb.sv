// Random push and pop against a queue, for tmx_fifo_ram of two shapes
module tmx_fifo_ram_tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;

  always #1 clk = ~clk;

  tmx_fifo_ram_check #(
      .WIDTH(512),
      .DEPTH(16)
  ) u_wide (
      .clk   (clk),
      .rst_n (rst_n),
      .errors()
  );

  tmx_fifo_ram_check #(
      .WIDTH(72),
      .DEPTH(128)
  ) u_deep (
      .clk   (clk),
      .rst_n (rst_n),
      .errors()
  );

  tmx_fifo_ram_check #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_small (
      .clk   (clk),
      .rst_n (rst_n),
      .errors()
  );

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (40000) @(posedge clk);
    errors = u_wide.errors + u_deep.errors + u_small.errors;
    $display("pushed %0d, %0d and %0d words", u_wide.pushed, u_deep.pushed, u_small.pushed);
    if (errors == 0 && u_wide.pushed > 10000 && u_deep.pushed > 10000 && u_small.pushed > 10000)
      $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

module tmx_fifo_ram_check #(
    parameter int WIDTH = 512,
    parameter int DEPTH = 16
) (
    input  logic clk,
    input  logic rst_n,
    output int   errors
);

  logic s_valid;
  logic s_ready;
  logic [WIDTH-1:0] s_data;
  logic m_valid;
  logic m_ready;
  logic [WIDTH-1:0] m_data;
  logic [$clog2(DEPTH):0] count;
  logic flush = 1'b0;
  logic sleep = 1'b0;
  logic [WIDTH-1:0] expected[$];
  int pushed = 0;
  int phase = 0;
  int cycle = 0;

  tmx_fifo_ram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .sleep  (sleep),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word;
  endfunction

  initial begin
    errors = 0;
    s_valid = 1'b0;
    m_ready = 1'b0;
    s_data = '0;
  end

  // Rates change every 2,000 cycles: full rate both sides, slow consumer,
  // slow producer, random; a flush now and then. Full-rate phases check
  // that no bubble appears once the queue holds three words.
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (s_valid && s_ready) begin
        expected.push_back(s_data);
        pushed <= pushed + 1;
      end
      if (m_valid && m_ready) begin
        if (expected.size() == 0) begin
          errors <= errors + 1;
          $display("%m: pop of an empty queue");
        end else begin
          if (m_data !== expected[0]) begin
            errors <= errors + 1;
            $display("%m: cycle %0d got %h expected %h", cycle, m_data, expected[0]);
          end
          void'(expected.pop_front());
        end
      end
      phase = (cycle / 2000) % 4;
      if (!s_valid || s_ready) begin
        s_valid <= (phase == 0) || (phase == 1) ? 1'b1 : (phase == 2) ? ($urandom % 4 == 0) : $urandom % 2;
        s_data  <= random_word();
      end
      m_ready <= (phase == 0) ? 1'b1 : (phase == 1) ? ($urandom % 4 == 0) : (phase == 2) ? 1'b1 : $urandom % 2;
      flush <= (cycle % 3001 == 3000);
      if (flush) begin
        expected.delete();
      end
    end
  end

  // count matches the queue after every edge
  always @(negedge clk) begin
    if (rst_n && !flush && count != expected.size()) begin
      errors <= errors + 1;
      $display("%m: cycle %0d count %0d, queue holds %0d", cycle, count, expected.size());
    end
    // The head shows within two cycles: a word written to the RAM is read
    // one cycle later and reaches the output stage the cycle after that
    if (rst_n && !flush && ((m_valid && expected.size() == 0) || (!m_valid && expected.size() > 2))) begin
      errors <= errors + 1;
      $display("%m: cycle %0d m_valid %0d, queue holds %0d", cycle, m_valid, expected.size());
    end
  end

endmodule
