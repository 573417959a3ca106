// Transposer bench: random sets checked against the load model's transposed lines
module tb_xpose #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
);
  `include "tmx_defs.vh"

  localparam integer SLOTS = (BLK < 64) ? 64 : BLK;
  localparam integer COL_W = $clog2(SLOTS);
  localparam integer WATCHDOG = 2000;
  localparam longint unsigned BASE = 40'h10_0000;

  typedef tmx_load_model_pkg::tmx_load_line_t line_t;

  // Byte image that the sets are cut from
  class set_memory extends tmx_load_model_pkg::tmx_load_source;
    bit [7:0] bytes[longint unsigned];
    virtual function bit [7:0] read_byte(bit [39:0] address);
      return bytes.exists(address) ? bytes[address] : 8'h00;
    endfunction
  endclass

  tmx_load_model_pkg::tmx_load_ref #(LANES, SPM_KB) model = new;
  set_memory memory = new;

  logic clk = 0;
  always #1.25 clk = ~clk;

  logic rst_n;
  logic flush;
  logic s_valid;
  logic s_ready;
  logic [LINE_W-1:0] s_data;
  logic [1:0] s_width;
  logic [3:0] s_groups;
  logic [5:0] s_rows_m1;
  logic [7:0] s_columns;
  logic s_natural;
  logic m_valid;
  logic m_ready;
  logic [2*LINE_W-1:0] m_data;
  logic [2*COL_W-1:0] m_column;
  logic [1:0] m_keep;
  logic m_last;

  tmx_dma_rd_xpose #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .s_valid  (s_valid),
      .s_ready  (s_ready),
      .s_data   (s_data),
      .s_width  (s_width),
      .s_groups (s_groups),
      .s_rows_m1(s_rows_m1),
      .s_columns(s_columns),
      .s_natural(s_natural),
      .m_valid  (m_valid),
      .m_ready  (m_ready),
      .m_data   (m_data),
      .m_column (m_column),
      .m_keep   (m_keep),
      .m_last   (m_last)
  );

  // Test knobs
  string test_name;
  int in_rate;  // percent of cycles with a line offered
  int out_rate;  // percent of cycles with m_ready
  int sets;
  int fixed_width;  // -1 for a random width per set
  bit full_sets;  // every set E rows by BLK columns
  int natural_pct;  // percent of sets read in column order
  int flushes;  // flushes or resets in mid-traffic
  bit use_reset;

  // A set as sent: its lines in arrival order and the model's output lines
  typedef struct {
    int width;
    int groups;
    int rows;
    int columns;
    bit natural;
    logic [LINE_W-1:0] lines[$];
    logic [LINE_W-1:0] want[int];
  } set_t;

  set_t sending;
  set_t expected[$];
  int seen[int];
  int last_column;
  int errors;
  int checked;
  int sets_sent;
  int stalls;
  int flushes_done;
  longint first_in_cycle;
  longint last_out_cycle;
  longint cycle;
  int line_pos;

  function automatic int elements(int width_code);
    return 64 >> width_code;
  endfunction

  function automatic int row_bytes(int width_code, int columns);
    return (width_code == 0) ? (columns + 1) / 2 : columns * (width_code == 1 ? 1 : 2);
  endfunction

  // A transposed B load of one set from a contiguous tile, for the model
  function automatic bit [511:0] set_command(int width_code, int rows, int columns);
    bit [511:0] command = '0;
    command[L_KIND+:LK_W] = LD_B;
    command[L_ADDR+:AXI_AW] = BASE;
    command[L_ROWS+:LROWS_W] = rows;
    command[L_BYTES+:LBYTES_W] = row_bytes(width_code, columns);
    command[L_STRIDE+:32] = row_bytes(width_code, columns);
    command[L_FLAGS+LF_TRANS] = 1'b1;
    command[L_CV_PIX+:CVB_W] = width_code;
    command[L_CV_CBYTES+:CVB_W] = columns;
    return command;
  endfunction

  function automatic void new_set();
    line_t want[$];
    string problem;
    int stride;
    sending.width = (fixed_width >= 0) ? fixed_width : $urandom_range(0, 2);
    sending.columns = full_sets ? BLK : $urandom_range(1, BLK);
    sending.rows = full_sets ? elements(sending.width) : $urandom_range(1, elements(sending.width));
    stride = row_bytes(sending.width, sending.columns);
    sending.groups = (stride + 31) / 32;
    sending.natural = ($urandom_range(99) < natural_pct);
    sending.lines.delete();
    sending.want.delete();
    memory.bytes.delete();

    // Lines past a row's end carry whatever memory holds there
    for (int r = 0; r < sending.rows; r++) begin
      for (int g = 0; g < sending.groups; g++) begin
        logic [LINE_W-1:0] line;
        for (int b = 0; b < 32; b++) begin
          longint unsigned at = BASE + longint'(r) * stride + 32 * g + b;
          bit [7:0] value = 8'($urandom);
          if (32 * g + b < stride) memory.bytes[at] = value;
          line[8*b+:8] = value;
        end
        sending.lines.push_back(line);
      end
    end

    problem = model.load_lines(set_command(sending.width, sending.rows, sending.columns), memory,
                               want);
    if (problem != "") begin
      $display("ERROR the model rejects a set: %s", problem);
      errors++;
    end
    foreach (want[i]) begin
      if (want[i].slice != 0) begin
        $display("ERROR the model gives slice %0d for a set of %0d rows", want[i].slice,
                 sending.rows);
        errors++;
      end
      sending.want[want[i].row] = want[i].data;
    end
    line_pos = 0;
  endfunction

  // Input driver, one line a cycle
  bit driving;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s_valid <= 1'b0;
    end else if (driving) begin
      automatic bit taken = s_valid && s_ready;
      if (taken) begin
        if (sets_sent == 0 && line_pos == 0) first_in_cycle = cycle;
        line_pos++;
        if (line_pos >= sending.lines.size()) begin
          expected.push_back(sending);
          sets_sent++;
          if (sets_sent < sets) new_set();
        end
      end
      if (sets_sent < sets && s_valid && !s_ready) stalls++;
      if (sets_sent < sets && ((s_valid && !taken) || ($urandom_range(1, 100) <= in_rate))) begin
        s_valid <= 1'b1;
        s_data  <= sending.lines[line_pos];
      end else begin
        s_valid <= 1'b0;
        s_data  <= {(LINE_W / 32) {$urandom}};
      end
    end
  end

  // Set shape, stable while a set is offered
  always @* begin
    s_width = 2'(sending.width);
    s_groups = 4'(sending.groups);
    s_rows_m1 = 6'(sending.rows - 1);
    s_columns = 8'(sending.columns);
    s_natural = sending.natural;
  end

  // Output checker: every column of the set once, then m_last
  int idle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    m_ready <= ($urandom_range(1, 100) <= out_rate);
    if (rst_n && !flush && m_valid && m_ready) begin
      idle = 0;
      last_out_cycle = cycle;
      if (expected.size() == 0) begin
        $display("ERROR output pair with no set sent");
        errors++;
      end else begin
        if (!m_keep[0]) begin
          $display("ERROR output pair with no column kept");
          errors++;
        end
        for (int lane = 0; lane < 2; lane++) begin
          automatic int column = int'(m_column[COL_W*lane+:COL_W]);
          automatic logic [LINE_W-1:0] data = m_data[LINE_W*lane+:LINE_W];
          if (!m_keep[lane]) begin
            if (column < expected[0].columns) begin
              $display("ERROR column %0d of %0d dropped", column, expected[0].columns);
              errors++;
            end
            continue;
          end
          if (!expected[0].want.exists(column)) begin
            $display("ERROR column %0d is no column of the set (%0d columns)", column,
                     expected[0].columns);
            errors++;
          end else if (seen.exists(column)) begin
            $display("ERROR column %0d given twice", column);
            errors++;
          end else if (expected[0].natural && column <= last_column) begin
            $display("ERROR column %0d after column %0d in a set read in column order", column,
                     last_column);
            errors++;
          end else begin
            last_column = column;
            seen[column] = 1;
            checked++;
            if (data !== expected[0].want[column]) begin
              if (errors < 5)
                $display("ERROR width %0d set of %0d rows, column %0d: got %h, model %h",
                         expected[0].width, expected[0].rows, column, data,
                         expected[0].want[column]);
              errors++;
            end
          end
        end
        if (m_last) begin
          if (seen.size() != expected[0].columns) begin
            $display("ERROR set ended after %0d of %0d columns", seen.size(), expected[0].columns);
            errors++;
          end
          seen.delete();
          last_column = -1;
          void'(expected.pop_front());
        end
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
  logic [2*LINE_W+2*COL_W+2:0] m_payload_q;
  always @(posedge clk) begin
    if (rst_n && !flush && m_valid_q && !m_ready_q &&
        (!m_valid || {m_last, m_keep, m_column, m_data} !== m_payload_q)) begin
      $display("ERROR output changed while waiting");
      errors++;
    end
    m_valid_q   <= m_valid && rst_n && !flush;
    m_ready_q   <= m_ready;
    m_payload_q <= {m_last, m_keep, m_column, m_data};
  end

  task automatic restart_traffic();
    expected.delete();
    seen.delete();
    last_column = -1;
    new_set();
  endtask

  task automatic run();
    int flush_at[$];
    rst_n = 0;
    flush = 0;
    driving = 0;
    cycle = 0;
    s_valid = 0;
    s_data = '0;
    repeat (3) @(posedge clk);
    rst_n = 1;
    last_column = -1;
    new_set();
    driving = 1;
    for (int f = 0; f < flushes; f++) flush_at.push_back($urandom_range(20, 8 * sets));
    flush_at.sort();
    while (!((sets_sent == sets) && (expected.size() == 0))) begin
      @(posedge clk);
      if (flush_at.size() != 0 && cycle >= flush_at[0]) begin
        void'(flush_at.pop_front());
        // Stop in the middle of a set: wait for a partly sent one
        while (line_pos == 0 && sets_sent < sets) @(posedge clk);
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
        $display("ERROR watchdog: no output for %0d cycles, %0d sets expected", WATCHDOG,
                 expected.size());
        errors++;
        break;
      end
    end
    repeat (20) @(posedge clk);
    if (m_valid) begin
      $display("ERROR output left after the last set");
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    in_rate = 100;
    out_rate = 100;
    sets = 40;
    fixed_width = -1;
    full_sets = 0;
    natural_pct = 0;
    flushes = 0;
    use_reset = 0;
    case (test_name)
      "stream4": begin
        fixed_width = 0;
        full_sets = 1;
        sets = 8;
      end
      "stream8": begin
        fixed_width = 1;
        full_sets = 1;
        sets = 16;
      end
      "stream16": begin
        fixed_width = 2;
        full_sets = 1;
        sets = 32;
      end
      "mixed": begin
        sets = 60;
        natural_pct = 25;
      end
      "natural": begin
        sets = 40;
        natural_pct = 100;
      end
      "ragged4": fixed_width = 0;
      "ragged8": fixed_width = 1;
      "ragged16": fixed_width = 2;
      "random": begin
        in_rate   = 70;
        out_rate  = 60;
        sets      = 80;
        natural_pct = 20;
      end
      "slow_out": begin
        out_rate = 15;
        sets     = 30;
      end
      "slow_in": begin
        in_rate   = 20;
        sets      = 30;
      end
      "flush": begin
        in_rate  = 80;
        out_rate = 70;
        sets     = 60;
        flushes  = 6;
        natural_pct = 20;
      end
      "reset": begin
        in_rate   = 80;
        out_rate  = 70;
        sets      = 60;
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

    // Streaming of full sets of one width: one line a cycle in and two
    // columns a cycle out. The read of a column pair runs ahead of the two
    // rows that reuse its entries, so no line waits and a set moves to the
    // read side with its last line. The last column leaves half a set time
    // and a few cycles after the last set went in.
    if (test_name.substr(0, 5) == "stream") begin
      automatic int groups = (row_bytes(fixed_width, BLK) + 31) / 32;
      automatic int lines = elements(fixed_width) * groups;
      automatic longint span = last_out_cycle - first_in_cycle;
      automatic longint bound = sets * (lines + 1) + lines / 2 + 4;
      $display("stream: %0d sets of %0d lines in %0d cycles, %0d input stalls", sets, lines, span,
               stalls);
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

    $display("%0d lines checked, %0d sets sent, %0d flushes or resets, %0d errors", checked,
             sets_sent, flushes_done, errors);
    if (errors == 0 && checked > 0) $display("RESULT PASS");
    else $display("RESULT FAIL");
    $finish;
  end

endmodule
