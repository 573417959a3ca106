// Shared widths, encodings and bus layouts. Included inside every module body
// after the LANES and SPM_KB parameters, so the derived sizes follow the build.
// Each module uses only some of them, so unused-parameter lint is off here.
/* verilator lint_off UNUSEDPARAM */

// Block and chunk geometry
localparam integer BLK = (SPM_KB < 32) ? 32 : SPM_KB;  // block edge in elements
localparam integer CHUNK_BYTES = (SPM_KB * 1024) / (4 * BLK);  // K bytes per chunk and row
localparam integer LINE_BYTES = 32;
localparam integer LINE_W = 256;
localparam integer SLICES = CHUNK_BYTES / LINE_BYTES;  // K slices per chunk
localparam integer SUB = BLK / LANES;  // sub-tiles along a block edge
localparam integer NLANE = LANES * LANES;
localparam integer BLK_W = $clog2(BLK);
localparam integer ROWS_W = $clog2(BLK) + 1;  // 1..BLK
localparam integer SUB_W = $clog2(SUB);
localparam integer SLICE_W = (SLICES > 1) ? $clog2(SLICES) : 1;
localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
localparam integer ENTRY_W = 2 * SUB_W;  // {ti, tj}

// 2:4 sparse B. A sparse slice covers 64 dense K positions: two A lines per
// row, one line of 32 kept B values per column and 64 index bits per column,
// so a sparse chunk has half the slices of a dense one.
localparam integer SSLICES = SLICES / 2;
localparam integer SSLICE_W = (SSLICES > 1) ? $clog2(SSLICES) : 1;
localparam integer SPIDX_W = 64;  // index bits per column and sparse slice

// Scratchpad
localparam integer SPM_BANKS = 4 * LANES;
localparam integer SPM_LINES = (8 * SPM_KB) / LANES;  // lines per bank
localparam integer SPM_AW = $clog2(SPM_LINES);
localparam integer SPM_BANK_W = $clog2(SPM_BANKS);

// AXI
localparam integer AXI_AW = 40;
localparam integer AXI_DW = 512;
localparam integer AXI_SW = AXI_DW / 8;
localparam integer AXI_IDW = 4;
localparam integer AXIL_AW = 12;
localparam integer AXIL_DW = 32;
localparam [AXI_IDW-1:0] AXI_ID_CMD = 4'd0;
localparam [AXI_IDW-1:0] AXI_ID_A = 4'd1;
localparam [AXI_IDW-1:0] AXI_ID_B = 4'd2;
localparam [AXI_IDW-1:0] AXI_ID_SCALE = 4'd3;
localparam [AXI_IDW-1:0] AXI_ID_PARAM = 4'd4;
localparam [AXI_IDW-1:0] AXI_ID_STORE = 4'd8;
localparam [AXI_IDW-1:0] AXI_ID_SEM = 4'd9;
localparam [1:0] AXI_RESP_OKAY = 2'b00;
localparam [1:0] AXI_RESP_SLVERR = 2'b10;
localparam [1:0] AXI_RESP_DECERR = 2'b11;

// Jobs
localparam integer JOB_W = 4;
localparam integer DIM_W = 16;  // N, GEMM M, and the dimensions of a convolution
localparam integer MDIM_W = 24;  // rows of the job's GEMM: M, or batch * OH * OW
localparam integer BATCH_W = 8;
localparam integer GEO_W = 4;  // kernel size, stride, dilation and padding fields
localparam integer KDIM_W = 24;
localparam integer RING_W = 16;
localparam integer DESC_W = 512;

// Opcodes
localparam [3:0] OP_GEMM = 4'd0;
localparam [3:0] OP_CONV = 4'd1;
localparam [3:0] OP_ATTN_QK = 4'd2;
localparam [3:0] OP_ATTN_PV = 4'd3;
localparam [3:0] OP_FENCE = 4'd4;
localparam [3:0] OP_SEM_WAIT = 4'd5;
localparam [3:0] OP_SEM_SIGNAL = 4'd6;

// Operand formats
localparam integer FMT_W = 4;
localparam [3:0] FMT_INT8 = 4'd0;
localparam [3:0] FMT_E4M3 = 4'd1;
localparam [3:0] FMT_E5M2 = 4'd2;
localparam [3:0] FMT_FP4 = 4'd3;
localparam [3:0] FMT_MXE4M3 = 4'd4;
localparam [3:0] FMT_MXE5M2 = 4'd5;
localparam [3:0] FMT_MXFP4 = 4'd6;
localparam [3:0] FMT_FP16 = 4'd7;
localparam [3:0] FMT_BF16 = 4'd8;

// Output formats
localparam [3:0] OUT_INT32 = 4'd0;
localparam [3:0] OUT_INT8 = 4'd1;
localparam [3:0] OUT_FP32 = 4'd2;
localparam [3:0] OUT_FP16 = 4'd3;
localparam [3:0] OUT_BF16 = 4'd4;
localparam [3:0] OUT_E4M3 = 4'd5;
localparam [3:0] OUT_E5M2 = 4'd6;
localparam [3:0] OUT_MXE4M3 = 4'd7;
localparam [3:0] OUT_MXE5M2 = 4'd8;
localparam [3:0] OUT_MXFP4 = 4'd9;

// Accumulation modes
localparam integer ACC_W = 2;
localparam [1:0] ACC_INT32 = 2'd0;
localparam [1:0] ACC_FP32 = 2'd1;
localparam [1:0] ACC_FP16 = 2'd2;

// Accumulator start values
localparam [1:0] INIT_ZERO = 2'd0;
localparam [1:0] INIT_BIAS = 2'd1;
localparam [1:0] INIT_PRIOR = 2'd2;

// Activations
localparam [2:0] ACT_NONE = 3'd0;
localparam [2:0] ACT_RELU = 3'd1;
localparam [2:0] ACT_CLAMP = 3'd2;
localparam [2:0] ACT_LEAKY = 3'd3;

// Descriptor fields (bit offsets into the 512-bit descriptor, word w at 32*w)
localparam integer D_OPCODE = 0;  // 4
localparam integer D_FMT_A = 8;  // 4
localparam integer D_FMT_B = 12;  // 4
localparam integer D_FMT_D = 16;  // 4
localparam integer D_ACC = 20;  // 2
localparam integer D_INIT = 22;  // 2
localparam integer D_ACT = 24;  // 3
localparam integer D_IRQ = 27;  // 1
localparam integer D_FENCE = 28;  // 1
localparam integer D_BKN = 29;  // 1, B stored K x N
localparam integer D_SPARSE = 30;  // 1, B is 2:4 sparse (values and indices)
localparam integer D_M = 32;  // 16
localparam integer D_N = 48;  // 16
localparam integer D_K = 64;  // 24
localparam integer D_BATCH = 88;  // 8
localparam integer D_A_LO = 96;
localparam integer D_B_LO = 128;
localparam integer D_D_LO = 160;
localparam integer D_P_LO = 192;
localparam integer D_A_HI = 224;  // 8
localparam integer D_B_HI = 232;  // 8
localparam integer D_D_HI = 240;  // 8
localparam integer D_P_HI = 248;  // 8
localparam integer D_A_STRIDE = 256;
localparam integer D_B_STRIDE = 288;
localparam integer D_D_STRIDE = 320;
localparam integer D_B_BLKSTR = 352;
localparam integer D_B_CHKSTR = 384;
localparam integer D_C_LO = 416;
localparam integer D_C_STRIDE = 448;
localparam integer D_C_HI = 480;  // 8
localparam integer D_CLAMP_LO = 488;  // 8, signed
localparam integer D_CLAMP_HI = 496;  // 8, signed
localparam integer D_OH = 32;  // CONV: 16
localparam integer D_OW = 48;  // CONV: 16
localparam integer D_IH = 64;  // CONV: 16
localparam integer D_IW = 80;  // CONV: 16
localparam integer D_CIN = 416;  // CONV: 16
localparam integer D_COUT = 432;  // CONV: 16
localparam integer D_KR = 448;  // CONV: 4 each for R, S, stride_y, stride_x, dil_y, dil_x, pad_top, pad_left
localparam integer D_KS = 452;
localparam integer D_SY = 456;
localparam integer D_SX = 460;
localparam integer D_DY = 464;
localparam integer D_DX = 468;
localparam integer D_PT = 472;
localparam integer D_PL = 476;
localparam integer D_CV_BATCH = 480;  // CONV: 8
localparam integer D_A_BSTR = 352;  // ATTN: bytes between batch entries of A, B and D
localparam integer D_B_BSTR = 384;
localparam integer D_D_BSTR = 416;
localparam integer D_SEM_VALUE = 32;  // SEM_WAIT and SEM_SIGNAL: 32-bit value
localparam integer D_SEM_MASK = 64;  // SEM_WAIT: 32-bit mask

// Per-column parameter record (16 bytes at P + 16 * column)
localparam integer PARAM_W = 128;
localparam integer P_BIAS = 0;  // 32, INT32 or FP32 by accumulation mode
localparam integer P_SCALE = 32;  // 32, FP32
localparam integer P_MULT = 64;  // 32, signed requantization multiplier
localparam integer P_SHIFT = 96;  // 6, right shift

// Error codes
localparam integer ERR_W = 4;
localparam [3:0] ERR_NONE = 4'd0;
localparam [3:0] ERR_OPCODE = 4'd1;
localparam [3:0] ERR_FORMAT = 4'd2;
localparam [3:0] ERR_SHAPE = 4'd3;
localparam [3:0] ERR_RD_SLVERR = 4'd4;
localparam [3:0] ERR_RD_DECERR = 4'd5;
localparam [3:0] ERR_WR_SLVERR = 4'd6;
localparam [3:0] ERR_WR_DECERR = 4'd7;
localparam [3:0] ERR_ABORT = 4'd8;

// Step tag, one per array step, carried down the pipeline with the data
localparam integer T_ROWM = 0;  // LANES, lane rows in use
localparam integer T_COLM = T_ROWM + LANES;  // LANES, lane columns in use
localparam integer T_FMT_A = T_COLM + LANES;  // 4
localparam integer T_FMT_B = T_FMT_A + FMT_W;  // 4
localparam integer T_ACC = T_FMT_B + FMT_W;  // 2
localparam integer T_TJ = T_ACC + ACC_W;  // SUB_W
localparam integer T_TI = T_TJ + SUB_W;  // SUB_W
localparam integer T_INIT = T_TI + SUB_W;  // 1, first update of the entry
localparam integer T_INITSEL = T_INIT + 1;  // 2, INIT_ZERO or INIT_BIAS
localparam integer T_FINAL = T_INITSEL + 2;  // 1, last update of the entry
localparam integer T_ROWEND = T_FINAL + 1;  // 1, last final of its sub-tile row
localparam integer T_BLKEND = T_ROWEND + 1;  // 1, sub-tile row is the block's last
localparam integer T_PAR = T_BLKEND + 1;  // 1, block parity
localparam integer T_KHALF = T_PAR + 1;  // 1, slice half for 16-bit formats
localparam integer T_SPARSE = T_KHALF + 1;  // 1, 2:4 sparse step
localparam integer T_SPZHI = T_SPARSE + 1;  // 1, sparse: upper A line lies past K and reads as zeros
localparam integer T_JOB = T_SPZHI + 1;  // JOB_W
localparam integer TAG_W = T_JOB + JOB_W;

// Group sum from a lane: value = mant * 2^exp, or a special
localparam integer GS_MANT_W = 36;
localparam integer GS_EXP_W = 12;
localparam integer GS_SPC_W = 2;
localparam integer GS_MANT = 0;
localparam integer GS_EXP = GS_MANT + GS_MANT_W;
localparam integer GS_SPC = GS_EXP + GS_EXP_W;
localparam integer GS_W = GS_SPC + GS_SPC_W;
localparam integer GS_SLOTS = 2;  // two groups per step in FP4
localparam [1:0] SPC_FINITE = 2'd0;
localparam [1:0] SPC_PINF = 2'd1;
localparam [1:0] SPC_NINF = 2'd2;
localparam [1:0] SPC_NAN = 2'd3;

// DMA load command
localparam integer LK_W = 3;
localparam [2:0] LD_A = 3'd0;
localparam [2:0] LD_B = 3'd1;
localparam [2:0] LD_PARAM = 3'd2;
localparam [2:0] LD_PRIOR = 3'd3;
localparam [2:0] LD_SCALE_A = 3'd4;
localparam [2:0] LD_SCALE_B = 3'd5;
localparam [2:0] LD_INDEX = 3'd6;  // 2:4 index tile, on the scale stream
localparam integer LROWS_W = 10;
localparam integer LBYTES_W = 12;
localparam integer L_JOB = 0;
localparam integer L_KIND = L_JOB + JOB_W;
localparam integer L_HALF = L_KIND + LK_W;  // spm half, or block parity
localparam integer L_ADDR = L_HALF + 1;
localparam integer L_ROWS = L_ADDR + AXI_AW;  // rows in the transfer, 1..512
localparam integer L_BYTES = L_ROWS + LROWS_W;  // bytes per row, 1..4095
localparam integer L_STRIDE = L_BYTES + LBYTES_W;  // row stride in bytes
localparam integer L_FLAGS = L_STRIDE + 32;  // LF_* bits
localparam integer LFLAGS_W = 4;
localparam integer LF_C16 = 0;  // LD_PRIOR: 16-bit C elements (FP16 accumulation)
localparam integer LF_NIBBLE = 0;  // LD_A, LD_B: odd FP4 K, bits 7:4 of each row's last byte are zeroed
localparam integer LF_PAIR = 1;  // LD_SCALE_*: two scale bytes per K slice (FP4)
localparam integer LF_CONV = 2;  // LD_A, LD_SCALE_A: rows are output pixels, walked by im2col
localparam integer LF_TRANS = 3;  // LD_B, LD_SCALE_B: source rows run along K and are transposed

// Convolution fields of an LF_CONV load, zero on every other load. The rows
// of the transfer are output pixels from (L_CV_B, L_CV_OY, L_CV_OX) on, in
// m order, and each row holds L_BYTES destination bytes of K starting at byte
// L_CV_C0 of tap (L_CV_R, L_CV_S). A tap gives L_CV_CBYTES bytes read from
// the pixel and zeros up to L_CV_TBYTES. L_STRIDE is the byte distance of
// input rows, L_CV_IMG of images and L_CV_PIX of pixels. Data and scale loads
// use the same walk with their own byte counts.
localparam integer CVB_W = 18;  // byte counts along a pixel
localparam integer L_CV_B = L_FLAGS + LFLAGS_W;  // BATCH_W
localparam integer L_CV_OY = L_CV_B + BATCH_W;  // DIM_W
localparam integer L_CV_OX = L_CV_OY + DIM_W;  // DIM_W
localparam integer L_CV_R = L_CV_OX + DIM_W;  // GEO_W
localparam integer L_CV_S = L_CV_R + GEO_W;  // GEO_W
localparam integer L_CV_C0 = L_CV_S + GEO_W;  // CVB_W
localparam integer L_CV_OH = L_CV_C0 + CVB_W;  // DIM_W
localparam integer L_CV_OW = L_CV_OH + DIM_W;  // DIM_W
localparam integer L_CV_IH = L_CV_OW + DIM_W;  // DIM_W
localparam integer L_CV_IW = L_CV_IH + DIM_W;  // DIM_W
localparam integer L_CV_KS = L_CV_IW + DIM_W;  // GEO_W, kernel width S
localparam integer L_CV_SY = L_CV_KS + GEO_W;  // GEO_W
localparam integer L_CV_SX = L_CV_SY + GEO_W;
localparam integer L_CV_DY = L_CV_SX + GEO_W;
localparam integer L_CV_DX = L_CV_DY + GEO_W;
localparam integer L_CV_PT = L_CV_DX + GEO_W;
localparam integer L_CV_PL = L_CV_PT + GEO_W;
localparam integer L_CV_PIX = L_CV_PL + GEO_W;  // CVB_W
localparam integer L_CV_CBYTES = L_CV_PIX + CVB_W;  // CVB_W
localparam integer L_CV_TBYTES = L_CV_CBYTES + CVB_W;  // CVB_W
localparam integer L_CV_IMG = L_CV_TBYTES + CVB_W;  // AXI_AW
localparam integer LCMD_W = L_CV_IMG + AXI_AW;

// Plane fields of a load without LF_CONV or LF_TRANS, zero for a single
// plane. Row i of the transfer starts at L_ADDR + (i / L_PL_ROWS) *
// L_PL_STRIDE + (i % L_PL_ROWS) * L_STRIDE, computed by counters.
localparam integer L_PL_ROWS = L_CV_OY;  // LROWS_W
localparam integer L_PL_STRIDE = L_CV_IMG;  // AXI_AW

// DMA store command, one per block
localparam integer S_JOB = 0;
localparam integer S_ADDR = S_JOB + JOB_W;
localparam integer S_ROWS = S_ADDR + AXI_AW;
localparam integer S_BYTES = S_ROWS + LROWS_W;
localparam integer S_STRIDE = S_BYTES + LBYTES_W;
localparam integer S_SCALE = S_STRIDE + 32;  // 1, block has MX output scales
localparam integer S_SADDR = S_SCALE + 1;  // scale byte of the block's first row and column
localparam integer S_SSTRIDE = S_SADDR + AXI_AW;  // bytes between scale rows
localparam integer SCMD_W = S_SSTRIDE + 32;

// Decoded job, tmx_cmd to tmx_seq
localparam integer J_JOB = 0;  // JOB_W
localparam integer J_OPCODE = J_JOB + JOB_W;  // 4
localparam integer J_FMT_A = J_OPCODE + 4;
localparam integer J_FMT_B = J_FMT_A + FMT_W;
localparam integer J_FMT_D = J_FMT_B + FMT_W;
localparam integer J_ACC = J_FMT_D + FMT_W;
localparam integer J_INIT = J_ACC + ACC_W;
localparam integer J_ACT = J_INIT + 2;
localparam integer J_BKN = J_ACT + 3;
localparam integer J_M = J_BKN + 1;  // MDIM_W
localparam integer J_N = J_M + MDIM_W;
localparam integer J_K = J_N + DIM_W;
localparam integer J_A_ADDR = J_K + KDIM_W;
localparam integer J_B_ADDR = J_A_ADDR + AXI_AW;
localparam integer J_D_ADDR = J_B_ADDR + AXI_AW;
localparam integer J_P_ADDR = J_D_ADDR + AXI_AW;
localparam integer J_A_STRIDE = J_P_ADDR + AXI_AW;
localparam integer J_B_STRIDE = J_A_STRIDE + 32;
localparam integer J_D_STRIDE = J_B_STRIDE + 32;
localparam integer J_B_BLKSTR = J_D_STRIDE + 32;
localparam integer J_B_CHKSTR = J_B_BLKSTR + 32;
localparam integer J_CLAMP_LO = J_B_CHKSTR + 32;
localparam integer J_CLAMP_HI = J_CLAMP_LO + 8;
localparam integer J_C_ADDR = J_CLAMP_HI + 8;  // prior C
localparam integer J_C_STRIDE = J_C_ADDR + AXI_AW;
localparam integer J_SA_ADDR = J_C_STRIDE + 32;  // extension record from here on
localparam integer J_SB_ADDR = J_SA_ADDR + AXI_AW;
localparam integer J_SD_ADDR = J_SB_ADDR + AXI_AW;
localparam integer J_SA_STRIDE = J_SD_ADDR + AXI_AW;
localparam integer J_SB_STRIDE = J_SA_STRIDE + 32;
localparam integer J_SB_BLKSTR = J_SB_STRIDE + 32;
localparam integer J_SB_CHKSTR = J_SB_BLKSTR + 32;
localparam integer J_SD_STRIDE = J_SB_CHKSTR + 32;
localparam integer J_CLAMP_LO_F = J_SD_STRIDE + 32;
localparam integer J_CLAMP_HI_F = J_CLAMP_LO_F + 32;
localparam integer J_LEAKY = J_CLAMP_HI_F + 32;
localparam integer J_BATCH = J_LEAKY + 32;  // CONV and ATTN: 1..255, else 1
localparam integer J_A_BSTR = J_BATCH + BATCH_W;  // ATTN batch strides
localparam integer J_B_BSTR = J_A_BSTR + 32;
localparam integer J_D_BSTR = J_B_BSTR + 32;
localparam integer J_SA_BSTR = J_D_BSTR + 32;
localparam integer J_SB_BSTR = J_SA_BSTR + 32;
localparam integer J_SD_BSTR = J_SB_BSTR + 32;
localparam integer J_CV_OH = J_SD_BSTR + 32;  // CONV geometry, DIM_W each
localparam integer J_CV_OW = J_CV_OH + DIM_W;
localparam integer J_CV_IH = J_CV_OW + DIM_W;
localparam integer J_CV_IW = J_CV_IH + DIM_W;
localparam integer J_CV_CIN = J_CV_IW + DIM_W;
localparam integer J_CV_R = J_CV_CIN + DIM_W;  // GEO_W each
localparam integer J_CV_S = J_CV_R + GEO_W;
localparam integer J_CV_SY = J_CV_S + GEO_W;
localparam integer J_CV_SX = J_CV_SY + GEO_W;
localparam integer J_CV_DY = J_CV_SX + GEO_W;
localparam integer J_CV_DX = J_CV_DY + GEO_W;
localparam integer J_CV_PT = J_CV_DX + GEO_W;
localparam integer J_CV_PL = J_CV_PT + GEO_W;
localparam integer J_CV_IMG = J_CV_PL + GEO_W;  // IH * a_row_stride, AXI_AW
localparam integer J_CV_SIMG = J_CV_IMG + AXI_AW;  // IH * sa_stride, AXI_AW
localparam integer J_SPARSE = J_CV_SIMG + AXI_AW;  // 1, B is 2:4 sparse
localparam integer JOBD_W = J_SPARSE + 1;

// Post-processing job state, tmx_seq to tmx_post with each block
localparam integer PJ_FMT_D = 0;
localparam integer PJ_ACC = PJ_FMT_D + FMT_W;
localparam integer PJ_ACT = PJ_ACC + ACC_W;
localparam integer PJ_CLAMP_LO = PJ_ACT + 3;
localparam integer PJ_CLAMP_HI = PJ_CLAMP_LO + 8;
localparam integer PJ_COLS = PJ_CLAMP_HI + 8;  // valid columns in the block, 1..BLK
localparam integer PJ_ROWS = PJ_COLS + ROWS_W;  // valid rows in the block, 1..BLK
localparam integer PJ_JOB = PJ_ROWS + ROWS_W;
localparam integer PJ_CLAMP_LO_F = PJ_JOB + JOB_W;  // FP32
localparam integer PJ_CLAMP_HI_F = PJ_CLAMP_LO_F + 32;  // FP32
localparam integer PJ_LEAKY = PJ_CLAMP_HI_F + 32;  // FP32
localparam integer PJOB_W = PJ_LEAKY + 32;

// Extension record fields (bit offsets into the 512-bit record at P - 64)
localparam integer X_SA_LO = 0;
localparam integer X_SB_LO = 32;
localparam integer X_SD_LO = 64;
localparam integer X_SA_HI = 96;  // 8
localparam integer X_SB_HI = 104;  // 8
localparam integer X_SD_HI = 112;  // 8
localparam integer X_SA_STRIDE = 128;
localparam integer X_SB_STRIDE = 160;
localparam integer X_SB_BLKSTR = 192;
localparam integer X_SB_CHKSTR = 224;
localparam integer X_SD_STRIDE = 256;
localparam integer X_CLAMP_LO_F = 288;
localparam integer X_CLAMP_HI_F = 320;
localparam integer X_LEAKY = 352;
localparam integer X_SA_BSTR = 384;
localparam integer X_SB_BSTR = 416;
localparam integer X_SD_BSTR = 448;
localparam integer EXT_BYTES = 64;

// MX scale store in tmx_spm, one per half and operand. Line {g, l} holds the
// scales of K slice l for the LANES rows (A) or columns (B) of row group g,
// two E8M0 bytes per row: row r mod LANES at bits 16*(r mod LANES), its first
// 32-element block in the low byte and, for FP4 slices, the second block in
// the high byte. The high byte is zero for 8-bit formats.
localparam integer SCL_LINE_W = 16 * LANES;
localparam integer SCL_LINES = SUB * SLICES;
localparam integer SCL_AW = $clog2(SCL_LINES);
localparam integer SCL_OP_A = 0;
localparam integer SCL_OP_B = 1;

// 2:4 index store in tmx_spm, one slot per half. Line {g, k} holds the
// indices of sparse slice k for the LANES columns of column group g: column
// c mod LANES at bits SPIDX_W*(c mod LANES), which are bytes 8k to 8k+7 of that
// column's index tile in memory order. Nibble p covers dense positions 4p to
// 4p+3 of the slice, the first kept value's position in bits 1:0 and the
// second's in bits 3:2.
localparam integer IDX_LINE_W = SPIDX_W * LANES;
localparam integer IDX_LINES = SUB * SSLICES;
localparam integer IDX_AW = (IDX_LINES > 1) ? $clog2(IDX_LINES) : 1;

// Prior C lines, tmx_dma to tmx_acc. Line l of block row r holds bytes 32l to
// 32l+31 of that row of C: eight 32-bit values, or sixteen FP16 values when the
// load has LF_C16.
localparam integer PC_LINES = (BLK * 4) / LINE_BYTES;
localparam integer PC_LINE_W = $clog2(PC_LINES);

// tmx_seq issues an LD_PRIOR command no earlier than PRIOR_GAP cycles after
// the last first update of every earlier block, and tmx_acc finishes the RAM
// write of a step within PRIOR_GAP cycles of its issue, so every entry that
// an earlier block uses is marked held before a prior C line can reach it.
localparam integer PRIOR_GAP = 32;

// MX output scales, tmx_post to tmx_dma: one record per output row of a
// block, in row order, holding the row's scale bytes for its 32-column blocks
// (byte q for columns 32q to 32q+31 of the block).
localparam integer SOUT_BYTES = BLK / 32;
localparam integer SOUT_W = 8 * SOUT_BYTES;
localparam integer SOUT_CNT_W = $clog2(SOUT_BYTES + 1);

// Decoded operands between tmx_unpack and tmx_array
`include "tmx_dec.vh"

// Stall counter causes
localparam integer STALL_CAUSES = 4;
localparam integer STALL_BANK = 0;  // DMA line waited on a compute read
localparam integer STALL_LOAD = 1;  // compute waited on a load semaphore
localparam integer STALL_DRAIN = 2;  // final step waited on a drain slot
localparam integer STALL_STORE = 3;  // post output waited on the write path
/* verilator lint_on UNUSEDPARAM */
