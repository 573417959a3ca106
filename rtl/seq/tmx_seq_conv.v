// Convolution position of the load walker. We keep the output pixel of the
// current block row and the kernel tap and channel offset of the current K
// chunk with incremental counters. At job start a short restoring division
// splits BLK into pixel digits (images, rows, columns), so each block row
// moves by one add and one compare per digit, and each chunk walks its taps
// one per cycle. The walker holds its next A load until ready is high.
module tmx_seq_conv #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    flush,
    job_start,
    s_job_data,
    row_next,
    chunk_next,
    chunk_restart,
    ready,
    cv_data,
    cv_scale
);

  `include "tmx_defs.vh"

  localparam integer CV_W = LCMD_W - L_CV_B;
  localparam integer CPB_W = DIM_W - 4;  // 32-element channel blocks of a tap, up to 2^11
  localparam integer NUM_W = BATCH_W;  // BLK and its image digit
  localparam integer DIV_STEPS_W = $clog2(NUM_W + 1);
  localparam [NUM_W-1:0] BLK_NUM = BLK[NUM_W-1:0];
  localparam [DIV_STEPS_W-1:0] DIV_LAST = NUM_W[DIV_STEPS_W-1:0] - 1'b1;
  localparam integer CHUNK_BLOCKS = CHUNK_BYTES / 32;
  localparam [CPB_W-1:0] BLOCKS_8 = CHUNK_BLOCKS[CPB_W-1:0];
  localparam [CPB_W-1:0] BLOCKS_4 = 2 * BLOCKS_8;
  localparam [CPB_W-1:0] BLOCKS_16 = BLOCKS_8 >> 1;

  localparam [2:0] CV_IDLE = 3'd0;
  localparam [2:0] CV_DIV_X = 3'd1;
  localparam [2:0] CV_DIV_Y = 3'd2;
  localparam [2:0] CV_ROW_X = 3'd3;
  localparam [2:0] CV_ROW_Y = 3'd4;
  localparam [2:0] CV_TAP = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire job_start;
  input wire [JOBD_W-1:0] s_job_data;
  input wire row_next;
  input wire chunk_next;
  input wire chunk_restart;
  output wire ready;
  output wire [CV_W-1:0] cv_data;
  output wire [CV_W-1:0] cv_scale;

  // Job geometry
  reg [DIM_W-1:0] oh_reg;
  reg [DIM_W-1:0] ow_reg;
  reg [DIM_W-1:0] ih_reg;
  reg [DIM_W-1:0] iw_reg;
  reg [GEO_W-1:0] ks_reg;
  reg [6*GEO_W-1:0] geo_reg;  // stride, dilation and padding fields
  reg [CVB_W-1:0] pix_reg;
  reg [CPB_W-1:0] cpb_reg;
  reg [2:0] block_sh_reg;  // log2 of the bytes of 32 elements
  reg [CPB_W-1:0] chunk_blocks_reg;
  reg [AXI_AW-1:0] img_reg;
  reg [AXI_AW-1:0] simg_reg;

  wire [FMT_W-1:0] in_fmt = s_job_data[J_FMT_A+:FMT_W];
  wire in_fp4 = (in_fmt == FMT_FP4) || (in_fmt == FMT_MXFP4);
  wire in_wide = (in_fmt == FMT_FP16) || (in_fmt == FMT_BF16);
  wire [DIM_W-1:0] in_cin = s_job_data[J_CV_CIN+:DIM_W];
  wire [DIM_W:0] in_cin_sum = {1'b0, in_cin} + {{(DIM_W - 4) {1'b0}}, 5'd31};
  wire [CVB_W-1:0] in_pix = in_fp4 ? {{(CVB_W - DIM_W + 1) {1'b0}}, in_cin[DIM_W-1:1]} :
      in_wide ? {{(CVB_W - DIM_W - 1) {1'b0}}, in_cin, 1'b0} : {{(CVB_W - DIM_W) {1'b0}}, in_cin};

  // Sequencing
  reg [2:0] state_reg;
  reg [DIV_STEPS_W-1:0] div_step_reg;
  reg [DIM_W:0] rem_reg;
  reg [NUM_W-1:0] quo_reg;

  // Pixel digits of BLK: BLK = (db * OH + dy) * OW + dx
  reg [DIM_W-1:0] dx_reg;
  reg [DIM_W-1:0] dy_reg;
  reg [NUM_W-1:0] db_reg;

  // Block row start and chunk start
  reg [BATCH_W-1:0] b_reg;
  reg [DIM_W-1:0] oy_reg;
  reg [DIM_W-1:0] ox_reg;
  reg carry_reg;
  reg [GEO_W-1:0] r_reg;
  reg [GEO_W-1:0] s_reg;
  reg [CPB_W-1:0] cblk_reg;

  // Division step
  wire [DIM_W-1:0] divisor = (state_reg == CV_DIV_X) ? ow_reg : oh_reg;
  wire [DIM_W+1:0] rem_shift = {rem_reg, quo_reg[NUM_W-1]};
  wire rem_fits = rem_shift >= {2'b00, divisor};
  wire [DIM_W+1:0] rem_less = rem_shift - {2'b00, divisor};
  wire [DIM_W:0] rem_new = rem_fits ? rem_less[DIM_W:0] : rem_shift[DIM_W:0];
  wire [NUM_W-1:0] quo_new = {quo_reg[NUM_W-2:0], rem_fits};
  wire div_end = div_step_reg == DIV_LAST;

  // Row steps
  wire [DIM_W:0] ox_sum = {1'b0, ox_reg} + {1'b0, dx_reg};
  wire ox_wrap = ox_sum >= {1'b0, ow_reg};
  wire [DIM_W:0] ox_less = ox_sum - {1'b0, ow_reg};
  wire [DIM_W:0] oy_sum = {1'b0, oy_reg} + {1'b0, dy_reg} + {{DIM_W{1'b0}}, carry_reg};
  wire oy_wrap = oy_sum >= {1'b0, oh_reg};
  wire [DIM_W:0] oy_less = oy_sum - {1'b0, oh_reg};

  // Tap steps
  wire tap_over = cblk_reg >= cpb_reg;
  wire s_end = s_reg == ks_reg - 1'b1;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg <= CV_IDLE;
      div_step_reg <= {DIV_STEPS_W{1'b0}};
      rem_reg <= {(DIM_W + 1) {1'b0}};
      quo_reg <= {NUM_W{1'b0}};
      b_reg <= {BATCH_W{1'b0}};
      oy_reg <= {DIM_W{1'b0}};
      ox_reg <= {DIM_W{1'b0}};
      carry_reg <= 1'b0;
      r_reg <= {GEO_W{1'b0}};
      s_reg <= {GEO_W{1'b0}};
      cblk_reg <= {CPB_W{1'b0}};
      dx_reg <= {DIM_W{1'b0}};
      dy_reg <= {DIM_W{1'b0}};
      db_reg <= {NUM_W{1'b0}};
    end else begin
      case (state_reg)
        CV_IDLE: begin
          if (job_start) begin
            state_reg <= CV_DIV_X;
            div_step_reg <= {DIV_STEPS_W{1'b0}};
            rem_reg <= {(DIM_W + 1) {1'b0}};
            quo_reg <= BLK_NUM;
            b_reg <= {BATCH_W{1'b0}};
            oy_reg <= {DIM_W{1'b0}};
            ox_reg <= {DIM_W{1'b0}};
            r_reg <= {GEO_W{1'b0}};
            s_reg <= {GEO_W{1'b0}};
            cblk_reg <= {CPB_W{1'b0}};
          end else if (row_next) begin
            state_reg <= CV_ROW_X;
          end else if (chunk_next) begin
            state_reg <= CV_TAP;
            cblk_reg  <= cblk_reg + chunk_blocks_reg;
          end else if (chunk_restart) begin
            r_reg <= {GEO_W{1'b0}};
            s_reg <= {GEO_W{1'b0}};
            cblk_reg <= {CPB_W{1'b0}};
          end
        end
        CV_DIV_X, CV_DIV_Y: begin
          quo_reg <= quo_new;
          if (!div_end) begin
            rem_reg <= rem_new;
            div_step_reg <= div_step_reg + 1'b1;
          end else begin
            div_step_reg <= {DIV_STEPS_W{1'b0}};
            rem_reg <= {(DIM_W + 1) {1'b0}};
            if (state_reg == CV_DIV_X) begin
              state_reg <= CV_DIV_Y;
              dx_reg <= rem_new[DIM_W-1:0];
            end else begin
              state_reg <= CV_IDLE;
              dy_reg <= rem_new[DIM_W-1:0];
              db_reg <= quo_new;
            end
          end
        end
        CV_ROW_X: begin
          state_reg <= CV_ROW_Y;
          ox_reg <= ox_wrap ? ox_less[DIM_W-1:0] : ox_sum[DIM_W-1:0];
          carry_reg <= ox_wrap;
        end
        CV_ROW_Y: begin
          state_reg <= CV_IDLE;
          oy_reg <= oy_wrap ? oy_less[DIM_W-1:0] : oy_sum[DIM_W-1:0];
          b_reg <= b_reg + db_reg + {{(BATCH_W - 1) {1'b0}}, oy_wrap};
          r_reg <= {GEO_W{1'b0}};
          s_reg <= {GEO_W{1'b0}};
          cblk_reg <= {CPB_W{1'b0}};
        end
        default: begin
          if (tap_over) begin
            cblk_reg <= cblk_reg - cpb_reg;
            s_reg <= s_end ? {GEO_W{1'b0}} : s_reg + 1'b1;
            r_reg <= s_end ? r_reg + 1'b1 : r_reg;
          end else begin
            state_reg <= CV_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (job_start) begin
      oh_reg <= s_job_data[J_CV_OH+:DIM_W];
      ow_reg <= s_job_data[J_CV_OW+:DIM_W];
      ih_reg <= s_job_data[J_CV_IH+:DIM_W];
      iw_reg <= s_job_data[J_CV_IW+:DIM_W];
      ks_reg <= s_job_data[J_CV_S+:GEO_W];
      geo_reg <= s_job_data[J_CV_SY+:6*GEO_W];
      pix_reg <= in_pix;
      cpb_reg <= in_cin_sum[DIM_W:5];
      block_sh_reg <= in_fp4 ? 3'd4 : in_wide ? 3'd6 : 3'd5;
      chunk_blocks_reg <= in_fp4 ? BLOCKS_4 : in_wide ? BLOCKS_16 : BLOCKS_8;
      img_reg <= s_job_data[J_CV_IMG+:AXI_AW];
      simg_reg <= s_job_data[J_CV_SIMG+:AXI_AW];
    end
  end

  // The first chunk of a block row waits for the row step, and every chunk
  // for its tap walk. The steps start while the walker is between chunks, so
  // the state alone tells.
  assign ready = state_reg == CV_IDLE;

  // Load fields
  wire [CVB_W-1:0] cpb_bytes = {{(CVB_W - CPB_W) {1'b0}}, cpb_reg};
  wire [CVB_W-1:0] cblk_bytes = {{(CVB_W - CPB_W) {1'b0}}, cblk_reg};
  wire [CVB_W-1:0] tap_bytes = cpb_bytes << block_sh_reg;
  wire [CVB_W-1:0] c0_bytes = cblk_bytes << block_sh_reg;

  function automatic [CV_W-1:0] cv_fields(input [CVB_W-1:0] c0, input [CVB_W-1:0] pix,
                                          input [CVB_W-1:0] cbytes, input [CVB_W-1:0] tbytes,
                                          input [AXI_AW-1:0] img);
    begin
      cv_fields = {CV_W{1'b0}};
      cv_fields[L_CV_B-L_CV_B+:BATCH_W] = b_reg;
      cv_fields[L_CV_OY-L_CV_B+:DIM_W] = oy_reg;
      cv_fields[L_CV_OX-L_CV_B+:DIM_W] = ox_reg;
      cv_fields[L_CV_R-L_CV_B+:GEO_W] = r_reg;
      cv_fields[L_CV_S-L_CV_B+:GEO_W] = s_reg;
      cv_fields[L_CV_C0-L_CV_B+:CVB_W] = c0;
      cv_fields[L_CV_OH-L_CV_B+:DIM_W] = oh_reg;
      cv_fields[L_CV_OW-L_CV_B+:DIM_W] = ow_reg;
      cv_fields[L_CV_IH-L_CV_B+:DIM_W] = ih_reg;
      cv_fields[L_CV_IW-L_CV_B+:DIM_W] = iw_reg;
      cv_fields[L_CV_KS-L_CV_B+:GEO_W] = ks_reg;
      cv_fields[L_CV_SY-L_CV_B+:6*GEO_W] = geo_reg;
      cv_fields[L_CV_PIX-L_CV_B+:CVB_W] = pix;
      cv_fields[L_CV_CBYTES-L_CV_B+:CVB_W] = cbytes;
      cv_fields[L_CV_TBYTES-L_CV_B+:CVB_W] = tbytes;
      cv_fields[L_CV_IMG-L_CV_B+:AXI_AW] = img;
    end
  endfunction

  assign cv_data  = cv_fields(c0_bytes, pix_reg, pix_reg, tap_bytes, img_reg);
  assign cv_scale = cv_fields(cblk_bytes, cpb_bytes, cpb_bytes, cpb_bytes, simg_reg);

  wire unused_job = ^{s_job_data[J_SPARSE], s_job_data[J_CV_R+:GEO_W], s_job_data[J_CV_OH-1:J_FMT_B], s_job_data[J_FMT_A-1:0]};
  wire unused_bits = ^{rem_less[DIM_W+1], rem_new[DIM_W], in_cin_sum[4:0], ox_less[DIM_W], oy_less[DIM_W]};

endmodule
