// Scratchpad testbench: dense and sparse chunks on alternating halves while
// the DMA side fills the other half, with the A pre-read of every sparse
// A-load step. The bound tmx_spm checker compares every line, index line and
// stall against its shadow copy of the writes.
module tb_spm;

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  localparam integer PORTS = 4;
  localparam integer CHUNKS = 12;
  localparam integer WATCHDOG = 2000000;

  reg clk;
  reg rst_n;
  reg flush;
  reg sleep;

  reg step_valid;
  reg step_half;
  reg step_aload;
  reg [SLICE_W-1:0] step_k;
  reg [TAG_W-1:0] step_tag;
  reg pre_valid;
  reg pre_half;
  reg [SUB_W-1:0] pre_ti;
  reg [SLICE_W-1:0] pre_line;

  reg [PORTS-1:0] spw_valid;
  wire [PORTS-1:0] spw_ready;
  reg [PORTS-1:0] spw_half;
  reg [PORTS*BLK_W-1:0] spw_row;
  reg [PORTS*SLICE_W-1:0] spw_slice;
  reg [PORTS*LINE_W-1:0] spw_data;

  reg isw_valid;
  wire isw_ready;
  reg isw_half;
  reg [SUB_W-1:0] isw_grp;
  reg [SSLICE_W-1:0] isw_slice;
  reg [IDX_LINE_W-1:0] isw_data;

  wire line_valid;
  wire line_aload;
  wire [LANES*LINE_W-1:0] line_a;
  wire [LANES*LINE_W-1:0] line_a2;
  wire [LANES*LINE_W-1:0] line_b;
  wire [TAG_W-1:0] line_tag;
  wire [IDX_LINE_W-1:0] line_idx;
  wire [SCL_LINE_W-1:0] scale_a;
  wire [SCL_LINE_W-1:0] scale_b;
  wire stall_bank;

  tmx_spm #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_spm (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .sleep       (sleep),
      .s_step_valid(step_valid),
      .s_step_half (step_half),
      .s_step_aload(step_aload),
      .s_step_k    (step_k),
      .s_step_tag  (step_tag),
      .m_line_valid(line_valid),
      .m_line_aload(line_aload),
      .m_line_a    (line_a),
      .m_line_b    (line_b),
      .m_line_tag  (line_tag),
      .s_spw_valid (spw_valid),
      .s_spw_ready (spw_ready),
      .s_spw_half  (spw_half),
      .s_spw_row   (spw_row),
      .s_spw_slice (spw_slice),
      .s_spw_data  (spw_data),
      .s_ssw_valid (1'b0),
      .s_ssw_ready (),
      .s_ssw_half  (1'b0),
      .s_ssw_op    (1'b0),
      .s_ssw_grp   ({SUB_W{1'b0}}),
      .s_ssw_slice ({SLICE_W{1'b0}}),
      .s_ssw_data  ({SCL_LINE_W{1'b0}}),
      .m_scale_a   (scale_a),
      .m_scale_b   (scale_b),
      .s_pre_valid (pre_valid),
      .s_pre_half  (pre_half),
      .s_pre_ti    (pre_ti),
      .s_pre_line  (pre_line),
      .m_line_a2   (line_a2),
      .s_isw_valid (isw_valid),
      .s_isw_ready (isw_ready),
      .s_isw_half  (isw_half),
      .s_isw_grp   (isw_grp),
      .s_isw_slice (isw_slice),
      .s_isw_data  (isw_data),
      .m_idx       (line_idx),
      .stall_bank  (stall_bank)
  );

  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  // Half hand-over between the fill and compute processes
  int b_done[2];
  int a_groups[2];
  bit full[2];
  int filled;
  int computed;
  int steps;
  int sparse_steps;
  int pre_reads;
  int pre_shared;
  int stalls;
  int sleeps;

  always @(posedge clk) if (rst_n && stall_bank) stalls++;

  function automatic bit [LINE_W-1:0] random_line();
    bit [LINE_W-1:0] line;
    for (int w = 0; w < LINE_W / 32; w++) line[32*w+:32] = $urandom;
    return line;
  endfunction

  // One line through write port p, waiting on its ready
  task automatic write_line(int p, bit half, int row, int slice);
    @(negedge clk);
    spw_valid[p] = 1'b1;
    spw_half[p] = half;
    spw_row[p*BLK_W+:BLK_W] = BLK_W'(row);
    spw_slice[p*SLICE_W+:SLICE_W] = SLICE_W'(slice);
    spw_data[p*LINE_W+:LINE_W] = random_line();
    forever begin
      @(posedge clk);
      if (spw_ready[p]) break;
    end
    @(negedge clk);
    spw_valid[p] = 1'b0;
  endtask

  task automatic write_index(bit half, int group, int slice);
    @(negedge clk);
    isw_valid = 1'b1;
    isw_half = half;
    isw_grp = SUB_W'(group);
    isw_slice = SSLICE_W'(slice);
    for (int w = 0; w < IDX_LINE_W / 32; w++) isw_data[32*w+:32] = $urandom;
    forever begin
      @(posedge clk);
      if (isw_ready) break;
    end
    @(negedge clk);
    isw_valid = 1'b0;
  endtask

  // B side first (value lines on port 2, the rest on port 3, index lines),
  // then the A row groups in order on ports 0 and 1
  task automatic fill(bit half);
    fork
      for (int r = 0; r < BLK; r += 2)
      for (int l = 0; l < SLICES; l++) write_line(2, half, r, l);
      for (int r = 1; r < BLK; r += 2)
      for (int l = 0; l < SLICES; l++) write_line(3, half, r, l);
      for (int g = 0; g < SUB; g++) for (int l = 0; l < SSLICES; l++) write_index(half, g, l);
    join
    b_done[half] = 1;
    for (int g = 0; g < SUB; g++) begin
      fork
        for (int r = g * LANES; r < (g + 1) * LANES; r += 2)
        for (int l = 0; l < SLICES; l++) write_line(0, half, r, l);
        for (int r = g * LANES + 1; r < (g + 1) * LANES; r += 2)
        for (int l = 0; l < SLICES; l++) write_line(1, half, r, l);
      join
      a_groups[half] = g + 1;
    end
  endtask

  // Compute slots. A slot is one cycle with an optional step and an
  // optional pre-read. The last slot is held back, so that the pre-read of
  // a sparse A-load step can share the cycle of the step before it.
  typedef struct {
    bit step;
    bit half;
    bit aload;
    int k;
    int ti;
    int tj;
    bit sparse;
    bit zero_high;
    bit pre;
    bit pre_half;
    int pre_ti;
    int pre_line;
  } slot_t;

  slot_t held;
  bit holding;

  task automatic drive(slot_t slot);
    @(negedge clk);
    step_valid = slot.step;
    step_half = slot.half;
    step_aload = slot.aload;
    step_k = SLICE_W'(slot.k);
    step_tag = TAG_W'({$urandom, $urandom, $urandom});
    step_tag[T_ROWM+:LANES] = ($urandom_range(0, 3) == 0) ? LANES'($urandom) : {LANES{1'b1}};
    step_tag[T_COLM+:LANES] = ($urandom_range(0, 3) == 0) ? LANES'($urandom) : {LANES{1'b1}};
    step_tag[T_FMT_A+:FMT_W] = slot.sparse ? FMT_E4M3 : FMT_INT8;
    step_tag[T_FMT_B+:FMT_W] = slot.sparse ? FMT_E5M2 : FMT_INT8;
    step_tag[T_TI+:SUB_W] = SUB_W'(slot.ti);
    step_tag[T_TJ+:SUB_W] = SUB_W'(slot.tj);
    step_tag[T_SPARSE] = slot.sparse;
    step_tag[T_SPZHI] = slot.zero_high;
    pre_valid = slot.pre;
    pre_half = slot.pre_half;
    pre_ti = SUB_W'(slot.pre_ti);
    pre_line = SLICE_W'(slot.pre_line);
    if (slot.step) steps++;
    if (slot.step && slot.sparse) sparse_steps++;
    if (slot.pre) pre_reads++;
    if (slot.pre && slot.step) pre_shared++;
  endtask

  task automatic release_held();
    if (holding) drive(held);
    holding = 0;
  endtask

  task automatic issue(slot_t slot);
    if (slot.step && slot.sparse && slot.aload) begin
      slot_t pre = '{default: 0};
      if (holding && held.step && held.aload) release_held();
      if (!holding || $urandom_range(0, 3) == 0) begin
        release_held();
        held = pre;
        holding = 1;
      end
      held.pre = 1;
      held.pre_half = slot.half;
      held.pre_ti = slot.ti;
      held.pre_line = 2 * slot.k;
    end
    release_held();
    held = slot;
    holding = 1;
  endtask

  task automatic bubble();
    slot_t idle = '{default: 0};
    issue(idle);
  endtask

  task automatic compute(bit half, bit sparse);
    int slices = sparse ? SSLICES : SLICES;
    for (int ti = 0; ti < SUB; ti++) begin
      if (a_groups[half] <= ti) begin
        pause();
        wait (a_groups[half] > ti);
      end
      for (int k = 0; k < slices; k++) begin
        bit zero_high = sparse && $urandom_range(0, 5) == 0;
        for (int tj = 0; tj < SUB; tj++) begin
          slot_t slot = '{default: 0};
          slot.step = 1;
          slot.half = half;
          slot.aload = (tj == 0);
          slot.k = k;
          slot.ti = ti;
          slot.tj = tj;
          slot.sparse = sparse;
          slot.zero_high = zero_high;
          issue(slot);
          if ($urandom_range(0, 7) == 0) bubble();
        end
      end
    end
  endtask

  // Drive the held slot, then idle
  task automatic pause();
    release_held();
    @(negedge clk);
    step_valid = 1'b0;
    pre_valid  = 1'b0;
  endtask

  initial begin
    rst_n = 0;
    flush = 0;
    sleep = 0;
    step_valid = 0;
    step_half = 0;
    step_aload = 0;
    step_k = '0;
    step_tag = '0;
    pre_valid = 0;
    pre_half = 0;
    pre_ti = '0;
    pre_line = '0;
    spw_valid = '0;
    spw_half = '0;
    spw_row = '0;
    spw_slice = '0;
    spw_data = '0;
    isw_valid = 0;
    isw_half = 0;
    isw_grp = '0;
    isw_slice = '0;
    isw_data = '0;
    holding = 0;
    b_done = '{0, 0};
    a_groups = '{0, 0};
    full = '{0, 0};
    repeat (4) @(negedge clk);
    rst_n = 1;

    fork
      // DMA side: fill a half once compute has released it
      for (int c = 0; c < CHUNKS; c++) begin
        automatic bit half = c[0];
        wait (!full[half]);
        full[half] = 1;
        fill(half);
        filled++;
      end

      // Compute side: dense and sparse chunks in random order, back to back
      // when the next half is ready, with a sleep now and then between them
      for (int c = 0; c < CHUNKS; c++) begin
        automatic bit half = c[0];
        automatic bit sparse = $urandom_range(0, 2) != 0;
        if (!(full[half] && b_done[half] != 0)) begin
          pause();
          wait (full[half] && b_done[half] != 0);
        end
        compute(half, sparse);

        // The chunk's last slot may still be held, and goes out at the next
        // falling edge at the latest, so the half is handed back after two
        fork
          begin
            repeat (2) @(negedge clk);
            b_done[half] = 0;
            a_groups[half] = 0;
            full[half] = 0;
          end
        join_none
        computed++;
        if (c == CHUNKS - 1) pause();
        else if ($urandom_range(0, 2) == 0) begin
          pause();
          @(negedge clk);
          sleep = 1;
          sleeps++;
          repeat ($urandom_range(2, 20)) @(negedge clk);
          sleep = 0;
          @(negedge clk);
        end
      end

      begin
        repeat (WATCHDOG) @(posedge clk);
        $display("watchdog: no finish after %0d cycles", WATCHDOG);
        $display("0 passed, 1 failed");
        $fatal(1, "watchdog");
      end
    join_any
    wait (computed == CHUNKS);
    repeat (4) @(negedge clk);

    $display("%0d chunks, %0d steps, %0d sparse, %0d pre-reads (%0d beside a step), %0d stall cycles, %0d sleeps",
             computed, steps, sparse_steps, pre_reads, pre_shared, stalls, sleeps);
    if (pre_reads == 0 || pre_shared == 0 || pre_shared == pre_reads || stalls == 0 || sleeps == 0) begin
      $display("stimulus missed a case it must cover");
      $display("0 passed, 1 failed");
      $fatal(1, "coverage");
    end
    $display("%0d passed, 0 failed", computed);
    $finish;
  end

endmodule
