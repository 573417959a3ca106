/* Tuloma-MXU register map and descriptor layout for software. */
#ifndef TMX_REGS_H
#define TMX_REGS_H

#include <stdint.h>

/* Register offsets from the AXI4-Lite base */
#define TMX_ID             0x000u /* RO  "TMX"[31:8], major[7:4], minor[3:0] */
#define TMX_CONFIG         0x004u /* RO  LANES[7:0], SPM_KB[23:8], log2 BLK[27:24], log2 SLICES[31:28] */
#define TMX_CTRL           0x008u /* RW  ENABLE, W1 pulses ABORT and RESTART */
#define TMX_STATUS         0x00Cu /* RO */
#define TMX_RING_BASE_LO   0x010u /* RW  shadowed, bits [5:0] read as zero */
#define TMX_RING_BASE_HI   0x014u /* RW  shadowed, bits [7:0] */
#define TMX_RING_SIZE      0x018u /* RW  shadowed, descriptors 1..65535 */
#define TMX_RING_HEAD      0x01Cu /* RW  writable only while not running */
#define TMX_RING_TAIL      0x020u /* RW  doorbell */
#define TMX_IRQ_STATUS     0x024u /* W1C */
#define TMX_IRQ_ENABLE     0x028u /* RW */
#define TMX_ERR_CODE       0x02Cu /* RO */
#define TMX_ERR_INDEX      0x030u /* RO  ring index of the failing descriptor */
#define TMX_ERR_ADDR_LO    0x034u /* RO */
#define TMX_ERR_ADDR_HI    0x038u /* RO */
#define TMX_IDLE_DELAY     0x03Cu /* RW  shadowed, cycles before SRAM sleep */
#define TMX_CNT_CTRL       0x040u /* W1  bit 0 clears every counter */
#define TMX_CNT_BUSY       0x044u /* RO  cycles with STATUS.BUSY set */
#define TMX_CNT_STALL_BANK 0x048u /* RO  DMA line waited on a compute read */
#define TMX_CNT_STALL_LOAD 0x04Cu /* RO  compute waited on a load */
#define TMX_CNT_STALL_DRAIN 0x050u /* RO final step waited on a drain slot */
#define TMX_CNT_STALL_STORE 0x054u /* RO post output waited on the write path */
#define TMX_CNT_ZERO_SKIP  0x058u /* RO  lane groups skipped as zero */
#define TMX_CNT_JOBS       0x05Cu /* RO  jobs retired */

#define TMX_ID_VALUE       0x544D5811u
#define TMX_ID_BLOCK(id)   ((id) >> 8)          /* 0x544D58, "TMX" */
#define TMX_ID_MAJOR(id)   (((id) >> 4) & 0xFu)
#define TMX_ID_MINOR(id)   ((id) & 0xFu)
#define TMX_VERSION_MAJOR  1u
#define TMX_VERSION_MINOR  1u

/* CTRL */
#define TMX_CTRL_ENABLE    (1u << 0)
#define TMX_CTRL_ABORT     (1u << 1)
#define TMX_CTRL_RESTART   (1u << 2)

/* STATUS */
#define TMX_STATUS_BUSY     (1u << 0)
#define TMX_STATUS_HALTED   (1u << 1)
#define TMX_STATUS_QUIESCED (1u << 2)
#define TMX_STATUS_PENDING  (1u << 3)
#define TMX_STATUS_DRAINING (1u << 4)

/* IRQ_STATUS and IRQ_ENABLE */
#define TMX_IRQ_DONE       (1u << 0)
#define TMX_IRQ_ERROR      (1u << 1)
#define TMX_IRQ_ABORT      (1u << 2)

/* ERR_CODE */
#define TMX_ERR_NONE       0u
#define TMX_ERR_OPCODE     1u
#define TMX_ERR_FORMAT     2u
#define TMX_ERR_SHAPE      3u
#define TMX_ERR_RD_SLVERR  4u
#define TMX_ERR_RD_DECERR  5u
#define TMX_ERR_WR_SLVERR  6u
#define TMX_ERR_WR_DECERR  7u
#define TMX_ERR_ABORT      8u

/* Descriptor opcodes */
#define TMX_OP_GEMM        0u
#define TMX_OP_CONV        1u
#define TMX_OP_ATTN_QK     2u
#define TMX_OP_ATTN_PV     3u
#define TMX_OP_FENCE       4u
#define TMX_OP_SEM_WAIT    5u
#define TMX_OP_SEM_SIGNAL  6u

/* Operand formats */
#define TMX_FMT_INT8       0u
#define TMX_FMT_E4M3       1u
#define TMX_FMT_E5M2       2u
#define TMX_FMT_FP4        3u
#define TMX_FMT_MXE4M3     4u
#define TMX_FMT_MXE5M2     5u
#define TMX_FMT_MXFP4      6u
#define TMX_FMT_FP16       7u
#define TMX_FMT_BF16       8u

/* Output formats */
#define TMX_OUT_INT32      0u
#define TMX_OUT_INT8       1u
#define TMX_OUT_FP32       2u
#define TMX_OUT_FP16       3u
#define TMX_OUT_BF16       4u
#define TMX_OUT_E4M3       5u
#define TMX_OUT_E5M2       6u
#define TMX_OUT_MXE4M3     7u
#define TMX_OUT_MXE5M2     8u
#define TMX_OUT_MXFP4      9u

/* Accumulation, start value and activation */
#define TMX_ACC_INT32      0u
#define TMX_ACC_FP32       1u
#define TMX_ACC_FP16       2u
#define TMX_INIT_ZERO      0u
#define TMX_INIT_BIAS      1u
#define TMX_INIT_PRIOR     2u
#define TMX_ACT_NONE       0u
#define TMX_ACT_RELU       1u
#define TMX_ACT_CLAMP      2u
#define TMX_ACT_LEAKY      3u

/* GEMM descriptor, 64 bytes, little-endian */
struct tmx_desc {
  uint32_t ctrl;        /* opcode[3:0] fmt_a[11:8] fmt_b[15:12] fmt_d[19:16] acc[21:20]
                           init[23:22] act[26:24] irq[27] fence[28] b_kn[29] */
  uint32_t mn;          /* M[15:0] N[31:16]; SEM ops: value */
  uint32_t kb;          /* K[23:0] batch[31:24]; SEM_WAIT: mask */
  uint32_t a_lo;        /* SEM ops: semaphore address */
  uint32_t b_lo;
  uint32_t d_lo;
  uint32_t p_lo;        /* per-column parameter records */
  uint32_t hi;          /* A[7:0] B[15:8] D[23:16] P[31:24] address bits 39:32 */
  uint32_t a_stride;    /* bytes between rows of A */
  uint32_t b_stride;    /* bytes between columns of B (rows of B transposed) */
  uint32_t d_stride;    /* bytes between rows of D */
  uint32_t b_blk_stride;   /* bytes between block columns of B */
  uint32_t b_chunk_stride; /* bytes between K chunks of one B tile */
  uint32_t c_lo;
  uint32_t c_stride;
  uint32_t misc;        /* C[7:0] clamp_lo[15:8] clamp_hi[23:16], signed */
};

/* CONV descriptor, 64 bytes. A is the NHWC input tensor and B the packed
   weights; every kernel tap starts on a 32-element boundary of K. */
struct tmx_conv_desc {
  uint32_t ctrl;        /* as struct tmx_desc; b_kn ignored */
  uint32_t ohw;         /* OH[15:0] OW[31:16] */
  uint32_t ihw;         /* IH[15:0] IW[31:16] */
  uint32_t a_lo;        /* input tensor */
  uint32_t b_lo;
  uint32_t d_lo;
  uint32_t p_lo;
  uint32_t hi;          /* A[7:0] B[15:8] D[23:16] P[31:24] address bits 39:32 */
  uint32_t a_row_stride; /* bytes between input rows */
  uint32_t b_stride;
  uint32_t d_stride;    /* bytes between output pixels */
  uint32_t b_blk_stride;
  uint32_t b_chunk_stride;
  uint32_t channels;    /* C_in[15:0] C_out[31:16] */
  uint32_t geometry;    /* R[3:0] S[7:4] stride_y[11:8] stride_x[15:12]
                           dil_y[19:16] dil_x[23:20] pad_top[27:24] pad_left[31:28] */
  uint32_t misc;        /* batch[7:0] clamp_lo[15:8] clamp_hi[23:16] */
};

/* ATTN_QK and ATTN_PV descriptor, 64 bytes */
struct tmx_attn_desc {
  uint32_t ctrl;        /* as struct tmx_desc; b_kn ignored */
  uint32_t mn;          /* M[15:0] N[31:16] */
  uint32_t kb;          /* K[23:0] batch[31:24] */
  uint32_t a_lo;
  uint32_t b_lo;        /* keys (QK, one row per key) or values (PV, K x N) */
  uint32_t d_lo;
  uint32_t p_lo;
  uint32_t hi;
  uint32_t a_stride;
  uint32_t b_stride;    /* bytes between rows of B as stored */
  uint32_t d_stride;
  uint32_t a_batch_stride;
  uint32_t b_batch_stride;
  uint32_t d_batch_stride;
  uint32_t reserved;
  uint32_t misc;        /* clamp_lo[15:8] clamp_hi[23:16] */
};

/* Extension record, 64 bytes at P - 64, read by jobs with an MX operand or
   output, a floating-point output or leaky ReLU. P needs no alignment. */
struct tmx_ext {
  uint32_t sa_lo;       /* A scales, one E8M0 byte per 32 elements along K */
  uint32_t sb_lo;       /* B scales, laid out like B */
  uint32_t sd_lo;       /* D scales, one byte per 32 elements along N */
  uint32_t s_hi;        /* SA[7:0] SB[15:8] SD[23:16] address bits 39:32 */
  uint32_t sa_stride;   /* bytes between scale rows of A */
  uint32_t sb_stride;   /* bytes between scale rows of B transposed */
  uint32_t sb_blk_stride;   /* bytes between block columns of the B scales */
  uint32_t sb_chunk_stride; /* bytes between K chunks of the B scales */
  uint32_t sd_stride;   /* bytes between scale rows of D */
  uint32_t clamp_lo_f;  /* FP32 clamp bounds for floating-point output */
  uint32_t clamp_hi_f;
  uint32_t leaky_slope; /* FP32 slope of leaky ReLU */
  uint32_t sa_batch_stride; /* attention only */
  uint32_t sb_batch_stride;
  uint32_t sd_batch_stride;
  uint32_t reserved;
};

#define TMX_EXT_BYTES      64u

/* Per-column parameter record, 16 bytes at P + 16 * n */
struct tmx_param {
  uint32_t bias;        /* INT32 or FP32 by accumulation mode */
  uint32_t scale;       /* FP32 */
  int32_t mult;         /* requantization multiplier */
  uint32_t shift;       /* right shift [5:0] */
};

#endif
