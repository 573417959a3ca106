Interface specification
=======================

Tuloma-MXU computes ``D = post(A·B + init)`` for jobs that software writes
into a descriptor ring in memory. Software configures the ring through a
32-bit AXI4-Lite register port and rings a doorbell. The block then fetches
each 64-byte descriptor, reads its operands and writes its results through a
512-bit AXI4 master port, and raises a level interrupt when a job asks for one
or when the ring halts. A Q-channel lets the SoC power controller quiesce the
block between jobs.

This document gives everything that can be seen at the ports. The arithmetic
of every format is given in the numerical specification.

Builds
------

The design has two parameters. Everything else is derived from them, and the
derived values can be read back from the ``CONFIG`` register.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Quantity
     - Shipped build
     - Layout build
   * - ``LANES`` (lane grid edge)
     - 8
     - 2
   * - ``SPM_KB`` (scratchpad size in KB)
     - 128
     - 16
   * - Block edge ``BLK``, ``max(32, SPM_KB)`` elements
     - 128
     - 32
   * - Chunk ``CHUNK_BYTES``, ``SPM_KB·1024 / (4·BLK)``
     - 256
     - 128
   * - K slices per chunk ``SLICES``, ``CHUNK_BYTES / 32``
     - 8
     - 4
   * - ``CONFIG`` reset value
     - ``0x37008008``
     - ``0x25001002``

A chunk holds ``CHUNK_BYTES`` bytes of K for every operand row, which is
``CHUNK_BYTES`` elements of an 8-bit format, twice that for FP4 and half that
for FP16 and BF16. The chunk size shows up in memory only through the packed
layout of weights and their scales, so a packed B tensor written for one build
cannot be used on the other.

Ports
-----

All signals are synchronous to ``clk`` except ``qreqn``, which goes through a
two-flop synchronizer.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axil_aw*``
     - in/out
     - 12 (addr), 3 (prot)
     - AXI4-Lite write address: ``awvalid``, ``awready``, ``awaddr``, ``awprot``
   * - ``s_axil_w*``
     - in/out
     - 32 (data), 4 (strb)
     - AXI4-Lite write data: ``wvalid``, ``wready``, ``wdata``, ``wstrb``
   * - ``s_axil_b*``
     - in/out
     - 2 (resp)
     - AXI4-Lite write response: ``bvalid``, ``bready``, ``bresp``
   * - ``s_axil_ar*``
     - in/out
     - 12 (addr), 3 (prot)
     - AXI4-Lite read address: ``arvalid``, ``arready``, ``araddr``, ``arprot``
   * - ``s_axil_r*``
     - in/out
     - 32 (data), 2 (resp)
     - AXI4-Lite read data: ``rvalid``, ``rready``, ``rdata``, ``rresp``
   * - ``m_axi_aw*``
     - out/in
     - 4 (id), 40 (addr), 8 (len), 3 (size), 2 (burst), 4 (cache), 3 (prot)
     - AXI4 write address: ``awvalid``, ``awready``, ``awid``, ``awaddr``,
       ``awlen``, ``awsize``, ``awburst``, ``awcache``, ``awprot``
   * - ``m_axi_w*``
     - out/in
     - 512 (data), 64 (strb)
     - AXI4 write data: ``wvalid``, ``wready``, ``wdata``, ``wstrb``, ``wlast``
   * - ``m_axi_b*``
     - in/out
     - 4 (id), 2 (resp)
     - AXI4 write response: ``bvalid``, ``bready``, ``bid``, ``bresp``
   * - ``m_axi_ar*``
     - out/in
     - 4 (id), 40 (addr), 8 (len), 3 (size), 2 (burst), 4 (cache), 3 (prot)
     - AXI4 read address: ``arvalid``, ``arready``, ``arid``, ``araddr``,
       ``arlen``, ``arsize``, ``arburst``, ``arcache``, ``arprot``
   * - ``m_axi_r*``
     - in/out
     - 4 (id), 512 (data), 2 (resp)
     - AXI4 read data: ``rvalid``, ``rready``, ``rid``, ``rdata``, ``rresp``,
       ``rlast``
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
   * - ``qreqn``
     - in
     - 1
     - Q-channel quiesce request, active low, asynchronous
   * - ``qacceptn``
     - out
     - 1
     - Q-channel accept, active low, driven from a flop
   * - ``qdeny``
     - out
     - 1
     - Q-channel deny, driven from a flop
   * - ``qactive``
     - out
     - 1
     - Q-channel activity, combinational (see Q-channel)
   * - ``test_en``
     - in
     - 1
     - Scan test enable, forces every clock gate open. Tie low in function

The AXI4 master has no lock, QoS, region or user signals. The AXI4-Lite
``awprot`` and ``arprot`` inputs are ignored.

Registers
---------

The register port decodes ``awaddr[11:2]`` and ``araddr[11:2]``, so bits 1:0
are ignored. Every access gets an OKAY response. An unmapped offset reads as
zero and ignores writes, and so does every bit not listed below. Writes honour
``wstrb`` per byte, so a byte whose strobe is low keeps its value, and a pulse
or clear bit acts only if its byte is strobed. All counters are 32 bits wide
and wrap.

.. list-table::
   :header-rows: 1
   :widths: 10 22 14 14 40

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - ``0x544D5811``
     - [31:8] block identifier ``0x544D58`` ("TMX"), [7:4] major and [3:0]
       minor release number (1.1)
   * - 0x004
     - ``CONFIG``
     - RO
     - by build
     - [7:0] ``LANES``, [23:8] ``SPM_KB``, [27:24] log2(``BLK``),
       [31:28] log2(``SLICES``)
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``, [1] ``ABORT`` (write 1, reads 0),
       [2] ``RESTART`` (write 1, reads 0)
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - [0] ``BUSY``, [1] ``HALTED``, [2] ``QUIESCED``, [3] ``PENDING``,
       [4] ``DRAINING``
   * - 0x010
     - ``RING_BASE_LO``
     - RW, shadowed
     - 0
     - [31:6] ring base address bits 31:6, [5:0] read 0
   * - 0x014
     - ``RING_BASE_HI``
     - RW, shadowed
     - 0
     - [7:0] ring base address bits 39:32
   * - 0x018
     - ``RING_SIZE``
     - RW, shadowed
     - 0
     - [15:0] descriptors in the ring, 0 stops fetching
   * - 0x01C
     - ``RING_HEAD``
     - RW
     - 0
     - [15:0] index of the oldest descriptor not yet retired
   * - 0x020
     - ``RING_TAIL``
     - RW
     - 0
     - [15:0] doorbell, index one past the last valid descriptor
   * - 0x024
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``DONE``, [1] ``ERROR``, [2] ``ABORT``
   * - 0x028
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [2:0], same bits as ``IRQ_STATUS``
   * - 0x02C
     - ``ERR_CODE``
     - RO
     - 0
     - [3:0] error code
   * - 0x030
     - ``ERR_INDEX``
     - RO
     - 0
     - [15:0] ring index of the failing descriptor
   * - 0x034
     - ``ERR_ADDR_LO``
     - RO
     - 0
     - [31:0] failing address bits 31:0
   * - 0x038
     - ``ERR_ADDR_HI``
     - RO
     - 0
     - [7:0] failing address bits 39:32
   * - 0x03C
     - ``IDLE_DELAY``
     - RW, shadowed
     - 256
     - [15:0] idle cycles before the SRAMs sleep
   * - 0x040
     - ``CNT_CTRL``
     - WO
     - 
     - [0] write 1 to clear every counter, reads 0
   * - 0x044
     - ``CNT_BUSY``
     - RO
     - 0
     - Cycles with ``STATUS.BUSY`` set
   * - 0x048
     - ``CNT_STALL_BANK``
     - RO
     - 0
     - Cycles in which a DMA scratchpad write waited for a compute read
   * - 0x04C
     - ``CNT_STALL_LOAD``
     - RO
     - 0
     - Cycles in which compute waited for a load
   * - 0x050
     - ``CNT_STALL_DRAIN``
     - RO
     - 0
     - Cycles in which a final step waited for a drain slot
   * - 0x054
     - ``CNT_STALL_STORE``
     - RO
     - 0
     - Cycles in which post-processed output waited for the write path
   * - 0x058
     - ``CNT_ZERO_SKIP``
     - RO
     - 0
     - Lane groups skipped as all-zero
   * - 0x05C
     - ``CNT_JOBS``
     - RO
     - 0
     - Descriptors retired

Control and status bits
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Bit
     - Meaning
   * - ``CTRL.ENABLE``
     - Descriptor fetch is allowed. Clearing it stops fetching, and jobs whose
       descriptors have already been fetched run to completion.
   * - ``CTRL.ABORT``
     - Starts an abort (see Errors and abort).
   * - ``CTRL.RESTART``
     - Clears ``HALTED`` if it is set and no drain is running. Fetching then
       resumes at ``RING_HEAD`` when ``ENABLE`` is set. In any other state the
       bit has no effect.
   * - ``STATUS.BUSY``
     - A descriptor has been fetched and not retired, or a fetch or a drain is
       in progress.
   * - ``STATUS.HALTED``
     - The ring stopped on an error, a rejected descriptor or an abort.
   * - ``STATUS.QUIESCED``
     - The Q-channel is in the stopped state.
   * - ``STATUS.PENDING``
     - ``RING_HEAD`` differs from ``RING_TAIL``.
   * - ``STATUS.DRAINING``
     - An error or abort drain is in progress.

Because the register port is closed for as long as the block is quiesced (see
Q-channel), a read never returns ``STATUS.QUIESCED`` set. The bit is there for
debug access through the testbench.

Shadowed registers
~~~~~~~~~~~~~~~~~~

``RING_BASE_LO``, ``RING_BASE_HI``, ``RING_SIZE`` and ``IDLE_DELAY`` are
shadowed. A write goes to the shadow copy, which is what a read returns. The
block copies every shadow into its active copy in each cycle in which no job
is in flight and no descriptor fetch is outstanding. A write made while jobs
run therefore takes effect at the first such cycle, which can fall between two
jobs of a busy ring. To change the ring at a known point, software clears
``ENABLE``, waits for ``BUSY`` to fall and then writes.

Descriptor ring
---------------

The ring is an array of ``RING_SIZE`` descriptors of 64 bytes at
``RING_BASE``, so descriptor ``i`` sits at ``RING_BASE + 64·i``. Software owns
the tail and hardware owns the head. Software writes descriptors at the tail
and then writes the new tail into ``RING_TAIL``, which is the doorbell. Indices
wrap at ``RING_SIZE``. Because a full ring cannot be told from an empty one,
software keeps at most ``RING_SIZE − 1`` descriptors outstanding, and it must
keep ``RING_TAIL`` below ``RING_SIZE``. A tail at or above ``RING_SIZE`` gives
unpredictable ring behaviour, although the register port still answers.

The block fetches from its own fetch pointer, which starts at the head. It
fetches while all of these hold: ``ENABLE`` is set, the ring is not halted,
no quiesce is in progress, ``RING_SIZE`` is not zero, the fetch pointer
differs from the tail, and fewer than four jobs are in flight. A descriptor is
read as one 64-byte beat.

Jobs retire in ring order once every store of the job has its write response.
On retirement ``RING_HEAD`` advances by one, ``CNT_JOBS`` increments and, if
the descriptor's ``irq`` flag is set, ``IRQ_STATUS.DONE`` is set. Software can
reuse a slot once the head has moved past it.

``RING_HEAD`` accepts a write only while no job is in flight and the ring is
either halted or disabled (``ENABLE`` clear). The write also moves the fetch
pointer. In any other state the write is ignored and still gets an OKAY
response. Software uses it to skip a rejected descriptor or to drop pending
ones.

Descriptors
-----------

A descriptor is sixteen little-endian 32-bit words. Word 0 has the same layout
for every job type. Reserved bits are ignored and should be written as zero.

.. list-table:: Word 0 (control)
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - [3:0]
     - ``opcode``
     - 0 GEMM, 1 CONV, 2 ATTN_QK, 3 ATTN_PV, 4 FENCE, 5 SEM_WAIT,
       6 SEM_SIGNAL, others reserved
   * - [11:8]
     - ``fmt_a``
     - Format of A: 0 INT8, 1 E4M3, 2 E5M2, 3 FP4 (E2M1), 4 MXE4M3, 5 MXE5M2,
       6 MXFP4, 7 FP16, 8 BF16
   * - [15:12]
     - ``fmt_b``
     - Format of B, same codes
   * - [19:16]
     - ``fmt_d``
     - Output format: 0 INT32, 1 INT8, 2 FP32, 3 FP16, 4 BF16, 5 E4M3,
       6 E5M2, 7 MXE4M3, 8 MXE5M2, 9 MXFP4
   * - [21:20]
     - ``acc``
     - Accumulation: 0 INT32, 1 FP32, 2 FP16
   * - [23:22]
     - ``init``
     - Accumulator start value: 0 zero, 1 per-column bias, 2 prior C
   * - [26:24]
     - ``act``
     - Activation: 0 none, 1 ReLU, 2 clamp, 3 leaky ReLU
   * - [27]
     - ``irq``
     - Set ``IRQ_STATUS.DONE`` when this job retires
   * - [28]
     - ``fence``
     - Issue no load of this job until every earlier job has retired
   * - [29]
     - ``b_kn``
     - GEMM only: B is stored K×N row-major instead of as Bᵀ
   * - [30]
     - ``sparse``
     - GEMM and CONV only: B is 2:4 sparse and held as a value tensor at
       ``B`` and an index tensor at ``SB`` (see 2:4 sparse B)

GEMM
~~~~

.. list-table:: GEMM descriptor
   :header-rows: 1
   :widths: 8 12 20 60

   * - Word
     - Bits
     - Field
     - Meaning
   * - 1
     - [15:0], [31:16]
     - ``M``, ``N``
     - Rows of A and D, columns of B and D
   * - 2
     - [23:0], [31:24]
     - ``K``, ``batch``
     - Reduction length. ``batch`` is ignored by GEMM
   * - 3 to 6
     - [31:0]
     - ``a_lo``, ``b_lo``, ``d_lo``, ``p_lo``
     - Address bits 31:0 of A, B, D and the parameter records
   * - 7
     - [7:0], [15:8], [23:16], [31:24]
     - address high bytes
     - Bits 39:32 of A, B, D and P
   * - 8
     - [31:0]
     - ``a_stride``
     - Bytes between rows of A
   * - 9
     - [31:0]
     - ``b_stride``
     - Bytes between rows of Bᵀ (columns of B)
   * - 10
     - [31:0]
     - ``d_stride``
     - Bytes between rows of D
   * - 11
     - [31:0]
     - ``b_blk_stride``
     - Bytes between block columns of Bᵀ
   * - 12
     - [31:0]
     - ``b_chunk_stride``
     - Bytes between K chunks of one row of Bᵀ
   * - 13
     - [31:0]
     - ``c_lo``
     - Address bits 31:0 of the prior C
   * - 14
     - [31:0]
     - ``c_stride``
     - Bytes between rows of C
   * - 15
     - [7:0], [15:8], [23:16]
     - ``c_hi``, ``clamp_lo``, ``clamp_hi``
     - Bits 39:32 of C, and the signed 8-bit clamp bounds for INT8 output

The job computes, for ``m < M`` and ``n < N``::

    D[m][n] = post_n( init[n] + sum over k < K of A[m][k]·B[k][n] )

where ``init[n]`` is zero, the bias of column ``n``, or ``C[m][n]``, and
``post_n`` applies the output scale, the activation and the conversion to
``fmt_d`` with the parameters of column ``n``. The order of the sum and the
rounding of every step are fixed by the numerical specification. For INT8
operands with INT32 accumulation the result is exact modulo 2^32, and for
``fmt_d`` INT32 the stored value is the accumulator unchanged, with no
activation.

CONV (implicit-GEMM convolution)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A convolution is a GEMM whose A rows are built from the input tensor by the
im2col walk of the DMA, without an im2col copy in memory. The input tensor X
is NHWC, the output D is NHWC and the weights are packed as for a GEMM B.

.. list-table:: CONV descriptor
   :header-rows: 1
   :widths: 8 12 20 60

   * - Word
     - Bits
     - Field
     - Meaning
   * - 1
     - [15:0], [31:16]
     - ``OH``, ``OW``
     - Output height and width
   * - 2
     - [15:0], [31:16]
     - ``IH``, ``IW``
     - Input height and width
   * - 3 to 7
     - 
     - addresses
     - As GEMM, with A the input tensor and B the packed weights
   * - 8
     - [31:0]
     - ``a_row_stride``
     - Bytes between input rows. Images are ``IH·a_row_stride`` apart and
       pixels ``C_in·esize`` apart
   * - 9 to 12
     - [31:0]
     - ``b_stride``, ``d_stride``, ``b_blk_stride``, ``b_chunk_stride``
     - As GEMM, with D rows being output pixels
   * - 13
     - [15:0], [31:16]
     - ``C_in``, ``C_out``
     - Input channels, output channels (the GEMM N)
   * - 14
     - [3:0], [7:4]
     - ``R``, ``S``
     - Kernel height and width, 1 to 15
   * - 14
     - [11:8], [15:12]
     - ``stride_y``, ``stride_x``
     - Convolution strides, 1 to 15
   * - 14
     - [19:16], [23:20]
     - ``dil_y``, ``dil_x``
     - Dilations, 1 to 15
   * - 14
     - [27:24], [31:28]
     - ``pad_top``, ``pad_left``
     - Zero padding before the first row and column, 0 to 15
   * - 15
     - [7:0], [15:8], [23:16]
     - ``batch``, ``clamp_lo``, ``clamp_hi``
     - Images (1 to 255), INT8 clamp bounds

Every kernel tap starts on a 32-element boundary of K, so that an MX block
never holds channels of two taps. With ``Cp = 32·ceil(C_in / 32)``, tap
``t = r·S + s`` owns K indices ``t·Cp`` to ``t·Cp + Cp − 1`` and ``K = R·S·Cp``.
Row ``m = (b·OH + oy)·OW + ox`` of the GEMM is output pixel ``(b, oy, ox)``,
and its element ``k = t·Cp + c`` is::

    iy = oy·stride_y + r·dil_y − pad_top
    ix = ox·stride_x + s·dil_x − pad_left
    A[m][k] = X[b][iy][ix][c]  if 0 ≤ iy < IH, 0 ≤ ix < IW and c < C_in, else 0

Padding and the channel tail are inserted as zeros by the DMA, which reads no
memory for them. The A scales of a padded pixel are inserted as zero bytes
(E8M0 0x00) in the same way, which cannot change a result because the data
they scale is zero. The packed weights hold the same K order with zeros stored in
the channel tail of each tap, and MX weight scales are packed the same way.
The rule applies to every operand format, so one K order serves all of them.
For example a 3×3 kernel over 40 channels has ``Cp = 64`` and ``K = 576``, and
channels 40 to 63 of every tap are zero.

A CONV descriptor is rejected with ``ERR_SHAPE`` when any of ``OH``, ``OW``,
``IH``, ``IW``, ``C_in``, ``C_out``, ``R``, ``S``, a stride, a dilation or
``batch`` is zero, when ``d_stride < C_out·esize``, or when the GEMM row count
``batch·OH·OW`` exceeds 2^24 − 1. With FP4 or MXFP4 operands ``C_in`` must
also be even, because every pixel of X has to start on a whole byte, and an
odd ``C_in`` is rejected with ``ERR_SHAPE`` as well. The prior C start value
does not exist for convolutions, and ``init`` of prior C is rejected with
``ERR_FORMAT``. ``b_kn`` is ignored.

ATTN_QK and ATTN_PV (batched attention products)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two attention opcodes run ``batch`` independent products with the same
shape. ATTN_QK computes ``S = Q·Kᵀ``, with Q as A and the key matrix stored
row-major (one row per key, K-contiguous) as Bᵀ. ATTN_PV computes ``O = P·V``,
with P as A and the value matrix V stored row-major as B (K×N), which the DMA
transposes on load. The ``b_kn`` bit is ignored by both.

.. list-table:: ATTN descriptor
   :header-rows: 1
   :widths: 8 12 20 60

   * - Word
     - Bits
     - Field
     - Meaning
   * - 1
     - [15:0], [31:16]
     - ``M``, ``N``
     - Rows of A and D, columns of D
   * - 2
     - [23:0], [31:24]
     - ``K``, ``batch``
     - Reduction length, products in the batch (1 to 255)
   * - 3 to 7
     - 
     - addresses
     - As GEMM
   * - 8 to 10
     - [31:0]
     - ``a_stride``, ``b_stride``, ``d_stride``
     - Bytes between rows of A, of B as stored, and of D
   * - 11 to 13
     - [31:0]
     - ``a_batch_stride``, ``b_batch_stride``, ``d_batch_stride``
     - Bytes between the matrices of consecutive batch entries
   * - 14
     - 
     - reserved
     - 
   * - 15
     - [15:8], [23:16]
     - ``clamp_lo``, ``clamp_hi``
     - INT8 clamp bounds

Blocks are computed in (batch, block row, block column) order. Batch entry
``i`` reads A at ``A + i·a_batch_stride``, B at ``B + i·b_batch_stride`` and
writes D at ``D + i·d_batch_stride``, and its MX scales sit
``sa_batch_stride``, ``sb_batch_stride`` and ``sd_batch_stride`` (extension
record words 12 to 14) after those of entry ``i − 1``. Within one entry the
key matrix of ATTN_QK is a plain Bᵀ array, element ``(n, k)`` at
``B + n·b_stride + kb(k)``, and the value matrix of ATTN_PV has element
``(k, n)`` at ``B + k·b_stride + n·esize``. The scales follow the formulas of
Memory layouts. The prior C start value and sparse B are not available to
attention jobs, and ``init`` of prior C or ``sparse`` set is rejected with
``ERR_FORMAT``. A zero ``M``, ``N``,
``K`` or ``batch``, or ``d_stride < N·esize``, is rejected with
``ERR_SHAPE``.

FENCE, SEM_WAIT and SEM_SIGNAL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These jobs use word 0, word 1 (``value``), word 2 (``mask``, SEM_WAIT only),
word 3 (semaphore address bits 31:0) and word 7 bits [7:0] (address bits
39:32). A semaphore address that is not 4-byte aligned is rejected with
``ERR_SHAPE``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Opcode
     - Behaviour
   * - FENCE
     - No memory traffic. No later job issues a load or a semaphore read
       until every earlier job has retired. The fence retires once every
       earlier job has retired.
   * - SEM_WAIT
     - Reads the 32-bit word at the semaphore address until
       ``(word & mask) == (value & mask)``, with at least 64 cycles from the
       read data of one poll to the address of the next. No later job issues
       a load until the condition holds. The wait does not hold back earlier
       jobs and has no time limit, so an abort is the way out of a wait that
       never ends.
   * - SEM_SIGNAL
     - Waits until every earlier job has retired, then writes ``value`` to the
       semaphore address with one single-beat burst that strobes exactly its
       four bytes. It retires on the write response. Later jobs are not held
       back unless they carry their own fence, and descriptor fetch goes on
       behind waiting SEM_SIGNALs up to the limit of four jobs in flight.

The ``fence`` bit of word 0 has the same effect as a FENCE job placed just
before the job that carries it.

A SEM_SIGNAL write is a job's store like any other. A write error response
fails the SEM_SIGNAL with ``ERR_WR_SLVERR`` or ``ERR_WR_DECERR``, with the
semaphore's own word address in ``ERR_ADDR``, and the ring halts at it. During a drain (see Errors and
abort) a SEM_SIGNAL behaves as follows.

* A SEM_SIGNAL older than the failing job of an error drain is not stopped. It
  still waits for the jobs before it, writes its word and retires.
* A stopped SEM_SIGNAL that is still waiting for earlier jobs never writes its
  word.
* A stopped SEM_SIGNAL whose write has already been issued leaves the word
  either written or untouched. The job does not retire, so a restart writes
  the same value again.

A SEM_WAIT that is polling is a job in flight, so ``BUSY`` stays set and every
Q-channel request is denied until the condition holds and the job retires.
An abort while a SEM_WAIT polls issues no further poll. A poll already sent
completes, its word is ignored, and the SEM_WAIT is stopped without retiring,
so the ring halts with ``RING_HEAD`` at it or at an older job. An error drain
of an older job stops a polling SEM_WAIT in the same way.

Extension record
~~~~~~~~~~~~~~~~

The GEMM words are all taken, so the fields that only floating-point and MX
jobs need live in a 64-byte extension record placed just below the parameter
records, at ``P − 64``. It is read once per job whenever an operand or the
output is an MX format, ``fmt_d`` is a floating-point format, ``act`` is
leaky ReLU, or B is sparse, in which case the B scale fields give the index
tensor.

.. list-table:: Extension record
   :header-rows: 1
   :widths: 8 12 22 58

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0 to 2
     - [31:0]
     - ``sa_lo``, ``sb_lo``, ``sd_lo``
     - Address bits 31:0 of the A, B and D scale tensors
   * - 3
     - [7:0], [15:8], [23:16]
     - scale high bytes
     - Bits 39:32 of the A, B and D scale tensors
   * - 4
     - [31:0]
     - ``sa_stride``
     - Bytes between scale rows of A
   * - 5 to 7
     - [31:0]
     - ``sb_stride``, ``sb_blk_stride``, ``sb_chunk_stride``
     - B scale strides, used like the B strides. For B stored K×N only
       ``sb_stride`` is used, as the bytes between scale rows
   * - 8
     - [31:0]
     - ``sd_stride``
     - Bytes between scale rows of D
   * - 9, 10
     - [31:0]
     - ``clamp_lo_f``, ``clamp_hi_f``
     - FP32 clamp bounds for floating-point output
   * - 11
     - [31:0]
     - ``leaky_slope``
     - FP32 slope of leaky ReLU for negative values
   * - 12 to 14
     - [31:0]
     - ``sa_batch_stride``, ``sb_batch_stride``, ``sd_batch_stride``
     - Attention only, bytes between the scale tensors of batch entries

What this release executes
~~~~~~~~~~~~~~~~~~~~~~~~~~

This release executes GEMM, with B stored either way (``b_kn`` clear or
set), in every combination of the table below with zero, bias or prior C
start values and every activation. CONV, ATTN_QK and ATTN_PV run in the same
combinations with zero or bias start values, and FENCE, SEM_WAIT and
SEM_SIGNAL run as described above. GEMM with ``b_kn`` clear and CONV also
run with a 2:4 sparse B (``sparse`` set) in INT8 × INT8 and in the four
pairs of E4M3 and E5M2, with every accumulation, start value, activation and
output that the dense pair allows. A SEM_WAIT poll is a single-beat read on the
descriptor stream (AXI ID 0) of the 64-byte beat that holds the word, and a
read error on a poll fails the job like one on a descriptor. With its fence
bit set, the first poll waits until every earlier job has retired. Every
other descriptor is rejected before any of its memory traffic, with the first
matching code of this list:

#. ``ERR_OPCODE``: the reserved opcodes 7 to 15.
#. ``ERR_SHAPE`` for SEM_WAIT and SEM_SIGNAL: a semaphore address that is
   not 4-byte aligned. The format fields of word 0 are not checked for
   FENCE, SEM_WAIT and SEM_SIGNAL.
#. ``ERR_FORMAT``: ``fmt_a`` or ``fmt_b`` above 8, ``fmt_d`` above 9,
   ``acc`` of 3, ``init`` of 3, ``act`` above 3; an operand pair that is not
   in the table; an INT8 pair with an accumulation other than INT32; any
   other pair with an accumulation other than FP32 or FP16 or with INT32 or
   INT8 output; leaky ReLU with INT32 or INT8 output; prior C with a job other
   than GEMM; ``sparse`` with ATTN_QK or ATTN_PV, with ``b_kn`` set on a
   GEMM, or with operands other than INT8 × INT8 and the pairs of E4M3 and
   E5M2. A CONV ignores ``b_kn``, and FENCE, SEM_WAIT and SEM_SIGNAL ignore
   ``sparse``.
#. ``ERR_SHAPE``: a zero dimension (``M``, ``N`` or ``K``, for attention also
   ``batch``, for CONV the fields listed in its section), ``d_stride`` below
   the row length, which is ``N·esize`` (``C_out·esize`` for CONV) and
   ``ceil(N/2)`` bytes for MXFP4 output, an odd ``C_in`` with FP4 or MXFP4
   operands, and a CONV row count ``batch·OH·OW`` above 2^24 − 1.

The extension record is read only after the descriptor has passed these
checks, and only when an operand or the output is an MX format, ``fmt_d`` is
a floating-point format, ``act`` is leaky ReLU or ``sparse`` is set. ``P − 64`` is taken modulo
2^40 and needs no alignment. The record is read on AXI ID 0 with one
single-beat read of each 64-byte beat it touches. When it spans two beats,
the second read is issued in the cycle after the first read's address
handshake, or once a read slot is free, without waiting for the first read's
data, so a record that spans two beats adds no read latency to the fetch. The
record is read right after its descriptor (after the products of its
geometry for a convolution), so neither a fence nor a SEM_WAIT holds it back.
A GEMM or attention job issues its parameter read and the A and B reads of
its first chunk while its record is being read. A convolution reads its
record first. A read error on the record fails the job like one on its
descriptor, with the address of the failing beat, and no write of the job has
been issued by then. An error on the first of two beats is reported
with that beat's address even when the second beat returns without error.

The accepted combinations are these.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Operands (A × B)
     - Accumulation
     - Output
   * - INT8 × INT8
     - INT32
     - INT32, INT8, or any floating-point or MX format after the FP32 scale
   * - E4M3 or E5M2 × E4M3 or E5M2
     - FP32 or FP16
     - FP32, FP16, BF16, E4M3, E5M2, MXE4M3, MXE5M2, MXFP4
   * - MXE4M3 or MXE5M2 × MXE4M3 or MXE5M2
     - FP32 or FP16
     - as above
   * - FP4 × FP4, MXFP4 × MXFP4
     - FP32 or FP16
     - as above
   * - FP16 × FP16, BF16 × BF16
     - FP32 or FP16
     - as above

Leaky ReLU is defined for floating-point output only, and the prior C start
value is defined for GEMM only.

Memory layouts
--------------

Operand elements are 1 byte for INT8 and the FP8 formats, 2 bytes
(little-endian) for FP16 and BF16, and half a byte for FP4, where element
``k`` of a row sits in byte ``k div 2`` at bits [3:0] for even ``k`` and
[7:4] for odd ``k``. The byte offset of element ``k`` along its row is written
``kb(k)`` below. ``esize`` is the size of one element of the tensor in
question. Addresses and strides have no alignment requirement except where
stated.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Tensor
     - Element address
   * - A
     - ``A + m·a_stride + kb(k)``
   * - Bᵀ (default)
     - ``B + (n mod BLK)·b_stride + (n div BLK)·b_blk_stride +
       (kb(k) div CHUNK_BYTES)·b_chunk_stride + (kb(k) mod CHUNK_BYTES)``
   * - B, ``b_kn`` set
     - ``B + k·b_stride + n·esize`` (FP4 packs two per byte along N, even
       ``n`` in bits [3:0])
   * - D
     - ``D + m·d_stride + n·esize`` (MXFP4 packs two per byte like FP4)
   * - C
     - ``C + m·c_stride + n·csize``, with ``csize`` 4 for INT32 and FP32
       accumulation and 2 for FP16
   * - Parameters
     - record ``n`` at ``P + 16·n``

The Bᵀ formula covers both plain and packed weights. A plain N×K array with
``rowbytes`` bytes per row uses ``b_stride = rowbytes``,
``b_blk_stride = BLK·rowbytes`` and ``b_chunk_stride = CHUNK_BYTES``. Packed
weights place each chunk tile (``BLK`` rows of ``CHUNK_BYTES``) in one
contiguous piece, which lets the DMA read it in long bursts. For example an
INT8 B with K = 1024 and N = 256 on the shipped build packs with
``b_stride = 256``, ``b_chunk_stride = 32768`` and ``b_blk_stride = 131072``.

MX scales are single E8M0 bytes, one per 32 consecutive elements along K for
A and B and along N for D.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Scales
     - Address of the scale of element (row, k) or (m, n)
   * - A
     - ``SA + m·sa_stride + (k div 32)``
   * - Bᵀ
     - ``SB + (n mod BLK)·sb_stride + (n div BLK)·sb_blk_stride +
       (k div CE)·sb_chunk_stride + ((k mod CE) div 32)``, with ``CE`` the
       elements per chunk
   * - B stored K×N
     - ``SB + (k div 32)·sb_stride + n``
   * - D
     - ``SD + m·sd_stride + (n div 32)``

For attention jobs the batch strides are added to every address. B stored
K×N (``b_kn`` and the value matrix of ATTN_PV) keeps its scales blocked along
K, one row of ``N`` bytes per 32 elements of K, so ``sb_blk_stride`` and
``sb_chunk_stride`` are not used. For example an MXFP4 V with ``K`` = 100
and ``N`` = 40 has four scale rows of 40 bytes, ``sb_stride`` apart, and the
last row scales K elements 96 to 99 only. The key scales of ATTN_QK follow
the Bᵀ formula with the strides of the extension record. For convolutions the A scale of channel
block ``cb`` of input pixel ``(b, iy, ix)`` sits at
``SA + (b·IH + iy)·sa_stride + ix·(Cp / 32) + cb``, and the DMA fetches it with
the same im2col walk as the data.

2:4 sparse B
~~~~~~~~~~~~

With ``sparse`` set, every group of four consecutive K positions of a B
column (positions ``4q`` to ``4q+3``) holds at most two nonzero values, and
memory holds only two kept values per group with their positions. Groups are
counted from ``k = 0`` of the job's K (for CONV, the tap-major K of the packed
weights), and the last group of a column, which is partial when K is not a
multiple of four, also stores two values. A column therefore has
``2·ceil(K/4)`` value bytes and ``ceil(K/8)`` index bytes.

Kept value ``j`` of a column belongs to group ``q = j div 2``. Index byte
``i`` covers groups ``2i`` (bits [3:0]) and ``2i+1`` (bits [7:4]), and in the
nibble of group ``q`` bits [1:0] give the position within the group of value
``2q`` and bits [3:2] that of value ``2q+1``. The sparse product is

.. code-block:: none

    C[m][n] = sum over q of  A[m][4q + p0]·V[n][2q] + A[m][4q + p1]·V[n][2q+1]

with ``p0`` and ``p1`` the two positions of group ``q``. An index pair is used
as given: equal positions select the same A element twice, and no error is
raised. A group with fewer than two nonzero values stores zeros in the spare
places, with any position. A position at or past K selects a zero of A. A
position that no index selects takes no part in the result, so an infinity or
a NaN of A there does not reach it (see the numerical specification in the
README).

Both tensors use the Bᵀ address form of dense weights with the chunk tile
halved for values and cut to one eighth for indices. The value tensor starts
at ``B`` and uses ``b_stride``, ``b_blk_stride`` and ``b_chunk_stride``. The
index tensor starts at ``SB`` (extension record words 1 and 3) and uses
``sb_stride``, ``sb_blk_stride`` and ``sb_chunk_stride`` (words 5 to 7),
which a sparse job uses for its indices because it has no MX scales.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Tensor
     - Address of value ``j`` or index byte ``i`` of column ``n``
   * - Values
     - ``B + (n mod BLK)·b_stride + (n div BLK)·b_blk_stride +
       (j div VC)·b_chunk_stride + (j mod VC)``, with ``VC = CHUNK_BYTES/2``
   * - Indices
     - ``SB + (n mod BLK)·sb_stride + (n div BLK)·sb_blk_stride +
       (i div IC)·sb_chunk_stride + (i mod IC)``, with ``IC = CHUNK_BYTES/8``

A chunk of a sparse job covers the same dense K as a dense chunk
(``CHUNK_BYTES`` positions), so its value tile is ``VC`` bytes and its index
tile ``IC`` bytes per column. Packed sparse weights place each tile in one
contiguous piece. For example an INT8 or FP8 B with K = 1024 and N = 256 on
the shipped build (``CHUNK_BYTES`` = 256) packs its values with
``b_stride = 128``, ``b_chunk_stride = 16384`` and ``b_blk_stride = 65536``,
and its indices with ``sb_stride = 32``, ``sb_chunk_stride = 4096`` and
``sb_blk_stride = 16384``. A column whose first group keeps positions 1 and 3
with values 5 and −2, and whose second group keeps only position 0 with
value 7, starts with the value bytes ``05 FE 07 00`` and the index byte
``0x0D``. Its low nibble holds position 1 in bits [1:0] and position 3 in
bits [3:2], and its high nibble holds position 0 for the value 7 and
position 0 for the spare zero.

Sparse B is defined for GEMM with ``b_kn`` clear and for CONV, with INT8 × INT8
or a pair of E4M3 and E5M2 operands, and with every accumulation, start
value, activation and output format that the dense pair allows. Any other
compute job with ``sparse`` set is rejected with ``ERR_FORMAT`` (see What
this release executes). The extension record is read for every sparse job.

Per-column parameters
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Bytes
     - Field
     - Meaning
   * - 0 to 3
     - ``bias``
     - Start value when ``init`` is bias, INT32 for INT32 accumulation and
       FP32 otherwise
   * - 4 to 7
     - ``scale``
     - FP32 output scale for floating-point output
   * - 8 to 11
     - ``mult``
     - Signed requantization multiplier for INT8 output
   * - 12 to 15
     - ``shift``
     - [5:0] requantization right shift, bits 31:6 ignored

The records of columns ``0`` to ``N − 1`` are read only when ``init`` is bias
or ``fmt_d`` is not INT32. The numerical specification gives the use of each
field.

What a job writes
~~~~~~~~~~~~~~~~~

A job that completes writes every byte of its D elements exactly once and no
other byte. Bytes between rows (when ``d_stride`` exceeds the row length) are
not written. The last byte of an odd-length MXFP4 row is written whole, with
its high nibble zero, because byte strobes cannot leave half a byte alone. MX
output also writes its scale bytes exactly once.

In the same way an FP4 operand row of odd length K ends in a byte whose high
nibble is no element. That nibble is ignored, so it may hold anything.

There is no ordering between the loads of one job and the stores of an
earlier one unless a fence orders them. A job that reads what an earlier job
writes must therefore carry the ``fence`` bit. Two jobs whose outputs overlap
leave the later job's values, because stores go out in job order on one AXI
ID. D must not overlap A, B, C, the parameters or the scales of its own job,
and if it does the result is undefined.

AXI4 master
-----------

Every burst is INCR (``axburst = 1``) of full 64-byte beats
(``axsize = 6``), starts on a 64-byte aligned address, has at most 16 beats
and never crosses a 4 KB boundary. ``axcache`` is ``0b0011`` (normal,
non-cacheable, bufferable) and ``axprot`` is ``0b000``.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - ID
     - Channel
     - Stream
   * - 0
     - read
     - Descriptors, extension records and semaphore polls, in single-beat
       bursts
   * - 1
     - read
     - A (or the input tensor of a convolution)
   * - 2
     - read
     - B, and the MX scales of a B stored K×N
   * - 3
     - read
     - Other MX scales and 2:4 index tiles
   * - 4
     - read
     - Parameters and prior C
   * - 8
     - write
     - Output D and its MX scales
   * - 9
     - write
     - SEM_SIGNAL

At most 16 read bursts are outstanding over all IDs, and one of them is kept
for ID 0. At most 4 write bursts are outstanding, counted from the write
address handshake to the write response. Read data of different IDs may be
interleaved by the interconnect, and each ID returns in order as AXI
requires. ``EXOKAY`` is treated as OKAY. The first write beat of a burst is
presented only after its address handshake.

A read is issued only when its destination has room, so the block does not
hold ``rready`` low waiting for compute. ``rready`` can drop for a single
cycle when a scratchpad bank is busy. ``bready`` is held high outside reset.

Reads may touch bytes that are not operand bytes: the rest of every 64-byte
beat that holds an operand byte, and the gap between two rows of one transfer
that are at most 64 bytes apart (the DMA reads such rows as one covering
span). Memory there must be readable. Zero padding, K tails and channel tails
are never read.

Write strobes are set exactly for the bytes the job writes. A beat whose
strobes are all low is sent only during an error or abort drain.

Errors and abort
----------------

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Code
     - Name
     - Cause
   * - 0
     - ``ERR_NONE``
     - No error since reset
   * - 1
     - ``ERR_OPCODE``
     - Descriptor with an unsupported opcode
   * - 2
     - ``ERR_FORMAT``
     - Unsupported format, accumulation, start value, activation, layout or
       sparse B
   * - 3
     - ``ERR_SHAPE``
     - Zero dimension, short ``d_stride``, zero or unusable convolution
       geometry, or misaligned semaphore address
   * - 4
     - ``ERR_RD_SLVERR``
     - SLVERR on a read response
   * - 5
     - ``ERR_RD_DECERR``
     - DECERR on a read response
   * - 6
     - ``ERR_WR_SLVERR``
     - SLVERR on a write response
   * - 7
     - ``ERR_WR_DECERR``
     - DECERR on a write response
   * - 8
     - ``ERR_ABORT``
     - Abort requested through ``CTRL.ABORT``

An error response on any beat fails the job that owns the burst, and a
descriptor read error fails the job of that descriptor. The block then drains.
Jobs older than the failing one finish their stores and retire normally,
setting ``DONE`` if they ask for it. The failing job and every later job are
stopped. For them the DMA issues no new address, sends the remaining beats of
write bursts whose address was already accepted with every strobe low, and
waits for every outstanding read and write response. The block then resets
its internal job state, sets ``ERR_CODE``, ``ERR_INDEX`` and ``ERR_ADDR``,
sets ``HALTED`` with ``RING_HEAD`` at the failing job, and sets
``IRQ_STATUS.ERROR``. ``DRAINING`` is set from the error until then.

A rejected descriptor needs no drain of its own. Earlier jobs retire, and the
ring then halts at it with ``ERR_ADDR`` holding the descriptor address. No descriptor after it issues any memory traffic other than its own
descriptor read.

Writing 1 to ``CTRL.ABORT`` drains every job in flight in the same way. When
the drain ends the ring is halted, ``ERR_CODE`` is ``ERR_ABORT``,
``ERR_INDEX`` is ``RING_HEAD`` (the oldest descriptor not retired),
``ERR_ADDR`` is that descriptor's address and ``IRQ_STATUS.ABORT`` is set. An
abort while nothing is in flight does the same at once. An abort that arrives
during an error drain widens the drain to every job, and the drain then ends
as an abort.

After a drain, memory is left as follows:

* Jobs older than the failing one are complete.
* Every byte of the D region (and MX scales) of a stopped job holds either its
  old value or the value the job would have stored. A stopped SEM_SIGNAL
  word is either written or untouched.
* No byte outside the D regions and semaphore words of the jobs in flight is
  written.

``ERR_ADDR`` holds the address of the burst that received the error response
(``awaddr`` or ``araddr``), the semaphore word address for a SEM_SIGNAL
write, or the descriptor address for a rejected descriptor or an abort. If several jobs fail, the syndrome names the oldest
failing job, and for one job it names the first error received. ``ERR_CODE``
and the other syndrome registers keep their value until the next error or
abort, and ``RESTART`` does not clear them.

To recover, software reads the syndrome, fixes or skips the descriptor (by
writing ``RING_HEAD``, which is allowed while halted) and writes
``CTRL.RESTART``. A restart re-fetches from ``RING_HEAD``, so the stopped jobs
run again from the start.

Interrupt
---------

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero. A status bit is
set by its event and cleared by writing 1 to it. ``DONE`` collects every
retirement of a descriptor with the ``irq`` flag, so several retirements can
share one interrupt. Software that needs to know which jobs finished reads
``RING_HEAD``.

SRAM sleep
----------

The SRAMs sleep once the block has been idle for ``IDLE_DELAY`` cycles. The
block is idle while no job is in flight, no descriptor can be fetched and no
AXI4 transaction is outstanding. Register accesses touch no SRAM, so a driver
that polls ``STATUS`` or the counters leaves them asleep. A ring that
cannot fetch because ``ENABLE`` is clear, the ring is halted or the fetch
pointer equals the tail counts as idle, so descriptors left on a halted or
disabled ring do not keep the SRAMs awake. The SRAMs wake one cycle after a
fetch becomes possible (a doorbell, ``ENABLE`` set or ``CTRL.RESTART``), well
before the first access. Sleep never changes a result. Quiesce has its own
rule below, under which pending descriptors deny the request.

Q-channel
---------

The block follows the AMBA Q-channel handshake and leaves reset in the run
state (``qacceptn`` high, ``qdeny`` low).

When the synchronized ``qreqn`` falls, the block denies the request
(``qdeny`` high) if ``BUSY`` or ``PENDING`` is set or any AXI-Lite valid is
high in that cycle, and holds ``qdeny`` high until ``qreqn`` rises again.
Otherwise it stops fetching, lets the AXI-Lite transaction in progress finish,
holds every AXI-Lite ready low, waits until no AXI4 transaction is
outstanding, puts the SRAMs to sleep and drives ``qacceptn`` low. It is now
quiesced. When ``qreqn`` rises the block wakes the SRAMs, reopens the register
port and drives ``qacceptn`` high.

``qactive`` is ``BUSY | PENDING | s_axil_awvalid | s_axil_wvalid |
s_axil_arvalid``. It is combinational from the valids, so a register access
that arrives while the block is quiesced, or while it is on its way to
quiescence, raises ``qactive`` and asks the power controller to wake the
block. The access waits with its ready low and completes after the exit, so it
is never lost. The power controller must synchronize ``qactive`` because it is
not glitch-free.

A pending ring (``PENDING`` set with ``ENABLE`` clear or the ring halted)
keeps denying quiesce requests. Software that wants the block quiesced with
work left in the ring moves ``RING_HEAD`` to ``RING_TAIL`` first.

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk`` and must be held low for at
least one edge. Reset returns every register to its reset value, clears every
job, counter and interrupt, and leaves the contents of the scratchpad and
accumulator undefined. While ``rst_n`` is low no port accepts or starts a
transfer: every AXI ready and valid output of both ports is low, ``irq`` is
low, ``qacceptn`` is high and ``qdeny`` is low. ``qactive`` still reflects the
AXI-Lite valids. The register port may accept an access in the first cycle
after ``rst_n`` rises.

The block has one clock and one reset, so a reset always covers all of it.
Bursts that were in flight on the AXI4 master when ``rst_n`` fell are
forgotten by the block. The SoC must therefore reset the fabric side of both
AXI ports together with ``rst_n``, or isolate them until ``rst_n`` rises,
with a bridge that finishes every cut write burst and drops late responses,
because a late response would otherwise be taken for a new one. The testbench
resets its memory model and drops every outstanding burst with ``rst_n``. The
power controller must hold ``qreqn`` high while ``rst_n`` is low.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Case
     - Outcome
   * - Job retires in the same cycle as an abort request
     - The job retires normally (head, ``CNT_JOBS``, ``DONE``), and the abort
       drains the rest. A job whose older jobs have all retired retires in
       the third cycle after the write response to its last store (the first
       cycle after it for a SEM_SIGNAL), and an abort accepted in that cycle
       or later leaves it retired.
   * - Doorbell in the same cycle as a retirement
     - No conflict. Software writes ``RING_TAIL`` and hardware moves
       ``RING_HEAD``.
   * - ``RING_HEAD`` written while jobs are in flight or the ring runs
     - The write is ignored.
   * - Shadowed register written while a job runs
     - The running job keeps the old value. The new value takes effect at the
       next cycle with no job in flight and no fetch outstanding.
   * - ``IRQ_STATUS`` bit cleared in the same cycle as its event
     - The bit stays set.
   * - Counter cleared in the same cycle as it would count
     - The counter reads zero afterwards, and that cycle's count is lost.
   * - ``ABORT`` and ``RESTART`` in one write
     - The abort is performed and the restart is ignored.
   * - ``ABORT`` while a drain is in progress
     - An abort drain ignores it. An error drain widens to every job and ends
       as an abort.
   * - ``RESTART`` while not halted or during a drain
     - Ignored.
   * - Quiesce request in the same cycle as a doorbell or any AXI-Lite valid
     - The request is denied.
   * - AXI-Lite access after the block decided to accept a quiesce request
     - The access waits with its ready low and completes after the exit.
   * - AXI-Lite read and write to the same register accepted in one cycle
     - The order is free. The read returns the old or the new value.
   * - Doorbell while halted or disabled
     - ``RING_TAIL`` and ``PENDING`` update, and nothing is fetched until
       restart or enable.
   * - Errors on two jobs in flight
     - The older failing job is reported and the ring halts there.

Counters
--------

``CNT_BUSY`` counts cycles with ``BUSY`` set. Each stall counter counts a
cycle once, however many requests waited in it. ``CNT_STALL_BANK`` counts
cycles in which a DMA line write, or a scale store write, waits because
compute reads its bank.

``CNT_STALL_LOAD`` counts the cycles in which compute waits for its loads.
The next step in order waits while a load it needs has not been reported
complete by the DMA: the B tile of its half and, for MX operands, both scale
loads of that half, the A row group of its sub-tile row, and the parameters
or prior C of its block. A wait is counted from the cycle after the previous
step was issued, or from the cycle after the job reached the sequencer if that
is later, up to and including the cycle in which the last of those reports
arrives. A GEMM or attention job that starts its loads before its extension
record is in reaches the sequencer when the record does. This holds whether or not the half of the step has been claimed yet,
and cycles that the 8-step update spacing would leave idle anyway are counted
too. A cycle in which a step is issued never counts. For example, if the last
step of sub-tile row 5 is issued in cycle 100 and the A row group of row 6 is
reported in cycle 104, cycles 101 to 104 are counted and the first step of
row 6 is issued in cycle 106 at the earliest.

Both load and drain stalls are counted two cycles after the cycle they
describe. ``CNT_ZERO_SKIP`` adds, per cycle, the number of lane groups
skipped, counting only lanes inside the edge masks and both groups of an FP4
or sparse FP8 step separately. A lane group is skipped when one operand's
group is all zero, the other's holds no infinity or NaN and neither scale
byte is 0xFF. On a sparse step the A group is the kept terms. The second
group of an FP4 step that lies wholly past K counts as well. ``CNT_JOBS``
counts every retired descriptor, FENCE and semaphore jobs included. Rejected
and stopped descriptors are not counted.
