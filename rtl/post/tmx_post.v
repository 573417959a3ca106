// Post-processor. It takes one row segment of 2*LANES accumulator values per
// cycle, converts every value to the block's output format with the
// per-column parameters of the segment's block parity, and packs each output
// row into 64-byte beats from byte 0. Backpressure on the output stalls the
// whole pipeline in place, and the parity is released after the block's
// last beat has gone out.
module tmx_post (
    clk,
    rst_n,
    flush,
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
  localparam integer STAGES = 7;
  localparam integer BEAT_BYTES = AXI_DW / 8;

  // Segment state carried with each stage
  localparam integer M_COL = 0;
  localparam integer M_COUNT = M_COL + BLK_W;
  localparam integer M_ROWEND = M_COUNT + COUNT_W;
  localparam integer M_BLKEND = M_ROWEND + 1;
  localparam integer M_PAR = M_BLKEND + 1;
  localparam integer M_FMT = M_PAR + 1;
  localparam integer M_INT8 = M_FMT + FMT_W;
  localparam integer M_RELU = M_INT8 + 1;
  localparam integer M_CLAMP = M_RELU + 1;
  localparam integer M_LO = M_CLAMP + 1;
  localparam integer M_HI = M_LO + 8;
  localparam integer META_W = M_HI + 8;

  input wire clk;
  input wire rst_n;
  input wire flush;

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
  reg [2:0] act_reg[0:1];
  reg [7:0] lo_reg[0:1];
  reg [7:0] hi_reg[0:1];
  integer p;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      for (p = 0; p < 2; p = p + 1) begin
        fmt_reg[p] <= OUT_INT32;
        act_reg[p] <= ACT_NONE;
        lo_reg[p]  <= 8'd0;
        hi_reg[p]  <= 8'd0;
      end
    end else if (s_blk_valid) begin
      fmt_reg[s_blk_par] <= s_blk_info[PJ_FMT_D+:FMT_W];
      act_reg[s_blk_par] <= s_blk_info[PJ_ACT+:3];
      lo_reg[s_blk_par]  <= s_blk_info[PJ_CLAMP_LO+:8];
      hi_reg[s_blk_par]  <= s_blk_info[PJ_CLAMP_HI+:8];
    end
  end

  // Requantization parameters by parity and column
  wire [2*BLK*32-1:0] mult_words;
  wire [ 2*BLK*6-1:0] shift_words;

  genvar col;
  generate
    for (col = 0; col < 2 * BLK; col = col + 1) begin : g_param
      localparam [BLK_W:0] INDEX = col;
      reg [31:0] mult_reg;
      reg [ 5:0] shift_reg;
      always @(posedge clk) begin
        if (s_prm_valid && rst_n && {s_prm_par, s_prm_col} == INDEX) begin
          mult_reg  <= s_prm_data[P_MULT+:32];
          shift_reg <= s_prm_data[P_SHIFT+:6];
        end
      end
      assign mult_words[col*32+:32] = mult_reg;
      assign shift_words[col*6+:6]  = shift_reg;
    end
  endgenerate

  wire unused_prm = ^{s_prm_data[P_MULT-1:0], s_prm_data[PARAM_W-1:P_SHIFT+6],
      s_blk_info[PJ_ACC+:ACC_W], s_blk_info[PJ_COLS+:2*ROWS_W], s_blk_info[PJ_JOB+:JOB_W],
      s_blk_info[PJOB_W-1:PJ_CLAMP_LO_F]};

  // Pipeline control. Everything moves together, so a stall on the output
  // holds every stage in place.
  reg out_valid_reg;
  wire advance = !out_valid_reg || m_out_ready;
  assign s_drn_ready = advance && rst_n && !flush;
  wire accept = s_drn_valid && s_drn_ready;

  reg [STAGES:1] valid_reg;
  reg [META_W-1:0] meta_reg[1:STAGES];
  integer k;

  wire [FMT_W-1:0] fmt_in = fmt_reg[s_drn_par];
  wire [2:0] act_in = act_reg[s_drn_par];

  wire [META_W-1:0] meta_in;
  assign meta_in[M_COL+:BLK_W] = s_drn_col;
  assign meta_in[M_COUNT+:COUNT_W] = s_drn_count;
  assign meta_in[M_ROWEND] = s_drn_rowend;
  assign meta_in[M_BLKEND] = s_drn_blkend;
  assign meta_in[M_PAR] = s_drn_par;
  assign meta_in[M_FMT+:FMT_W] = fmt_in;
  assign meta_in[M_INT8] = (fmt_in == OUT_INT8);
  assign meta_in[M_RELU] = (act_in == ACT_RELU);
  assign meta_in[M_CLAMP] = (act_in == ACT_CLAMP);
  assign meta_in[M_LO+:8] = lo_reg[s_drn_par];
  assign meta_in[M_HI+:8] = hi_reg[s_drn_par];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {STAGES{1'b0}};
    end else if (advance) begin
      valid_reg <= {valid_reg[STAGES-1:1], accept};
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      meta_reg[1] <= meta_in;
    end
    for (k = 2; k <= STAGES; k = k + 1) begin
      if (advance && valid_reg[k-1]) begin
        meta_reg[k] <= meta_reg[k-1];
      end
    end
  end

  wire [META_W-1:0] meta_6 = meta_reg[6];
  wire [META_W-1:0] meta_7 = meta_reg[7];

  // Elements
  reg  [SEG*32-1:0] value_1_reg;

  always @(posedge clk) begin
    if (accept) begin
      value_1_reg <= s_drn_data;
    end
  end

  wire [7:2] load_int8;
  wire [7:3] load_word;
  wire [SEG*8-1:0] bytes_7;
  wire [SEG*32-1:0] words_7;
  wire [BLK_W-SEG_SHIFT:0] segment_1 = {
    meta_reg[1][M_PAR], meta_reg[1][M_COL+SEG_SHIFT+:BLK_W-SEG_SHIFT]
  };

  genvar stage, e;
  generate
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin : g_load
      assign load_int8[stage] = advance && valid_reg[stage-1] && meta_reg[stage-1][M_INT8];
      if (stage > 2) begin : g_word
        assign load_word[stage] = advance && valid_reg[stage-1] && !meta_reg[stage-1][M_INT8];
      end
    end

    for (e = 0; e < SEG; e = e + 1) begin : g_elem
      localparam [SEG_SHIFT-1:0] E = e;
      wire [BLK_W:0] index = {segment_1, E};

      tmx_post_elem u_elem (
          .clk       (clk),
          .load_value(advance && valid_reg[1]),
          .load_int8 (load_int8),
          .load_word (load_word),
          .s_value   (value_1_reg[e*32+:32]),
          .s_mult    (mult_words[index*32+:32]),
          .s_shift   (shift_words[index*6+:6]),
          .relu      (meta_6[M_RELU]),
          .clamp     (meta_6[M_CLAMP]),
          .clamp_lo  (meta_6[M_LO+:8]),
          .clamp_hi  (meta_6[M_HI+:8]),
          .out_byte  (bytes_7[e*8+:8]),
          .out_word  (words_7[e*32+:32])
      );
    end
  endgenerate

  // Conversion to output bytes
  reg [AXI_DW-1:0] seg_bytes;
  reg [6:0] seg_count;
  reg [5:0] seg_offset;
  wire [6:0] count_7 = {{(7 - COUNT_W) {1'b0}}, meta_7[M_COUNT+:COUNT_W]};

  always @(*) begin
    seg_bytes = {AXI_DW{1'b0}};
    case (meta_7[M_FMT+:FMT_W])
      OUT_INT8: begin
        seg_bytes[SEG*8-1:0] = bytes_7;
        seg_count = count_7;
        seg_offset = offset(meta_7[M_COL+:BLK_W], 1'b1);
      end
      default: begin
        seg_bytes[SEG*32-1:0] = words_7;
        seg_count = count_7 << 2;
        seg_offset = offset(meta_7[M_COL+:BLK_W], 1'b0);
      end
    endcase
  end

  // Byte offset of a segment in its beat, for 1-byte or 4-byte elements
  function automatic [5:0] offset;
    input [BLK_W-1:0] first_col;
    input one_byte;
    integer n;
    begin
      offset = 6'd0;
      for (n = 0; n < 6; n = n + 1) begin
        if (one_byte && n < BLK_W) begin
          offset[n] = first_col[n];
        end else if (!one_byte && n >= 2) begin
          offset[n] = first_col[n-2];
        end
      end
    end
  endfunction

  // Packing into beats
  wire [AXI_DW-1:0] placed = seg_bytes << {seg_offset, 3'b000};
  wire [BEAT_BYTES-1:0] keep_bytes = ~({BEAT_BYTES{1'b1}} << seg_offset);
  wire [AXI_DW-1:0] keep;
  wire [6:0] seg_end = {1'b0, seg_offset} + seg_count;
  wire beat_done = (seg_end == BEAT_BYTES[6:0]) || meta_7[M_ROWEND];

  genvar b;
  generate
    for (b = 0; b < BEAT_BYTES; b = b + 1) begin : g_keep
      assign keep[b*8+:8] = {8{keep_bytes[b]}};
    end
  endgenerate

  reg [AXI_DW-1:0] beat_reg;
  wire [AXI_DW-1:0] merged = (beat_reg & keep) | (placed & ~keep);
  wire pack = advance && valid_reg[STAGES];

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
    end else if (advance) begin
      out_valid_reg <= pack && beat_done;
    end
  end

  always @(posedge clk) begin
    if (pack && beat_done) begin
      out_data_reg   <= merged;
      out_bytes_reg  <= seg_end;
      out_last_reg   <= meta_7[M_ROWEND];
      out_blkend_reg <= meta_7[M_BLKEND] && meta_7[M_ROWEND];
      out_par_reg    <= meta_7[M_PAR];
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

  // MX output scales, not built yet
  assign m_sout_valid = 1'b0;
  assign m_sout_data = {SOUT_W{1'b0}};
  assign m_sout_count = {SOUT_CNT_W{1'b0}};
  wire unused_sout = m_sout_ready;

endmodule
