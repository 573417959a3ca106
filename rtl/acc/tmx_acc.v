// Output-stationary accumulator. Every step reads one sub-tile entry from the
// 1R1W banks, adds the lanes' group sums and writes the entry back eight
// cycles after the read, bypassing the write that meets a read of the same
// entry. The first update of an entry starts from zero or the column bias,
// and the last one goes to the drain buffer, which streams finished rows on.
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

  localparam integer STAGES = 8;
  localparam integer BANK_DEPTH = SUB * SUB / 2;
  localparam integer COUNT_W = $clog2(2 * LANES + 1);

  // Control carried with each stage
  localparam integer C_ROWM = 0;
  localparam integer C_COLM = C_ROWM + LANES;
  localparam integer C_ENTRY = C_COLM + LANES;
  localparam integer C_TWO = C_ENTRY + ENTRY_W;
  localparam integer C_FINAL = C_TWO + 1;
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
  wire bias_in = (s_gs_tag[T_INITSEL+:2] == INIT_BIAS);
  wire [FMT_W-1:0] fmt_in = s_gs_tag[T_FMT_A+:FMT_W];
  wire two_in = (fmt_in == FMT_FP4) || (fmt_in == FMT_MXFP4);

  wire [CTL_W-1:0] ctl_in;
  assign ctl_in[C_ROWM+:LANES] = s_gs_tag[T_ROWM+:LANES];
  assign ctl_in[C_COLM+:LANES] = s_gs_tag[T_COLM+:LANES];
  assign ctl_in[C_ENTRY+:ENTRY_W] = entry_in;
  assign ctl_in[C_TWO] = two_in;
  assign ctl_in[C_FINAL] = s_gs_tag[T_FINAL];
  assign ctl_in[C_ROWEND] = s_gs_tag[T_ROWEND];
  assign ctl_in[C_BLKEND] = s_gs_tag[T_BLKEND];
  assign ctl_in[C_PAR] = s_gs_tag[T_PAR];

  // Stage pipeline
  reg [STAGES:1] valid_reg;
  reg [CTL_W-1:0] ctl_reg[1:STAGES];
  reg init_1_reg;
  reg bias_1_reg;
  reg hit_1_reg;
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

  // A read that meets the write of the same entry gets the old RAM word, so
  // the lanes capture the write value instead.
  wire hit_in = arrive && !init_in && write_valid && !write_final && write_entry == entry_in;

  always @(posedge clk) begin
    if (arrive) begin
      init_1_reg <= init_in;
      bias_1_reg <= bias_in;
      hit_1_reg  <= hit_in;
    end
  end

  wire [1:0] start_1 = init_1_reg ? (bias_1_reg ? START_BIAS : START_ZERO) :
      (hit_1_reg ? START_BYPASS : START_RAM);

  // Bias buffers by block parity
  wire [2*BLK*32-1:0] bias_words;

  genvar col;
  generate
    for (col = 0; col < 2 * BLK; col = col + 1) begin : g_bias
      localparam [BLK_W:0] INDEX = col;
      reg [31:0] word_reg;
      always @(posedge clk) begin
        if (s_prm_valid && rst_n && {s_prm_par, s_prm_col} == INDEX) begin
          word_reg <= s_prm_data[P_BIAS+:32];
        end
      end
      assign bias_words[col*32+:32] = word_reg;
    end
  endgenerate

  // Bias of each lane column, picked as the step arrives
  reg [31:0] bias_1_col[0:LANES-1];

  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_bias_col
      localparam [LANE_W-1:0] J = j;
      wire [BLK_W:0] bias_index = {s_gs_tag[T_PAR], s_gs_tag[T_TJ+:SUB_W], J};
      always @(posedge clk) begin
        if (arrive && init_in && bias_in && s_gs_tag[T_COLM+j]) begin
          bias_1_col[j] <= bias_words[bias_index*32+:32];
        end
      end
    end
  endgenerate

  // Banks, one per lane pair and entry half
  wire [NLANE*32-1:0] write_values;
  wire [NLANE*32-1:0] read_values;
  wire [NLANE-1:0] active_in;
  wire [NLANE-1:0] active_write;

  genvar pair, half;
  generate
    for (pair = 0; pair < NLANE / 2; pair = pair + 1) begin : g_pair
      wire [127:0] rdata;
      for (half = 0; half < 2; half = half + 1) begin : g_half
        wire read = arrive && !init_in && !hit_in && entry_in[0] == half &&
            (active_in[2*pair] || active_in[2*pair+1]);
        wire write = write_valid && !write_final && write_entry[0] == half &&
            (active_write[2*pair] || active_write[2*pair+1]);
        tmx_ram_1r1w #(
            .DEPTH(BANK_DEPTH),
            .WIDTH(64)
        ) u_bank (
            .clk  (clk),
            .sleep(sleep),
            .ren  (read),
            .raddr(entry_in[ENTRY_W-1:1]),
            .rdata(rdata[half*64+:64]),
            .wen  (write),
            .waddr(write_entry[ENTRY_W-1:1]),
            .wdata(write_values[pair*64+:64])
        );
      end
      assign read_values[pair*64+:64] = ctl_reg[1][C_ENTRY] ? rdata[127:64] : rdata[63:0];
    end
  endgenerate

  // Lanes
  wire [NLANE-1:0] unused_gs;
  genvar i, stage;
  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_row
      for (j = 0; j < LANES; j = j + 1) begin : g_col
        localparam integer L = i * LANES + j;
        wire [GS_W-1:0] gs0 = s_gs_data[(L*GS_SLOTS)*GS_W+:GS_W];
        wire [GS_W-1:0] gs1 = s_gs_data[(L*GS_SLOTS+1)*GS_W+:GS_W];
        wire [STAGES:0] active;
        wire [STAGES:1] load;
        wire [5:1] load_two;

        assign active[0] = s_gs_tag[T_ROWM+i] && s_gs_tag[T_COLM+j];
        assign load[1] = arrive && active[0];
        assign load_two[1] = load[1] && two_in;
        for (stage = 1; stage <= STAGES; stage = stage + 1) begin : g_stage
          assign active[stage] = ctl_reg[stage][C_ROWM+i] && ctl_reg[stage][C_COLM+j];
          if (stage < STAGES) begin : g_load
            assign load[stage+1] = valid_reg[stage] && active[stage];
          end
          if (stage < 5) begin : g_load_two
            assign load_two[stage+1] = valid_reg[stage] && active[stage] && ctl_reg[stage][C_TWO];
          end
        end
        assign active_in[L] = active[0];
        assign active_write[L] = active[STAGES];
        assign unused_gs[L] = ^{gs0[GS_W-1:32], gs1[GS_W-1:32]};

        tmx_acc_lane u_lane (
            .clk        (clk),
            .load       (load),
            .load_two   (load_two),
            .add_two    (ctl_reg[5][C_TWO]),
            .start      (start_1),
            .bias       (bias_1_col[j]),
            .rdata      (read_values[L*32+:32]),
            .bypass_load(hit_in && active[0]),
            .s_gs0      (gs0[GS_MANT+:32]),
            .s_gs1      (gs1[GS_MANT+:32]),
            .wr_value   (write_values[L*32+:32])
        );
      end
    end
  endgenerate

  // Tag fields the INT32 datapath does not use
  wire unused_tag = ^{s_gs_tag[T_FMT_B+:FMT_W], s_gs_tag[T_ACC+:ACC_W], s_gs_tag[T_KHALF],
      s_gs_tag[T_JOB+:JOB_W], s_prm_data[PARAM_W-1:P_BIAS+32]};

  // Drain

  tmx_acc_drain #(
      .LANES (LANES),
      .SPM_KB(SPM_KB)
  ) u_drain (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .wr_valid    (write_valid && write_final),
      .wr_slot     (write_entry[SUB_W-1:0]),
      .wr_lanes    (active_write),
      .wr_data     (write_values),
      .row_valid   (write_valid && write_final && write_ctl[C_ROWEND]),
      .row_rowm    (write_ctl[C_ROWM+:LANES]),
      .row_colm    (write_ctl[C_COLM+:LANES]),
      .row_blkend  (write_ctl[C_BLKEND]),
      .row_par     (write_ctl[C_PAR]),
      .m_drain_free(m_drain_free),
      .m_drn_valid (m_drn_valid),
      .m_drn_ready (m_drn_ready),
      .m_drn_data  (m_drn_data),
      .m_drn_col   (m_drn_col),
      .m_drn_count (m_drn_count),
      .m_drn_rowend(m_drn_rowend),
      .m_drn_blkend(m_drn_blkend),
      .m_drn_par   (m_drn_par)
  );

  // Prior C, not built yet
  assign s_pc_ready = 1'b0;
  wire unused_pc = ^{s_pc_valid, s_pc_row, s_pc_line, s_pc_c16, s_pc_data};

endmodule
