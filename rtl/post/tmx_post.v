// Post-processor. It takes one row segment of 2*LANES accumulator values per
// cycle, scales, activates and converts every value with the per-column
// parameters and block information of the segment's parity, and packs each
// output row into 64-byte beats from byte 0. MX output waits in tmx_post_mx
// until its 32-column block is complete. Backpressure on the output stalls
// the pipeline in place, and a skid register at the input keeps the drain
// ready registered. The parity is released after the block's last beat.
module tmx_post (
    clk,
    rst_n,
    flush,
    sleep,
    s_blk_valid,
    s_blk_par,
    s_blk_info,
    s_prm_valid,
    s_prm_par,
    s_prm_col,
    s_prm_data,
    s_drn_valid,
    s_drn_ready,
    s_drn_data,
    s_drn_col,
    s_drn_count,
    s_drn_rowend,
    s_drn_blkend,
    s_drn_par,
    m_out_valid,
    m_out_ready,
    m_out_data,
    m_out_bytes,
    m_out_last,
    m_sout_valid,
    m_sout_ready,
    m_sout_data,
    m_sout_count,
    m_prm_free_valid,
    m_prm_free_par,
    stall_store
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  localparam integer SEG = 2 * LANES;
  localparam integer SEG_SHIFT = $clog2(SEG);
  localparam integer COUNT_W = $clog2(SEG + 1);
  localparam integer BEAT_BYTES = AXI_DW / 8;
  localparam integer KEY_W = 9;
  localparam integer FRONT = 16;  // stages up to the activated value

  // Segment state carried with each stage
  localparam integer M_COL = 0;
  localparam integer M_COUNT = M_COL + BLK_W;
  localparam integer M_ROWEND = M_COUNT + COUNT_W;
  localparam integer M_BLKEND = M_ROWEND + 1;
  localparam integer M_PAR = M_BLKEND + 1;
  localparam integer M_FMT = M_PAR + 1;
  localparam integer M_ACC = M_FMT + FMT_W;
  localparam integer M_ACT = M_ACC + ACC_W;
  localparam integer META_W = M_ACT + 3;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire sleep;

  input wire s_blk_valid;
  input wire s_blk_par;
  input wire [PJOB_W-1:0] s_blk_info;

  input wire s_prm_valid;
  input wire s_prm_par;
  input wire [BLK_W-1:0] s_prm_col;
  input wire [PARAM_W-1:0] s_prm_data;

  input wire s_drn_valid;
  output wire s_drn_ready;
  input wire [SEG*32-1:0] s_drn_data;
  input wire [BLK_W-1:0] s_drn_col;
  input wire [COUNT_W-1:0] s_drn_count;
  input wire s_drn_rowend;
  input wire s_drn_blkend;
  input wire s_drn_par;

  output wire m_out_valid;
  input wire m_out_ready;
  output wire [AXI_DW-1:0] m_out_data;
  output wire [6:0] m_out_bytes;
  output wire m_out_last;

  output wire m_sout_valid;
  input wire m_sout_ready;
  output wire [SOUT_W-1:0] m_sout_data;
  output wire [SOUT_CNT_W-1:0] m_sout_count;

  output wire m_prm_free_valid;
  output wire m_prm_free_par;
  output wire stall_store;

  // Block information by parity
  reg [FMT_W-1:0] fmt_reg[0:1];
  reg [ACC_W-1:0] acc_reg[0:1];
  reg [2:0] act_reg[0:1];
  reg [7:0] lo_reg[0:1];
  reg [7:0] hi_reg[0:1];
  reg [31:0] lo_f_reg[0:1];
  reg [31:0] hi_f_reg[0:1];
  reg [31:0] leaky_reg[0:1];
  integer p;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      for (p = 0; p < 2; p = p + 1) begin
        fmt_reg[p]   <= OUT_INT32;
        acc_reg[p]   <= ACC_INT32;
        act_reg[p]   <= ACT_NONE;
        lo_reg[p]    <= 8'd0;
        hi_reg[p]    <= 8'd0;
        lo_f_reg[p]  <= 32'd0;
        hi_f_reg[p]  <= 32'd0;
        leaky_reg[p] <= 32'd0;
      end
    end else if (s_blk_valid) begin
      fmt_reg[s_blk_par]   <= s_blk_info[PJ_FMT_D+:FMT_W];
      acc_reg[s_blk_par]   <= s_blk_info[PJ_ACC+:ACC_W];
      act_reg[s_blk_par]   <= s_blk_info[PJ_ACT+:3];
      lo_reg[s_blk_par]    <= s_blk_info[PJ_CLAMP_LO+:8];
      hi_reg[s_blk_par]    <= s_blk_info[PJ_CLAMP_HI+:8];
      lo_f_reg[s_blk_par]  <= s_blk_info[PJ_CLAMP_LO_F+:32];
      hi_f_reg[s_blk_par]  <= s_blk_info[PJ_CLAMP_HI_F+:32];
      leaky_reg[s_blk_par] <= s_blk_info[PJ_LEAKY+:32];
    end
  end

  wire unused_prm = ^{s_prm_data[P_SCALE-1:0], s_prm_data[PARAM_W-1:P_SHIFT+6],
      s_blk_info[PJ_COLS+:2*ROWS_W], s_blk_info[PJ_JOB+:JOB_W]};

  // Pipeline control. Everything moves together, so a stall on the output
  // or on a full scale record buffer holds every stage in place.
  reg out_valid_reg;
  wire mx_stall;
  wire out_free = !out_valid_reg || m_out_ready;
  wire advance = out_free && !mx_stall;

  // Input skid register. A segment offered during a stall waits here, and
  // the ready it drives back into tmx_acc comes straight from a flop.
  wire [META_W-1:0] meta_in;
  assign meta_in[M_COL+:BLK_W] = s_drn_col;
  assign meta_in[M_COUNT+:COUNT_W] = s_drn_count;
  assign meta_in[M_ROWEND] = s_drn_rowend;
  assign meta_in[M_BLKEND] = s_drn_blkend;
  assign meta_in[M_PAR] = s_drn_par;
  assign meta_in[M_FMT+:FMT_W] = fmt_reg[s_drn_par];
  assign meta_in[M_ACC+:ACC_W] = acc_reg[s_drn_par];
  assign meta_in[M_ACT+:3] = act_reg[s_drn_par];

  reg ready_reg;
  reg skid_valid_reg;
  reg [SEG*32-1:0] skid_data_reg;
  reg [META_W-1:0] skid_meta_reg;

  assign s_drn_ready = ready_reg && rst_n && !flush;
  wire accept = s_drn_valid && s_drn_ready;
  wire skid_fill = accept && !advance;
  wire skid_valid_next = skid_fill || (skid_valid_reg && !advance);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      skid_valid_reg <= 1'b0;
      ready_reg <= 1'b1;
    end else begin
      skid_valid_reg <= skid_valid_next;
      ready_reg <= !skid_valid_next;
    end
  end

  always @(posedge clk) begin
    if (skid_fill) begin
      skid_data_reg <= s_drn_data;
      skid_meta_reg <= meta_in;
    end
  end

  // Stage registers
  reg [FRONT:1] valid_reg;
  reg [META_W-1:0] meta_reg[1:FRONT];
  reg [SEG*32-1:0] value_1_reg;
  wire load_1 = advance && (skid_valid_reg || accept);
  integer k;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {FRONT{1'b0}};
    end else if (advance) begin
      valid_reg <= {valid_reg[FRONT-1:1], skid_valid_reg || accept};
    end
  end

  always @(posedge clk) begin
    if (load_1) begin
      value_1_reg <= skid_valid_reg ? skid_data_reg : s_drn_data;
      meta_reg[1] <= skid_valid_reg ? skid_meta_reg : meta_in;
    end
    for (k = 2; k <= FRONT; k = k + 1) begin
      if (advance && valid_reg[k-1]) begin
        meta_reg[k] <= meta_reg[k-1];
      end
    end
  end

  // Per-stage modes
  wire [FRONT-1:1] is_int32;
  wire [FRONT-1:1] is_int8;
  wire [FRONT-1:1] is_leaky;
  wire [FRONT-1:1] stage_par;
  wire [  FRONT:2] load;

  genvar stage;
  generate
    for (stage = 1; stage < FRONT; stage = stage + 1) begin : g_mode
      wire [FMT_W-1:0] fmt = meta_reg[stage][M_FMT+:FMT_W];
      assign is_int32[stage] = (fmt == OUT_INT32);
      assign is_int8[stage] = (fmt == OUT_INT8);
      assign is_leaky[stage] = !is_int32[stage] && !is_int8[stage] &&
          (meta_reg[stage][M_ACT+:3] == ACT_LEAKY);
      assign stage_par[stage] = meta_reg[stage][M_PAR];
    end
    for (stage = 2; stage <= FRONT; stage = stage + 1) begin : g_load
      assign load[stage] = advance && valid_reg[stage-1];
    end
  endgenerate

  wire unused_modes = ^{is_int32[FRONT-1:9], is_int8[FRONT-1:9], is_int8[7:2], is_leaky[FRONT-1],
      is_leaky[8:1], stage_par[FRONT-1:10], stage_par[7:2]};

  wire [5:2] load_mul = load[5:2] & ~is_int32[4:1];
  wire [8:2] load_word = load[8:2] & is_int32[7:1];
  wire [8:6] load_round = load[8:6] & ~is_int32[7:5];
  wire [15:10] load_leaky = load[15:10] & is_leaky[14:9];

  wire [2:0] act_8 = meta_reg[8][M_ACT+:3];
  wire [ACC_W-1:0] acc_1 = meta_reg[1][M_ACC+:ACC_W];

  // Column parameter banks. Every element reads its own column record each
  // cycle, 16 records at once in the shipped build, so one wide RAM word per
  // cycle cannot serve them. We keep them in flops, one bank per element
  // position (column mod SEG) holding both parities, each bank well under
  // 4,096 bits (1,120 in both builds).
  localparam integer PRM_W = 70;
  localparam integer BANK_DEPTH = 2 * BLK / SEG;
  localparam integer BANK_W = $clog2(BANK_DEPTH);

  wire [PRM_W-1:0] prm_record = {
    s_prm_data[P_SHIFT+:6], s_prm_data[P_MULT+:32], s_prm_data[P_SCALE+:32]
  };
  wire [BANK_W-1:0] prm_address = {s_prm_par, s_prm_col[BLK_W-1:SEG_SHIFT]};
  wire [BANK_W-1:0] read_address = {stage_par[1], meta_reg[1][M_COL+SEG_SHIFT+:BLK_W-SEG_SHIFT]};
  wire [SEG*PRM_W-1:0] prm_words;

  genvar bank;
  generate
    for (bank = 0; bank < SEG; bank = bank + 1) begin : g_bank
      localparam [SEG_SHIFT-1:0] POSITION = bank;
      reg [PRM_W-1:0] bank_reg[0:BANK_DEPTH-1];

      always @(posedge clk) begin
        if (s_prm_valid && rst_n && s_prm_col[SEG_SHIFT-1:0] == POSITION) begin
          bank_reg[prm_address] <= prm_record;
        end
      end

      assign prm_words[bank*PRM_W+:PRM_W] = bank_reg[read_address];
    end
  endgenerate

  // Elements up to the activated value
  wire [SEG*32-1:0] front_y;
  wire [SEG*KEY_W-1:0] kefront_y;

  genvar e;
  generate
    for (e = 0; e < SEG; e = e + 1) begin : g_elem
      tmx_post_elem u_elem (
          .clk        (clk),
          .load       (load),
          .load_mul   (load_mul),
          .load_round (load_round),
          .load_word  (load_word),
          .load_leaky (load_leaky),
          .s_value    (value_1_reg[e*32+:32]),
          .s_scale    (prm_words[e*PRM_W+:32]),
          .s_mult     (prm_words[e*PRM_W+32+:32]),
          .s_shift    (prm_words[e*PRM_W+64+:6]),
          .acc_fp32   (acc_1 == ACC_FP32),
          .acc_fp16   (acc_1 == ACC_FP16),
          .out_int8   (is_int8[1]),
          .clamp_lo   (lo_reg[stage_par[8]]),
          .clamp_hi   (hi_reg[stage_par[8]]),
          .sel_int8   (is_int8[8]),
          .sel_int32  (is_int32[8]),
          .act_relu   (act_8 == ACT_RELU),
          .act_clamp  (act_8 == ACT_CLAMP),
          .act_leaky  (act_8 == ACT_LEAKY),
          .clamp_lo_f (lo_f_reg[stage_par[8]]),
          .clamp_hi_f (hi_f_reg[stage_par[8]]),
          .leaky_slope(leaky_reg[stage_par[9]]),
          .y          (front_y[e*32+:32]),
          .key        (kefront_y[e*KEY_W+:KEY_W])
      );
    end
  endgenerate

  // MX blocks and scale records, stages 17 to 20
  wire read_valid;
  wire [META_W-1:0] read_meta;
  wire [SEG*32-1:0] read_y;
  wire [SEG*KEY_W-1:0] keread_y;
  wire [7:0] read_x;
  wire read_special;

  tmx_post_mx #(
      .LANES (LANES),
      .SPM_KB(SPM_KB),
      .META_W(META_W)
  ) u_mx (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .sleep       (sleep),
      .advance     (advance),
      .stall       (mx_stall),
      .s_valid     (valid_reg[FRONT]),
      .s_y         (front_y),
      .s_key       (kefront_y),
      .s_meta      (meta_reg[FRONT]),
      .s_col       (meta_reg[FRONT][M_COL+:BLK_W]),
      .s_count     (meta_reg[FRONT][M_COUNT+:COUNT_W]),
      .s_rowend    (meta_reg[FRONT][M_ROWEND]),
      .s_fmt       (meta_reg[FRONT][M_FMT+:FMT_W]),
      .m_valid     (read_valid),
      .m_y         (read_y),
      .m_key       (keread_y),
      .m_meta      (read_meta),
      .m_x         (read_x),
      .m_special   (read_special),
      .m_sout_valid(m_sout_valid),
      .m_sout_ready(m_sout_ready),
      .m_sout_data (m_sout_data),
      .m_sout_count(m_sout_count)
  );

  // Conversion, stages 21 and 22
  reg [1:0] back_valid_reg;
  reg [META_W-1:0] meta_shift_reg;
  reg [META_W-1:0] meta_code_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      back_valid_reg <= 2'b00;
    end else if (advance) begin
      back_valid_reg <= {back_valid_reg[0], read_valid};
    end
  end

  always @(posedge clk) begin
    if (advance && read_valid) begin
      meta_shift_reg <= read_meta;
    end
    if (advance && back_valid_reg[0]) begin
      meta_code_reg <= meta_shift_reg;
    end
  end

  wire [SEG*32-1:0] codes;

  generate
    for (e = 0; e < SEG; e = e + 1) begin : g_cvt
      tmx_post_cvt #(
          .LANES (LANES),
          .SPM_KB(SPM_KB)
      ) u_cvt (
          .clk            (clk),
          .load_shift     (advance && read_valid),
          .load_round     (advance && back_valid_reg[0]),
          .fmt            (read_meta[M_FMT+:FMT_W]),
          .s_y            (read_y[e*32+:32]),
          .s_key          (keread_y[e*KEY_W+:KEY_W]),
          .s_x            (read_x),
          .s_block_special(read_special),
          .fmt_round      (meta_shift_reg[M_FMT+:FMT_W]),
          .code           (codes[e*32+:32])
      );
    end
  endgenerate

  // Element codes to segment bytes. The size is 2^(size - 1) bytes, so
  // size 0 is the FP4 nibble.
  wire [META_W-1:0] meta_last = meta_code_reg;
  wire [COUNT_W-1:0] count_last = meta_last[M_COUNT+:COUNT_W];
  reg [1:0] size;

  always @(*) begin
    case (meta_last[M_FMT+:FMT_W])
      OUT_INT32, OUT_FP32: size = 2'd3;
      OUT_FP16, OUT_BF16: size = 2'd2;
      OUT_MXFP4: size = 2'd0;
      default: size = 2'd1;
    endcase
  end

  reg [SEG*32-1:0] seg_bytes;
  integer n;

  always @(*) begin
    seg_bytes = {SEG * 32{1'b0}};
    for (n = 0; n < SEG; n = n + 1) begin
      if (n[COUNT_W-1:0] < count_last) begin
        case (size)
          2'd3: seg_bytes[n*32+:32] = codes[n*32+:32];
          2'd2: seg_bytes[n*16+:16] = codes[n*32+:16];
          2'd1: seg_bytes[n*8+:8] = codes[n*32+:8];
          default: seg_bytes[n*4+:4] = codes[n*32+:4];
        endcase
      end
    end
  end

  wire [15:0] col_bytes = ({{(16 - BLK_W) {1'b0}}, meta_last[M_COL+:BLK_W]} << size) >> 1;
  wire [15:0] count_bytes = (({{(16 - COUNT_W) {1'b0}}, count_last} << size) + 16'd1) >> 1;
  wire [5:0] seg_offset = col_bytes[5:0];
  wire [6:0] seg_count = count_bytes[6:0];
  wire unused_bytes = ^{col_bytes[15:6], count_bytes[15:7]};

  // Packing into beats
  wire [AXI_DW-1:0] seg_wide = {{(AXI_DW - SEG * 32) {1'b0}}, seg_bytes};
  wire [AXI_DW-1:0] placed = seg_wide << {seg_offset, 3'b000};
  wire [BEAT_BYTES-1:0] keep_bytes = ~({BEAT_BYTES{1'b1}} << seg_offset);
  wire [AXI_DW-1:0] keep;
  wire [6:0] seg_end = {1'b0, seg_offset} + seg_count;
  wire beat_done = (seg_end == BEAT_BYTES[6:0]) || meta_last[M_ROWEND];

  genvar b;
  generate
    for (b = 0; b < BEAT_BYTES; b = b + 1) begin : g_keep
      assign keep[b*8+:8] = {8{keep_bytes[b]}};
    end
  endgenerate

  reg [AXI_DW-1:0] beat_reg;
  wire [AXI_DW-1:0] merged = (beat_reg & keep) | (placed & ~keep);
  wire pack = advance && back_valid_reg[1];

  always @(posedge clk) begin
    if (pack && !beat_done) begin
      beat_reg <= merged;
    end
  end

  // Output beat
  reg [AXI_DW-1:0] out_data_reg;
  reg [6:0] out_bytes_reg;
  reg out_last_reg;
  reg out_blkend_reg;
  reg out_par_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg <= 1'b0;
    end else if (out_free) begin
      out_valid_reg <= pack && beat_done;
    end
  end

  always @(posedge clk) begin
    if (pack && beat_done) begin
      out_data_reg   <= merged;
      out_bytes_reg  <= seg_end;
      out_last_reg   <= meta_last[M_ROWEND];
      out_blkend_reg <= meta_last[M_BLKEND] && meta_last[M_ROWEND];
      out_par_reg    <= meta_last[M_PAR];
    end
  end

  // Parity release after the block's last beat
  reg free_valid_reg;
  reg free_par_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      free_valid_reg <= 1'b0;
      free_par_reg   <= 1'b0;
    end else begin
      free_valid_reg <= out_valid_reg && m_out_ready && out_blkend_reg;
      if (out_valid_reg && m_out_ready && out_blkend_reg) begin
        free_par_reg <= out_par_reg;
      end
    end
  end

  assign m_out_valid = out_valid_reg;
  assign m_out_data = out_data_reg;
  assign m_out_bytes = out_bytes_reg;
  assign m_out_last = out_last_reg;
  assign m_prm_free_valid = free_valid_reg;
  assign m_prm_free_par = free_par_reg;
  assign stall_store = out_valid_reg && !m_out_ready;

endmodule
