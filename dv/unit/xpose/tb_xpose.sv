// Transposer bench: random blocks against a plain transpose
module tb_xpose;
  localparam integer LANES = 8;
  localparam integer SPM_KB = 128;
  `include "tmx_defs.vh"

  localparam integer WATCHDOG = 2000;

  logic clk = 0;
  always #1.25 clk = ~clk;

  logic rst_n;
  logic flush;
  logic s_valid;
  logic s_ready;
  logic [LINE_W-1:0] s_data;
  logic [1:0] s_width;
  logic m_valid;
  logic m_ready;
  logic [LINE_W-1:0] m_data;
  logic [5:0] m_index;

  tmx_dma_rd_xpose #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .s_width(s_width),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .m_index(m_index)
  );

  // Test knobs
  string test_name;
  int in_rate;  // percent of cycles with s_valid offered
  int out_rate;  // percent of cycles with m_ready
  int blocks;
  int fixed_width;  // -1 for a random width per block
  int flushes;  // flushes or resets in mid-traffic
  bit use_reset;

  // Scoreboard
  typedef struct {
    logic [LINE_W-1:0] data;
    int index;
  } line_t;
  line_t expected[$];
  int errors;
  int checked;
  int blocks_sent;
  int stalls;
  int flushes_done;
  longint first_in_cycle;
  longint last_out_cycle;
  longint cycle;

  // Block being offered
  logic [LINE_W-1:0] block_lines[64];
  int block_width;
  int block_len;
  int line_pos;

  function automatic int elements(int width_code);
    return 64 >> width_code;
  endfunction

  // Plain transpose: output line j holds element j of every input line
  function automatic void push_expected(int width_code);
    int e = elements(width_code);
    int w = 4 << width_code;
    for (int j = 0; j < e; j++) begin
      line_t out;
      out.data  = '0;
      out.index = j;
      for (int i = 0; i < e; i++) begin
        for (int b = 0; b < w; b++) begin
          out.data[w*i+b] = block_lines[i][w*j+b];
        end
      end
      expected.push_back(out);
    end
  endfunction

  function automatic void new_block();
    block_width = (fixed_width >= 0) ? fixed_width : $urandom_range(0, 2);
    block_len = elements(block_width);
    line_pos = 0;
    for (int i = 0; i < block_len; i++) begin
      for (int k = 0; k < LINE_W / 32; k++) block_lines[i][32*k+:32] = $urandom;
    end
  endfunction

  // Input driver
  bit driving;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s_valid <= 1'b0;
    end else if (driving) begin
      if (s_valid && s_ready) begin
        if (blocks_sent == 0 && line_pos == 0) first_in_cycle = cycle;
        line_pos++;
        if (line_pos == block_len) begin
          push_expected(block_width);
          blocks_sent++;
          if (blocks_sent < blocks) new_block();
        end
      end
      if (blocks_sent < blocks && (s_valid && !s_ready)) stalls++;
      if (blocks_sent < blocks && ((s_valid && !s_ready) || ($urandom_range(1, 100) <= in_rate))) begin
        s_valid <= 1'b1;
        s_data  <= block_lines[line_pos];
        s_width <= (line_pos == 0) ? 2'(block_width) : 2'($urandom);
      end else begin
        s_valid <= 1'b0;
        s_data  <= {(LINE_W / 32) {$urandom}};
        s_width <= 2'($urandom);
      end
    end
  end

  // Output checker
  int idle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    m_ready <= ($urandom_range(1, 100) <= out_rate);
    if (rst_n && !flush && m_valid && m_ready) begin
      idle = 0;
      last_out_cycle = cycle;
      if (expected.size() == 0) begin
        $display("ERROR unexpected output line %0d", m_index);
        errors++;
      end else begin
        automatic line_t exp = expected.pop_front();
        if (m_index !== 6'(exp.index) || m_data !== exp.data) begin
          if (errors < 5) begin
            $display("ERROR line %0d (index %0d): got %h, expected %h", exp.index, m_index, m_data,
                     exp.data);
          end
          errors++;
        end
        checked++;
      end
    end else begin
      idle++;
    end
  end

  // Protocol checks on the outputs
  always @(posedge clk) begin
    if (!rst_n && (s_ready || m_valid)) begin
      $display("ERROR port open in reset");
      errors++;
    end
    if (rst_n && flush && (s_ready || m_valid)) begin
      $display("ERROR port open during flush");
      errors++;
    end
  end
  logic m_valid_q;
  logic m_ready_q;
  logic [LINE_W+5:0] m_payload_q;
  always @(posedge clk) begin
    if (rst_n && !flush && m_valid_q && !m_ready_q &&
        (!m_valid || {m_index, m_data} !== m_payload_q)) begin
      $display("ERROR output changed while waiting");
      errors++;
    end
    m_valid_q   <= m_valid && rst_n && !flush;
    m_ready_q   <= m_ready;
    m_payload_q <= {m_index, m_data};
  end

  task automatic restart_traffic();
    expected.delete();
    new_block();
  endtask

  task automatic run();
    int flush_at[$];
    rst_n = 0;
    flush = 0;
    driving = 0;
    cycle = 0;
    s_valid = 0;
    s_data = '0;
    s_width = 0;
    repeat (3) @(posedge clk);
    rst_n = 1;
    new_block();
    driving = 1;
    for (int f = 0; f < flushes; f++) flush_at.push_back($urandom_range(20, 20 * blocks));
    flush_at.sort();
    while (!((blocks_sent == blocks) && (expected.size() == 0))) begin
      @(posedge clk);
      if (flush_at.size() != 0 && cycle >= flush_at[0]) begin
        void'(flush_at.pop_front());
        // Stop in the middle of a block: wait for a partly sent one
        while (line_pos == 0 && blocks_sent < blocks) @(posedge clk);
        #0.1;
        if (use_reset) rst_n = 0;
        else flush = 1;
        @(posedge clk);
        #0.1;
        rst_n = 1;
        flush = 0;
        restart_traffic();
        flushes_done++;
      end
      if (idle > WATCHDOG) begin
        $display("ERROR watchdog: no output for %0d cycles, %0d lines expected", WATCHDOG,
                 expected.size());
        errors++;
        break;
      end
    end
    repeat (20) @(posedge clk);
    if (m_valid) begin
      $display("ERROR output left after the last block");
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    in_rate = 100;
    out_rate = 100;
    blocks = 40;
    fixed_width = -1;
    flushes = 0;
    use_reset = 0;
    case (test_name)
      "stream4": begin
        fixed_width = 0;
        blocks = 8;
      end
      "stream8": begin
        fixed_width = 1;
        blocks = 16;
      end
      "stream16": begin
        fixed_width = 2;
        blocks = 32;
      end
      "mixed": blocks = 60;
      "random": begin
        in_rate  = 70;
        out_rate = 60;
        blocks   = 80;
      end
      "slow_out": begin
        in_rate  = 100;
        out_rate = 15;
        blocks   = 30;
      end
      "slow_in": begin
        in_rate  = 20;
        out_rate = 100;
        blocks   = 30;
      end
      "flush": begin
        in_rate  = 80;
        out_rate = 70;
        blocks   = 60;
        flushes  = 6;
      end
      "reset": begin
        in_rate   = 80;
        out_rate  = 70;
        blocks    = 60;
        flushes   = 4;
        use_reset = 1;
      end
      default: begin
        $display("ERROR unknown test %s", test_name);
        $display("RESULT FAIL");
        $finish;
      end
    endcase

    run();

    // Streaming of one width: one line per cycle each way, so the last line
    // leaves one block time and a few cycles after the last block went in
    if (test_name.substr(0, 5) == "stream") begin
      automatic longint span = last_out_cycle - first_in_cycle;
      automatic longint bound = (blocks + 1) * elements(fixed_width) + 4;
      $display("stream: %0d blocks of %0d lines in %0d cycles, %0d input stalls", blocks,
               elements(fixed_width), span, stalls);
      if (span > bound || stalls != 0) begin
        $display("ERROR streaming: %0d cycles (at most %0d), %0d input stalls (none allowed)", span,
                 bound, stalls);
        errors++;
      end
    end

    if (flushes_done != flushes) begin
      $display("ERROR %0d of %0d flushes or resets done", flushes_done, flushes);
      errors++;
    end

    $display("%0d lines checked, %0d blocks sent, %0d flushes or resets, %0d errors", checked,
             blocks_sent, flushes_done, errors);
    if (errors == 0 && checked > 0) $display("RESULT PASS");
    else $display("RESULT FAIL");
    $finish;
  end

endmodule
