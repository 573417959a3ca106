// MX block stage of the post-processor. Segments are written into a queue
// as they arrive, and the largest exponent key of each 32-column block is
// gathered alongside. A block becomes readable once its last segment is in,
// with its shared exponent x, so the reader can emit one segment per cycle
// while the next block fills. Outside MX output every segment is a block of
// its own with x = 0. The scale bytes of an output row leave on m_sout.
module tmx_post_mx #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128,
    parameter integer META_W = 8
) (
    clk,
    rst_n,
    flush,
    sleep,
    advance,
    stall,
    s_valid,
    s_y,
    s_key,
    s_meta,
    s_col,
    s_count,
    s_rowend,
    s_fmt,
    m_valid,
    m_y,
    m_key,
    m_meta,
    m_x,
    m_special,
    m_sout_valid,
    m_sout_ready,
    m_sout_data,
    m_sout_count
);

  `include "tmx_defs.vh"

  localparam integer SEG = 2 * LANES;
  localparam integer SEG_SHIFT = $clog2(SEG);
  localparam integer COUNT_W = $clog2(SEG + 1);
  localparam integer KEY_W = 9;
  localparam integer BLOCK_SEGS = 32 / SEG;
  localparam integer DEPTH = BLOCK_SEGS + 3;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam [PTR_W-1:0] LAST_SLOT = DEPTH[PTR_W-1:0] - 1'b1;
  localparam integer SLOT_W = SEG * (32 + KEY_W) + META_W + 1;
  localparam integer INFO_W = 9;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire sleep;
  input wire advance;
  output wire stall;

  input wire s_valid;
  input wire [SEG*32-1:0] s_y;
  input wire [SEG*KEY_W-1:0] s_key;
  input wire [META_W-1:0] s_meta;
  input wire [BLK_W-1:0] s_col;
  input wire [COUNT_W-1:0] s_count;
  input wire s_rowend;
  input wire [FMT_W-1:0] s_fmt;

  output wire m_valid;
  output wire [SEG*32-1:0] m_y;
  output wire [SEG*KEY_W-1:0] m_key;
  output wire [META_W-1:0] m_meta;
  output wire [7:0] m_x;
  output wire m_special;

  output wire m_sout_valid;
  input wire m_sout_ready;
  output wire [SOUT_W-1:0] m_sout_data;
  output wire [SOUT_CNT_W-1:0] m_sout_count;

  wire s_mx = (s_fmt == OUT_MXE4M3) || (s_fmt == OUT_MXE5M2) || (s_fmt == OUT_MXFP4);

  // Block boundaries along the row
  wire first;
  wire last_column;

  generate
    if (SEG_SHIFT < 5) begin : g_split
      assign first = (s_col[4:SEG_SHIFT] == {(5 - SEG_SHIFT) {1'b0}});
      assign last_column = &s_col[4:SEG_SHIFT];
    end else begin : g_whole
      assign first = 1'b1;
      assign last_column = 1'b1;
    end
  endgenerate

  // Maxima of groups of four valid elements, and specials
  localparam integer GROUP = (SEG < 4) ? SEG : 4;
  localparam integer PARTS = SEG / GROUP;

  reg [SEG*KEY_W-1:0] tree;
  reg [PARTS*KEY_W-1:0] parts;
  reg seg_special;
  integer e;
  integer g;

  always @(*) begin
    seg_special = 1'b0;
    for (e = 0; e < SEG; e = e + 1) begin
      if (e[COUNT_W-1:0] < s_count) begin
        tree[e*KEY_W+:KEY_W] = s_key[e*KEY_W+:KEY_W];
        seg_special = seg_special || (&s_y[e*32+23+:8]);
      end else begin
        tree[e*KEY_W+:KEY_W] = {KEY_W{1'b0}};
      end
    end
    for (g = 0; g < PARTS; g = g + 1) begin
      parts[g*KEY_W+:KEY_W] = largest(tree[g*GROUP*KEY_W+:GROUP*KEY_W]);
    end
  end

  function automatic [KEY_W-1:0] largest;
    input [GROUP*KEY_W-1:0] keys;
    reg [GROUP*KEY_W-1:0] level;
    integer i;
    integer n;
    begin
      level = keys;
      for (n = GROUP; n > 1; n = n / 2) begin
        for (i = 0; i < n / 2; i = i + 1) begin
          if (level[2*i*KEY_W+:KEY_W] < level[(2*i+1)*KEY_W+:KEY_W]) begin
            level[i*KEY_W+:KEY_W] = level[(2*i+1)*KEY_W+:KEY_W];
          end else begin
            level[i*KEY_W+:KEY_W] = level[2*i*KEY_W+:KEY_W];
          end
        end
      end
      largest = level[KEY_W-1:0];
    end
  endfunction

  // Queue pointers are a slot and a lap bit, because the depth is not a
  // power of two
  function automatic [PTR_W:0] next_ptr;
    input [PTR_W:0] ptr;
    begin
      if (ptr[PTR_W-1:0] == LAST_SLOT) begin
        next_ptr = {!ptr[PTR_W], {PTR_W{1'b0}}};
      end else begin
        next_ptr = ptr + 1'b1;
      end
    end
  endfunction

  // Segment queue, written at stage 17. A block's segments stay three cycles
  // after its last one is written, while its maximum is formed and released,
  // and the reader then takes one a cycle, so BLOCK_SEGS + 3 slots keep the
  // full rate without writing and reading one slot in a cycle. We keep
  // exactly that depth because the shipped build's 5 words of 680 bits (3,400
  // bits) then stay in flops, where 8 words took eleven 64-bit register-file
  // macros for 5,440 bits. The block-end marks live in flops beside the queue,
  // because the reader needs the head's mark in the cycle it reads.
  reg [DEPTH-1:0] end_reg;
  reg [PTR_W:0] write_ptr_reg;
  reg [PTR_W:0] release_ptr_reg;
  reg [PTR_W:0] read_ptr_reg;
  wire write = advance && s_valid;
  wire block_end = !s_mx || s_rowend || last_column;
  wire read;
  wire [SLOT_W-2:0] queue_data;

  always @(posedge clk) begin
    if (write) begin
      end_reg[write_ptr_reg[PTR_W-1:0]] <= block_end;
    end
  end

  tmx_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(SLOT_W - 1)
  ) u_queue (
      .clk  (clk),
      .sleep(sleep),
      .ren  (read),
      .raddr(read_ptr_reg[PTR_W-1:0]),
      .rdata(queue_data),
      .wen  (write),
      .waddr(write_ptr_reg[PTR_W-1:0]),
      .wdata({s_meta, s_key, s_y})
  );

  // Block state, stages 17 and 18
  reg valid_17_reg;
  reg [PARTS*KEY_W-1:0] parts_17_reg;
  reg [PTR_W:0] ptr_17_reg;
  reg special_17_reg;
  reg first_17_reg;
  reg end_17_reg;
  reg rowend_17_reg;
  reg mx_17_reg;
  reg fp4_17_reg;
  reg [FMT_W-1:0] fmt_17_reg;
  reg [BLK_W-1:0] col_17_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr_reg <= {(PTR_W + 1) {1'b0}};
      valid_17_reg  <= 1'b0;
    end else if (advance) begin
      valid_17_reg <= s_valid;
      if (s_valid) begin
        write_ptr_reg <= next_ptr(write_ptr_reg);
      end
    end
  end

  always @(posedge clk) begin
    if (write) begin
      parts_17_reg <= parts;
      ptr_17_reg <= next_ptr(write_ptr_reg);
      special_17_reg <= seg_special;
      first_17_reg <= first || !s_mx;
      end_17_reg <= block_end;
      rowend_17_reg <= s_rowend;
      mx_17_reg <= s_mx;
      fp4_17_reg <= (s_fmt == OUT_MXFP4);
      fmt_17_reg <= s_fmt;
      col_17_reg <= s_col;
    end
  end

  reg valid_18_reg;
  reg [KEY_W-1:0] key_18_reg;
  reg [PTR_W:0] ptr_18_reg;
  reg special_18_reg;
  reg first_18_reg;
  reg end_18_reg;
  reg rowend_18_reg;
  reg mx_18_reg;
  reg fp4_18_reg;
  reg [FMT_W-1:0] fmt_18_reg;
  reg [BLK_W-1:0] col_18_reg;

  reg [PARTS*KEY_W-1:0] part_tree;
  reg [KEY_W-1:0] seg_key;
  integer part;
  integer span;

  always @(*) begin
    part_tree = parts_17_reg;
    for (span = PARTS; span > 1; span = span / 2) begin
      for (part = 0; part < span / 2; part = part + 1) begin
        if (part_tree[2*part*KEY_W+:KEY_W] < part_tree[(2*part+1)*KEY_W+:KEY_W]) begin
          part_tree[part*KEY_W+:KEY_W] = part_tree[(2*part+1)*KEY_W+:KEY_W];
        end else begin
          part_tree[part*KEY_W+:KEY_W] = part_tree[2*part*KEY_W+:KEY_W];
        end
      end
    end
    seg_key = part_tree[KEY_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_18_reg <= 1'b0;
    end else if (advance) begin
      valid_18_reg <= valid_17_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && valid_17_reg) begin
      key_18_reg <= seg_key;
      ptr_18_reg <= ptr_17_reg;
      special_18_reg <= special_17_reg;
      first_18_reg <= first_17_reg;
      end_18_reg <= end_17_reg;
      rowend_18_reg <= rowend_17_reg;
      mx_18_reg <= mx_17_reg;
      fp4_18_reg <= fp4_17_reg;
      fmt_18_reg <= fmt_17_reg;
      col_18_reg <= col_17_reg;
    end
  end

  // Block maximum and shared exponent, stage 19
  reg [KEY_W-1:0] block_key_reg;
  reg block_special_reg;
  wire [KEY_W-1:0] block_key = (first_18_reg || key_18_reg > block_key_reg) ? key_18_reg : block_key_reg;
  wire block_special = special_18_reg || (!first_18_reg && block_special_reg);
  wire step = advance && valid_18_reg;

  reg signed [10:0] emax;

  always @(*) begin
    case (fmt_18_reg)
      OUT_MXE4M3: emax = 11'sd8;
      OUT_MXE5M2: emax = 11'sd15;
      default: emax = 11'sd2;
    endcase
  end

  wire signed [10:0] unclamped = $signed({2'd0, block_key}) - 11'sd150 - emax;
  wire signed [10:0] shared = (block_key == {KEY_W{1'b0}} || unclamped < -11'sd127) ? -11'sd127 :
      (unclamped > 11'sd127) ? 11'sd127 : unclamped;
  wire unused_shared = ^shared[10:8];
  wire [7:0] x = mx_18_reg ? shared[7:0] : 8'd0;
  wire special = fp4_18_reg && block_special;
  wire [7:0] scale_byte = special ? E8M0_NAN : x + 8'd127;

  always @(posedge clk) begin
    if (step) begin
      block_key_reg <= block_key;
      block_special_reg <= block_special;
    end
  end

  // Shared exponents of released blocks, in order
  reg [INFO_W-1:0] info_reg[0:DEPTH-1];
  reg [PTR_W:0] info_write_reg;
  reg [PTR_W:0] info_read_reg;
  wire release_block = step && end_18_reg;

  always @(posedge clk) begin
    if (release_block) begin
      info_reg[info_write_reg[PTR_W-1:0]] <= {special, x};
    end
  end

  // Reader, stage 20
  wire readable = (read_ptr_reg != release_ptr_reg);
  wire head_end = end_reg[read_ptr_reg[PTR_W-1:0]];
  assign read = advance && readable;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      release_ptr_reg <= {(PTR_W + 1) {1'b0}};
      read_ptr_reg <= {(PTR_W + 1) {1'b0}};
      info_write_reg <= {(PTR_W + 1) {1'b0}};
      info_read_reg <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (release_block) begin
        release_ptr_reg <= ptr_18_reg;
        info_write_reg  <= next_ptr(info_write_reg);
      end
      if (read) begin
        read_ptr_reg <= next_ptr(read_ptr_reg);
        if (head_end) begin
          info_read_reg <= next_ptr(info_read_reg);
        end
      end
    end
  end

  // The RAM output is good only in the cycle after a read. If the pipeline
  // stalls in that cycle we copy it into the hold register and serve the
  // segment from there until the stall ends.
  reg out_valid_reg;
  reg fresh_reg;
  reg [SLOT_W-2:0] hold_reg;
  reg [INFO_W-1:0] out_info_reg;
  wire [SLOT_W-2:0] out_segment = fresh_reg ? queue_data : hold_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg <= 1'b0;
      fresh_reg <= 1'b0;
    end else begin
      fresh_reg <= read;
      if (advance) begin
        out_valid_reg <= readable;
      end
    end
  end

  always @(posedge clk) begin
    if (fresh_reg && !advance) begin
      hold_reg <= queue_data;
    end
    if (read) begin
      out_info_reg <= info_reg[info_read_reg[PTR_W-1:0]];
    end
  end

  assign m_valid = out_valid_reg;
  assign m_y = out_segment[SEG*32-1:0];
  assign m_key = out_segment[SEG*32+:SEG*KEY_W];
  assign m_meta = out_segment[SEG*(32+KEY_W)+:META_W];
  assign m_x = out_info_reg[7:0];
  assign m_special = out_info_reg[8];

  // Scale record of the row, pushed with its last block
  localparam integer REC_W = SOUT_W + SOUT_CNT_W;
  reg [SOUT_W-1:0] record_reg;
  wire [SOUT_CNT_W-1:0] record_index;

  generate
    if (SOUT_BYTES > 1) begin : g_index
      assign record_index = {{(SOUT_CNT_W - BLK_W + 5) {1'b0}}, col_18_reg[BLK_W-1:5]};
      wire unused_col = ^col_18_reg[4:0];
    end else begin : g_single
      assign record_index = {SOUT_CNT_W{1'b0}};
      wire unused_col = ^col_18_reg;
    end
  endgenerate

  reg [SOUT_W-1:0] record_next;
  integer q;

  always @(*) begin
    record_next = record_reg;
    for (q = 0; q < SOUT_BYTES; q = q + 1) begin
      if (q[SOUT_CNT_W-1:0] == record_index) begin
        record_next[q*8+:8] = scale_byte;
      end else if (q[SOUT_CNT_W-1:0] > record_index) begin
        record_next[q*8+:8] = 8'd0;
      end
    end
  end

  wire record_push = release_block && mx_18_reg && rowend_18_reg;
  wire [SOUT_CNT_W-1:0] record_count = record_index + 1'b1;

  always @(posedge clk) begin
    if (release_block && mx_18_reg) begin
      record_reg <= record_next;
    end
  end

  // Two-entry record buffer. The pipeline waits while it is full and a
  // record is due, so m_sout_ready never reaches the drain handshake.
  reg [REC_W-1:0] slot_reg[0:1];
  reg [1:0] rec_count_reg;
  reg rec_write_reg;
  reg rec_read_reg;
  wire rec_pop = m_sout_valid && m_sout_ready;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      rec_count_reg <= 2'd0;
      rec_write_reg <= 1'b0;
      rec_read_reg  <= 1'b0;
    end else begin
      rec_count_reg <= rec_count_reg + {1'b0, record_push} - {1'b0, rec_pop};
      if (record_push) begin
        rec_write_reg <= !rec_write_reg;
      end
      if (rec_pop) begin
        rec_read_reg <= !rec_read_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (record_push) begin
      slot_reg[rec_write_reg] <= {record_count, record_next};
    end
  end

  assign m_sout_valid = (rec_count_reg != 2'd0);
  assign m_sout_data = slot_reg[rec_read_reg][SOUT_W-1:0];
  assign m_sout_count = slot_reg[rec_read_reg][SOUT_W+:SOUT_CNT_W];
  assign stall = valid_18_reg && mx_18_reg && rowend_18_reg && (rec_count_reg == 2'd2);

endmodule
