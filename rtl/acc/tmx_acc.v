// Output-stationary accumulator. Every step reads one sub-tile entry from the
// 1R1W banks, adds the lanes' group sums in INT32, FP32 or FP16 as its tag
// says and writes the entry back ten cycles after the read. FP4 and sparse
// FP8 steps bring two group sums, which join in series, lower K first. A
// write that lands between the read and the first adder is forwarded. The
// first update of an entry starts from zero, the column bias or the prior C
// written into the banks beforehand, and the last one goes to the drain
// buffer. Each entry whose prior C is complete is reported to the sequencer.
module tmx_acc (
    clk,
    rst_n,
    flush,
    sleep,
    s_gs_valid,
    s_gs_tag,
    s_gs_data,
    s_prm_valid,
    s_prm_par,
    s_prm_col,
    s_prm_data,
    s_pc_valid,
    s_pc_ready,
    s_pc_row,
    s_pc_line,
    s_pc_c16,
    s_pc_data,
    m_pc_done,
    m_pc_entry,
    m_drain_free,
    m_drn_valid,
    m_drn_ready,
    m_drn_data,
    m_drn_col,
    m_drn_count,
    m_drn_rowend,
    m_drn_blkend,
    m_drn_par
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  localparam integer STAGES = 10;
  localparam integer BANK_DEPTH = SUB * SUB / 2;
  localparam integer BANK_AW = ENTRY_W - 1;
  // Lanes per bank word, two apart from the single-lane build
  localparam integer BANK_LANES = (NLANE > 1) ? 2 : 1;
  localparam integer BANK_PAIRS = NLANE / BANK_LANES;
  localparam integer BANK_W = 32 * BANK_LANES;
  localparam integer COUNT_W = $clog2(2 * LANES + 1);
  localparam integer DRAIN_ROWS = 4;

  // Control carried with each stage
  localparam integer C_ROWM = 0;
  localparam integer C_COLM = C_ROWM + LANES;
  localparam integer C_ENTRY = C_COLM + LANES;
  localparam integer C_TWO = C_ENTRY + ENTRY_W;
  localparam integer C_ACC = C_TWO + 1;
  localparam integer C_READ = C_ACC + ACC_W;
  localparam integer C_FINAL = C_READ + 1;
  localparam integer C_ROWEND = C_FINAL + 1;
  localparam integer C_BLKEND = C_ROWEND + 1;
  localparam integer C_PAR = C_BLKEND + 1;
  localparam integer CTL_W = C_PAR + 1;

  localparam [1:0] START_RAM = 2'd0;
  localparam [1:0] START_BYPASS = 2'd1;
  localparam [1:0] START_ZERO = 2'd2;
  localparam [1:0] START_BIAS = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire sleep;

  input wire s_gs_valid;
  input wire [TAG_W-1:0] s_gs_tag;
  input wire [NLANE*GS_SLOTS*GS_W-1:0] s_gs_data;

  input wire s_prm_valid;
  input wire s_prm_par;
  input wire [BLK_W-1:0] s_prm_col;
  input wire [PARAM_W-1:0] s_prm_data;

  input wire s_pc_valid;
  output wire s_pc_ready;
  input wire [BLK_W-1:0] s_pc_row;
  input wire [PC_LINE_W-1:0] s_pc_line;
  input wire s_pc_c16;
  input wire [LINE_W-1:0] s_pc_data;
  output wire m_pc_done;
  output wire [ENTRY_W-1:0] m_pc_entry;

  output wire [SUB-1:0] m_drain_free;
  output wire m_drn_valid;
  input wire m_drn_ready;
  output wire [2*LANES*32-1:0] m_drn_data;
  output wire [BLK_W-1:0] m_drn_col;
  output wire [COUNT_W-1:0] m_drn_count;
  output wire m_drn_rowend;
  output wire m_drn_blkend;
  output wire m_drn_par;

  // Arriving step
  wire arrive = s_gs_valid && rst_n && !flush;
  wire [ENTRY_W-1:0] entry_in = {s_gs_tag[T_TI+:SUB_W], s_gs_tag[T_TJ+:SUB_W]};
  wire init_in = s_gs_tag[T_INIT];
  wire [1:0] initsel_in = s_gs_tag[T_INITSEL+:2];
  wire read_in = !init_in || initsel_in == INIT_PRIOR;
  wire bias_in = initsel_in == INIT_BIAS;
  wire [FMT_W-1:0] fmt_in = s_gs_tag[T_FMT_A+:FMT_W];
  wire sparse_fp8_in = s_gs_tag[T_SPARSE] && ((fmt_in == FMT_E4M3) || (fmt_in == FMT_E5M2));
  wire two_in = (fmt_in == FMT_FP4) || (fmt_in == FMT_MXFP4) || sparse_fp8_in;
  wire [ACC_W-1:0] acc_in = s_gs_tag[T_ACC+:ACC_W];

  wire [CTL_W-1:0] ctl_in;
  assign ctl_in[C_ROWM+:LANES] = s_gs_tag[T_ROWM+:LANES];
  assign ctl_in[C_COLM+:LANES] = s_gs_tag[T_COLM+:LANES];
  assign ctl_in[C_ENTRY+:ENTRY_W] = entry_in;
  assign ctl_in[C_TWO] = two_in;
  assign ctl_in[C_ACC+:ACC_W] = acc_in;
  assign ctl_in[C_READ] = read_in;
  assign ctl_in[C_FINAL] = s_gs_tag[T_FINAL];
  assign ctl_in[C_ROWEND] = s_gs_tag[T_ROWEND];
  assign ctl_in[C_BLKEND] = s_gs_tag[T_BLKEND];
  assign ctl_in[C_PAR] = s_gs_tag[T_PAR];

  // Stage pipeline
  reg [STAGES:1] valid_reg;
  reg [CTL_W-1:0] ctl_reg[1:STAGES];
  integer k;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-1:1], arrive};
    end
  end

  always @(posedge clk) begin
    if (arrive) begin
      ctl_reg[1] <= ctl_in;
    end
    for (k = 2; k <= STAGES; k = k + 1) begin
      if (valid_reg[k-1]) begin
        ctl_reg[k] <= ctl_reg[k-1];
      end
    end
  end

  // Write stage
  wire write_valid = valid_reg[STAGES];
  wire [CTL_W-1:0] write_ctl = ctl_reg[STAGES];
  wire [ENTRY_W-1:0] write_entry = write_ctl[C_ENTRY+:ENTRY_W];
  wire write_final = write_ctl[C_FINAL];
  wire write_ram = write_valid && !write_final;

  // Forwarding. The sequencer keeps two updates of an entry at least eight
  // cycles apart, so the earlier one reaches the write stage at most ten
  // cycles after the later one's read (stage 0), and then at most one such
  // write exists. At stage 0 the RAM would return the old word, so the lanes
  // capture the write value. At stages 1 and 2 it replaces the start value.
  wire hit_in = arrive && read_in && write_ram && write_entry == entry_in;

  // The stage 1 and 2 hits are compared a cycle early, between stage 9 and
  // the stages that move into 1 and 2, and every lane registers its own copy.
  // The compare driving the start muxes of all 64 lanes directly missed the
  // cycle by 830 ps. The pipeline never stalls, so the early compare is exact.
  wire live = rst_n && !flush;
  wire write_ram_next = valid_reg[STAGES-1] && !ctl_reg[STAGES-1][C_FINAL];
  wire [ENTRY_W-1:0] write_entry_next = ctl_reg[STAGES-1][C_ENTRY+:ENTRY_W];
  wire hit_1_next = arrive && read_in && write_ram_next && write_entry_next == entry_in;
  wire hit_2_next = live && valid_reg[1] && ctl_reg[1][C_READ] && write_ram_next &&
      write_entry_next == ctl_reg[1][C_ENTRY+:ENTRY_W];

  wire [1:0] start_in = !read_in ? (bias_in ? START_BIAS : START_ZERO) :
      (hit_in ? START_BYPASS : START_RAM);

  // Bias banks. The bias is written one column at a time and an init step
  // reads LANES columns at once, which a RAM macro without a write mask
  // cannot serve, so it stays in flops, split into 2*LANES banks of 512 bits
  // (shipped build) to keep each array under 4,096 bits. Column c of parity p
  // sits in bank c mod 2*LANES at word {p, c div 2*LANES}, so the columns of
  // a sub-tile come from LANES different banks.
  localparam integer BIAS_BANKS = 2 * LANES;
  localparam integer BIAS_SHIFT = $clog2(BIAS_BANKS);
  localparam integer BIAS_WORDS = 2 * BLK / BIAS_BANKS;

  wire [BLK_W-BIAS_SHIFT:0] bias_waddr = {s_prm_par, s_prm_col[BLK_W-1:BIAS_SHIFT]};
  wire [BLK_W-BIAS_SHIFT:0] bias_raddr = {s_gs_tag[T_PAR], s_gs_tag[T_TJ+1+:SUB_W-1]};
  wire [31:0] bias_words[0:BIAS_BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < BIAS_BANKS; bank = bank + 1) begin : g_bias
      localparam [BIAS_SHIFT-1:0] BANK = bank;
      reg [31:0] word_reg[0:BIAS_WORDS-1];
      always @(posedge clk) begin
        if (s_prm_valid && rst_n && s_prm_col[BIAS_SHIFT-1:0] == BANK) begin
          word_reg[bias_waddr] <= s_prm_data[P_BIAS+:32];
        end
      end
      assign bias_words[bank] = word_reg[bias_raddr];
    end
  endgenerate

  // Bias of each lane column, picked as the step arrives and rounded to FP16
  // in the next cycle for FP16 accumulation
  reg [31:0] bias_1_col[0:LANES-1];
  wire [LANES*32-1:0] bias_start;
  wire acc16_1 = ctl_reg[1][C_ACC+:ACC_W] == ACC_FP16;

  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_bias_col
      localparam [LANE_W-1:0] J = j;
      wire [BIAS_SHIFT-1:0] bias_bank;
      wire [15:0] bias_half;

      if (LANES > 1) begin : g_bank_lanes
        assign bias_bank = {s_gs_tag[T_TJ], J};
      end else begin : g_bank_tj
        assign bias_bank = s_gs_tag[T_TJ];
      end

      always @(posedge clk) begin
        if (arrive && init_in && bias_in && s_gs_tag[T_COLM+j]) begin
          bias_1_col[j] <= bias_words[bias_bank];
        end
      end
      tmx_acc_half u_half (
          .value(bias_1_col[j]),
          .half (bias_half)
      );
      assign bias_start[j*32+:32] = acc16_1 ? {16'd0, bias_half} : bias_1_col[j];
    end
  endgenerate

  // Prior C
  wire pc_busy;
  wire [2*BANK_PAIRS-1:0] pc_wen;
  wire [BANK_AW-1:0] pc_waddr;
  wire [2*BANK_PAIRS*BANK_W-1:0] pc_wdata;

  tmx_acc_prior #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_prior (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .open_valid (arrive && init_in && !s_gs_tag[T_FINAL]),
      .open_entry (entry_in),
      .close_valid(write_valid && write_final),
      .close_entry(write_entry),
      .step_write (write_ram),
      .step_half  (write_entry[0]),
      .s_pc_valid (s_pc_valid),
      .s_pc_ready (s_pc_ready),
      .s_pc_row   (s_pc_row),
      .s_pc_line  (s_pc_line),
      .s_pc_c16   (s_pc_c16),
      .s_pc_data  (s_pc_data),
      .m_busy     (pc_busy),
      .m_pc_done  (m_pc_done),
      .m_pc_entry (m_pc_entry),
      .m_wen      (pc_wen),
      .m_waddr    (pc_waddr),
      .m_wdata    (pc_wdata)
  );

  // Banks, one per lane pair and entry half
  wire [NLANE*32-1:0] write_values;
  wire [NLANE*32-1:0] read_values;
  wire [NLANE-1:0] active_in;
  wire [NLANE-1:0] active_write;

  genvar pair, half;
  generate
    for (pair = 0; pair < BANK_PAIRS; pair = pair + 1) begin : g_pair
      wire [2*BANK_W-1:0] rdata;
      for (half = 0; half < 2; half = half + 1) begin : g_half
        wire read = arrive && read_in && !hit_in && entry_in[0] == half &&
            (|active_in[BANK_LANES*pair+:BANK_LANES]);
        wire step_write = write_ram && write_entry[0] == half &&
            (|active_write[BANK_LANES*pair+:BANK_LANES]);
        wire prior_write = pc_wen[2*pair+half];
        tmx_ram_1r1w #(
            .DEPTH(BANK_DEPTH),
            .WIDTH(BANK_W)
        ) u_bank (
            .clk(clk),
            .sleep(sleep),
            .ren(read),
            .raddr(entry_in[ENTRY_W-1:1]),
            .rdata(rdata[half*BANK_W+:BANK_W]),
            .wen(step_write || prior_write),
            .waddr(step_write ? write_entry[ENTRY_W-1:1] : pc_waddr),
            .wdata(step_write ? write_values[pair*BANK_W+:BANK_W] :
                pc_wdata[(2*pair+half)*BANK_W+:BANK_W])
        );
      end
      assign read_values[pair*BANK_W+:BANK_W] = ctl_reg[1][C_ENTRY] ?
          rdata[BANK_W+:BANK_W] : rdata[0+:BANK_W];
    end
  endgenerate

  // Lanes
  genvar i, stage;
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_row
      for (j = 0; j < LANES; j = j + 1) begin : g_col
        localparam integer L = i * LANES + j;
        wire [STAGES:0] active;
        wire [6:0] two;
        wire [STAGES:1] load;

        assign active[0] = s_gs_tag[T_ROWM+i] && s_gs_tag[T_COLM+j];
        assign two[0] = two_in;
        assign load[1] = arrive && active[0];

        // Every lane keeps its own copy of the start code. One register
        // driving the start muxes of all 64 lanes missed the cycle by 500 ps.
        reg [1:0] start_1_reg;
        always @(posedge clk) begin
          if (load[1]) begin
            start_1_reg <= start_in;
          end
        end
        for (stage = 1; stage <= STAGES; stage = stage + 1) begin : g_stage
          assign active[stage] = ctl_reg[stage][C_ROWM+i] && ctl_reg[stage][C_COLM+j];
          if (stage <= 6) begin : g_two
            assign two[stage] = ctl_reg[stage][C_TWO];
          end
          if (stage < STAGES) begin : g_load
            assign load[stage+1] = valid_reg[stage] && active[stage];
          end
        end
        assign active_in[L] = active[0];
        assign active_write[L] = active[STAGES];

        tmx_acc_lane #(
            .LANES (LANES),
            .SPM_KB(SPM_KB)
        ) u_lane (
            .clk              (clk),
            .load             (load),
            .two              (two),
            .acc_in           (acc_in),
            .start            (start_1_reg),
            .take_write_1_next(hit_1_next),
            .take_write_2_next(hit_2_next),
            .bias             (bias_start[j*32+:32]),
            .rdata            (read_values[L*32+:32]),
            .bypass_load      (hit_in && active[0]),
            .s_gs0            (s_gs_data[(L*GS_SLOTS)*GS_W+:GS_W]),
            .s_gs1            (s_gs_data[(L*GS_SLOTS+1)*GS_W+:GS_W]),
            .m_value          (write_values[L*32+:32])
        );
      end
    end
  endgenerate

  // Tag fields the accumulator does not use
  wire unused_tag = ^{s_gs_tag[T_FMT_B+:FMT_W], s_gs_tag[T_KHALF], s_gs_tag[T_SPZHI],
      s_gs_tag[T_JOB+:JOB_W],
      s_prm_data[PARAM_W-1:P_BIAS+32], pc_busy};

  // Drain buffer, one free pulse per row slot
  wire [DRAIN_ROWS-1:0] drain_free;

  tmx_acc_drain #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_drain (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .sleep       (sleep),
      .wr_valid    (write_valid && write_final),
      .wr_col      (write_entry[SUB_W-1:0]),
      .wr_lanes    (active_write),
      .wr_data     (write_values),
      .row_valid   (write_valid && write_final && write_ctl[C_ROWEND]),
      .row_rowm    (write_ctl[C_ROWM+:LANES]),
      .row_colm    (write_ctl[C_COLM+:LANES]),
      .row_blkend  (write_ctl[C_BLKEND]),
      .row_par     (write_ctl[C_PAR]),
      .m_drain_free(drain_free),
      .m_drn_valid (m_drn_valid),
      .m_drn_ready (m_drn_ready),
      .m_drn_data  (m_drn_data),
      .m_drn_col   (m_drn_col),
      .m_drn_count (m_drn_count),
      .m_drn_rowend(m_drn_rowend),
      .m_drn_blkend(m_drn_blkend),
      .m_drn_par   (m_drn_par)
  );

  assign m_drain_free = {{(SUB - DRAIN_ROWS) {1'b0}}, drain_free};

endmodule
